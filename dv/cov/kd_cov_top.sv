// =============================================================================
// kd_cov_top.sv : reset cover points of one quadrant
// =============================================================================

module kd_cov_top
  import kd_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_tck,
  input  logic                          i_rst_n,
  input  logic                          i_por_n,
  input  logic                          i_trst_n,
  input  tap_state_e                    i_tap_state,
  input  logic [NUM_ROUTERS-1:0]        i_net_valid,
  input  logic                          i_ring_valid,
  input  logic                          i_arvalid,
  input  logic                          i_rvalid,
  input  mop_t [NUM_MBIST-1:0]          i_mop,
  input  logic                          i_d2d_test_en,
  input  logic                          i_psel
);

  logic  march_busy;
  logic  traffic;

  always_comb begin
    march_busy = 1'b0;
    for (int unsigned c = 0; c < NUM_MBIST; c++) begin
      march_busy |= (i_mop[c].cmd != MCMD_NOP);
    end
  end

  assign traffic = (i_net_valid != '0) || i_ring_valid || i_arvalid || i_rvalid || march_busy
                || i_d2d_test_en || i_psel;

  // Each reset alone while a transfer or run is in progress
  c_func_reset_in_traffic: cover property (@(posedge i_clk)
    $fell(i_rst_n) && i_por_n && i_trst_n && $past(traffic));
  c_por_in_traffic: cover property (@(posedge i_clk)
    $fell(i_por_n) && i_rst_n && i_trst_n && $past(traffic));
  c_trst_in_traffic: cover property (@(posedge i_clk)
    $fell(i_trst_n) && i_rst_n && i_por_n && $past(traffic));
  c_tlr_in_traffic: cover property (@(posedge i_tck)
    i_trst_n && i_rst_n && i_por_n && traffic && (i_tap_state == TAP_TEST_LOGIC_RESET)
    && ($past(i_tap_state) != TAP_TEST_LOGIC_RESET));

endmodule

bind kd_top kd_cov_top u_cov_top (
  .i_clk         (i_clk),
  .i_tck         (i_tck),
  .i_rst_n       (i_rst_n),
  .i_por_n       (i_por_n),
  .i_trst_n      (i_trst_n),
  .i_tap_state   (u_tap.state_r),
  .i_net_valid   (o_net_valid),
  .i_ring_valid  (i_ring_valid),
  .i_arvalid     (o_arvalid),
  .i_rvalid      (i_rvalid),
  .i_mop         (o_mop),
  .i_d2d_test_en (o_d2d_test_en),
  .i_psel        (i_psel)
);
