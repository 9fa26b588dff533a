// =============================================================================
// kd_ra_alloc.sv : exhaustive final allocation over the fail table
// =============================================================================

module kd_ra_alloc
  import kd_pkg::*;
  import kd_ra_pkg::*;
#(
  parameter int unsigned AW = 12
) (
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_clear,
  input  logic                                          i_start,
  input  logic                                          i_unrep,
  input  ra_slot_vec_t                                  i_tab_valid,
  input  logic [RA_TABLE_DEPTH-1:0][AW-1:0]             i_tab_row,
  input  logic [RA_TABLE_DEPTH-1:0][MEM_BIT_W-1:0]      i_tab_col,
  input  logic [MAX_SPARE_ROWS-1:0]                     i_row_avail,
  input  logic [MAX_SPARE_COLS-1:0]                     i_col_avail,
  output logic                                          o_done,
  output logic                                          o_unrep,
  output logic [MAX_SPARE_ROWS-1:0]                     o_row_use,
  output logic [MAX_SPARE_ROWS-1:0][AW-1:0]             o_row_addr,
  output logic [MAX_SPARE_COLS-1:0]                     o_col_use,
  output logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0]      o_col_bit
);

  localparam int unsigned DEPTH      = RA_TABLE_DEPTH;
  localparam int unsigned KEY_W      = RA_COST_W + 2;
  localparam int unsigned LAST_EVAL  = DEPTH - 1;
  localparam int unsigned LAST_RED   = 1;
  localparam int unsigned LAST_REC   = 2;

  typedef logic [KEY_W-1:0] key_t;

  // Rows needed by the entries a column choice leaves uncovered: one per
  // row, counted at the lowest slot holding that row
  function automatic ra_slot_vec_t rows_needed(input ra_slot_vec_t uncovered,
                                               input ra_slot_vec_t lead,
                                               input ra_slot_vec_t [DEPTH-1:0] same_row);
    /* verilator no_inline_task */
    ra_slot_vec_t need;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      need[i] = lead[i] && ((same_row[i] & uncovered) != '0);
    end
    return need;
  endfunction

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  ra_state_e                    state_r;
  logic [RA_SLOT_W-1:0]         cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RA_ST_RUN;
      cnt_r   <= '0;
    end else if (i_clear) begin
      state_r <= RA_ST_RUN;
      cnt_r   <= '0;
    end else begin
      unique case (state_r)
        RA_ST_RUN: begin
          if (i_start) begin
            state_r <= RA_ST_PREP;
          end
        end
        RA_ST_PREP: begin
          state_r <= RA_ST_LEAD;
        end
        RA_ST_LEAD: begin
          state_r <= RA_ST_EVAL;
          cnt_r   <= '0;
        end
        RA_ST_EVAL: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == RA_SLOT_W'(LAST_EVAL)) begin
            state_r <= RA_ST_REDUCE;
            cnt_r   <= '0;
          end
        end
        RA_ST_REDUCE: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == RA_SLOT_W'(LAST_RED)) begin
            state_r <= RA_ST_RECORD;
            cnt_r   <= '0;
          end
        end
        RA_ST_RECORD: begin
          cnt_r <= cnt_r + 1'b1;
          if (cnt_r == RA_SLOT_W'(LAST_REC)) begin
            state_r <= RA_ST_DONE;
            cnt_r   <= '0;
          end
        end
        RA_ST_DONE: begin
          state_r <= RA_ST_DONE;
        end
        default: begin
          state_r <= RA_ST_RUN;
        end
      endcase
    end
  end

  // ===========================================================================
  // Equal rows, equal columns, lowest slot of each row
  // ===========================================================================
  ra_slot_vec_t [DEPTH-1:0]         same_row_r;
  ra_slot_vec_t [DEPTH-1:0]         same_col_r;
  ra_slot_vec_t                     lead_r;
  logic [RA_ROW_CNT_W-1:0]          rows_left_r;
  logic [RA_COL_CNT_W-1:0]          cols_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_row_r  <= '0;
      same_col_r  <= '0;
      rows_left_r <= '0;
      cols_left_r <= '0;
    end else if (state_r == RA_ST_PREP) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        for (int unsigned j = 0; j < DEPTH; j++) begin
          same_row_r[i][j] <= i_tab_valid[i] && i_tab_valid[j] && (i_tab_row[i] == i_tab_row[j]);
          same_col_r[i][j] <= i_tab_valid[i] && i_tab_valid[j] && (i_tab_col[i] == i_tab_col[j]);
        end
      end
      rows_left_r <= RA_ROW_CNT_W'($countones(i_row_avail));
      cols_left_r <= RA_COL_CNT_W'($countones(i_col_avail));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r <= '0;
    end else if (state_r == RA_ST_LEAD) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        lead_r[i] <= i_tab_valid[i] && ((same_row_r[i] & ra_slot_vec_t'((1 << i) - 1)) == '0);
      end
    end
  end

  // ===========================================================================
  // Evaluation: choice 0 and every choice with first slot a = cnt_r
  // ===========================================================================
  logic                         eval_en;
  logic [RA_LANES-1:0]          lane_feas;
  key_t [RA_LANES-1:0]          lane_key;
  logic                         e1_valid_r;
  logic [RA_SLOT_W-1:0]         e1_a_r;
  logic [RA_LANES-1:0]          e1_feas_r;
  key_t [RA_LANES-1:0]          e1_key_r;

  assign eval_en = (state_r == RA_ST_EVAL);

  always_comb begin
    lane_feas = '0;
    lane_key  = '0;

    // choice 0
    begin
      logic [RA_SLOT_CNT_W-1:0] rows;
      rows         = ra_count_slots(rows_needed(i_tab_valid, lead_r, same_row_r));
      lane_feas[0] = (cnt_r == '0) && (rows <= RA_SLOT_CNT_W'(rows_left_r));
      lane_key[0]  = {RA_COST_W'(rows), 2'd0};
    end

    for (int unsigned b = 0; b < DEPTH; b++) begin
      logic                     lane_ok;
      logic [1:0]               ncols;
      ra_slot_vec_t             uncovered;
      logic [RA_SLOT_CNT_W-1:0] rows;
      lane_ok   = i_tab_valid[cnt_r] && i_tab_valid[b]
               && ((RA_SLOT_W'(b) == cnt_r)
                   || ((RA_SLOT_W'(b) > cnt_r) && !same_col_r[cnt_r][b]));
      ncols     = (RA_SLOT_W'(b) == cnt_r) ? 2'd1 : 2'd2;
      uncovered = i_tab_valid & ~same_col_r[cnt_r] & ~same_col_r[b];
      rows      = ra_count_slots(rows_needed(uncovered, lead_r, same_row_r));
      lane_feas[b+1] = lane_ok
                    && ({1'b0, ncols} <= 3'(cols_left_r))
                    && (rows <= RA_SLOT_CNT_W'(rows_left_r));
      lane_key[b+1]  = {RA_COST_W'(rows) + RA_COST_W'(ncols), ncols};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
      e1_a_r     <= '0;
      e1_feas_r  <= '0;
      e1_key_r   <= '0;
    end else begin
      e1_valid_r <= eval_en && !i_clear;
      e1_a_r     <= cnt_r;
      e1_feas_r  <= eval_en ? lane_feas : '0;
      e1_key_r   <= lane_key;
    end
  end

  // ===========================================================================
  // Reduction: lowest key, then lowest lane
  // ===========================================================================
  logic [RA_GROUPS-1:0]                   grp_ok;
  key_t [RA_GROUPS-1:0]                   grp_key;
  logic [RA_GROUPS-1:0][RA_LANE_W-1:0]    grp_lane;
  logic                                   e2_valid_r;
  logic [RA_SLOT_W-1:0]                   e2_a_r;
  logic [RA_GROUPS-1:0]                   e2_ok_r;
  key_t [RA_GROUPS-1:0]                   e2_key_r;
  logic [RA_GROUPS-1:0][RA_LANE_W-1:0]    e2_lane_r;

  always_comb begin
    grp_ok   = '0;
    grp_key  = '0;
    grp_lane = '0;
    for (int unsigned g = 0; g < RA_GROUPS; g++) begin
      for (int lane = int'((g + 1) * RA_GROUP) - 1; lane >= int'(g * RA_GROUP); lane--) begin
        if ((lane < int'(RA_LANES)) && e1_feas_r[lane]
            && (!grp_ok[g] || (e1_key_r[lane] <= grp_key[g]))) begin
          grp_ok[g]   = 1'b1;
          grp_key[g]  = e1_key_r[lane];
          grp_lane[g] = RA_LANE_W'(lane);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
      e2_a_r     <= '0;
      e2_ok_r    <= '0;
      e2_key_r   <= '0;
      e2_lane_r  <= '0;
    end else begin
      e2_valid_r <= e1_valid_r && !i_clear;
      e2_a_r     <= e1_a_r;
      e2_ok_r    <= grp_ok;
      e2_key_r   <= grp_key;
      e2_lane_r  <= grp_lane;
    end
  end

  // Earlier cycles hold lower choices, so a later one wins only on a lower key
  ra_choice_t best_r;
  logic       cand_ok;
  key_t       cand_key;
  logic [RA_LANE_W-1:0] cand_lane;

  always_comb begin
    cand_ok   = 1'b0;
    cand_key  = '0;
    cand_lane = '0;
    for (int g = int'(RA_GROUPS) - 1; g >= 0; g--) begin
      if (e2_ok_r[g] && (!cand_ok || (e2_key_r[g] <= cand_key))) begin
        cand_ok   = 1'b1;
        cand_key  = e2_key_r[g];
        cand_lane = e2_lane_r[g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_r <= '0;
    end else if (i_clear || (state_r == RA_ST_PREP)) begin
      best_r <= '0;
    end else if (e2_valid_r && cand_ok
                 && (!best_r.ok || (cand_key < {best_r.cost, best_r.ncols}))) begin
      best_r.ok     <= 1'b1;
      best_r.cost   <= cand_key[KEY_W-1:2];
      best_r.ncols  <= cand_key[1:0];
      best_r.slot_a <= e2_a_r;
      best_r.slot_b <= (cand_lane == '0) ? e2_a_r : RA_SLOT_W'(cand_lane - 1'b1);
    end
  end

  // ===========================================================================
  // Record
  // ===========================================================================
  ra_slot_vec_t                   best_uncovered;
  ra_slot_vec_t                   best_need;
  logic                           list_valid;
  logic [RA_CNT_W-1:0]            list_count;
  logic [RA_LIST_K-1:0][RA_SLOT_W-1:0] list_slot;
  logic [MAX_SPARE_COLS-1:0]      rec_col_use_r;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] rec_col_bit_r;
  logic                           rec_start;

  assign rec_start = (state_r == RA_ST_RECORD) && (cnt_r == '0);

  always_comb begin
    best_uncovered = i_tab_valid;
    if (best_r.ncols != 2'd0) begin
      best_uncovered = best_uncovered & ~same_col_r[best_r.slot_a];
    end
    if (best_r.ncols == 2'd2) begin
      best_uncovered = best_uncovered & ~same_col_r[best_r.slot_b];
    end
    best_need = rows_needed(best_uncovered, lead_r, same_row_r);
  end

  kd_ra_bitlist #(
    .WIDTH (DEPTH),
    .IDX_W (RA_SLOT_W)
  ) u_row_list (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_clear),
    .i_valid (rec_start),
    .i_bits  (best_need),
    .o_valid (list_valid),
    .o_count (list_count),
    .o_idx   (list_slot)
  );

  // Chosen columns take the free spare columns in order, slot a first
  logic [MAX_SPARE_COLS-1:0]                col_use_nxt;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] col_bit_nxt;

  always_comb begin
    logic [1:0] placed;
    col_use_nxt = '0;
    col_bit_nxt = '0;
    placed      = '0;
    for (int unsigned q = 0; q < MAX_SPARE_COLS; q++) begin
      if (i_col_avail[q] && (placed < best_r.ncols)) begin
        col_use_nxt[q] = 1'b1;
        col_bit_nxt[q] = (placed == 2'd0) ? i_tab_col[best_r.slot_a] : i_tab_col[best_r.slot_b];
        placed         = placed + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_col_use_r <= '0;
      rec_col_bit_r <= '0;
    end else if (rec_start) begin
      rec_col_use_r <= col_use_nxt;
      rec_col_bit_r <= col_bit_nxt;
    end
  end

  // Needed rows take the free spare rows in order of their lowest slot
  logic [MAX_SPARE_ROWS-1:0]                row_use_nxt;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]        row_addr_nxt;

  always_comb begin
    logic [RA_CNT_W-1:0] placed;
    row_use_nxt  = '0;
    row_addr_nxt = '0;
    placed       = '0;
    for (int unsigned p = 0; p < MAX_SPARE_ROWS; p++) begin
      if (i_row_avail[p] && (placed < list_count) && (placed < RA_CNT_W'(RA_LIST_K))) begin
        row_use_nxt[p]  = 1'b1;
        row_addr_nxt[p] = i_tab_row[list_slot[placed[RA_LIST_IDX_W-1:0]]];
        placed          = placed + 1'b1;
      end
    end
  end

  logic                                     done_r;
  logic                                     unrep_out_r;
  logic [MAX_SPARE_ROWS-1:0]                row_use_r;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]        row_addr_r;
  logic [MAX_SPARE_COLS-1:0]                col_use_r;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] col_bit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r      <= 1'b0;
      unrep_out_r <= 1'b0;
      row_use_r   <= '0;
      row_addr_r  <= '0;
      col_use_r   <= '0;
      col_bit_r   <= '0;
    end else if (i_clear) begin
      done_r      <= 1'b0;
      unrep_out_r <= 1'b0;
      row_use_r   <= '0;
      row_addr_r  <= '0;
      col_use_r   <= '0;
      col_bit_r   <= '0;
    end else if (list_valid && (state_r == RA_ST_RECORD)) begin
      done_r      <= 1'b1;
      unrep_out_r <= i_unrep || !best_r.ok;
      col_use_r   <= rec_col_use_r;
      col_bit_r   <= rec_col_bit_r;
      row_use_r   <= row_use_nxt;
      row_addr_r  <= row_addr_nxt;
    end
  end

  assign o_done     = done_r;
  assign o_unrep    = unrep_out_r;
  assign o_row_use  = row_use_r;
  assign o_row_addr = row_addr_r;
  assign o_col_use  = col_use_r;
  assign o_col_bit  = col_bit_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_start && !i_clear) |-> (state_r == RA_ST_RUN));

  a_rows_fit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (list_valid && best_r.ok) |-> (list_count <= RA_CNT_W'(rows_left_r)));

  a_done_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_r |-> (state_r == RA_ST_DONE));
`endif

endmodule
