// =============================================================================
// kd_cov_ep.sv : endpoint chain count and chain length cover points
// =============================================================================

module kd_cov_ep
  import kd_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_shift_start,
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [SCAN_LEN_W-1:0]   i_length
);

  covergroup cg_ep_shift;
    cp_chains: coverpoint i_chains {
      bins e1  = {1};
      bins e2  = {2};
      bins e31 = {31};
      bins e32 = {32};
      bins e33 = {33};
      bins e63 = {63};
      bins e64 = {64};
    }
    cp_length: coverpoint i_length {
      bins l1     = {1};
      bins l31    = {31};
      bins l32    = {32};
      bins l33    = {33};
      bins l1000  = {1000};
      bins l65535 = {65535};
    }
  endgroup

  cg_ep_shift cg_ep_shift_inst = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_shift_start) begin
      cg_ep_shift_inst.sample();
    end
  end

endmodule

bind kd_scan_ep_parse kd_cov_ep u_cov_ep (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_shift_start (o_shift_start),
  .i_chains      (o_chains),
  .i_length      (o_length)
);
