// =============================================================================
// kd_scan_ep_cmp.sv : pipelined unload compare and per-SHIFT fail record
// =============================================================================

module kd_scan_ep_cmp
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_start,

  // Compressed mode and the compactor chain mask
  input  ep_mode_e                i_mode,
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [MAX_CHAINS-1:0]   i_block,

  // Logic BIST takes the compactor with its session mask
  input  logic                    i_lb_active,
  input  logic [MAX_CHAINS-1:0]   i_lb_block,
  output logic [CO-1:0]           o_compact,

  // Shift stage, sampled at the shift edge
  input  logic                    i_valid,
  input  logic [MAX_CHAINS-1:0]   i_exp,
  input  logic [MAX_CHAINS-1:0]   i_mask,
  input  logic [SCAN_LEN_W-1:0]   i_slice,
  input  logic [MAX_CHAINS-1:0]   i_scan_out,

  // Fails of the current SHIFT
  output logic [MAX_CHAINS-1:0]   o_chain_fail,
  output logic [DATA_W-1:0]       o_fail_count,
  output logic                    o_first_valid,
  output logic [SCAN_LEN_W-1:0]   o_first_slice,
  output logic [CHAIN_IDX_W-1:0]  o_first_chain,
  output logic                    o_busy
);

  // Unload register
  logic                    unl_valid_r;
  logic [MAX_CHAINS-1:0]   unl_r;
  logic [MAX_CHAINS-1:0]   unl_exp_r;
  logic [MAX_CHAINS-1:0]   unl_mask_r;
  logic [SCAN_LEN_W-1:0]   unl_slice_r;

  // Compactor, compressed mode only
  logic                    comp;
  logic                    cpt_valid;
  logic [CO-1:0]           cpt_bits;
  logic [CO-1:0]           cpt_exp_r;
  logic [CO-1:0]           cpt_mask_r;
  logic [SCAN_LEN_W-1:0]   cpt_slice_r;
  logic [CO-1:0]           cpt_diff;

  // Difference
  logic                    diff_valid_r;
  logic [MAX_CHAINS-1:0]   diff_r;
  logic [SCAN_LEN_W-1:0]   diff_slice_r;

  // Reduction, group counts first so no stage holds a 64-input adder tree
  localparam int unsigned GROUPS  = MAX_CHAINS / 8;
  localparam int unsigned GROUP_W = 4;

  logic                              grp_valid_r;
  logic [GROUPS-1:0][GROUP_W-1:0]    grp_count_r;
  logic [GROUPS-1:0][GROUP_W-1:0]    grp_count;
  logic                              grp_any_r;
  logic [CHAIN_IDX_W-1:0]            grp_chain_r;
  logic [SCAN_LEN_W-1:0]             grp_slice_r;
  logic                              red_valid_r;
  logic [POPCNT_W-1:0]               red_count_r;
  logic                              red_any_r;
  logic [CHAIN_IDX_W-1:0]            red_chain_r;
  logic [SCAN_LEN_W-1:0]             red_slice_r;
  logic [POPCNT_W-1:0]               popcount;
  logic [CHAIN_IDX_W-1:0]            lowest;

  // Record
  logic [MAX_CHAINS-1:0]   chain_fail_r;
  logic [DATA_W-1:0]       fail_count_r;
  logic                    first_valid_r;
  logic [SCAN_LEN_W-1:0]   first_slice_r;
  logic [CHAIN_IDX_W-1:0]  first_chain_r;

  assign comp = (i_mode == EP_MODE_COMP);

  // ===========================================================================
  // Compactor stage
  // ===========================================================================
  // The compressed compare takes one more stage than the uncompressed one,
  // which keeps its own latency.
  kd_scan_ep_compact u_compact (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_chains  (i_chains),
    .i_block   (i_lb_active ? i_lb_block : i_block),
    .i_valid   (unl_valid_r && comp),
    .i_unload  (unl_r),
    .o_valid   (cpt_valid),
    .o_compact (cpt_bits)
  );

  assign cpt_diff  = (cpt_bits ^ cpt_exp_r) & cpt_mask_r;
  assign o_compact = cpt_bits;

  always_ff @(posedge i_clk) begin
    cpt_exp_r   <= unl_exp_r[CO-1:0];
    cpt_mask_r  <= unl_mask_r[CO-1:0];
    cpt_slice_r <= unl_slice_r;
  end

  // ===========================================================================
  // Stages
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unl_valid_r  <= 1'b0;
      diff_valid_r <= 1'b0;
      grp_valid_r  <= 1'b0;
      red_valid_r  <= 1'b0;
    end else begin
      unl_valid_r  <= i_valid;
      diff_valid_r <= comp ? cpt_valid : unl_valid_r;
      grp_valid_r  <= diff_valid_r;
      red_valid_r  <= grp_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    unl_r        <= i_scan_out;
    unl_exp_r    <= i_exp;
    unl_mask_r   <= i_mask;
    unl_slice_r  <= i_slice;
    if (comp) begin
      diff_r       <= MAX_CHAINS'(cpt_diff);
      diff_slice_r <= cpt_slice_r;
    end else begin
      diff_r       <= (unl_r ^ unl_exp_r) & unl_mask_r;
      diff_slice_r <= unl_slice_r;
    end
    grp_count_r  <= grp_count;
    grp_any_r    <= (diff_r != '0);
    grp_chain_r  <= lowest;
    grp_slice_r  <= diff_slice_r;
    red_count_r  <= popcount;
    red_any_r    <= grp_any_r;
    red_chain_r  <= grp_chain_r;
    red_slice_r  <= grp_slice_r;
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      grp_count[g] = '0;
      for (int b = 0; b < 8; b++) begin
        grp_count[g] = grp_count[g] + GROUP_W'(diff_r[8*g+b]);
      end
    end
  end

  always_comb begin
    popcount = '0;
    for (int g = 0; g < GROUPS; g++) begin
      popcount = popcount + POPCNT_W'(grp_count_r[g]);
    end
  end

  always_comb begin
    lowest = '0;
    for (int c = MAX_CHAINS - 1; c >= 0; c--) begin
      if (diff_r[c]) begin
        lowest = CHAIN_IDX_W'(c);
      end
    end
  end

  // ===========================================================================
  // Record of the current SHIFT
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_fail_r  <= '0;
      fail_count_r  <= '0;
      first_valid_r <= 1'b0;
      first_slice_r <= '0;
      first_chain_r <= '0;
    end else if (i_start) begin
      chain_fail_r  <= '0;
      fail_count_r  <= '0;
      first_valid_r <= 1'b0;
      first_slice_r <= '0;
      first_chain_r <= '0;
    end else begin
      if (diff_valid_r) begin
        chain_fail_r <= chain_fail_r | diff_r;
      end
      if (red_valid_r) begin
        fail_count_r <= fail_count_r + DATA_W'(red_count_r);
        if (red_any_r && !first_valid_r) begin
          first_valid_r <= 1'b1;
          first_slice_r <= red_slice_r;
          first_chain_r <= red_chain_r;
        end
      end
    end
  end

  assign o_chain_fail  = chain_fail_r;
  assign o_fail_count  = fail_count_r;
  assign o_first_valid = first_valid_r;
  assign o_first_slice = first_slice_r;
  assign o_first_chain = first_chain_r;
  assign o_busy        = i_valid || unl_valid_r || cpt_valid || diff_valid_r || grp_valid_r ||
                         red_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_start_in_flight : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> !o_busy);
  a_first_implies_fail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_valid_r |-> (chain_fail_r != '0));
  a_comp_outputs_only : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (comp && diff_valid_r) |-> (diff_r[MAX_CHAINS-1:CO] == '0));
  a_comp_no_bypass : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(cpt_valid && !comp));
  a_lb_no_compare : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_active |-> !(i_valid || unl_valid_r || cpt_valid));
`endif

endmodule
