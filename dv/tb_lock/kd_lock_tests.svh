// =============================================================================
// kd_lock_tests.svh : lock, second-review and reset tests of kd_tb_lock
// =============================================================================
// Included inside kd_tb_lock. One task per test, selected by +test.

  // ===========================================================================
  // Lock and boundary edge monitors
  // ===========================================================================
  longint unsigned lock_falls = 0;
  longint unsigned mode_falls = 0;
  logic            mode_q     = 1'b0;
  logic            lock_fq    = 1'b1;
  always @(negedge clk) begin
    if (por_n && lock_fq === 1'b1 && lock === 1'b0) lock_falls++;
    if (por_n && mode_q === 1'b1 && bsr_mode === 1'b0) mode_falls++;
    lock_fq = lock;
    mode_q  = bsr_mode;
  end

  longint unsigned lock_rises = 0;
  logic            lock_rq    = 1'b1;
  always @(negedge clk) begin
    if (por_n && lock_rq === 1'b0 && lock === 1'b1) lock_rises++;
    lock_rq = lock;
  end

  // ===========================================================================
  // Shared sequences
  // ===========================================================================
  localparam logic [15:0] BIST_BOOT_OK = 16'h0C00;

  function automatic logic [REG_ADDR_W-1:0] mb(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_MBIST0, off};
  endfunction

  function automatic logic [REG_ADDR_W-1:0] pr(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_PROC, off};
  endfunction

  function automatic logic [REG_ADDR_W-1:0] ic(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_ICT, off};
  endfunction

  function automatic logic [REG_ADDR_W-1:0] fu(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_FUSE, off};
  endfunction

  // March elements: W0 up; R0 W1 up; R1 W0 down; R0 up
  localparam logic [31:0] UCODE [4] = '{32'h00, 32'h64, 32'h35, 32'h20};

  task automatic march_setup(input int unsigned depth, input int unsigned nelem);
    apb_expect_wr_ok(mb(kd_mbist_pkg::MB_DEPTH), depth, "March setup");
    apb_expect_wr_ok(mb(kd_mbist_pkg::MB_NELEM), nelem, "March setup");
    for (int i = 0; i < 4; i++)
      apb_expect_wr_ok(mb(kd_mbist_pkg::MB_UCODE0 + 8'(4 * i)), UCODE[i], "March setup");
  endtask

  task automatic march_start();
    apb_expect_wr_ok(mb(kd_mbist_pkg::MB_CTRL), 32'h1, "March start");
  endtask

  task automatic march_wait(output logic [31:0] st);
    logic err;
    for (int i = 0; i < 2000; i++) begin
      apb_rd(mb(kd_mbist_pkg::MB_STATUS), st, err);
      if (!err && st[kd_mbist_pkg::ST_DONE_BIT]) return;
      repeat (50) @(posedge clk);
    end
    fail("March run never finished");
  endtask

  task automatic ict_wait(output logic [31:0] st);
    logic err;
    for (int i = 0; i < 4000; i++) begin
      apb_rd(ic(kd_ict_pkg::ICT_STATUS), st, err);
      if (!err && !st[kd_ict_pkg::ICT_ST_BUSY_BIT]) return;
      repeat (50) @(posedge clk);
    end
    fail("interconnect run never finished");
  endtask

  task automatic wait_unlock(input int unsigned max_cycles);
    for (int i = 0; i < int'(max_cycles); i++) begin
      if (lock === 1'b0) return;
      @(posedge clk);
    end
    fail($sformatf("o_lock still high %0d cycles after reset", max_cycles));
  endtask

  task automatic expect_bist(input logic [15:0] expected, input string what);
    logic [31:0]  d;
    logic         err;
    bist_status_t bs;
    apb_rd(glb_addr(GLB_BIST_PASS), d, err);
    check_eq(err, 1'b0, {what, ": BIST_PASS PSLVERR"});
    check_eq(d, 32'(expected), {what, ": BIST_PASS"});
    tap_bist(bs);
    check_eq(16'(bs), expected, {what, ": TAP BIST_STATUS"});
  endtask

  // Addresses outside ID, LOCK and BIST_PASS, one or more per block
  localparam int unsigned N_REFUSED = 14;
  localparam logic [15:0] REFUSED [N_REFUSED] = '{
    16'h0004, 16'h0010, 16'h0014, 16'h0018, 16'h0100, 16'h0104, 16'h0124, 16'h0200,
    16'h0340, 16'h0404, 16'h0704, 16'h0804, 16'h0828, 16'h0904};

  task automatic expect_all_refused(input string what);
    for (int i = 0; i < int'(N_REFUSED); i++) begin
      apb_expect_refused(1'b0, REFUSED[i], what);
      apb_expect_refused(1'b1, REFUSED[i], what);
    end
  endtask

  // ===========================================================================
  // locked_reset: locked lifecycle from the first cycle after reset (DR-2)
  // ===========================================================================
  task automatic t_locked_reset();
    logic [31:0] id;
    logic [31:0] d;
    logic        err;
    longint unsigned flits0;
    longint unsigned sync0;
    power_on(1'b1);
    fork
      begin
        // Setup in the first cycle after the reset pins rise
        apb_expect_refused(1'b0, pr(kd_proc_pkg::PROC_STATUS), "first APB access");
        apb_expect_refused(1'b1, glb_addr(GLB_IRQ_ENABLE), "second APB access");
        apb_expect_rd(glb_addr(GLB_ID), idcode(2'd0), "locked ID");
        apb_expect_rd(glb_addr(GLB_LOCK), 32'h5, "locked LOCK");
      end
      begin
        u_jtag.assume_reset();
        tap_ir(IR_EXTEST);
        tap_expect_bypass("EXTEST while locked");
        tap_ir(IR_REGACC);
        tap_expect_bypass("REGACC while locked");
        tap_ir(IR_SAMPLE);
        tap_expect_bypass("SAMPLE while locked");
        tap_ir(IR_CLAMP);
        tap_expect_bypass("CLAMP while locked");
        tap_ir(IR_HIGHZ);
        tap_expect_bypass("HIGHZ while locked");
        tap_idcode(id);
        check_eq(id, idcode(2'd0), "IDCODE while locked");
      end
    join
    check_eq(bsr_updates, 0, "boundary updates while locked");
    wait_boot();
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h5, "LOCK after boot");
    expect_bist(BIST_BOOT_OK, "locked after boot");
    expect_all_refused("locked part");
    // A refused start must start nothing
    flits0 = net_flits;
    sync0  = sync_changes;
    apb_expect_refused(1'b1, pr(kd_proc_pkg::PROC_CTRL), "processor start");
    apb_expect_refused(1'b1, mb(kd_mbist_pkg::MB_CTRL), "March start");
    apb_expect_refused(1'b1, ic(kd_ict_pkg::ICT_CTRL), "interconnect start");
    repeat (500) @(posedge clk);
    check_eq(net_flits, flits0, "network flits after refused starts");
    check_eq(sync_changes, sync0, "sync pin changes after refused starts");
    check_eq(mop_rw, 0, "March WRITE/READ commands on a locked part");
    check_eq(d2d_cycles, 0, "o_d2d_test_en cycles on a locked part");
    check_eq(lock, 1'b1, "o_lock");
    tap_ir(IR_REGACC);
    tap_expect_bypass("REGACC after boot");
    apb_rd(glb_addr(GLB_ID), d, err);
    check_eq(err, 1'b0, "ID readable");
  endtask

  // ===========================================================================
  // unlocked: blank lifecycle; locked until the lifecycle read, then open
  // ===========================================================================
  task automatic t_unlocked();
    logic [31:0]  id;
    logic [31:0]  d;
    logic [31:0]  st;
    logic         err;
    logic [127:0] dout;
    longint unsigned upd0;
    bit           early_lc;
    power_on(1'b0);
    fork
      begin
        apb_rd(glb_addr(GLB_IRQ_ENABLE), d, err);
        early_lc = u_chk.lc_done;
        if (!early_lc) check_eq(err, 1'b1, "APB access before the lifecycle read (DR-2)");
        else fail("first APB access answered after the lifecycle read; case not reached");
      end
      begin
        u_jtag.assume_reset();
        tap_ir(IR_EXTEST);
      end
    join
    wait_unlock(4000);
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, "unlocked LOCK");
    apb_expect_rd(glb_addr(GLB_INSTANCE), 32'h0, "INSTANCE");
    // EXTEST was loaded while locked and takes effect once the lock clears
    u_jtag.idle(4);
    check_eq(bsr_mode, 1'b1, "EXTEST loaded while locked, mode after unlock");
    upd0 = bsr_updates;
    tap_dr(BSR_LEN, 128'hA5A, dout);
    check_eq(bsr_updates, upd0 + 1, "boundary Update-DR in EXTEST");
    check_eq(u_bsr.update_r, BSR_LEN'(12'hA5A), "boundary update register");
    tap_ir(IR_SAMPLE);
    check_eq(bsr_mode, 1'b0, "SAMPLE mode");
    tap_ir(IR_HIGHZ);
    check_eq(bsr_highz, 1'b1, "HIGHZ highz");
    tap_ir(IR_CLAMP);
    check_eq(bsr_mode, 1'b1, "CLAMP mode");
    tap_expect_bypass("CLAMP");
    tap_idcode(id);
    check_eq(id, idcode(2'd0), "IDCODE");
    tap_ir(IR_REGACC);
    regacc_expect_rd(glb_addr(GLB_ID), idcode(2'd0), "REGACC ID");
    regacc_expect_wr(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, "REGACC IRQ_ENABLE");
    apb_expect_rd(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, "IRQ_ENABLE after REGACC write");
    // A passing March and interconnect run give pass bits (control case for R-1)
    march_setup(256, 4);
    march_start();
    march_wait(st);
    check_eq(st[kd_mbist_pkg::ST_FAIL_BIT], 1'b0, "March fail on fault-free memories");
    apb_expect_wr_ok(ic(kd_ict_pkg::ICT_CTRL), 32'h1, "interconnect start");
    ict_wait(st);
    check_eq(st[kd_ict_pkg::ICT_ST_DONE_BIT], 1'b1, "interconnect done");
    check_eq(st[kd_ict_pkg::ICT_ST_FAIL_BIT], 1'b0, "interconnect fail on a fault-free package");
    repeat (20) @(posedge clk);
    expect_bist(16'h0C00 | 16'h0300 | 16'h0011, "unlocked after March and interconnect");
    check_eq(irq, 1'b1, "o_irq with causes enabled on an unlocked part");
    check_eq(lock, 1'b0, "o_lock");
  endtask

  // ===========================================================================
  // lock_inflight: software lock over a program, packets, March and ICT
  // ===========================================================================
  task automatic t_lock_inflight();
    logic [31:0]     d;
    logic            err;
    int unsigned     words;
    int unsigned     loop_at;
    longint unsigned t_lock;
    longint unsigned sync_at_lock;
    longint unsigned flits_after;
    longint unsigned flits_at_lock;
    int unsigned     delay;
    // CONFIG packet of 2+4 flits and SHIFT packet of 2+256 flits
    localparam longint unsigned PKT_FLITS = 6 + 2 + 256;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    apb_expect_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, "IRQ_ENABLE");

    // Program: raise sync pin 0, configure every endpoint, send one long
    // SHIFT, then toggle the pin for ever
    asm_start();
    void'(a_synco(4'h1, 4'h1));
    void'(a_ldi(1, 16'd4));
    void'(a_send(1, spec_bcast(PSEL_CONFIG, 1'b0)));
    void'(a_word(32'(EP_REG_CHAINS)));
    void'(a_word(32'd4));
    void'(a_word(32'(EP_REG_LENGTH)));
    void'(a_word(32'd2048));
    words = (4 * 2048) / 32;
    void'(a_ldi(2, 16'(words)));
    void'(a_send(2, spec_bcast(PSEL_SHIFT, 1'b1)));
    for (int unsigned i = 0; i < words; i++) void'(a_word(rnd()));
    loop_at = here();
    void'(a_synco(4'h1, 4'h1));
    void'(a_waiti(20));
    void'(a_synco(4'h1, 4'h0));
    void'(a_waiti(20));
    void'(a_jmp(loop_at));
    load_program_apb();

    // Long interconnect run and long March run, then the program
    apb_expect_wr_ok(ic(kd_ict_pkg::ICT_SETTLE), 32'd65535, "ICT SETTLE");
    apb_expect_wr_ok(ic(kd_ict_pkg::ICT_CTRL), 32'h1, "interconnect start");
    march_setup(16384, 4);
    march_start();
    apb_expect_wr_ok(pr(kd_proc_pkg::PROC_CTRL), 32'h1, "processor start");

    // Wait until everything is in flight
    for (int i = 0; i < 20000; i++) begin
      @(posedge clk);
      if (shift_cycles > 200 && net_flits > 20 && sync_changes > 0 && mop_rw > 100 &&
          d2d_cycles > 0) break;
    end
    check(shift_cycles > 200, "precondition: endpoints shifting");
    check(net_flits > 20, "precondition: packets on the network");
    check(sync_changes > 0, "precondition: processor toggling a sync pin");
    check(mop_rw > 100, "precondition: March commands on the op bus");
    check(d2d_cycles > 0, "precondition: interconnect run driving");
    apb_rd(ic(kd_ict_pkg::ICT_STATUS), d, err);
    check_eq(d[kd_ict_pkg::ICT_ST_BUSY_BIT], 1'b1, "precondition: interconnect run busy");
    apb_rd(mb(kd_mbist_pkg::MB_STATUS), d, err);
    check_eq(d[kd_mbist_pkg::ST_RUNNING_BIT], 1'b1, "precondition: March running");
    apb_rd(pr(kd_proc_pkg::PROC_STATUS), d, err);
    check_eq(d[2:0], PROC_RUNNING, "precondition: processor RUNNING");
    // Random lock point while the SHIFT packet is still leaving the root
    delay = rnd_range(0, 300);
    for (int i = 0; i < int'(delay) && net_flits + 40 < PKT_FLITS; i++) @(posedge clk);

    // Lock
    apb_expect_wr_ok(glb_addr(GLB_LOCK), 32'h2, "software lock write");
    t_lock = lock_rise_cycle;
    flits_at_lock = net_flits;
    $display("INFO lock at cycle %0d: %0d of %0d flits sent, shift cycles %0d, March ops %0d",
             t_lock, flits_at_lock, PKT_FLITS, shift_cycles, mop_rw);
    check(flits_at_lock + 20 < PKT_FLITS, "precondition: SHIFT packet still in the root");
    check_eq(lock, 1'b1, "o_lock after the LOCK write");
    sync_at_lock = sync_changes;
    repeat (3000) @(posedge clk);

    // Every activity has stopped
    check(mop_abort_cycle >= t_lock, "March ABORT on the op bus after the lock");
    check(mop_rw_cycle <= t_lock + 2,
          $sformatf("March WRITE/READ %0d cycles after the lock", mop_rw_cycle - t_lock));
    // The root buffers (five-entry FIFO, two-entry link stage) may drain first
    check(net_abort_flits >= 1 && net_abort_cycle >= t_lock,
          $sformatf("abort flit from the root after the lock (%0d flits after the lock)",
                    net_flits - flits_at_lock));
    check(net_last_cycle <= net_abort_cycle, "network flits after the abort flit");
    check(net_flits - flits_at_lock <= 12,
          $sformatf("%0d flits after the lock", net_flits - flits_at_lock));
    check(sync_changes <= sync_at_lock + 1, "sync pin kept toggling after the lock");
    check(sync_cycle <= t_lock + 64, "processor still running after the lock");
    check_eq(d2d_test_en, 1'b0, "o_d2d_test_en after the lock");
    // Status readable while locked
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h3, "LOCK after the software lock");
    expect_bist(16'h0C01, "after the lock abort (March done and failed, ICT not done)");
    check_eq(irq, 1'b0, "o_irq while locked");
    expect_all_refused("software-locked part");
    tap_ir(IR_REGACC);
    tap_expect_bypass("REGACC after the software lock");
    tap_ir(IR_EXTEST);
    tap_expect_bypass("EXTEST after the software lock");
    flits_after = net_flits;
    apb_expect_refused(1'b1, pr(kd_proc_pkg::PROC_CTRL), "processor start while locked");
    repeat (500) @(posedge clk);
    check_eq(net_flits, flits_after, "flits after a refused start");
  endtask

  // ===========================================================================
  // r1_crc: locked lifecycle and a corrupt repair block
  // ===========================================================================
  task automatic t_r1_crc();
    logic [31:0] st;
    logic [31:0] d;
    logic        err;
    region.delete();
    region_block(1'b1);
    // Part 1: locked part. The boot error is visible in both status paths.
    power_on(1'b1);
    u_jtag.assume_reset();
    wait_boot();
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h5, "R-1 locked LOCK");
    expect_bist(16'h0400, "R-1 locked part with a CRC error");
    check_eq(irq, 1'b0, "R-1 o_irq while locked");

    // Part 2: unlocked part with the same block, then a passing March, then
    // the software lock. The pass bit reads fail before and after the lock.
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), st, err);
    check_eq(st[kd_fuse_pkg::ST_CRC_ERROR_BIT], 1'b1, "R-1 FUSE STATUS CRC error");
    apb_rd(glb_addr(GLB_IRQ_STATUS), d, err);
    check_eq(d[IRQ_FUSE_CRC], 1'b1, "R-1 IRQ_STATUS fuse CRC cause");
    march_setup(256, 4);
    march_start();
    march_wait(st);
    check_eq(st[kd_mbist_pkg::ST_FAIL_BIT], 1'b0, "R-1 March itself passes");
    repeat (10) @(posedge clk);
    expect_bist(16'h0401, "R-1 unlocked: March done, pass forced low by the boot error");
    apb_expect_wr_ok(glb_addr(GLB_LOCK), 32'h2, "R-1 software lock");
    repeat (10) @(posedge clk);
    expect_bist(16'h0401, "R-1 locked: March done, pass forced low by the boot error");
  endtask

  // ===========================================================================
  // r2_boot_lock: software lock written while the boot reads the lifecycle
  // ===========================================================================
  task automatic t_r2_boot_lock();
    longint unsigned falls0;
    bit              answered_before_lc;
    int unsigned     delay;
    region.delete();
    region_block(1'b0);
    delay = rnd_range(0, 3);
    power_on(1'b0);
    falls0 = lock_falls;
    repeat (delay) @(negedge clk);
    apb_expect_wr_ok(glb_addr(GLB_LOCK), 32'h2, "R-2 software lock during boot");
    answered_before_lc = !u_chk.lc_done;
    check(answered_before_lc, $sformatf(
          "R-2 precondition: LOCK write (delay %0d) answered before the lifecycle read", delay));
    u_jtag.assume_reset();
    wait_boot();
    repeat (50) @(posedge clk);
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h3, "R-2 LOCK after boot");
    check_eq(lock, 1'b1, "R-2 o_lock after boot");
    check_eq(lock_falls, falls0, "R-2 o_lock falls after the early software lock");
    expect_all_refused("R-2 part");
    tap_ir(IR_EXTEST);
    tap_expect_bypass("R-2 EXTEST");
  endtask

  // ===========================================================================
  // r3_tck_stopped: lock set over APB with TCK stopped in EXTEST and HIGHZ
  // ===========================================================================
  task automatic r3_case(input logic [IR_W-1:0] ir, input string what);
    longint unsigned edges0;
    longint unsigned upd0;
    longint unsigned t0;
    logic [127:0]    dout;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    tap_ir(ir);
    u_jtag.idle(2);
    if (ir == IR_EXTEST) begin
      check_eq(bsr_mode, 1'b1, {what, ": mode before the lock"});
      upd0 = bsr_updates;
      tap_dr(BSR_LEN, 128'h5A5, dout);
      check_eq(bsr_updates, upd0 + 1, {what, ": Update-DR before the lock"});
    end else begin
      check_eq(bsr_highz, 1'b1, {what, ": highz before the lock"});
    end
    // TCK is stopped from here: the BFM clocks only inside operations
    edges0 = tck_edges;
    apb_expect_wr_ok(glb_addr(GLB_LOCK), 32'h2, {what, ": software lock"});
    t0 = cycle;
    repeat (4) @(posedge clk);
    check_eq(tck_edges, edges0, {what, ": TCK edges while stopped"});
    check_eq(bsr_mode, 1'b0, {what, ": mode after the lock with TCK stopped"});
    check_eq(bsr_highz, 1'b0, {what, ": highz after the lock with TCK stopped"});
    repeat (rnd_range(10, 400)) @(posedge clk);
    // TCK restarts: no Update-DR reaches the boundary
    upd0 = bsr_updates;
    tap_dr(BSR_LEN, 128'hFFF, dout);
    tap_dr(BSR_LEN, 128'h0F0, dout);
    check_eq(bsr_updates, upd0, {what, ": Update-DR after TCK restarts"});
    check_eq(bsr_mode, 1'b0, {what, ": mode after TCK restarts"});
    check_eq(bsr_highz, 1'b0, {what, ": highz after TCK restarts"});
    tap_expect_bypass({what, ": instruction decodes as BYPASS"});
  endtask

  task automatic t_r3_tck_stopped();
    r3_case(IR_EXTEST, "R-3 EXTEST");
    r3_case(IR_HIGHZ, "R-3 HIGHZ");
  endtask

  // ===========================================================================
  // r5_func_reset: functional reset of an unlocked part in EXTEST
  // ===========================================================================
  task automatic t_r5_func_reset();
    longint unsigned mf0;
    longint unsigned lr0;
    longint unsigned upd0;
    logic [127:0]    dout;
    int unsigned     len;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    tap_ir(IR_EXTEST);
    u_jtag.idle(2);
    check_eq(bsr_mode, 1'b1, "R-5 EXTEST mode");
    mf0 = mode_falls;
    lr0 = lock_rises;
    for (int r = 0; r < 3; r++) begin
      len = rnd_range(1, 40);
      @(negedge clk);
      rst_n = 1'b0;
      // TCK runs through the second pulse
      if (r == 1) begin
        fork
          u_jtag.idle(8);
          repeat (len) @(negedge clk);
        join
      end else begin
        repeat (len) @(negedge clk);
      end
      rst_n = 1'b1;
      check_eq(bsr_mode, 1'b1, $sformatf("R-5 mode right after functional reset %0d", r));
      wait_boot();
      check_eq(lock, 1'b0, $sformatf("R-5 o_lock after functional reset %0d", r));
      apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, $sformatf("R-5 LOCK after functional reset %0d", r));
      check_eq(bsr_mode, 1'b1, $sformatf("R-5 mode after the boot %0d", r));
      upd0 = bsr_updates;
      tap_dr(BSR_LEN, 128'(rnd()), dout);
      check_eq(bsr_updates, upd0 + 1, $sformatf("R-5 Update-DR after functional reset %0d", r));
    end
    check_eq(mode_falls, mf0, "R-5 boundary mode falls");
    check_eq(lock_rises, lr0, "R-5 o_lock rises");
  endtask

  // ===========================================================================
  // r6_window: APB and REGACC on the program window, each with its address
  // ===========================================================================
  task automatic t_r6_window();
    localparam int unsigned N = 12;
    logic [31:0] da [N];
    logic [31:0] db [N];
    logic [31:0] d;
    logic        err;
    int unsigned a0;
    int unsigned b0;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    tap_ir(IR_REGACC);
    a0 = rnd_range(0, 4000);
    b0 = rnd_range(4100, 8000);
    for (int i = 0; i < int'(N); i++) begin
      da[i] = rnd();
      db[i] = rnd();
    end
    fork
      begin
        apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_ADDR), a0, "R-6 APB PROG_ADDR");
        for (int i = 0; i < int'(N); i++) begin
          apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_DATA), da[i], "R-6 APB PROG_DATA");
          repeat (rnd_range(0, 400)) @(posedge clk);
        end
      end
      begin
        regacc_expect_wr(pr(kd_proc_pkg::PROC_PROG_ADDR), b0, "R-6 TAP PROG_ADDR");
        for (int i = 0; i < int'(N); i++)
          regacc_expect_wr(pr(kd_proc_pkg::PROC_PROG_DATA), db[i], "R-6 TAP PROG_DATA");
      end
    join
    // Each master's address advanced by its own accesses only
    fork
      apb_expect_rd(pr(kd_proc_pkg::PROC_PROG_ADDR), a0 + N, "R-6 APB PROG_ADDR after writes");
      regacc_expect_rd(pr(kd_proc_pkg::PROC_PROG_ADDR), b0 + N, "R-6 TAP PROG_ADDR after writes");
    join
    // Read back interleaved, each master from its own region
    fork
      begin
        apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_ADDR), a0, "R-6 APB PROG_ADDR");
        for (int i = 0; i < int'(N); i++) begin
          apb_expect_rd(pr(kd_proc_pkg::PROC_PROG_DATA), da[i], $sformatf("R-6 APB word %0d", i));
          repeat (rnd_range(0, 400)) @(posedge clk);
        end
      end
      begin
        regacc_expect_wr(pr(kd_proc_pkg::PROC_PROG_ADDR), b0, "R-6 TAP PROG_ADDR");
        for (int i = 0; i < int'(N); i++)
          regacc_expect_rd(pr(kd_proc_pkg::PROC_PROG_DATA), db[i], $sformatf("R-6 TAP word %0d", i));
      end
    join
    // Cross check: APB reads the TAP region
    apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_ADDR), b0, "R-6 APB PROG_ADDR to TAP region");
    for (int i = 0; i < int'(N); i++)
      apb_expect_rd(pr(kd_proc_pkg::PROC_PROG_DATA), db[i], $sformatf("R-6 APB reads TAP word %0d", i));
  endtask

  // ===========================================================================
  // dr4_tlr: five TMS highs amid REGACC writes replay nothing
  // ===========================================================================
  task automatic t_dr4_tlr();
    localparam int unsigned K = 16;
    logic [31:0]     dw [K];
    logic [31:0]     d;
    logic            err;
    int unsigned     s0;
    int unsigned     tlrs;
    int unsigned     taken;
    regacc_capture_t cap;
    bit              fresh;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    s0 = rnd_range(16, 8000);
    // Sentinels around the target region
    apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_ADDR), s0, "DR-4 sentinel address");
    for (int i = 0; i < int'(K) + 4; i++)
      apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_DATA), 32'hDEAD_0000 + i, "DR-4 sentinel");
    tap_ir(IR_REGACC);
    regacc_expect_wr(pr(kd_proc_pkg::PROC_PROG_ADDR), s0, "DR-4 TAP PROG_ADDR");
    tlrs  = 0;
    taken = 0;
    fresh = 1'b0;
    for (int i = 0; i < int'(K); i++) begin
      dw[i] = rnd();
      tap_cmd(regacc_pack(1'b1, pr(kd_proc_pkg::PROC_PROG_DATA), dw[i]), cap);
      // Taken iff the capture shows done, or nothing in flight after a reset
      check(cap.done || fresh, $sformatf("DR-4 write %0d was not taken (capture done 0)", i));
      fresh = 1'b0;
      taken++;
      case (rnd_range(0, 2))
        0: begin
          // TLR at once, while the write is still in flight
          u_jtag.tlr_reset();
          tlrs++;
          u_jtag.idle(30);
          tap_ir(IR_REGACC);
          fresh = 1'b1;
        end
        1: begin
          // TLR after the write has completed
          u_jtag.idle(20);
          u_jtag.tlr_reset();
          tlrs++;
          u_jtag.idle(rnd_range(1, 20));
          tap_ir(IR_REGACC);
          fresh = 1'b1;
        end
        default: u_jtag.idle(12);
      endcase
    end
    u_jtag.idle(30);
    // A replayed write would have advanced the TAP's PROG_ADDR past s0+K
    regacc_expect_rd(pr(kd_proc_pkg::PROC_PROG_ADDR), s0 + K,
                     $sformatf("DR-4 TAP PROG_ADDR after %0d writes and %0d TLRs", K, tlrs));
    apb_expect_wr_ok(pr(kd_proc_pkg::PROC_PROG_ADDR), s0, "DR-4 read-back address");
    for (int i = 0; i < int'(K); i++)
      apb_expect_rd(pr(kd_proc_pkg::PROC_PROG_DATA), dw[i], $sformatf("DR-4 word %0d", i));
    for (int i = int'(K); i < int'(K) + 4; i++)
      apb_expect_rd(pr(kd_proc_pkg::PROC_PROG_DATA), 32'hDEAD_0000 + i,
                    $sformatf("DR-4 sentinel %0d untouched", i));
    check(tlrs > 0, "DR-4 precondition: at least one TLR");
  endtask

  // ===========================================================================
  // reset_trst: TRST alone amid APB and REGACC traffic
  // ===========================================================================
  // APB traffic against a model of IRQ_ENABLE and the processor GPRs
  bit apb_traffic_on = 1'b0;
  int unsigned apb_traffic_ops = 0;

  task automatic apb_traffic();
    logic [31:0] model [8];
    logic [31:0] d;
    logic        err;
    for (int g = 0; g < 8; g++) model[g] = '0;
    for (int g = 1; g < 8; g++)
      apb_expect_wr_ok(pr(kd_proc_pkg::PROC_GPR0 + 8'(4 * g)), '0, "traffic init");
    while (apb_traffic_on) begin
      int unsigned g;
      g = rnd_range(1, 7);
      if (rnd() % 2) begin
        model[g] = rnd();
        apb_expect_wr_ok(pr(kd_proc_pkg::PROC_GPR0 + 8'(4 * g)), model[g], "APB traffic write");
      end else begin
        apb_expect_rd(pr(kd_proc_pkg::PROC_GPR0 + 8'(4 * g)), model[g], "APB traffic read");
      end
      apb_traffic_ops++;
    end
  endtask

  task automatic t_reset_trst();
    logic [31:0] d;
    logic        err;
    logic [31:0] id;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    apb_expect_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0000_1234, "IRQ_ENABLE before TRST");
    tap_ir(IR_REGACC);
    apb_traffic_on = 1'b1;
    fork
      apb_traffic();
      begin
        for (int r = 0; r < 3; r++) begin
          // REGACC traffic on GPR0, owned by the TAP in this test
          regacc_expect_wr(pr(kd_proc_pkg::PROC_GPR0), 32'h100 + r, "TAP traffic write");
          regacc_expect_rd(pr(kd_proc_pkg::PROC_GPR0), 32'h100 + r, "TAP traffic read");
          // Write offered, then TRST in the middle of its flight or of a scan
          fork
            begin
              regacc_capture_t cap;
              tap_cmd(regacc_pack(1'b1, pr(kd_proc_pkg::PROC_GPR0), 32'h200 + r), cap);
              u_jtag.idle(40);
            end
            begin
              repeat (rnd_range(20, 3000)) @(posedge clk);
              @(negedge clk);
              trst_force_n = 1'b0;
              tck_en       = 1'b0;
              @(negedge clk);
              check_eq(tdo_en, 1'b0, "o_tdo_en during TRST");
              check_eq(bsr_mode | bsr_highz | bsr_update, 1'b0, "boundary controls during TRST");
              repeat (rnd_range(1, 30)) @(negedge clk);
              trst_force_n = 1'b1;
            end
          join
          // Access in the first TCK cycles after TRST ends; five TMS highs
          // put the BFM's state model back in step
          tck_en = 1'b1;
          u_jtag.tlr_reset();
          check_eq(bsr_mode, 1'b0, "mode after TRST");
          tap_idcode(id);
          check_eq(id, idcode(2'd0), "IDCODE after TRST");
          tap_ir(IR_REGACC);
          regacc_expect_wr(pr(kd_proc_pkg::PROC_GPR0), 32'h300 + r, "TAP write after TRST");
          regacc_expect_rd(pr(kd_proc_pkg::PROC_GPR0), 32'h300 + r, "TAP read after TRST");
        end
        apb_traffic_on = 1'b0;
      end
    join
    check(apb_traffic_ops > 10, "APB traffic ran during the TRST pulses");
    apb_expect_rd(glb_addr(GLB_IRQ_ENABLE), 32'h0000_1234, "IRQ_ENABLE untouched by TRST");
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, "LOCK untouched by TRST");
  endtask

  // ===========================================================================
  // reset_func: functional reset alone amid APB and REGACC traffic
  // ===========================================================================
  task automatic t_reset_func();
    logic [31:0] d;
    logic        err;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    tap_ir(IR_REGACC);
    for (int r = 0; r < 3; r++) begin
      apb_expect_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0000_00FF, "IRQ_ENABLE before reset");
      regacc_expect_wr(pr(kd_proc_pkg::PROC_GPR0 + 8'h4), 32'hABC0 + r, "TAP GPR1 before reset");
      fork
        begin
          // An APB read in flight across the reset completes after it
          repeat (rnd_range(0, 3)) @(posedge clk);
          apb_rd(glb_addr(GLB_ID), d, err);
          check_eq({err, d}, {1'b0, idcode(2'd0)}, "APB read across the functional reset");
        end
        begin
          // A REGACC write offered around the reset: effect may or may not stand
          regacc_capture_t cap;
          tap_cmd(regacc_pack(1'b1, pr(kd_proc_pkg::PROC_GPR0 + 8'h8), 32'h55), cap);
          u_jtag.idle(30);
        end
        begin
          repeat (rnd_range(1, 40)) @(negedge clk);
          rst_n = 1'b0;
          repeat (rnd_range(1, 40)) @(negedge clk);
          rst_n = 1'b1;
        end
      join
      // First cycle after the reset pin rises: a new APB transfer
      wait (rst_n === 1'b1);
      apb_expect_rd(glb_addr(GLB_ID), idcode(2'd0), "APB access right after the functional reset");
      apb_expect_rd(glb_addr(GLB_IRQ_ENABLE), 32'h0, "IRQ_ENABLE reset by the functional reset");
      apb_expect_rd(pr(kd_proc_pkg::PROC_GPR0 + 8'h4), 32'h0, "GPR1 reset by the functional reset");
      apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, "LOCK kept across the functional reset");
      // The TAP keeps REGACC: no instruction reload
      regacc_expect_wr(pr(kd_proc_pkg::PROC_GPR0 + 8'h4), 32'hCDE0 + r, "TAP write after reset");
      regacc_expect_rd(pr(kd_proc_pkg::PROC_GPR0 + 8'h4), 32'hCDE0 + r, "TAP read after reset");
      apb_expect_rd(pr(kd_proc_pkg::PROC_GPR0 + 8'h4), 32'hCDE0 + r, "APB sees the TAP write");
    end
    check_eq(lock, 1'b0, "o_lock after functional resets");
  endtask

  // ===========================================================================
  // lc_inconsistent: any lifecycle other than four blank copies locks
  // ===========================================================================
  task automatic t_lc_inconsistent();
    longint unsigned falls0;
    for (int k = 0; k < 4; k++) begin
      int unsigned c;
      c = rnd_range(0, LIFECYCLE_COPIES - 1);
      for (int w = 0; w < LIFECYCLE_COPIES; w++) lc_words[w] = kd_fuse_pkg::LC_BLANK;
      case (k)
        0: lc_words[c] = 32'h1 << rnd_range(0, 31);          // one copy, one bit
        1: for (int w = 0; w < LIFECYCLE_COPIES; w++)         // consistent, not blank
             lc_words[w] = 32'h1 << (k + 4);
        2: for (int w = 0; w < LIFECYCLE_COPIES; w++)         // locked but one copy short
             lc_words[w] = (w == int'(c)) ? 32'hFFFF_FFFE : kd_fuse_pkg::LC_LOCKED;
        default: for (int w = 0; w < LIFECYCLE_COPIES; w++)   // copies all differ
             lc_words[w] = rnd() | 32'h1;
      endcase
      lc_custom = 1'b1;
      power_on(1'b0);
      lc_custom = 1'b0;
      falls0 = lock_falls;
      u_jtag.assume_reset();
      wait_boot();
      repeat (50) @(posedge clk);
      apb_expect_rd(glb_addr(GLB_LOCK), 32'h5,
                    $sformatf("LOCK with lifecycle %h %h %h %h", lc_words[0], lc_words[1],
                              lc_words[2], lc_words[3]));
      check_eq(lock_falls, falls0, $sformatf("o_lock falls with lifecycle case %0d", k));
      apb_expect_refused(1'b0, glb_addr(GLB_IRQ_ENABLE), $sformatf("lifecycle case %0d", k));
    end
  endtask

  // ===========================================================================
  // swlock_resets: software lock survives functional reset, clears at POR
  // ===========================================================================
  task automatic t_swlock_resets();
    longint unsigned falls0;
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    apb_expect_wr_ok(glb_addr(GLB_LOCK), 32'h2, "software lock");
    falls0 = lock_falls;
    for (int r = 0; r < 2; r++) begin
      @(negedge clk);
      rst_n = 1'b0;
      repeat (rnd_range(1, 30)) @(negedge clk);
      rst_n = 1'b1;
      wait_boot();
      apb_expect_rd(glb_addr(GLB_LOCK), 32'h3, $sformatf("LOCK after functional reset %0d", r));
    end
    check_eq(lock_falls, falls0, "o_lock falls across functional resets");
    // TRST alone does not touch the i_clk lock either
    u_jtag.trst_reset();
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h3, "LOCK after TRST");
    tap_ir(IR_REGACC);
    tap_expect_bypass("REGACC after TRST while locked");
    // Power-on reset clears the software lock; the blank lifecycle unlocks
    power_on(1'b0);
    u_jtag.assume_reset();
    wait_unlock(4000);
    wait_boot();
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, "LOCK after power-on reset");
  endtask

  // ===========================================================================
  // checker_selftest: the lock checker reports each forced event
  // ===========================================================================
  task automatic t_checker_selftest();
    int unsigned v0;
    power_on(1'b1);
    u_jtag.assume_reset();
    wait_boot();
    for (int k = 0; k < 4; k++) begin
      v0 = u_chk.violations;
      @(negedge clk);
      inject[k] = 1'b1;
      @(negedge clk);
      inject[k] = 1'b0;
      repeat (2) @(negedge clk);
      check_eq(u_chk.violations - v0, 1, $sformatf("checker reports forced event %0d", k));
    end
    // The forced events are the expected ones; nothing else may have fired
    check_eq(u_chk.violations, 4, "checker violations in total");
    u_chk.violations = 0;
    u_chk.first_msgs.delete();
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Each test has an initial process of its own, with its watchdog limit,
  // because the test tasks are inlined into the process that calls them and
  // one process holding every test compiled to a single large C++ coroutine.
  bit test_go      = 1'b0;
  bit test_running = 1'b0;

`define KD_LOCK_TEST(NAME, LIMIT, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_running   = 1'b1; \
      watchdog_limit = LIMIT; \
      CALL; \
      finish_test(); \
    end \
  end

  `KD_LOCK_TEST("locked_reset",     400_000,   t_locked_reset())
  `KD_LOCK_TEST("unlocked",         1_500_000, t_unlocked())
  `KD_LOCK_TEST("lock_inflight",    1_500_000, t_lock_inflight())
  `KD_LOCK_TEST("r1_crc",           1_500_000, t_r1_crc())
  `KD_LOCK_TEST("r2_boot_lock",     400_000,   t_r2_boot_lock())
  `KD_LOCK_TEST("r3_tck_stopped",   600_000,   t_r3_tck_stopped())
  `KD_LOCK_TEST("r5_func_reset",    600_000,   t_r5_func_reset())
  `KD_LOCK_TEST("r6_window",        3_000_000, t_r6_window())
  `KD_LOCK_TEST("dr4_tlr",          2_000_000, t_dr4_tlr())
  `KD_LOCK_TEST("reset_trst",       3_000_000, t_reset_trst())
  `KD_LOCK_TEST("reset_func",       3_000_000, t_reset_func())
  `KD_LOCK_TEST("lc_inconsistent",  400_000,   t_lc_inconsistent())
  `KD_LOCK_TEST("swlock_resets",    400_000,   t_swlock_resets())
  `KD_LOCK_TEST("checker_selftest", 200_000,   t_checker_selftest())
  `KD_LOCK_TEST("fuse_len_overrun",   400_000,   t_fuse_len_overrun())
  `KD_LOCK_TEST("fuse_changed_retry", 1_500_000, t_fuse_changed_retry())
  `KD_LOCK_TEST("fuse_void_recover",  1_500_000, t_fuse_void_recover())
  `KD_LOCK_TEST("fuse_reset_recover", 1_000_000, t_fuse_reset_recover())
  `KD_LOCK_TEST("fuse_por_recover",   400_000,   t_fuse_por_recover())

`undef KD_LOCK_TEST

  task automatic run_test();
    region.delete();
    test_go = 1'b1;
    repeat (2) @(posedge clk);
    if (!test_running) begin
      fail({"unknown test ", test_name});
      finish_test();
    end
  endtask
