// =============================================================================
// kd_mem_tests.svh : memory BIST and repair tests of the quadrant
// =============================================================================

  typedef logic [11:0] uc_t;

  bit ref_flip = 1'b0;

  typedef struct {
    int unsigned pass;
    int unsigned seq;
    int unsigned elem;
    int unsigned op;
    int unsigned addr;
    logic [31:0] mask;
  } xlog_t;

  // ===========================================================================
  // Resets
  // ===========================================================================
  task automatic power_up();
    por_n = 1'b0;
    rst_n = 1'b0;
    cycles(8);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wait (func_rst_n === 1'b1);
    cycles(4);
  endtask

  // Functional reset alone; the fuse controller boots again
  task automatic reboot();
    @(negedge clk);
    rst_n = 1'b0;
    cycles(8);
    @(negedge clk);
    rst_n = 1'b1;
    cycles(2);
    wait (func_rst_n === 1'b1);
    cycles(4);
  endtask

  // ===========================================================================
  // Algorithms
  // ===========================================================================
  function automatic uc_t el(input march_order_e order, input int n, input march_op_e o0,
                             input march_op_e o1 = MOP_W0, input march_op_e o2 = MOP_W0,
                             input march_op_e o3 = MOP_W0);
    uc_t u;
    u = '0;
    u[1:0]   = order;
    u[3:2]   = 2'(n - 1);
    u[5:4]   = o0;
    u[7:6]   = (n > 1) ? o1 : MOP_W0;
    u[9:8]   = (n > 2) ? o2 : MOP_W0;
    u[11:10] = (n > 3) ? o3 : MOP_W0;
    return u;
  endfunction

  typedef enum int unsigned {
    ALG_MARCH_CM = 0,
    ALG_MARCH_A  = 1,
    ALG_MARCH_Y  = 2,
    ALG_MATS_P   = 3
  } alg_e;

  function automatic void algorithm(input alg_e a, output uc_t u[16], output int unsigned n);
    foreach (u[i]) u[i] = '0;
    case (a)
      ALG_MARCH_CM: begin
        u[0] = el(ORDER_EITHER, 1, MOP_W0);
        u[1] = el(ORDER_UP, 2, MOP_R0, MOP_W1);
        u[2] = el(ORDER_UP, 2, MOP_R1, MOP_W0);
        u[3] = el(ORDER_DOWN, 2, MOP_R0, MOP_W1);
        u[4] = el(ORDER_DOWN, 2, MOP_R1, MOP_W0);
        u[5] = el(ORDER_EITHER, 1, MOP_R0);
        n = 6;
      end
      ALG_MARCH_A: begin
        u[0] = el(ORDER_EITHER, 1, MOP_W0);
        u[1] = el(ORDER_UP, 4, MOP_R0, MOP_W1, MOP_W0, MOP_W1);
        u[2] = el(ORDER_UP, 3, MOP_R1, MOP_W0, MOP_W1);
        u[3] = el(ORDER_DOWN, 4, MOP_R1, MOP_W0, MOP_W1, MOP_W0);
        u[4] = el(ORDER_DOWN, 3, MOP_R0, MOP_W1, MOP_W0);
        n = 5;
      end
      ALG_MARCH_Y: begin
        u[0] = el(ORDER_EITHER, 1, MOP_W0);
        u[1] = el(ORDER_UP, 3, MOP_R0, MOP_W1, MOP_R1);
        u[2] = el(ORDER_DOWN, 3, MOP_R1, MOP_W0, MOP_R0);
        u[3] = el(ORDER_EITHER, 1, MOP_R0);
        n = 4;
      end
      default: begin
        u[0] = el(ORDER_EITHER, 1, MOP_W0);
        u[1] = el(ORDER_UP, 2, MOP_R0, MOP_W1);
        u[2] = el(ORDER_DOWN, 2, MOP_R1, MOP_W0);
        n = 3;
      end
    endcase
  endfunction

  // ===========================================================================
  // Run setup and reference prediction
  // ===========================================================================
  uc_t         run_uc    [NUM_MBIST][16];
  int unsigned run_nelem [NUM_MBIST];
  int unsigned run_depth [NUM_MBIST];
  background_e run_bg    [NUM_MBIST];
  kd_mem_img   ref_img   [NUM_MEMS];
  mfail_t      mem_fails [NUM_MEMS][$];
  xlog_t       exp_log   [NUM_MBIST][$];

  task automatic setup(input int unsigned c, input mbist_mode_e mode, input int unsigned depth,
                       input background_e bg, input alg_e a, input int unsigned passes = 1);
    algorithm(a, run_uc[c], run_nelem[c]);
    run_depth[c] = depth;
    run_bg[c]    = bg;
    wr(mb(c, MB_MODE), 32'(mode));
    wr(mb(c, MB_PASSES), passes);
    wr(mb(c, MB_DEPTH), depth);
    wr(mb(c, MB_BG), 32'(bg));
    wr(mb(c, MB_NELEM), run_nelem[c]);
    for (int e = 0; e < int'(run_nelem[c]); e++) wr(mb(c, MB_UCODE0 + 8'(4 * e)), 32'(run_uc[c][e]));
  endtask

  // Copies every image of controller c as the run starts from it
  function automatic void ref_snapshot(input int unsigned c);
    exp_log[c] = {};
    for (int k = 0; k < int'(COLLARS_PER_MBIST); k++) begin
      int unsigned id = c * COLLARS_PER_MBIST + k;
      ref_img[id] = imgs[id].clone();
      mem_fails[id] = {};
    end
  endfunction

  // One pass of controller c with the given selects (current ones by default)
  function automatic void ref_pass(input int unsigned c, input int unsigned pass,
                                   input bit use_cur = 1'b1, input sel_t sel_of [NUM_MEMS] = '{default: '0});
    logic [31:0] mask_at [int unsigned];
    for (int k = 0; k < int'(COLLARS_PER_MBIST); k++) begin
      int unsigned id = c * COLLARS_PER_MBIST + k;
      mfail_t      f[$];
      march_ref(ref_img[id], use_cur ? imgs[id].cur_sel : sel_of[id], run_uc[c], run_nelem[c],
                run_depth[c], run_bg[c], f);
      foreach (f[i]) begin
        mem_fails[id].push_back(f[i]);
        if (!mask_at.exists(f[i].seq)) mask_at[f[i].seq] = '0;
        mask_at[f[i].seq][k] = 1'b1;
      end
    end
    foreach (mask_at[s]) begin
      xlog_t x;
      x.pass = pass;
      x.seq  = s;
      x.mask = mask_at[s];
      // Decode the element, operation and address from the issue index
      begin
        int unsigned rest = s;
        for (int e = 0; e < int'(run_nelem[c]); e++) begin
          int unsigned nops = run_uc[c][e][3:2] + 1;
          if (rest < nops * run_depth[c]) begin
            int unsigned i = rest / nops;
            x.elem = e;
            x.op   = rest % nops;
            x.addr = (run_uc[c][e][1:0] == ORDER_DOWN) ? run_depth[c] - 1 - i : i;
            break;
          end
          rest -= nops * run_depth[c];
        end
      end
      exp_log[c].push_back(x);
    end
  endfunction

  task automatic start(input int unsigned c);
    wr(mb(c, MB_CTRL), 32'(1 << CTRL_START_BIT));
  endtask

  task automatic wait_done(input int unsigned c, output logic [31:0] st);
    do begin
      cycles(32);
      rd(mb(c, MB_STATUS), st);
    end while (!st[ST_DONE_BIT]);
  endtask

  // Compares the log, FAIL_MASK, LOG_OVF and STATUS with the reference
  task automatic check_log(input int unsigned c, input string tag, input int exp_fail = -1);
    logic [31:0] st;
    logic [31:0] v;
    logic [31:0] fm;
    int unsigned n = exp_log[c].size();
    int unsigned kept = (n > MLOG_DEPTH) ? MLOG_DEPTH : n;
    // +ref_flip corrupts the reference on purpose, to show the checks fire
    if (ref_flip && n != 0) exp_log[c][0].mask ^= 32'h1;
    fm = '0;
    foreach (exp_log[c][i]) fm |= exp_log[c][i].mask;
    $display("  %s ctrl %0d: reference %0d failing reads, %0d logged, FAIL_MASK 0x%08h", tag, c, n, kept, fm);
    rd(mb(c, MB_STATUS), st);
    chk(st[ST_DONE_BIT] && !st[ST_RUNNING_BIT], $sformatf("%s ctrl %0d STATUS 0x%08h not done", tag, c, st));
    if (exp_fail < 0) exp_fail = (n != 0);
    chk(st[ST_FAIL_BIT] == exp_fail[0], $sformatf("%s ctrl %0d STATUS fail %b expected %b (mbist.rst 1.4)",
                                                  tag, c, st[ST_FAIL_BIT], exp_fail[0]));
    chk(st[21:16] == kept, $sformatf("%s ctrl %0d log entries %0d expected %0d (mbist.rst 1.5)",
                                     tag, c, st[21:16], kept));
    rd(mb(c, MB_FAIL_MASK), v);
    chk(v == fm, $sformatf("%s ctrl %0d FAIL_MASK 0x%08h expected 0x%08h", tag, c, v, fm));
    rd(mb(c, MB_LOG_OVF), v);
    chk(v == n - kept, $sformatf("%s ctrl %0d LOG_OVF %0d expected %0d", tag, c, v, n - kept));
    for (int i = 0; i < int'(kept); i++) begin
      xlog_t x = exp_log[c][i];
      logic [31:0] tagw;
      logic [31:0] exp_tag;
      exp_tag = '0;
      exp_tag[13:0]  = 14'(x.addr);
      exp_tag[17:16] = 2'(x.op);
      exp_tag[23:20] = 4'(x.elem);
      exp_tag[27:24] = 4'(x.pass);
      exp_tag[31]    = 1'b1;
      rd(mb(c, MB_LOG_TAG), tagw);
      rd(mb(c, MB_LOG_MASK), v);
      chk(tagw == exp_tag && v == x.mask,
          $sformatf("%s ctrl %0d log %0d: tag 0x%08h mask 0x%08h, expected tag 0x%08h mask 0x%08h (pass %0d elem %0d op %0d addr %0d)",
                    tag, c, i, tagw, v, exp_tag, x.mask, x.pass, x.elem, x.op, x.addr));
      wr(mb(c, MB_LOG_POP), 1);
    end
    rd(mb(c, MB_LOG_TAG), v);
    chk(!v[31], $sformatf("%s ctrl %0d log not empty after %0d pops", tag, c, kept));
  endtask

  // Read-back of one word of one collar
  task automatic readback(input int unsigned id, input rb_index_e idx, output logic [31:0] v);
    int unsigned c = id / COLLARS_PER_MBIST;
    int unsigned k = id % COLLARS_PER_MBIST;
    logic [31:0] s;
    wr(mb(c, MB_RB_SEL), (k << RBSEL_COLLAR_LSB) | 32'(idx));
    rd(mb(c, MB_RB_SEL), s);
    chk(!s[RBSEL_TIMEOUT_BIT], $sformatf("read-back mem %0d word %0d timed out", id, idx));
    rd(mb(c, MB_RB_DATA), v);
  endtask

  // Repair register as read back
  task automatic read_repair(input int unsigned id, output rrepair_t r);
    logic [31:0] v;
    r = repair_free();
    for (int i = 0; i < int'(MAX_SPARE_ROWS); i++) begin
      readback(id, rb_index_e'(RB_SPARE_ROW0 + i), v);
      r.rows[i].state  = spare_state_e'(v[17:16]);
      r.rows[i].origin = spare_origin_e'(v[18]);
      r.rows[i].dirty  = v[19];
      r.rows[i].target = v[13:0];
    end
    for (int j = 0; j < int'(MAX_SPARE_COLS); j++) begin
      readback(id, rb_index_e'(RB_SPARE_COL0 + j), v);
      r.cols[j].state  = spare_state_e'(v[17:16]);
      r.cols[j].origin = spare_origin_e'(v[18]);
      r.cols[j].dirty  = v[19];
      r.cols[j].target = v[13:0];
    end
  endtask

  // ===========================================================================
  // Fault injection
  // ===========================================================================
  function automatic int unsigned lim(input int unsigned id, input int unsigned depth);
    return (imgs[id].depth < depth) ? imgs[id].depth : depth;
  endfunction

  function automatic fault_t make_fault(input int unsigned id, input fault_kind_e kind,
                                        input int unsigned depth);
    fault_t      f;
    int unsigned rows = lim(id, depth);
    int unsigned w    = imgs[id].width;
    f        = '0;
    f.kind   = kind;
    f.victim = main_cell($urandom() % rows, $urandom() % w);
    f.rise   = $urandom() % 2;
    f.val    = $urandom() % 2;
    f.row    = $urandom() % rows;
    f.row2   = (f.row + 1 + $urandom() % (rows - 1)) % rows;
    // Aggressor in another row, so the coupling is seen with solid data
    f.aggr   = main_cell(f.row2, $urandom() % w);
    f.victim.row = f.row;
    return f;
  endfunction

  function automatic void clear_faults();
    for (int m = 0; m < int'(NUM_MEMS); m++) imgs[m].faults = {};
  endfunction

  // ===========================================================================
  // Test: March algorithms and every fault class
  // ===========================================================================
  task automatic t_march();
    alg_e        algs [4] = '{ALG_MARCH_CM, ALG_MARCH_A, ALG_MARCH_Y, ALG_MATS_P};
    background_e bgs  [4] = '{BG_SOLID, BG_CHECKERBOARD, BG_ROW_STRIPE, BG_COL_STRIPE};
    power_up();
    for (int r = 0; r < 4; r++) begin
      int unsigned kind = 0;
      int unsigned faulty [$];
      clear_faults();
      // Every fault class appears in every run, spread over the controllers
      for (int i = 0; i < int'(NUM_FAULT_KINDS) + 3; i++) begin
        int unsigned c  = i % NUM_MBIST;
        int unsigned id = c * COLLARS_PER_MBIST + ($urandom() % COLLARS_PER_MBIST);
        fault_t f = make_fault(id, fault_kind_e'(kind % NUM_FAULT_KINDS), 256);
        imgs[id].faults.push_back(f);
        faulty.push_back(id);
        if (r == 0) $display("  run %0d mem %0d: %s", r, id, fault_str(f));
        kind++;
      end
      for (int c = 0; c < int'(NUM_MBIST); c++) begin
        setup(c, MMODE_MARCH, 256, bgs[(r + c) % 4], algs[r]);
        ref_snapshot(c);
        ref_pass(c, 0);
      end
      for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
      for (int c = 0; c < int'(NUM_MBIST); c++) begin
        logic [31:0] st;
        wait_done(c, st);
        check_log(c, $sformatf("%s", algs[r].name()));
      end
      // Every injected fault is seen by March C- on a solid background
      if (r == 0)
        foreach (faulty[i]) chk(mem_fails[faulty[i]].size() != 0,
                                $sformatf("reference: fault in mem %0d not detected", faulty[i]));
    end
  endtask

  // ===========================================================================
  // Test: analyser verdicts, apply, coverage, retest
  // ===========================================================================
  int unsigned map_kind [NUM_MEMS];

  function automatic void inject_map(input int unsigned id, input int unsigned kind,
                                     input int unsigned depth);
    int unsigned rows = lim(id, depth);
    int unsigned w    = imgs[id].width;
    int unsigned sr   = imgs[id].spare_rows;
    int unsigned sc   = imgs[id].spare_cols;
    fault_t      f;
    f = '0;
    case (kind % 5)
      0: begin  // a few scattered cells
        for (int i = 0; i < 3; i++) begin
          f.kind = ($urandom() % 2) ? F_SA0 : F_SA1;
          f.victim = main_cell($urandom() % rows, $urandom() % w);
          imgs[id].faults.push_back(f);
        end
      end
      1: begin  // one row with many bits
        int unsigned r = $urandom() % rows;
        for (int i = 0; i < 4; i++) begin
          f.kind = F_SA1;
          f.victim = main_cell(r, (i * 3 + 1) % w);
          imgs[id].faults.push_back(f);
        end
      end
      2: begin  // one column over many rows
        int unsigned b = $urandom() % w;
        for (int i = 0; i < 6; i++) begin
          f.kind = F_SA0;
          f.victim = main_cell((i * 7 + 3) % rows, b);
          imgs[id].faults.push_back(f);
        end
      end
      3: begin  // unrepairable: more rows and columns than spares
        for (int i = 0; i < int'(sr + 1); i++)
          for (int j = 0; j < int'(sc + 1); j++) begin
            f.kind = F_SA1;
            f.victim = main_cell((i * 5 + 2) % rows, (j * 2 + i * 3) % w);
            imgs[id].faults.push_back(f);
          end
      end
      default: begin  // decoder and coupling
        imgs[id].faults.push_back(make_fault(id, F_AF_WRONG, depth));
        imgs[id].faults.push_back(make_fault(id, F_CF_ID, depth));
      end
    endcase
  endfunction

  task automatic t_analyse();
    int unsigned faulty [$];
    int          best   [NUM_MEMS];
    power_up();
    for (int i = 0; i < 20; i++) begin
      int unsigned id = $urandom() % NUM_MEMS;
      if (imgs[id].has_faults()) continue;
      map_kind[id] = i;
      inject_map(id, i, 256);
      faulty.push_back(id);
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, MMODE_ANALYSE, 256, BG_SOLID, ALG_MARCH_CM);
      ref_snapshot(c);
      ref_pass(c, 0);
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      logic [31:0] st;
      wait_done(c, st);
      check_log(c, "analyse");
    end
    // Verdicts of every memory
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      fcell_t      cells [$];
      logic [31:0] v;
      fail_cells(mem_fails[m], imgs[m].width, cells);
      best[m] = min_repair(cells, imgs[m].spare_rows, imgs[m].spare_cols);
      readback(m, RB_STATUS, v);
      chk(v[CST_RA_DONE_BIT], $sformatf("mem %0d analyser not done (RB_STATUS 0x%08h)", m, v));
      chk(v[CST_FAIL_BIT] == (cells.size() != 0),
          $sformatf("mem %0d RB_STATUS fail %b expected %b", m, v[CST_FAIL_BIT], cells.size() != 0));
      chk(v[CST_UNREP_BIT] == (best[m] < 0),
          $sformatf("mem %0d unrepairable %b, reference %b (%0d cells, %0d rows %0d cols) (ra.rst 2.4)",
                    m, v[CST_UNREP_BIT], best[m] < 0, cells.size(), imgs[m].spare_rows, imgs[m].spare_cols));
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) wr(mb(c, MB_CTRL), 32'(1 << CTRL_APPLY_BIT));
    cycles(8);
    // Records: cover every failing cell with the fewest spares
    foreach (faulty[i]) begin
      int unsigned m = faulty[i];
      rrepair_t    r;
      fcell_t      cells [$];
      int unsigned used = 0;
      read_repair(m, r);
      fail_cells(mem_fails[m], imgs[m].width, cells);
      for (int s = 0; s < int'(MAX_SPARE_ROWS); s++)
        if (r.rows[s].state == SPARE_USED) begin
          used++;
          chk(s < int'(imgs[m].spare_rows), $sformatf("mem %0d uses absent spare row %0d", m, s));
          chk(r.rows[s].origin == ORIGIN_SOFT && r.rows[s].dirty, $sformatf("mem %0d row %0d not soft/dirty", m, s));
        end
      for (int s = 0; s < int'(MAX_SPARE_COLS); s++)
        if (r.cols[s].state == SPARE_USED) begin
          used++;
          chk(s < int'(imgs[m].spare_cols), $sformatf("mem %0d uses absent spare col %0d", m, s));
        end
      if (best[m] < 0) begin
        chk(used == 0, $sformatf("mem %0d unrepairable but %0d spares merged (mbist.rst 2.7)", m, used));
      end else begin
        chk(int'(used) == best[m], $sformatf("mem %0d record uses %0d spares, fewest %0d (ra.rst 2.3)", m, used, best[m]));
        foreach (cells[j]) begin
          bit cov = 1'b0;
          for (int s = 0; s < int'(MAX_SPARE_ROWS); s++)
            if (r.rows[s].state == SPARE_USED && r.rows[s].target == cells[j].row) cov = 1'b1;
          for (int s = 0; s < int'(MAX_SPARE_COLS); s++)
            if (r.cols[s].state == SPARE_USED && r.cols[s].target == cells[j].bitpos) cov = 1'b1;
          chk(cov, $sformatf("mem %0d cell row %0d bit %0d not covered by the record", m, cells[j].row, cells[j].bitpos));
        end
      end
      chk(sel_equal(imgs[m].cur_sel, repair_sel(r, imgs[m].spare_rows, imgs[m].spare_cols)),
          $sformatf("mem %0d SRAM selects%s differ from read-back%s", m, sel_str(imgs[m].cur_sel),
                    sel_str(repair_sel(r, imgs[m].spare_rows, imgs[m].spare_cols))));
      $display("  mem %0d map %0d: %0d cells, fewest %0d, selects%s", m, map_kind[m] % 5, cells.size(),
               best[m], sel_str(imgs[m].cur_sel));
    end
    // Retest with the repair applied
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, MMODE_MARCH, 256, BG_CHECKERBOARD, ALG_MARCH_CM);
      ref_snapshot(c);
      ref_pass(c, 0);
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      logic [31:0] st;
      wait_done(c, st);
      check_log(c, "retest");
    end
  endtask

  // ===========================================================================
  // Test: a fault inside the spare row repair chose
  // ===========================================================================
  task automatic t_spare_retire();
    int unsigned id = 1;   // 128x16, 4 spare rows, 2 spare columns
    fault_t      f;
    rrepair_t    r;
    sel_t        s1;
    sel_t        sels [NUM_MEMS];
    logic [31:0] st;
    fcell_t      cells [$];
    power_up();
    f = '0;
    for (int i = 0; i < 3; i++) begin
      f.kind = F_SA1;
      f.victim = main_cell(10, 1 + 4 * i);
      imgs[id].faults.push_back(f);
    end
    // Spare row 0 is the one a must-repair row takes first (ra.rst 2.2)
    f.kind = F_SA0;
    f.victim = srow_cell(0, 2);
    imgs[id].faults.push_back(f);
    setup(0, MMODE_REPAIR, 128, BG_SOLID, ALG_MARCH_CM, 3);
    ref_snapshot(0);
    ref_pass(0, 0);
    foreach (sels[m]) sels[m] = imgs[m].cur_sel;
    s1 = '0;
    s1.srow_en[0] = 1'b1;
    s1.srow_addr[0] = 10;
    sels[id] = s1;
    ref_pass(0, 1, 1'b0, sels);
    s1 = '0;
    s1.srow_en[1] = 1'b1;
    s1.srow_addr[1] = 10;
    sels[id] = s1;
    ref_pass(0, 2, 1'b0, sels);
    chk(mem_fails[id].size() > 0, "reference: spare-row fault not seen in pass 1");
    start(0);
    wait_done(0, st);
    chk(st[11:8] == 2, $sformatf("last pass %0d, expected 2 (mbist.rst 1.4)", st[11:8]));
    check_log(0, "repair", 0);
    read_repair(id, r);
    chk(r.rows[0].state == SPARE_RETIRED && r.rows[0].origin == ORIGIN_SOFT && r.rows[0].dirty,
        $sformatf("spare row 0 state %0d origin %0d dirty %0d, expected retired soft dirty (mbist.rst 2.7)",
                  r.rows[0].state, r.rows[0].origin, r.rows[0].dirty));
    chk(r.rows[1].state == SPARE_USED && r.rows[1].target == 10,
        $sformatf("spare row 1 state %0d target %0d, expected used row 10", r.rows[1].state, r.rows[1].target));
    chk(r.rows[2].state == SPARE_FREE && r.rows[3].state == SPARE_FREE && r.cols[0].state == SPARE_FREE,
        "other spares not free");
    chk(sel_equal(imgs[id].cur_sel, s1), $sformatf("SRAM selects%s, expected%s", sel_str(imgs[id].cur_sel), sel_str(s1)));
    // Final record covers every main cell that failed
    fail_cells(mem_fails[id], imgs[id].width, cells);
    foreach (cells[j]) chk(cells[j].row == 10, $sformatf("unexpected failing row %0d", cells[j].row));
  endtask

  // ===========================================================================
  // Test: Test-Logic-Reset by TMS during a March
  // ===========================================================================
  task automatic t_tlr();
    logic [7:0]   cap;
    logic [255:0] out;
    power_up();
    for (int i = 0; i < 8; i++) begin
      int unsigned id = $urandom() % NUM_MEMS;
      imgs[id].faults.push_back(make_fault(id, fault_kind_e'(i % NUM_FAULT_KINDS), 256));
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, MMODE_ANALYSE, 256, BG_SOLID, ALG_MARCH_CM);
      ref_snapshot(c);
      ref_pass(c, 0);
    end
    u_jtag.ir_scan(0, IR_IDCODE, cap);
    for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
    cycles(300);
    u_jtag.tlr_reset();
    u_jtag.dr_scan(0, 32, '0, out);
    chk(out[31:0] == kd_ref_pkg::idcode(2'd1, IDCODE_MFR_DEFAULT), $sformatf("IDCODE 0x%08h after TLR", out[31:0]));
    u_jtag.tlr_reset();
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      logic [31:0] st;
      wait_done(c, st);
      chk(!st[ST_ABORTED_BIT], $sformatf("ctrl %0d aborted by TLR", c));
      check_log(c, "tlr");
    end
  endtask

  // ===========================================================================
  // Test: software lock in mid-March
  // ===========================================================================
  task automatic t_lock();
    logic [31:0] v;
    int unsigned writes_before [NUM_MEMS];
    power_up();
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, MMODE_MARCH, 256, BG_SOLID, ALG_MARCH_CM);
      start(c);
    end
    cycles(600);
    wr(gl(GLB_LOCK), 32'(1 << LOCK_SOFTWARE_BIT));
    cycles(4);
    chk(lock === 1'b1, "o_lock not high after software lock");
    // Collars are functional: the port carries functional traffic only
    traffic = 1'b1;
    cycles(3000);
    traffic = 1'b0;
    cycles(4);
    rd(gl(GLB_BIST_PASS), v);
    chk(v[3:0] == 4'hF && v[7:4] == 4'h0,
        $sformatf("BIST_PASS 0x%04h: expected every March done and failed after abort (mbist.rst 1.6)", v[15:0]));
    rd(mb(0, MB_STATUS), v, 1'b1);
    wr(mb(0, MB_CTRL), 32'(1 << CTRL_START_BIT), 1'b1);
    // No test write may reach a memory while locked
    foreach (writes_before[m]) writes_before[m] = imgs[m].writes;
    cycles(2000);
    foreach (writes_before[m])
      chk(imgs[m].writes == writes_before[m], $sformatf("mem %0d written while locked and idle", m));
    rd(gl(GLB_LOCK), v);
    chk(v[LOCK_EFFECTIVE_BIT] && v[LOCK_SOFTWARE_BIT], $sformatf("LOCK 0x%08h", v));
  endtask

  // ===========================================================================
  // Fuse helpers
  // ===========================================================================
  rrepair_t exp_rep [NUM_MEMS];

  function automatic kd_fuse_ref_pkg::ref_entry_t ent(input int unsigned mem, input bit is_col,
                                                       input int unsigned idx, input bit retired,
                                                       input int unsigned target);
    kd_fuse_ref_pkg::ref_entry_t e;
    e.mem_id  = mem;
    e.is_col  = is_col;
    e.index   = idx;
    e.retired = retired;
    e.target  = target;
    return e;
  endfunction

  // Reference of a boot: entries apply in order, later ones override
  function automatic void apply_entries(input kd_fuse_ref_pkg::ref_entry_t es[$]);
    foreach (es[i]) begin
      int unsigned m = es[i].mem_id;
      rspare_t     s;
      s.state  = es[i].retired ? SPARE_RETIRED : SPARE_USED;
      s.origin = ORIGIN_FUSE;
      s.dirty  = 1'b0;
      s.target = es[i].retired ? 0 : es[i].target;
      if (es[i].is_col) begin
        if (es[i].index < imgs[m].spare_cols) exp_rep[m].cols[es[i].index] = s;
      end else begin
        if (es[i].index < imgs[m].spare_rows) exp_rep[m].rows[es[i].index] = s;
      end
    end
  endfunction

  function automatic int unsigned preload_block(input int unsigned at,
                                                input kd_fuse_ref_pkg::ref_entry_t es[$],
                                                input bit bad_crc = 1'b0);
    logic [31:0] blk [$];
    kd_fuse_ref_pkg::build_block(es, blk);
    if (bad_crc) blk[blk.size() - 1] ^= 32'h0000_0100;
    foreach (blk[i]) u_efuse.preload(at + i, blk[i]);
    return at + blk.size();
  endfunction

  function automatic void check_boot_sel(input string tag);
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      sel_t e = repair_sel(exp_rep[m], imgs[m].spare_rows, imgs[m].spare_cols);
      chk(imgs[m].boot_seen, $sformatf("%s mem %0d: no boot select capture", tag, m));
      chk(sel_equal(imgs[m].boot_sel, e),
          $sformatf("%s mem %0d selects at functional reset release%s, expected%s (fuse.rst 10.F.3)",
                    tag, m, sel_str(imgs[m].boot_sel), sel_str(e)));
    end
  endfunction

  function automatic void reset_boot_capture();
    for (int m = 0; m < int'(NUM_MEMS); m++) imgs[m].boot_seen = 1'b0;
  endfunction

  // Runs a March on every controller and checks the log against the reference
  task automatic march_all(input string tag, input mbist_mode_e mode = MMODE_MARCH);
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, mode, 256, BG_SOLID, ALG_MARCH_CM);
      ref_snapshot(c);
      ref_pass(c, 0);
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      logic [31:0] st;
      wait_done(c, st);
      check_log(c, tag);
    end
  endtask

  // ===========================================================================
  // Test: boot with fused repair
  // ===========================================================================
  task automatic t_fuse_boot();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    kd_fuse_ref_pkg::ref_entry_t b [$];
    int unsigned at;
    logic [31:0] v;
    fault_t      f;
    foreach (exp_rep[m]) exp_rep[m] = repair_free();
    a = '{ent(1, 0, 0, 0, 5), ent(1, 0, 1, 0, 77), ent(1, 1, 0, 0, 3),
          ent(33, 0, 2, 0, 1000), ent(33, 1, 1, 0, 70),
          ent(0, 0, 1, 0, 63), ent(0, 1, 1, 0, 4),
          ent(127, 0, 3, 0, 16000), ent(127, 1, 0, 0, 143)};
    b = '{ent(1, 0, 1, 1, 0), ent(1, 0, 2, 0, 77), ent(2, 0, 3, 0, 9), ent(33, 0, 2, 0, 20)};
    at = preload_block(REPAIR_BASE, a);
    at = preload_block(at, b);
    apply_entries(a);
    apply_entries(b);
    power_up();
    check_boot_sel("boot");
    rd(fz(FUSE_BLOCKS), v);
    chk(v[7:0] == 2 && v[15:8] == 2 && v[23:16] == 0, $sformatf("FUSE BLOCKS 0x%08h, expected 2 found 2 applied", v));
    rd(fz(FUSE_STATUS), v);
    chk(v[ST_BOOT_DONE_BIT] && !v[ST_CRC_ERROR_BIT], $sformatf("FUSE STATUS 0x%08h", v));
    begin
      rrepair_t r;
      read_repair(1, r);
      chk(r.rows[1].state == SPARE_RETIRED && r.rows[1].origin == ORIGIN_FUSE && !r.rows[1].dirty,
          "mem 1 spare row 1 not retired, fuse, clean");
      chk(r.rows[0].state == SPARE_USED && r.rows[0].target == 5 && !r.rows[0].dirty, "mem 1 spare row 0");
    end
    // Faults inside used spares are seen; a fault in a replaced main cell is not
    f = '0;
    f.kind = F_SA1; f.victim = srow_cell(0, 3);  imgs[1].faults.push_back(f);
    f.kind = F_SA0; f.victim = scol_cell(1, 21); imgs[33].faults.push_back(f);
    f.kind = F_SA1; f.victim = main_cell(5, 0);  imgs[1].faults.push_back(f);
    f.kind = F_TF_UP; f.victim = srow_cell(1, 1); imgs[0].faults.push_back(f);
    f.kind = F_SA1; f.victim = scol_cell(0, 200); imgs[127].faults.push_back(f);
    march_all("fused");
  endtask

  // ===========================================================================
  // Test: fuse CRC error at boot
  // ===========================================================================
  task automatic t_fuse_crc();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    kd_fuse_ref_pkg::ref_entry_t b [$];
    kd_fuse_ref_pkg::ref_entry_t c3 [$];
    int unsigned at;
    logic [31:0] v;
    foreach (exp_rep[m]) exp_rep[m] = repair_free();
    a  = '{ent(3, 0, 0, 0, 12), ent(40, 1, 0, 0, 7)};
    b  = '{ent(3, 0, 1, 0, 13), ent(41, 0, 0, 0, 99)};
    c3 = '{ent(70, 0, 0, 0, 21), ent(3, 1, 1, 0, 15)};
    at = preload_block(REPAIR_BASE, a);
    at = preload_block(at, b, 1'b1);
    at = preload_block(at, c3);
    apply_entries(a);
    apply_entries(c3);
    power_up();
    check_boot_sel("crc boot");
    rd(fz(FUSE_STATUS), v);
    chk(v[ST_BOOT_DONE_BIT] && v[ST_CRC_ERROR_BIT], $sformatf("FUSE STATUS 0x%08h, expected CRC error", v));
    rd(fz(FUSE_BLOCKS), v);
    chk(v[7:0] == 3 && v[15:8] == 2 && v[23:16] == 1, $sformatf("FUSE BLOCKS 0x%08h, expected 3 found 2 applied 1 failed", v));
    rd(gl(GLB_IRQ_STATUS), v);
    chk(v[IRQ_FUSE_CRC], $sformatf("IRQ_STATUS 0x%08h lacks the CRC cause", v));
    // Program refused while the CRC error is sticky (DR-3)
    wr(fz(FUSE_CTRL), 32'(1 << CTRL_PROGRAM_BIT), 1'b1);
    cycles(10);
    rd(fz(FUSE_STATUS), v);
    chk(v[11:8] == PROG_ERR_CRC, $sformatf("program code %0d, expected PROG_ERR_CRC (fuse.rst 10.F.4)", v[11:8]));
    // Clean Marches still show every pass bit as fail
    march_all("crc");
    rd(gl(GLB_BIST_PASS), v);
    chk(v[3:0] == 4'hF && v[7:4] == 4'h0 && v[10] && !v[11],
        $sformatf("BIST_PASS 0x%04h, expected done 0xF pass 0 boot done not ok (control.rst 7.4)", v[15:0]));
    wr(gl(GLB_LOCK), 32'(1 << LOCK_SOFTWARE_BIT));
    cycles(4);
    rd(gl(GLB_BIST_PASS), v);
    chk(v[3:0] == 4'hF && v[7:4] == 4'h0, $sformatf("BIST_PASS 0x%04h while locked", v[15:0]));
  endtask

  // ===========================================================================
  // Test: soft repair merges, program appends a block, reboot reproduces
  // ===========================================================================
  task automatic t_fuse_program();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    kd_fuse_ref_pkg::ref_entry_t chg [$];
    logic [31:0] blk [$];
    int unsigned at;
    int unsigned next;
    logic [31:0] v;
    fault_t      f;
    foreach (exp_rep[m]) exp_rep[m] = repair_free();
    a = '{ent(1, 0, 0, 0, 10), ent(1, 1, 0, 0, 3), ent(40, 0, 0, 0, 200)};
    at = preload_block(REPAIR_BASE, a);
    apply_entries(a);
    power_up();
    check_boot_sel("first boot");
    // Field faults: inside fused spare row 0 of mem 1, a new row in mem 40,
    // a column in mem 65
    f = '0;
    f.kind = F_SA0; f.victim = srow_cell(0, 2); imgs[1].faults.push_back(f);
    for (int i = 0; i < 3; i++) begin
      f.kind = F_SA1; f.victim = main_cell(100, 5 + 9 * i); imgs[40].faults.push_back(f);
    end
    for (int i = 0; i < 5; i++) begin
      f.kind = F_SA0; f.victim = main_cell(20 + 11 * i, 4); imgs[65].faults.push_back(f);
    end
    for (int c = 0; c < 3; c++) setup(c, MMODE_REPAIR, 256, BG_SOLID, ALG_MARCH_CM, 4);
    for (int c = 0; c < 3; c++) start(c);
    for (int c = 0; c < 3; c++) begin
      logic [31:0] st;
      wait_done(c, st);
      chk(!st[ST_FAIL_BIT], $sformatf("repair run ctrl %0d failed, STATUS 0x%08h", c, st));
    end
    // Expected soft changes, from the read-back walk order of fuse.rst 10.F.4
    exp_rep[1].rows[0] = '{SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 0};
    exp_rep[1].rows[1] = '{SPARE_USED, ORIGIN_SOFT, 1'b1, 10};
    exp_rep[40].rows[1] = '{SPARE_USED, ORIGIN_SOFT, 1'b1, 100};
    exp_rep[65].cols[0] = '{SPARE_USED, ORIGIN_SOFT, 1'b1, 4};
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      rrepair_t r;
      if (m != 1 && m != 40 && m != 65 && !((m % 7) == 0)) continue;
      read_repair(m, r);
      for (int s = 0; s < int'(MAX_SPARE_ROWS); s++)
        chk(r.rows[s].state == exp_rep[m].rows[s].state && r.rows[s].dirty == exp_rep[m].rows[s].dirty &&
            (r.rows[s].state != SPARE_USED || r.rows[s].target == exp_rep[m].rows[s].target),
            $sformatf("mem %0d spare row %0d state %0d dirty %0d target %0d, expected %0d %0d %0d", m, s,
                      r.rows[s].state, r.rows[s].dirty, r.rows[s].target, exp_rep[m].rows[s].state,
                      exp_rep[m].rows[s].dirty, exp_rep[m].rows[s].target));
      for (int s = 0; s < int'(MAX_SPARE_COLS); s++)
        chk(r.cols[s].state == exp_rep[m].cols[s].state && r.cols[s].dirty == exp_rep[m].cols[s].dirty &&
            (r.cols[s].state != SPARE_USED || r.cols[s].target == exp_rep[m].cols[s].target),
            $sformatf("mem %0d spare col %0d state %0d target %0d, expected %0d %0d", m, s,
                      r.cols[s].state, r.cols[s].target, exp_rep[m].cols[s].state, exp_rep[m].cols[s].target));
    end
    chg = '{ent(1, 0, 0, 1, 0), ent(1, 0, 1, 0, 10), ent(40, 0, 1, 0, 100), ent(65, 1, 0, 0, 4)};
    kd_fuse_ref_pkg::build_block(chg, blk);
    rd(fz(FUSE_NEXT_FREE), v);
    next = v;
    chk(next == at, $sformatf("NEXT_FREE %0d, expected %0d", next, at));
    wr(fz(FUSE_CTRL), 32'(1 << CTRL_PROGRAM_BIT));
    do begin
      cycles(200);
      rd(fz(FUSE_STATUS), v);
    end while (v[ST_PROG_BUSY_BIT]);
    chk(v[ST_PROG_DONE_BIT] && !v[ST_PROG_ERROR_BIT] && v[11:8] == PROG_OK,
        $sformatf("program STATUS 0x%08h, expected done with PROG_OK", v));
    foreach (blk[i])
      chk(u_efuse.peek(next + i) == blk[i], $sformatf("fuse word %0d = 0x%08h, build_block gives 0x%08h",
                                                     next + i, u_efuse.peek(next + i), blk[i]));
    chk(u_efuse.peek(next + blk.size()) == 0, "word after the new block not blank");
    chk(u_efuse.violations == 0, $sformatf("eFuse model counted %0d interface violations", u_efuse.violations));
    rd(fz(FUSE_NEXT_FREE), v);
    chk(v == next + blk.size(), $sformatf("NEXT_FREE %0d after program, expected %0d", v, next + blk.size()));
    // Reboot by functional reset: block A then the new block
    foreach (exp_rep[m]) exp_rep[m] = repair_free();
    apply_entries(a);
    apply_entries(chg);
    reset_boot_capture();
    reboot();
    check_boot_sel("reboot");
    march_all("after reboot");
  endtask

  // ===========================================================================
  // Test: March C- figure on 32 memories of 4,096x72
  // ===========================================================================
  task automatic t_perf_march();
    logic [31:0] st;
    power_up();
    wr(gl(GLB_IRQ_ENABLE), 32'(1 << (IRQ_MBIST_DONE0 + 1)));
    setup(1, MMODE_ANALYSE, 4096, BG_SOLID, ALG_MARCH_CM);
    ref_snapshot(1);
    ref_pass(1, 0);
    irq_cyc = -1;
    start(1);
    wait (irq_cyc >= 0);
    wait_done(1, st);
    check_log(1, "perf");
    $display("MARCHC_CYCLES %0d (APB start write to o_irq; done rises 2 cycles earlier: %0d; target 41060)",
             irq_cyc - start_cyc[1], irq_cyc - start_cyc[1] - 2);
    chk(irq_cyc - start_cyc[1] - 2 <= 41060, "March C- over the 41,060-cycle target");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  initial begin
    // Let the eFuse model clear its array before a test preloads it
    #1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    ref_flip = $test$plusargs("ref_flip");
    void'($urandom(seed));
    case (test_name)
      "perf_march": watchdog = 120000;
      "analyse":    watchdog = 60000;
      default:      watchdog = 200000;
    endcase
    case (test_name)
      "march":        t_march();
      "analyse":      t_analyse();
      "spare_retire": t_spare_retire();
      "tlr":          t_tlr();
      "lock":         t_lock();
      "fuse_boot":    t_fuse_boot();
      "fuse_crc":     t_fuse_crc();
      "fuse_program": t_fuse_program();
      "perf_march":   t_perf_march();
      default: begin
        $display("FAIL %s seed=%0d unknown test", test_name, seed);
        $finish;
      end
    endcase
    for (int m = 0; m < int'(NUM_MEMS); m++)
      chk(imgs[m].lock_violations == 0, $sformatf("mem %0d: %0d test accesses while locked", m,
                                                  imgs[m].lock_violations));
    chk(u_efuse.violations == 0, "eFuse interface violations");
    if (errors == 0) $display("PASS %s seed=%0d cycles=%0d", test_name, seed, cyc);
    else $display("FAIL %s seed=%0d errors=%0d cycles=%0d", test_name, seed, errors, cyc);
    $finish;
  end
