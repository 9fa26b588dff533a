// =============================================================================
// kd_sched_meet.svh : directed cases of events that meet in one cycle
// =============================================================================

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  function automatic longint end_cycle(int j);
    for (int i = model.ends.size() - 1; i >= 0; i--) begin
      if (model.ends[i].job == j) return model.ends[i].cycle;
    end
    return -1;
  endfunction

  function automatic void meet_note(string what);
    $display("MEET %s: %s", test_name, what);
  endfunction

  task automatic expect_seen(longint seen, longint want, string what);
    check(seen == want, $sformatf("%s in cycle %0d, the case needs cycle %0d", what, seen, want));
  endtask

  task automatic wait_port(port_ev_e kind, logic [31:0] mask, longint from, output longint seen);
    longint start;
    start = cycle;
    seen  = request_seen(kind, mask, from);
    while ((seen < 0) && (cycle - start < 5000)) begin
      wait_cycles(1);
      seen = request_seen(kind, mask, from);
    end
    check(seen >= 0, $sformatf("%s request to mask 0x%08h never taken", kind.name(), mask));
  endtask

  // ===========================================================================
  // End reports and a last answer in the lock cycle
  // ===========================================================================
  // A running March job, an interconnect job stopping after its timeout and a
  // logic BIST job all report in the lock cycle; a heavy job waits pending.
  task automatic test_meet_lock_end();
    longint s1;
    longint s2;
    longint lock_cycle;
    exact_timing();
    trace_on();
    setup(400, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_000F, 100, 0, 1'b0, 1'b1);
    mb_plan(0, -1, ENG_PASS, 2);
    tbl[1] = job_ict(100, 60);
    u_ict.push_plan(-1, ENG_PASS, -1);
    tbl[2] = job_lbist(32'h0000_0008, 100);
    u_net.push_ep_plan(3, 1'b0, -1, 1'b0, 4);
    tbl[3] = job_march(1, 32'h0000_0001, 200);
    write_table();
    run_batch();
    wait_take(2);
    s1 = take_cycle(1);
    s2 = take_cycle(2);
    lock_cycle = s1 + 90;
    check(s2 + 40 < lock_cycle, "logic BIST start too late for the lock cycle");
    mb_finish(0, lock_cycle, ENG_PASS);
    u_ict.finish_at(lock_cycle, ENG_ABORTED);
    u_net.answer_at(3, lock_cycle - 1);
    wait_exact(lock_cycle, "lock");
    i_lock = 1'b1;
    wait_cycles(1);
    i_lock = 1'b0;
    wait_cycles(4);
    read_back();

    expect_seen(port_seen(PE_ICT_ABORT, 0, s1), s1 + 61, "interconnect abort pulse");
    expect_seen(port_seen(PE_MB_END, 0, s1), lock_cycle, "March end report");
    expect_seen(port_seen(PE_ICT_END, 0, s1), lock_cycle, "interconnect end report");
    expect_seen(port_seen(PE_ANSWER, 3, s2), lock_cycle - 1, "answer pulse of endpoint 3");
    for (int j = 0; j < 3; j++) begin
      expect_result(j, JS_ABORTED, "report in the lock cycle");
      expect_seen(end_cycle(j), lock_cycle, $sformatf("end of job %0d", j));
    end
    expect_result(3, JS_SKIPPED, "pending in the lock cycle");
    expect_seen(end_cycle(3), lock_cycle, "end of job 3");
    check(model.stopped_on_fail, "stop-on-fail job ended by the lock sets STATUS bit 2");
    check(model.batch_state == BS_ABORTED, "batch ABORTED by the lock");
    expect_seen(port_seen(PE_IRQ_DONE, 0, lock_cycle), lock_cycle + 1, "o_irq_done");
    meet_note($sformatf({"lock in cycle %0d with the March and interconnect reports and the answer ",
                         "cycle of job 2, the interconnect job stopping since cycle %0d"}, lock_cycle,
                        s1 + 61));
  endtask

  // ===========================================================================
  // Table writes in the lock cycle
  // ===========================================================================
  task automatic test_meet_lock_write();
    logic [31:0] d;
    bit          error;
    longint      c;
    exact_timing();
    trace_on();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_000F, 100);
    tbl[1] = job_march(1, 32'h0000_0001, 100, 40);
    mb_plan(1, -1, ENG_PASS, -1);
    batch("before the locked writes");
    expect_result(0, JS_PASSED, "entry written under the lock");
    expect_result(1, JS_LOST, "entry holding a charge");

    // An entry holding a charge: refused as without the lock, and the lock
    // releases the charge at the same edge
    wr_ok(SR_JOB_SEL, 32'd1);
    wait_cycles(1);
    c = cycle;
    write_locked(SR_JOB_MASK, 32'h0000_0002, error);
    check(error, "JOB_MASK write of a held entry in the lock cycle answered no error");
    rd(SR_JOB_STATE, d);
    check((d[3:0] == 4'(JS_LOST)) && !d[4], "held entry after the locked write: LOST, charge released");
    rd(SR_STATUS, d);
    check(!d[ST_HELD_BIT], "STATUS charge held after the lock");
    wr_ok(SR_JOB_MASK, 32'h0000_0002);
    meet_note($sformatf("JOB_MASK write of held entry 1 and the lock in cycle %0d", c));

    // An ended entry: written, IDLE, start and end cycles cleared
    wr_ok(SR_JOB_SEL, 32'd0);
    wait_cycles(1);
    c = cycle;
    write_locked(SR_JOB_WEIGHT, 32'd55, error);
    check(!error, "JOB_WEIGHT write in the lock cycle answered error");
    rd(SR_JOB_STATE, d);
    check(d[3:0] == 4'(JS_IDLE), $sformatf("JOB_STATE code %0d after the locked write", d[3:0]));
    rd(SR_JOB_START, d);
    check(d == '0, "JOB_START after the locked write");
    rd(SR_JOB_END, d);
    check(d == '0, "JOB_END after the locked write");
    rd(SR_JOB_WEIGHT, d);
    check(d == 32'd55, "JOB_WEIGHT after the locked write");
    meet_note($sformatf("JOB_WEIGHT write of entry 0 and the lock in cycle %0d", c));

    // A running batch: refused as without the lock, and the batch ends ABORTED
    clear_table();
    tbl[0] = job_march(2, 32'h0000_0001, 100);
    mb_plan(2, 2000, ENG_PASS, 2);
    write_table();
    run_batch();
    wait_take(0);
    wr_ok(SR_JOB_SEL, 32'd4);
    wait_cycles(1);
    c = cycle;
    write_locked(SR_JOB_TIMEOUT, 32'd9, error);
    check(error, "JOB_TIMEOUT write in the lock cycle of a running batch answered no error");
    wait_cycles(3);
    read_back();
    check(model.batch_state == BS_ABORTED, "batch ABORTED by the lock");
    expect_result(0, JS_ABORTED, "job ended by the lock");
    meet_note($sformatf("JOB_TIMEOUT write during a batch and the lock in cycle %0d", c));
    wait_cycles(20);
  endtask

  // ===========================================================================
  // A start taken while a stop-on-fail job fails
  // ===========================================================================
  // The interconnect start is held by its engine's ready until one cycle
  // before, the cycle of, or one cycle after the failing report.
  task automatic test_meet_sof_take();
    exact_timing();
    trace_on();
    setup(1000, 0);
    for (int offset = -1; offset <= 1; offset++) begin
      longint s0;
      longint fail_cycle;
      longint start;
      clear_all_plans();
      clear_table();
      tbl[0] = job_march(0, 32'h0000_000F, 100, 0, 1'b0, 1'b1);
      mb_plan(0, -1, ENG_PASS, 2);
      tbl[1] = job_ict(100);
      u_ict.push_plan(100, ENG_PASS, 2);
      tbl[2] = job_lbist(32'h0000_0003, 100);
      u_ict.ready_from = 64'h7FFF_FFFF_FFFF_FFFF;
      write_table();
      run_batch();
      wait_take(0);
      s0 = take_cycle(0);
      start = cycle;
      while (!ict_start_valid && (cycle - start < 200)) wait_cycles(1);
      check(ict_start_valid, "interconnect start never offered");
      fail_cycle = cycle + 10;
      mb_finish(0, fail_cycle, ENG_FAIL);
      u_ict.ready_from = fail_cycle + offset;
      wait_batch($sformatf("start at fail %0d", offset));
      read_back();
      u_ict.ready_from = 0;

      expect_seen(port_seen(PE_MB_END, 0, s0), fail_cycle, "failing report");
      expect_result(0, JS_FAILED, "stop-on-fail job");
      expect_result(2, JS_SKIPPED, "pending job after the failure");
      expect_seen(end_cycle(2), fail_cycle, "skip of job 2");
      check(model.stopped_on_fail, "STATUS bit 2 after the failure");
      if (offset <= 0) begin
        expect_seen(port_seen(PE_ICT_TAKE, 0, s0), fail_cycle + offset, "interconnect take");
        expect_result(1, JS_PASSED, "start taken with the failure");
      end else begin
        expect_seen(port_seen(PE_ICT_TAKE, 0, s0), -1, "interconnect take");
        expect_result(1, JS_SKIPPED, "start withdrawn after the failure");
      end
      meet_note($sformatf("failing report in cycle %0d, interconnect ready from cycle %0d, job 1 %s",
                          fail_cycle, fail_cycle + offset, state_name(result_of(1))));
    end
  endtask

  // ===========================================================================
  // Several timeouts in one cycle
  // ===========================================================================
  // A first batch measures the take cycles, which the fixed delays repeat;
  // the second sets each timeout so that all five fall in one cycle.
  task automatic test_meet_timeouts();
    logic [31:0] masks [3] = '{32'h0000_0003, 32'h0000_0030, 32'h0000_0300};
    int          lbist [3] = '{1, 3, 4};
    longint      offset [5];
    longint      timeout_at;
    longint      last;
    longint      run;
    exact_timing();
    trace_on();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h0000_000F, 100);
    tbl[1] = job_lbist(masks[0], 100);
    tbl[2] = job_ict(100);
    tbl[3] = job_lbist(masks[1], 100);
    tbl[4] = job_lbist(masks[2], 100);
    mb_plan(0, 300, ENG_PASS);
    u_ict.push_plan(300, ENG_PASS);
    foreach (masks[i]) begin
      for (int e = 0; e < 32; e++) if (masks[i][e]) u_net.push_ep_plan(e, 1'b0, 300, 1'b0);
    end
    batch("take cycles");
    last = 0;
    for (int j = 0; j < 5; j++) begin
      offset[j] = take_cycle(j) - model.run_cycle;
      if (offset[j] > last) last = offset[j];
    end

    for (int j = 0; j < 5; j++) tbl[j].timeout = int'(last + 100 - offset[j]);
    mb_plan(0, 3000, ENG_PASS, 2);
    u_ict.push_plan(3000, ENG_PASS, 2);
    foreach (masks[i]) begin
      for (int e = 0; e < 32; e++) if (masks[i][e]) u_net.push_ep_plan(e, 1'b0, 3000, 1'b0, 3);
    end
    batch("several timeouts");
    run        = model.run_cycle;
    timeout_at = run + last + 100;
    for (int j = 0; j < 5; j++) begin
      expect_seen(take_cycle(j) + tbl[j].timeout, timeout_at, $sformatf("timeout of job %0d", j));
      expect_result(j, JS_TIMED_OUT, "several timeouts");
    end
    expect_seen(port_seen(PE_MB_ABORT, 0, run), timeout_at + 1, "March abort pulse");
    expect_seen(port_seen(PE_ICT_ABORT, 0, run), timeout_at + 1, "interconnect abort pulse");
    begin
      longint stop_at [3];
      foreach (masks[i]) stop_at[i] = request_seen(PE_STOP_REQ, masks[i], run);
      check((stop_at[0] > timeout_at) && (stop_at[1] > stop_at[0]) && (stop_at[2] > stop_at[1]),
            $sformatf("stop requests in cycles %0d, %0d, %0d after the timeouts in cycle %0d",
                      stop_at[0], stop_at[1], stop_at[2], timeout_at));
      meet_note($sformatf({"five timeouts in cycle %0d, abort pulses in cycle %0d, stop requests of ",
                           "jobs %0d, %0d and %0d in cycles %0d, %0d and %0d"}, timeout_at, timeout_at + 1,
                          lbist[0], lbist[1], lbist[2], stop_at[0], stop_at[1], stop_at[2]));
    end
  endtask

  // ===========================================================================
  // A logic BIST start issued while a stop waits
  // ===========================================================================
  // Job 1 is held by its barrier behind job 0, whose report is placed so that
  // job 1 becomes eligible in the timeout cycle t of job 2. Its start is then
  // issued in cycle t + 1, the first cycle of job 2's waiting stop. The cases
  // one cycle earlier and later frame it.
  task automatic test_meet_stop_wait();
    exact_timing();
    trace_on();
    setup(1000, 0);
    for (int offset = -1; offset <= 1; offset++) begin
      longint s2;
      longint t;
      longint start_at;
      longint stop_at;
      clear_table();
      tbl[0] = job_march(0, 32'h0000_000F, 100);
      mb_plan(0, -1, ENG_PASS, 2);
      tbl[1] = job_lbist(32'h0000_0003, 100, 0, 1'b1, 1'b0, 1'b1);
      u_net.push_ep_plan(0, 1'b0, 60, 1'b0);
      u_net.push_ep_plan(1, 1'b0, 60, 1'b0);
      tbl[2] = job_lbist(32'h0000_0030, 100, 200);
      u_net.push_ep_plan(4, 1'b0, 3000, 1'b0, 3);
      u_net.push_ep_plan(5, 1'b0, 3000, 1'b0, 3);
      write_table();
      run_batch();
      wait_take(2);
      s2 = take_cycle(2);
      t  = s2 + 200;
      mb_finish(0, t - 1 + offset, ENG_PASS);
      wait_batch($sformatf("start and waiting stop %0d", offset));
      read_back();

      expect_seen(port_seen(PE_MB_END, 0, s2), t - 1 + offset, "report of job 0");
      expect_result(1, JS_PASSED, "start beside a waiting stop");
      expect_result(2, JS_TIMED_OUT, "stopped job");
      start_at = request_seen(PE_START_REQ, 32'h0000_0003, s2);
      stop_at  = request_seen(PE_STOP_REQ, 32'h0000_0030, s2);
      if (offset <= 0) begin
        expect_seen(start_at, t + 2 + offset, "start request of job 1");
        check(stop_at > start_at, "stop of job 2 sent before the start of job 1");
      end else begin
        check((stop_at > t) && (start_at > stop_at), "start of job 1 sent before the waiting stop");
      end
      meet_note($sformatf({"timeout of job 2 in cycle %0d, job 1 eligible from cycle %0d, start ",
                           "request in cycle %0d, stop request in cycle %0d"}, t, t + offset, start_at,
                          stop_at));
    end
  endtask

  // ===========================================================================
  // RELEASE in the cycle of a late report or a late last answer
  // ===========================================================================
  task automatic test_meet_release_late();
    logic [31:0] d;
    bit          error;
    longint      c;
    exact_timing();
    trace_on();
    setup(1000, 0);

    // March controller
    clear_table();
    tbl[0] = job_march(2, 32'h0000_0001, 300, 40);
    mb_plan(2, -1, ENG_PASS, -1);
    batch("lost March job");
    expect_result(0, JS_LOST, "lost March job");
    c = cycle + 10;
    mb_finish(2, c, ENG_PASS);
    wait_exact(c, "RELEASE");
    write_now(SR_CTRL, 32'h1 << CMD_RELEASE, error);
    check(!error, "RELEASE answered error");
    expect_seen(port_seen(PE_MB_END, 2, c), c, "late report");
    expect_result(0, JS_LOST, "lost job after the late report and RELEASE");
    check(!model.any_held(), "charge left held");
    rd(SR_LOAD, d);
    check(d == '0, $sformatf("LOAD %0d after the late report and RELEASE", d));
    read_back();
    meet_note($sformatf("RELEASE and the late report of controller 2 in cycle %0d", c));
    clear_table();
    tbl[1] = job_march(2, 32'h0000_0001, 1000);
    batch("controller free again");
    expect_result(1, JS_PASSED, "controller free again");

    // Endpoint
    clear_table();
    tbl[0] = job_lbist(32'h0000_0100, 300, 40);
    u_net.push_ep_plan(8, 1'b0, -1, 1'b0, -1);
    batch("lost logic BIST job");
    expect_result(0, JS_LOST, "lost logic BIST job");
    c = cycle + 10;
    u_net.answer_at(8, c);
    wait_exact(c + 1, "RELEASE");
    write_now(SR_CTRL, 32'h1 << CMD_RELEASE, error);
    check(!error, "RELEASE answered error");
    expect_seen(port_seen(PE_ANSWER, 8, c), c, "late answer pulse");
    expect_result(0, JS_LOST, "lost job after the late answer and RELEASE");
    check(!model.any_held(), "charge left held");
    rd(SR_LOAD, d);
    check(d == '0, $sformatf("LOAD %0d after the late answer and RELEASE", d));
    read_back();
    meet_note($sformatf("RELEASE and the late answer cycle of endpoint 8 in cycle %0d", c + 1));
    clear_table();
    tbl[1] = job_lbist(32'h0000_0100, 1000);
    batch("endpoint free again");
    expect_result(1, JS_PASSED, "endpoint free again");
  endtask

  // ===========================================================================
  // A logic BIST last answer in a timeout, second timeout or ABORT cycle
  // ===========================================================================
  task automatic test_meet_answer();
    bit error;
    exact_timing();
    trace_on();
    setup(1000, 0);

    // Timeout of 150: the answer cycle is one before, at or one after it
    for (int offset = -1; offset <= 1; offset++) begin
      longint s;
      clear_table();
      tbl[0] = job_lbist(32'h0000_0003, 100, 150);
      u_net.push_ep_plan(0, 1'b0, -1, 1'b0, 3);
      u_net.push_ep_plan(1, 1'b0, -1, 1'b0, 3);
      write_table();
      run_batch();
      wait_take(0);
      s = take_cycle(0);
      u_net.answer_at(0, s + 60);
      u_net.answer_at(1, s + 150 - 1 + offset);
      wait_batch($sformatf("answer at timeout %0d", offset));
      read_back();
      expect_seen(port_seen(PE_ANSWER, 1, s), s + 149 + offset, "last answer pulse");
      if (offset <= 0) begin
        expect_result(0, JS_PASSED, "last answer at the timeout");
        expect_seen(request_seen(PE_STOP_REQ, 32'h0000_0003, s), -1, "stop request");
      end else begin
        expect_result(0, JS_TIMED_OUT, "last answer after the timeout");
      end
      meet_note($sformatf("timeout in cycle %0d, last answer cycle %0d, job 0 %s", s + 150,
                          s + 150 + offset, state_name(result_of(0))));
    end

    // Second timeout of 100 after the stop reaches the endpoints, which
    // ignore it
    for (int offset = -1; offset <= 1; offset++) begin
      longint s;
      longint a;
      clear_table();
      tbl[0] = job_lbist(32'h0000_0030, 100, 100);
      u_net.push_ep_plan(4, 1'b0, -1, 1'b0, -1);
      u_net.push_ep_plan(5, 1'b0, -1, 1'b0, -1);
      write_table();
      run_batch();
      wait_take(0);
      s = take_cycle(0);
      u_net.answer_at(4, s + 50);
      wait_port(PE_STOP_REQ, 32'h0000_0030, s, a);
      u_net.answer_at(5, a + 100 - 1 + offset);
      wait_batch($sformatf("answer at second timeout %0d", offset));
      wait_cycles(4);
      read_back();
      expect_seen(port_seen(PE_ANSWER, 5, a), a + 99 + offset, "last answer pulse");
      expect_result(0, (offset <= 0) ? JS_TIMED_OUT : JS_LOST, "last answer at the second timeout");
      check(!model.any_held(), "charge held after the last answer");
      meet_note($sformatf({"stop reached the endpoints in cycle %0d, second timeout in cycle %0d, ",
                           "last answer cycle %0d, job 0 %s"}, a, a + 100, a + 100 + offset,
                          state_name(result_of(0))));
    end

    // ABORT one cycle before, in or one cycle after the answer cycle, with a
    // March job that keeps the batch open
    for (int offset = -1; offset <= 1; offset++) begin
      longint s;
      longint p;
      clear_table();
      tbl[0] = job_lbist(32'h0000_0300, 100);
      u_net.push_ep_plan(8, 1'b0, -1, 1'b0, 3);
      u_net.push_ep_plan(9, 1'b0, -1, 1'b0, 3);
      tbl[1] = job_march(0, 32'h0000_0001, 100);
      mb_plan(0, -1, ENG_PASS, 2);
      write_table();
      run_batch();
      wait_take(1);
      s = take_cycle(0);
      p = s + 120;
      u_net.answer_at(8, s + 60);
      u_net.answer_at(9, p);
      wait_exact(p + 1 + offset, "ABORT");
      write_now(SR_CTRL, 32'h1 << CMD_ABORT, error);
      check(!error, "ABORT answered error");
      wait_batch($sformatf("answer at ABORT %0d", offset));
      read_back();
      expect_seen(port_seen(PE_ANSWER, 9, s), p, "last answer pulse");
      expect_result(0, (offset < 0) ? JS_ABORTED : JS_PASSED, "last answer at ABORT");
      expect_result(1, JS_ABORTED, "March job beside it");
      if (offset == 0) expect_seen(request_seen(PE_STOP_REQ, 32'h0000_0300, s), -1, "stop request");
      meet_note($sformatf("last answer cycle %0d, ABORT in cycle %0d, job 0 %s", p + 1, p + 1 + offset,
                          state_name(result_of(0))));
    end
  endtask
