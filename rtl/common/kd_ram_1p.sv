// =============================================================================
// kd_ram_1p.sv : one-port synchronous RAM wrapper
// =============================================================================

module kd_ram_1p #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned AW   = $clog2(DEPTH)
) (
  input  logic             i_clk,
  // Read flag of the macro path only; unused by the behavioural array
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic             i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic             i_en,
  input  logic             i_we,
  input  logic [AW-1:0]    i_addr,
  input  logic [WIDTH-1:0] i_wdata,
  output logic [WIDTH-1:0] o_rdata
);

  // Behavioural array, the simulation default. Read data holds until the
  // next read.
  // The array, the read data and the hold register have no reset. A user
  // reads them only after a read it issued since reset.
  // Unused when macros are tiled; kept here so its hierarchical path stays
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WIDTH-1:0] mem [DEPTH];
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Implementation choice
  // ===========================================================================
  // KD_ASAP7_MACROS tiles fakeram7_2048x39 macros for arrays above the flow's
  // flop limit (SYNTH_MEMORY_MAX_BITS); smaller arrays stay flops.
`ifdef KD_ASAP7_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit          USE_MACRO     = (DEPTH * WIDTH) > FLOP_MAX_BITS;
`else
  localparam bit          USE_MACRO     = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef KD_ASAP7_MACROS
    // -------------------------------------------------------------------------
    // ASAP7 fakeram tiles
    // -------------------------------------------------------------------------
    localparam int unsigned M_DEPTH = 2048;
    localparam int unsigned M_WIDTH = 39;
    localparam int unsigned M_AW    = $clog2(M_DEPTH);
    localparam int unsigned ROWS    = (DEPTH + M_DEPTH - 1) / M_DEPTH;
    localparam int unsigned COLS    = (WIDTH + M_WIDTH - 1) / M_WIDTH;
    localparam int unsigned ROW_W   = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROW_W+M_AW-1:0]          addr_pad;
    logic [ROW_W-1:0]               row;
    logic [COLS*M_WIDTH-1:0]        wdata_pad;
    logic [ROWS-1:0][COLS*M_WIDTH-1:0] tile_rdata;
    logic                           rd_r;
    logic [ROW_W-1:0]               rd_row_r;
    logic [WIDTH-1:0]               hold_r;

    assign addr_pad  = (ROW_W + M_AW)'(i_addr);
    assign row       = addr_pad[M_AW +: ROW_W];
    assign wdata_pad = (COLS * M_WIDTH)'(i_wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeram7_2048x39 u_macro (
          .clk     (i_clk),
          .ce_in   (i_en && (row == ROW_W'(r))),
          .we_in   (i_we),
          .addr_in (addr_pad[M_AW-1:0]),
          .wd_in   (wdata_pad[c*M_WIDTH +: M_WIDTH]),
          .rd_out  (tile_rdata[r][c*M_WIDTH +: M_WIDTH])
        );
      end
    end

    // The macro output is undefined after a write or an idle cycle, so a hold
    // register keeps the wrapper's read-data-holds contract
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rd_r <= 1'b0;
      end else begin
        rd_r <= i_en && !i_we;
      end
    end

    // Hold data needs no reset: it is read only through rd_r or after a read
    always_ff @(posedge i_clk) begin
      hold_r <= o_rdata;
      if (i_en && !i_we) begin
        rd_row_r <= row;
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
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        o_rdata <= mem[i_addr];
      end
    end
  end

endmodule
