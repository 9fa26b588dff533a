// =============================================================================
// kd_scan_ep_compact.sv : chain mask and 64-to-8 XOR compactor
// =============================================================================

module kd_scan_ep_compact
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Per-pattern chain mask, a set bit blocks the chain
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [MAX_CHAINS-1:0]   i_block,

  // Unload in, compacted bits out one cycle later
  input  logic                    i_valid,
  input  logic [MAX_CHAINS-1:0]   i_unload,
  output logic                    o_valid,
  output logic [CO-1:0]           o_compact
);

  logic [MAX_CHAINS-1:0]  chain_en;
  logic [MAX_CHAINS-1:0]  passed;
  logic [CO-1:0]          compact;
  logic                   valid_r;
  logic [CO-1:0]          compact_r;

  // ===========================================================================
  // Mask and XOR
  // ===========================================================================
  always_comb begin
    for (int c = 0; c < MAX_CHAINS; c++) begin
      chain_en[c] = (CHAIN_CNT_W'(c) < i_chains) && !i_block[c];
    end
    passed = i_unload & chain_en;

    for (int j = 0; j < CO; j++) begin
      compact[j] = 1'b0;
      for (int c = 0; c < MAX_CHAINS; c++) begin
        compact[j] = compact[j] ^ (passed[c] && CMP_COLUMN[c][j]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  // Qualified by valid_r
  always_ff @(posedge i_clk) begin
    compact_r <= compact;
  end

  assign o_valid   = valid_r;
  assign o_compact = compact_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_masked_out_silent : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && (passed == '0)) |=> (o_compact == '0));
  a_single_chain_column : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && $onehot(passed)) |=> ($countones(o_compact) inside {3, 5}));
`endif

endmodule
