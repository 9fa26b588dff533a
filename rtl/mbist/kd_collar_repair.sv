// =============================================================================
// kd_collar_repair.sv : collar repair register, blame, retire and check
// =============================================================================

module kd_collar_repair #(
  parameter int unsigned WIDTH      = 72,
  parameter int unsigned AW         = 12,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 2
) (
  input  logic                                                       i_clk,
  input  logic                                                       i_rst_n,

  // Commands, one per cycle at most
  input  logic                                                       i_set,
  input  logic                                                       i_set_is_col,
  input  logic [2:0]                                                 i_set_index,
  input  kd_pkg::spare_state_e                                       i_set_state,
  input  kd_pkg::spare_origin_e                                      i_set_origin,
  input  logic [kd_pkg::MEM_ADDR_W-1:0]                              i_set_target,
  input  logic                                                       i_apply,
  input  logic                                                       i_clear_soft,
  input  logic                                                       i_run_start,
  input  logic                                                       i_run_new,
  input  logic                                                       i_pass_ok,

  // Blame from the compare pipeline
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0]                          i_blame_row,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0]                          i_blame_col,

  // Analyser result
  input  logic                                                       i_ra_done,
  input  logic                                                       i_ra_unrep,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0]                          i_ra_row_use,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]                  i_ra_row_addr,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0]                          i_ra_col_use,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0][kd_pkg::MEM_BIT_W-1:0]   i_ra_col_bit,

  // Repair outputs
  output logic [kd_pkg::MAX_SPARE_ROWS-1:0]                          o_srow_en,
  output logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]                  o_srow_addr,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0]                          o_scol_en,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0][kd_pkg::MEM_BIT_W-1:0]   o_scol_bit,
  output logic [WIDTH-1:0]                                           o_col_mask,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0][WIDTH-1:0]               o_col_onehot,

  // State for the analyser and read-back
  output logic [kd_pkg::MAX_SPARE_ROWS-1:0]                          o_row_free,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0]                          o_col_free,
  output kd_mbist_pkg::spare_t [kd_pkg::MAX_SPARE_ROWS-1:0]          o_rows,
  output kd_mbist_pkg::spare_t [kd_pkg::MAX_SPARE_COLS-1:0]          o_cols,
  output logic                                                       o_unrep,
  output logic                                                       o_blame_any,
  output logic                                                       o_unchecked,
  output logic [kd_mbist_pkg::SPARE_CNT_W-1:0]                       o_rows_free_cnt,
  output logic [kd_mbist_pkg::SPARE_CNT_W-1:0]                       o_rows_used_cnt,
  output logic [kd_mbist_pkg::SPARE_CNT_W-1:0]                       o_rows_ret_cnt,
  output logic [kd_mbist_pkg::SPARE_COL_CNT_W-1:0]                   o_cols_free_cnt,
  output logic [kd_mbist_pkg::SPARE_COL_CNT_W-1:0]                   o_cols_used_cnt,
  output logic [kd_mbist_pkg::SPARE_COL_CNT_W-1:0]                   o_cols_ret_cnt
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  localparam int unsigned NR = MAX_SPARE_ROWS;
  localparam int unsigned NC = MAX_SPARE_COLS;
  localparam logic [NR-1:0] ROW_EXIST = NR'((1 << SPARE_ROWS) - 1);
  localparam logic [NC-1:0] COL_EXIST = NC'((1 << SPARE_COLS) - 1);

  localparam spare_t SPARE_RESET = '{
    state:  SPARE_FREE,
    origin: ORIGIN_FUSE,
    dirty:  1'b0,
    target: '0
  };

  spare_t [NR-1:0] rows_r;
  spare_t [NR-1:0] rows_nxt;
  spare_t [NC-1:0] cols_r;
  spare_t [NC-1:0] cols_nxt;
  logic [NR-1:0]   blame_row_r;
  logic [NC-1:0]   blame_col_r;
  logic [NR-1:0]   run_row_r;
  logic [NR-1:0]   run_row_nxt;
  logic [NC-1:0]   run_col_r;
  logic [NC-1:0]   run_col_nxt;
  logic            unrep_r;
  logic            unrep_nxt;
  logic [WIDTH-1:0] col_mask_r;
  logic [WIDTH-1:0] col_mask_nxt;
  logic [NC-1:0][WIDTH-1:0] col_onehot_r;
  logic [NC-1:0][WIDTH-1:0] col_onehot_nxt;

  logic [SPARE_CNT_W-1:0] rows_free_cnt_r;
  logic [SPARE_CNT_W-1:0] rows_used_cnt_r;
  logic [SPARE_CNT_W-1:0] rows_ret_cnt_r;
  logic [SPARE_COL_CNT_W-1:0] cols_free_cnt_r;
  logic [SPARE_COL_CNT_W-1:0] cols_used_cnt_r;
  logic [SPARE_COL_CNT_W-1:0] cols_ret_cnt_r;
  logic [SPARE_CNT_W-1:0] rows_free_cnt_nxt;
  logic [SPARE_CNT_W-1:0] rows_used_cnt_nxt;
  logic [SPARE_CNT_W-1:0] rows_ret_cnt_nxt;
  logic [SPARE_COL_CNT_W-1:0] cols_free_cnt_nxt;
  logic [SPARE_COL_CNT_W-1:0] cols_used_cnt_nxt;
  logic [SPARE_COL_CNT_W-1:0] cols_ret_cnt_nxt;

  function automatic spare_t soft_used(input logic [MEM_ADDR_W-1:0] target);
    /* verilator no_inline_task */
    spare_t s;
    s.state  = SPARE_USED;
    s.origin = ORIGIN_SOFT;
    s.dirty  = 1'b0;
    s.target = target;
    return s;
  endfunction

  function automatic spare_t retired(input spare_t old);
    /* verilator no_inline_task */
    spare_t s;
    s        = old;
    s.state  = SPARE_RETIRED;
    s.origin = ORIGIN_SOFT;
    s.dirty  = 1'b1;
    return s;
  endfunction

  function automatic logic is_soft_used(input spare_state_e  state,
                                        input spare_origin_e origin);
    /* verilator no_inline_task */
    return (state == SPARE_USED) && (origin == ORIGIN_SOFT);
  endfunction

  // ===========================================================================
  // Next repair state
  // ===========================================================================
  always_comb begin
    logic blamed;

    rows_nxt    = rows_r;
    cols_nxt    = cols_r;
    run_row_nxt = run_row_r;
    run_col_nxt = run_col_r;
    unrep_nxt   = unrep_r;
    blamed      = ((blame_row_r & o_srow_en) != '0) || ((blame_col_r & o_scol_en) != '0);

    if (i_run_start) begin
      unrep_nxt = 1'b0;
    end
    if (i_run_new) begin
      run_row_nxt = '0;
      run_col_nxt = '0;
    end

    if (i_set) begin
      if (!i_set_is_col && (32'(i_set_index) < NR) && ROW_EXIST[i_set_index[$clog2(NR)-1:0]]) begin
        rows_nxt[i_set_index[$clog2(NR)-1:0]].state  = i_set_state;
        rows_nxt[i_set_index[$clog2(NR)-1:0]].origin = i_set_origin;
        rows_nxt[i_set_index[$clog2(NR)-1:0]].dirty  = (i_set_origin == ORIGIN_SOFT) &&
                                                         (i_set_state == SPARE_RETIRED);
        rows_nxt[i_set_index[$clog2(NR)-1:0]].target = i_set_target;
        run_row_nxt[i_set_index[$clog2(NR)-1:0]]     = 1'b0;
      end
      if (i_set_is_col && (32'(i_set_index) < NC) && COL_EXIST[i_set_index[$clog2(NC)-1:0]]) begin
        cols_nxt[i_set_index[$clog2(NC)-1:0]].state  = i_set_state;
        cols_nxt[i_set_index[$clog2(NC)-1:0]].origin = i_set_origin;
        cols_nxt[i_set_index[$clog2(NC)-1:0]].dirty  = (i_set_origin == ORIGIN_SOFT) &&
                                                         (i_set_state == SPARE_RETIRED);
        cols_nxt[i_set_index[$clog2(NC)-1:0]].target = i_set_target;
        run_col_nxt[i_set_index[$clog2(NC)-1:0]]     = 1'b0;
      end
    end

    // Soft repair only; a retired spare stays retired
    if (i_clear_soft) begin
      for (int i = 0; i < NR; i++) begin
        if (is_soft_used(rows_r[i].state, rows_r[i].origin)) begin
          rows_nxt[i] = SPARE_RESET;
        end
      end
      for (int j = 0; j < NC; j++) begin
        if (is_soft_used(cols_r[j].state, cols_r[j].origin)) begin
          cols_nxt[j] = SPARE_RESET;
        end
      end
      run_row_nxt = '0;
      run_col_nxt = '0;
    end

    // Pass with no fail checks every soft spare in use
    if (i_pass_ok) begin
      for (int i = 0; i < NR; i++) begin
        if (is_soft_used(rows_r[i].state, rows_r[i].origin)) begin
          rows_nxt[i].dirty = 1'b1;
        end
      end
      for (int j = 0; j < NC; j++) begin
        if (is_soft_used(cols_r[j].state, cols_r[j].origin)) begin
          cols_nxt[j].dirty = 1'b1;
        end
      end
    end

    if (i_apply && blamed) begin
      // Retire and release; the next pass chooses again from the good spares
      for (int i = 0; i < NR; i++) begin
        if (blame_row_r[i] && (rows_r[i].state == SPARE_USED)) begin
          rows_nxt[i] = retired(rows_r[i]);
        end else if (run_row_r[i]) begin
          rows_nxt[i] = SPARE_RESET;
        end
      end
      for (int j = 0; j < NC; j++) begin
        if (blame_col_r[j] && (cols_r[j].state == SPARE_USED)) begin
          cols_nxt[j] = retired(cols_r[j]);
        end else if (run_col_r[j]) begin
          cols_nxt[j] = SPARE_RESET;
        end
      end
      run_row_nxt = '0;
      run_col_nxt = '0;
    end else if (i_apply && i_ra_done && i_ra_unrep) begin
      unrep_nxt = 1'b1;
    end else if (i_apply && i_ra_done) begin
      for (int i = 0; i < NR; i++) begin
        if (i_ra_row_use[i] && ROW_EXIST[i] && (rows_r[i].state == SPARE_FREE)) begin
          rows_nxt[i]    = soft_used(MEM_ADDR_W'(i_ra_row_addr[i]));
          run_row_nxt[i] = 1'b1;
        end
      end
      for (int j = 0; j < NC; j++) begin
        if (i_ra_col_use[j] && COL_EXIST[j] && (cols_r[j].state == SPARE_FREE)) begin
          cols_nxt[j]    = soft_used(MEM_ADDR_W'(i_ra_col_bit[j]));
          run_col_nxt[j] = 1'b1;
        end
      end
    end

    // Spares beyond the parameters never leave free
    for (int i = 0; i < NR; i++) begin
      if (!ROW_EXIST[i]) begin
        rows_nxt[i]    = SPARE_RESET;
        run_row_nxt[i] = 1'b0;
      end
    end
    for (int j = 0; j < NC; j++) begin
      if (!COL_EXIST[j]) begin
        cols_nxt[j]    = SPARE_RESET;
        run_col_nxt[j] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r      <= {NR{SPARE_RESET}};
      cols_r      <= {NC{SPARE_RESET}};
      blame_row_r <= '0;
      blame_col_r <= '0;
      run_row_r   <= '0;
      run_col_r   <= '0;
      unrep_r     <= 1'b0;
    end else begin
      rows_r    <= rows_nxt;
      cols_r    <= cols_nxt;
      run_row_r <= run_row_nxt;
      run_col_r <= run_col_nxt;
      unrep_r   <= unrep_nxt;
      if (i_run_start) begin
        blame_row_r <= '0;
        blame_col_r <= '0;
      end else begin
        blame_row_r <= blame_row_r | i_blame_row;
        blame_col_r <= blame_col_r | i_blame_col;
      end
    end
  end

  // Column mask and spare counts, one cycle behind the spares
  always_comb begin
    col_mask_nxt      = '0;
    col_onehot_nxt    = '0;
    rows_free_cnt_nxt = '0;
    rows_used_cnt_nxt = '0;
    rows_ret_cnt_nxt  = '0;
    cols_free_cnt_nxt = '0;
    cols_used_cnt_nxt = '0;
    cols_ret_cnt_nxt  = '0;
    for (int i = 0; i < NR; i++) begin
      rows_free_cnt_nxt += SPARE_CNT_W'(ROW_EXIST[i] && (rows_r[i].state == SPARE_FREE));
      rows_used_cnt_nxt += SPARE_CNT_W'(ROW_EXIST[i] && (rows_r[i].state == SPARE_USED));
      rows_ret_cnt_nxt  += SPARE_CNT_W'(ROW_EXIST[i] && (rows_r[i].state == SPARE_RETIRED));
    end
    for (int j = 0; j < NC; j++) begin
      cols_free_cnt_nxt += SPARE_COL_CNT_W'(COL_EXIST[j] && (cols_r[j].state == SPARE_FREE));
      cols_used_cnt_nxt += SPARE_COL_CNT_W'(COL_EXIST[j] && (cols_r[j].state == SPARE_USED));
      cols_ret_cnt_nxt  += SPARE_COL_CNT_W'(COL_EXIST[j] && (cols_r[j].state == SPARE_RETIRED));
    end
    for (int b = 0; b < WIDTH; b++) begin
      for (int j = 0; j < NC; j++) begin
        if ((cols_r[j].state == SPARE_USED) &&
            (cols_r[j].target[MEM_BIT_W-1:0] == MEM_BIT_W'(b))) begin
          col_mask_nxt[b]      = 1'b1;
          col_onehot_nxt[j][b] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_mask_r      <= '0;
      col_onehot_r    <= '0;
      rows_free_cnt_r <= '0;
      rows_used_cnt_r <= '0;
      rows_ret_cnt_r  <= '0;
      cols_free_cnt_r <= '0;
      cols_used_cnt_r <= '0;
      cols_ret_cnt_r  <= '0;
    end else begin
      col_mask_r      <= col_mask_nxt;
      col_onehot_r    <= col_onehot_nxt;
      rows_free_cnt_r <= rows_free_cnt_nxt;
      rows_used_cnt_r <= rows_used_cnt_nxt;
      rows_ret_cnt_r  <= rows_ret_cnt_nxt;
      cols_free_cnt_r <= cols_free_cnt_nxt;
      cols_used_cnt_r <= cols_used_cnt_nxt;
      cols_ret_cnt_r  <= cols_ret_cnt_nxt;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < NR; i++) begin
      o_srow_en[i]   = (rows_r[i].state == SPARE_USED);
      o_srow_addr[i] = rows_r[i].target[AW-1:0];
      o_row_free[i]  = ROW_EXIST[i] && (rows_r[i].state == SPARE_FREE);
    end
    for (int j = 0; j < NC; j++) begin
      o_scol_en[j]  = (cols_r[j].state == SPARE_USED);
      o_scol_bit[j] = cols_r[j].target[MEM_BIT_W-1:0];
      o_col_free[j] = COL_EXIST[j] && (cols_r[j].state == SPARE_FREE);
    end
  end

  assign o_col_mask      = col_mask_r;
  assign o_col_onehot    = col_onehot_r;
  assign o_rows          = rows_r;
  assign o_cols          = cols_r;
  assign o_unrep         = unrep_r;
  assign o_blame_any     = |{blame_row_r, blame_col_r};

  always_comb begin
    o_unchecked = 1'b0;
    for (int i = 0; i < NR; i++) begin
      o_unchecked |= is_soft_used(rows_r[i].state, rows_r[i].origin) && !rows_r[i].dirty;
    end
    for (int j = 0; j < NC; j++) begin
      o_unchecked |= is_soft_used(cols_r[j].state, cols_r[j].origin) && !cols_r[j].dirty;
    end
  end
  assign o_rows_free_cnt = rows_free_cnt_r;
  assign o_rows_used_cnt = rows_used_cnt_r;
  assign o_rows_ret_cnt  = rows_ret_cnt_r;
  assign o_cols_free_cnt = cols_free_cnt_r;
  assign o_cols_used_cnt = cols_used_cnt_r;
  assign o_cols_ret_cnt  = cols_ret_cnt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_command : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_set, i_apply, i_clear_soft, i_run_start}));
  a_new_run_starts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_run_new |-> i_run_start);
  logic [NR-1:0] row_retired;
  logic [NR-1:0] row_retired_nxt;
  logic [NC-1:0] col_retired;
  logic [NC-1:0] col_retired_nxt;
  always_comb begin
    for (int i = 0; i < NR; i++) begin
      row_retired[i]     = (rows_r[i].state == SPARE_RETIRED);
      row_retired_nxt[i] = (rows_nxt[i].state == SPARE_RETIRED);
    end
    for (int j = 0; j < NC; j++) begin
      col_retired[j]     = (cols_r[j].state == SPARE_RETIRED);
      col_retired_nxt[j] = (cols_nxt[j].state == SPARE_RETIRED);
    end
  end
  a_clear_keeps_retired : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear_soft |-> ((row_retired & ~row_retired_nxt) == '0) &&
                     ((col_retired & ~col_retired_nxt) == '0));
  a_run_spares_soft : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((run_row_r & ~o_srow_en) == '0) && ((run_col_r & ~o_scol_en) == '0));
  a_row_unused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_srow_en & ~ROW_EXIST) == '0);
  a_col_unused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_scol_en & ~COL_EXIST) == '0);

  // A retired spare never matches an address; the column vectors follow
  // the spares one cycle later
  for (genvar i = 0; i < NR; i++) begin : g_row_assert
    a_retired_row_off : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rows_r[i].state == SPARE_RETIRED) |-> !o_srow_en[i]);
  end
  for (genvar j = 0; j < NC; j++) begin : g_col_assert
    a_retired_col_off : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cols_r[j].state == SPARE_RETIRED) |-> !o_scol_en[j]);
    a_retired_col_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (cols_r[j].state == SPARE_RETIRED) |=> (col_onehot_r[j] == '0));
  end
`endif

endmodule
