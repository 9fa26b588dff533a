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
