// =============================================================================
// fakeregfile_128x64.v : simulation model of the ASAP7 1R1W register file
// =============================================================================

`timescale 1ns / 1ps

module fakeregfile_128x64 (
  input  wire        wclk,
  input  wire        wen_in,
  input  wire [6:0]  waddr_in,
  input  wire [63:0] wdata_in,
  input  wire [63:0] wmask_in,
  input  wire        rclk,
  input  wire        ren_in,
  input  wire [6:0]  raddr_in,
  output reg  [63:0] rdata_out
);

  reg [63:0] mem [0:127];
  integer    i;

  // Write through the bit mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (i = 0; i < 128; i = i + 1) begin
        mem[i] <= 64'bx;
      end
    end
  end

  // A read of the word written at the same edge returns the old word. The
  // output is X in every cycle that follows no read.
  always @(posedge rclk) begin
    rdata_out <= 64'bx;
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
