// =============================================================================
// kd_fuse_array_model.sv : plain eFuse array answering word reads
// =============================================================================

module kd_fuse_array_model (
  input  logic                          i_clk,
  input  logic [kd_pkg::FUSE_AW-1:0]    i_addr,
  input  logic [kd_pkg::FUSE_BIT_W-1:0] i_bit,
  input  logic                          i_read,
  input  logic                          i_prog,
  output logic [kd_pkg::DATA_W-1:0]     o_rdata
);

  import kd_pkg::*;

  // Blank by declaration, so a test may write words at time zero
  logic [DATA_W-1:0] words [FUSE_WORDS] = '{default: '0};
  longint unsigned   reads    = 0;
  longint unsigned   programs = 0;

  task automatic set_word(input int unsigned address, input logic [DATA_W-1:0] value);
    words[address] = value;
  endtask

  // Read data follows the address while read is high, so any access time fits
  assign o_rdata = i_read ? words[i_addr] : '0;

  // A programmed bit blows once per rising edge of the program strobe
  logic prog_q = 1'b0;
  logic read_q = 1'b0;
  always @(posedge i_clk) begin
    prog_q <= i_prog;
    read_q <= i_read;
    if (i_read && !read_q) reads <= reads + 1;
    if (i_prog && !prog_q) begin
      words[i_addr][i_bit] <= 1'b1;
      programs <= programs + 1;
    end
  end

endmodule
