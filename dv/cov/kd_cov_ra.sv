// =============================================================================
// kd_cov_ra.sv : redundancy analysis outcome cover points
// =============================================================================

module kd_cov_ra
  import kd_pkg::*;
(
  input  logic  i_clk,
  input  logic  i_rst_n,
  input  logic  i_done,
  input  logic  i_unrepairable,
  input  logic  i_any_spare,
  input  logic  i_alloc_spare,
  input  logic  i_must_row,
  input  logic  i_must_col,
  input  logic  i_fail_now,
  input  logic  i_table_full,
  input  logic  i_clear,
  input  logic  i_spare_taken
);

  logic  retired_r;

  // Retired spares of the run in progress
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      retired_r <= 1'b0;
    end else if (i_clear) begin
      retired_r <= i_spare_taken;
    end
  end

  c_ra_no_fail: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_done) && !i_unrepairable && !i_any_spare);
  c_ra_must_repair_row: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_must_row && !i_fail_now);
  c_ra_must_repair_col: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_must_col && !i_fail_now);
  c_ra_final_alloc: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_done) && !i_unrepairable && i_alloc_spare);
  c_ra_unrepairable: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_done) && i_unrepairable);
  c_ra_table_overflow: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_table_full);
  c_ra_spare_not_free: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear && i_spare_taken);
  c_ra_retired_spare_repair: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_done) && retired_r && !i_unrepairable && i_any_spare);

endmodule

bind kd_ra kd_cov_ra u_cov_ra (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_done         (o_done),
  .i_unrepairable (o_unrepairable),
  .i_any_spare    ((o_row_use != '0) || (o_col_use != '0)),
  .i_alloc_spare  ((alloc_row_use != '0) || (alloc_col_use != '0)),
  .i_must_row     (take_row),
  .i_must_col     (take_col != '0),
  .i_fail_now     (fail_now),
  .i_table_full   ((ins & ~ins_slot_ok) != '0),
  .i_clear        (i_clear),
  .i_spare_taken  (((i_row_free & ROW_MASK) != ROW_MASK) || ((i_col_free & COL_MASK) != COL_MASK))
);
