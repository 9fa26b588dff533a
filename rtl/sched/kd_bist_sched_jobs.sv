// =============================================================================
// kd_bist_sched_jobs.sv : job states, batch control, ends and results
// =============================================================================

module kd_bist_sched_jobs
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_lock,

  // Configuration and commands
  input  sched_job_t [JOBS-1:0]                 i_table,
  input  logic [SCH_WEIGHT_W-1:0]               i_budget,
  input  logic                                  i_run,
  input  logic                                  i_abort,
  input  logic                                  i_release,
  input  logic [JOBS-1:0]                       i_job_write,

  // Admission and packet builder
  input  logic                                  i_take,
  input  logic [SCHED_JOB_W-1:0]                i_take_job,
  input  logic                                  i_req_offered,
  input  logic                                  i_builder_idle,
  input  logic                                  i_startable_any,
  input  logic                                  i_stop_pick,
  input  logic [SCHED_JOB_W-1:0]                i_stop_pick_job,
  input  logic                                  i_stop_taken,
  input  logic [SCHED_JOB_W-1:0]                i_stop_taken_job,
  input  logic                                  i_ans_done,
  input  logic [SCHED_JOB_W-1:0]                i_ans_done_job,
  input  sched_lb_flags_t                       i_ans_done_flags,

  // Engine end reports
  input  logic [NUM_MBIST-1:0]                  i_mb_end,
  input  eng_end_e [NUM_MBIST-1:0]              i_mb_end_result,
  input  logic                                  i_ict_end,
  input  eng_end_e                              i_ict_end_result,

  // Timeouts
  input  logic [JOBS-1:0]                       i_expire,
  output logic [JOBS-1:0]                       o_timer_load,
  output logic [JOBS-1:0]                       o_timer_stop,
  output logic [JOBS-1:0]                       o_count_en,

  // Job view
  output sched_job_state_e [JOBS-1:0]           o_state,
  output logic [JOBS-1:0]                       o_pending,
  output logic [JOBS-1:0]                       o_active,
  output logic [JOBS-1:0]                       o_charged,
  output logic [JOBS-1:0]                       o_charged_nxt,
  output logic [JOBS-1:0]                       o_held,
  output logic [JOBS-1:0]                       o_lb_live,
  output logic [JOBS-1:0]                       o_stop_wait,
  output logic [JOBS-1:0][SCH_BATCH_W-1:0]      o_job_batch,
  output logic [JOBS-1:0][SCH_CYCLE_W-1:0]      o_job_start_read,
  output logic [JOBS-1:0][SCH_CYCLE_W-1:0]      o_job_end_read,
  output logic [JOBS-1:0][SCH_BATCH_W-1:0]      o_job_batch_read,

  // Batch view
  output sched_batch_e                          o_batch,
  output logic                                  o_batch_open,
  output logic                                  o_halt_now,
  output logic [SCH_BATCH_W-1:0]                o_batch_num,
  output logic [SCH_CYCLE_W-1:0]                o_cycle,
  output logic                                  o_fail_stop,
  output logic                                  o_error,

  // Engines, hub and interrupts
  output logic [NUM_MBIST-1:0]                  o_mb_abort,
  output logic                                  o_ict_abort,
  output logic [NUM_MBIST-1:0]                  o_mb_own,
  output logic                                  o_ict_own,
  output logic                                  o_fuse_prog_block,
  output logic                                  o_net_run,
  output logic                                  o_irq_done,
  output logic                                  o_irq_error
);

  // ===========================================================================
  // State
  // ===========================================================================
  sched_job_state_e [JOBS-1:0]          state_r;
  logic [JOBS-1:0]                      held_r;
  logic [JOBS-1:0]                      stop_abort_r;
  logic [JOBS-1:0]                      stop_sent_r;
  logic [JOBS-1:0]                      stop_pulse_r;
  logic [JOBS-1:0]                      stop_reached_r;
  logic [JOBS-1:0]                      started_r;
  logic [JOBS-1:0]                      ever_started_r;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]     start_cycle_r;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]     end_cycle_r;
  logic [JOBS-1:0][SCH_BATCH_W-1:0]     batch_r;

  sched_batch_e                         batch_r_state;
  logic                                 halt_r;
  logic                                 abort_seen_r;
  logic                                 fail_stop_r;
  logic                                 error_r;
  logic [SCH_BATCH_W-1:0]               batch_num_r;
  logic [SCH_CYCLE_W-1:0]               cycle_r;
  logic                                 net_run_r;
  logic                                 irq_done_r;
  logic                                 irq_error_r;
  logic [NUM_MBIST-1:0]                 mb_abort_r;
  logic                                 ict_abort_r;

  logic                                 running;

  assign running = (batch_r_state == BATCH_RUNNING);

  // ===========================================================================
  // Job kinds and engine ends
  // ===========================================================================
  logic [JOBS-1:0]        is_march;
  logic [JOBS-1:0]        is_ict;
  logic [JOBS-1:0]        is_lbist;
  logic [JOBS-1:0]        live;
  logic [JOBS-1:0]        end_now;
  sched_job_state_e [JOBS-1:0] report_state;

  function automatic sched_job_state_e engine_result(input eng_end_e result);
    unique case (result)
      ENG_PASS:    return JOB_PASSED;
      ENG_FAIL:    return JOB_FAILED;
      default:     return JOB_ABORTED;
    endcase
  endfunction

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      is_march[j] = (i_table[j].kind == KIND_MARCH);
      is_ict[j]   = (i_table[j].kind == KIND_ICT);
      is_lbist[j] = (i_table[j].kind == KIND_LBIST);
      live[j]     = (state_r[j] == JOB_RUNNING) || (state_r[j] == JOB_STOPPING);

      // An end report of the engine the job holds, or its last answer
      end_now[j]  = (is_march[j] && i_mb_end[i_table[j].target])
                    || (is_ict[j] && i_ict_end)
                    || (is_lbist[j] && i_ans_done && (32'(i_ans_done_job) == j));

      // Result of a running job that ends now
      if (is_lbist[j]) begin
        if (i_ans_done_flags.error) begin
          report_state[j] = JOB_ERROR;
        end else if (i_ans_done_flags.aborted) begin
          report_state[j] = JOB_ABORTED;
        end else if (i_ans_done_flags.failed) begin
          report_state[j] = JOB_FAILED;
        end else begin
          report_state[j] = JOB_PASSED;
        end
      end else if (is_march[j]) begin
        report_state[j] = engine_result(i_mb_end_result[i_table[j].target]);
      end else begin
        report_state[j] = engine_result(i_ict_end_result);
      end
    end
  end

  // ===========================================================================
  // Ends of this cycle and the stop on fail
  // ===========================================================================
  sched_job_state_e [JOBS-1:0] final_state;
  logic [JOBS-1:0]             ends;
  logic [JOBS-1:0]             lost_now;
  logic [JOBS-1:0]             timed_out_now;
  logic                        fail_trigger;

  always_comb begin
    fail_trigger = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      final_state[j]   = state_r[j];
      ends[j]          = 1'b0;
      lost_now[j]      = 1'b0;
      timed_out_now[j] = 1'b0;
      if (live[j] && end_now[j]) begin
        ends[j] = 1'b1;
        if (state_r[j] == JOB_RUNNING) begin
          final_state[j] = report_state[j];
        end else if (stop_abort_r[j]) begin
          final_state[j] = JOB_ABORTED;
        end else begin
          final_state[j]   = JOB_TIMED_OUT;
          timed_out_now[j] = 1'b1;
        end
      end else if ((state_r[j] == JOB_STOPPING) && i_expire[j]) begin
        ends[j]        = 1'b1;
        final_state[j] = JOB_LOST;
        lost_now[j]    = 1'b1;
      end
      if (ends[j] && i_table[j].stop_on_fail && (final_state[j] != JOB_PASSED)) begin
        fail_trigger = 1'b1;
      end
    end
    fail_trigger = fail_trigger && running && !i_lock;
  end

  // The lock ends every live job ABORTED, which stops the batch on fail too
  logic lock_fail;

  always_comb begin
    lock_fail = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (live[j] && i_table[j].stop_on_fail) begin
        lock_fail = 1'b1;
      end
    end
    lock_fail = lock_fail && running && i_lock;
  end

  logic halt_now;
  logic batch_end_now;
  logic any_live;

  assign any_live      = |live;
  assign halt_now      = running && !i_lock && (i_abort || fail_trigger);
  assign batch_end_now = running && !i_lock && !any_live && !i_req_offered && i_builder_idle
                         && !i_startable_any;

  // ===========================================================================
  // Charges of the next cycle
  // ===========================================================================
  // Written from the job states and engine events alone, without the RUN,
  // table write and ABORT branches of the next-state logic below, to keep the
  // register decode off the load sum path. The branches leave the charges
  // as they are: RUN and table writes come only while no job is live or
  // pending, a write to a held entry is refused, and ABORT keeps a job
  // charged. a_charged_nxt checks the two forms against each other.
  logic [JOBS-1:0] charge_kept;
  logic [JOBS-1:0] held_kept;
  logic [JOBS-1:0] held_nxt;

  // Held charge release: late report, last answer, RELEASE or the lock
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      charge_kept[j] = !i_lock
                       && (((state_r[j] == JOB_PENDING) && i_take && (32'(i_take_job) == j))
                           || ((state_r[j] == JOB_RUNNING) && !ends[j])
                           || ((state_r[j] == JOB_STOPPING) && (!ends[j] || lost_now[j])));
      held_kept[j]   = !i_lock && held_r[j] && !end_now[j] && !i_release;
      held_nxt[j]    = held_kept[j] || (!i_lock && lost_now[j]);
    end
  end

  // ===========================================================================
  // Job next state
  // ===========================================================================
  sched_job_state_e [JOBS-1:0]  state_nxt;
  logic [JOBS-1:0]              stop_abort_nxt;
  logic [JOBS-1:0]              stop_sent_nxt;
  logic [JOBS-1:0]              stop_pulse_nxt;
  logic [JOBS-1:0]              stop_reached_nxt;
  logic [JOBS-1:0]              started_nxt;
  logic [JOBS-1:0]              start_we;
  logic [JOBS-1:0]              end_we;
  logic [JOBS-1:0]              skip_at_end;
  logic                         refuse;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      state_nxt[j]        = state_r[j];
      stop_abort_nxt[j]   = stop_abort_r[j];
      stop_sent_nxt[j]    = stop_sent_r[j];
      stop_pulse_nxt[j]   = 1'b0;
      stop_reached_nxt[j] = stop_reached_r[j];
      started_nxt[j]      = started_r[j];
      start_we[j]         = 1'b0;
      end_we[j]           = 1'b0;
      skip_at_end[j]      = 1'b0;
      o_timer_load[j]     = 1'b0;
      o_timer_stop[j]     = 1'b0;

      refuse = (i_table[j].kind > KIND_LBIST)
               || ((is_ict[j] || is_lbist[j]) && (i_table[j].target != '0))
               || (i_table[j].weight > i_budget)
               || ((is_march[j] || is_lbist[j]) && (i_table[j].mask == '0));

      if (i_lock) begin
        // The lock wire has stopped every engine
        if (running && live[j]) begin
          state_nxt[j] = JOB_ABORTED;
          end_we[j]    = 1'b1;
        end else if (running && (state_r[j] == JOB_PENDING)) begin
          state_nxt[j] = JOB_SKIPPED;
          end_we[j]    = 1'b1;
        end else if (i_job_write[j]) begin
          state_nxt[j]   = JOB_IDLE;
          started_nxt[j] = 1'b0;
        end
      end else if (i_run) begin
        // A held entry stays LOST, even when this edge releases its charge
        if ((i_table[j].kind != KIND_NONE) && !held_r[j]) begin
          state_nxt[j]   = refuse ? JOB_REFUSED : JOB_PENDING;
          started_nxt[j] = 1'b0;
        end
      end else if (i_job_write[j]) begin
        state_nxt[j]   = JOB_IDLE;
        started_nxt[j] = 1'b0;
      end else begin
        unique case (state_r[j])
          JOB_PENDING: begin
            if (i_take && (32'(i_take_job) == j)) begin
              state_nxt[j]        = i_abort ? JOB_STOPPING : JOB_RUNNING;
              stop_abort_nxt[j]   = 1'b1;
              stop_sent_nxt[j]    = 1'b0;
              stop_pulse_nxt[j]   = i_abort && !is_lbist[j];
              stop_reached_nxt[j] = 1'b0;
              started_nxt[j]      = 1'b1;
              start_we[j]         = 1'b1;
              o_timer_load[j]     = 1'b1;
            end else if (batch_end_now) begin
              state_nxt[j]   = JOB_SKIPPED;
              end_we[j]      = 1'b1;
              skip_at_end[j] = 1'b1;
            end else if (halt_now) begin
              state_nxt[j] = JOB_SKIPPED;
              end_we[j]    = 1'b1;
            end
          end
          JOB_RUNNING: begin
            if (ends[j]) begin
              state_nxt[j] = final_state[j];
              end_we[j]    = 1'b1;
            end else if (i_expire[j] || i_abort) begin
              state_nxt[j]        = JOB_STOPPING;
              stop_abort_nxt[j]   = !i_expire[j];
              stop_sent_nxt[j]    = 1'b0;
              stop_pulse_nxt[j]   = !is_lbist[j];
              stop_reached_nxt[j] = 1'b0;
            end
          end
          JOB_STOPPING: begin
            if (ends[j]) begin
              state_nxt[j] = final_state[j];
              end_we[j]    = 1'b1;
            end else begin
              if (i_stop_pick && (32'(i_stop_pick_job) == j)) begin
                stop_sent_nxt[j] = 1'b1;
              end
              // The stop reaches the engine: abort pulse, or stop CONFIG taken
              if ((stop_pulse_r[j] && !is_lbist[j])
                  || (i_stop_taken && (32'(i_stop_taken_job) == j))) begin
                stop_reached_nxt[j] = 1'b1;
                o_timer_load[j]     = 1'b1;
                o_timer_stop[j]     = 1'b1;
              end
            end
          end
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Batch next state
  // ===========================================================================
  logic         batch_ends;
  logic         error_event;

  assign batch_ends  = (running && i_lock) || batch_end_now;
  assign error_event = |(timed_out_now & ~{JOBS{i_lock}}) || |(lost_now & ~{JOBS{i_lock}})
                       || |skip_at_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      batch_r_state <= BATCH_IDLE;
      halt_r        <= 1'b0;
      abort_seen_r  <= 1'b0;
      fail_stop_r   <= 1'b0;
      error_r       <= 1'b0;
      batch_num_r   <= '0;
      cycle_r       <= '0;
      net_run_r     <= 1'b0;
      irq_done_r    <= 1'b0;
      irq_error_r   <= 1'b0;
    end else begin
      net_run_r   <= i_run;
      irq_done_r  <= batch_ends;
      irq_error_r <= error_event;

      if (running && (cycle_r != '1)) begin
        cycle_r <= cycle_r + SCH_CYCLE_W'(1);
      end
      if (error_event) begin
        error_r <= 1'b1;
      end

      if (running && i_lock) begin
        batch_r_state <= BATCH_ABORTED;
        if (lock_fail) begin
          fail_stop_r <= 1'b1;
        end
      end else if (i_run) begin
        batch_r_state <= BATCH_RUNNING;
        batch_num_r   <= batch_num_r + SCH_BATCH_W'(1);
        cycle_r       <= '0;
        halt_r        <= 1'b0;
        abort_seen_r  <= 1'b0;
        fail_stop_r   <= 1'b0;
        error_r       <= 1'b0;
      end else if (running) begin
        if (halt_now) begin
          halt_r <= 1'b1;
        end
        if (i_abort) begin
          abort_seen_r <= 1'b1;
        end
        if (fail_trigger) begin
          fail_stop_r <= 1'b1;
        end
        if (batch_end_now) begin
          batch_r_state <= (abort_seen_r || i_abort) ? BATCH_ABORTED : BATCH_DONE;
        end
      end
    end
  end

  // ===========================================================================
  // Job registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < JOBS; j++) begin
        state_r[j] <= JOB_IDLE;
      end
      held_r         <= '0;
      stop_abort_r   <= '0;
      stop_sent_r    <= '0;
      stop_pulse_r   <= '0;
      stop_reached_r <= '0;
      started_r      <= '0;
      ever_started_r <= '0;
    end else begin
      state_r        <= state_nxt;
      held_r         <= held_nxt;
      stop_abort_r   <= stop_abort_nxt;
      stop_sent_r    <= stop_sent_nxt;
      stop_pulse_r   <= stop_pulse_nxt;
      stop_reached_r <= stop_reached_nxt;
      started_r      <= started_nxt;
      ever_started_r <= ever_started_r | start_we;
    end
  end

  // Cycles are read only under started_r and the state, and batch numbers
  // under ever_started_r. A write or RUN clears the cycles but keeps the
  // batch number of the last start.
  always_ff @(posedge i_clk) begin
    for (int j = 0; j < JOBS; j++) begin
      if (start_we[j]) begin
        start_cycle_r[j] <= cycle_r;
        batch_r[j]       <= batch_num_r;
      end
      if (end_we[j]) begin
        end_cycle_r[j] <= cycle_r;
      end
    end
  end

  // ===========================================================================
  // Engine abort pulses
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mb_abort_r  <= '0;
      ict_abort_r <= 1'b0;
    end else begin
      mb_abort_r  <= '0;
      ict_abort_r <= 1'b0;
      for (int j = 0; j < JOBS; j++) begin
        if (stop_pulse_nxt[j] && is_march[j]) begin
          mb_abort_r[i_table[j].target] <= 1'b1;
        end
        if (stop_pulse_nxt[j] && is_ict[j]) begin
          ict_abort_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic [NUM_MBIST-1:0] named_march;
  logic                 named_ict;

  always_comb begin
    named_march = '0;
    named_ict   = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (state_r[j] != JOB_REFUSED) begin
        if (is_march[j]) begin
          named_march[i_table[j].target] = 1'b1;
        end
        if (is_ict[j]) begin
          named_ict = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      o_pending[j]     = (state_r[j] == JOB_PENDING);
      o_active[j]      = o_pending[j] || live[j];
      o_charged[j]     = live[j] || held_r[j];
      o_charged_nxt[j] = charge_kept[j] || held_kept[j];
      o_lb_live[j]     = o_charged[j] && is_lbist[j];
      o_stop_wait[j]   = (state_r[j] == JOB_STOPPING) && is_lbist[j] && !stop_sent_r[j];
      o_count_en[j]    = (state_r[j] == JOB_RUNNING)
                         || ((state_r[j] == JOB_STOPPING) && stop_reached_r[j]);
      o_job_start_read[j] = started_r[j] ? start_cycle_r[j] : '0;
      o_job_batch_read[j] = ever_started_r[j] ? batch_r[j] : '0;
      o_job_end_read[j]   = ((state_r[j] >= JOB_PASSED) && (state_r[j] != JOB_REFUSED))
                            ? end_cycle_r[j] : '0;
    end
  end

  assign o_state           = state_r;
  assign o_held            = held_r;
  assign o_job_batch       = batch_r;
  assign o_batch           = batch_r_state;
  assign o_batch_open      = running && !halt_r;
  assign o_halt_now        = halt_now;
  assign o_batch_num       = batch_num_r;
  assign o_cycle           = cycle_r;
  assign o_fail_stop       = fail_stop_r;
  assign o_error           = error_r;
  assign o_mb_abort        = mb_abort_r;
  assign o_ict_abort       = ict_abort_r;
  assign o_mb_own          = running ? named_march : '0;
  assign o_ict_own         = running && named_ict;
  assign o_fuse_prog_block = |o_mb_own;
  assign o_net_run         = net_run_r;
  assign o_irq_done        = irq_done_r;
  assign o_irq_error       = irq_error_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [JOBS-1:0] charged_by_state;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      charged_by_state[j] = (state_nxt[j] == JOB_RUNNING) || (state_nxt[j] == JOB_STOPPING)
                            || held_nxt[j];
    end
  end

  // A job ends only on a report after its own start: it was live in an
  // earlier cycle, so the take was in an earlier cycle
  a_end_after_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_take && (32'(i_take_job) < JOBS)) |-> !ends[i_take_job]);
  a_take_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> (32'(i_take_job) < JOBS) && (state_r[i_take_job] == JOB_PENDING));
  a_take_in_open_batch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_batch_open);
  for (genvar j = 0; j < JOBS; j++) begin : g_job_assert
    a_held_lost : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_r[j] |-> (state_r[j] == JOB_LOST));
    a_end_is_live : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ends[j] && !i_lock) |-> live[j]);
    a_late_report_releases : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r[j] && end_now[j]) |=> !held_r[j]);
    a_write_idles : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_write[j] |=> (state_r[j] == JOB_IDLE) && !started_r[j]);
  end
  a_charged_nxt : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_charged_nxt == charged_by_state);
`endif

endmodule
