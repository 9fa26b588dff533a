// =============================================================================
// kd_cov_ep.sv : endpoint SHIFT shape and mode cover points
// =============================================================================

module kd_cov_ep
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_shift_start,
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [SCAN_LEN_W-1:0]   i_length,
  input  ep_mode_e                i_mode,
  input  logic [CI_W-1:0]         i_ci,
  input  logic [W_W-1:0]          i_warm,
  input  logic                    i_cmask,
  input  logic                    i_mode_change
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

  // Compressed SHIFT accepted
  covergroup cg_ep_comp_shift;
    cp_ci: coverpoint i_ci {
      bins ci1 = {1};
      bins ci2 = {2};
      bins ci3 = {3};
      bins ci4 = {4};
      bins ci5 = {5};
      bins ci6 = {6};
      bins ci7 = {7};
      bins ci8 = {8};
    }
    cp_warm: coverpoint i_warm {
      bins w0  = {0};
      bins w63 = {63};
    }
    cp_cmask: coverpoint i_cmask {
      bins absent  = {1'b0};
      bins present = {1'b1};
    }
  endgroup

  cg_ep_shift      cg_ep_shift_inst      = new();
  cg_ep_comp_shift cg_ep_comp_shift_inst = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_shift_start) begin
      cg_ep_shift_inst.sample();
      if (i_mode == EP_MODE_COMP) begin
        cg_ep_comp_shift_inst.sample();
      end
    end
  end

  // Mode changes, which also clear the logs
  c_mode_to_comp: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_change && (i_mode == EP_MODE_UNCOMP));
  c_mode_to_uncomp: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mode_change && (i_mode == EP_MODE_COMP));

endmodule

bind kd_scan_ep kd_cov_ep u_cov_ep (
  .i_clk         (i_clk),
  .i_rst_n       (rst_n),
  .i_shift_start (shift_start),
  .i_chains      (chains),
  .i_length      (length),
  .i_mode        (mode),
  .i_ci          (ci),
  .i_warm        (warm),
  .i_cmask       (u_parse.hdr_cmask_r),
  .i_mode_change (mode_change)
);
