// =============================================================================
// kd_lock_sram.sv : SRAM with spares, stuck cells and write count
// =============================================================================

`timescale 1ns / 1ps

module kd_lock_sram #(
  parameter int unsigned DEPTH      = 64,
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 0,
  parameter int unsigned SPARE_COLS = 0,
  localparam int unsigned AW        = $clog2(DEPTH)
) (
  input  logic                                      i_clk,
  input  logic                                      i_en,
  input  logic                                      i_we,
  input  logic [AW-1:0]                             i_addr,
  input  logic [WIDTH-1:0]                          i_wdata,
  output logic [WIDTH-1:0]                          o_rdata,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0]         i_srow_en,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0] i_srow_addr,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0]         i_scol_en,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0][7:0]    i_scol_bit
);

  // A stuck cell sits in a main row (spare -1) or in a spare row
  typedef struct {
    int          spare;
    int unsigned row;
    int unsigned bitpos;
    logic        value;
  } stuck_t;

  logic [WIDTH-1:0]             mem      [DEPTH];
  logic [WIDTH-1:0]             srow_mem [kd_pkg::MAX_SPARE_ROWS];
  logic [DEPTH-1:0]             scol_mem [kd_pkg::MAX_SPARE_COLS];
  logic [RD_LAT-1:0][WIDTH-1:0] pipe_r;
  longint unsigned              writes = 0;
  stuck_t                       stuck [$];

  function automatic void add_stuck(input int spare, input int unsigned row,
                                    input int unsigned bitpos, input logic value);
    stuck_t s;
    s.spare  = spare;
    s.row    = row;
    s.bitpos = bitpos;
    s.value  = value;
    stuck.push_back(s);
  endfunction

  function automatic void clear_stuck();
    stuck.delete();
  endfunction

  function automatic int srow_hit(input logic [AW-1:0] addr);
    for (int i = 0; i < int'(SPARE_ROWS); i++)
      if (i_srow_en[i] && i_srow_addr[i] == addr) return i;
    return -1;
  endfunction

  function automatic logic [WIDTH-1:0] read_word(input logic [AW-1:0] addr);
    logic [WIDTH-1:0] d;
    int               r;
    r = srow_hit(addr);
    d = (r >= 0) ? srow_mem[r] : mem[addr];
    foreach (stuck[i])
      if (stuck[i].spare == r && (r >= 0 || stuck[i].row == int'(addr)))
        d[stuck[i].bitpos] = stuck[i].value;
    if (r < 0)
      for (int j = 0; j < int'(SPARE_COLS); j++)
        if (i_scol_en[j] && i_scol_bit[j] < WIDTH) d[i_scol_bit[j]] = scol_mem[j][addr];
    return d;
  endfunction

  function automatic void write_word(input logic [AW-1:0] addr, input logic [WIDTH-1:0] data);
    int r;
    r = srow_hit(addr);
    if (r >= 0) begin
      srow_mem[r] = data;
      return;
    end
    mem[addr] = data;
    for (int j = 0; j < int'(SPARE_COLS); j++)
      if (i_scol_en[j] && i_scol_bit[j] < WIDTH) scol_mem[j][addr] = data[i_scol_bit[j]];
  endfunction

  // Read data is valid RD_LAT cycles after the read; garbage otherwise
  always @(posedge i_clk) begin
    logic [WIDTH-1:0] d;
    d = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom});
    if (i_en && i_we) begin
      write_word(i_addr, i_wdata);
      writes++;
    end else if (i_en) begin
      d = read_word(i_addr);
    end
    pipe_r[0] <= d;
    for (int k = 1; k < RD_LAT; k++) pipe_r[k] <= pipe_r[k-1];
  end

  assign o_rdata = pipe_r[RD_LAT-1];

endmodule
