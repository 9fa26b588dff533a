// =============================================================================
// kd_ram_1r1w.sv : one-read one-write synchronous RAM wrapper
// =============================================================================

module kd_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned AW   = $clog2(DEPTH)
) (
  input  logic             i_clk,
  // Read flag of the macro path only; unused by the behavioural array
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             i_wen,
  input  logic [AW-1:0]    i_waddr,
  input  logic [WIDTH-1:0] i_wdata,
  input  logic             i_ren,
  input  logic [AW-1:0]    i_raddr,
  output logic [WIDTH-1:0] o_rdata
);

  // Behavioural array, the simulation default. A read of the address written
  // in the same cycle returns the old word.
  // The array, the read data and the hold register have no reset. A user
  // reads them only after a read it issued since reset.
  // Unused when macros are tiled; kept here so its hierarchical path stays
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem [DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Implementation choice
  // ===========================================================================
  // KD_ASAP7_MACROS tiles fakeregfile_128x64 macros for arrays above the
  // flow's flop limit (SYNTH_MEMORY_MAX_BITS); smaller arrays stay flops.
`ifdef KD_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit          USE_MACRO     = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit          USE_MACRO     = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef KD_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // ASAP7 fakeregfile tiles
    // -------------------------------------------------------------------------
    localparam int unsigned M_DEPTH = 128;
    localparam int unsigned M_WIDTH = 64;
    localparam int unsigned M_AW    = $clog2(M_DEPTH);
    localparam int unsigned ROWS    = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int unsigned COLS    = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int unsigned ROW_W   = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W+M_AW-1:0]             waddr_pad;
    logic [ROW_W+M_AW-1:0]             raddr_pad;
    logic [ROW_W-1:0]                  wrow;
    logic [ROW_W-1:0]                  rrow;
    logic [COLS*M_WIDTH-1:0]           wdata_pad;
    logic [ROWS-1:0][COLS*M_WIDTH-1:0] tile_rdata;
    logic                              rd_r;
    logic [ROW_W-1:0]                  rd_row_r;
    logic [WIDTH-1:0]                  hold_r;

    assign waddr_pad = (ROW_W + M_AW)'(i_waddr);
    assign raddr_pad = (ROW_W + M_AW)'(i_raddr);
    assign wrow      = waddr_pad[M_AW +: ROW_W];
    assign rrow      = raddr_pad[M_AW +: ROW_W];
    assign wdata_pad = (COLS * M_WIDTH)'(i_wdata);

    // Same-address read and write relies on the macro reading the old word
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
          .wclk      (i_clk),
          .wen_in    (i_wen && (wrow == ROW_W'(r))),
          .waddr_in  (waddr_pad[M_AW-1:0]),
          .wdata_in  (wdata_pad[c*M_WIDTH +: M_WIDTH]),
          .wmask_in  ({M_WIDTH{1'b1}}),
          .rclk      (i_clk),
          .ren_in    (i_ren && (rrow == ROW_W'(r))),
          .raddr_in  (raddr_pad[M_AW-1:0]),
          .rdata_out (tile_rdata[r][c*M_WIDTH +: M_WIDTH])
        );
      end
    end

    // The macro output is undefined after an idle cycle, so a hold register
    // keeps the wrapper's read-data-holds contract
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_r <= 1'b0;
      end else begin
        rd_r <= i_ren;
      end
    end

    // Hold data needs no reset: it is read only through rd_r or after a read
    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
      if (i_ren) begin
        rd_row_r <= rrow;
      end
    end

    always_comb begin
      o_rdata = hold_r;
      if (rd_r) begin
        o_rdata = tile_rdata[rd_row_r][WIDTH-1:0];
      end
    end
`endif
  end else begin : g_array
    always_ff @(posedge i_clk) begin
      if (i_wen) begin
        mem[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_ren) begin
        o_rdata <= mem[i_raddr];
      end
    end
  end

endmodule
