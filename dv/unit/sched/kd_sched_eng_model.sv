// =============================================================================
// kd_sched_eng_model.sv : March or interconnect engine seen by the scheduler
// =============================================================================

module kd_sched_eng_model
  import kd_pkg::*;
#(
  parameter string NAME = "eng"
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_lock,
  input  logic                         i_start_valid,
  output logic                         o_start_ready,
  input  logic [COLLARS_PER_MBIST-1:0] i_mem_sel,
  input  logic                         i_abort,
  output logic                         o_end,
  output eng_end_e                     o_end_result,
  input  logic                         i_own,
  input  longint                       i_cycle
);

  // ===========================================================================
  // Run plans
  // ===========================================================================
  // A plan fixes one scheduled run. A duration of -1 never ends by itself,
  // and an abort delay of -1 ignores both the abort pulse and the lock.
  typedef struct {
    int       duration;
    eng_end_e result;
    int       abort_delay;
  } plan_t;

  plan_t plans [$];

  // Random plan knobs, used when no plan is queued
  int ready_drop_pct;
  int dur_min;
  int dur_max;
  int fail_pct;
  int deaf_pct;
  int hang_pct;
  int abort_delay_max;
  int recover_max;

  // Directed timing: ready low before ready_from, and the running run's
  // report placed in finish_cycle
  longint   ready_from;
  longint   finish_cycle;
  eng_end_e finish_result;

  // ===========================================================================
  // Run state
  // ===========================================================================
  bit          running;
  bit          aborting;
  plan_t       run_plan;
  int          remaining;
  int          recover;
  longint      run_start;
  bit          stray_pending;
  eng_end_e    stray_result;
  bit          lock_q;
  bit          gated;
  int          errors;

  initial begin
    ready_drop_pct  = 10;
    dur_min         = 20;
    dur_max         = 200;
    fail_pct        = 20;
    deaf_pct        = 0;
    hang_pct        = 0;
    abort_delay_max = 6;
    recover_max     = 3;
    ready_from      = 0;
    finish_cycle    = -1;
    finish_result   = ENG_PASS;
    errors          = 0;
    o_start_ready   = 1'b0;
    o_end           = 1'b0;
    o_end_result    = ENG_PASS;
  end

  function automatic int draw(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic plan_t random_plan();
    plan_t p;
    p.duration    = draw(dur_min, dur_max);
    p.result      = (draw(1, 100) <= fail_pct) ? ENG_FAIL : ENG_PASS;
    p.abort_delay = draw(0, abort_delay_max);
    if (draw(1, 100) <= deaf_pct) p.abort_delay = -1;
    if (draw(1, 100) <= hang_pct) begin
      p.duration    = -1;
      p.abort_delay = -1;
    end
    return p;
  endfunction

  // ===========================================================================
  // Bench controls
  // ===========================================================================
  function automatic void push_plan(int duration, eng_end_e result, int abort_delay = 2);
    plan_t p;
    p.duration    = duration;
    p.result      = result;
    p.abort_delay = abort_delay;
    plans.push_back(p);
  endfunction

  function automatic void clear_plans();
    plans.delete();
  endfunction

  // A reset of the engine by other means: the run stops with no report
  function automatic void kill();
    running  = 1'b0;
    aborting = 1'b0;
  endfunction

  // An end report that follows no scheduled start
  function automatic void stray_end(eng_end_e result);
    stray_pending = 1'b1;
    stray_result  = result;
  endfunction

  // Ends the running run with its report in cycle report_cycle
  function automatic void finish_at(longint report_cycle, eng_end_e result);
    finish_cycle  = report_cycle;
    finish_result = result;
  endfunction

  // Drawing power: a run taken and not yet ended or gated by the lock
  function automatic bit powered();
    return running && !gated;
  endfunction

  // ===========================================================================
  // Engine
  // ===========================================================================
  // o_end follows the edge at which remaining reaches zero, so a run taken in
  // cycle s with duration d reports in cycle s + d + 2
  always @(posedge i_clk) begin
    bit       end_now;
    eng_end_e end_result;
    end_now    = 1'b0;
    end_result = ENG_PASS;

    if (!i_rst_n) begin
      running       = 1'b0;
      aborting      = 1'b0;
      stray_pending = 1'b0;
      recover       = 0;
      lock_q        = 1'b0;
      o_start_ready <= 1'b0;
      o_end         <= 1'b0;
      o_end_result  <= ENG_PASS;
    end else begin
      // Start handshake
      if (i_start_valid && o_start_ready) begin
        if (running) $fatal(1, "%s: start taken while running", NAME);
        if (!i_own) begin
          errors++;
          $display("ERROR: %s: start taken while the batch does not own the engine", NAME);
        end
        running     = 1'b1;
        aborting    = 1'b0;
        run_plan    = (plans.size() != 0) ? plans.pop_front() : random_plan();
        remaining   = run_plan.duration;
        run_start   = i_cycle;
        gated       = 1'b0;
      end else if (running) begin
        // Abort pulse or rising lock. The lock wire stops the run's
        // operations even in an engine that never reports.
        if (i_lock) gated = 1'b1;
        if ((i_abort || (i_lock && !lock_q)) && !aborting && (run_plan.abort_delay >= 0)) begin
          aborting  = 1'b1;
          remaining = run_plan.abort_delay;
        end else if (i_lock && !lock_q && (run_plan.abort_delay < 0)) begin
          running = 1'b0;
        end

        if (running && (finish_cycle == i_cycle + 1)) begin
          remaining        = 0;
          aborting         = 1'b0;
          run_plan.result  = finish_result;
          finish_cycle     = -1;
        end

        if (running && (remaining == 0)) begin
          end_now    = 1'b1;
          end_result = aborting ? ENG_ABORTED : run_plan.result;
          running    = 1'b0;
          aborting   = 1'b0;
          recover    = draw(0, recover_max);
        end else if (running && (remaining > 0)) begin
          remaining--;
        end
      end

      if (!end_now && stray_pending) begin
        end_now       = 1'b1;
        end_result    = stray_result;
        stray_pending = 1'b0;
      end
      o_end        <= end_now;
      o_end_result <= end_now ? end_result : ENG_PASS;

      // Ready: a flop, low while running, recovering or locked, and at random
      if (recover > 0) recover--;
      o_start_ready <= !running && (recover == 0) && !i_lock && (draw(1, 100) > ready_drop_pct)
                       && (i_cycle + 1 >= ready_from);
      lock_q = i_lock;
    end
  end

endmodule
