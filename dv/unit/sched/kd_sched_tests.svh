// =============================================================================
// kd_sched_tests.svh : directed and random tests of the scheduler bench
// =============================================================================

  // ===========================================================================
  // Shared steps
  // ===========================================================================
  function automatic void clear_table();
    foreach (tbl[j]) tbl[j] = job_none();
  endfunction

  task automatic setup(int budget, int stagger);
    bit error;
    wr(SR_BUDGET, 32'(budget), error);
    check(!error, $sformatf("BUDGET %0d answered error", budget));
    wr_ok(SR_STAGGER, 32'(stagger));
  endtask

  function automatic logic [31:0] tag_of(int j, bit stop = 1'b0);
    return model.tag_word(j, stop);
  endfunction

  function automatic void quiet_engines();
    engine_knobs(0, 20, 80, 0, 0, 0);
    endpoint_knobs(0, 20, 80, 0, 0, 0);
    u_net.set_drain(0, 10);
  endfunction

  // ===========================================================================
  // Every kind passes, first with room for all, then queued under the budget
  // ===========================================================================
  task automatic test_basic();
    quiet_engines();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFFFF_FFFF, 200);
    tbl[1] = job_march(1, 32'h0000_00F0, 200);
    tbl[2] = job_march(2, 32'h8000_0001, 150);
    tbl[3] = job_march(3, 32'h0000_0001, 100);
    tbl[4] = job_ict(150);
    tbl[5] = job_lbist(32'h0000_00FF, 100);
    tbl[6] = job_lbist(32'hFFFF_FF00, 100, 0, 1'b0);
    batch("all fit");
    for (int j = 0; j < 7; j++) expect_result(j, JS_PASSED, "all fit");

    // Budget of 450: at most two heavy jobs at once
    setup(450, 5);
    batch("queued");
    for (int j = 0; j < 7; j++) expect_result(j, JS_PASSED, "queued");

    // The same table again, after the results of the last batch
    engine_knobs(30, 5, 300, 0, 0, 0);
    setup(300, 0);
    batch("ready drops");
  endtask

  // ===========================================================================
  // One job of each result
  // ===========================================================================
  task automatic test_results();
    quiet_engines();
    setup(2000, 0);
    clear_table();

    // Engine results
    tbl[0] = job_march(0, 32'h0000_FFFF, 100);
    tbl[1] = job_march(1, 32'hFFFF_0000, 100);
    tbl[2] = job_ict(100);
    mb_plan(0, 60, ENG_FAIL);
    mb_plan(1, 40, ENG_ABORTED);
    u_ict.push_plan(90, ENG_PASS);

    // Logic BIST results: refused, busy, failed compare, passed
    tbl[3] = job_lbist(32'h0000_000F, 100);
    u_net.push_ep_plan(0, 1'b0, 50, 1'b0);
    u_net.push_ep_plan(1, 1'b1, 50, 1'b0);
    u_net.push_ep_plan(2, 1'b0, 50, 1'b0);
    u_net.push_ep_plan(3, 1'b0, 50, 1'b0);
    tbl[4] = job_lbist(32'h0000_0030, 100);
    u_net.foreign_segment(4, 400, 1'b1, 1'b0);
    u_net.push_ep_plan(5, 1'b0, 60, 1'b0);
    tbl[5] = job_lbist(32'h0000_0300, 100);
    u_net.push_ep_plan(8, 1'b0, 70, 1'b1);
    u_net.push_ep_plan(9, 1'b0, 30, 1'b0);
    tbl[6] = job_lbist(32'h0000_C000, 100, 0, 1'b0);
    u_net.push_ep_plan(14, 1'b0, 30, 1'b0);
    u_net.push_ep_plan(15, 1'b0, 90, 1'b0);
    batch("engine and endpoint results");
    expect_result(0, JS_FAILED, "results");
    expect_result(1, JS_ABORTED, "results");
    expect_result(2, JS_PASSED, "results");
    expect_result(3, JS_ERROR, "refused endpoint");
    expect_result(4, JS_ERROR, "busy endpoint");
    expect_result(5, JS_FAILED, "failing compare");
    expect_result(6, JS_PASSED, "no compare");

    // Timed out and lost, on an engine and on endpoints; a job skipped at
    // the batch end because a lost charge holds its engine
    clear_table();
    tbl[0] = job_march(2, 32'h0000_0F00, 100, 120);
    mb_plan(2, 600, ENG_PASS, 5);
    tbl[1] = job_march(3, 32'h0000_000F, 100, 90);
    mb_plan(3, -1, ENG_PASS, -1);
    tbl[2] = job_lbist(32'h0001_0000, 100, 150);
    u_net.push_ep_plan(16, 1'b0, 900, 1'b0, 6);
    tbl[3] = job_lbist(32'h0006_0000, 100, 110);
    u_net.push_ep_plan(17, 1'b0, -1, 1'b0, -1);
    u_net.push_ep_plan(18, 1'b0, 40, 1'b0);
    tbl[4] = job_ict(100, 200, 1'b0);
    u_ict.push_plan(2000, ENG_PASS, -1);
    tbl[5] = job_march(3, 32'h0000_0001, 100, 0, 1'b1);
    tbl[6] = job_lbist(32'h0000_0040, 100);
    u_net.push_ep_plan(6, 1'b0, 30, 1'b0);
    batch("timeouts");
    expect_result(0, JS_TIMED_OUT, "engine timeout");
    expect_result(1, JS_LOST, "engine never answers");
    expect_result(2, JS_TIMED_OUT, "endpoint timeout");
    expect_result(3, JS_LOST, "endpoint never answers");
    expect_result(4, JS_LOST, "engine ignores its abort");
    expect_result(5, JS_SKIPPED, "held by a lost charge");
    expect_result(6, JS_PASSED, "beside lost jobs");

    // Release the held engines for the next test step
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
    read_back();

    // No segment result: an answer with an empty status carrying the tag
    clear_table();
    tbl[0] = job_lbist(32'h0000_0800, 100, 0);
    u_net.push_ep_plan(11, 1'b0, 500, 1'b0);
    write_table();
    run_batch();
    wait_take(0);
    wait_cycles(30);
    u_net.stray_answer(11, tag_of(0), '0);
    wait_batch("no segment result");
    read_back();
    expect_result(0, JS_ERROR, "no segment result");
    wait_cycles(600);
  endtask

  // ===========================================================================
  // Jobs refused at RUN
  // ===========================================================================
  task automatic test_refuse();
    quiet_engines();
    setup(500, 0);
    clear_table();
    for (int k = 4; k < 8; k++) begin
      tbl[k-4] = job_none();
      tbl[k-4].use_raw  = 1'b1;
      tbl[k-4].raw_ctrl = 32'(k);
      tbl[k-4].mask     = 32'h1;
      tbl[k-4].weight   = 10;
    end
    tbl[4] = job_ict(10);
    tbl[4].use_raw  = 1'b1;
    tbl[4].raw_ctrl = job_ctrl_word(KIND_ICT, 1);
    tbl[5] = job_lbist(32'h1, 10);
    tbl[5].use_raw  = 1'b1;
    tbl[5].raw_ctrl = job_ctrl_word(KIND_LBIST, 2, 1'b0, 1'b1);
    tbl[6] = job_march(0, 32'h1, 501);
    tbl[7] = job_march(1, 32'h0, 10);
    tbl[8] = job_lbist(32'h0, 10);
    tbl[9] = job_march(2, 32'hF, 500);
    tbl[10] = job_lbist(32'h3, 10, 0, 1'b1, 1'b0);
    batch("refusals");
    for (int j = 0; j < 9; j++) expect_result(j, JS_REFUSED, "refusal");
    expect_result(9, JS_PASSED, "weight equal to the budget");
    expect_result(10, JS_PASSED, "beside refused jobs");

    // A RUN with nothing to arm ends in the cycle after it
    clear_table();
    for (int j = 0; j < 4; j++) tbl[j] = job_march(j, 32'h0, 5);
    batch("all refused");
    clear_table();
    batch("empty table");

    // Continue after a completed segment, and after a refused one
    clear_table();
    tbl[0] = job_lbist(32'h0000_0003, 10, 0, 1'b1, 1'b1);
    batch("continue");
    expect_result(0, JS_PASSED, "continue after a completed segment");
    u_net.push_ep_plan(0, 1'b1, 30, 1'b0);
    u_net.push_ep_plan(1, 1'b0, 30, 1'b0);
    batch("continue refused");
    expect_result(0, JS_ERROR, "refused endpoint");
    u_net.push_ep_plan(0, 1'b0, 30, 1'b0);
    u_net.push_ep_plan(1, 1'b0, 30, 1'b0);
    batch("continue after refusal");
    expect_result(0, JS_ERROR, "continue after a refused start");
  endtask

  // ===========================================================================
  // STAGGER at 0, around the minimum spacing, and at 1,023
  // ===========================================================================
  task automatic test_stagger();
    int values [6] = '{0, 1, 3, 4, 37, 1023};
    quiet_engines();
    engine_knobs(0, 10, 40, 0, 0, 0);
    clear_table();
    for (int j = 0; j < 4; j++) tbl[j] = job_march(j, 32'h1 << j, 10);
    tbl[4] = job_ict(10);
    for (int j = 5; j < 12; j++) tbl[j] = job_lbist(32'h1 << (j * 2), 10);
    foreach (values[i]) begin
      setup(1000, values[i]);
      batch($sformatf("stagger %0d", values[i]));
      for (int j = 0; j < 12; j++) expect_result(j, JS_PASSED, $sformatf("stagger %0d", values[i]));
    end
    wr_err(SR_STAGGER, 32'd1024, "STAGGER above 1,023");
  endtask

  // ===========================================================================
  // Barrier
  // ===========================================================================
  task automatic test_barrier();
    quiet_engines();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100);
    mb_plan(0, 400, ENG_PASS);
    tbl[1] = job_ict(100, 0, 1'b1);
    tbl[2] = job_lbist(32'hF, 100);
    tbl[3] = job_march(1, 32'h1, 100, 0, 1'b1);
    tbl[4] = job_march(2, 32'h1, 100);
    batch("barrier");
    for (int j = 0; j < 5; j++) expect_result(j, JS_PASSED, "barrier");
    check(take_cycle(1) > take_cycle(2), "a barrier job started before a later free job");

    // A barrier behind a job held back by the budget
    setup(300, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 250);
    mb_plan(0, 300, ENG_PASS);
    tbl[1] = job_march(1, 32'h1, 200);
    mb_plan(1, 50, ENG_PASS);
    tbl[2] = job_ict(30, 0, 1'b1);
    tbl[3] = job_lbist(32'h30, 40);
    batch("barrier behind budget");
    for (int j = 0; j < 4; j++) expect_result(j, JS_PASSED, "barrier behind budget");
  endtask

  // ===========================================================================
  // Stop on fail
  // ===========================================================================
  task automatic test_stop_on_fail();
    logic [31:0] d;
    quiet_engines();
    setup(300, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100, 0, 1'b0, 1'b1);
    mb_plan(0, 50, ENG_FAIL);
    tbl[1] = job_march(1, 32'hFF, 100);
    mb_plan(1, 300, ENG_PASS);
    tbl[2] = job_ict(150);
    tbl[3] = job_lbist(32'hF, 150);
    tbl[4] = job_march(2, 32'h1, 150);
    batch("stop on fail");
    expect_result(0, JS_FAILED, "stop on fail");
    expect_result(1, JS_PASSED, "running job finishes");
    for (int j = 2; j < 5; j++) expect_result(j, JS_SKIPPED, "pending job after stop on fail");
    check(model.stopped_on_fail, "stop-on-fail flag");

    // A stop-on-fail job that times out, and one that passes
    clear_table();
    tbl[0] = job_lbist(32'h3, 100, 80, 1'b1, 1'b0, 1'b0, 1'b1);
    u_net.push_ep_plan(0, 1'b0, 500, 1'b0, 3);
    u_net.push_ep_plan(1, 1'b0, 500, 1'b0, 3);
    tbl[1] = job_march(3, 32'h1, 100, 0, 1'b0, 1'b1);
    mb_plan(3, 20, ENG_PASS);
    tbl[2] = job_march(0, 32'h1, 150);
    mb_plan(0, 400, ENG_PASS);
    tbl[3] = job_ict(200);
    batch("stop on timeout");
    expect_result(0, JS_TIMED_OUT, "stop-on-fail timeout");
    expect_result(1, JS_PASSED, "passing stop-on-fail job");
    expect_result(3, JS_SKIPPED, "pending job after the timeout");
    rd(SR_STATUS, d);
  endtask

  // ===========================================================================
  // Stop-on-fail jobs ended by ABORT and by the lock
  // ===========================================================================
  task automatic test_sof_abort_lock();
    quiet_engines();
    setup(500, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100, 0, 1'b0, 1'b1);
    mb_plan(0, 2000, ENG_PASS, 3);
    tbl[1] = job_ict(100);
    u_ict.push_plan(2000, ENG_PASS, 3);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(30);
    wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
    wait_batch("stop-on-fail job aborted");
    read_back();
    expect_result(0, JS_ABORTED, "stop-on-fail job aborted");
    check(model.stopped_on_fail, "stop-on-fail flag after an aborted stop-on-fail job");

    mb_plan(0, 2000, ENG_PASS, 3);
    u_ict.push_plan(2000, ENG_PASS, 3);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(30);
    i_lock = 1'b1;
    wait_cycles(2);
    i_lock = 1'b0;
    wait_cycles(10);
    read_back();
    expect_result(0, JS_ABORTED, "stop-on-fail job ended by the lock");
    check(model.stopped_on_fail, "stop-on-fail flag after the lock");
  endtask

  // ===========================================================================
  // Lost charges across batches
  // ===========================================================================
  task automatic test_lost();
    quiet_engines();
    setup(1000, 0);

    // A March job lost in batch 1; its engine reports late in batch 2, while
    // a long job keeps that batch open
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 600, 60);
    mb_plan(0, 1500, ENG_PASS, -1);
    tbl[1] = job_ict(100);
    batch("lost march");
    expect_result(0, JS_LOST, "lost march");
    check(model.jobs[0].held, "lost charge held");
    clear_table();
    tbl[1] = job_march(1, 32'h1, 500);
    mb_plan(1, 40, ENG_PASS);
    tbl[2] = job_march(0, 32'h1, 100);
    mb_plan(0, 40, ENG_PASS);
    tbl[3] = job_ict(100);
    u_ict.push_plan(1500, ENG_PASS);
    batch("charge carried, late report");
    expect_result(0, JS_LOST, "result kept after the late report");
    check(!model.jobs[0].held, "late report released the charge");
    expect_result(1, JS_PASSED, "job started after the late report");
    expect_result(2, JS_PASSED, "engine free after the late report");

    // An LBIST job lost; the next batch skips a job that cannot fit and one
    // on a held endpoint; a late answer with the old batch's tag then
    // releases the charge
    clear_table();
    tbl[4] = job_lbist(32'h0000_0F00, 700, 70);
    for (int e = 8; e < 12; e++) u_net.push_ep_plan(e, 1'b0, (e == 10) ? 3000 : 40, 1'b0, (e == 10) ? -1 : 4);
    batch("lost lbist");
    expect_result(4, JS_LOST, "lost lbist");
    clear_table();
    tbl[5] = job_ict(400);
    tbl[6] = job_lbist(32'h0000_0100, 100);
    batch("held endpoints and budget");
    expect_result(5, JS_SKIPPED, "too heavy beside the held charge");
    expect_result(6, JS_SKIPPED, "endpoint held by the lost job");
    wait_cycles(3200);
    check(!model.jobs[4].held, "late answer released the charge");
    expect_result(4, JS_LOST, "result kept after the late answer");
    batch("after the late answer");
    expect_result(5, JS_PASSED, "fits after the release");
    expect_result(6, JS_PASSED, "endpoint free after the release");

    // RELEASE after the engines were stopped by other means
    clear_table();
    tbl[0] = job_ict(800, 50);
    u_ict.push_plan(-1, ENG_PASS, -1);
    tbl[1] = job_lbist(32'h0000_00F0, 100, 50);
    u_net.push_ep_plan(4, 1'b0, -1, 1'b0, -1);
    batch("lost then release");
    expect_result(0, JS_LOST, "lost ict");
    expect_result(1, JS_LOST, "lost lbist");
    wr_err(SR_BUDGET, 32'd100, "BUDGET below LOAD");
    clear_table();
    tbl[2] = job_march(2, 32'h1, 300);
    write_table();
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
    check(!model.any_held(), "RELEASE cleared every charge");
    batch("after release");
    expect_result(2, JS_PASSED, "after release");

    // RUN with RELEASE in one write
    clear_table();
    tbl[0] = job_march(3, 32'h1, 900, 40);
    mb_plan(3, -1, ENG_PASS, -1);
    batch("lost before run with release");
    kill_lost_engines();
    clear_table();
    tbl[1] = job_march(1, 32'h1, 500);
    write_table();
    wr_ok(SR_CTRL, (32'h1 << CMD_RUN) | (32'h1 << CMD_RELEASE));
    wait_batch("run with release");
    read_back();
    expect_result(1, JS_PASSED, "run with release");
  endtask

  // ===========================================================================
  // RELEASE while a logic BIST job waits for its answers
  // ===========================================================================
  // With held set, a lost March job of the batch before holds a charge that
  // the RELEASE frees; without it the RELEASE frees nothing
  task automatic test_release_running(bit held);
    quiet_engines();
    setup(1000, 0);
    if (held) begin
      clear_table();
      tbl[0] = job_march(0, 32'hFF, 300, 40);
      mb_plan(0, -1, ENG_PASS, -1);
      batch("lost before the RELEASE");
      expect_result(0, JS_LOST, "lost march job");
    end
    clear_table();
    tbl[1] = job_lbist(32'h0000_0003, 100);
    u_net.push_ep_plan(0, 1'b0, 100, 1'b0);
    u_net.push_ep_plan(1, 1'b0, 400, 1'b0);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(250);
    check(model.jobs[1].pending == 32'h2, "one endpoint still pending at the RELEASE");
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
    wait_batch("RELEASE beside a running job");
    read_back();
    expect_result(1, JS_PASSED, "job answered after the RELEASE");
  endtask

  // ===========================================================================
  // ABORT
  // ===========================================================================
  task automatic test_abort();
    quiet_engines();
    setup(400, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100, 300);
    mb_plan(0, 2000, ENG_PASS, 3);
    tbl[1] = job_ict(100, 0);
    u_ict.push_plan(2000, ENG_PASS, 0);
    tbl[2] = job_lbist(32'h0000_000F, 100, 200);
    for (int e = 0; e < 4; e++) u_net.push_ep_plan(e, 1'b0, 3000, 1'b0, 2 + e);
    tbl[3] = job_march(1, 32'h1, 150);
    tbl[4] = job_march(2, 32'h1, 50);
    write_table();
    run_batch();
    wait_take(2);
    wait_cycles(40);
    wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
    wait_batch("abort");
    read_back();
    for (int j = 0; j < 3; j++) expect_result(j, JS_ABORTED, "abort");
    check(model.batch_state == BS_ABORTED, "batch state after ABORT");

    // An engine that ignores the abort is lost after the second timeout
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100, 150);
    mb_plan(0, 5000, ENG_PASS, -1);
    tbl[1] = job_march(1, 32'hFF, 100, 0);
    mb_plan(1, 5000, ENG_PASS, 10);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(20);
    wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
    wait_batch("abort ignored");
    read_back();
    expect_result(0, JS_LOST, "abort ignored");
    expect_result(1, JS_ABORTED, "abort with no timeout");
    kill_lost_engines();
    wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);

    // ABORT with no batch is ignored without error
    wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
    read_back();
  endtask

  // ===========================================================================
  // Lock
  // ===========================================================================
  task automatic test_lock();
    bit error;
    quiet_engines();
    setup(400, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100);
    mb_plan(0, 2000, ENG_PASS, 2);
    tbl[1] = job_lbist(32'h0000_00FF, 100);
    for (int e = 0; e < 8; e++) u_net.push_ep_plan(e, 1'b0, 2000, 1'b0);
    tbl[2] = job_ict(100, 60);
    u_ict.push_plan(-1, ENG_PASS, -1);
    tbl[3] = job_march(1, 32'h1, 300);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(150);
    i_lock = 1'b1;
    wait_cycles(3);
    wr(SR_CTRL, 32'h1 << CMD_RUN, error);
    check(error, "RUN while locked answered no error");
    wait_cycles(10);
    i_lock = 1'b0;
    wait_cycles(5);
    read_back();
    check(model.batch_state == BS_ABORTED, "batch state after the lock");
    check(!model.any_held(), "lock released every charge");
    wait_cycles(2100);

    // Lock with a lost charge and no batch
    clear_table();
    tbl[0] = job_march(2, 32'h1, 200, 30);
    mb_plan(2, -1, ENG_PASS, -1);
    batch("lost before lock");
    expect_result(0, JS_LOST, "lost before lock");
    i_lock = 1'b1;
    wait_cycles(1);
    i_lock = 1'b0;
    read_back();
    check(!model.any_held(), "lock released the held charge");

    // Lock in each cycle of a start packet and its READ: the packet is
    // completed with no READ after it, and a request not yet taken drops
    u_net.word_ready_pct = 40;
    u_net.req_ready_pct  = 60;
    for (int k = 0; k < 10; k++) begin
      clear_table();
      tbl[0] = job_lbist(32'h0000_00F0, 100);
      tbl[1] = job_lbist(32'h0000_0F00, 100, 60);
      for (int e = 4; e < 12; e++) u_net.push_ep_plan(e, 1'b0, 40, 1'b0, 3);
      write_table();
      run_batch();
      wait_take(0);
      wait_cycles(k);
      i_lock = 1'b1;
      wait_cycles(1);
      i_lock = 1'b0;
      wait_cycles(40);
      read_back();
    end

    // The next batch runs normally
    u_net.word_ready_pct = 80;
    u_net.req_ready_pct  = 70;
    clear_table();
    tbl[0] = job_march(0, 32'h1, 100);
    tbl[1] = job_lbist(32'h3, 100);
    batch("after lock");
  endtask

  // ===========================================================================
  // Functional reset in mid-batch, and an access in the first cycle after it
  // ===========================================================================
  task automatic test_reset();
    logic [31:0] d;
    bit          error;
    int points [4] = '{5, 40, 120, 400};
    quiet_engines();
    foreach (points[p]) begin
      setup(300, 2);
      clear_table();
      tbl[0] = job_march(0, 32'hFF, 100, 100);
      mb_plan(0, 1000, ENG_PASS, -1);
      tbl[1] = job_lbist(32'h0000_00FF, 100, 200);
      tbl[2] = job_ict(100);
      tbl[3] = job_march(1, 32'h1, 200);
      write_table();
      u_net.set_drain(0, 60);
      run_batch();
      wait_cycles(points[p]);
      reset_dut(1 + p);
      reg_access(1'b0, SR_STATUS, '0, d, error, MASTER_APB, 1'b1);
      check(!error && (d == '0), "STATUS read in the first cycle after reset");
      read_back();
      wait_cycles(50);
    end

    // A full batch after reset
    setup(300, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100);
    tbl[1] = job_lbist(32'h0000_00FF, 100);
    tbl[2] = job_ict(100);
    batch("after reset");
  endtask

  // ===========================================================================
  // Register errors, masters and windows
  // ===========================================================================
  task automatic access_as(reg_master_e master, bit write, logic [7:0] offset,
                           logic [31:0] wdata, output logic [31:0] rdata, output bit error);
    reg_access(write, offset, wdata, rdata, error, master);
  endtask

  task automatic test_regs();
    logic [31:0] d;
    bit          error;
    logic [7:0]  unmapped [4] = '{8'h2C, 8'h54, 8'h01, 8'hFC};
    logic [7:0]  read_only [11] = '{SR_STATUS, SR_COUNT_A, SR_COUNT_B, SR_LOAD, SR_PEAK, SR_CYCLE,
                                    SR_STATES_LO, SR_STATES_HI, SR_JOB_STATE, SR_JOB_START,
                                    SR_JOB_END};
    quiet_engines();

    // Reads of CTRL, offsets not in the map, read-only writes
    reg_access(1'b0, SR_CTRL, '0, d, error);
    check(error, "CTRL read");
    foreach (unmapped[i]) begin
      reg_access(1'b0, unmapped[i], '0, d, error);
      check(error, $sformatf("read of offset 0x%02h", unmapped[i]));
      wr(unmapped[i], 32'h0, error);
      check(error, $sformatf("write of offset 0x%02h", unmapped[i]));
    end
    foreach (read_only[i]) wr_err(read_only[i], 32'h1, "write to a read-only register");

    // Field checks with no batch
    wr_err(SR_CTRL, 32'h8, "CTRL bit 3");
    wr_err(SR_CTRL, 32'h3, "RUN with ABORT");
    wr_err(SR_BUDGET, 32'h1_0000, "BUDGET bit 16");
    wr_err(SR_STAGGER, 32'h400, "STAGGER bit 10");
    wr_err(SR_JOB_SEL, 32'h10, "JOB_SEL bit 4");
    wr_ok(SR_JOB_SEL, 32'd5);
    wr_err(SR_JOB_CTRL, 32'h0000_0008, "JOB_CTRL bit 3");
    wr_err(SR_JOB_CTRL, 32'h0001_0000, "JOB_CTRL bit 16");
    wr_err(SR_JOB_WEIGHT, 32'h1_0000, "JOB_WEIGHT bit 16");
    wr_ok(SR_JOB_CTRL, 32'h0000_3337);
    wr_ok(SR_JOB_MASK, 32'hDEAD_BEEF);
    wr_ok(SR_JOB_TIMEOUT, 32'hFFFF_FFFF);
    wr_ok(SR_JOB_WEIGHT, 32'h0000_FFFF);
    read_back();

    // One window per master
    access_as(MASTER_TAP, 1'b1, SR_JOB_SEL, 32'd9, d, error);
    check(!error, "TAP JOB_SEL");
    access_as(MASTER_PROC, 1'b1, SR_JOB_SEL, 32'd2, d, error);
    access_as(MASTER_TAP, 1'b1, SR_JOB_MASK, 32'h1234_5678, d, error);
    access_as(MASTER_PROC, 1'b1, SR_JOB_WEIGHT, 32'd77, d, error);
    access_as(MASTER_APB, 1'b0, SR_JOB_MASK, 32'h0, d, error);
    access_as(MASTER_TAP, 1'b0, SR_JOB_MASK, 32'h0, d, error);
    access_as(MASTER_PROC, 1'b0, SR_JOB_WEIGHT, 32'h0, d, error);
    access_as(MASTER_TAP, 1'b0, SR_JOB_SEL, 32'h0, d, error);
    access_as(reg_master_e'(2'd3), 1'b0, SR_STATUS, 32'h0, d, error);
    check(error, "read from an unknown master");
    access_as(reg_master_e'(2'd3), 1'b1, SR_BUDGET, 32'd5, d, error);
    check(error, "write from an unknown master");

    // Writes during a batch
    setup(500, 0);
    clear_table();
    tbl[0] = job_march(0, 32'hFF, 100);
    mb_plan(0, 600, ENG_PASS);
    tbl[1] = job_lbist(32'hF, 100);
    tbl[5] = job_none();
    write_table();
    run_batch();
    wait_take(0);
    wr_err(SR_CTRL, 32'h1, "RUN during a batch");
    wr_err(SR_BUDGET, 32'd600, "BUDGET during a batch");
    wr_err(SR_STAGGER, 32'd3, "STAGGER during a batch");
    wr_ok(SR_JOB_SEL, 32'd0);
    wr_err(SR_JOB_CTRL, job_ctrl_word(KIND_ICT), "JOB_CTRL during a batch");
    wr_err(SR_JOB_MASK, 32'h1, "JOB_MASK during a batch");
    wr_err(SR_JOB_WEIGHT, 32'h1, "JOB_WEIGHT during a batch");
    wr_err(SR_JOB_TIMEOUT, 32'h1, "JOB_TIMEOUT during a batch");
    wr_ok(SR_JOB_SEL, 32'd7);
    wr_err(SR_JOB_CTRL, 32'h0, "empty entry written during a batch");
    wr_ok(SR_CTRL, 32'h0);
    wait_batch("writes during a batch");
    read_back();

    // A RUN and the first requests after it; write after run
    clear_table();
    tbl[0] = job_ict(100);
    write_table();
    run_batch();
    wr_err(SR_JOB_MASK, 32'h1, "table write right after RUN");
    wait_batch("write after run");
    read_back();
  endtask

  // ===========================================================================
  // Events that meet in one cycle
  // ===========================================================================
  task automatic test_meet();
    quiet_engines();
    setup(1000, 0);

    // End report in the cycle before, of and after the timeout
    for (int offset = -1; offset <= 1; offset++) begin
      clear_table();
      tbl[0] = job_march(0, 32'h1, 100, 100);
      u_mb0.ready_drop_pct = 0;
      mb_plan(0, 100 - 2 + offset, ENG_FAIL, 4);
      tbl[1] = job_ict(100, 80);
      u_ict.push_plan(80 - 2 + offset, ENG_PASS, 4);
      batch($sformatf("report at timeout %0d", offset));
      expect_result(0, (offset < 0) ? JS_FAILED : ((offset == 0) ? JS_FAILED : JS_TIMED_OUT),
                    "report at the timeout");
    end

    // End report and second timeout: the abort is ignored, the run ends by
    // itself in the cycles around the second timeout
    for (int offset = -1; offset <= 1; offset++) begin
      clear_table();
      tbl[0] = job_march(1, 32'h1, 100, 50);
      mb_plan(1, 50 + 1 + 50 - 2 + offset, ENG_PASS, -1);
      batch($sformatf("report at second timeout %0d", offset));
      expect_result(0, (offset <= 0) ? JS_TIMED_OUT : JS_LOST, "report at the second timeout");
      if (model.jobs[0].held) begin
        wait_cycles(10);
        check(!model.jobs[0].held, "late report at the second timeout");
      end
    end

    // End report in the ABORT cycle, with a second job that keeps the batch
    // open
    for (int offset = -1; offset <= 1; offset++) begin
      longint s;
      clear_table();
      tbl[0] = job_march(2, 32'h1, 100);
      u_mb2.ready_drop_pct = 0;
      mb_plan(2, 200, ENG_PASS, 3);
      tbl[1] = job_ict(100);
      u_ict.push_plan(1000, ENG_PASS, 2);
      write_table();
      run_batch();
      wait_take(0);
      s = take_cycle(0);
      wait_until(s + 200 + 2 + offset - 1);
      wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
      wait_batch($sformatf("report at abort %0d", offset));
      read_back();
      expect_result(0, (offset < 0) ? JS_ABORTED : JS_PASSED, "report at ABORT");
      expect_result(1, JS_ABORTED, "aborted beside the report");
    end

    // Timeout and ABORT in one cycle: the job stops by its timeout
    begin
      longint s;
      clear_table();
      tbl[0] = job_march(1, 32'h1, 100, 100);
      u_mb1.ready_drop_pct = 0;
      mb_plan(1, 1000, ENG_PASS, 3);
      tbl[1] = job_ict(100);
      u_ict.push_plan(1000, ENG_PASS, 2);
      write_table();
      run_batch();
      wait_take(0);
      s = take_cycle(0);
      wait_until(s + 100 - 1);
      wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
      wait_batch("timeout and ABORT");
      read_back();
      expect_result(0, JS_TIMED_OUT, "timeout and ABORT in one cycle");
      expect_result(1, JS_ABORTED, "aborted beside the timeout");
    end

    // Batch end and ABORT in one cycle, with a job skipped at the end
    // because a lost charge holds its engine
    begin
      longint s;
      clear_table();
      tbl[2] = job_ict(100, 40);
      u_ict.push_plan(-1, ENG_PASS, -1);
      batch("lost before the batch end meeting");
      expect_result(2, JS_LOST, "lost interconnect job");
      clear_table();
      tbl[0] = job_march(0, 32'h1, 100);
      u_mb0.ready_drop_pct = 0;
      mb_plan(0, 150, ENG_PASS);
      tbl[1] = job_ict(100);
      write_table();
      run_batch();
      wait_take(0);
      s = take_cycle(0);
      wait_until(s + 150 + 3 - 1);
      wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
      wait_batch("batch end and ABORT");
      read_back();
      expect_result(1, JS_SKIPPED, "skipped at the batch end meeting ABORT");
      check(model.batch_state == BS_ABORTED, "batch end meeting ABORT ends aborted");
      kill_lost_engines();
      wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
    end

    // A late report in the RUN cycle releases the charge; the lost entry
    // stays out of the batch
    begin
      longint s;
      clear_table();
      tbl[3] = job_march(2, 32'h1, 700, 40);
      u_mb2.ready_drop_pct = 0;
      mb_plan(2, 1200, ENG_PASS, -1);
      batch("lost before the RUN meeting");
      expect_result(3, JS_LOST, "lost march job");
      s = take_cycle(3);
      clear_table();
      tbl[4] = job_march(1, 32'h1, 500);
      write_table();
      wait_until(s + 1200 + 2 - 1);
      run_batch();
      wait_batch("late report at RUN");
      read_back();
      expect_result(3, JS_LOST, "lost job at the RUN meeting");
      check(!model.jobs[3].held, "late report at RUN released the charge");
      expect_result(4, JS_PASSED, "job after the late report at RUN");
    end

    // Stray reports: idle engines, and an engine report in the take cycle
    clear_table();
    tbl[0] = job_march(3, 32'h1, 100);
    mb_plan(3, 100, ENG_PASS);
    u_mb3.ready_drop_pct = 0;
    write_table();
    mb_stray(0, ENG_FAIL);
    u_ict.stray_end(ENG_ABORTED);
    run_batch();
    while (!model.eligible_r[0] && batch_running()) wait_cycles(1);
    mb_stray(3, ENG_FAIL);
    wait_batch("stray reports");
    read_back();
    expect_result(0, JS_PASSED, "report in the take cycle ignored");

    // Answers of another job, batch or endpoint
    clear_table();
    tbl[0] = job_lbist(32'h0000_0003, 100);
    u_net.push_ep_plan(0, 1'b0, 300, 1'b0);
    u_net.push_ep_plan(1, 1'b0, 300, 1'b0);
    tbl[1] = job_lbist(32'h0000_0030, 100);
    u_net.push_ep_plan(4, 1'b0, 100, 1'b0);
    u_net.push_ep_plan(5, 1'b0, 100, 1'b0);
    write_table();
    run_batch();
    wait_take(1);
    wait_cycles(20);
    begin
      logic [31:0] wrong_batch;
      wrong_batch = tag_of(0);
      wrong_batch[TAG_BATCH_LSB+:8] = wrong_batch[TAG_BATCH_LSB+:8] - 8'd1;
      u_net.stray_answer(0, wrong_batch, 7'h1);
      wait_cycles(3);
      u_net.stray_answer(4, tag_of(0), 7'h1);
      wait_cycles(3);
      u_net.stray_answer(1, tag_of(1), 7'h1);
      wait_cycles(3);
      u_net.stray_answer(9, tag_of(0), 7'h1);
    end
    wait_batch("stray answers");
    read_back();
    expect_result(0, JS_PASSED, "stray answers ignored");
    expect_result(1, JS_PASSED, "stray answers ignored");
  endtask

  // ===========================================================================
  // Fuse busy holds March starts only
  // ===========================================================================
  task automatic test_fuse();
    quiet_engines();
    setup(1000, 0);
    clear_table();
    tbl[0] = job_march(0, 32'h1, 100);
    tbl[1] = job_ict(100);
    tbl[2] = job_lbist(32'h1, 100);
    tbl[3] = job_march(1, 32'h1, 100);
    fuse_busy = 1'b1;
    write_table();
    run_batch();
    wait_take(2);
    wait_cycles(150);
    check(take_cycle(0) <= model.run_cycle, "March start while the fuse is busy");
    fuse_busy = 1'b0;
    wait_batch("fuse");
    read_back();
    for (int j = 0; j < 4; j++) expect_result(j, JS_PASSED, "fuse");

    // Toggling busy, including after a request is offered
    clear_table();
    for (int j = 0; j < 8; j++) tbl[j] = job_march(j % 4, 32'h1 << j, 100);
    write_table();
    run_batch();
    while (batch_running()) begin
      fuse_busy = chance(50);
      wait_cycles(rnd_range(1, 6));
    end
    fuse_busy = 1'b0;
    wait_cycles(2);
    read_back();
  endtask

  // ===========================================================================
  // Random batches
  // ===========================================================================
  function automatic logic [31:0] random_mask(int max_bits);
    logic [31:0] m;
    int          n;
    m = '0;
    n = rnd_range(1, max_bits);
    for (int i = 0; i < n; i++) m[rnd_range(0, 31)] = 1'b1;
    return m;
  endfunction

  function automatic job_cfg_t random_job(int budget);
    job_cfg_t c;
    int       pick;
    int       weight;
    int       timeout;
    pick    = rnd_range(1, 100);
    weight  = chance(8) ? budget + rnd_range(1, 50) : rnd_range(0, budget);
    if (chance(50)) weight = weight / 3;
    timeout = chance(35) ? 0 : rnd_range(20, 700);
    if (pick <= 8) begin
      c = job_none();
    end else if (pick <= 42) begin
      c = job_march(rnd_range(0, 3), chance(5) ? 32'h0 : random_mask(32), weight, timeout,
                    chance(12), chance(8));
    end else if (pick <= 52) begin
      c = job_ict(weight, timeout, chance(12), chance(8));
    end else if (pick <= 96) begin
      c = job_lbist(chance(4) ? 32'h0 : (chance(8) ? 32'hFFFF_FFFF : random_mask(6)), weight,
                    timeout, chance(80), chance(15), chance(12), chance(8));
    end else begin
      c = job_none();
      c.use_raw  = 1'b1;
      c.raw_ctrl = job_ctrl_word(rnd_range(1, 7), rnd_range(0, 3), chance(50), chance(50));
      c.mask     = random_mask(4);
      c.weight   = weight;
      c.timeout  = timeout;
    end
    return c;
  endfunction

  // Pending random events of one batch
  task automatic random_events(longint start);
    int ev;
    ev = rnd_range(1, 100);
    if (ev <= 8) begin
      // ABORT at a random point
      wait_cycles(rnd_range(3, 600));
      if (batch_running()) wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
    end else if (ev <= 11) begin
      // Lock pulse
      wait_cycles(rnd_range(3, 800));
      i_lock = 1'b1;
      wait_cycles(rnd_range(1, 6));
      i_lock = 1'b0;
    end else if (ev <= 14) begin
      // Functional reset
      wait_cycles(rnd_range(1, 800));
      reset_dut(rnd_range(1, 4));
    end else if (ev <= 20) begin
      // Stray reports and answers
      repeat (rnd_range(1, 4)) begin
        int k;
        wait_cycles(rnd_range(5, 200));
        k = rnd_range(0, 5);
        if (k < 4) begin
          if (!mb_running(k) && (model.holder(KIND_MARCH, k) < 0)) mb_stray(k, eng_end_e'(rnd_range(0, 2)));
        end else if (k == 4) begin
          if (!u_ict.running && (model.holder(KIND_ICT, 0) < 0)) u_ict.stray_end(eng_end_e'(rnd_range(0, 2)));
        end else begin
          // A tag of another batch, so that no segment still running loses
          // its job, which would leave its power unaccounted
          logic [31:0] t;
          t = tag_of(rnd_range(0, 15), chance(50));
          t[TAG_BATCH_LSB+:8] = t[TAG_BATCH_LSB+:8] + 8'(rnd_range(1, 3));
          u_net.stray_answer(rnd_range(0, 31), t, 7'(rnd_range(0, 127)));
        end
      end
    end else if (ev <= 24) begin
      // Release of a lost charge, its engine stopped first
      wait_cycles(rnd_range(50, 900));
      if (model.any_held()) begin
        kill_lost_engines();
        wait_cycles(rnd_range(1, 3));
        wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
      end
    end else if (ev <= 30) begin
      // Writes that answer error while the batch runs; the model decides,
      // because the batch may end just before them
      bit error;
      wait_cycles(rnd_range(1, 100));
      if (batch_running()) begin
        wr(SR_JOB_WEIGHT, 32'h1, error);
        wr(SR_BUDGET, 32'd5, error);
      end
    end
  endtask

  task automatic test_random(int batches);
    for (int b = 0; b < batches; b++) begin
      int     budget;
      int     stagger;
      int     jobs;
      longint start;
      string  tag;
      tag = $sformatf("batch %0d", b);

      // Lost charges left from the last batch: carry, release or wait
      if (model.any_held()) begin
        unique case (rnd_range(0, 2))
          0: begin
            kill_lost_engines();
            wait_cycles(rnd_range(1, 4));
            wr_ok(SR_CTRL, 32'h1 << CMD_RELEASE);
          end
          1: wait_cycles(rnd_range(10, 400));
          default: ;
        endcase
      end

      // Engines, endpoints and the root
      engine_knobs(rnd_range(0, 40), rnd_range(2, 40), rnd_range(40, 500), rnd_range(0, 40),
                   chance(30) ? rnd_range(0, 15) : 0, chance(20) ? rnd_range(0, 8) : 0);
      endpoint_knobs(rnd_range(0, 10), rnd_range(5, 40), rnd_range(40, 500), rnd_range(0, 30),
                     chance(30) ? rnd_range(0, 15) : 0, chance(20) ? rnd_range(0, 6) : 0);
      u_net.set_drain(0, chance(30) ? rnd_range(0, 300) : rnd_range(0, 12));
      u_net.req_ready_pct  = rnd_range(30, 100);
      u_net.word_ready_pct = rnd_range(30, 100);
      u_net.other_pct      = rnd_range(0, 10);
      if (chance(10)) begin
        repeat (rnd_range(1, 3)) u_net.foreign_segment(rnd_range(0, 31), rnd_range(10, 400),
                                                        chance(50), chance(20));
      end

      // Budget, stagger and table
      budget = rnd_range(20, 1200);
      if (budget < model.load()) budget = model.load();
      stagger = chance(60) ? rnd_range(0, 8) : (chance(90) ? rnd_range(9, 80) : rnd_range(81, 1023));
      setup(budget, stagger);
      wr_ok(SR_STOP_TIMEOUT, chance(25) ? 32'(rnd_range(3, 800)) : 32'(STOP_TIMEOUT_RESET));
      clear_table();
      jobs = rnd_range(1, SCHED_JOBS);
      for (int j = 0; j < jobs; j++) tbl[j] = random_job(budget);
      write_table();

      // Batch with its events
      fuse_busy = chance(20);
      run_batch();
      start = cycle;
      fork
        random_events(start);
        begin
          while (batch_running() && (cycle - start < 60000)) begin
            if (chance(3)) fuse_busy = !fuse_busy;
            wait_cycles(rnd_range(1, 30));
          end
        end
      join

      // A batch held by an engine that never answers and has no timeout is
      // aborted. Every stopped job then ends or is lost at its second
      // timeout, so the batch must end; the lock ends it if not.
      while (batch_running() && (cycle - start < 60000)) wait_cycles(50);
      if (batch_running()) begin
        longint aborted_at;
        longint limit;
        wr_ok(SR_CTRL, 32'h1 << CMD_ABORT);
        aborted_at = cycle;
        limit      = 0;
        foreach (model.jobs[j]) if (model.second_timeout(j) > limit) limit = model.second_timeout(j);
        limit += 6000;
        while (batch_running() && (cycle - aborted_at < limit)) wait_cycles(50);
        check(!batch_running(), $sformatf("%s: batch still running %0d cycles after ABORT", tag,
                                          cycle - aborted_at));
      end
      if (batch_running()) begin
        i_lock = 1'b1;
        wait_cycles(2);
        i_lock = 1'b0;
      end
      fuse_busy = 1'b0;
      wait_batch(tag);
      read_back();
    end
  endtask
