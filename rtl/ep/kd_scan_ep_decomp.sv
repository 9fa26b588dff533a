// =============================================================================
// kd_scan_ep_decomp.sv : ring generator and phase shifter
// =============================================================================

module kd_scan_ep_decomp
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Generator control
  input  logic                    i_clear,
  input  logic                    i_step,
  input  logic [CI_W-1:0]         i_ci,
  input  logic [CI_MAX-1:0]       i_inject,

  // Parallel load and state, logic BIST only
  input  logic                    i_load,
  input  logic [GEN_W-1:0]        i_load_value,
  output logic [GEN_W-1:0]        o_state,

  // Chain outputs, chains at or above i_chains held at zero
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  output logic [MAX_CHAINS-1:0]   o_chain
);

  logic [GEN_W-1:0]       gen_r;
  logic [GEN_W-1:0]       advance;
  logic [GEN_W-1:0]       gen_nxt;
  logic [MAX_CHAINS-1:0]  chain_en;

  // ===========================================================================
  // Ring generator
  // ===========================================================================
  always_comb begin
    for (int i = 0; i < GEN_W; i++) begin
      advance[i] = gen_r[(i+1)%GEN_W];
    end

    // Feedback taps
    for (int t = 0; t < GEN_TAPS; t++) begin
      advance[GEN_TAP_DST[t]] = advance[GEN_TAP_DST[t]] ^ gen_r[GEN_TAP_SRC[t]];
    end

    // Injectors
    for (int n = 0; n < CI_MAX; n++) begin
      if (CI_W'(n) < i_ci) begin
        advance[GEN_INJ_CELL[n]] = advance[GEN_INJ_CELL[n]] ^ i_inject[n];
      end
    end
  end

  assign gen_nxt = i_step ? advance : gen_r;
  assign o_state = gen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
    end else if (i_clear) begin
      gen_r <= '0;
    end else if (i_load) begin
      gen_r <= i_load_value;
    end else begin
      gen_r <= gen_nxt;
    end
  end

  // ===========================================================================
  // Phase shifter
  // ===========================================================================
  // The chains see the state this cycle leaves behind, so a consumer that
  // registers o_chain together with i_step holds the stepped state's bits.
  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) begin
      chain_en[c] = (CHAIN_CNT_W'(c) < i_chains);
      o_chain[c]  = chain_en[c] && (^(gen_nxt & PS_CELLS[c]));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold_unstepped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!i_step && !i_clear && !i_load) |=> (gen_r == $past(gen_r)));
  a_clear_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_clear |=> (gen_r == '0));
  a_clear_not_step : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_clear && i_step));
  a_load_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> !(i_clear || i_step));
  a_load_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |-> (i_load_value != '0));
  a_load_taken : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load |=> (gen_r == $past(i_load_value)));
  a_high_chains_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_chain & ~chain_en) == '0);
  a_ci_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_ci != '0) && (i_ci <= CI_W'(CI_MAX)));
  a_zero_stays_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (gen_r == '0 && i_inject == '0) |-> (gen_nxt == '0));
`endif

endmodule
