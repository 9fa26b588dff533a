// =============================================================================
// kd_proc_chain.sv : four internal chain ports, one bit per cycle
// =============================================================================

module kd_proc_chain
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  input  logic [CHAIN_PORT_W-1:0]     i_port,
  input  logic                        i_bit_valid,
  output logic                        o_bit_ready,
  /* verilator lint_off UNUSEDSIGNAL */
  // TMS has no meaning on a chain
  input  tbit_t                       i_bit,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                        o_smp_valid,
  output logic                        o_smp_data,
  output logic                        o_idle,

  // Pins
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_si,
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_se,
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_ce,
  input  logic [NUM_CHAIN_PORTS-1:0]  i_chain_so
);

  logic [NUM_CHAIN_PORTS-1:0] si_r;
  logic [NUM_CHAIN_PORTS-1:0] se_r;
  logic [NUM_CHAIN_PORTS-1:0] ce_r;
  logic [NUM_CHAIN_PORTS-1:0] port_onehot;
  logic [CHAIN_PORT_W-1:0]    port_r;
  logic                       smp_pend_r;
  logic                       smp_valid_r;
  logic                       smp_data_r;

  assign o_bit_ready = 1'b1;

  always_comb begin
    port_onehot         = '0;
    port_onehot[i_port] = i_bit_valid;
  end

  // Unload bit is scan out in the shift cycle itself, before the shift
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      si_r        <= '0;
      se_r        <= '0;
      ce_r        <= '0;
      port_r      <= '0;
      smp_pend_r  <= 1'b0;
      smp_valid_r <= 1'b0;
      smp_data_r  <= 1'b0;
    end else begin
      ce_r        <= port_onehot;
      se_r        <= i_bit.scan ? port_onehot : '0;
      si_r        <= (i_bit.scan && i_bit.data) ? port_onehot : '0;
      port_r      <= i_port;
      smp_pend_r  <= i_bit_valid && i_bit.sample;
      smp_valid_r <= smp_pend_r;
      smp_data_r  <= i_chain_so[port_r];
    end
  end

  assign o_smp_valid = smp_valid_r;
  assign o_smp_data  = smp_data_r;
  assign o_idle      = !(|ce_r) && !smp_pend_r && !smp_valid_r;
  assign o_chain_si  = si_r;
  assign o_chain_se  = se_r;
  assign o_chain_ce  = ce_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_port : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(ce_r));
  a_se_with_ce : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (se_r & ~ce_r) == '0);
`endif

endmodule
