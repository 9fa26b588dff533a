// =============================================================================
// kd_lock_sram.sv : fault-free SRAM with read latency and write count
// =============================================================================

`timescale 1ns / 1ps

module kd_lock_sram #(
  parameter int unsigned DEPTH  = 64,
  parameter int unsigned WIDTH  = 8,
  parameter int unsigned RD_LAT = 1,
  localparam int unsigned AW    = $clog2(DEPTH)
) (
  input  logic             i_clk,
  input  logic             i_en,
  input  logic             i_we,
  input  logic [AW-1:0]    i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0]             mem [DEPTH];
  logic [RD_LAT-1:0][WIDTH-1:0] pipe_r;
  longint unsigned              writes = 0;

  // Read data is valid RD_LAT cycles after the read; garbage otherwise
  always @(posedge i_clk) begin
    logic [WIDTH-1:0] d;
    d = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
      writes++;
    end else if (i_en) begin
      d = mem[i_addr];
    end
    pipe_r[0] <= d;
    for (int k = 1; k < RD_LAT; k++) pipe_r[k] <= pipe_r[k-1];
  end

  assign o_rdata = pipe_r[RD_LAT-1];

endmodule
