// =============================================================================
// kd_proc_tests.svh : test processor unit test cases
// =============================================================================
// Included in kd_proc_tb; every task is one named test.

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [31:0] rnd32();
    return $urandom();
  endfunction

  // Emit the data words of a SHIFT, with or without compare
  function automatic void emit_shift_data(int unsigned n, logic [CHAIN_MAX-1:0] stim,
                                          logic [CHAIN_MAX-1:0] expect_bits,
                                          logic [CHAIN_MAX-1:0] mask, bit cmp);
    for (int unsigned j = 0; j < (n + 31) / 32; j++) begin
      emit(stim[32*j+:32]);
      if (cmp) begin
        emit(expect_bits[32*j+:32]);
        emit(mask[32*j+:32]);
      end
    end
  endfunction

  function automatic logic [CHAIN_MAX-1:0] bits_mask(int unsigned n);
    logic [CHAIN_MAX-1:0] m;
    m = '0;
    for (int unsigned i = 0; i < n; i++) m[i] = 1'b1;
    return m;
  endfunction

  function automatic logic [CHAIN_MAX-1:0] rnd_bits(int unsigned n);
    logic [CHAIN_MAX-1:0] v;
    v = '0;
    for (int unsigned i = 0; i < n; i += 32) v[i+:32] = rnd32();
    return v & bits_mask(n);
  endfunction

  // Read n capture words from CAP_ADDR first and compare with bits
  task automatic expect_capture(input int unsigned first, input int unsigned n,
                                input logic [CHAIN_MAX-1:0] bits);
    logic [31:0] q;
    wr(preg(PROC_CAP_ADDR), first);
    for (int unsigned j = 0; j < (n + 31) / 32; j++) begin
      rd(preg(PROC_CAP_DATA), q);
      check(q == bits[32*j+:32], $sformatf("capture word %0d = 0x%08h, expected 0x%08h",
                                           j, q, bits[32*j+:32]));
    end
  endtask

  task automatic reset_flags();
    wr(preg(PROC_FLAGS), 0);
  endtask

  // ===========================================================================
  // flow: registers, jumps, flags, call, halt
  // ===========================================================================
  task automatic t_flow();
    prog.delete();
    emit(a_ldi(1, 16'h0005));        // 0
    emit(a_lui(1, 16'h1234));        // 1
    emit(a_addi(1, -6));             // 2
    emit(a_mov(2, 1));               // 3
    emit(a_ldi(3, 0));               // 4
    emit(a_jrz(3, 7));               // 5
    emit(a_halt(16'hBAD1));          // 6
    emit(a_jrnz(3, 6));              // 7
    emit(a_jrnz(2, 10));             // 8
    emit(a_halt(16'hBAD2));          // 9
    emit(a_fsel(3));                 // 10
    emit(a_fset(16'h0011));          // 11
    emit(a_fclr(16'h0001));          // 12
    emit(a_jfs(4, 15));              // 13
    emit(a_halt(16'hBAD3));          // 14
    emit(a_jfc(4, 14));              // 15
    emit(a_jfc(5, 18));              // 16
    emit(a_halt(16'hBAD4));          // 17
    emit(a_call(30));                // 18
    emit(a_jmp(40));                 // 19
    org(30);
    emit(a_addi(7, 1));              // 30 uses a preset R7
    emit(a_ret());                   // 31
    org(40);
    emit(a_nop());                   // 40
    emit(a_halt(16'h600D));          // 41

    wr(preg(PROC_GPR0 + 8'd28), 32'hFFFF_FFFF);
    run_prog(0, 1000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h600D);
    expect_reg(PROC_PC, 41, "PC");
    expect_gpr(1, 32'h1233_FFFF);
    expect_gpr(2, 32'h1233_FFFF);
    expect_gpr(3, 0);
    expect_gpr(7, 0);
    expect_reg(PROC_FLAGS, 32'h0010, "FLAGS");
    expect_reg(PROC_FSEL, 3, "FSEL");
    expect_reg(PROC_DEPTH, 0, "DEPTH");
    check(irq_halt_count == 1, $sformatf("%0d halt events", irq_halt_count));
    check(irq_error_count == 0, "error event on a good program");

    // Restart keeps registers and flags
    wr(preg(PROC_FLAGS), 32'h8000);
    start(40);
    wait_stop(100);
    expect_status(PROC_HALTED, PERR_NONE, 16'h600D);
    expect_reg(PROC_FLAGS, 32'h8000, "FLAGS after restart");
    expect_gpr(1, 32'h1233_FFFF);
    check(irq_halt_count == 2, "second halt event");
  endtask

  // ===========================================================================
  // loops: nesting to depth 4, count zero, overflow and underflow
  // ===========================================================================
  task automatic t_loops();
    logic [31:0] q;
    prog.delete();
    emit(a_ldi(5, 4));               // 0
    emit(a_ldi(1, 0));               // 1
    emit(a_ldi(2, 0));               // 2
    emit(a_loopi(3));                // 3
    emit(a_addi(2, 1));              // 4
    emit(a_loopi(2));                // 5
    emit(a_loopr(5));                // 6
    emit(a_loopi(0));                // 7
    emit(a_addi(1, 1));              // 8
    emit(a_endl());                  // 9
    emit(a_endl());                  // 10
    emit(a_endl());                  // 11
    emit(a_endl());                  // 12
    emit(a_ldi(6, 0));               // 13
    emit(a_ldi(3, 0));               // 14
    emit(a_loopr(6));                // 15
    emit(a_addi(3, 1));              // 16
    emit(a_endl());                  // 17
    emit(a_halt(16'h0100));          // 18
    org(30);
    for (int i = 0; i < 5; i++) emit(a_loopi(1));  // 30..34
    emit(a_halt(16'hBAD0));
    org(40);
    emit(a_endl());                  // 40
    load_prog(0);

    start(0);
    wait_stop(2000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0100);
    expect_gpr(1, 24);
    expect_gpr(2, 3);
    expect_gpr(3, 1);
    expect_reg(PROC_DEPTH, 0, "DEPTH");

    start(30);
    wait_stop(200);
    expect_status(PROC_ERROR, PERR_LOOP_OVER, 0);
    expect_reg(PROC_ERR_PC, 34, "ERR_PC");
    rd(preg(PROC_DEPTH), q);
    check(q[2:0] == 4, "loop depth 4 at overflow");

    start(40);
    wait_stop(200);
    expect_status(PROC_ERROR, PERR_LOOP_UNDER, 0);
    expect_reg(PROC_ERR_PC, 40, "ERR_PC");
    check(irq_error_count == 2, $sformatf("%0d error events", irq_error_count));

    // A start empties the loop stack again
    start(0);
    wait_stop(2000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0100);
    expect_gpr(1, 24);
  endtask

  // ===========================================================================
  // calls: depth 8, overflow, underflow
  // ===========================================================================
  task automatic t_calls();
    logic [31:0] q;
    prog.delete();
    emit(a_ldi(1, 0));               // 0
    emit(a_call(100));               // 1
    emit(a_halt(16'h0200));          // 2
    org(50);
    emit(a_call(120));               // 50
    org(60);
    emit(a_ret());                   // 60
    org(100);
    for (int k = 0; k < 7; k++) begin
      emit(a_call(100 + 2 * (k + 1)));
      emit(a_ret());
    end
    emit(a_addi(1, 1));              // 114
    emit(a_ret());                   // 115
    org(120);
    for (int k = 0; k < 8; k++) begin
      emit(a_call(120 + 2 * (k + 1)));
      emit(a_ret());
    end
    emit(a_halt(16'hBAD0));
    load_prog(0);

    start(0);
    wait_stop(1000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0200);
    expect_gpr(1, 1);
    expect_reg(PROC_DEPTH, 0, "DEPTH");

    start(50);
    wait_stop(1000);
    expect_status(PROC_ERROR, PERR_STACK_OVER, 0);
    expect_reg(PROC_ERR_PC, 134, "ERR_PC");
    rd(preg(PROC_DEPTH), q);
    check(q[11:8] == 8, $sformatf("call depth %0d at overflow", q[11:8]));

    start(60);
    wait_stop(100);
    expect_status(PROC_ERROR, PERR_STACK_UNDER, 0);
    expect_reg(PROC_ERR_PC, 60, "ERR_PC");
  endtask

  // ===========================================================================
  // illegal: undefined opcodes and targets
  // ===========================================================================
  task automatic t_illegal();
    word_t bad[$];
    bad = '{a_raw(6'h22), a_raw(6'h2A), a_raw(6'h3F), a_shift(0, 5, 1'b0, 1'b0, 1'b0),
            a_runclk(0, 7)};
    wr(preg(PROC_GPR0), 1);
    foreach (bad[i]) begin
      prog.delete();
      emit(a_nop());
      emit(a_nop());
      emit(a_nop());
      emit(a_nop());
      emit(a_nop());
      emit(bad[i]);
      emit(a_halt(16'hBAD0));
      run_prog(0, 200);
      expect_status(PROC_ERROR, PERR_ILLEGAL, 0);
      expect_reg(PROC_ERR_PC, 5, "ERR_PC");
      expect_reg(PROC_PC, 5, "PC");
      check(irq_error_count == i + 1, "one error event per illegal instruction");
    end
    check(irq_halt_count == 0, "halt event after an illegal instruction");
    check(chain_ce == '0 && !xtck, "illegal target drove a pin");
  endtask

  // ===========================================================================
  // pc_overflow: fetch past the end and data words past the end
  // ===========================================================================
  task automatic t_pc_overflow();
    wr(preg(PROC_GPR0 + 8'd4), 64);
    wr(preg(PROC_GPR0 + 8'd8), 65);
    prog.delete();
    org(8189);
    emit(a_shift(1, TARGET_CHAIN0, 1'b0, 1'b0, 1'b0));  // 8189, data 8190..8191
    emit(rnd32());
    emit(rnd32());
    load_prog(8189);
    start(8189);
    wait_stop(1000);
    expect_status(PROC_ERROR, PERR_PC_OVERFLOW, 0);
    expect_reg(PROC_ERR_PC, 8192, "ERR_PC");
    check(g_chain[0].u_chain.shifts == 64, "SHIFT before the end ran");

    prog.delete();
    org(8189);
    emit(a_shift(2, TARGET_CHAIN0, 1'b0, 1'b0, 1'b0));  // needs 8190..8192
    emit(rnd32());
    emit(rnd32());
    load_prog(8189);
    start(8189);
    wait_stop(1000);
    expect_status(PROC_ERROR, PERR_PC_OVERFLOW, 0);
    expect_reg(PROC_ERR_PC, 8189, "ERR_PC");
    check(g_chain[0].u_chain.shifts == 64, "SHIFT past the end shifted");

    prog.delete();
    org(8191);
    emit(a_xtms(3));
    load_prog(8191);
    start(8191);
    wait_stop(1000);
    expect_status(PROC_ERROR, PERR_PC_OVERFLOW, 0);
    expect_reg(PROC_ERR_PC, 8191, "ERR_PC");
  endtask

  // ===========================================================================
  // regbus: RWR, RRD, RWAIT match and timeout, bus error
  // ===========================================================================
  task automatic t_regbus();
    int unsigned polls;
    slave_mem[2] = 32'h0000_5555;
    slave_max_delay = 3;
    prog.delete();
    li32(1, 32'hCAFE_BABE);          // 0,1
    emit(a_rwr(1, 16'h0A04));        // 2
    emit(a_rrd(2, 16'h0A04));        // 3
    emit(a_rrd(3, 16'h0A08));        // 4
    emit(a_ldi(4, 5));               // 5
    emit(a_ldi(5, 16'h000F));        // 6
    emit(a_ldi(6, 1000));            // 7
    emit(a_fsel(2));                 // 8
    emit(a_rwait(4, 5, 6, 16'h0C00)); // 9
    emit(a_jfs(2, 20));              // 10
    emit(a_ldi(4, 16'h0100));        // 11
    emit(a_ldi(6, 50));              // 12
    emit(a_rwait(4, 5, 6, 16'h0C00)); // 13
    emit(a_jfc(2, 21));              // 14
    emit(a_halt(16'h0300));          // 15
    org(20);
    emit(a_halt(16'hBAD0));
    emit(a_halt(16'hBAD1));
    org(30);
    emit(a_rrd(7, 16'h0BEE));        // 30
    emit(a_halt(16'hBAD2));
    load_prog(0);
    start(0);
    wait_stop(5000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0300);
    check(slave_mem[1] == 32'hCAFE_BABE, "RWR data");
    expect_gpr(2, 32'hCAFE_BABE);
    expect_gpr(3, 32'h0000_5555);
    polls = poll_counter - 5;
    check(polls >= 2 && polls <= 20, $sformatf("%0d polls in a 50-cycle RWAIT", polls));
    foreach (slave_log[i]) begin
      check(slave_log[i].master == MASTER_PROC, "bus master field");
      check(slave_log[i].wstrb == '1, "bus strobes");
    end
    check(slave_log[0].write && slave_log[0].wdata == 32'hCAFE_BABE, "RWR request");
    check(!slave_log[1].write && slave_log[1].addr == 16'h0A04, "RRD request");

    // Fixed slave latency: answers arrive when the counter is 3, 6, 9, so a
    // timeout of 6 ends at the third answer and one of 5 at the second
    slave_max_delay = 0;
    for (int rc = 5; rc <= 6; rc++) begin
      prog.delete();
      emit(a_ldi(4, 16'h0100));
      emit(a_ldi(5, 16'h0F00));
      emit(a_ldi(6, rc));
      emit(a_rwait(4, 5, 6, 16'h0C00));
      emit(a_halt(16'h0301));
      load_prog(0);
      poll_counter = 0;
      reset_flags();
      start(0);
      wait_stop(500);
      expect_status(PROC_HALTED, PERR_NONE, 16'h0301);
      check(poll_counter == rc - 3, $sformatf("RWAIT timeout %0d made %0d reads", rc, poll_counter));
      expect_reg(PROC_FLAGS, 32'h0004, "RWAIT timeout flag");
    end
    prog.delete();
    org(30);
    emit(a_rrd(7, 16'h0BEE));        // 30
    emit(a_halt(16'hBAD2));
    load_prog(30);

    wr(preg(PROC_GPR0 + 8'd28), 32'h1357_9BDF);
    start(30);
    wait_stop(200);
    expect_status(PROC_ERROR, PERR_REGBUS, 0);
    expect_reg(PROC_ERR_PC, 30, "ERR_PC");
    expect_gpr(7, 32'h1357_9BDF);
  endtask

  // ===========================================================================
  // sync_wait: SYNCO, SYNCW match and timeout, WAITI and WAITR timing
  // ===========================================================================
  task automatic t_sync_wait();
    longint d[$];
    prog.delete();
    emit(a_ldi(1, 1000));            // 0
    emit(a_ldi(2, 40));              // 1
    emit(a_ldi(3, 37));              // 2
    emit(a_fsel(6));                 // 3
    emit(a_synco(4'hF, 4'h1));       // 4  A
    emit(a_waiti(100));              // 5
    emit(a_synco(4'h2, 4'h2));       // 6  B
    emit(a_waitr(3));                // 7
    emit(a_synco(4'h4, 4'h4));       // 8  C
    emit(a_waiti(0));                // 9
    emit(a_synco(4'h8, 4'h8));       // 10 D
    emit(a_syncw(3, 1, 2));          // 11 times out
    emit(a_synco(4'hF, 4'h0));       // 12 E
    emit(a_jfc(6, 30));              // 13
    emit(a_fclr(16'h0040));          // 14
    emit(a_syncw(2, 1, 1));          // 15 waits for the testbench
    emit(a_jfs(6, 30));              // 16
    emit(a_synco(4'h1, 4'h1));       // 17 F
    emit(a_syncw(2, 0, 1));          // 18
    emit(a_halt(16'h0400));          // 19
    org(30);
    emit(a_halt(16'hBAD0));
    load_prog(0);
    sync_change_cyc.delete();
    start(0);
    while (sync_change_cyc.size() < 5) @(posedge clk);
    repeat (100) @(posedge clk);
    sync_in[2] <= 1'b1;
    while (sync_change_cyc.size() < 6) @(posedge clk);
    repeat (50) @(posedge clk);
    sync_in[2] <= 1'b0;
    wait_stop(2000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0400);
    for (int i = 1; i < sync_change_cyc.size(); i++) d.push_back(sync_change_cyc[i] - sync_change_cyc[i-1]);
    check(d[0] == 106, $sformatf("WAITI 100 between markers: %0d cycles, expected 106", d[0]));
    check(d[1] == 43, $sformatf("WAITR 37 between markers: %0d cycles, expected 43", d[1]));
    check(d[2] == 6, $sformatf("WAITI 0 between markers: %0d cycles, expected 6", d[2]));
    check(d[3] == 47, $sformatf("SYNCW timeout 40 between markers: %0d cycles, expected 47", d[3]));
    check(d[4] >= 100 + 6 && d[4] <= 100 + 6 + 12, $sformatf("SYNCW match took %0d cycles", d[4]));
    expect_reg(PROC_FLAGS, 0, "FLAGS");
    expect_reg(PROC_SYNC, 32'h1, "SYNC");
    check(sync_out == 4'h1, "o_sync");
  endtask

  // ===========================================================================
  // ext: IR and DR shift-compare against the device model at divider div
  // ===========================================================================
  function automatic void build_ext(int unsigned div, int unsigned sample,
                                    logic [CHAIN_MAX-1:0] stim, logic [CHAIN_MAX-1:0] expect_bits,
                                    logic [CHAIN_MAX-1:0] mask);
    prog.delete();
    li32(0, div | (sample << 16));                     // 0,1
    emit(a_xcfg(0));                                   // 2
    emit(a_xtrst(2));                                  // 3
    emit(a_xtms(5));                                   // 4 TLR to Shift-IR
    emit(32'b00110);
    emit(a_ldi(1, 4));
    emit(a_shift(1, TARGET_EXT, 1'b1, 1'b0, 1'b1));
    emit(32'h2);
    emit(32'h5);
    emit(32'hF);
    emit(a_xtms(4));                                   // Exit1-IR to Shift-DR
    emit(32'b0011);
    emit(a_ldi(2, LONG_W));
    emit(a_shift(2, TARGET_EXT, 1'b1, 1'b1, 1'b1));
    emit_shift_data(LONG_W, stim, expect_bits, mask, 1'b1);
    emit(a_xtms(2));                                   // Exit1-DR to Run-Test/Idle
    emit(32'b01);
    emit(a_ldi(3, 10));
    emit(a_runclk(3, TARGET_EXT));
    emit(a_halt(16'h0500));
  endfunction

  task automatic t_ext(input int unsigned div, input int unsigned delay, input int unsigned sample);
    logic [CHAIN_MAX-1:0] stim;
    logic [CHAIN_MAX-1:0] mask;
    logic [CHAIN_MAX-1:0] capture;
    logic [CHAIN_MAX-1:0] exp_bits;
    logic [31:0]          q;
    int unsigned          rti0;
    int unsigned          flip;
    watchdog_limit = 4_000_000;
    u_dev.tdo_delay = delay;
    tck_div_expect  = div;
    tck_check_en    = 1'b1;
    capture         = rnd_bits(LONG_W);
    u_dev.long_capture = capture[LONG_W-1:0];

    for (int run = 0; run < 3; run++) begin
      stim     = rnd_bits(LONG_W);
      mask     = rnd_bits(LONG_W);
      exp_bits = capture;
      // Run 1 flips an unmasked bit, run 2 a masked-in bit
      if (run != 0) begin
        do flip = $urandom_range(LONG_W - 1, 0); while (mask[flip] != (run == 2));
        exp_bits[flip] = ~exp_bits[flip];
      end
      build_ext(div, sample, stim, exp_bits, mask);
      reset_flags();
      rti0 = u_dev.rti_clocks;
      run_prog(0, 400 * div + 2000);
      expect_status(PROC_HALTED, PERR_NONE, 16'h0500);
      rd(preg(PROC_FLAGS), q);
      check(q[0] == (run == 2), $sformatf("run %0d: flag %0b", run, q[0]));
      check(u_dev.long_update == stim[LONG_W-1:0], $sformatf("run %0d: device update register", run));
      check(u_dev.ir == 4'h2, "device instruction");
      check(u_dev.state == TAP_RUN_TEST_IDLE, "device state after the program");
      check(u_dev.rti_clocks - rti0 == 11, $sformatf("%0d TCKs in Run-Test/Idle",
                                                     u_dev.rti_clocks - rti0));
      check(trst_low_cycles == 2 * div, $sformatf("TRST low for %0d cycles", trst_low_cycles));
      expect_capture(3 * run, LONG_W, capture);
      expect_reg(PROC_CAP_WPTR, 3 * (run + 1), "CAP_WPTR");
    end
    rd(preg(PROC_XCFG), q);
    check(q[8:0] == div, "XCFG divider read-back");
    check(q[24:16] == ((sample == 0) ? div - 1 : sample), "XCFG sample read-back");
    check(!xtck, "TCK low when idle");
  endtask

  // ===========================================================================
  // ext_early: a sample cycle too early for the board delay reads the
  // previous bit, and the default one does not
  // ===========================================================================
  task automatic t_ext_early();
    logic [CHAIN_MAX-1:0] stim;
    logic [CHAIN_MAX-1:0] capture;
    logic [31:0]          q;
    u_dev.tdo_delay = 5;
    tck_div_expect  = 8;
    tck_check_en    = 1'b1;
    // Alternating bits, so the previous bit always differs
    capture = '0;
    for (int i = 0; i < LONG_W; i++) capture[i] = i[0];
    u_dev.long_capture = capture[LONG_W-1:0];
    stim = rnd_bits(LONG_W);

    build_ext(8, 3, stim, capture, bits_mask(LONG_W));
    reset_flags();
    run_prog(0, 10000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0500);
    rd(preg(PROC_FLAGS), q);
    check(q[0], "sample cycle 3 with a 5-cycle board delay should miscompare");

    build_ext(8, 7, stim, capture, bits_mask(LONG_W));
    reset_flags();
    run_prog(0, 10000);
    rd(preg(PROC_FLAGS), q);
    check(!q[0], "sample cycle 7 with a 5-cycle board delay should compare");
    expect_capture(3, LONG_W, capture);
  endtask

  // ===========================================================================
  // ext_ops: XCFG register and clamping, XTRST of 0, long XTMS, RUNCLK of 0
  // ===========================================================================
  task automatic t_ext_ops();
    logic [31:0] q;
    int unsigned r0;
    int unsigned div_in[$];
    int unsigned div_out[$];
    div_in  = '{0, 7, 9, 100, 257, 511, 256, 8};
    div_out = '{8, 8, 8, 100, 256, 256, 256, 8};
    foreach (div_in[i]) begin
      wr(preg(PROC_XCFG), div_in[i]);
      rd(preg(PROC_XCFG), q);
      check(q[8:0] == div_out[i], $sformatf("XCFG %0d reads divider %0d", div_in[i], q[8:0]));
      check(q[24:16] == div_out[i] - 1, "default sample cycle");
    end
    wr(preg(PROC_XCFG), 32'h0005_0010);
    expect_reg(PROC_XCFG, 32'h0005_0010, "XCFG sample 5");
    wr(preg(PROC_XCFG), 32'h0010_0010);
    expect_reg(PROC_XCFG, 32'h000F_0010, "XCFG sample at the divider");

    tck_div_expect = 16;
    tck_check_en   = 1'b1;
    prog.delete();
    emit(a_xtrst(0));                // 0
    emit(a_synco(4'h1, 4'h1));       // 1 marker
    emit(a_xtms(32));                // 2
    emit(32'hFFFF_FFFF);             // 3
    emit(a_ldi(1, 0));               // 3
    emit(a_runclk(1, TARGET_EXT));   // 4
    emit(a_xtms(1));                 // 5 to Run-Test/Idle
    emit(32'h0);
    emit(a_ldi(1, 5));
    emit(a_runclk(1, TARGET_EXT));
    li32(2, 32'h0000_0107);
    emit(a_xcfg(2));                 // odd divider by instruction
    emit(a_halt(16'h0501));
    r0 = u_dev.rti_clocks;
    tck_rises = 0;
    tck_rise_log.delete();
    sync_change_cyc.delete();
    run_prog(0, 5000);
    // First period starts 7 cycles after the XTMS execute, which is 2 cycles
    // after the marker is first seen; TCK rises D/2 cycles into the period
    check(tck_rise_log.size() == 38, "TCK rise count");
    check(sync_change_cyc.size() == 1, "marker");
    if (tck_rise_log.size() == 38 && sync_change_cyc.size() == 1) begin
      check(tck_rise_log[0] - sync_change_cyc[0] == 2 + 7 + 8,
            $sformatf("first XTMS rise %0d cycles after the marker",
                      tck_rise_log[0] - sync_change_cyc[0]));
      for (int i = 1; i < 32; i++) begin
        check(tck_rise_log[i] - tck_rise_log[i-1] == 16, "XTMS periods without gaps");
      end
      for (int i = 34; i < 38; i++) begin
        check(tck_rise_log[i] - tck_rise_log[i-1] == 16, "RUNCLK periods without gaps");
      end
    end
    expect_status(PROC_HALTED, PERR_NONE, 16'h0501);
    check(trst_low_cycles == 16, $sformatf("XTRST 0 held TRST for %0d cycles", trst_low_cycles));
    check(tck_rises == 32 + 1 + 5, $sformatf("%0d TCK rising edges", tck_rises));
    check(u_dev.rti_clocks - r0 == 5, "RUNCLK 5 in Run-Test/Idle");
    check(!xtck && !xtms && !xtdi && xtrst_n, "idle pins after RUNCLK");
    expect_reg(PROC_XCFG, 32'h00FF_0100, "XCFG after instruction");
  endtask

  // ===========================================================================
  // ext_default: the external master's reset configuration, no XCFG
  // ===========================================================================
  task automatic t_ext_default();
    tck_div_expect = XTCK_DIV_MIN;
    tck_check_en   = 1'b1;
    tck_rises      = 0;
    prog.delete();
    emit(a_xtms(8));
    emit(32'h0000_00FF);
    emit(a_halt(16'h0601));
    run_prog(0, 2000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0601);
    check(tck_rises == 8, $sformatf("%0d TCK rising edges at the reset divider", tck_rises));
    expect_reg(PROC_XCFG, 32'h0007_0008, "XCFG reset value");
    tck_check_en = 1'b0;
  endtask

  // ===========================================================================
  // chain: shift-compare, capture and RUNCLK on chain ports
  // ===========================================================================
  task automatic chain_case(input int unsigned port, input int unsigned len, input int flip_mode);
    logic [CHAIN_MAX-1:0] init;
    logic [CHAIN_MAX-1:0] stim;
    logic [CHAIN_MAX-1:0] mask;
    logic [CHAIN_MAX-1:0] exp_bits;
    logic [CHAIN_MAX-1:0] exp2;
    logic [31:0]          q;
    int unsigned          wptr;
    int unsigned          flip;
    int unsigned          caps0;
    init = rnd_bits(len);
    stim = rnd_bits(len);
    mask = rnd_bits(len);
    mask[0] = 1'b1;
    exp_bits = init;
    if (flip_mode != 0) begin
      do flip = $urandom_range(len - 1, 0); while (mask[flip] != (flip_mode == 2));
      exp_bits[flip] = ~exp_bits[flip];
    end
    exp2 = ~stim & bits_mask(len);
    case (port)
      0: begin g_chain[0].u_chain.len = len; g_chain[0].u_chain.flops = init; end
      1: begin g_chain[1].u_chain.len = len; g_chain[1].u_chain.flops = init; end
      2: begin g_chain[2].u_chain.len = len; g_chain[2].u_chain.flops = init; end
      default: begin g_chain[3].u_chain.len = len; g_chain[3].u_chain.flops = init; end
    endcase
    rd(preg(PROC_CAP_WPTR), q);
    wptr = q;
    prog.delete();
    emit(a_fsel(0));
    emit(a_ldi(1, len));
    emit(a_ldi(2, 3));
    emit(a_shift(1, TARGET_CHAIN0 + port, 1'b1, 1'b1, 1'b0));
    emit_shift_data(len, stim, exp_bits, mask, 1'b1);
    emit(a_runclk(2, TARGET_CHAIN0 + port));
    emit(a_fsel(9));
    emit(a_shift(1, TARGET_CHAIN0 + port, 1'b1, 1'b0, 1'b0));
    emit_shift_data(len, rnd_bits(len), exp2, bits_mask(len), 1'b1);
    emit(a_halt(16'h0600));
    reset_flags();
    caps0 = chain_cap_cycles[port];
    chain_runs[port].delete();
    run_prog(0, 20 * len + 1000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0600);
    rd(preg(PROC_FLAGS), q);
    check(q[0] == (flip_mode == 2), $sformatf("port %0d len %0d: compare flag %0b", port, len, q[0]));
    check(q[9] == 1'b0, "second compare after RUNCLK");
    check(chain_cap_cycles[port] - caps0 == 3, "three capture cycles");
    check(chain_runs[port].size() == 2, $sformatf("%0d shift bursts", chain_runs[port].size()));
    foreach (chain_runs[port][i]) begin
      check(chain_runs[port][i] == len, $sformatf("burst of %0d shift cycles, expected %0d",
                                                 chain_runs[port][i], len));
    end
    expect_capture(wptr, len, init);
    expect_reg(PROC_CAP_WPTR, (wptr + (len + 31) / 32) % 256, "CAP_WPTR");
  endtask

  task automatic t_chain();
    chain_case(2, 100, 0);
    chain_case(2, 100, 1);
    chain_case(2, 100, 2);
    chain_case(0, 1, 0);
    chain_case(0, 1, 2);
    chain_case(3, 32, 0);
    chain_case(1, 33, 2);
    chain_case(1, 64, 0);
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      check(chain_runs[p].size() <= 2, "a port shifted that was not addressed");
    end
  endtask

  // ===========================================================================
  // chain_rate: one bit per cycle on a 1000-bit chain, with compare
  // ===========================================================================
  task automatic t_chain_rate();
    logic [CHAIN_MAX-1:0] init;
    logic [31:0]          q;
    longint               first_ce;
    longint               marks[$];
    init = rnd_bits(1000);
    g_chain[1].u_chain.len   = 1000;
    g_chain[1].u_chain.flops = init;
    prog.delete();
    wr(preg(PROC_GPR0 + 8'd4), 1000);
    wr(preg(PROC_GPR0 + 8'd8), 50);
    emit(a_synco(4'h1, 4'h1));
    emit(a_shift(1, TARGET_CHAIN1, 1'b1, 1'b1, 1'b0));
    emit_shift_data(1000, rnd_bits(1000), init, bits_mask(1000), 1'b1);
    emit(a_synco(4'h1, 4'h0));
    emit(a_shift(1, TARGET_CHAIN1, 1'b0, 1'b0, 1'b0));
    emit_shift_data(1000, rnd_bits(1000), '0, '0, 1'b0);
    emit(a_synco(4'h1, 4'h1));
    emit(a_runclk(2, TARGET_CHAIN1));
    emit(a_synco(4'h1, 4'h0));
    emit(a_halt(16'h0601));
    load_prog(0);
    sync_change_cyc.delete();
    chain_runs[1].delete();
    first_ce = -1;
    start(0);
    fork
      begin
        while (!chain_ce[1]) @(posedge clk);
        first_ce = cyc;
      end
    join_none
    wait_stop(5000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0601);
    rd(preg(PROC_FLAGS), q);
    check(q == 0, "1000-bit compare flag");
    check(chain_runs[1].size() == 2 && chain_runs[1][0] == 1000 && chain_runs[1][1] == 1000,
          "1000 shift cycles without a gap");
    check(chain_cap_cycles[1] == 50, "50 capture cycles");
    marks = sync_change_cyc;
    check(marks.size() == 4, "four markers");
    if (marks.size() == 4) begin
      // A marker is first visible in the cycle after its SYNCO executes, which is
      // the fetch cycle of the next instruction; marker gaps are instruction
      // time plus the 3 cycles of the SYNCO
      $display("INFO chain_rate: first shift cycle %0d cycles after execute",
               first_ce - marks[0] - 2);
      $display("INFO chain_rate: SHIFT 1000 bits with compare %0d cycles, without %0d, RUNCLK 50 %0d",
               marks[1] - marks[0] - 3, marks[2] - marks[1] - 3, marks[3] - marks[2] - 3);
      check(first_ce - marks[0] - 2 == 9, "first shift cycle 9 cycles after execute");
      check(marks[1] - marks[0] - 3 == 1000 + 14, "SHIFT with compare takes n + 14 cycles");
      check(marks[2] - marks[1] - 3 == 1000 + 12, "SHIFT without compare takes n + 12 cycles");
      check(marks[3] - marks[2] - 3 == 50 + 5, "RUNCLK takes N + 5 cycles");
    end
    expect_capture(0, 1000, init);
  endtask

  // ===========================================================================
  // net: ENQ and SEND handshakes with random ready
  // ===========================================================================
  task automatic t_net();
    logic [31:0] payload[$];
    ready_pct = 40;
    prog.delete();
    li32(1, 32'h89AB_CDEF);
    emit(a_ldi(2, 16'h0012));
    li32(3, 32'h0005_4321);
    emit(a_enq(1, 2, 3, 16'hA5C3));
    emit(a_ldi(4, 5));
    li32(5, 32'hF0F0_0001);
    emit(a_send(4, 5, 16'h3C21));
    for (int i = 0; i < 5; i++) begin
      payload.push_back(rnd32());
      emit(payload[$]);
    end
    emit(a_ldi(6, 0));
    emit(a_send(6, 5, 16'h1111));
    emit(a_ldi(4, 40));
    emit(a_send(4, 5, 16'h2222));
    for (int i = 0; i < 40; i++) begin
      payload.push_back(rnd32());
      emit(payload[$]);
    end
    emit(a_enq(2, 1, 4, 16'h0001));
    emit(a_halt(16'h0700));
    run_prog(0, 5000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0700);
    check(desc_log.size() == 2, $sformatf("%0d descriptors", desc_log.size()));
    if (desc_log.size() == 2) begin
      check(desc_log[0].addr == 40'h12_89AB_CDEF, "descriptor address");
      check(desc_log[0].length == 20'h54321, "descriptor length");
      check(desc_log[0].spec == 16'hA5C3, "descriptor spec");
      check(desc_log[1].addr == 40'hEF_0000_0012 && desc_log[1].length == 40, "second descriptor");
    end
    check(req_log.size() == 3, $sformatf("%0d inline requests", req_log.size()));
    if (req_log.size() == 3) begin
      check(req_log[0].spec == 16'h3C21 && req_log[0].length == 5 &&
            req_log[0].mask == 32'hF0F0_0001, "first request");
      check(req_log[1].spec == 16'h1111 && req_log[1].length == 0, "empty request");
      check(req_log[2].spec == 16'h2222 && req_log[2].length == 40, "third request");
    end
    check(data_log.size() == 45, $sformatf("%0d payload words", data_log.size()));
    foreach (data_log[i]) begin
      check(data_log[i] == payload[i], $sformatf("payload word %0d", i));
      check(last_log[i] == ((i == 4) || (i == 44)), $sformatf("last flag on word %0d", i));
    end
  endtask

  // ===========================================================================
  // nsync: tag, READ request, answers, fail and timeout
  // ===========================================================================
  task automatic t_nsync();
    logic [31:0] q;
    ready_pct = 60;
    prog.delete();
    li32(1, 32'h0000_0F00);          // 0,1
    emit(a_ldi(2, 500));             // 2
    emit(a_ldi(3, 30));              // 3
    emit(a_fsel(1));                 // 4
    emit(a_nsync(1, 2));             // 5 all answer
    emit(a_jfs(1, 40));              // 6
    emit(a_fsel(2));                 // 7
    emit(a_nsync(1, 2));             // 8 one fails
    emit(a_jfc(2, 40));              // 9
    emit(a_fsel(3));                 // 10
    emit(a_nsync(1, 3));             // 11 one missing
    emit(a_jfc(3, 40));              // 12
    emit(a_ldi(4, 0));               // 13
    emit(a_fsel(4));                 // 14
    emit(a_nsync(4, 3));             // 15 empty mask
    emit(a_jfs(4, 40));              // 16
    emit(a_halt(16'h0800));          // 17
    org(40);
    emit(a_halt(16'hBAD0));
    load_prog(0);
    fork
      forever begin
        @(posedge clk);
        if (sync_tag_load) begin
          case (sync_tag)
            1: begin ans_respond_mask = 32'h0F00; ans_fail_mask = 0; end
            2: begin ans_respond_mask = 32'h0F00; ans_fail_mask = 32'h0100; end
            3: begin ans_respond_mask = 32'h0700; ans_fail_mask = 0; end
            default: begin ans_respond_mask = 0; ans_fail_mask = 0; end
          endcase
        end
      end
    join_none
    start(0);
    wait_stop(5000);
    disable fork;
    expect_status(PROC_HALTED, PERR_NONE, 16'h0800);
    expect_reg(PROC_FLAGS, 32'h000C, "FLAGS");
    expect_reg(PROC_SYNC_TAG, 4, "SYNC_TAG");
    check(tag_loads == 4, $sformatf("%0d tag loads", tag_loads));
    check(req_log.size() == 4 && data_log.size() == 4, "four READ packets");
    foreach (req_log[i]) begin
      check(req_log[i].spec.dest_mode == DEST_MASK, "dest_mode");
      check(req_log[i].spec.ptype_sel == PSEL_READ, "ptype_sel");
      check(req_log[i].spec.dest_id == 0 && !req_log[i].spec.kind_s && !req_log[i].spec.kind_e &&
            !req_log[i].spec.kind_m && !req_log[i].spec.capture && req_log[i].spec.flags == 0,
            "other spec fields zero");
      check(req_log[i].length == 1, "length 1");
      check(req_log[i].mask == ((i == 3) ? 32'h0 : 32'h0F00), "mask");
      check(data_log[i] == i + 1, $sformatf("tag payload %0d", data_log[i]));
      check(last_log[i], "tag word is last");
    end
  endtask

  // ===========================================================================
  // abort: CTRL ABORT in a wait, ENQ, SEND and an external shift; fetch error
  // ===========================================================================
  task automatic t_abort();
    logic [31:0] q;
    logic [CHAIN_MAX-1:0] bits;
    bit e;
    prog.delete();
    emit(a_waiti(100000));           // 0
    org(10);
    emit(a_ldi(1, 7));               // 10
    emit(a_enq(1, 1, 1, 16'h0001));  // 11
    emit(a_halt(16'hBAD0));
    org(20);
    emit(a_ldi(1, 10));              // 20
    emit(a_send(1, 1, 16'h0002));    // 21
    for (int i = 0; i < 10; i++) emit(32'h100 + i);
    emit(a_halt(16'hBAD1));
    org(40);
    li32(0, 16);                     // 40
    emit(a_xcfg(0));
    emit(a_ldi(1, 200));
    emit(a_shift(1, TARGET_EXT, 1'b0, 1'b1, 1'b0));  // 44
    bits = rnd_bits(200);
    emit_shift_data(200, bits, '0, '0, 1'b0);
    emit(a_halt(16'hBAD2));
    load_prog(0);

    // Wait
    start(0);
    repeat (50) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    wait_stop(100);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 0, "ERR_PC");
    check(irq_error_count == 1, "abort error event");

    // Fetch error
    start(0);
    repeat (30) @(posedge clk);
    fetch_error <= 1'b1;
    wait_stop(100);
    fetch_error <= 1'b0;
    expect_status(PROC_ERROR, PERR_FETCH, 0);

    // ENQ withdrawn
    ready_pct = 0;
    @(posedge clk);
    start(10);
    while (!desc_valid) @(posedge clk);
    repeat (20) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    repeat (3) @(posedge clk);
    check(!desc_valid, "descriptor not withdrawn");
    wait_stop(100);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 11, "ERR_PC");
    check(desc_log.size() == 0, "withdrawn descriptor was taken");

    // SEND completes its packet
    ready_pct = 10;
    start(20);
    while (!inl_req_valid) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    wait_stop(10000);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 21, "ERR_PC");
    check(req_log.size() == 1 && data_log.size() == 10 && last_log[9], "aborted SEND completed its packet");
    ready_pct = 100;

    // External shift ends at a period boundary
    tck_div_expect = 16;
    tck_check_en   = 1'b1;
    wr(preg(PROC_CAP_WPTR), 0);
    start(40);
    repeat (16 * 70) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    wait_stop(100);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 44, "ERR_PC");
    rd(preg(PROC_CAP_WPTR), q);
    check(q == 2, $sformatf("CAP_WPTR %0d after 70 bits", q));
    check(!xtck, "TCK low after abort");

    // START with ABORT, ABORT while stopped
    wr_expect_err(MASTER_APB, preg(PROC_CTRL), 3);
    bus_access(MASTER_APB, 1'b1, preg(PROC_CTRL), 32'h0005_0002, q, e);
    check(!e, "ABORT while stopped");
    expect_reg(PROC_CTRL, 32'h0005_0000, "CTRL START_PC");
    expect_status(PROC_ERROR, PERR_ABORT, 0);
  endtask

  // ===========================================================================
  // lock: abort of a chain shift and of SEND, start refused
  // ===========================================================================
  task automatic t_lock();
    logic [31:0] q;
    g_chain[0].u_chain.len = 1000;
    prog.delete();
    emit(a_ldi(1, 1000));            // 0
    emit(a_shift(1, TARGET_CHAIN0, 1'b0, 1'b0, 1'b0));  // 1
    emit_shift_data(1000, rnd_bits(1000), '0, '0, 1'b0);
    emit(a_halt(16'hBAD0));
    org(100);
    emit(a_ldi(1, 3));               // 100
    emit(a_send(1, 1, 16'h0003));    // 101
    emit(32'h1);
    emit(32'h2);
    emit(32'h3);
    emit(a_halt(16'hBAD1));
    org(120);
    emit(a_halt(16'h0900));
    load_prog(0);

    start(0);
    while (!chain_ce[0]) @(posedge clk);
    repeat (100) @(posedge clk);
    lock <= 1'b1;
    repeat (3) @(posedge clk);
    check(chain_ce == '0 && chain_se == '0, "chain enables low after lock");
    wait_stop(50);
    expect_status(PROC_ERROR, PERR_LOCK, 0);
    expect_reg(PROC_ERR_PC, 1, "ERR_PC");
    wr_expect_err(MASTER_APB, preg(PROC_CTRL), (120 << 16) | 1);
    expect_status(PROC_ERROR, PERR_LOCK, 0);
    lock <= 1'b0;

    ready_pct = 0;
    @(posedge clk);
    start(100);
    while (!inl_req_valid) @(posedge clk);
    repeat (5) @(posedge clk);
    lock <= 1'b1;
    repeat (2) @(posedge clk);
    check(!inl_req_valid && !inl_valid, "inline request withdrawn under lock");
    wait_stop(50);
    expect_status(PROC_ERROR, PERR_LOCK, 0);
    lock <= 1'b0;
    ready_pct = 100;

    start(120);
    wait_stop(50);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0900);
  endtask

  // ===========================================================================
  // regs: map, access rules, per-master windows, busy errors
  // ===========================================================================
  task automatic t_regs();
    logic [31:0] q;
    logic [7:0]  ro_offsets[$];
    bit e;
    // Unmapped and read-only
    rd_expect_err(MASTER_APB, preg(8'h3C));
    rd_expect_err(MASTER_APB, preg(8'h60));
    rd_expect_err(MASTER_TAP, preg(8'hFC));
    rd_expect_err(MASTER_APB, preg(8'h42));
    ro_offsets = '{PROC_STATUS, PROC_ERR_PC, PROC_PC, PROC_DEPTH, PROC_CAP_DATA, PROC_SYNC_TAG,
                   PROC_SYNC};
    foreach (ro_offsets[i]) wr_expect_err(MASTER_APB, preg(ro_offsets[i]), 1);
    expect_reg(PROC_STATUS, 0, "STATUS after reset");
    expect_reg(PROC_XCFG, 32'h0007_0008, "XCFG after reset");

    // Per-master program window
    wr(preg(PROC_PROG_ADDR), 16);
    bus_access(MASTER_TAP, 1'b1, preg(PROC_PROG_ADDR), 32, q, e);
    wr(preg(PROC_PROG_DATA), 32'hA0A0_0010);
    bus_access(MASTER_TAP, 1'b1, preg(PROC_PROG_DATA), 32'hB0B0_0020, q, e);
    wr(preg(PROC_PROG_DATA), 32'hA0A0_0011);
    bus_access(MASTER_PROC, 1'b1, preg(PROC_PROG_ADDR), 16, q, e);
    bus_access(MASTER_PROC, 1'b0, preg(PROC_PROG_DATA), 0, q, e);
    check(!e && q == 32'hA0A0_0010, "PROC master reads word 16");
    bus_access(MASTER_PROC, 1'b0, preg(PROC_PROG_DATA), 0, q, e);
    check(q == 32'hA0A0_0011, "PROC master reads word 17");
    bus_access(MASTER_TAP, 1'b0, preg(PROC_PROG_ADDR), 0, q, e);
    check(q == 33, "TAP window address advanced once");
    expect_reg(PROC_PROG_ADDR, 18, "APB window address");
    bus_access(MASTER_TAP, 1'b1, preg(PROC_PROG_ADDR), 32, q, e);
    bus_access(MASTER_TAP, 1'b0, preg(PROC_PROG_DATA), 0, q, e);
    check(q == 32'hB0B0_0020, "TAP master reads word 32");
    bus_access(3, 1'b0, preg(PROC_PROG_DATA), 0, q, e);
    check(e, "master 3 on the window");
    wr(preg(PROC_PROG_ADDR), 8191);
    wr(preg(PROC_PROG_DATA), 32'h0400_0000);
    expect_reg(PROC_PROG_ADDR, 0, "window wraps at 8192");

    // Busy rules while running
    prog.delete();
    emit(a_waiti(3000));
    emit(a_halt(16'h0A00));
    load_prog(0);
    start(0);
    repeat (5) @(posedge clk);
    wr_expect_err(MASTER_APB, preg(PROC_FLAGS), 1);
    wr_expect_err(MASTER_APB, preg(PROC_FSEL), 1);
    wr_expect_err(MASTER_APB, preg(PROC_GPR0 + 8'd12), 1);
    wr_expect_err(MASTER_APB, preg(PROC_XCFG), 16);
    wr_expect_err(MASTER_APB, preg(PROC_CAP_WPTR), 1);
    wr_expect_err(MASTER_APB, preg(PROC_PROG_DATA), 1);
    wr_expect_err(MASTER_APB, preg(PROC_CTRL), 1);
    rd_expect_err(MASTER_APB, preg(PROC_PROG_DATA));
    expect_reg(PROC_PROG_ADDR, 2, "window address not moved by refused accesses");
    expect_reg(PROC_STATUS, PROC_RUNNING, "STATUS running");
    expect_reg(PROC_PC, 0, "PC while waiting");
    expect_reg(PROC_FLAGS, 0, "FLAGS unchanged");
    expect_reg(PROC_XCFG, 32'h0007_0008, "XCFG unchanged");
    wr(preg(PROC_CAP_ADDR), 5);
    rd(preg(PROC_CAP_DATA), q);
    expect_reg(PROC_CAP_ADDR, 6, "CAP window while running");
    wait_stop(4000);
    expect_status(PROC_HALTED, PERR_NONE, 16'h0A00);

    // Stopped writes
    wr(preg(PROC_FSEL), 32'hFFFF_FFF7);
    expect_reg(PROC_FSEL, 7, "FSEL");
    wr(preg(PROC_CAP_WPTR), 32'h0000_01FE);
    expect_reg(PROC_CAP_WPTR, 32'hFE, "CAP_WPTR");
    wr(preg(PROC_GPR0 + 8'd20), 32'h1234_5678);
    expect_gpr(5, 32'h1234_5678);
    sync_in <= 4'b1010;
    repeat (4) @(posedge clk);
    expect_reg(PROC_SYNC, 32'hA0, "SYNC inputs");
    bus_access(MASTER_APB, 1'b1, preg(PROC_CAP_ADDR), 300, q, e);
    expect_reg(PROC_CAP_ADDR, 300 % 256, "CAP_ADDR width");
  endtask

  // ===========================================================================
  // reset: functional reset mid-run, access in the first cycle after it
  // ===========================================================================
  task automatic t_reset();
    logic [31:0] q;
    bit e;
    prog.delete();
    emit(a_synco(4'hF, 4'h5));
    emit(a_ldi(1, 16'h0400));
    emit(a_xtms(3));
    emit(32'b010);
    emit(a_shift(1, TARGET_EXT, 1'b0, 1'b0, 1'b0));
    for (int i = 0; i < 32; i++) emit(rnd32());
    emit(a_halt(16'hBAD0));
    load_prog(0);
    wr(preg(PROC_FLAGS), 32'h5A5A);
    start(0);
    repeat (200) @(posedge clk);
    check(running, "running before reset");
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    check(!running && !xtck && xtms && xtdi && xtrst_n && sync_out == 0 && chain_ce == 0,
          "pins at reset values from the first edge of reset");
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    bus_access(MASTER_APB, 1'b0, preg(PROC_STATUS), 0, q, e);
    check(!e && q == 0, "STATUS read in the first cycle after reset");
    expect_reg(PROC_FLAGS, 0, "FLAGS reset");
    expect_reg(PROC_XCFG, 32'h0007_0008, "XCFG reset");
    wr(preg(PROC_PROG_ADDR), 0);
    rd(preg(PROC_PROG_DATA), q);
    check(q == prog[0], "program kept across reset");
    check(irq_error_count == 0 && irq_halt_count == 0, "no event from reset");
    start(0);
    repeat (100) @(posedge clk);
    check(running, "runs after reset");
  endtask

  // ===========================================================================
  // random_flow: random register, flag, loop and call programs against an
  // instruction-level reference model, with exact cycle counts
  // ===========================================================================
  typedef struct {
    logic [31:0] gpr[8];
    logic [15:0] flags;
    logic [3:0]  fsel;
    int unsigned halt_code;
    int unsigned executed;
    bit          ok;
  } ref_state_t;

  // Executes from pc until HALT; counts instructions executed after the
  // first SYNCO up to and including the second
  function automatic void ref_run(input word_t p[$], input int unsigned pc0,
                                  inout ref_state_t st);
    int unsigned pc;
    int unsigned lstart[$];
    int unsigned lcount[$];
    int unsigned cstack[$];
    int unsigned markers;
    int unsigned steps;
    word_t       w;
    logic [31:0] a;
    logic [31:0] b;
    pc      = pc0;
    markers = 0;
    steps   = 0;
    st.ok   = 1'b0;
    st.executed = 0;
    while (steps < 100000) begin
      w = p[pc];
      a = st.gpr[w[25:23]];
      b = st.gpr[w[22:20]];
      steps++;
      if (markers == 1) st.executed++;
      case (opcode_e'(w[31:26]))
        OP_HALT: begin st.halt_code = w[15:0]; st.ok = 1'b1; return; end
        OP_NOP:  pc++;
        OP_JMP:  pc = w[12:0];
        OP_CALL: begin cstack.push_back(pc + 1); pc = w[12:0]; end
        OP_RET:  pc = cstack.pop_back();
        OP_JFS:  pc = st.flags[w[19:16]] ? w[12:0] : pc + 1;
        OP_JFC:  pc = !st.flags[w[19:16]] ? w[12:0] : pc + 1;
        OP_LOOPI, OP_LOOPR: begin
          lstart.push_back(pc + 1);
          lcount.push_back((opcode_e'(w[31:26]) == OP_LOOPI) ? int'(w[19:0]) : int'(a));
          if (lcount[$] == 0) lcount[$] = 1;
          pc++;
        end
        OP_ENDL: begin
          if (lcount[$] > 1) begin
            lcount[$] = lcount[$] - 1;
            pc = lstart[$];
          end else begin
            void'(lcount.pop_back());
            void'(lstart.pop_back());
            pc++;
          end
        end
        OP_FSEL: begin st.fsel = w[3:0]; pc++; end
        OP_FSET: begin st.flags |= w[15:0]; pc++; end
        OP_FCLR: begin st.flags &= ~w[15:0]; pc++; end
        OP_LDI:  begin st.gpr[w[25:23]] = {16'h0, w[15:0]}; pc++; end
        OP_LUI:  begin st.gpr[w[25:23]] = {w[15:0], a[15:0]}; pc++; end
        OP_ADDI: begin st.gpr[w[25:23]] = a + {{16{w[15]}}, w[15:0]}; pc++; end
        OP_MOV:  begin st.gpr[w[25:23]] = b; pc++; end
        OP_JRZ:  pc = (a == 0) ? w[12:0] : pc + 1;
        OP_JRNZ: pc = (a != 0) ? w[12:0] : pc + 1;
        OP_SYNCO: begin markers++; pc++; end
        default: return;
      endcase
    end
  endfunction

  // One random straight-line operation, or a conditional skip over the next
  function automatic void emit_random_op();
    int unsigned r;
    int unsigned k;
    r = $urandom_range(9, 0);
    k = $urandom_range(7, 0);
    case (r)
      0: emit(a_ldi(k, $urandom_range(16'hFFFF, 0)));
      1: emit(a_lui(k, $urandom_range(16'hFFFF, 0)));
      2: emit(a_addi(k, $urandom_range(16'hFFFF, 0)));
      3: emit(a_mov(k, $urandom_range(7, 0)));
      4: emit(a_fset(1 << $urandom_range(15, 0)));
      5: emit(a_fclr($urandom_range(16'hFFFF, 0)));
      6: emit(a_fsel($urandom_range(15, 0)));
      7: begin
        emit(($urandom_range(1, 0) == 1) ? a_jrz(k, here() + 2) : a_jrnz(k, here() + 2));
        emit(a_addi(k, 1));
      end
      8: begin
        emit(($urandom_range(1, 0) == 1) ? a_jfs($urandom_range(15, 0), here() + 2) :
                                           a_jfc($urandom_range(15, 0), here() + 2));
        emit(a_fset(1 << $urandom_range(15, 0)));
      end
      default: emit(a_nop());
    endcase
  endfunction

  task automatic t_random_flow();
    ref_state_t  st;
    int unsigned body;
    for (int iter = 0; iter < 20; iter++) begin
      // Main program
      prog.delete();
      emit(a_synco(4'h1, 4'h1));
      repeat ($urandom_range(12, 4)) begin
        case ($urandom_range(5, 0))
          0: begin
            emit(a_loopi($urandom_range(3, 0)));
            body = $urandom_range(4, 1);
            repeat (body) emit_random_op();
            if ($urandom_range(1, 0) == 1) begin
              emit(a_loopi($urandom_range(2, 1)));
              repeat ($urandom_range(3, 1)) emit_random_op();
              emit(a_endl());
            end
            emit(a_endl());
          end
          1: emit(a_call(1000 + 16 * $urandom_range(2, 0)));
          default: emit_random_op();
        endcase
      end
      emit(a_synco(4'h1, 4'h0));
      emit(a_halt($urandom_range(16'hFFFF, 0)));
      // Subroutines at fixed addresses
      org(1000);
      for (int s = 0; s < 3; s++) begin
        org(1000 + 16 * s);
        repeat ($urandom_range(4, 1)) emit_random_op();
        emit(a_ret());
      end

      // Random starting state, loaded while stopped
      for (int r = 0; r < 8; r++) begin
        st.gpr[r] = ($urandom_range(3, 0) == 0) ? 32'h0 : rnd32();
        wr(preg(PROC_GPR0 + 8'(4 * r)), st.gpr[r]);
      end
      st.flags = $urandom_range(16'hFFFF, 0);
      st.fsel  = $urandom_range(15, 0);
      wr(preg(PROC_FLAGS), st.flags);
      wr(preg(PROC_FSEL), st.fsel);
      ref_run(prog, 0, st);
      check(st.ok, "reference model did not halt");

      sync_change_cyc.delete();
      run_prog(0, 20000);
      expect_status(PROC_HALTED, PERR_NONE, st.halt_code);
      for (int r = 0; r < 8; r++) expect_gpr(r, st.gpr[r]);
      expect_reg(PROC_FLAGS, st.flags, "FLAGS");
      expect_reg(PROC_FSEL, st.fsel, "FSEL");
      expect_reg(PROC_DEPTH, 0, "DEPTH");
      check(sync_change_cyc.size() == 2, "two markers");
      if (sync_change_cyc.size() == 2) begin
        check(sync_change_cyc[1] - sync_change_cyc[0] == 3 * st.executed,
              $sformatf("program %0d: %0d cycles for %0d instructions", iter,
                        sync_change_cyc[1] - sync_change_cyc[0], st.executed));
      end
    end
  endtask

  // ===========================================================================
  // abort_more: aborts in SYNCW, RWAIT, XTRST and NSYNC, fetch error in SEND
  // ===========================================================================
  task automatic t_abort_more();
    logic [31:0] q;
    int unsigned n;
    prog.delete();
    emit(a_ldi(1, 16'hFFFF));        // 0
    emit(a_fsel(5));                 // 1
    emit(a_syncw(0, 1, 1));          // 2
    emit(a_halt(16'hBAD0));
    org(10);
    emit(a_ldi(4, 16'h0100));        // 10
    emit(a_ldi(6, 16'hFFFF));        // 11
    emit(a_rwait(4, 4, 6, 16'h0C00)); // 12
    emit(a_halt(16'hBAD1));
    org(20);
    emit(a_xtrst(16'h1000));         // 20
    emit(a_halt(16'hBAD2));
    org(30);
    emit(a_ldi(1, 16'h0003));        // 30
    emit(a_ldi(2, 16'hFFFF));        // 31
    emit(a_nsync(1, 2));             // 32
    emit(a_halt(16'hBAD3));
    org(40);
    emit(a_ldi(1, 4));               // 40
    emit(a_send(1, 1, 16'h0005));    // 41
    for (int i = 0; i < 4; i++) emit(32'h200 + i);
    emit(a_halt(16'hBAD4));
    load_prog(0);
    reset_flags();

    // SYNCW ends without a flag
    start(0);
    repeat (40) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    wait_stop(20);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 2, "ERR_PC in SYNCW");
    expect_reg(PROC_FLAGS, 0, "no flag from an aborted SYNCW");

    // RWAIT: the transaction in progress completes
    slave_max_delay = 8;
    start(10);
    while (!bus_valid) @(posedge clk);
    n = slave_log.size();
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    wait_stop(100);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 12, "ERR_PC in RWAIT");
    check(!bus_valid, "bus request left high");
    check(slave_log.size() == n + 1, "the pending read completed and no other followed");
    expect_reg(PROC_FLAGS, 0, "no flag from an aborted RWAIT");

    // XTRST raises TRST at once
    start(20);
    while (xtrst_n) @(posedge clk);
    repeat (10) @(posedge clk);
    wr(preg(PROC_CTRL), 1 << CTRL_ABORT_BIT);
    repeat (2) @(posedge clk);
    check(xtrst_n, "TRST still low after abort");
    wait_stop(20);
    expect_status(PROC_ERROR, PERR_ABORT, 0);

    // Lock in the NSYNC answer wait
    ans_respond_mask = 0;
    start(30);
    while (!(inl_valid && inl_ready)) @(posedge clk);
    repeat (10) @(posedge clk);
    lock <= 1'b1;
    wait_stop(20);
    lock <= 1'b0;
    expect_status(PROC_ERROR, PERR_LOCK, 0);
    expect_reg(PROC_FLAGS, 0, "no flag from an aborted NSYNC");

    // Fetch error in SEND: the packet completes
    ready_pct = 20;
    data_log.delete();
    last_log.delete();
    start(40);
    while (!inl_req_valid) @(posedge clk);
    fetch_error <= 1'b1;
    wait_stop(2000);
    fetch_error <= 1'b0;
    expect_status(PROC_ERROR, PERR_FETCH, 0);
    check(data_log.size() == 4 && last_log[3], "SEND packet completed after a fetch error");
    ready_pct = 100;
    check(irq_error_count == 5, $sformatf("%0d error events", irq_error_count));
  endtask

  // ===========================================================================
  // Abort timing helpers
  // ===========================================================================
  // Raise a CTRL ABORT request in the current cycle; called at a falling edge
  task automatic abort_request_now();
    reg_valid      <= 1'b1;
    reg_req.master <= MASTER_APB;
    reg_req.write  <= 1'b1;
    reg_req.addr   <= preg(PROC_CTRL);
    reg_req.wdata  <= 1 << CTRL_ABORT_BIT;
    reg_req.wstrb  <= '1;
    @(negedge clk);
    reg_valid <= 1'b0;
    check(reg_rsp_valid && !reg_rsp.error, "CTRL ABORT not answered one cycle after it");
  endtask

  // Leave the caller at the falling edge of the first cycle that shows
  // marker o_sync[0] high, after it has been seen low
  task automatic wait_marker_rise();
    @(negedge clk);
    while (sync_out[0]) @(negedge clk);
    while (!sync_out[0]) @(negedge clk);
  endtask

  task automatic set_chain(input int unsigned port, input int unsigned len,
                           input logic [CHAIN_MAX-1:0] init);
    case (port)
      0: begin g_chain[0].u_chain.len = len; g_chain[0].u_chain.flops = init; end
      1: begin g_chain[1].u_chain.len = len; g_chain[1].u_chain.flops = init; end
      2: begin g_chain[2].u_chain.len = len; g_chain[2].u_chain.flops = init; end
      default: begin g_chain[3].u_chain.len = len; g_chain[3].u_chain.flops = init; end
    endcase
  endtask

  // ===========================================================================
  // abort_send: abort, fetch error or lock seen in the execute cycle of a SEND
  // and in the two cycles after it, with pattern fetch idle and busy
  // ===========================================================================
  task automatic t_abort_send();
    localparam int unsigned SEND_PC  = 8;
    localparam int unsigned SEND_LEN = 12;
    pkt_spec_t   spec;
    logic [31:0] payload[$];
    int unsigned n_req;
    int unsigned n_data;
    int unsigned n_desc;
    int unsigned n_err;
    int unsigned n_halt;
    int unsigned waited;
    bit          req_seen;
    proc_error_e code;

    spec           = '0;
    spec.dest_mode = DEST_BROADCAST;
    spec.ptype_sel = PSEL_SHIFT;
    prog.delete();
    emit(a_enq(1, 1, 1, 16'h0001));  // 0, run only with fetch busy
    emit(a_synco(4'h1, 4'h0));       // 1
    emit(a_waiti(20));               // 2
    emit(a_synco(4'h1, 4'h1));       // 3 marker
    emit(a_ldi(4, SEND_LEN));        // 4
    emit(a_lui(4, 0));               // 5
    emit(a_ldi(5, 0));               // 6
    emit(a_lui(5, 0));               // 7
    emit(a_send(4, 5, spec));        // 8
    for (int i = 0; i < SEND_LEN; i++) begin
      payload.push_back(rnd32());
      emit(payload[$]);
    end
    emit(a_halt(16'hBAD5));
    load_prog(0);
    wr(preg(PROC_GPR0 + 8'd4), 64);

    // Cause 0 is CTRL ABORT, 1 a fetch error and 2 a lock
    for (int busy = 0; busy < 2; busy++) begin
      for (int cause = 0; cause < 3; cause++) begin
        for (int unsigned late = 0; late < 3; late++) begin
          n_req  = req_log.size();
          n_data = data_log.size();
          n_desc = desc_log.size();
          n_err  = irq_error_count;
          n_halt = irq_halt_count;
          code   = (cause == 2) ? PERR_LOCK : ((cause == 1) ? PERR_FETCH : PERR_ABORT);
          fetch_idle = (busy == 0);
          ready_pct  = (busy != 0) ? 30 : 100;
          start((busy != 0) ? 0 : 1);

          // The marker shows from the fetch of instruction 4, so the SEND is
          // fetched 12 cycles later and executes 14 cycles later. A cause
          // raised in cycle c is seen in cycle c + 1.
          wait_marker_rise();
          repeat (13 + late) @(negedge clk);
          case (cause)
            0: abort_request_now();
            1: fetch_error <= 1'b1;
            default: lock <= 1'b1;
          endcase
          req_seen = 1'b0;
          waited   = 0;
          while (running && (waited < 2000)) begin
            @(negedge clk);
            req_seen |= inl_req_valid;
            waited++;
          end
          wait_stop(10);
          fetch_error <= 1'b0;
          lock        <= 1'b0;

          expect_status(PROC_ERROR, code, 0);
          expect_reg(PROC_ERR_PC, SEND_PC, $sformatf("ERR_PC (busy %0d cause %0d late %0d)",
                                                    busy, cause, late));
          check(irq_error_count == n_err + 1 && irq_halt_count == n_halt,
                "one error event and no halt");
          check(desc_log.size() == n_desc + busy, "descriptors taken");
          if ((late == 0) || (cause == 2)) begin
            check(req_log.size() == n_req && data_log.size() == n_data && !req_seen,
                  $sformatf("busy %0d cause %0d late %0d: SEND raised a request", busy, cause,
                            late));
          end else begin
            check(req_log.size() == n_req + 1,
                  $sformatf("busy %0d cause %0d late %0d: %0d requests, expected 1", busy, cause,
                            late, req_log.size() - n_req));
            if (req_log.size() == n_req + 1) begin
              check(req_log[n_req].spec == spec && req_log[n_req].length == SEND_LEN &&
                    req_log[n_req].mask == '0, "SEND request fields");
            end
            check(data_log.size() == n_data + SEND_LEN,
                  $sformatf("busy %0d cause %0d late %0d: %0d payload words, expected %0d",
                            busy, cause, late, data_log.size() - n_data, SEND_LEN));
            if (data_log.size() == n_data + SEND_LEN) begin
              for (int i = 0; i < SEND_LEN; i++) begin
                check(data_log[n_data + i] == payload[i] &&
                      last_log[n_data + i] == (i == SEND_LEN - 1),
                      $sformatf("payload word %0d", i));
              end
            end
          end
        end
      end
    end
    fetch_idle = 1'b1;
    ready_pct  = 100;
  endtask

  // ===========================================================================
  // abort_chunk: an abort as the last bit of a chunk shifts keeps that
  // chunk's capture word and compare, on a chain port and the external target
  // ===========================================================================
  // Chain: the abort is seen in the cycle bit 31 shifts (late 0) or the next
  task automatic chunk_abort_chain(input int unsigned port, input int unsigned late,
                                   input int unsigned miss_bit);
    logic [CHAIN_MAX-1:0] init;
    logic [CHAIN_MAX-1:0] mask;
    logic [31:0]          q;
    logic [31:0]          next_word;
    int unsigned          wptr;
    int unsigned          shifts;
    bit                   flag_exp;

    init           = rnd_bits(64);
    mask           = '0;
    mask[miss_bit] = 1'b1;
    set_chain(port, 64, init);
    prog.delete();
    emit(a_fsel(2));                 // 0
    emit(a_ldi(1, 64));              // 1
    emit(a_shift(1, TARGET_CHAIN0 + port, 1'b1, 1'b1, 1'b0));  // 2
    emit_shift_data(64, rnd_bits(64), ~init & bits_mask(64), mask, 1'b1);
    emit(a_halt(16'hBAD6));
    load_prog(0);
    reset_flags();
    rd(preg(PROC_CAP_WPTR), q);
    wptr = q;
    wr(preg(PROC_CAP_ADDR), (wptr + 1) % 256);
    rd(preg(PROC_CAP_DATA), next_word);
    chain_runs[port].delete();

    start(0);
    shifts = 0;
    while (shifts < 31 + late) begin
      @(negedge clk);
      if (chain_ce[port] && chain_se[port]) shifts++;
    end
    abort_request_now();
    wait_stop(200);

    flag_exp = (miss_bit < 32 + late);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 2, "ERR_PC");
    check(chain_runs[port].size() == 1 && chain_runs[port][0] == 32 + late,
          $sformatf("port %0d late %0d: shift cycles %p, expected %0d", port, late,
                    chain_runs[port], 32 + late));
    rd(preg(PROC_FLAGS), q);
    check(q == (flag_exp ? 32'h4 : 32'h0),
          $sformatf("port %0d late %0d miss bit %0d: FLAGS 0x%04h", port, late, miss_bit, q));
    expect_reg(PROC_CAP_WPTR, (wptr + 1) % 256,
               $sformatf("CAP_WPTR (port %0d late %0d miss bit %0d)", port, late, miss_bit));
    expect_capture(wptr, 32, init);
    rd(preg(PROC_CAP_DATA), q);
    check(q == next_word, "partial chunk wrote a capture word");
  endtask

  // External target at D = 8: the abort is seen in cycle c of TCK period 31,
  // c = 8 being cycle 0 of period 32
  task automatic chunk_abort_ext(input int unsigned c, input int unsigned miss_bit);
    logic [CHAIN_MAX-1:0] capture;
    logic [CHAIN_MAX-1:0] mask;
    logic [31:0]          q;
    int unsigned          wptr;
    int unsigned          rises;
    int unsigned          rises0;
    int unsigned          periods_exp;
    logic                 tck_seen;
    bit                   flag_exp;

    capture            = rnd_bits(LONG_W);
    u_dev.long_capture = capture[LONG_W-1:0];
    mask               = '0;
    mask[miss_bit]     = 1'b1;
    prog.delete();
    emit(a_synco(4'h1, 4'h0));                          // 0
    li32(0, 8);                                         // 1,2
    emit(a_xcfg(0));                                    // 3
    emit(a_xtrst(2));                                   // 4
    emit(a_xtms(5));                                    // 5 TLR to Shift-IR
    emit(32'b00110);
    emit(a_ldi(1, 4));
    emit(a_shift(1, TARGET_EXT, 1'b0, 1'b0, 1'b1));
    emit(32'h2);
    emit(a_xtms(4));                                    // Exit1-IR to Shift-DR
    emit(32'b0011);
    emit(a_ldi(2, 64));
    emit(a_fsel(2));
    emit(a_synco(4'h1, 4'h1));                          // marker
    emit(a_shift(2, TARGET_EXT, 1'b1, 1'b1, 1'b0));     // 15
    emit_shift_data(64, rnd_bits(64), ~capture & bits_mask(64), mask, 1'b1);
    emit(a_halt(16'hBAD7));
    load_prog(0);
    reset_flags();
    rd(preg(PROC_CAP_WPTR), q);
    wptr = q;

    // Rise k after the marker is period k of the shift, in its cycle 4.
    // Periods follow without gaps, so cycle c of period 31 is c + 4 cycles
    // after the rise of period 30.
    start(0);
    wait_marker_rise();
    rises0   = tck_rises;
    rises    = 0;
    tck_seen = xtck;
    while (rises < 31) begin
      @(negedge clk);
      if (xtck && !tck_seen) rises++;
      tck_seen = xtck;
    end
    repeat (c + 3) @(negedge clk);
    abort_request_now();
    wait_stop(100);
    rises = tck_rises - rises0;

    periods_exp = (c < 8) ? 32 : 33;
    flag_exp    = (miss_bit < periods_exp);
    expect_status(PROC_ERROR, PERR_ABORT, 0);
    expect_reg(PROC_ERR_PC, 15, "ERR_PC");
    check(rises == periods_exp, $sformatf("cycle %0d: %0d TCK periods, expected %0d", c, rises,
                                          periods_exp));
    check(!xtck, "TCK low after the abort");
    rd(preg(PROC_FLAGS), q);
    check(q == (flag_exp ? 32'h4 : 32'h0),
          $sformatf("cycle %0d miss bit %0d: FLAGS 0x%04h", c, miss_bit, q));
    expect_reg(PROC_CAP_WPTR, (wptr + 1) % 256,
               $sformatf("CAP_WPTR (cycle %0d miss bit %0d)", c, miss_bit));
    expect_capture(wptr, 32, capture);
  endtask

  task automatic t_abort_chunk();
    int unsigned port;
    port = $urandom_range(NUM_CHAIN_PORTS - 1, 0);
    for (int unsigned late = 0; late < 2; late++) begin
      chunk_abort_chain(port, late, 31);
      chunk_abort_chain(port, late, 32);
    end

    u_dev.tdo_delay = 5;
    tck_div_expect  = 8;
    tck_check_en    = 1'b1;
    for (int unsigned c = 0; c <= 8; c++) chunk_abort_ext(c, 31);
    chunk_abort_ext(7, 32);
    chunk_abort_ext(8, 32);
    tck_check_en = 1'b0;
  endtask
