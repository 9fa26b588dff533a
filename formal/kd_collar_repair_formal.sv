// =============================================================================
// kd_collar_repair_formal.sv : retired spare exclusion harness
// =============================================================================

module kd_collar_repair_formal
  import kd_pkg::*;
  import kd_mbist_pkg::*;
#(
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned AW         = 4,
  parameter int unsigned SPARE_ROWS = 2,
  parameter int unsigned SPARE_COLS = 2
) (
  input  logic                                      i_clk,
  input  logic                                      i_rst_n,
  input  logic                                      i_set,
  input  logic                                      i_set_is_col,
  input  logic [2:0]                                i_set_index,
  input  spare_state_e                              i_set_state,
  input  spare_origin_e                             i_set_origin,
  input  logic [MEM_ADDR_W-1:0]                     i_set_target,
  input  logic                                      i_apply,
  input  logic                                      i_clear_soft,
  input  logic                                      i_run_start,
  input  logic [MAX_SPARE_ROWS-1:0]                 i_blame_row,
  input  logic [MAX_SPARE_COLS-1:0]                 i_blame_col,
  input  logic                                      i_ra_done,
  input  logic                                      i_ra_unrep,
  input  logic [MAX_SPARE_ROWS-1:0]                 i_ra_row_use,
  input  logic [MAX_SPARE_ROWS-1:0][AW-1:0]         i_ra_row_addr,
  input  logic [MAX_SPARE_COLS-1:0]                 i_ra_col_use,
  input  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0]  i_ra_col_bit,
  input  logic [AW-1:0]                             i_addr
);

  localparam int unsigned NR = MAX_SPARE_ROWS;
  localparam int unsigned NC = MAX_SPARE_COLS;

  logic [NR-1:0]                 srow_en;
  logic [NR-1:0][AW-1:0]         srow_addr;
  logic [NC-1:0]                 scol_en;
  logic [NC-1:0][MEM_BIT_W-1:0]  scol_bit;
  logic [WIDTH-1:0]              col_mask;
  logic [NC-1:0][WIDTH-1:0]      col_onehot;
  logic [NR-1:0]                 row_free;
  logic [NC-1:0]                 col_free;
  spare_t [NR-1:0]               rows;
  spare_t [NC-1:0]               cols;
  logic                          unrep;
  logic                          blame_any;
  logic [SPARE_CNT_W-1:0]        rows_free_cnt;
  logic [SPARE_CNT_W-1:0]        rows_used_cnt;
  logic [SPARE_CNT_W-1:0]        rows_ret_cnt;
  logic [SPARE_COL_CNT_W-1:0]    cols_free_cnt;
  logic [SPARE_COL_CNT_W-1:0]    cols_used_cnt;
  logic [SPARE_COL_CNT_W-1:0]    cols_ret_cnt;

  kd_collar_repair #(
    .WIDTH      (WIDTH),
    .AW         (AW),
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
  ) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_set           (i_set),
    .i_set_is_col    (i_set_is_col),
    .i_set_index     (i_set_index),
    .i_set_state     (i_set_state),
    .i_set_origin    (i_set_origin),
    .i_set_target    (i_set_target),
    .i_apply         (i_apply),
    .i_clear_soft    (i_clear_soft),
    .i_run_start     (i_run_start),
    .i_blame_row     (i_blame_row),
    .i_blame_col     (i_blame_col),
    .i_ra_done       (i_ra_done),
    .i_ra_unrep      (i_ra_unrep),
    .i_ra_row_use    (i_ra_row_use),
    .i_ra_row_addr   (i_ra_row_addr),
    .i_ra_col_use    (i_ra_col_use),
    .i_ra_col_bit    (i_ra_col_bit),
    .o_srow_en       (srow_en),
    .o_srow_addr     (srow_addr),
    .o_scol_en       (scol_en),
    .o_scol_bit      (scol_bit),
    .o_col_mask      (col_mask),
    .o_col_onehot    (col_onehot),
    .o_row_free      (row_free),
    .o_col_free      (col_free),
    .o_rows          (rows),
    .o_cols          (cols),
    .o_unrep         (unrep),
    .o_blame_any     (blame_any),
    .o_rows_free_cnt (rows_free_cnt),
    .o_rows_used_cnt (rows_used_cnt),
    .o_rows_ret_cnt  (rows_ret_cnt),
    .o_cols_free_cnt (cols_free_cnt),
    .o_cols_used_cnt (cols_used_cnt),
    .o_cols_ret_cnt  (cols_ret_cnt)
  );

  // The column mask and one-hot vectors are registered from the spares, so
  // they are compared with the column states of the cycle before
  logic [NC-1:0] col_retired_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_retired_r <= '0;
    end else begin
      for (int j = 0; j < NC; j++) begin
        col_retired_r[j] <= (cols[j].state == SPARE_RETIRED);
      end
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    assume ({1'b0, i_set} + {1'b0, i_apply} + {1'b0, i_clear_soft} + {1'b0, i_run_start} <= 2'd1);
    assume (i_set_state != spare_state_e'(2'd3));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      for (int i = 0; i < NR; i++) begin
        if (rows[i].state == SPARE_RETIRED) begin
          assert (!srow_en[i]);
          assert (!(srow_en[i] && (srow_addr[i] == i_addr)));
        end
      end
      for (int j = 0; j < NC; j++) begin
        if (cols[j].state == SPARE_RETIRED) begin
          assert (!scol_en[j]);
        end
        if (col_retired_r[j]) begin
          assert (col_onehot[j] == '0);
        end
      end
    end
  end
`endif

endmodule
