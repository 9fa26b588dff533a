// =============================================================================
// kd_ra.sv : redundancy analyser with must-repair and fail table
// =============================================================================

module kd_ra
  import kd_pkg::*;
  import kd_ra_pkg::*;
#(
  parameter int unsigned WIDTH      = 72,
  parameter int unsigned AW         = 12,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 2
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_clear,
  input  logic [MAX_SPARE_ROWS-1:0]                     i_row_free,
  input  logic [MAX_SPARE_COLS-1:0]                     i_col_free,
  input  logic                                          i_fail_valid,
  input  logic [AW-1:0]                                 i_fail_row,
  input  logic [WIDTH-1:0]                              i_fail_bits,
  input  logic                                          i_finish,
  output logic                                          o_done,
  output logic                                          o_unrepairable,
  output logic [MAX_SPARE_ROWS-1:0]                     o_row_use,
  output logic [MAX_SPARE_ROWS-1:0][AW-1:0]             o_row_addr,
  output logic [MAX_SPARE_COLS-1:0]                     o_col_use,
  output logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0]      o_col_bit
);

  localparam int unsigned DEPTH = RA_TABLE_DEPTH;
  localparam int unsigned K     = RA_LIST_K;

  localparam logic [MAX_SPARE_ROWS-1:0] ROW_MASK = MAX_SPARE_ROWS'((1 << SPARE_ROWS) - 1);
  localparam logic [MAX_SPARE_COLS-1:0] COL_MASK = MAX_SPARE_COLS'((1 << SPARE_COLS) - 1);

  typedef ra_slot_vec_t slot_vec_t;

  // ===========================================================================
  // Clear and spare sampling
  // ===========================================================================
  logic [MAX_SPARE_ROWS-1:0]  row_free_r;
  logic [MAX_SPARE_COLS-1:0]  col_free_r;
  logic [RA_ROW_CNT_W-1:0]    rows_free_cnt_r;
  logic [RA_COL_CNT_W-1:0]    cols_free_cnt_r;
  logic                       fin_seen_r;
  logic                       accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_free_r      <= '0;
      col_free_r      <= '0;
      rows_free_cnt_r <= '0;
      cols_free_cnt_r <= '0;
    end else if (i_clear) begin
      row_free_r      <= i_row_free & ROW_MASK;
      col_free_r      <= i_col_free & COL_MASK;
      rows_free_cnt_r <= RA_ROW_CNT_W'($countones(i_row_free & ROW_MASK));
      cols_free_cnt_r <= RA_COL_CNT_W'($countones(i_col_free & COL_MASK));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fin_seen_r <= 1'b0;
    end else if (i_clear) begin
      fin_seen_r <= 1'b0;
    end else if (i_finish) begin
      fin_seen_r <= 1'b1;
    end
  end

  assign accept = !i_clear && !fin_seen_r;

  // ===========================================================================
  // S0: input register
  // ===========================================================================
  logic              s0_valid_r;
  logic              s0_fin_r;
  logic [AW-1:0]     s0_row_r;
  logic [WIDTH-1:0]  s0_bits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
      s0_fin_r   <= 1'b0;
      s0_row_r   <= '0;
      s0_bits_r  <= '0;
    end else begin
      s0_valid_r <= accept && i_fail_valid && (i_fail_bits != '0);
      s0_fin_r   <= accept && i_finish;
      s0_row_r   <= i_fail_row;
      s0_bits_r  <= i_fail_bits;
    end
  end

  // ===========================================================================
  // S1, S2: failing-bit list
  // ===========================================================================
  logic                          s2_valid;
  logic [RA_CNT_W-1:0]           s2_count;
  logic [K-1:0][MEM_BIT_W-1:0]   s2_idx;
  logic                          s1_fin_r;
  logic                          s2_fin_r;
  logic [AW-1:0]                 s1_row_r;
  logic [AW-1:0]                 s2_row_r;

  kd_ra_bitlist #(
    .WIDTH (WIDTH),
    .IDX_W (MEM_BIT_W)
  ) u_bitlist (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_clear),
    .i_valid (s0_valid_r),
    .i_bits  (s0_bits_r),
    .o_valid (s2_valid),
    .o_count (s2_count),
    .o_idx   (s2_idx)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_fin_r <= 1'b0;
      s2_fin_r <= 1'b0;
      s1_row_r <= '0;
      s2_row_r <= '0;
    end else begin
      s1_fin_r <= s0_fin_r && !i_clear;
      s2_fin_r <= s1_fin_r && !i_clear;
      s1_row_r <= s0_row_r;
      s2_row_r <= s1_row_r;
    end
  end

  // ===========================================================================
  // State: fail table and must-repair spares
  // ===========================================================================
  slot_vec_t                               tab_valid_r;
  logic [DEPTH-1:0][AW-1:0]                tab_row_r;
  logic [DEPTH-1:0][MEM_BIT_W-1:0]         tab_col_r;
  logic [MAX_SPARE_ROWS-1:0]               mr_use_r;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]       mr_addr_r;
  logic [MAX_SPARE_COLS-1:0]               mc_use_r;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] mc_bit_r;
  logic                                    unrep_r;

  // ===========================================================================
  // S3: lookup against the table and the read in commit
  // ===========================================================================
  logic                          lk_valid_r;
  logic                          lk_fin_r;
  logic [AW-1:0]                 lk_row_r;
  logic [RA_CNT_W-1:0]           lk_count_r;
  logic [K-1:0][MEM_BIT_W-1:0]   lk_idx_r;
  slot_vec_t                     lk_rowhit_r;
  slot_vec_t [K-1:0]             lk_colhit_r;
  logic                          lk_mrhit_r;
  logic [K-1:0]                  lk_mchit_r;
  logic                          lk_same_row_r;
  logic [K-1:0][K-1:0]           lk_idxeq_r;

  slot_vec_t                     rowhit_nxt;
  slot_vec_t [K-1:0]             colhit_nxt;
  logic                          mrhit_nxt;
  logic [K-1:0]                  mchit_nxt;
  logic [K-1:0][K-1:0]           idxeq_nxt;

  always_comb begin
    rowhit_nxt = '0;
    colhit_nxt = '0;
    mrhit_nxt  = 1'b0;
    mchit_nxt  = '0;
    idxeq_nxt  = '0;
    for (int unsigned s = 0; s < DEPTH; s++) begin
      rowhit_nxt[s] = tab_valid_r[s] && (tab_row_r[s] == s2_row_r);
      for (int unsigned j = 0; j < K; j++) begin
        colhit_nxt[j][s] = tab_valid_r[s] && (tab_col_r[s] == s2_idx[j]);
      end
    end
    for (int unsigned p = 0; p < MAX_SPARE_ROWS; p++) begin
      if (mr_use_r[p] && (mr_addr_r[p] == s2_row_r)) begin
        mrhit_nxt = 1'b1;
      end
    end
    for (int unsigned j = 0; j < K; j++) begin
      for (int unsigned q = 0; q < MAX_SPARE_COLS; q++) begin
        if (mc_use_r[q] && (mc_bit_r[q] == s2_idx[j])) begin
          mchit_nxt[j] = 1'b1;
        end
      end
      for (int unsigned m = 0; m < K; m++) begin
        idxeq_nxt[j][m] = (s2_idx[j] == lk_idx_r[m]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_valid_r    <= 1'b0;
      lk_fin_r      <= 1'b0;
      lk_row_r      <= '0;
      lk_count_r    <= '0;
      lk_idx_r      <= '0;
      lk_rowhit_r   <= '0;
      lk_colhit_r   <= '0;
      lk_mrhit_r    <= 1'b0;
      lk_mchit_r    <= '0;
      lk_same_row_r <= 1'b0;
      lk_idxeq_r    <= '0;
    end else begin
      lk_valid_r    <= s2_valid && !i_clear;
      lk_fin_r      <= s2_fin_r && !i_clear;
      lk_row_r      <= s2_row_r;
      lk_count_r    <= s2_count;
      lk_idx_r      <= s2_idx;
      lk_rowhit_r   <= rowhit_nxt;
      lk_colhit_r   <= colhit_nxt;
      lk_mrhit_r    <= mrhit_nxt;
      lk_mchit_r    <= mchit_nxt;
      lk_same_row_r <= (s2_row_r == lk_row_r);
      lk_idxeq_r    <= idxeq_nxt;
    end
  end

  // ===========================================================================
  // S4: commit
  // ===========================================================================
  // What the previous commit changed, to correct lookups one commit old
  logic [K-1:0]                  last_ins_r;
  logic [K-1:0][RA_SLOT_W-1:0]   last_slot_r;
  logic                          last_row_take_r;
  logic [K-1:0]                  last_col_take_r;

  slot_vec_t                     rowhit;
  slot_vec_t [K-1:0]             colhit;
  logic                          mrhit;
  logic [K-1:0]                  mchit;
  slot_vec_t                     prev_ins;

  always_comb begin
    prev_ins = '0;
    rowhit   = '0;
    colhit   = '0;
    mchit    = lk_mchit_r;
    mrhit    = lk_mrhit_r || (last_row_take_r && lk_same_row_r);
    for (int unsigned m = 0; m < K; m++) begin
      if (last_ins_r[m]) begin
        prev_ins[last_slot_r[m]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < DEPTH; s++) begin
      if (prev_ins[s]) begin
        rowhit[s] = lk_same_row_r;
      end else begin
        rowhit[s] = lk_rowhit_r[s] && tab_valid_r[s];
      end
      for (int unsigned j = 0; j < K; j++) begin
        if (!prev_ins[s]) begin
          colhit[j][s] = lk_colhit_r[j][s] && tab_valid_r[s];
        end
      end
    end
    for (int unsigned j = 0; j < K; j++) begin
      for (int unsigned m = 0; m < K; m++) begin
        if (last_ins_r[m] && lk_idxeq_r[j][m]) begin
          colhit[j][last_slot_r[m]] = 1'b1;
        end
        if (last_col_take_r[m] && lk_idxeq_r[j][m]) begin
          mchit[j] = 1'b1;
        end
      end
    end
  end

  // New cells of the read
  logic                          many;
  logic                          active;
  logic [K-1:0]                  present;
  logic [K-1:0]                  dup;
  logic [K-1:0]                  newbit;
  logic [RA_SLOT_CNT_W:0]        row_total;
  logic [K-1:0][RA_SLOT_CNT_W-1:0] col_cnt;

  always_comb begin
    many      = (lk_count_r >= RA_CNT_W'(RA_CNT_MANY));
    active    = lk_valid_r && !unrep_r && !mrhit;
    present   = '0;
    dup       = '0;
    newbit    = '0;
    col_cnt   = '0;
    for (int unsigned j = 0; j < K; j++) begin
      present[j] = (lk_count_r > RA_CNT_W'(j));
      dup[j]     = |(rowhit & colhit[j]);
      newbit[j]  = present[j] && !mchit[j] && !dup[j];
      col_cnt[j] = ra_count_slots(colhit[j]);
    end
    row_total = {1'b0, ra_count_slots(rowhit)} + (RA_SLOT_CNT_W + 1)'($countones(newbit));
  end

  // Must-repair decisions
  logic                          take_row;
  logic [K-1:0]                  take_col;
  logic [K-1:0]                  ins;
  logic [MAX_SPARE_ROWS-1:0]     row_avail;
  logic [MAX_SPARE_COLS-1:0]     col_avail;
  logic                          row_spare_ok;
  logic [RA_ROW_IDX_W-1:0]       row_spare_idx;
  logic [MAX_SPARE_COLS-1:0]     col_rest;
  logic                          col_first_ok;
  logic                          col_second_ok;
  logic [RA_COL_IDX_W-1:0]       col_first;
  logic [RA_COL_IDX_W-1:0]       col_second;
  logic [K-1:0][RA_COL_IDX_W-1:0] col_spare_idx;
  logic [K-1:0]                  col_spare_ok;
  logic [K-1:0][RA_SLOT_W-1:0]   ins_slot;
  logic [K-1:0]                  ins_slot_ok;
  slot_vec_t                     removed;
  slot_vec_t                     free_vec;
  slot_vec_t                     free_rest;
  logic                          free_first_ok;
  logic                          free_second_ok;
  logic [RA_SLOT_W-1:0]          free_first;
  logic [RA_SLOT_W-1:0]          free_second;
  logic                          fail_now;

  always_comb begin
    row_avail     = row_free_r & ~mr_use_r;
    col_avail     = col_free_r & ~mc_use_r;
    row_spare_ok  = (row_avail != '0);
    row_spare_idx = '0;
    for (int p = MAX_SPARE_ROWS - 1; p >= 0; p--) begin
      if (row_avail[p]) begin
        row_spare_idx = RA_ROW_IDX_W'(p);
      end
    end

    take_row = active && (many || (row_total > (RA_SLOT_CNT_W + 1)'(cols_free_cnt_r)));
    take_col = '0;
    ins      = '0;
    for (int unsigned j = 0; j < K; j++) begin
      if (active && !take_row && newbit[j]) begin
        if (col_cnt[j] >= RA_SLOT_CNT_W'(rows_free_cnt_r)) begin
          take_col[j] = 1'b1;
        end else begin
          ins[j] = 1'b1;
        end
      end
    end

    // Spare columns in increasing bit order of the read
    col_first_ok  = (col_avail != '0);
    col_rest      = col_avail & (col_avail - MAX_SPARE_COLS'(1));
    col_second_ok = (col_rest != '0);
    col_first     = '0;
    col_second    = '0;
    for (int q = MAX_SPARE_COLS - 1; q >= 0; q--) begin
      if (col_avail[q]) begin
        col_first = RA_COL_IDX_W'(q);
      end
      if (col_rest[q]) begin
        col_second = RA_COL_IDX_W'(q);
      end
    end
    for (int unsigned j = 0; j < K; j++) begin
      if ((take_col & K'((1 << j) - 1)) == '0) begin
        col_spare_idx[j] = col_first;
        col_spare_ok[j]  = col_first_ok;
      end else begin
        col_spare_idx[j] = col_second;
        col_spare_ok[j]  = col_second_ok;
      end
    end

    // Table slots. Slots freed by this read are not reused, which is exact:
    // a full table with a column taken and a cell inserted leaves 13 entries
    // against room for 12, so that map has no repair anyway.
    removed = '0;
    if (take_row) begin
      removed = rowhit;
    end
    for (int unsigned j = 0; j < K; j++) begin
      if (take_col[j]) begin
        removed = removed | colhit[j];
      end
    end

    free_vec       = ~tab_valid_r;
    free_first_ok  = (free_vec != '0);
    free_first     = ra_lowest_slot(free_vec);
    free_rest      = free_vec & (free_vec - slot_vec_t'(1));
    free_second_ok = (free_rest != '0);
    free_second    = ra_lowest_slot(free_rest);

    for (int unsigned j = 0; j < K; j++) begin
      if ((ins & K'((1 << j) - 1)) == '0) begin
        ins_slot[j]    = free_first;
        ins_slot_ok[j] = free_first_ok;
      end else begin
        ins_slot[j]    = free_second;
        ins_slot_ok[j] = free_second_ok;
      end
    end

    fail_now = (take_row && !row_spare_ok)
             || ((take_col & ~col_spare_ok) != '0)
             || ((ins & ~ins_slot_ok) != '0);
  end

  // State update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tab_valid_r     <= '0;
      tab_row_r       <= '0;
      tab_col_r       <= '0;
      mr_use_r        <= '0;
      mr_addr_r       <= '0;
      mc_use_r        <= '0;
      mc_bit_r        <= '0;
      unrep_r         <= 1'b0;
      last_ins_r      <= '0;
      last_slot_r     <= '0;
      last_row_take_r <= 1'b0;
      last_col_take_r <= '0;
    end else if (i_clear) begin
      tab_valid_r     <= '0;
      mr_use_r        <= '0;
      mc_use_r        <= '0;
      unrep_r         <= 1'b0;
      last_ins_r      <= '0;
      last_row_take_r <= 1'b0;
      last_col_take_r <= '0;
    end else if (fail_now) begin
      unrep_r         <= 1'b1;
      last_ins_r      <= '0;
      last_row_take_r <= 1'b0;
      last_col_take_r <= '0;
    end else begin
      tab_valid_r <= tab_valid_r & ~removed;
      if (take_row) begin
        mr_use_r[row_spare_idx]  <= 1'b1;
        mr_addr_r[row_spare_idx] <= lk_row_r;
      end
      for (int unsigned j = 0; j < K; j++) begin
        if (take_col[j]) begin
          mc_use_r[col_spare_idx[j]] <= 1'b1;
          mc_bit_r[col_spare_idx[j]] <= lk_idx_r[j];
        end
        if (ins[j]) begin
          tab_valid_r[ins_slot[j]] <= 1'b1;
          tab_row_r[ins_slot[j]]   <= lk_row_r;
          tab_col_r[ins_slot[j]]   <= lk_idx_r[j];
        end
      end
      last_ins_r      <= ins;
      last_slot_r     <= ins_slot;
      last_row_take_r <= take_row;
      last_col_take_r <= take_col;
    end
  end

  // ===========================================================================
  // Final allocation
  // ===========================================================================
  logic                                     alloc_done;
  logic                                     alloc_unrep;
  logic [MAX_SPARE_ROWS-1:0]                alloc_row_use;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]        alloc_row_addr;
  logic [MAX_SPARE_COLS-1:0]                alloc_col_use;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] alloc_col_bit;

  kd_ra_alloc #(
    .AW (AW)
  ) u_alloc (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_clear),
    .i_start      (lk_fin_r),
    .i_unrep      (unrep_r),
    .i_tab_valid  (tab_valid_r),
    .i_tab_row    (tab_row_r),
    .i_tab_col    (tab_col_r),
    .i_row_avail  (row_free_r & ~mr_use_r),
    .i_col_avail  (col_free_r & ~mc_use_r),
    .o_done       (alloc_done),
    .o_unrep      (alloc_unrep),
    .o_row_use    (alloc_row_use),
    .o_row_addr   (alloc_row_addr),
    .o_col_use    (alloc_col_use),
    .o_col_bit    (alloc_col_bit)
  );

  // Record: on-the-fly spares and the final choice never share an index
  always_comb begin
    o_done         = alloc_done;
    o_unrepairable = alloc_done && alloc_unrep;
    o_row_use      = '0;
    o_row_addr     = '0;
    o_col_use      = '0;
    o_col_bit      = '0;
    if (alloc_done && !alloc_unrep) begin
      o_row_use = mr_use_r | alloc_row_use;
      o_col_use = mc_use_r | alloc_col_use;
      for (int unsigned p = 0; p < MAX_SPARE_ROWS; p++) begin
        o_row_addr[p] = mr_use_r[p] ? mr_addr_r[p] : alloc_row_addr[p];
      end
      for (int unsigned q = 0; q < MAX_SPARE_COLS; q++) begin
        o_col_bit[q] = mc_use_r[q] ? mc_bit_r[q] : alloc_col_bit[q];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_fail_bits_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fail_valid |-> (i_fail_bits != '0));

  // Table invariants of the specification: a row holds at most C entries and
  // a column at most R entries, so at most two cells are new when no row is taken
  a_row_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    active |-> (ra_count_slots(rowhit) <= RA_SLOT_CNT_W'(cols_free_cnt_r)));

  for (genvar j = 0; j < K; j++) begin : g_col_bound
    a_col_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (active && newbit[j]) |-> (col_cnt[j] <= RA_SLOT_CNT_W'(rows_free_cnt_r)));
  end

  a_two_inserts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $countones(ins | take_col) <= 2);

  a_done_holds : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_done && !i_clear) |=> o_done);

  a_record_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> (((o_row_use & ~row_free_r) == '0) && ((o_col_use & ~col_free_r) == '0)));

  a_spares_disjoint : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> (((mr_use_r & alloc_row_use) == '0) && ((mc_use_r & alloc_col_use) == '0)));
`endif

endmodule
