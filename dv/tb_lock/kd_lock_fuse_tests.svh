// =============================================================================
// kd_lock_fuse_tests.svh : fuse boot and program cases of kd_tb_lock
// =============================================================================

  // ===========================================================================
  // Op-bus and macro monitors
  // ===========================================================================
  int unsigned     fz_set_spares = 0;
  int unsigned     fz_readbacks  = 0;
  int unsigned     fz_max_read   = 0;
  longint unsigned fz_prog_rises = 0;
  logic            fz_prog_q     = 1'b0;

  always @(posedge clk) begin
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      if (mop[c].cmd == MCMD_SET_SPARE) fz_set_spares++;
      if (mop[c].cmd == MCMD_READBACK) fz_readbacks++;
    end
    if (fuse_read && por_n && fuse_addr > fz_max_read) fz_max_read = fuse_addr;
    if (fuse_prog && !fz_prog_q) fz_prog_rises++;
    fz_prog_q <= fuse_prog;
  end

  // ===========================================================================
  // Collar repair reference
  // ===========================================================================
  typedef struct {
    spare_state_e  state;
    spare_origin_e origin;
    bit            dirty;
    int unsigned   target;
  } fz_spare_t;

  fz_spare_t fz_rows [NUM_COLLAR][MAX_SPARE_ROWS];
  fz_spare_t fz_cols [NUM_COLLAR][MAX_SPARE_COLS];

  // Repair the next boot must give: what the fuses hold once committed
  fz_spare_t fz_want_rows [NUM_COLLAR][MAX_SPARE_ROWS];
  fz_spare_t fz_want_cols [NUM_COLLAR][MAX_SPARE_COLS];

  function automatic int unsigned fz_mem_id(input int unsigned k);
    return C_CTRL[k] * COLLARS_PER_MBIST + C_SLOT[k];
  endfunction

  function automatic void fz_collar_reset(input int unsigned k);
    for (int i = 0; i < int'(MAX_SPARE_ROWS); i++) fz_rows[k][i] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
    for (int j = 0; j < int'(MAX_SPARE_COLS); j++) fz_cols[k][j] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
  endfunction

  function automatic void fz_reset_all();
    for (int k = 0; k < int'(NUM_COLLAR); k++) fz_collar_reset(k);
  endfunction

  // SET_SPARE as the collar takes it: retired soft is dirty, all else clean
  function automatic void fz_set_spare(input int unsigned k, input bit is_col, input int unsigned idx,
                                       input spare_state_e state, input spare_origin_e origin,
                                       input int unsigned target);
    fz_spare_t s;
    s = '{state, origin, state == SPARE_RETIRED && origin == ORIGIN_SOFT, target};
    if (is_col && idx < C_SCOLS[k]) fz_cols[k][idx] = s;
    if (!is_col && idx < C_SROWS[k]) fz_rows[k][idx] = s;
  endfunction

  function automatic void fz_keep();
    fz_want_rows = fz_rows;
    fz_want_cols = fz_cols;
  endfunction

  function automatic bit fz_spare_equal(input fz_spare_t a, input fz_spare_t b);
    return a.state == b.state && a.origin == b.origin && a.dirty == b.dirty &&
           (a.state != SPARE_USED || a.target == b.target);
  endfunction

  // Boot entries reach the bench collars that they name
  function automatic void fz_apply(input ref_entry_t entries[$]);
    foreach (entries[i])
      for (int k = 0; k < int'(NUM_COLLAR); k++)
        if (fz_mem_id(k) == entries[i].mem_id)
          fz_set_spare(k, entries[i].is_col, entries[i].index,
                       entries[i].retired ? SPARE_RETIRED : SPARE_USED, ORIGIN_FUSE, entries[i].target);
  endfunction

  // Changed spares in the program command's walk order, which is the order
  // of the collar table
  function automatic void fz_changes(output ref_entry_t entries[$]);
    entries = {};
    for (int k = 0; k < int'(NUM_COLLAR); k++) begin
      for (int s = 0; s < int'(MAX_SPARE_ROWS + MAX_SPARE_COLS); s++) begin
        bit        is_col = s >= int'(MAX_SPARE_ROWS);
        fz_spare_t x      = is_col ? fz_cols[k][s - MAX_SPARE_ROWS] : fz_rows[k][s];
        ref_entry_t e;
        if (!x.dirty || x.state == SPARE_FREE) continue;
        e.mem_id  = fz_mem_id(k);
        e.is_col  = is_col;
        e.index   = is_col ? s - MAX_SPARE_ROWS : s;
        e.retired = x.state == SPARE_RETIRED;
        e.target  = e.retired ? 0 : x.target;
        entries.push_back(e);
      end
    end
  endfunction

  // Read-back of one collar word through its March controller
  function automatic logic [REG_ADDR_W-1:0] mbc(input int unsigned c, input logic [REG_OFFSET_W-1:0] off);
    return {8'(BLOCK_MBIST0 + c), off};
  endfunction

  task automatic fz_readback(input int unsigned k, input rb_index_e idx, output logic [31:0] v);
    logic [31:0] s;
    logic        err;
    apb_expect_wr_ok(mbc(C_CTRL[k], kd_mbist_pkg::MB_RB_SEL),
                     32'(C_SLOT[k] << kd_mbist_pkg::RBSEL_COLLAR_LSB) | 32'(idx), "read-back select");
    apb_rd(mbc(C_CTRL[k], kd_mbist_pkg::MB_RB_SEL), s, err);
    check(!err && !s[kd_mbist_pkg::RBSEL_TIMEOUT_BIT],
          $sformatf("read-back of collar %0d word %0d timed out", fz_mem_id(k), idx));
    apb_rd(mbc(C_CTRL[k], kd_mbist_pkg::MB_RB_DATA), v, err);
  endtask

  // Every spare of every bench collar against the reference
  task automatic fz_check_collars(input string what);
    for (int k = 0; k < int'(NUM_COLLAR); k++)
      for (int s = 0; s < int'(MAX_SPARE_ROWS + MAX_SPARE_COLS); s++) begin
        bit          is_col = s >= int'(MAX_SPARE_ROWS);
        fz_spare_t   e      = is_col ? fz_cols[k][s - MAX_SPARE_ROWS] : fz_rows[k][s];
        logic [31:0] v;
        rb_spare_t   r;
        fz_readback(k, rb_index_e'(RB_SPARE_ROW0 + s), v);
        r = rb_spare_t'(v);
        check(r.state == e.state && r.origin == e.origin && r.dirty == e.dirty &&
              (e.state != SPARE_USED || int'(r.target) == e.target),
              $sformatf("%s: mem %0d spare %s%0d state %0d origin %0d dirty %0d target %0d, expected %0d %0d %0d %0d",
                        what, fz_mem_id(k), is_col ? "col" : "row", is_col ? s - MAX_SPARE_ROWS : s,
                        r.state, r.origin, r.dirty, r.target, e.state, e.origin, e.dirty, e.target));
      end
  endtask

  // ===========================================================================
  // Memory faults and repair runs
  // ===========================================================================
  // Three stuck-at-1 bits in one main row make it a must-repair row, which
  // takes spare row 0
  function automatic void fz_stuck_row(input int unsigned k, input int unsigned row);
    for (int b = 1; b < 4; b++)
      case (k)
        0: g_collar[0].u_sram.add_stuck(-1, row, b, 1'b1);
        1: g_collar[1].u_sram.add_stuck(-1, row, b, 1'b1);
        2: g_collar[2].u_sram.add_stuck(-1, row, b, 1'b1);
        3: g_collar[3].u_sram.add_stuck(-1, row, b, 1'b1);
        4: g_collar[4].u_sram.add_stuck(-1, row, b, 1'b1);
        default: g_collar[5].u_sram.add_stuck(-1, row, b, 1'b1);
      endcase
  endfunction

  function automatic void fz_clear_faults();
    g_collar[0].u_sram.clear_stuck();
    g_collar[1].u_sram.clear_stuck();
    g_collar[2].u_sram.clear_stuck();
    g_collar[3].u_sram.clear_stuck();
    g_collar[4].u_sram.clear_stuck();
    g_collar[5].u_sram.clear_stuck();
  endfunction

  // Repair run of two passes over 64 addresses with a stuck row in collar
  // k: the first pass fails and merges spare row 0, the second passes and
  // checks it
  task automatic fz_repair(input int unsigned k, input int unsigned row);
    int unsigned c = C_CTRL[k];
    logic [31:0] st;
    logic        err;
    apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_MODE), 32'(MMODE_REPAIR), "repair setup");
    apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_PASSES), 32'd2, "repair setup");
    apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_DEPTH), 32'd64, "repair setup");
    apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_NELEM), 32'd4, "repair setup");
    for (int i = 0; i < 4; i++)
      apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_UCODE0 + 8'(4 * i)), UCODE[i], "repair setup");
    apb_expect_wr_ok(mbc(c, kd_mbist_pkg::MB_CTRL), 32'h1, "repair start");
    st = '0;
    for (int i = 0; i < 400 && !st[kd_mbist_pkg::ST_DONE_BIT]; i++) begin
      repeat (20) @(posedge clk);
      apb_rd(mbc(c, kd_mbist_pkg::MB_STATUS), st, err);
    end
    check(st[kd_mbist_pkg::ST_DONE_BIT] && !st[kd_mbist_pkg::ST_FAIL_BIT] &&
          st[kd_mbist_pkg::ST_PASS_LSB +: 4] == 1,
          $sformatf("bench: repair run of mem %0d STATUS 0x%08h, expected a pass in pass 1",
                    fz_mem_id(k), st));
    fz_set_spare(k, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, row);
    fz_rows[k][0].dirty = 1'b1;
  endtask

  // ===========================================================================
  // Fuse commands, boot and image
  // ===========================================================================
  task automatic fz_program(output logic [31:0] st);
    logic err;
    apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_CLEAR_BIT), "clear program status");
    apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_PROGRAM_BIT), "program command");
    st = '0;
    for (int i = 0; i < 2000; i++) begin
      repeat (100) @(posedge clk);
      apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), st, err);
      if (st[kd_fuse_pkg::ST_PROG_DONE_BIT] && !st[kd_fuse_pkg::ST_PROG_BUSY_BIT]) return;
    end
    fail($sformatf("program command never ended, STATUS 0x%08h", st));
  endtask

  function automatic void fz_image(output logic [31:0] image[]);
    image = new[FUSE_WORDS];
    for (int w = 0; w < int'(FUSE_WORDS); w++) image[w] = u_fuse.peek(w);
  endfunction

  task automatic fz_expect_prog(input logic [31:0] st, input kd_fuse_pkg::prog_code_e code,
                                input string what);
    logic [31:0] d;
    logic        err;
    check(st[kd_fuse_pkg::ST_PROG_DONE_BIT] &&
          st[kd_fuse_pkg::ST_PROG_ERROR_BIT] == (code != kd_fuse_pkg::PROG_OK) &&
          st[kd_fuse_pkg::ST_PROG_CODE_LSB +: 4] == code,
          $sformatf("%s: FUSE STATUS 0x%08h, expected program done with code %0d", what, st, code));
    apb_rd(glb_addr(GLB_IRQ_STATUS), d, err);
    check(d[IRQ_FUSE_PROGRAM], $sformatf("%s: IRQ_STATUS 0x%08h lacks the program cause", what, d));
    apb_expect_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'(1 << IRQ_FUSE_PROGRAM), "clear the program cause");
  endtask

  // Everything a boot shows at the ports against the walk of the fuse image.
  // A clean boot also finds no error and gives the repair kept before it.
  task automatic fz_expect_boot(input string what, input bit clean);
    logic [31:0] image [];
    ref_boot_t   r;
    ref_entry_t  applied [$];
    logic [31:0] d;
    logic        err;
    bit          bad;
    fz_image(image);
    boot_walk(image, r, applied);
    bad = r.crc_error || r.region_error;
    apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), d, err);
    check_eq(d[3:0], {r.region_error, r.crc_error, 1'b0, 1'b1}, {what, ": FUSE STATUS bits 3:0"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_BLOCKS), boot_blocks_word(r), {what, ": FUSE BLOCKS"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_NEXT_FREE), r.next_free, {what, ": FUSE NEXT_FREE"});
    apb_rd(glb_addr(GLB_IRQ_STATUS), d, err);
    check_eq(d[IRQ_FUSE_CRC], bad, {what, ": IRQ_STATUS fuse CRC cause"});
    apb_rd(glb_addr(GLB_BIST_PASS), d, err);
    check_eq(d[11:10], {!bad, 1'b1}, {what, ": BIST_PASS fuse boot ok and done"});
    check_eq(fz_set_spares, applied.size(), {what, ": SET_SPARE commands of the boot"});
    fz_reset_all();
    fz_apply(applied);
    if (clean) begin
      check(!bad, $sformatf("%s: the fuse image gives a boot error (CRC %0d, region %0d)", what,
                            r.crc_error, r.region_error));
      for (int k = 0; k < int'(NUM_COLLAR); k++) begin
        for (int i = 0; i < int'(MAX_SPARE_ROWS); i++)
          check(fz_spare_equal(fz_rows[k][i], fz_want_rows[k][i]),
                $sformatf("%s: the fuse image gives mem %0d spare row%0d state %0d target %0d, committed %0d %0d",
                          what, fz_mem_id(k), i, fz_rows[k][i].state, fz_rows[k][i].target,
                          fz_want_rows[k][i].state, fz_want_rows[k][i].target));
        for (int j = 0; j < int'(MAX_SPARE_COLS); j++)
          check(fz_spare_equal(fz_cols[k][j], fz_want_cols[k][j]),
                $sformatf("%s: the fuse image gives mem %0d spare col%0d state %0d target %0d, committed %0d %0d",
                          what, fz_mem_id(k), j, fz_cols[k][j].state, fz_cols[k][j].target,
                          fz_want_cols[k][j].state, fz_want_cols[k][j].target));
      end
    end
    fz_check_collars(what);
    apb_expect_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'hFFFF_FFFF, "clear the interrupt causes");
  endtask

  // A boot that walks a whole region reads every word of it, so the wait is
  // longer than the bench's
  task automatic fz_wait_boot();
    logic [31:0]  d;
    logic         err;
    bist_status_t bs;
    for (int i = 0; i < 1000; i++) begin
      apb_rd(glb_addr(GLB_BIST_PASS), d, err);
      bs = bist_status_t'(d[BIST_STATUS_W-1:0]);
      if (!err && bs.fuse_boot_done) return;
      repeat (50) @(posedge clk);
    end
    fail("fuse boot never finished (BIST_PASS fuse_boot_done)");
  endtask

  // Functional reset alone; the collars lose their repair and the boot runs
  task automatic fz_reboot();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (8) @(negedge clk);
    fz_set_spares = 0;
    rst_n = 1'b1;
    fz_wait_boot();
    repeat (20) @(posedge clk);
  endtask

  task automatic fz_power_on();
    u_fuse.clear_weak();
    u_fuse.repeat_pulses = 0;
    u_fuse.weak_pulses   = 0;
    fz_clear_faults();
    power_on(1'b0);
    fz_set_spares = 0;
    fz_max_read   = 0;
    u_jtag.assume_reset();
    wait_unlock(4000);
    fz_wait_boot();
    repeat (20) @(posedge clk);
  endtask

  // A spare change between the first and second walk of a program command,
  // made while the header is programmed: the collar is reset alone, or a
  // SET_SPARE put on its op bus retires its spare row 0
  task automatic fz_change_between_walks(input int unsigned k, input bit reset_collar,
                                         input int unsigned delay);
    longint unsigned rises0 = fz_prog_rises;
    int unsigned     rb0;
    wait (fz_prog_rises != rises0);
    rb0 = fz_readbacks;
    repeat (delay) @(negedge clk);
    while (mop[C_CTRL[k]].cmd != MCMD_NOP) @(negedge clk);
    check_eq(fz_readbacks, rb0, "bench: the change lands between the walks");
    if (reset_collar) begin
      collar_rst_force[k] = 1'b1;
      repeat (4) @(negedge clk);
      collar_rst_force[k] = 1'b0;
      fz_collar_reset(k);
    end else begin
      set_spare_arg_t a;
      a                 = '0;
      a.origin          = ORIGIN_SOFT;
      a.state           = SPARE_RETIRED;
      mop_forced        = '0;
      mop_forced.cmd    = MCMD_SET_SPARE;
      mop_forced.collar = COLLAR_ID_W'(C_SLOT[k]);
      mop_forced.arg    = 16'(a);
      mop_force[k]      = 1'b1;
      @(negedge clk);
      mop_force[k] = 1'b0;
      fz_set_spare(k, 1'b0, 0, SPARE_RETIRED, ORIGIN_SOFT, 0);
    end
  endtask

  // A command that commits the reference changes: the block is appended at
  // NEXT_FREE and every changed spare becomes fused and clean
  task automatic fz_expect_commit(input logic [31:0] st, input int unsigned at, input string what);
    ref_entry_t  chg [$];
    logic [31:0] blk [$];
    fz_changes(chg);
    build_block(chg, blk);
    fz_expect_prog(st, kd_fuse_pkg::PROG_OK, what);
    foreach (blk[i])
      check_eq(u_fuse.peek(at + i), blk[i], $sformatf("%s: fuse word %0d", what, at + i));
    check_eq(u_fuse.peek(at + blk.size()), 32'h0, $sformatf("%s: fuse word %0d after the block", what,
                                                               at + blk.size()));
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_NEXT_FREE), at + blk.size(), {what, ": FUSE NEXT_FREE"});
    foreach (chg[i])
      for (int k = 0; k < int'(NUM_COLLAR); k++)
        if (fz_mem_id(k) == chg[i].mem_id)
          fz_set_spare(k, chg[i].is_col, chg[i].index, chg[i].retired ? SPARE_RETIRED : SPARE_USED,
                       ORIGIN_FUSE, chg[i].target);
    fz_check_collars(what);
  endtask

  // A command that ends with an error voids the block it planned at word
  // at: its header gains bits 30, 27 and 25, nothing is committed, and
  // NEXT_FREE moves past the planned extent
  task automatic fz_expect_void(input logic [31:0] st, input kd_fuse_pkg::prog_code_e code,
                                input logic [31:0] header, input int unsigned at, input string what);
    int unsigned words = block_words(header[15:0]);
    fz_expect_prog(st, code, what);
    check_eq(u_fuse.peek(at), void_header(header), {what, ": header of the abandoned block"});
    for (int w = at + words; w < int'(FUSE_WORDS); w++)
      check_eq(u_fuse.peek(w), 32'h0, $sformatf("%s: fuse word %0d after the abandoned block", what, w));
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_NEXT_FREE), at + words, {what, ": FUSE NEXT_FREE"});
    fz_check_collars(what);
  endtask

  // ===========================================================================
  // fuse_len_overrun: headers whose length runs past the region, and some
  // that fit, ahead of a valid block at word 6
  // ===========================================================================
  // Six lengths run past word 511, four of them to word 1,024 or beyond.
  // Lengths 0, 16,160 and 16,192 fit, the last one ending at word 511.
  task automatic t_fuse_len_overrun();
    int unsigned lengths [9] = '{16'hFFFF, 16193, 32577, 40000, 49153, 20000, 0, 16160, 16192};
    for (int i = 8; i > 0; i--) begin
      int unsigned j = rnd_range(0, i);
      int unsigned t = lengths[i];
      lengths[i] = lengths[j];
      lengths[j] = t;
    end
    foreach (lengths[n]) begin
      int unsigned bits = lengths[n];
      ref_entry_t  e;
      logic [31:0] blk [$];
      logic [31:0] header;
      logic [31:0] head [$];
      logic [31:0] image [];
      ref_boot_t   r;
      ref_entry_t  applied [$];
      logic [31:0] st;
      logic        err;
      string       what = $sformatf("length %0d", bits);

      header = {8'hB5, (bits == 16'hFFFF) ? 8'h01 : 8'(rnd()), 16'(bits)};
      e.mem_id  = fz_mem_id(1);
      e.is_col  = 1'b0;
      e.index   = rnd_range(0, C_SROWS[1] - 1);
      e.retired = 1'b0;
      e.target  = rnd_range(0, C_DEPTH[1] - 1);
      build_block('{e}, blk);
      region.delete();
      region.push_back(header);
      head.push_back(header);
      region.push_back(bits == 0 ? crc32_words(head) : 32'h0);
      foreach (blk[i]) region.push_back(blk[i]);
      fz_power_on();

      fz_image(image);
      boot_walk(image, r, applied);
      $display("  %s: header 0x%08h, region error %0d, CRC error %0d, %0d entries applied", what,
               header, r.region_error, r.crc_error, applied.size());
      fz_expect_boot(what, 1'b0);
      if (r.region_error) begin
        check_eq(fz_max_read, r.last_read, {what, ": last fuse word the boot read"});
        u_apb.write(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_PROGRAM_BIT), err);
        check_eq(err, 1'b1, {what, ": program refused after the region error"});
        apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), st, err);
        check_eq(st[kd_fuse_pkg::ST_PROG_CODE_LSB +: 4], kd_fuse_pkg::PROG_ERR_CRC,
                 {what, ": code of the refused program command"});
      end
    end
  endtask

  // ===========================================================================
  // fuse_changed_retry: a change between the walks, the retry after it and
  // the boot
  // ===========================================================================
  // Row 0 retires spare row 0 of controller 0 collar 2 between the walks, so
  // the records overrun the header. Row 1 repairs that collar first and
  // resets it alone between the walks, so the records fall short.
  task automatic t_fuse_changed_retry();
    for (int v = 0; v < 2; v++) begin
      ref_entry_t  chg [$];
      logic [31:0] blk [$];
      logic [31:0] st;
      int unsigned next;
      string       what;

      region.delete();
      fz_power_on();
      fz_reset_all();
      for (int k = 2; k <= 4; k += 2) begin
        int unsigned row = rnd_range(0, 63);
        if (k == 2 && v == 0) continue;
        fz_stuck_row(k, row);
        fz_repair(k, row);
      end
      fz_check_collars("before the command");
      fz_changes(chg);
      build_block(chg, blk);

      what = $sformatf("variant %0d first command", v);
      fork
        fz_program(st);
        fz_change_between_walks(2, v == 1, rnd_range(0, 200));
      join
      fz_expect_void(st, kd_fuse_pkg::PROG_ERR_CHANGED, blk[0], REF_REGION_BASE, what);
      next = REF_REGION_BASE + block_words(blk[0][15:0]);

      what = $sformatf("variant %0d retry", v);
      fz_program(st);
      fz_expect_commit(st, next, what);
      check_eq(u_fuse.repeat_pulses, 0, {what, ": pulses on fuse bits already blown"});

      fz_keep();
      fz_reboot();
      fz_expect_boot($sformatf("variant %0d boot", v), 1'b1);
    end
  endtask

  // ===========================================================================
  // fuse_void_recover: a failed command, a functional reset, and repair
  // stored again
  // ===========================================================================
  // Row 0 has a payload bit that does not blow (word 5 bit 0), so the command
  // ends PROG_ERR_VERIFY. Row 1 retires a spare between the walks, so it ends
  // PROG_ERR_CHANGED.
  task automatic t_fuse_void_recover();
    for (int v = 0; v < 2; v++) begin
      int unsigned row3 = rnd_range(0, 63);
      int unsigned row9 = rnd_range(0, 63);
      ref_entry_t  chg [$];
      logic [31:0] blk [$];
      logic [31:0] st;
      string       what;

      region.delete();
      fz_power_on();
      fz_reset_all();
      fz_stuck_row(3, row3);
      fz_repair(3, row3);
      fz_changes(chg);
      build_block(chg, blk);

      what = $sformatf("variant %0d failed command", v);
      if (v == 0) begin
        check(blk[1][0] == 1'b1, "bench: fuse word 5 bit 0 of the block is a one");
        u_fuse.set_weak_bit(REF_REGION_BASE + 1, 0);
        fz_program(st);
        check(u_fuse.weak_pulses != 0, "bench: the weak bit was pulsed");
        fz_expect_void(st, kd_fuse_pkg::PROG_ERR_VERIFY, blk[0], REF_REGION_BASE, what);
      end else begin
        fork
          fz_program(st);
          fz_change_between_walks(2, 1'b0, rnd_range(0, 200));
        join
        fz_expect_void(st, kd_fuse_pkg::PROG_ERR_CHANGED, blk[0], REF_REGION_BASE, what);
      end

      // Nothing is committed, and the reset frees every spare
      fz_reset_all();
      fz_keep();
      fz_reboot();
      fz_expect_boot($sformatf("variant %0d boot after the failed command", v), 1'b1);

      // The stuck row is still there, and controller 2 collar 9 gains one
      fz_repair(3, row3);
      fz_stuck_row(5, row9);
      fz_repair(5, row9);
      expect_bist(16'h0C55, $sformatf("variant %0d repair runs after the boot", v));
      what = $sformatf("variant %0d new command", v);
      fz_program(st);
      fz_expect_commit(st, REF_REGION_BASE + block_words(blk[0][15:0]), what);
      check_eq(u_fuse.repeat_pulses, 0, {what, ": pulses on fuse bits already blown"});

      fz_keep();
      fz_reboot();
      fz_expect_boot($sformatf("variant %0d boot after the new command", v), 1'b1);
    end
  endtask

  // ===========================================================================
  // Macro strobe monitor
  // ===========================================================================
  // Strobes are sampled at the rising edge, as the macro model samples them,
  // so a strobe that a reset ends in cycle c is low in the sample of cycle c.
  typedef struct {
    longint unsigned start;
    int unsigned     width;
    int unsigned     addr;
    int unsigned     bitpos;
  } fr_pulse_t;

  bit                 fr_on          = 1'b0;
  int unsigned        fr_t_read      = kd_fuse_pkg::T_READ_DEFAULT;
  int unsigned        fr_t_pulse     = kd_fuse_pkg::T_PULSE_DEFAULT;
  logic               fr_read_q      = 1'b0;
  logic               fr_prog_q      = 1'b0;
  longint unsigned    fr_read_start  = 0;
  fr_pulse_t          fr_prog_now;
  fr_pulse_t          fr_pulses [$];
  bit                 fr_after_reset = 1'b0;
  longint unsigned    fr_reset_last  = 0;
  longint unsigned    fr_first_cycle = 0;
  int unsigned        fr_first_gap   = 0;
  bit                 fr_first_read  = 1'b0;
  logic [FUSE_AW-1:0] fr_first_addr  = '0;

  always @(posedge clk) begin
    bit in_reset;
    bit read_rise;
    bit prog_rise;
    in_reset  = rst_n !== 1'b1 || por_n !== 1'b1;
    read_rise = fuse_read === 1'b1 && fr_read_q !== 1'b1;
    prog_rise = fuse_prog === 1'b1 && fr_prog_q !== 1'b1;

    if (fr_on && in_reset && (fuse_read !== 1'b0 || fuse_prog !== 1'b0))
      fail($sformatf("o_fuse_read %b o_fuse_prog %b while a reset pin is low, expected both low",
                     fuse_read, fuse_prog));

    // Strobe widths
    if (fuse_prog !== 1'b1 && fr_prog_q === 1'b1) begin
      fr_prog_now.width = int'(cycle - fr_prog_now.start);
      if (fr_on && !in_reset && fr_prog_now.width != fr_t_pulse)
        fail($sformatf("pulse on word %0d bit %0d: expected %0d cycles, seen %0d", fr_prog_now.addr,
                       fr_prog_now.bitpos, fr_t_pulse, fr_prog_now.width));
      fr_pulses.push_back(fr_prog_now);
    end
    if (fuse_read !== 1'b1 && fr_read_q === 1'b1) begin
      if (fr_on && !in_reset && cycle - fr_read_start != fr_t_read)
        fail($sformatf("read ending in cycle %0d: expected %0d cycles, seen %0d", cycle, fr_t_read,
                       cycle - fr_read_start));
    end

    // First access after a reset
    if ((read_rise || prog_rise) && fr_after_reset) begin
      fr_after_reset = 1'b0;
      fr_first_cycle = cycle;
      fr_first_gap   = int'(cycle - fr_reset_last - 1);
      fr_first_read  = read_rise;
      fr_first_addr  = fuse_addr;
      if (fr_on && fr_first_gap < kd_fuse_pkg::T_RECOVER_DEFAULT)
        fail($sformatf("first macro access after the reset (cycle %0d, last reset cycle %0d): expected at least %0d idle cycles after the release, seen %0d",
                       cycle, fr_reset_last, kd_fuse_pkg::T_RECOVER_DEFAULT, fr_first_gap));
    end
    if (prog_rise) fr_prog_now = '{cycle, 0, int'(fuse_addr), int'(fuse_bit)};
    if (read_rise) fr_read_start = cycle;

    // Timing defaults at reset
    if (in_reset) begin
      fr_after_reset = 1'b1;
      fr_reset_last  = cycle;
      fr_t_read      = kd_fuse_pkg::T_READ_DEFAULT;
      fr_t_pulse     = kd_fuse_pkg::T_PULSE_DEFAULT;
      if (fr_on) u_fuse.set_recover_min(kd_fuse_pkg::T_RECOVER_DEFAULT);
    end
    fr_read_q = fuse_read;
    fr_prog_q = fuse_prog;
  end

  // ===========================================================================
  // Reset placements over a program pulse
  // ===========================================================================
  localparam int unsigned FR_COLLAR = 3;
  localparam int unsigned FR_TARGET = 77;
  localparam int unsigned FR_WORD   = REF_REGION_BASE + 1;

  typedef struct {
    bit          por;
    int unsigned pulse;
    int unsigned offset;
    int unsigned length;
    bit          timing;
  } fr_place_t;

  // Controller 0 collar 3 takes spare row 0 on row 77 from a SET_SPARE on
  // its op bus, and a passing March run on controller 0 marks it checked
  task automatic fr_changed_spare();
    set_spare_arg_t a;
    logic [31:0]    st;
    logic [31:0]    v;
    rb_spare_t      s;
    a        = '0;
    a.origin = ORIGIN_SOFT;
    a.state  = SPARE_USED;
    @(negedge clk);
    while (mop[C_CTRL[FR_COLLAR]].cmd != MCMD_NOP) @(negedge clk);
    mop_forced           = '0;
    mop_forced.cmd       = MCMD_SET_SPARE;
    mop_forced.collar    = COLLAR_ID_W'(C_SLOT[FR_COLLAR]);
    mop_forced.addr      = MEM_ADDR_W'(FR_TARGET);
    mop_forced.arg       = 16'(a);
    mop_force[FR_COLLAR] = 1'b1;
    @(negedge clk);
    mop_force[FR_COLLAR] = 1'b0;
    fz_set_spare(FR_COLLAR, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, FR_TARGET);

    apb_expect_wr_ok(mb(kd_mbist_pkg::MB_MODE), 32'(MMODE_MARCH), "March setup");
    march_setup(64, 4);
    march_start();
    march_wait(st);
    check(!st[kd_mbist_pkg::ST_FAIL_BIT], $sformatf("bench: March run STATUS 0x%08h fails", st));
    fz_rows[FR_COLLAR][0].dirty = 1'b1;

    fz_readback(FR_COLLAR, RB_SPARE_ROW0, v);
    s = rb_spare_t'(v);
    check(s.state == SPARE_USED && s.origin == ORIGIN_SOFT && s.dirty && s.target == FR_TARGET,
          $sformatf("changed spare: read-back 0x%08h, expected used, soft, dirty, target %0d", v,
                    FR_TARGET));
  endtask

  // One placement: a blank array and a boot, the changed spare, a program
  // command, and a reset pin low at a cycle of a pulse on word 5 or of its
  // recovery. Everything the boot after the reset shows is then checked.
  task automatic fr_place(input fr_place_t pl);
    string           pin;
    string           note;
    string           what;
    ref_entry_t      chg [$];
    logic [31:0]     blk [$];
    logic [31:0]     image [];
    logic [31:0]     expect_image [];
    ref_boot_t       r;
    ref_entry_t      applied [$];
    logic [31:0]     d;
    logic            err;
    logic            prog_q;
    int unsigned     index;
    int unsigned     seen;
    int unsigned     bitpos;
    int unsigned     cuts0;
    int unsigned     cuts;
    int unsigned     pulse_len;
    longint unsigned start;
    longint unsigned cut_cycle;
    longint unsigned release_cycle;
    fr_pulse_t       last;
    bit              found;

    // Blank array and a clean boot
    for (int w = 0; w < int'(FUSE_WORDS); w++) u_fuse.preload(w, '0);
    fz_reboot();
    apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), d, err);
    check_eq(d[3:0], 4'b0001, "boot of a blank array: FUSE STATUS bits 3:0");
    fz_reset_all();
    fr_changed_spare();
    fz_changes(chg);
    build_block(chg, blk);
    check_eq(blk.size(), 3, "bench: words of the block of one changed spare");
    index = pl.pulse % $countones(blk[1]);

    // Timing registers away from their defaults, which the reset restores
    pin       = pl.por ? "i_por_n" : "i_rst_n";
    note      = "";
    pulse_len = kd_fuse_pkg::T_PULSE_DEFAULT;
    if (pl.timing) begin
      note      = ", T_READ 2, T_PULSE 40, T_RECOVER 1";
      pulse_len = 40;
      apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_T_READ), 32'd2, "T_READ");
      apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_T_PULSE), 32'(pulse_len), "T_PULSE");
      apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_T_RECOVER), 32'd1, "T_RECOVER");
      fr_t_read  = 2;
      fr_t_pulse = pulse_len;
      u_fuse.set_recover_min(1);
    end
    what = $sformatf("%s low %0d cycles at cycle %0d of pulse %0d on word %0d%s", pin, pl.length,
                     pl.offset, index, FR_WORD, note);

    // Program command up to the chosen pulse
    fr_pulses.delete();
    cuts0 = u_fuse.cut_pulses;
    apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_CLEAR_BIT), "clear program status");
    apb_expect_wr_ok(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_PROGRAM_BIT), "program command");
    seen   = 0;
    prog_q = 1'b0;
    found  = 1'b0;
    for (int i = 0; i < 50_000 && !found; i++) begin
      @(negedge clk);
      if (fuse_prog === 1'b1 && !prog_q && fuse_addr == FR_WORD) begin
        if (seen == index) found = 1'b1;
        seen++;
      end
      prog_q = fuse_prog === 1'b1;
    end
    if (!found) begin
      fail($sformatf("%s: pulse %0d on word %0d never came, %0d seen", what, index, FR_WORD, seen));
      return;
    end
    start  = cycle;
    bitpos = fuse_bit;
    check(blk[1][bitpos], $sformatf("%s: pulse on word %0d bit %0d, which is a zero of the block",
                                    what, FR_WORD, bitpos));

    // Reset
    repeat (pl.offset) @(negedge clk);
    cut_cycle = cycle;
    if (pl.por) por_n = 1'b0;
    else rst_n = 1'b0;
    fz_set_spares = 0;
    repeat (pl.length) @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    release_cycle = cycle;

    // Access in the first cycle after the release
    if (pl.por) begin
      apb_rd(glb_addr(GLB_BIST_PASS), d, err);
      check_eq({err, d[10]}, 2'b00, {what, ": PSLVERR and fuse_boot_done of BIST_PASS right after the release"});
      u_jtag.assume_reset();
      wait_unlock(4000);
    end else begin
      apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), d, err);
      check_eq({err, d[kd_fuse_pkg::ST_BOOT_DONE_BIT]}, 2'b00,
               {what, ": PSLVERR and boot done of FUSE STATUS right after the release"});
    end
    fz_wait_boot();
    repeat (20) @(posedge clk);

    // First access of the boot, and the cycle figure
    apb_rd(fu(kd_fuse_pkg::FUSE_BOOT_CYCLES), d, err);
    $display("  %s: reset in cycles %0d to %0d, first read of word %0d in cycle %0d, %0d cycles after the release, BOOT_CYCLES %0d",
             what, cut_cycle, release_cycle - 1, fr_first_addr, fr_first_cycle, fr_first_gap, d);
    check(fr_first_read && fr_first_addr < LIFECYCLE_COPIES,
          $sformatf("%s: first macro access after the reset: expected a read of a lifecycle copy, seen %s of word %0d",
                    what, fr_first_read ? "a read" : "a pulse", fr_first_addr));
    check(fr_first_cycle >= release_cycle + kd_fuse_pkg::T_RECOVER_DEFAULT,
          $sformatf("%s: first read in cycle %0d, expected cycle %0d or later (release in cycle %0d)",
                    what, fr_first_cycle, release_cycle + kd_fuse_pkg::T_RECOVER_DEFAULT, release_cycle));

    // Chosen pulse, ended at once by the reset
    last  = '{0, 0, 0, 0};
    found = 1'b0;
    foreach (fr_pulses[i])
      if (fr_pulses[i].start == start) begin
        last  = fr_pulses[i];
        found = 1'b1;
      end
    if (pl.offset == 0) begin
      check(!found, $sformatf("%s: the pulse reset in its first cycle is seen for %0d cycles",
                              what, last.width));
    end else begin
      check(found && last.addr == FR_WORD && last.bitpos == bitpos &&
            last.width == ((pl.offset < pulse_len) ? pl.offset : pulse_len),
            $sformatf("%s: pulse from cycle %0d: expected %0d cycles on word %0d bit %0d, seen %0d cycles on word %0d bit %0d",
                      what, start, (pl.offset < pulse_len) ? pl.offset : pulse_len, FR_WORD, bitpos,
                      last.width, last.addr, last.bitpos));
    end
    foreach (fr_pulses[i])
      check(fr_pulses[i].start == start || fr_pulses[i].start + fr_pulses[i].width < cut_cycle,
            $sformatf("%s: pulse on word %0d bit %0d from cycle %0d after the reset", what,
                      fr_pulses[i].addr, fr_pulses[i].bitpos, fr_pulses[i].start));

    // Block as far as it was programmed. A bit is blown when its pulse
    // reached the model's minimum width.
    expect_image = new[FUSE_WORDS];
    foreach (expect_image[w]) expect_image[w] = '0;
    cuts = 0;
    foreach (fr_pulses[i]) begin
      int unsigned a = fr_pulses[i].addr;
      check(a >= REF_REGION_BASE && a < REF_REGION_BASE + blk.size() &&
            blk[a - REF_REGION_BASE][fr_pulses[i].bitpos],
            $sformatf("%s: pulse on word %0d bit %0d, which is not a one of the block", what, a,
                      fr_pulses[i].bitpos));
      if (fr_pulses[i].width >= u_fuse.PULSE_MIN) expect_image[a][fr_pulses[i].bitpos] = 1'b1;
      else cuts++;
    end
    check_eq(u_fuse.cut_pulses - cuts0, cuts, {what, ": pulses the macro model counts as cut"});
    fz_image(image);
    check_eq(image[REF_REGION_BASE], blk[0], {what, ": header word"});
    foreach (image[w])
      check_eq(image[w], expect_image[w], $sformatf("%s: fuse word %0d", what, w));

    // Boot of the partial block
    boot_walk(image, r, applied);
    check(r.crc_error && !r.region_error && r.found == 1 && r.failed == 1 && r.applied == 0 &&
          r.next_free == REF_REGION_BASE + blk.size(),
          $sformatf("%s: the partial block walks with CRC error %0d, region error %0d, found %0d, failed %0d, next free %0d",
                    what, r.crc_error, r.region_error, r.found, r.failed, r.next_free));
    apb_expect_rd(glb_addr(GLB_LOCK), 32'h0, {what, ": LOCK"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_LIFECYCLE), 32'h7, {what, ": FUSE LIFECYCLE"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_T_READ), kd_fuse_pkg::T_READ_DEFAULT, {what, ": FUSE T_READ"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_T_PULSE), kd_fuse_pkg::T_PULSE_DEFAULT, {what, ": FUSE T_PULSE"});
    apb_expect_rd(fu(kd_fuse_pkg::FUSE_T_RECOVER), kd_fuse_pkg::T_RECOVER_DEFAULT, {what, ": FUSE T_RECOVER"});

    // Interrupt at the port
    check_eq(irq, 1'b0, {what, ": o_irq with every cause disabled"});
    apb_expect_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'(1 << IRQ_FUSE_CRC), "enable the fuse CRC cause");
    repeat (3) @(posedge clk);
    check_eq(irq, 1'b1, {what, ": o_irq with the fuse CRC cause enabled"});
    apb_expect_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0, "disable the fuse CRC cause");
    fz_expect_boot(what, 1'b0);

    // Programming stays refused while the CRC error is sticky
    u_apb.write(fu(kd_fuse_pkg::FUSE_CTRL), 32'(1 << kd_fuse_pkg::CTRL_PROGRAM_BIT), err);
    check_eq(err, 1'b1, {what, ": PSLVERR of the program command after the boot"});
    apb_rd(fu(kd_fuse_pkg::FUSE_STATUS), d, err);
    check_eq(d[kd_fuse_pkg::ST_PROG_CODE_LSB +: 4], kd_fuse_pkg::PROG_ERR_CRC,
             {what, ": code of the refused program command"});
  endtask

  task automatic fr_start();
    u_fuse.allow_cut(1'b1);
    u_fuse.set_recover_min(kd_fuse_pkg::T_RECOVER_DEFAULT);
    region.delete();
    fz_power_on();
    fr_on = 1'b1;
  endtask

  // ===========================================================================
  // fuse_reset_recover: a functional reset over a pulse on word 5 and its
  // recovery
  // ===========================================================================
  // The first placement is the reported one, 2 cycles inside a pulse. The
  // sweep takes the first, middle and last cycles of a pulse and every
  // recovery cycle. Each place gets two reset lengths of 1 to 4 cycles,
  // rotated by the seed, so two consecutive seeds cover every pair.
  task automatic t_fuse_reset_recover();
    int unsigned offsets [$];
    int unsigned pulse = kd_fuse_pkg::T_PULSE_DEFAULT;
    fr_start();
    fr_place('{1'b0, rnd(), rnd_range(1, pulse - 1), 2, 1'b0});
    offsets = '{0, pulse / 2, pulse - 1};
    for (int i = 0; i < int'(kd_fuse_pkg::T_RECOVER_DEFAULT); i++) offsets.push_back(pulse + i);
    foreach (offsets[i])
      for (int j = 0; j < 2; j++)
        fr_place('{1'b0, rnd(), offsets[i], 1 + (i + 2 * (seed % 2) + j) % 4, 1'b0});
    fr_place('{1'b0, rnd(), rnd_range(1, 40), rnd_range(1, 4), 1'b1});
  endtask

  // ===========================================================================
  // fuse_por_recover: a power-on reset over a pulse on word 5 and its
  // recovery
  // ===========================================================================
  task automatic t_fuse_por_recover();
    int unsigned pulse = kd_fuse_pkg::T_PULSE_DEFAULT;
    fr_start();
    fr_place('{1'b1, rnd(), 0, 1, 1'b0});
    fr_place('{1'b1, rnd(), pulse / 2, 2, 1'b0});
    fr_place('{1'b1, rnd(), pulse - 1, 4, 1'b0});
    fr_place('{1'b1, rnd(), pulse, 3, 1'b0});
    fr_place('{1'b1, rnd(), pulse + 7, 1, 1'b0});
    fr_place('{1'b1, rnd(), 40, rnd_range(1, 4), 1'b1});
  endtask
