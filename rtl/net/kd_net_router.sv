// =============================================================================
// kd_net_router.sv : one-to-eight network router with packet replication
// =============================================================================

module kd_net_router
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,
  input  logic [ROUTER_ID_W-1:0]              i_router_id,

  input  logic                                i_valid,
  output logic                                o_ready,
  input  flit_t                               i_flit,

  output logic [ROUTER_FANOUT-1:0]            o_valid,
  input  logic [ROUTER_FANOUT-1:0]            i_ready,
  output flit_t [ROUTER_FANOUT-1:0]           o_flit
);

  localparam int unsigned OUT_CNT_W = $clog2(ROUTER_OUT_DEPTH + 1);

  logic rst_n;

  kd_rst_sync u_rst_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_rst_n (rst_n)
  );

  // ===========================================================================
  // Input buffer
  // ===========================================================================
  logic  in_pop;
  logic  in_valid;
  flit_t in_flit;

  kd_link_rx #(
    .DEPTH (ROUTER_IN_DEPTH)
  ) u_in_rx (
    .i_clk   (i_clk),
    .i_rst_n (rst_n),
    .i_valid (i_valid),
    .o_ready (o_ready),
    .i_flit  (i_flit),
    .o_valid (in_valid),
    .i_ready (in_pop),
    .o_flit  (in_flit)
  );

  // ===========================================================================
  // Staging and replication
  // ===========================================================================
  // The header waits in the stage until its mask is at the buffer head, so
  // the select is known when the header leaves.
  logic                     stage_valid_r;
  flit_t                    stage_flit_r;
  logic                     stage_first_r;
  logic [ROUTER_FANOUT-1:0] sel_r;
  logic [ROUTER_FANOUT-1:0] sel_hdr;
  logic [ROUTER_FANOUT-1:0] sel_now;
  logic [ROUTER_FANOUT-1:0] out_room;
  logic [ROUTER_FANOUT-1:0] out_push;
  logic                     stage_ends;
  logic                     stage_done;
  logic                     stage_emit;
  logic                     stage_drop;

  assign sel_hdr    = in_flit.data[i_router_id*ROUTER_FANOUT +: ROUTER_FANOUT];
  assign stage_ends = stage_flit_r.last || stage_flit_r.abort;

  always_comb begin
    stage_emit = 1'b0;
    stage_drop = 1'b0;
    sel_now    = sel_r;
    if (stage_valid_r) begin
      if (stage_first_r) begin
        sel_now = sel_hdr;
        if (stage_ends) begin
          stage_drop = 1'b1;
        end else if (in_valid) begin
          if (sel_hdr == '0) begin
            stage_drop = 1'b1;
          end else begin
            stage_emit = ((sel_hdr & ~out_room) == '0);
          end
        end
      end else if (sel_r == '0) begin
        stage_drop = 1'b1;
      end else begin
        stage_emit = ((sel_r & ~out_room) == '0);
      end
    end
  end

  assign stage_done = stage_emit || stage_drop;
  assign in_pop     = in_valid && (!stage_valid_r || stage_done);
  assign out_push   = stage_emit ? sel_now : '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      stage_valid_r <= 1'b0;
      stage_first_r <= 1'b1;
      sel_r         <= '0;
    end else begin
      if (!stage_valid_r || stage_done) begin
        stage_valid_r <= in_valid;
      end
      if (stage_done) begin
        stage_first_r <= stage_ends;
        if (stage_first_r) begin
          sel_r <= stage_drop ? '0 : sel_hdr;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_pop) begin
      stage_flit_r <= in_flit;
    end
  end

  // ===========================================================================
  // Output buffers
  // ===========================================================================
  for (genvar j = 0; j < ROUTER_FANOUT; j++) begin : g_out
    logic                 buf_valid;
    logic                 buf_pop;
    logic                 skid_ready;
    flit_t                buf_flit;
    logic [OUT_CNT_W-1:0] buf_count;
    logic [OUT_CNT_W-1:0] buf_free;

    kd_fifo #(
      .WIDTH (FLIT_BITS),
      .DEPTH (ROUTER_OUT_DEPTH)
    ) u_out_fifo (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_flush (1'b0),
      .i_valid (out_push[j]),
      .o_ready (out_room[j]),
      .i_data  (stage_flit_r),
      .o_valid (buf_valid),
      .i_ready (buf_pop),
      .o_data  (buf_flit),
      .o_count (buf_count),
      .o_free  (buf_free)
    );

    assign buf_pop = buf_valid && skid_ready;

    kd_skid #(
      .WIDTH (FLIT_BITS)
    ) u_out_skid (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_flush (1'b0),
      .i_valid (buf_valid),
      .o_ready (skid_ready),
      .i_data  (buf_flit),
      .o_valid (o_valid[j]),
      .i_ready (i_ready[j]),
      .o_data  (o_flit[j])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // Occupancy is not needed; room comes from the FIFO's own ready
    logic unused_out;
    assign unused_out = ^{buf_count, buf_free};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_input_stable : assert property (@(posedge i_clk) disable iff (!rst_n)
    (i_valid && !o_ready) |=> (i_valid && $stable(i_flit)))
    else $error("router input changed while stalled");
  a_push_has_room : assert property (@(posedge i_clk) disable iff (!rst_n)
    ((out_push & ~out_room) == '0));
  a_emit_or_drop : assert property (@(posedge i_clk) disable iff (!rst_n)
    !(stage_emit && stage_drop));

  // A staged flit is held until every selected output takes it, and the
  // flit after a packet end is read as a first header
  a_stage_held : assert property (@(posedge i_clk) disable iff (!rst_n)
    (stage_valid_r && !stage_done) |=> (stage_valid_r && $stable(stage_flit_r)));
  a_frame_restart : assert property (@(posedge i_clk) disable iff (!rst_n)
    (stage_done && stage_ends) |=> stage_first_r);

  // ---------------------------------------------------------------------------
  // Delivery check
  // ---------------------------------------------------------------------------
  // Each output is owed the flits of the packets that select it, counted from
  // the input framing. One flit at a time is followed, and each of its
  // outputs must deliver it once, right after the flits owed there before it.
  // While no output holds ready low for more than CHECK_GAP cycles in a row,
  // that happens within CHECK_LIMIT cycles from the cycle after the flit, or
  // for a header its mask flit, is taken.
  localparam int unsigned CHECK_GAP   = 1;
  localparam int unsigned CHECK_LIMIT = ROUTER_IN_DEPTH - LINK_ROUND_TRIP + 2
                                      + (2 * ROUTER_OUT_DEPTH + 3) * (CHECK_GAP + 1);
  localparam int unsigned OWE_W       = 5;
  localparam int unsigned AGE_W       = 8;
  localparam int unsigned STALL_W     = $clog2(CHECK_GAP + 2);

  logic                                  chk_take;
  logic                                  chk_ends;
  logic [1:0]                            chk_pos_r;
  logic [ROUTER_FANOUT-1:0]              chk_sel_r;
  logic [ROUTER_FANOUT-1:0]              chk_sel_in;
  logic [ROUTER_FANOUT-1:0]              chk_out_take;
  logic [ROUTER_FANOUT-1:0][OWE_W-1:0]   owe_add;
  logic [ROUTER_FANOUT-1:0][OWE_W-1:0]   owed_r;
  logic [ROUTER_FANOUT-1:0]              owed_any;
  logic [ROUTER_FANOUT-1:0][STALL_W-1:0] gap_r;

  assign chk_take     = i_valid && o_ready;
  assign chk_ends     = i_flit.last || i_flit.abort;
  assign chk_sel_in   = i_flit.data[i_router_id*ROUTER_FANOUT +: ROUTER_FANOUT];
  assign chk_out_take = o_valid & i_ready;

  // Header and mask flit are owed when the mask is taken
  always_comb begin
    for (int j = 0; j < ROUTER_FANOUT; j++) begin
      owe_add[j]  = '0;
      owed_any[j] = (owed_r[j] != '0);
      if (chk_take && (chk_pos_r == 2'd1) && chk_sel_in[j]) begin
        owe_add[j] = OWE_W'(2);
      end
      if (chk_take && (chk_pos_r == 2'd2) && chk_sel_r[j]) begin
        owe_add[j] = OWE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      chk_pos_r <= '0;
      chk_sel_r <= '0;
      owed_r    <= '0;
      gap_r     <= '0;
    end else begin
      if (chk_take) begin
        if (chk_pos_r == 2'd1) begin
          chk_sel_r <= chk_sel_in;
        end
        if (chk_ends) begin
          chk_pos_r <= 2'd0;
        end else if (chk_pos_r != 2'd2) begin
          chk_pos_r <= chk_pos_r + 2'd1;
        end
      end
      for (int j = 0; j < ROUTER_FANOUT; j++) begin
        owed_r[j] <= owed_r[j] + owe_add[j] - OWE_W'(chk_out_take[j]);
        if (i_ready[j]) begin
          gap_r[j] <= '0;
        end else if (gap_r[j] != STALL_W'(CHECK_GAP + 1)) begin
          gap_r[j] <= gap_r[j] + STALL_W'(1);
        end
      end
    end
  end

  // Followed flit
  logic                                trk_valid_r;
  logic                                trk_known_r;
  logic                                trk_fair_r;
  flit_t                               trk_flit_r;
  logic [ROUTER_FANOUT-1:0]            trk_dest_r;
  logic [ROUTER_FANOUT-1:0]            trk_done_r;
  logic [ROUTER_FANOUT-1:0][OWE_W-1:0] trk_ahead_r;
  logic [AGE_W-1:0]                    trk_age_r;
  logic [ROUTER_FANOUT-1:0]            trk_turn;
  logic [ROUTER_FANOUT-1:0]            trk_left;
  logic                                trk_pending;
  logic                                trk_start;
  logic                                trk_unfair;

  assign trk_left    = trk_dest_r & ~trk_done_r;
  assign trk_pending = trk_valid_r && trk_known_r && (trk_left != '0);
  assign trk_start   = (!trk_valid_r || (trk_known_r && (trk_left == '0)))
                    && chk_take && !((chk_pos_r == 2'd0) && chk_ends);

  always_comb begin
    trk_unfair = 1'b0;
    for (int j = 0; j < ROUTER_FANOUT; j++) begin
      trk_unfair  = trk_unfair || (gap_r[j] > STALL_W'(CHECK_GAP));
      trk_turn[j] = trk_valid_r && chk_out_take[j] && (trk_ahead_r[j] == '0)
                 && (!trk_known_r || trk_left[j]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      trk_valid_r <= 1'b0;
      trk_known_r <= 1'b0;
      trk_fair_r  <= 1'b0;
      trk_flit_r  <= '0;
      trk_dest_r  <= '0;
      trk_done_r  <= '0;
      trk_ahead_r <= '0;
      trk_age_r   <= '0;
    end else if (trk_start) begin
      trk_valid_r <= 1'b1;
      trk_known_r <= (chk_pos_r != 2'd0);
      trk_fair_r  <= 1'b1;
      trk_flit_r  <= i_flit;
      trk_dest_r  <= (chk_pos_r == 2'd1) ? chk_sel_in : (chk_pos_r == 2'd2) ? chk_sel_r : '0;
      trk_done_r  <= '0;
      trk_age_r   <= '0;
      for (int j = 0; j < ROUTER_FANOUT; j++) begin
        trk_ahead_r[j] <= owed_r[j] - OWE_W'(chk_out_take[j])
                        + OWE_W'((chk_pos_r == 2'd1) && chk_sel_in[j]);
      end
    end else if (trk_valid_r) begin
      if (!trk_known_r && chk_take) begin
        trk_known_r <= 1'b1;
        trk_dest_r  <= chk_sel_in;
      end
      if (trk_pending) begin
        trk_age_r <= trk_age_r + AGE_W'(trk_age_r != '1);
        if (trk_unfair) begin
          trk_fair_r <= 1'b0;
        end
      end
      for (int j = 0; j < ROUTER_FANOUT; j++) begin
        if (trk_turn[j]) begin
          trk_done_r[j] <= 1'b1;
        end else if (chk_out_take[j] && (trk_ahead_r[j] != '0)) begin
          trk_ahead_r[j] <= trk_ahead_r[j] - OWE_W'(1);
        end
      end
    end
  end

  a_deliver_owed : assert property (@(posedge i_clk) disable iff (!rst_n)
    (o_valid & ~owed_any) == '0);

  for (genvar j = 0; j < ROUTER_FANOUT; j++) begin : g_deliver_assert
    a_deliver_in_order : assert property (@(posedge i_clk) disable iff (!rst_n)
      trk_turn[j] |-> trk_known_r && (o_flit[j] == trk_flit_r));
  end

  a_deliver_bound : assert property (@(posedge i_clk) disable iff (!rst_n)
    (trk_pending && trk_fair_r && !trk_unfair) |-> (trk_age_r <= AGE_W'(CHECK_LIMIT)));
`endif

endmodule
