// =============================================================================
// kd_d2d_pkg_model.sv : die-to-die package with shorts and opens
// =============================================================================
// Receive lanes follow the drive lanes through a2_package (wired-OR or
// wired-AND shorts, opens at a set level). The receive value moves at the
// falling edge, DELAY cycles after the drive, so a package with DELAY 0
// settles within the cycle. With test drive off the lanes read FUNC_VALUE.

`timescale 1ns / 1ps

module kd_d2d_pkg_model #(
  parameter logic [kd_pkg::D2D_LANES-1:0] FUNC_VALUE = {66{8'hA5}}
) (
  input  logic                          i_clk,
  input  logic [kd_pkg::D2D_LANES-1:0]  i_tx,
  input  logic                          i_test_en,
  output logic [kd_pkg::D2D_LANES-1:0]  o_rx
);

  import kd_pkg::*;
  import kd_a2_ref_pkg::*;

  localparam int unsigned DELAY_MAX = 8;

  a2_faults_t           faults;
  int unsigned          delay      = 0;
  int unsigned          violations = 0;
  bit                   check_en   = 1'b0;
  longint unsigned      edges      = 0;
  logic [D2D_LANES-1:0] tx_hist [DELAY_MAX+1];
  logic                 en_hist [DELAY_MAX+1];

  initial begin
    a2_clear_faults(faults);
    for (int i = 0; i <= DELAY_MAX; i++) begin
      tx_hist[i] = '0;
      en_hist[i] = 1'b0;
    end
    o_rx = FUNC_VALUE;
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  task automatic set_faults(input a2_faults_t f);
    faults = f;
  endtask

  task automatic set_delay(input int unsigned d);
    delay = (d > DELAY_MAX) ? DELAY_MAX : d;
  endtask

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  always @(negedge i_clk) begin
    edges++;
    for (int i = DELAY_MAX; i > 0; i--) begin
      tx_hist[i] = tx_hist[i-1];
      en_hist[i] = en_hist[i-1];
    end
    tx_hist[0] = i_tx;
    en_hist[0] = i_test_en;
    o_rx = en_hist[delay] ? a2_package(faults, tx_hist[delay]) : FUNC_VALUE;
    // Test drive off means no drive (ict.rst 1.3)
    if (check_en && (i_test_en !== 1'b1) && (i_tx !== '0)) begin
      violations++;
      if (violations <= 5) begin
        $display("ERROR d2d_model cycle=%0d: o_d2d_tx nonzero (%0d lanes high) while o_d2d_test_en low",
                 edges, $countones(i_tx));
      end
    end
  end

endmodule
