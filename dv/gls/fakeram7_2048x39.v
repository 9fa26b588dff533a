// =============================================================================
// fakeram7_2048x39.v : simulation model of the ASAP7 one-port fakeram
// =============================================================================

`timescale 1ns / 1ps

module fakeram7_2048x39 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [10:0] addr_in,
  input  wire [38:0] wd_in,
  output reg  [38:0] rd_out
);

  reg [38:0] mem [0:2047];
  integer    i;

  // The read port is only defined in the cycle after a read, so every other
  // cycle drives X to catch a user that samples it.
  always @(posedge clk) begin
    rd_out <= 39'bx;
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      // Unknown write enable or address: any word may have changed
      for (i = 0; i < 2048; i = i + 1) begin
        mem[i] <= 39'bx;
      end
    end
  end

endmodule
