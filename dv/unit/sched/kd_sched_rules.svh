// =============================================================================
// kd_sched_rules.svh : directed cases of stops, CTRL and first cycles
// =============================================================================

  // ===========================================================================
  // STOP_TIMEOUT and the second timeout of jobs with timeout zero
  // ===========================================================================
  task automatic test_stop_timeout();
    logic [31:0] d;
    bit          error;
    longint      x;
    longint      a;
    logic [31:0] values [4] = '{32'd1, 32'hFFFF_FFFF, 32'h8000_0000, 32'd4095};
    exact_timing();
    trace_on();

    // Reset value, writes and refusals with no batch
    rd(SR_STOP_TIMEOUT, d);
    check(d == 32'(STOP_TIMEOUT_RESET), $sformatf("STOP_TIMEOUT reset value 0x%08h", d));
    wr_err(SR_STOP_TIMEOUT, 32'h0, "STOP_TIMEOUT of zero");
    rd(SR_STOP_TIMEOUT, d);
    check(d == 32'(STOP_TIMEOUT_RESET), "STOP_TIMEOUT changed by a refused write");
    foreach (values[i]) begin
      wr_ok(SR_STOP_TIMEOUT, values[i]);
      rd(SR_STOP_TIMEOUT, d);
      check(d == values[i], $sformatf("STOP_TIMEOUT 0x%08h read as 0x%08h", values[i], d));
    end
    reset_dut();
    rd(SR_STOP_TIMEOUT, d);
    check(d == 32'(STOP_TIMEOUT_RESET), "STOP_TIMEOUT after reset");

    // Refused while a batch runs
    setup(1000, 0);
    wr_ok(SR_STOP_TIMEOUT, 32'd300);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_0001, 100);
    mb_plan(0, 400, ENG_PASS);
    write_table();
    run_batch();
    wait_take(0);
    wr_err(SR_STOP_TIMEOUT, 32'd50, "STOP_TIMEOUT during a batch");
    wr_err(SR_STOP_TIMEOUT, 32'd0, "STOP_TIMEOUT of zero during a batch");
    rd(SR_STOP_TIMEOUT, d);
    check(d == 32'd300, "STOP_TIMEOUT changed during a batch");
    wait_batch("STOP_TIMEOUT during a batch");
    read_back();

    // ABORT of jobs with timeout zero: endpoints and a March controller that
    // never answer are lost at STOP_TIMEOUT, the interconnect engine reports
    // its abort, and the batch ends
    clear_table();
    tbl[0] = job_lbist(32'h0000_0F00, 100);
    for (int e = 8; e < 12; e++) u_net.push_ep_plan(e, 1'b0, -1, 1'b0, -1);
    tbl[1] = job_march(1, 32'h0000_0001, 100);
    mb_plan(1, -1, ENG_PASS, -1);
    tbl[2] = job_ict(100);
    u_ict.push_plan(-1, ENG_PASS, 2);
    write_table();
    run_batch();
    wait_take(2);
    wait_cycles(40);
    x = cycle;
    write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
    check(!error, "ABORT answered error");
    wait_batch("ABORT of jobs with timeout zero");
    read_back();
    a = request_seen(PE_STOP_REQ, 32'h0000_0F00, x);
    expect_result(0, JS_LOST, "logic BIST job with timeout zero after ABORT");
    expect_seen(end_cycle(0), a + 300, "loss of job 0");
    expect_result(1, JS_LOST, "March job with timeout zero after ABORT");
    expect_seen(end_cycle(1), x + 1 + 300, "loss of job 1");
    expect_result(2, JS_ABORTED, "interconnect job with timeout zero after ABORT");
    check(model.batch_state == BS_ABORTED, "batch ended ABORTED");
    check(port_seen(PE_IRQ_DONE, 0, x) > 0, "no batch done event after ABORT");
    meet_note($sformatf({"ABORT in cycle %0d, stop reached the endpoints in cycle %0d, jobs 0 and 1 ",
                         "lost in cycles %0d and %0d"}, x, a, end_cycle(0), end_cycle(1)));
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);

    // A nonzero own timeout wins over STOP_TIMEOUT
    clear_table();
    tbl[0] = job_lbist(32'h0000_0003, 100, 500);
    u_net.push_ep_plan(0, 1'b0, -1, 1'b0, -1);
    u_net.push_ep_plan(1, 1'b0, -1, 1'b0, -1);
    write_table();
    run_batch();
    wait_take(0);
    wait_cycles(40);
    x = cycle;
    write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
    wait_batch("own timeout after ABORT");
    read_back();
    a = request_seen(PE_STOP_REQ, 32'h0000_0003, x);
    expect_result(0, JS_LOST, "own timeout after ABORT");
    expect_seen(end_cycle(0), a + 500, "loss at the own timeout");
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);

    // An engine that reports its abort three cycles after the pulse ends
    // ABORTED with STOP_TIMEOUT 3 and is lost with 2
    for (int stop = 3; stop >= 2; stop--) begin
      wr_ok(SR_STOP_TIMEOUT, 32'(stop));
      clear_table();
      tbl[0] = job_march(2, 32'h0000_0001, 100);
      mb_plan(2, -1, ENG_PASS, 2);
      write_table();
      run_batch();
      wait_take(0);
      wait_cycles(20);
      x = cycle;
      write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
      wait_batch($sformatf("STOP_TIMEOUT %0d", stop));
      wait_cycles(4);
      read_back();
      expect_seen(port_seen(PE_MB_END, 2, x), x + 4, "abort report");
      expect_result(0, (stop == 3) ? JS_ABORTED : JS_LOST, $sformatf("STOP_TIMEOUT %0d", stop));
      check(!model.any_held(), "late abort report left the charge held");
      meet_note($sformatf("STOP_TIMEOUT %0d, abort pulse in cycle %0d, report in cycle %0d, job 0 %s", stop,
                          x + 1, x + 4, state_name(result_of(0))));
    end

    // The default of 4,096, restored by a reset
    reset_dut();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_lbist(32'h0000_0040, 100);
    u_net.push_ep_plan(6, 1'b0, -1, 1'b0, -1);
    write_table();
    run_batch();
    wait_take(0);
    wait_cycles(20);
    x = cycle;
    write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
    wait_batch("default STOP_TIMEOUT");
    read_back();
    a = request_seen(PE_STOP_REQ, 32'h0000_0040, x);
    expect_result(0, JS_LOST, "default STOP_TIMEOUT");
    expect_seen(end_cycle(0), a + STOP_TIMEOUT_RESET, "loss at the default STOP_TIMEOUT");
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
  endtask

  // ===========================================================================
  // Stop time of a logic BIST job on 32 endpoints
  // ===========================================================================
  // The network model answers as late as the stop time allows, with a capture
  // sequence of 767 cycles (D and G of 255). Its last counted answer is the
  // first of the last endpoint, 12 cycles before the bound's 2N-th answer.
  task automatic test_stop_time();
    int     capture;
    int     bound;
    int     needed;
    int     cases [3];
    int     stops [2];
    longint a;
    longint x;
    bit     error;
    exact_timing();
    trace_on();
    setup(1000, 0);
    capture = 767;
    bound   = capture + 85 + 24 * NUM_EPS;
    needed  = bound - 12;
    check(bound == 1620, $sformatf("stop time bound %0d", bound));
    u_net.capture_cycles = capture;
    cases = '{bound, needed, needed - 1};

    // Stopped by the timeout, which is also the second timeout
    foreach (cases[i]) begin
      clear_table();
      tbl[0] = job_lbist(32'hFFFF_FFFF, 100, cases[i]);
      for (int e = 0; e < NUM_EPS; e++) u_net.push_ep_plan(e, 1'b0, -1, 1'b0, -1);
      batch($sformatf("stop time, timeout %0d", cases[i]));
      a = request_seen(PE_STOP_REQ, 32'hFFFF_FFFF, model.run_cycle);
      expect_seen(port_seen(PE_ANSWER, NUM_EPS - 1, a), a + needed - 1, "last counted answer pulse");
      expect_result(0, (cases[i] >= needed) ? JS_TIMED_OUT : JS_LOST,
                    $sformatf("stop time with timeout %0d", cases[i]));
      wait_cycles(40);
      check(!model.any_held(), "late answer left the charge held");
      meet_note($sformatf("timeout %0d, stop request in cycle %0d, last counted answer cycle %0d, job 0 %s",
                          cases[i], a, a + needed, state_name(result_of(0))));
    end

    // Timeout zero, stopped by ABORT, with STOP_TIMEOUT at the bound and one
    // cycle short of the model's stop time
    stops = '{bound, needed - 1};
    foreach (stops[i]) begin
      wr_ok(SR_STOP_TIMEOUT, 32'(stops[i]));
      clear_table();
      tbl[0] = job_lbist(32'hFFFF_FFFF, 100);
      for (int e = 0; e < NUM_EPS; e++) u_net.push_ep_plan(e, 1'b0, -1, 1'b0, -1);
      write_table();
      run_batch();
      wait_take(0);
      wait_cycles(50);
      x = cycle;
      write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
      wait_batch($sformatf("stop time, STOP_TIMEOUT %0d", stops[i]));
      wait_cycles(40);
      read_back();
      a = request_seen(PE_STOP_REQ, 32'hFFFF_FFFF, x);
      expect_seen(port_seen(PE_ANSWER, NUM_EPS - 1, a), a + needed - 1, "last counted answer pulse");
      expect_result(0, (stops[i] >= needed) ? JS_ABORTED : JS_LOST,
                    $sformatf("stop time with STOP_TIMEOUT %0d", stops[i]));
      check(!model.any_held(), "late answer left the charge held");
      meet_note($sformatf({"STOP_TIMEOUT %0d, stop request in cycle %0d, last counted answer cycle ",
                           "%0d, job 0 %s"}, stops[i], a, a + needed, state_name(result_of(0))));
    end
    u_net.capture_cycles = -1;
    wr_ok(SR_STOP_TIMEOUT, 32'(STOP_TIMEOUT_RESET));
  endtask

  // ===========================================================================
  // RUN and RELEASE in one write
  // ===========================================================================
  task automatic test_run_release();
    logic [31:0] state_before [2];
    logic [31:0] start_before [2];
    logic [31:0] end_before [2];
    logic [31:0] d;
    exact_timing();
    trace_on();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_0001, 300, 40);
    mb_plan(0, -1, ENG_PASS, -1);
    tbl[1] = job_lbist(32'h0000_0003, 100, 40);
    u_net.push_ep_plan(0, 1'b0, -1, 1'b0, -1);
    u_net.push_ep_plan(1, 1'b0, -1, 1'b0, -1);
    batch("lost before RUN with RELEASE");
    expect_result(0, JS_LOST, "lost March job");
    expect_result(1, JS_LOST, "lost logic BIST job");
    for (int j = 0; j < 2; j++) begin
      wr_ok(SR_JOB_SEL, 32'(j));
      rd(SR_JOB_STATE, state_before[j]);
      rd(SR_JOB_START, start_before[j]);
      rd(SR_JOB_END, end_before[j]);
    end

    // The released controller and endpoint serve the batch; the released
    // entries stay out of it
    kill_lost_engines();
    clear_table();
    tbl[2] = job_march(0, 32'h0000_0001, 300);
    tbl[3] = job_lbist(32'h0000_0001, 100);
    write_table();
    wr_ok(SR_CTRL, (32'h1 << CMD_RUN) | (32'h1 << CMD_RELEASE));
    wait_batch("RUN with RELEASE");
    read_back();
    check(!model.any_held(), "RUN with RELEASE left a charge held");
    for (int j = 0; j < 2; j++) begin
      expect_result(j, JS_LOST, "entry released by RUN with RELEASE");
      wr_ok(SR_JOB_SEL, 32'(j));
      rd(SR_JOB_STATE, d);
      check(d == (state_before[j] & ~32'h10), $sformatf("JOB_STATE of entry %0d 0x%08h, before 0x%08h", j, d,
                                                        state_before[j]));
      rd(SR_JOB_START, d);
      check(d == start_before[j], $sformatf("JOB_START of entry %0d changed", j));
      rd(SR_JOB_END, d);
      check(d == end_before[j], $sformatf("JOB_END of entry %0d changed", j));
    end
    expect_result(2, JS_PASSED, "job on the released controller");
    expect_result(3, JS_PASSED, "job on a released endpoint");
    meet_note($sformatf("RUN with RELEASE in cycle %0d, entries 0 and 1 LOST, jobs 2 and 3 taken in %0d and %0d",
                        model.run_cycle, take_cycle(2), take_cycle(3)));

    // The next RUN arms them
    mb_plan(0, 10, ENG_PASS);
    u_net.push_ep_plan(0, 1'b0, 10, 1'b0);
    u_net.push_ep_plan(1, 1'b0, 10, 1'b0);
    run_batch();
    wait_batch("RUN after the release");
    read_back();
    expect_result(0, JS_PASSED, "released March entry armed by the next RUN");
    expect_result(1, JS_PASSED, "released logic BIST entry armed by the next RUN");
  endtask

  // ===========================================================================
  // Continue and compare on March and interconnect jobs
  // ===========================================================================
  task automatic test_engine_flags();
    logic [31:0] d;
    exact_timing();
    trace_on();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_00FF, 100);
    tbl[0].cont    = 1'b1;
    tbl[0].compare = 1'b1;
    tbl[1] = job_ict(100);
    tbl[1].cont = 1'b1;
    tbl[2] = job_march(1, 32'h0000_0001, 100);
    tbl[2].compare = 1'b1;
    mb_plan(1, 40, ENG_FAIL);
    tbl[3] = job_ict(100, 0, 1'b1);
    tbl[3].compare = 1'b1;
    u_ict.push_plan(40, ENG_PASS);
    u_ict.push_plan(40, ENG_FAIL);
    batch("continue and compare on engine jobs");
    for (int j = 0; j < 4; j++) begin
      wr_ok(SR_JOB_SEL, 32'(j));
      rd(SR_JOB_CTRL, d);
      check(d == job_ctrl_word(tbl[j].kind, tbl[j].target, tbl[j].cont, tbl[j].compare, tbl[j].barrier),
            $sformatf("JOB_CTRL of entry %0d read as 0x%08h", j, d));
    end
    expect_result(0, JS_PASSED, "March job with continue and compare");
    expect_result(1, JS_PASSED, "interconnect job with continue");
    expect_result(2, JS_FAILED, "March job with compare");
    expect_result(3, JS_FAILED, "interconnect job with compare");
  endtask

  // ===========================================================================
  // The first cycle after a reset and after the lock
  // ===========================================================================
  // Every engine and endpoint of the batch ends in the first cycle: a March
  // and an interconnect report and an answer pulse meet a register request
  // there, and a second endpoint answers in the last cycle of the reset or
  // the lock.
  task automatic first_cycle_batch();
    clear_table();
    tbl[0] = job_march(0, 32'h0000_0001, 100);
    mb_plan(0, -1, ENG_PASS, 2);
    tbl[1] = job_ict(100);
    u_ict.push_plan(-1, ENG_PASS, 2);
    tbl[2] = job_lbist(32'h0000_0010, 100);
    u_net.push_ep_plan(4, 1'b0, -1, 1'b0, 4);
    tbl[3] = job_lbist(32'h0000_0020, 100);
    u_net.push_ep_plan(5, 1'b0, -1, 1'b0, 4);
    write_table();
    run_batch();
    wait_take(3);
    wait_cycles(30);
  endtask

  task automatic first_cycle_request(int kind, string after, int batch_state);
    logic [31:0] d;
    bit          error;
    unique case (kind)
      0: begin
        write_now(SR_CTRL, 32'h1 << CMD_RUN, error);
        check(!error, $sformatf("RUN in the first cycle after %s answered error", after));
      end
      1: begin
        check(!reg_rsp_valid, "request placed in the cycle of an answer");
        reg_access(1'b0, SR_STATUS, '0, d, error, MASTER_APB, 1'b1);
        check(!error && (d[1:0] == 2'(batch_state)),
              $sformatf("STATUS 0x%08h in the first cycle after %s", d, after));
      end
      default: begin
        check(!reg_rsp_valid, "request placed in the cycle of an answer");
        reg_access(1'b0, SR_STOP_TIMEOUT, '0, d, error, MASTER_APB, 1'b1);
        check(!error && (d == 32'(STOP_TIMEOUT_RESET)),
              $sformatf("STOP_TIMEOUT 0x%08h in the first cycle after %s", d, after));
      end
    endcase
  endtask

  task automatic first_cycle_check(longint first, string after);
    expect_seen(port_seen(PE_MB_END, 0, first - 1), first, "March report");
    expect_seen(port_seen(PE_ICT_END, 0, first - 1), first, "interconnect report");
    expect_seen(port_seen(PE_ANSWER, 4, first - 1), first, "answer pulse of endpoint 4");
    expect_seen(port_seen(PE_ANSWER, 5, first - 2), first - 1, "answer pulse of endpoint 5");
    foreach (model.ends[i]) begin
      check((model.ends[i].cycle < first) || (model.ends[i].cycle > first + 1),
            $sformatf("job %0d ended %s in cycle %0d, beside the first cycle after %s", model.ends[i].job,
                      state_name(model.ends[i].result), model.ends[i].cycle, after));
    end
  endtask

  task automatic test_first_cycle();
    longint first;
    exact_timing();
    trace_on();
    setup(1000, 0);

    // Functional reset of the scheduler alone; a power-on reset reaches it on
    // the same input
    for (int kind = 0; kind < 3; kind++) begin
      wr_ok(SR_STOP_TIMEOUT, 32'd77);
      first_cycle_batch();
      first = cycle + 3;
      mb_finish(0, first, ENG_PASS);
      u_ict.finish_at(first, ENG_FAIL);
      u_net.answer_at(4, first);
      u_net.answer_at(5, first - 1);
      reset_alone = 1'b1;
      reset_dut(2);
      check(cycle == first, "reset ended in another cycle");
      first_cycle_request(kind, "a reset", BS_IDLE);
      reset_alone = 1'b0;
      wait_cycles(6);
      read_back();
      first_cycle_check(first, "a reset");
      meet_note($sformatf({"first cycle %0d after a reset with request %0d, the March and interconnect ",
                           "reports and the answer of endpoint 4, endpoint 5 answering in the last ",
                           "reset cycle"}, first, kind));
      setup(1000, 0);
    end

    // The lock
    for (int kind = 0; kind < 3; kind++) begin
      longint lock_cycle;
      first_cycle_batch();
      lock_cycle = cycle + 5;
      first      = lock_cycle + 1;
      mb_finish(0, first, ENG_ABORTED);
      u_ict.finish_at(first, ENG_ABORTED);
      u_net.answer_at(4, first);
      u_net.answer_at(5, lock_cycle);
      wait_exact(lock_cycle, "lock");
      i_lock = 1'b1;
      wait_cycles(1);
      i_lock = 1'b0;
      first_cycle_request(kind, "the lock", BS_ABORTED);
      wait_batch("after the lock");
      read_back();
      first_cycle_check(first, "the lock");
      for (int j = 0; j < 4; j++) begin
        if (kind == 0) expect_result(j, JS_PASSED, "batch run from the first cycle after the lock");
        else expect_result(j, JS_ABORTED, "job ended by the lock");
      end
      meet_note($sformatf({"lock in cycle %0d, first cycle %0d with request %0d, the March and ",
                           "interconnect reports and the answer of endpoint 4, endpoint 5 answering ",
                           "in the lock cycle"}, lock_cycle, first, kind));
    end
  endtask
