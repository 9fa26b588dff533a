// =============================================================================
// kd_ctl_tb.sv : control-path tests of kd_top, one per +test
// =============================================================================

`define KD_Q0   tb.g_quad[0].u_quad
`define KD_DUT0 tb.g_quad[0].u_quad.u_harness.u_dut

module kd_ctl_tb;

  import kd_pkg::*;
  import kd_proc_pkg::*;
  import kd_ref_pkg::*;
  import kd_asm_pkg::*;

  localparam int unsigned NQ = 4;

  kd_tb_top #(
    .NUM_QUADS (NQ)
  ) tb ();

  // ===========================================================================
  // Run control
  // ===========================================================================
  string           test_name;
  int unsigned     seed;
  longint unsigned watchdog_limit = 400_000;
  int unsigned     errors         = 0;
  int unsigned     checks         = 0;
  int unsigned     rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(input int unsigned lo, input int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  // Messages queue up and print from one process, which keeps every check
  // site small in the generated code
  string fail_q [$];

  task automatic fail(input string msg);
    errors++;
    fail_q.push_back($sformatf("cycle=%0d time=%0t: %s", tb.cycle, $realtime, msg));
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  function automatic string eq_msg(input string what, input logic [63:0] expected,
                                   input logic [63:0] seen);
    /* verilator no_inline_task */
    return $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen);
  endfunction

  task automatic check_eq(input logic [63:0] seen, input logic [63:0] expected,
                          input string what);
    checks++;
    if (seen !== expected) fail(eq_msg(what, expected, seen));
  endtask

  task automatic print_fails();
    while (fail_q.size() > 0) $display("ERROR %s seed=%0d %s", test_name, seed, fail_q.pop_front());
  endtask

  task automatic finish_test();
    print_fails();
    if (checks == 0) begin
      errors++;
      $display("ERROR %s: no check ran", test_name);
    end
    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d checks=%0d", test_name, seed, tb.cycle, checks);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d cycle=%0d errors=%0d checks=%0d", test_name, seed, tb.cycle,
               errors, checks);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  initial begin
    forever begin
      wait (fail_q.size() > 0);
      print_fails();
      if (errors >= 25) finish_test();
    end
  end

  always @(posedge tb.clk) begin
    if (tb.cycle >= watchdog_limit) begin
      $display("FAIL %s seed=%0d cycle=%0d watchdog: test still running", test_name, seed,
               tb.cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge tb.clk);
  endtask

  // ===========================================================================
  // APB helpers, quadrant 0
  // ===========================================================================
  task automatic apb_wr(input logic [15:0] addr, input logic [31:0] data,
                        output logic err, input logic [3:0] strb = 4'hF,
                        input logic [2:0] prot = 3'b000);
    `KD_Q0.u_apb.write(addr, data, err, strb, prot);
  endtask

  task automatic apb_rd(input logic [15:0] addr, output logic [31:0] data, output logic err,
                        input logic [2:0] prot = 3'b000);
    `KD_Q0.u_apb.read(addr, data, err, prot);
  endtask

  // Write that must succeed
  task automatic apb_wr_ok(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    apb_wr(addr, data, err);
    check(!err, $sformatf("APB write 0x%04h answered PSLVERR", addr));
  endtask

  task automatic apb_rd_ok(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb_rd(addr, data, err);
    check(!err, $sformatf("APB read 0x%04h answered PSLVERR", addr));
  endtask

  task automatic apb_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    apb_rd_ok(addr, data);
    check_eq(data, expected, what);
  endtask

  function automatic logic [15:0] proc_addr(input logic [7:0] offset);
    return {BLOCK_PROC, offset};
  endfunction

  // ===========================================================================
  // Boot and lock
  // ===========================================================================
  // Releases power-on and functional reset of every quadrant, then waits for
  // the fuse lifecycle read to unlock quadrant 0
  task automatic boot(input bit others_clocked);
    logic [31:0] lock_value;
    logic        err;
    int unsigned polls = 0;
    for (int q = 1; q < NQ; q++) tb.set_clk_en(q, others_clocked);
    wait_cycles(4);
    for (int q = 0; q < NQ; q++) tb.release_reset(q, 1'b1);
    wait_cycles(8);
    do begin
      apb_rd(glb_addr(GLB_LOCK), lock_value, err);
      polls++;
      if (polls > 400) begin
        fail($sformatf("quadrant 0 never unlocks after power-on: LOCK 0x%0h", lock_value));
        finish_test();
      end
      if (lock_value[LOCK_EFFECTIVE_BIT]) wait_cycles(40);
    end while (lock_value[LOCK_EFFECTIVE_BIT]);
    check(!err, "LOCK read answered PSLVERR");
    check_eq(lock_value, 32'h0, "LOCK after an unlocked lifecycle read");
  endtask

  // ===========================================================================
  // JTAG helpers
  // ===========================================================================
  logic [NQ-1:0][7:0] ir_cur;

  task automatic jtag_setup();
    realtime period;
    period = 20.84ns + 1.0ns * real'(rnd_range(0, 60));
    tb.u_jtag.set_period(period);
    $display("INFO %s: TCK period %0.2f ns", test_name, period);
  endtask

  task automatic jtag_trst();
    tb.u_jtag.trst_reset();
    for (int q = 0; q < NQ; q++) ir_cur[q] = IR_IDCODE;
  endtask

  task automatic jtag_tlr();
    tb.u_jtag.tlr_reset();
    for (int q = 0; q < NQ; q++) ir_cur[q] = IR_IDCODE;
  endtask

  // Instruction for one device, BYPASS for the others
  task automatic jtag_ir(input int unsigned dev, input logic [4:0] ir,
                         output logic [7:0] captured);
    tb.u_jtag.ir_scan(dev, 8'(ir), captured);
    for (int q = 0; q < NQ; q++) ir_cur[q] = IR_BYPASS;
    ir_cur[dev] = 8'(ir);
  endtask

  task automatic jtag_ir_ok(input int unsigned dev, input logic [4:0] ir);
    logic [7:0] captured;
    jtag_ir(dev, ir, captured);
    check_eq(captured, 8'(IR_CAPTURE_VALUE), "Capture-IR value");
  endtask

  task automatic jtag_dr(input int unsigned dev, input int unsigned len,
                         input logic [255:0] tdi, output logic [255:0] tdo);
    tb.u_jtag.dr_scan(dev, len, tdi, tdo);
  endtask

  // One REGACC scan: offers a command, returns the capture
  task automatic regacc_scan(input int unsigned dev, input logic write,
                             input logic [15:0] addr, input logic [31:0] wdata,
                             output regacc_capture_t cap);
    logic [255:0] tdo;
    jtag_dr(dev, REGACC_W, 256'(regacc_pack(write, addr, wdata)), tdo);
    cap = regacc_unpack(tdo[REGACC_W-1:0]);
    check_eq(cap.zero, 13'h0, "REGACC capture bits 16:4");
  endtask

  // A command is taken when the capture of its own scan shows busy 0, so a
  // busy capture means the same command is scanned again
  task automatic regacc_cmd(input int unsigned dev, input logic write, input logic [15:0] addr,
                            input logic [31:0] wdata, output regacc_capture_t cap);
    int unsigned tries = 0;
    if (ir_cur[dev] != IR_REGACC) begin
      jtag_ir_ok(dev, IR_REGACC);
      tb.u_jtag.idle(2);
    end
    forever begin
      regacc_scan(dev, write, addr, wdata, cap);
      if (!cap.busy) break;
      tb.u_jtag.idle(8);
      if (++tries > 40) begin
        fail($sformatf("REGACC command 0x%04h never taken", addr));
        return;
      end
    end
  endtask

  // One complete access by the host sequence of the specification: the
  // command, then reads of ID until one is taken, whose capture carries the
  // answer
  task automatic regacc(input int unsigned dev, input logic write, input logic [15:0] addr,
                        input logic [31:0] wdata, output logic [31:0] rdata,
                        output logic err);
    regacc_capture_t cap;
    regacc_cmd(dev, write, addr, wdata, cap);
    tb.u_jtag.idle(8);
    regacc_cmd(dev, 1'b0, glb_addr(GLB_ID), '0, cap);
    check(cap.done, $sformatf("REGACC access 0x%04h: answer lost with no reset", addr));
    rdata = cap.rdata;
    err   = cap.error;
    if (write || err) check_eq(rdata, 32'h0, "REGACC rdata of a write or error");
  endtask

  // ===========================================================================
  // Processor helpers
  // ===========================================================================
  task automatic proc_load_apb(input int unsigned from, input int unsigned to);
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(from));
    for (int unsigned a = from; a < to; a++) apb_wr_ok(proc_addr(PROC_PROG_DATA), image[a]);
  endtask

  task automatic proc_start(input int unsigned start_pc);
    logic [31:0] v = '0;
    v[CTRL_START_BIT]         = 1'b1;
    v[CTRL_PC_LSB +: PROG_AW] = PROG_AW'(start_pc);
    apb_wr_ok(proc_addr(PROC_CTRL), v);
  endtask

  task automatic proc_wait_stop(input int unsigned max_polls, output logic [31:0] status);
    int unsigned polls = 0;
    do begin
      apb_rd_ok(proc_addr(PROC_STATUS), status);
      if (++polls > max_polls) begin
        fail("processor still running");
        return;
      end
    end while (status[2:0] == PROC_RUNNING);
  endtask

  // Compares the architectural state with the instruction-level model
  task automatic proc_expect(input iss_t s, input string what);
    logic [31:0] v;
    logic [31:0] expected_status;
    check(!s.unsupported, {what, ": reference model met an unsupported case"});
    check(s.status != PROC_RUNNING, {what, ": reference model did not stop"});
    expected_status = {s.halt_code, 8'h00, s.error, 1'b0, s.status};
    apb_expect(proc_addr(PROC_STATUS), expected_status, {what, ": STATUS"});
    if (s.status == PROC_ERROR) apb_expect(proc_addr(PROC_ERR_PC), 32'(s.err_pc),
                                           {what, ": ERR_PC"});
    apb_expect(proc_addr(PROC_FLAGS), 32'(s.flags), {what, ": FLAGS"});
    apb_expect(proc_addr(PROC_FSEL), 32'(s.fsel), {what, ": FSEL"});
    apb_expect(proc_addr(PROC_DEPTH), 32'(s.loop_sp) | (32'(s.call_sp) << DEPTH_CALL_LSB),
               {what, ": DEPTH"});
    for (int i = 0; i < NUM_GPR; i++)
      apb_expect(proc_addr(PROC_GPR0 + 8'(4 * i)), s.r[i], $sformatf("%s: R%0d", what, i));
    apb_expect(proc_addr(PROC_CAP_WPTR), 32'(s.cap_wptr), {what, ": CAP_WPTR"});
    apb_expect(proc_addr(PROC_XCFG), xcfg_read(s.xdiv, s.xsample), {what, ": XCFG"});
    apb_expect(proc_addr(PROC_SYNC_TAG), 32'(s.sync_tag), {what, ": SYNC_TAG"});
  endtask

  // Reads the capture buffer words [from, from+n) through the APB window
  task automatic cap_expect(input iss_t s, input int unsigned from, input int unsigned n,
                            input string what);
    apb_wr_ok(proc_addr(PROC_CAP_ADDR), 32'(from));
    for (int unsigned i = 0; i < n; i++)
      apb_expect(proc_addr(PROC_CAP_DATA), s.cap[(from + i) % CAPBUF_DEPTH],
                 $sformatf("%s: capture word %0d", what, (from + i) % CAPBUF_DEPTH));
  endtask

  // Model state matching the hardware after a reset and an unlocked boot
  function automatic void iss_init(inout iss_t s);
    iss_reset(s);
    xchain_trst(s.xchain);
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      s.chain[p]     = '0;
      s.chain_len[p] = 1;
    end
    s.glb.inst       = 2'd0;
    s.glb.sw_lock    = 1'b0;
    s.glb.fuse_lock  = 1'b0;
    s.glb.irq_status = '0;
    s.glb.irq_enable = '0;
  endfunction

  // Loads, starts and compares one program against the model
  task automatic proc_run_compare(inout iss_t s, input int unsigned start_pc,
                                  input string what, input int unsigned max_polls = 2000);
    logic [31:0] status;
    proc_load_apb(0, size);
    iss_start(s, start_pc);
    iss_run(s, image, 1_000_000);
    proc_start(start_pc);
    proc_wait_stop(max_polls, status);
    proc_expect(s, what);
  endtask

`include "kd_ctl_tests.svh"

  // ===========================================================================
  // Dispatcher
  // ===========================================================================
  // Each test has an initial process of its own. Verilator inlines the test
  // tasks into the process that calls them, and one process holding every
  // test compiled to a single C++ coroutine of 13 MB.
  bit test_go      = 1'b0;
  bit test_running = 1'b0;

`define KD_CTL_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_running = 1'b1; \
      CALL; \
      finish_test(); \
    end \
  end

  `KD_CTL_TEST("tap_walk",             t_tap_walk())
  `KD_CTL_TEST("tap_idcode",           t_tap_idcode())
  `KD_CTL_TEST("tap_bypass",           t_tap_bypass())
  `KD_CTL_TEST("tap_boundary",         t_tap_boundary())
  `KD_CTL_TEST("tap_update_ir_edge",   t_tap_update_ir_edge())
  `KD_CTL_TEST("regacc_rw",            t_regacc_rw())
  `KD_CTL_TEST("regacc_overrun",       t_regacc_overrun())
  `KD_CTL_TEST("regacc_tlr",           t_regacc_tlr())
  `KD_CTL_TEST("regacc_inflight_tlr",  t_regacc_inflight_tlr())
  `KD_CTL_TEST("tlr_resync",           t_tlr_resync())
  `KD_CTL_TEST("prog_load",            t_prog_load())
  `KD_CTL_TEST("proc_flow",            t_proc_flow())
  `KD_CTL_TEST("proc_errors",          t_proc_errors())
  `KD_CTL_TEST("proc_sync",            t_proc_sync())
  `KD_CTL_TEST("xtap_div8",            t_xtap(8, 14.0ns))
  `KD_CTL_TEST("xtap_div256",          t_xtap(256, 600.0ns))
  `KD_CTL_TEST("xtap_late_sample",     t_xtap_late_sample())
  `KD_CTL_TEST("chain_shift",          t_chain_shift())
  `KD_CTL_TEST("shift_abort",          t_shift_abort())
  `KD_CTL_TEST("apb_errors",           t_apb_errors())
  `KD_CTL_TEST("irq",                  t_irq())
  `KD_CTL_TEST("lock",                 t_lock())
  `KD_CTL_TEST("reset_func",           t_reset_func())
  `KD_CTL_TEST("reset_tap",            t_reset_tap())
  `KD_CTL_TEST("reset_por",            t_reset_por())

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tap_idcode";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed * 32'h9E37_79B9) ^ 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;
    void'(rnd());
    $display("INFO %s: seed %0d", test_name, seed);
    ir_cur   = '0;
    jtag_setup();
    test_go = 1'b1;
    wait_cycles(2);
    if (!test_running) begin
      $display("FAIL %s: unknown test", test_name);
      $fatal(1, "unknown test");
    end
  end

`undef KD_CTL_TEST

endmodule
