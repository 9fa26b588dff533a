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
`endif

endmodule
