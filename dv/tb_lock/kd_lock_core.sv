// =============================================================================
// kd_lock_core.sv : core model, one flop per scan chain
// =============================================================================

`timescale 1ns / 1ps

module kd_lock_core (
  input  logic                          i_clk,
  input  logic                          i_scan_en,
  input  logic                          i_shift_en,
  input  logic                          i_cap_en,
  input  logic [kd_pkg::MAX_CHAINS-1:0] i_scan_in,
  output logic [kd_pkg::MAX_CHAINS-1:0] o_scan_out
);

  longint unsigned shifts   = 0;
  longint unsigned captures = 0;

  initial o_scan_out = '0;

  // Capture loads the inverted chain so captured values differ from shifted ones
  always @(posedge i_clk) begin
    if (i_scan_en && i_shift_en) begin
      o_scan_out <= i_scan_in;
      shifts++;
    end else if (i_cap_en) begin
      o_scan_out <= ~o_scan_out;
      captures++;
    end
  end

endmodule
