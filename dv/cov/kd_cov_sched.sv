// =============================================================================
// kd_cov_sched.sv : BIST scheduler cover points
// =============================================================================

module kd_cov_sched
  import kd_pkg::*;
  import kd_sched_ref_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_top_rst_n,
  input  logic                            i_por_n,
  input  logic                            i_trst_n,
  input  logic                            i_tck,
  input  logic                            i_tms,
  input  logic                            i_rst_n,
  input  logic                            i_lock,
  input  logic                            i_reg_valid,
  input  reg_req_t                        i_reg_req,
  input  logic [NUM_MBIST-1:0]            i_mb_start_ready,
  input  logic [NUM_MBIST-1:0]            i_mb_end,
  input  eng_end_e [NUM_MBIST-1:0]        i_mb_end_result,
  input  logic                            i_ict_start_ready,
  input  logic                            i_ict_end,
  input  eng_end_e                        i_ict_end_result,
  input  logic                            i_fuse_busy,
  input  logic                            i_net_req_ready,
  input  logic                            i_net_ready,
  input  logic                            i_ans_valid,
  input  logic [EP_ID_W-1:0]              i_ans_ep,
  input  logic [FLIT_W-1:0]               i_ans_tag,
  input  logic [LB_ST_W-1:0]              i_ans_lb_status
);

  // The job events are those of the reference model stepped from the ports,
  // which the quadrant bench checks against the registers. Of several ends
  // in one cycle only the last is sampled.
  kd_sched_ref model = new();

  longint      cyc = 0;
  int unsigned ends_seen = 0;
  int unsigned takes_seen = 0;

  logic        ev_end;
  logic [2:0]  ev_kind;
  logic [3:0]  ev_result;
  logic        ev_refused;
  logic        ev_run;
  logic [9:0]  ev_stagger;
  logic        ev_run_held;
  logic        ev_barrier_take;
  logic        ev_stop_on_fail;
  logic        ev_abort;
  logic        ev_release_write;
  logic        ev_release_late;
  logic        running;
  int unsigned tms_highs = 0;

  // ===========================================================================
  // Model step and events
  // ===========================================================================
  always @(negedge i_clk) begin
    sched_in_t in;
    bit        held_before [SCHED_JOBS];
    bit        stopped_before;
    bit        abort_before;
    bit        any_held_before;
    int        batch_before;
    in.cycle         = cyc;
    in.rst_n         = i_rst_n;
    in.lock          = i_lock;
    in.reg_valid     = i_reg_valid;
    in.reg_req       = i_reg_req;
    in.mb_ready      = i_mb_start_ready;
    in.mb_end        = i_mb_end;
    for (int k = 0; k < NUM_MBIST; k++) in.mb_result[k] = i_mb_end_result[k];
    in.ict_ready     = i_ict_start_ready;
    in.ict_end       = i_ict_end;
    in.ict_result    = i_ict_end_result;
    in.fuse_busy     = i_fuse_busy;
    in.net_req_ready = i_net_req_ready;
    in.net_ready     = i_net_ready;
    in.ans_valid     = i_ans_valid;
    in.ans_ep        = i_ans_ep;
    in.ans_tag       = i_ans_tag;
    in.ans_lb        = i_ans_lb_status;
    foreach (held_before[j]) held_before[j] = model.jobs[j].held;
    stopped_before  = model.stopped_on_fail;
    abort_before    = model.abort_seen;
    any_held_before = model.any_held();
    batch_before    = model.batches;
    model.step(in);
    cyc++;

    ev_end           = 1'b0;
    ev_kind          = '0;
    ev_result        = '0;
    ev_refused       = 1'b0;
    ev_run           = model.batches != batch_before;
    ev_stagger       = model.stagger;
    ev_run_held      = ev_run && any_held_before;
    ev_barrier_take  = 1'b0;
    ev_stop_on_fail  = model.stopped_on_fail && !stopped_before;
    ev_abort         = model.abort_seen && !abort_before;
    ev_release_write = i_reg_valid && i_reg_req.write && (i_reg_req.addr[7:0] == SR_CTRL)
                       && i_reg_req.wdata[CMD_RELEASE] && any_held_before && !i_lock;
    ev_release_late  = 1'b0;
    foreach (held_before[j]) begin
      if (held_before[j] && !model.jobs[j].held && !ev_release_write && !i_lock) ev_release_late = 1'b1;
    end
    if (ev_run) foreach (model.jobs[j]) if (model.jobs[j].state == JS_REFUSED) ev_refused = 1'b1;
    while (ends_seen < model.ends.size()) begin
      ev_end    = 1'b1;
      ev_kind   = 3'(model.kind_of(model.ends[ends_seen].job));
      ev_result = 4'(model.ends[ends_seen].result);
      ends_seen++;
    end
    while (takes_seen < model.takes.size()) begin
      int j;
      j = model.takes[takes_seen].job;
      if (model.jobs[j].ctrl[JC_BARRIER] && j > 0) ev_barrier_take = 1'b1;
      takes_seen++;
    end
    running = model.batch_state == BS_RUNNING;
  end

  // Five TMS highs in a row reach Test-Logic-Reset
  always @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) tms_highs <= 0;
    else if (i_tms) tms_highs <= (tms_highs < 5) ? tms_highs + 1 : 5;
    else tms_highs <= 0;
  end

  // ===========================================================================
  // Job results by kind
  // ===========================================================================
  c_march_passed: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_MARCH && ev_result == JS_PASSED);
  c_march_failed: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_MARCH && ev_result == JS_FAILED);
  c_march_aborted: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_MARCH && ev_result == JS_ABORTED);
  c_march_timed_out: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_MARCH && ev_result == JS_TIMED_OUT);
  c_march_skipped: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_MARCH && ev_result == JS_SKIPPED);
  c_ict_passed: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_ICT && ev_result == JS_PASSED);
  c_ict_failed: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_ICT && ev_result == JS_FAILED);
  c_ict_aborted: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_ICT && ev_result == JS_ABORTED);
  c_ict_timed_out: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_ICT && ev_result == JS_TIMED_OUT);
  c_ict_skipped: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_ICT && ev_result == JS_SKIPPED);
  c_lbist_passed: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_PASSED);
  c_lbist_aborted: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_ABORTED);
  c_lbist_error: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_ERROR);
  c_lbist_timed_out: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_TIMED_OUT);
  c_lbist_lost: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_LOST);
  c_lbist_skipped: cover property (@(posedge i_clk) ev_end && ev_kind == KIND_LBIST && ev_result == JS_SKIPPED);
  c_refused: cover property (@(posedge i_clk) ev_refused);

  // ===========================================================================
  // Batch controls
  // ===========================================================================
  c_stagger_zero: cover property (@(posedge i_clk) ev_run && ev_stagger == 10'd0);
  c_stagger_max: cover property (@(posedge i_clk) ev_run && ev_stagger == 10'd1023);
  c_barrier_take: cover property (@(posedge i_clk) ev_barrier_take);
  c_stop_on_fail: cover property (@(posedge i_clk) ev_stop_on_fail);
  c_charge_into_batch: cover property (@(posedge i_clk) ev_run_held);
  c_release_late: cover property (@(posedge i_clk) ev_release_late);
  c_release_write: cover property (@(posedge i_clk) ev_release_write);
  c_abort_batch: cover property (@(posedge i_clk) ev_abort);

  // ===========================================================================
  // Lock and resets during a batch
  // ===========================================================================
  c_lock_batch: cover property (@(posedge i_clk) running && i_lock);
  c_func_reset_batch: cover property (@(posedge i_clk) running && !i_top_rst_n && i_por_n);
  c_por_batch: cover property (@(posedge i_clk) running && !i_por_n);
  c_trst_batch: cover property (@(posedge i_clk) running && !i_trst_n);
  c_tlr_batch: cover property (@(posedge i_clk) running && i_trst_n && tms_highs == 5);

endmodule

bind kd_top kd_cov_sched u_cov_sched (
  .i_clk             (i_clk),
  .i_top_rst_n       (i_rst_n),
  .i_por_n           (i_por_n),
  .i_trst_n          (i_trst_n),
  .i_tck             (i_tck),
  .i_tms             (i_tms),
  .i_rst_n           (u_sched.i_rst_n),
  .i_lock            (u_sched.i_lock),
  .i_reg_valid       (u_sched.i_reg_valid),
  .i_reg_req         (u_sched.i_reg_req),
  .i_mb_start_ready  (u_sched.i_mb_start_ready),
  .i_mb_end          (u_sched.i_mb_end),
  .i_mb_end_result   (u_sched.i_mb_end_result),
  .i_ict_start_ready (u_sched.i_ict_start_ready),
  .i_ict_end         (u_sched.i_ict_end),
  .i_ict_end_result  (u_sched.i_ict_end_result),
  .i_fuse_busy       (u_sched.i_fuse_busy),
  .i_net_req_ready   (u_sched.i_net_req_ready),
  .i_net_ready       (u_sched.i_net_ready),
  .i_ans_valid       (u_sched.i_ans_valid),
  .i_ans_ep          (u_sched.i_ans_ep),
  .i_ans_tag         (u_sched.i_ans_tag),
  .i_ans_lb_status   (u_sched.i_ans_lb_status)
);
