// =============================================================================
// kd_mem_sram.sv : SRAM model with spares and faults
// =============================================================================

module kd_mem_sram #(
  parameter int unsigned DEPTH      = 64,
  parameter int unsigned WIDTH      = 8,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 0,
  parameter int unsigned SPARE_COLS = 0,
  parameter int unsigned AW         = $clog2(DEPTH)
) (
  input  logic                                          i_clk,
  input  logic [6:0]                                    i_id,
  input  logic                                          i_en,
  input  logic                                          i_we,
  input  logic [AW-1:0]                                 i_addr,
  input  logic [WIDTH-1:0]                              i_wdata,
  output logic [WIDTH-1:0]                              o_rdata,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0]             i_srow_en,
  input  logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]     i_srow_addr,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0]             i_scol_en,
  input  logic [kd_pkg::MAX_SPARE_COLS-1:0][7:0]        i_scol_bit
);

  // One class per geometry keeps the generated model small
  /* verilator no_inline_module */

  import kd_pkg::*;
  import kd_mem_ref_pkg::*;

  kd_mem_img  img;
  logic [WIDTH-1:0] pipe [RD_LAT];

  // The id is a port so that equal geometries share one model class;
  // registration waits for the strap to settle
  initial begin
    img = new(DEPTH, WIDTH, RD_LAT, SPARE_ROWS, SPARE_COLS);
    for (int i = 0; i < int'(RD_LAT); i++) pipe[i] = '0;
    #0.1;
    img.fill(int'(i_id) * 7919 + 1);
    imgs[i_id] = img;
  end

  // ===========================================================================
  // Access
  // ===========================================================================
  // Selects are sampled with the request; a read returns RD_LAT cycles later
  always @(posedge i_clk) begin
    sel_t  s;
    word_t d;
    s = '0;
    for (int i = 0; i < int'(MAX_SPARE_ROWS); i++) begin
      s.srow_en[i]   = i_srow_en[i];
      s.srow_addr[i] = MEM_ADDR_W'(i_srow_addr[i]);
    end
    s.scol_en  = i_scol_en;
    s.scol_bit = i_scol_bit;
    img.cur_sel = s;
    for (int i = int'(RD_LAT) - 1; i > 0; i--) pipe[i] <= pipe[i-1];
    if (i_en && i_we) begin
      img.write(int'(i_addr), word_t'(i_wdata), s);
      pipe[0] <= WIDTH'({5{$urandom()}});
    end else if (i_en) begin
      d = img.read(int'(i_addr), s);
      pipe[0] <= d[WIDTH-1:0];
    end else begin
      pipe[0] <= WIDTH'({5{$urandom()}});
    end
  end

  assign o_rdata = pipe[RD_LAT-1];

endmodule
