// =============================================================================
// kd_cov_ep_unknown.sv : compressed-mode unknown unload cover points
// =============================================================================

// The endpoint cannot tell an unknown unload bit from a known one, so this
// module is bound to the compressed bench and reads the core model's unknown
// flags beside the endpoint's own compare inputs.
module kd_cov_ep_unknown
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  ep_mode_e                i_mode,
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [MAX_CHAINS-1:0]   i_block,
  input  logic                    i_cmp_valid,
  input  logic [MAX_CHAINS-1:0]   i_cmp_mask,
  input  logic [MAX_CHAINS-1:0]   i_unknown
);

  logic [MAX_CHAINS-1:0]  live;
  logic [MAX_CHAINS-1:0]  unmasked;
  logic                   compare;

  // Unload bits taken into a compressed compare
  assign compare = i_cmp_valid && (i_mode == EP_MODE_COMP);

  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) begin
      live[c]     = i_unknown[c] && (CHAIN_CNT_W'(c) < i_chains);
      unmasked[c] = (CMP_COLUMN[c] & i_cmp_mask[CO-1:0]) != '0;
    end
  end

  c_unknown_blocked: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    compare && ((live & i_block) != '0));
  c_unknown_masked: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    compare && ((live & ~i_block & ~unmasked) != '0));

endmodule

bind tb_kd_scan_ep_comp kd_cov_ep_unknown u_cov_ep_unknown (
  .i_clk       (clk),
  .i_rst_n     (rst_n),
  .i_mode      (u_dut.mode),
  .i_chains    (u_dut.chains),
  .i_block     (u_dut.block),
  .i_cmp_valid (u_dut.cmp_valid),
  .i_cmp_mask  (u_dut.cmp_mask),
  .i_unknown   (scan_out_x)
);
