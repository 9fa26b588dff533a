// =============================================================================
// kd_scan_ep_misr.sv : logic BIST signature register
// =============================================================================

module kd_scan_ep_misr
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  input  logic                    i_clear,
  input  logic                    i_enable,
  input  logic [CO-1:0]           i_compact,
  output logic [MISR_W-1:0]       o_misr
);

  logic [MISR_W-1:0]  misr_r;
  logic [MISR_W-1:0]  misr_nxt;
  logic [MISR_W-1:0]  inject;

  // ===========================================================================
  // Next state
  // ===========================================================================
  // Shift towards cell 31; cell 31 feeds back into the taps of MISR_POLY and
  // compacted bit j enters cell MISR_IN_STEP*j
  always_comb begin
    inject = '0;
    for (int j = 0; j < CO; j++) begin
      inject[MISR_IN_STEP*j] = i_compact[j];
    end
    misr_nxt = {misr_r[MISR_W-2:0], 1'b0} ^ (MISR_POLY[MISR_W-1:0] & {MISR_W{misr_r[MISR_W-1]}}) ^
               inject;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      misr_r <= '0;
    end else if (i_clear) begin
      misr_r <= '0;
    end else if (i_enable) begin
      misr_r <= misr_nxt;
    end
  end

  assign o_misr = misr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_clear_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_clear && i_enable));
  a_hold_disabled : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_clear && !i_enable) |=> $stable(misr_r));
  a_poly_feedback : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_enable && (i_compact == '0) && (misr_r == {1'b1, {(MISR_W-1){1'b0}}})) |=>
    (misr_r == MISR_POLY[MISR_W-1:0]));
`endif

endmodule
