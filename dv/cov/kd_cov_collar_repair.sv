// =============================================================================
// kd_cov_collar_repair.sv : spare retirement cover points
// =============================================================================

module kd_cov_collar_repair
  import kd_mbist_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic [SPARE_CNT_W-1:0]      i_rows_ret,
  input  logic [SPARE_CNT_W-1:0]      i_rows_ret_nxt,
  input  logic [SPARE_COL_CNT_W-1:0]  i_cols_ret,
  input  logic [SPARE_COL_CNT_W-1:0]  i_cols_ret_nxt
);

  c_retire_spare_row: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rows_ret_nxt > i_rows_ret);
  c_retire_spare_col: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cols_ret_nxt > i_cols_ret);

endmodule

bind kd_collar_repair kd_cov_collar_repair u_cov_collar_repair (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_rows_ret     (rows_ret_cnt_r),
  .i_rows_ret_nxt (rows_ret_cnt_nxt),
  .i_cols_ret     (cols_ret_cnt_r),
  .i_cols_ret_nxt (cols_ret_cnt_nxt)
);
