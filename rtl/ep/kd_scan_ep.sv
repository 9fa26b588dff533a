// =============================================================================
// kd_scan_ep.sv : scan endpoint beside one core, up to 64 chains
// =============================================================================

module kd_scan_ep
  import kd_pkg::*;
  import kd_ep_pkg::*;
#(
  // Fail count width, set small only in test to reach saturation
  parameter int unsigned FAIL_COUNT_W = DATA_W
)
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_lock,
  input  logic [EP_ID_W-1:0]      i_ep_id,

  // Stimulus link from the router
  input  logic                    i_valid,
  output logic                    o_ready,
  input  flit_t                   i_flit,

  // Response ring
  input  logic                    i_ring_valid,
  output logic                    o_ring_ready,
  input  flit_t                   i_ring_flit,
  output logic                    o_ring_valid,
  input  logic                    i_ring_ready,
  output flit_t                   o_ring_flit,

  // Core
  output logic                    o_scan_en,
  output logic                    o_shift_en,
  output logic                    o_cap_en,
  output logic [MAX_CHAINS-1:0]   o_scan_in,
  input  logic [MAX_CHAINS-1:0]   i_scan_out
);

  logic rst_n;
  logic locked_r;

  kd_rst_sync u_rst_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_rst_n (rst_n)
  );

  // Lock is registered for the control paths only; the output gate uses the
  // port directly so the core outputs drop in the cycle lock rises.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      locked_r <= 1'b1;
    end else begin
      locked_r <= i_lock;
    end
  end

  // ===========================================================================
  // Input FIFO
  // ===========================================================================
  logic  in_pop;
  logic  in_valid;
  flit_t in_flit;

  kd_link_rx #(
    .DEPTH (EP_FIFO_DEPTH)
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
  // Parser and configuration
  // ===========================================================================
  logic [CHAIN_CNT_W-1:0]         chains;
  logic [SCAN_LEN_W-1:0]          length;
  capture_mode_e                  capmode;
  logic [GAP_W-1:0]               gap;
  logic [DEAD_W-1:0]              dead;
  ep_mode_e                       mode;
  logic [CI_W-1:0]                ci;
  logic [W_W-1:0]                 warm;
  logic [GEN_W-1:0]               lb_seed;
  logic [LB_COUNT_W-1:0]          lb_count;
  logic [MISR_W-1:0]              lb_expect;
  logic [MAX_CHAINS-1:0]          lb_mask;
  logic [SLICE_CNT_W-1:0]         slices;
  logic [MAX_CHAINS-1:0]          block;
  logic [2:0]                     push;
  logic [DATA_W-1:0]              word;
  logic [2:0]                     room;
  logic                           shift_start;
  logic [2:0]                     kinds;
  logic                           capture;
  logic                           cap_start;
  logic                           pkt_end;
  logic                           pkt_ok;
  logic                           cfg_index;
  logic                           cfg_write;
  logic                           cfg_legal;
  logic                           resize;
  logic                           mode_change;
  logic                           cfg_clear_logs;
  logic                           clear_logs;
  logic                           clear_count;
  logic                           lb_start;
  logic                           lb_continue;
  logic                           lb_compare;
  logic                           lb_stop;
  logic                           cfg_busy_err;
  logic                           parse_busy_err;
  logic                           parse_fmt_err;
  logic                           parse_abort_err;
  logic                           read_req;
  logic                           hold_req;
  logic [DATA_W-1:0]              read_tag;
  logic                           backend_idle;
  logic                           seq_idle;
  logic                           cmp_busy;
  logic                           lb_running;

  assign backend_idle = seq_idle && !cmp_busy;

  kd_scan_ep_parse u_parse (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_ep_id        (i_ep_id),
    .i_locked       (locked_r),
    .i_backend_idle (backend_idle),
    .i_running      (lb_running),
    .i_valid        (in_valid),
    .i_flit         (in_flit),
    .o_pop          (in_pop),
    .i_chains       (chains),
    .i_length       (length),
    .i_mode         (mode),
    .i_ci           (ci),
    .i_warm         (warm),
    .o_slices       (slices),
    .o_cfg_index    (cfg_index),
    .o_cfg_write    (cfg_write),
    .i_cfg_legal    (cfg_legal),
    .i_resize       (resize),
    .i_lb_stop      (lb_stop),
    .o_push         (push),
    .o_word         (word),
    .i_room         (room),
    .o_shift_start  (shift_start),
    .o_kinds        (kinds),
    .o_capture      (capture),
    .o_cap_start    (cap_start),
    .o_pkt_end      (pkt_end),
    .o_pkt_ok       (pkt_ok),
    .o_block        (block),
    .o_fmt_err      (parse_fmt_err),
    .o_abort_err    (parse_abort_err),
    .o_busy_err     (parse_busy_err),
    .o_read_req     (read_req),
    .o_hold_req     (hold_req),
    .o_read_tag     (read_tag)
  );

  kd_scan_ep_cfg u_cfg (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_running     (lb_running),
    .i_index_take  (cfg_index),
    .i_write       (cfg_write),
    .i_data        (word),
    .o_legal       (cfg_legal),
    .o_chains      (chains),
    .o_length      (length),
    .o_capmode     (capmode),
    .o_gap         (gap),
    .o_dead        (dead),
    .o_mode        (mode),
    .o_ci          (ci),
    .o_warm        (warm),
    .o_lb_seed     (lb_seed),
    .o_lb_count    (lb_count),
    .o_lb_expect   (lb_expect),
    .o_lb_mask     (lb_mask),
    .o_resize      (resize),
    .o_mode_change (mode_change),
    .o_clear_logs  (cfg_clear_logs),
    .o_clear_count (clear_count),
    .o_lb_start    (lb_start),
    .o_lb_continue (lb_continue),
    .o_lb_compare  (lb_compare),
    .o_lb_stop     (lb_stop),
    .o_busy_err    (cfg_busy_err)
  );

  // ===========================================================================
  // Bit buffers
  // ===========================================================================
  logic [2:0]                  avail;
  logic [2:0]                  take;
  logic                        flush;
  logic [2:0][MAX_CHAINS-1:0]  slice;
  logic [SLICE_W_W-1:0]        slice_width;
  logic [2:0][CHAIN_CNT_W-1:0] width;

  // The compressed mode cuts its whole slice from the first buffer
  assign width[0] = (mode == EP_MODE_COMP) ? CHAIN_CNT_W'(slice_width) : chains;
  assign width[1] = chains;
  assign width[2] = chains;

  for (genvar k = 0; k < 3; k++) begin : g_kind
    kd_scan_ep_bitbuf u_bitbuf (
      .i_clk   (i_clk),
      .i_rst_n (rst_n),
      .i_flush (flush),
      .i_push  (push[k]),
      .i_word  (word),
      .o_room  (room[k]),
      .i_width (width[k]),
      .o_avail (avail[k]),
      .i_take  (take[k]),
      .o_slice (slice[k])
    );
  end

  // ===========================================================================
  // Decompressor
  // ===========================================================================
  logic                        gen_step;
  logic [CI_MAX-1:0]           gen_inject;
  logic [MAX_CHAINS-1:0]       gen_chain;
  logic                        gen_load;
  logic [GEN_W-1:0]            gen_load_value;
  logic [GEN_W-1:0]            gen_state;

  kd_scan_ep_decomp u_decomp (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_clear      (shift_start && (mode == EP_MODE_COMP)),
    .i_step       (gen_step),
    .i_ci         (ci),
    .i_inject     (gen_inject),
    .i_load       (gen_load),
    .i_load_value (gen_load_value),
    .o_state      (gen_state),
    .i_chains     (chains),
    .o_chain      (gen_chain)
  );

  // ===========================================================================
  // Shift and capture sequencer
  // ===========================================================================
  logic                         scan_en_q;
  logic                         shift_en_q;
  logic                         cap_en_q;
  logic [MAX_CHAINS-1:0]        scan_in_q;
  logic                         cmp_valid;
  logic [MAX_CHAINS-1:0]        cmp_exp;
  logic [MAX_CHAINS-1:0]        cmp_mask;
  logic [SCAN_LEN_W-1:0]        cmp_slice;
  logic                         commit;
  logic                         commit_pattern;
  logic                         seq_abort_err;
  logic                         lb_begin;
  logic                         lb_last;
  logic                         lb_stopping;
  logic                         lb_load_end;
  logic                         lb_seq_end;

  kd_scan_ep_seq u_seq (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_locked         (locked_r),
    .i_chains         (chains),
    .i_length         (length),
    .i_capmode        (capmode),
    .i_gap            (gap),
    .i_dead           (dead),
    .i_mode           (mode),
    .i_ci             (ci),
    .i_warm           (warm),
    .i_slices         (slices),
    .i_shift_start    (shift_start),
    .i_kinds          (kinds),
    .i_capture        (capture),
    .i_cap_start      (cap_start),
    .i_pkt_end        (pkt_end),
    .i_pkt_ok         (pkt_ok),
    .i_lb_begin       (lb_begin),
    .i_lb_last        (lb_last),
    .i_lb_stop        (lb_stopping),
    .o_lb_load_end    (lb_load_end),
    .o_lb_end         (lb_seq_end),
    .i_avail          (avail),
    .i_slice          (slice),
    .o_take           (take),
    .o_flush          (flush),
    .o_slice_width    (slice_width),
    .o_gen_step       (gen_step),
    .o_gen_inject     (gen_inject),
    .i_gen_chain      (gen_chain),
    .o_scan_en        (scan_en_q),
    .o_shift_en       (shift_en_q),
    .o_cap_en         (cap_en_q),
    .o_scan_in        (scan_in_q),
    .o_cmp_valid      (cmp_valid),
    .o_cmp_exp        (cmp_exp),
    .o_cmp_mask       (cmp_mask),
    .o_cmp_slice      (cmp_slice),
    .i_cmp_busy       (cmp_busy),
    .o_commit         (commit),
    .o_commit_pattern (commit_pattern),
    .o_abort_err      (seq_abort_err),
    .o_idle           (seq_idle)
  );

  // Lock and reset gate after the flops. The reset flops act only at the
  // next edge, so the synchronizer output keeps the core pins idle from the
  // moment reset asserts.
  assign o_scan_en  = scan_en_q && !i_lock && rst_n;
  assign o_shift_en = shift_en_q && !i_lock && rst_n;
  assign o_cap_en   = cap_en_q && !i_lock && rst_n;
  assign o_scan_in  = scan_in_q & {MAX_CHAINS{!i_lock && rst_n}};

  // ===========================================================================
  // Compare
  // ===========================================================================
  logic [MAX_CHAINS-1:0]   pend_chain_fail;
  logic [DATA_W-1:0]       pend_fail_count;
  logic                    pend_first_valid;
  logic [SCAN_LEN_W-1:0]   pend_first_slice;
  logic [CHAIN_IDX_W-1:0]  pend_first_chain;
  logic [CO-1:0]           compact;

  kd_scan_ep_cmp u_cmp (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_start       (shift_start),
    .i_mode        (mode),
    .i_chains      (chains),
    .i_block       (block),
    .i_lb_active   (lb_running),
    .i_lb_block    (lb_mask),
    .o_compact     (compact),
    .i_valid       (cmp_valid),
    .i_exp         (cmp_exp),
    .i_mask        (cmp_mask),
    .i_slice       (cmp_slice),
    .i_scan_out    (i_scan_out),
    .o_chain_fail  (pend_chain_fail),
    .o_fail_count  (pend_fail_count),
    .o_first_valid (pend_first_valid),
    .o_first_slice (pend_first_slice),
    .o_first_chain (pend_first_chain),
    .o_busy        (cmp_busy)
  );

  // ===========================================================================
  // Logic BIST
  // ===========================================================================
  logic                    misr_clear;
  logic                    misr_enable;
  logic [MISR_W-1:0]       misr;
  logic                    lb_clear_logs;
  logic                    lb_fail;
  logic                    lb_abort_err;
  logic                    seg_end;
  logic [LB_ST_W-1:0]      lb_status;
  logic [LB_TOTAL_W-1:0]   lb_total;

  kd_scan_ep_lbist u_lbist (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_lock        (i_lock),
    .i_locked      (locked_r),
    .i_seed        (lb_seed),
    .i_count       (lb_count),
    .i_expect      (lb_expect),
    .i_start       (lb_start),
    .i_continue    (lb_continue),
    .i_compare     (lb_compare),
    .i_stop        (lb_stop),
    .i_clear_logs  (cfg_clear_logs),
    .i_busy_err    (parse_busy_err || cfg_busy_err),
    .o_begin       (lb_begin),
    .o_last        (lb_last),
    .o_stop        (lb_stopping),
    .i_load_end    (lb_load_end),
    .i_seq_end     (lb_seq_end),
    .i_shift       (shift_en_q),
    .o_gen_load    (gen_load),
    .o_gen_value   (gen_load_value),
    .i_gen_state   (gen_state),
    .o_misr_clear  (misr_clear),
    .o_misr_enable (misr_enable),
    .i_misr        (misr),
    .o_running     (lb_running),
    .o_clear_logs  (lb_clear_logs),
    .o_fail        (lb_fail),
    .o_abort_err   (lb_abort_err),
    .o_seg_end     (seg_end),
    .o_status      (lb_status),
    .o_total       (lb_total)
  );

  kd_scan_ep_misr u_misr (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_clear   (misr_clear),
    .i_enable  (misr_enable),
    .i_compact (compact),
    .o_misr    (misr)
  );

  // ===========================================================================
  // Logs
  // ===========================================================================
  logic                    snap_valid;
  resp_words_t             snap;
  logic                    snap_take;

  // A start clears the logs as a change of mode does
  assign clear_logs = cfg_clear_logs || lb_clear_logs;

  kd_scan_ep_log #(
    .FAIL_COUNT_W (FAIL_COUNT_W)
  ) u_log (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_commit         (commit),
    .i_commit_pattern (commit_pattern),
    .i_chain_fail     (pend_chain_fail),
    .i_fail_count     (pend_fail_count),
    .i_first_valid    (pend_first_valid),
    .i_first_slice    (pend_first_slice),
    .i_first_chain    (pend_first_chain),
    .i_clear_logs     (clear_logs),
    .i_clear_count    (clear_count),
    .i_fmt_err        (parse_fmt_err),
    .i_abort_err      (parse_abort_err || seq_abort_err || lb_abort_err),
    .i_mode           (mode),
    .i_lb_fail        (lb_fail),
    .i_lb_status      (lb_status),
    .i_lb_total       (lb_total),
    .i_lb_misr        (misr),
    .i_seg_end        (seg_end),
    .i_read_req       (read_req),
    .i_hold_req       (hold_req),
    .i_read_tag       (read_tag),
    .o_snap_valid     (snap_valid),
    .o_snap           (snap),
    .i_snap_take      (snap_take)
  );

  // ===========================================================================
  // Response ring
  // ===========================================================================
  kd_scan_ep_ring u_ring (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_ep_id      (i_ep_id),
    .i_ring_valid (i_ring_valid),
    .o_ring_ready (o_ring_ready),
    .i_ring_flit  (i_ring_flit),
    .o_ring_valid (o_ring_valid),
    .i_ring_ready (i_ring_ready),
    .o_ring_flit  (o_ring_flit),
    .i_snap_valid (snap_valid),
    .i_snap       (snap),
    .o_snap_take  (snap_take)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_locked_quiet : assert property (@(posedge i_clk) disable iff (!rst_n)
    i_lock |-> !(o_scan_en || o_shift_en || o_cap_en || (o_scan_in != '0)));
  a_input_stable : assert property (@(posedge i_clk) disable iff (!rst_n)
    (i_valid && !o_ready) |=> (i_valid && $stable(i_flit)));
  a_mode_change_clears : assert property (@(posedge i_clk) disable iff (!rst_n)
    mode_change |-> clear_logs);

  // Shifts and capture sequences at the pins during a segment. A capture
  // sequence starts where scan enable falls.
  int unsigned lb_shifts;
  int unsigned lb_captures;
  logic        scan_en_past;

  always_ff @(posedge i_clk) begin
    scan_en_past <= o_scan_en;
    if (lb_begin) begin
      lb_shifts   <= 0;
      lb_captures <= 0;
    end else if (lb_running) begin
      lb_shifts   <= lb_shifts + 32'(o_shift_en);
      lb_captures <= lb_captures + 32'(scan_en_past && !o_scan_en);
    end
  end

  a_lb_segment_counts : assert property (@(posedge i_clk) disable iff (!rst_n)
    (seg_end && lb_status[LB_ST_DONE_BIT]) |->
    ((lb_shifts == (32'(lb_count) + 1) * 32'(length)) && (lb_captures == 32'(lb_count))));
  a_lb_no_shift_locked : assert property (@(posedge i_clk) disable iff (!rst_n)
    (lb_running && i_lock) |-> !o_shift_en);
`endif

endmodule
