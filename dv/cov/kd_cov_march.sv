// =============================================================================
// kd_cov_march.sv : March element cover points
// =============================================================================

module kd_cov_march
  import kd_pkg::*;
  import kd_mbist_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,
  input  logic          i_issue,
  input  march_order_e  i_order,
  input  logic          i_read,
  input  logic          i_invert,
  input  background_e   i_bg
);

  march_op_e  op;

  assign op = march_op_e'({i_read, i_invert});

  covergroup cg_march;
    cp_order: coverpoint i_order {
      bins up     = {ORDER_UP};
      bins down   = {ORDER_DOWN};
      bins either = {ORDER_EITHER};
    }
    cp_op: coverpoint op {
      bins w0 = {MOP_W0};
      bins w1 = {MOP_W1};
      bins r0 = {MOP_R0};
      bins r1 = {MOP_R1};
    }
    cp_bg: coverpoint i_bg {
      bins solid        = {BG_SOLID};
      bins checkerboard = {BG_CHECKERBOARD};
      bins row_stripe   = {BG_ROW_STRIPE};
      bins col_stripe   = {BG_COL_STRIPE};
    }
    x_order_op_bg: cross cp_order, cp_op, cp_bg;
  endgroup

  cg_march cg_march_inst = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_issue) begin
      cg_march_inst.sample();
    end
  end

endmodule

bind kd_mbist_ctrl kd_cov_march u_cov_march (
  .i_clk    (i_clk),
  .i_rst_n  (i_rst_n),
  .i_issue  (seq_valid && (state_r == S_MARCH)),
  .i_order  (ucode[seq_elem].order),
  .i_read   (seq_read),
  .i_invert (seq_invert),
  .i_bg     (bg)
);
