// =============================================================================
// kd_net_root.sv : network root, header build and router replication
// =============================================================================

module kd_net_root
  import kd_pkg::*;
  import kd_net_pkg::*;
(
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_lock,
  input  logic [NUM_GROUPS-1:0][NUM_EPS-1:0]    i_group,

  // Pattern fetch
  input  logic                                  i_fetch_req_valid,
  output logic                                  o_fetch_req_ready,
  input  pkt_req_t                              i_fetch_req,
  input  logic                                  i_fetch_valid,
  output logic                                  o_fetch_ready,
  input  flit_t                                 i_fetch_flit,
  input  logic                                  i_fetch_idle,

  // Inline sends
  input  logic                                  i_inl_req_valid,
  output logic                                  o_inl_req_ready,
  input  pkt_req_t                              i_inl_req,
  input  logic                                  i_inl_valid,
  output logic                                  o_inl_ready,
  input  logic [FLIT_W-1:0]                     i_inl_data,
  input  logic                                  i_inl_last,

  // BIST scheduler
  input  logic                                  i_sch_run,
  input  logic                                  i_sch_req_valid,
  output logic                                  o_sch_req_ready,
  input  pkt_req_t                              i_sch_req,
  input  logic                                  i_sch_valid,
  output logic                                  o_sch_ready,
  input  logic [FLIT_W-1:0]                     i_sch_data,
  input  logic                                  i_sch_last,

  // Links to the routers
  output logic [NUM_ROUTERS-1:0]                o_net_valid,
  input  logic [NUM_ROUTERS-1:0]                i_net_ready,
  output flit_t [NUM_ROUTERS-1:0]               o_net_flit
);

  // ===========================================================================
  // Request selection
  // ===========================================================================
  root_state_e             state_r;
  root_src_e               src_r;
  logic                    live_r;
  logic                    seq_valid_r;
  flit_t                   seq_flit_r;
  logic [NUM_ROUTERS-1:0]  seq_sel_r;
  logic [NUM_EPS-1:0]      mask_r;
  logic                    len_zero_r;
  logic                    clear_mark_r;
  logic                    drain_r;

  logic                    seq_push;
  logic                    seq_free;
  logic                    can_take;
  logic                    sch_first;
  logic                    take_sch_req;
  logic                    take_fetch_req;
  logic                    take_inl_req;
  logic                    req_take;
  logic                    other_open;
  logic                    drain_done;
  pkt_req_t                req;
  pkt_hdr_t                hdr;
  logic [NUM_EPS-1:0]      mask;
  logic [NUM_ROUTERS-1:0]  sel;
  logic                    data_valid;
  flit_t                   data_flit;
  logic                    data_take;
  flit_t                   abort_flit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
    end
  end

  // Scheduler, then fetch, then inline. An inline send waits for fetch to be
  // idle so that program order is packet order.
  assign can_take       = live_r && !i_lock && (state_r == ROOT_IDLE) && seq_free;
  assign sch_first      = i_sch_req_valid && !drain_r && !i_sch_run;
  assign take_sch_req   = can_take && sch_first;
  assign take_fetch_req = can_take && !sch_first && i_fetch_req_valid;
  assign take_inl_req   = can_take && !sch_first && !i_fetch_req_valid && i_fetch_idle
                       && i_inl_req_valid;
  assign req_take          = take_sch_req || take_fetch_req || take_inl_req;
  assign o_sch_req_ready   = take_sch_req;
  assign o_fetch_req_ready = take_fetch_req;
  assign o_inl_req_ready   = take_inl_req;

  // The select leaves out the central stage state to keep it off the path
  always_comb begin
    if (sch_first) begin
      req = i_sch_req;
    end else if (i_fetch_req_valid) begin
      req = i_fetch_req;
    end else begin
      req = i_inl_req;
    end
  end

  // ===========================================================================
  // Drain after RUN
  // ===========================================================================
  // A batch must not overtake packets requested before its RUN, which may
  // carry the configuration of its endpoints
  assign other_open = (state_r != ROOT_IDLE) && (src_r != SRC_SCHED);
  assign drain_done = i_fetch_idle && !i_inl_req_valid && !other_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else if (i_sch_run) begin
      drain_r <= 1'b1;
    end else if (drain_done) begin
      drain_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Header build
  // ===========================================================================
  always_comb begin
    hdr         = '0;
    unique case (pkt_type_sel_e'(req.spec.ptype_sel))
      PSEL_CONFIG:  hdr.ptype = PKT_CONFIG;
      PSEL_SHIFT:   hdr.ptype = PKT_SHIFT;
      PSEL_CAPTURE: hdr.ptype = PKT_CAPTURE;
      PSEL_READ:    hdr.ptype = PKT_READ;
      default:      hdr.ptype = PKT_CONFIG;
    endcase
    hdr.kind_s  = req.spec.kind_s;
    hdr.kind_e  = req.spec.kind_e;
    hdr.kind_m  = req.spec.kind_m;
    hdr.capture = req.spec.capture;
    hdr.flags   = {1'b0, req.spec.flags};
    hdr.length  = req.length;

    mask = '0;
    unique case (req.spec.dest_mode)
      DEST_UNICAST:   mask[req.spec.dest_id] = 1'b1;
      DEST_GROUP:     mask = i_group[req.spec.dest_id[GROUP_IDX_W-1:0]];
      DEST_BROADCAST: mask = '1;
      DEST_MASK:      mask = req.mask;
      default:        mask = '0;
    endcase

    for (int r = 0; r < NUM_ROUTERS; r++) begin
      sel[r] = |mask[r*ROUTER_FANOUT +: ROUTER_FANOUT];
    end
  end

  // ===========================================================================
  // Payload source
  // ===========================================================================
  always_comb begin
    data_flit = '0;
    if (src_r == SRC_FETCH) begin
      data_valid = i_fetch_valid;
      data_flit  = i_fetch_flit;
    end else if (src_r == SRC_INLINE) begin
      data_valid     = i_inl_valid;
      data_flit.data = i_inl_data;
      data_flit.last = i_inl_last;
    end else begin
      data_valid     = i_sch_valid;
      data_flit.data = i_sch_data;
      data_flit.last = i_sch_last;
    end

    // Only the scheduler's READs may carry its mark
    if (clear_mark_r) begin
      data_flit.data[SCHED_TAG_BIT] = 1'b0;
    end

    abort_flit       = '0;
    abort_flit.last  = 1'b1;
    abort_flit.abort = 1'b1;
  end

  assign data_take = (state_r == ROOT_DATA) && !i_lock && seq_free && data_valid;

  // While locked every presented word is taken and dropped
  assign o_fetch_ready = live_r && (i_lock || (data_take && (src_r == SRC_FETCH)));
  assign o_inl_ready   = live_r && (i_lock || (data_take && (src_r == SRC_INLINE)));
  assign o_sch_ready   = live_r && (i_lock || (data_take && (src_r == SRC_SCHED)));

  // ===========================================================================
  // Central stage
  // ===========================================================================
  logic [NUM_ROUTERS-1:0] obuf_ready;

  assign seq_push = seq_valid_r && ((obuf_ready | ~seq_sel_r) == '1);
  assign seq_free = !seq_valid_r || seq_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ROOT_IDLE;
      src_r        <= SRC_FETCH;
      seq_valid_r  <= 1'b0;
      seq_flit_r   <= '0;
      seq_sel_r    <= '0;
      mask_r       <= '0;
      len_zero_r   <= 1'b0;
      clear_mark_r <= 1'b0;
    end else begin
      if (seq_push) begin
        seq_valid_r <= 1'b0;
      end
      unique case (state_r)
        ROOT_IDLE: begin
          if (req_take) begin
            state_r         <= ROOT_MASK;
            src_r           <= take_sch_req ? SRC_SCHED : (take_fetch_req ? SRC_FETCH : SRC_INLINE);
            mask_r          <= mask;
            len_zero_r      <= (req.length == '0);
            clear_mark_r    <= !take_sch_req && (req.spec.ptype_sel == PSEL_READ);
            seq_valid_r     <= 1'b1;
            seq_flit_r      <= '0;
            seq_flit_r.data <= hdr;
            seq_sel_r       <= sel;
          end
        end
        ROOT_MASK: begin
          if (seq_free) begin
            state_r         <= len_zero_r ? ROOT_IDLE : ROOT_DATA;
            seq_valid_r     <= 1'b1;
            seq_flit_r      <= '0;
            seq_flit_r.data <= mask_r;
            seq_flit_r.last <= len_zero_r;
          end
        end
        ROOT_DATA: begin
          if (seq_free && i_lock) begin
            state_r     <= ROOT_IDLE;
            seq_valid_r <= 1'b1;
            seq_flit_r  <= abort_flit;
          end else if (data_take) begin
            if (data_flit.last) begin
              state_r <= ROOT_IDLE;
            end
            seq_valid_r <= 1'b1;
            seq_flit_r  <= data_flit;
          end
        end
        default: state_r <= ROOT_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Router outputs
  // ===========================================================================
  localparam int unsigned FLIT_BITS = $bits(flit_t);
  localparam int unsigned OBUF_CNT_W = $clog2(ROOT_OBUF_DEPTH + 1);

  for (genvar r = 0; r < NUM_ROUTERS; r++) begin : g_out
    logic                  fifo_valid;
    logic                  skid_ready;
    flit_t                 fifo_flit;
    flit_t                 link_flit;
    logic [OBUF_CNT_W-1:0] count_unused;
    logic [OBUF_CNT_W-1:0] free_unused;

    kd_fifo #(
      .WIDTH (FLIT_BITS),
      .DEPTH (ROOT_OBUF_DEPTH)
    ) u_obuf (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_valid (seq_push && seq_sel_r[r]),
      .o_ready (obuf_ready[r]),
      .i_data  (seq_flit_r),
      .o_valid (fifo_valid),
      .i_ready (skid_ready),
      .o_data  (fifo_flit),
      .o_count (count_unused),
      .o_free  (free_unused)
    );

    // Valid and flit leave from flops, as the link protocol requires
    kd_skid #(
      .WIDTH (FLIT_BITS)
    ) u_link (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (1'b0),
      .i_valid (fifo_valid),
      .o_ready (skid_ready),
      .i_data  (fifo_flit),
      .o_valid (o_net_valid[r]),
      .i_ready (i_net_ready[r]),
      .o_data  (link_flit)
    );

    assign o_net_flit[r] = link_flit;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({take_sch_req, take_fetch_req, take_inl_req}));
  a_inl_after_fetch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_inl_req |-> i_fetch_idle);
  a_fetch_no_mask_mode : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_fetch_req |-> (i_fetch_req.spec.dest_mode != DEST_MASK));
  a_no_push_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    seq_push |-> ((obuf_ready | ~seq_sel_r) == '1));
  a_data_only_in_packet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_fetch_ready || o_inl_ready || o_sch_ready) && !i_lock) |-> (state_r == ROOT_DATA));

  // No scheduler packet before the packets requested ahead of its RUN
  a_run_sets_drain : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sch_run |=> drain_r);
  a_sched_after_drain : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_sch_req |-> !drain_r && !i_sch_run && !other_open);
  a_drain_clear_cause : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drain_r && !i_sch_run && !(i_fetch_idle && !i_inl_req_valid && !other_open)) |=> drain_r);
  a_sched_first : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (can_take && i_sch_req_valid && !drain_r && !i_sch_run) |-> take_sch_req);

  // Fetch and inline READs leave the root without the scheduler mark
  a_mark_set : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((take_fetch_req || take_inl_req) && (req.spec.ptype_sel == PSEL_READ)) |=> clear_mark_r);
  a_mark_cleared : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (data_take && clear_mark_r) |=> !seq_flit_r.data[SCHED_TAG_BIT]);
  a_sched_unchanged : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (data_take && (src_r == SRC_SCHED)) |=> (seq_flit_r.data == $past(i_sch_data)));
  for (genvar r = 0; r < NUM_ROUTERS; r++) begin : g_link_assert
    a_link_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_net_valid[r] && !i_net_ready[r]) |=> (o_net_valid[r] && $stable(o_net_flit[r])));
  end
`endif

endmodule
