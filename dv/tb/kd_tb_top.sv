// =============================================================================
// kd_tb_top.sv : quadrant testbench, kd_top instances on one TAP chain
// =============================================================================

module kd_tb_top #(
  parameter int unsigned NUM_QUADS = 4
) ();

  import kd_pkg::*;

  // ===========================================================================
  // Clock
  // ===========================================================================
  // 384 MHz; quadrants other than 0 can be stopped to save simulation time
  localparam realtime CLK_HALF = 1.302ns;

  logic                 clk = 1'b0;
  logic [NUM_QUADS-1:0] clk_en = '1;
  logic [NUM_QUADS-1:0] qclk;
  longint unsigned      cycle = 0;

  always #(CLK_HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Enables change only while the clock is low, so no gated edge is cut
  task automatic set_clk_en(input int unsigned q, input logic value);
    @(negedge clk);
    clk_en[q] = value;
  endtask

  assign qclk = {NUM_QUADS{clk}} & clk_en;

  // ===========================================================================
  // Resets
  // ===========================================================================
  // Power-on reset falls just after time zero, so asynchronous resets see an
  // edge and clear state that starts random
  logic [NUM_QUADS-1:0] por_n = '1;
  logic [NUM_QUADS-1:0] rst_n = '1;

  initial begin
    #(0.1ns);
    por_n = '0;
    rst_n = '0;
  end

  // Assertion is asynchronous: at an arbitrary point inside the cycle
  task automatic assert_reset(input int unsigned q, input bit power_on);
    #(0.37ns);
    rst_n[q] = 1'b0;
    if (power_on) por_n[q] = 1'b0;
  endtask

  task automatic release_reset(input int unsigned q, input bit power_on);
    @(negedge clk);
    if (power_on) por_n[q] = 1'b1;
    rst_n[q] = 1'b1;
  endtask

  // Power-on reset pin alone, the functional reset pin held high
  task automatic assert_por_alone(input int unsigned q);
    #(0.37ns);
    por_n[q] = 1'b0;
  endtask

  task automatic release_por_alone(input int unsigned q);
    @(negedge clk);
    por_n[q] = 1'b1;
  endtask

  // ===========================================================================
  // JTAG chain: TDI enters quadrant 0, TDO leaves quadrant NUM_QUADS-1
  // ===========================================================================
  logic                 tck;
  logic                 trst_n;
  logic                 tms;
  logic                 tdi;
  logic [NUM_QUADS:0]   chain_tdi;
  logic [NUM_QUADS-1:0] tdo_en;

  kd_jtag_bfm #(
    .NUM_DEV (NUM_QUADS)
  ) u_jtag (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (chain_tdi[NUM_QUADS])
  );

  assign chain_tdi[0] = tdi;

  for (genvar q = 0; q < NUM_QUADS; q++) begin : g_quad
    kd_tb_quad u_quad (
      .i_clk      (qclk[q]),
      .i_rst_n    (rst_n[q]),
      .i_por_n    (por_n[q]),
      .i_instance (INSTANCE_W'(q)),
      .i_tck      (tck),
      .i_trst_n   (trst_n),
      .i_tms      (tms),
      .i_tdi      (chain_tdi[q]),
      .o_tdo      (chain_tdi[q+1]),
      .o_tdo_en   (tdo_en[q])
    );
  end

endmodule
