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
  mbist_mode_e run_mode  [NUM_MBIST];
  int unsigned run_passes[NUM_MBIST];
  bit          run_fail  [NUM_MBIST];
  int unsigned run_last  [NUM_MBIST];

  task automatic setup(input int unsigned c, input mbist_mode_e mode, input int unsigned depth,
                       input background_e bg, input alg_e a, input int unsigned passes = 1);
    algorithm(a, run_uc[c], run_nelem[c]);
    run_depth[c]  = depth;
    run_bg[c]     = bg;
    run_mode[c]   = mode;
    run_passes[c] = passes;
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
        f[i].pass = pass;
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

  // Whole run of controller c on the collar reference: every pass with its
  // log, blame, verdicts and APPLY. A pass numbered late_pass ends the run
  // as late, with no APPLY.
  function automatic void ref_run(input int unsigned c, input int late_pass = -1);
    sel_t sels [NUM_MEMS];
    ref_snapshot(c);
    for (int unsigned p = 0; ; p++) begin
      bit any = 1'b0;
      int unsigned first_new [NUM_MEMS];
      for (int k = 0; k < int'(COLLARS_PER_MBIST); k++) begin
        int unsigned id = c * COLLARS_PER_MBIST + k;
        crefs[id].run_start(run_mode[c], p > 0);
        sels[id]   = crefs[id].sel();
        first_new[id] = mem_fails[id].size();
      end
      ref_pass(c, p, 1'b0, sels);
      for (int k = 0; k < int'(COLLARS_PER_MBIST); k++) begin
        int unsigned id = c * COLLARS_PER_MBIST + k;
        for (int i = first_new[id]; i < mem_fails[id].size(); i++)
          crefs[id].fail_read(mem_fails[id][i].addr, mem_fails[id][i].bits);
        crefs[id].run_end();
        any |= crefs[id].failed;
      end
      run_last[c] = p;
      if (int'(p) == late_pass) begin
        run_fail[c] = 1'b1;
        return;
      end
      if (run_mode[c] != MMODE_REPAIR || !any) begin
        run_fail[c] = any;
        return;
      end
      if (p + 1 >= run_passes[c]) begin
        run_fail[c] = 1'b1;
        return;
      end
      for (int k = 0; k < int'(COLLARS_PER_MBIST); k++) crefs[c * COLLARS_PER_MBIST + k].apply();
    end
  endfunction

  // Resets every collar reference, as a power-on reset does
  function automatic void ref_reset_collars();
    foreach (crefs[m]) crefs[m].reset();
  endfunction

  // Read-back of every spare and RB_STATUS against the collar reference
  task automatic check_collar(input int unsigned id, input string tag);
    rrepair_t    r;
    logic [31:0] v;
    rrepair_t    e = crefs[id].rep;
    read_repair(id, r);
    for (int s = 0; s < int'(imgs[id].spare_rows); s++)
      chk(r.rows[s].state == e.rows[s].state && r.rows[s].origin == e.rows[s].origin &&
          r.rows[s].dirty == e.rows[s].dirty &&
          (r.rows[s].state != SPARE_USED || r.rows[s].target == e.rows[s].target),
          $sformatf("%s mem %0d spare row %0d: state %0d origin %0d dirty %0d target %0d, expected %0d %0d %0d %0d",
                    tag, id, s, r.rows[s].state, r.rows[s].origin, r.rows[s].dirty, r.rows[s].target,
                    e.rows[s].state, e.rows[s].origin, e.rows[s].dirty, e.rows[s].target));
    for (int s = 0; s < int'(imgs[id].spare_cols); s++)
      chk(r.cols[s].state == e.cols[s].state && r.cols[s].origin == e.cols[s].origin &&
          r.cols[s].dirty == e.cols[s].dirty &&
          (r.cols[s].state != SPARE_USED || r.cols[s].target == e.cols[s].target),
          $sformatf("%s mem %0d spare col %0d: state %0d origin %0d dirty %0d target %0d, expected %0d %0d %0d %0d",
                    tag, id, s, r.cols[s].state, r.cols[s].origin, r.cols[s].dirty, r.cols[s].target,
                    e.cols[s].state, e.cols[s].origin, e.cols[s].dirty, e.cols[s].target));
    readback(id, RB_STATUS, v);
    chk((v & 32'h3337_7737) == crefs[id].status(),
        $sformatf("%s mem %0d RB_STATUS 0x%08h, expected 0x%08h", tag, id, v & 32'h3337_7737,
                  crefs[id].status()));
  endtask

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
    for (int m = 0; m < int'(NUM_MEMS); m++) imgs[m].clear_faults();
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
        imgs[id].add_fault(f);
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
          imgs[id].add_fault(f);
        end
      end
      1: begin  // one row with many bits
        int unsigned r = $urandom() % rows;
        for (int i = 0; i < 4; i++) begin
          f.kind = F_SA1;
          f.victim = main_cell(r, (i * 3 + 1) % w);
          imgs[id].add_fault(f);
        end
      end
      2: begin  // one column over many rows
        int unsigned b = $urandom() % w;
        for (int i = 0; i < 6; i++) begin
          f.kind = F_SA0;
          f.victim = main_cell((i * 7 + 3) % rows, b);
          imgs[id].add_fault(f);
        end
      end
      3: begin  // unrepairable: more rows and columns than spares
        for (int i = 0; i < int'(sr + 1); i++)
          for (int j = 0; j < int'(sc + 1); j++) begin
            f.kind = F_SA1;
            f.victim = main_cell((i * 5 + 2) % rows, (j * 2 + i * 3) % w);
            imgs[id].add_fault(f);
          end
      end
      default: begin  // decoder and coupling
        imgs[id].add_fault(make_fault(id, F_AF_WRONG, depth));
        imgs[id].add_fault(make_fault(id, F_CF_ID, depth));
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
          chk(r.rows[s].origin == ORIGIN_SOFT && !r.rows[s].dirty,
              $sformatf("mem %0d row %0d not soft and unchecked (mbist.rst 2.7)", m, s));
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
    logic [31:0] st;
    fcell_t      cells [$];
    ref_reset_collars();
    power_up();
    f = '0;
    for (int i = 0; i < 3; i++) begin
      f.kind = F_SA1;
      f.victim = main_cell(10, 1 + 4 * i);
      imgs[id].add_fault(f);
    end
    // Spare row 0 is the one a must-repair row takes first (ra.rst 2.2)
    f.kind = F_SA0;
    f.victim = srow_cell(0, 2);
    imgs[id].add_fault(f);
    setup(0, MMODE_REPAIR, 128, BG_SOLID, ALG_MARCH_CM, 5);
    ref_run(0);
    chk(mem_fails[id].size() > 0, "reference: spare-row fault not seen");
    chk(!run_fail[0] && run_last[0] == 3, $sformatf("reference: fail %0d last pass %0d, expected pass in 4 passes",
                                                   run_fail[0], run_last[0]));
    start(0);
    wait_done(0, st);
    chk(st[11:8] == run_last[0], $sformatf("last pass %0d, expected %0d (mbist.rst 1.4)", st[11:8], run_last[0]));
    check_log(0, "repair", run_fail[0]);
    check_collar(id, "retire");
    read_repair(id, r);
    chk(r.rows[0].state == SPARE_RETIRED && r.rows[0].origin == ORIGIN_SOFT && r.rows[0].dirty,
        $sformatf("spare row 0 state %0d origin %0d dirty %0d, expected retired soft dirty (mbist.rst 2.7)",
                  r.rows[0].state, r.rows[0].origin, r.rows[0].dirty));
    chk(r.rows[1].state == SPARE_USED && r.rows[1].target == 10 && r.rows[1].dirty,
        $sformatf("spare row 1 state %0d target %0d dirty %0d, expected used row 10 checked", r.rows[1].state,
                  r.rows[1].target, r.rows[1].dirty));
    chk(sel_equal(imgs[id].cur_sel, crefs[id].sel()),
        $sformatf("SRAM selects%s, expected%s", sel_str(imgs[id].cur_sel), sel_str(crefs[id].sel())));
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
      imgs[id].add_fault(make_fault(id, fault_kind_e'(i % NUM_FAULT_KINDS), 256));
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
      crefs[m].set_spare(es[i].is_col, es[i].index, s.state, ORIGIN_FUSE, s.target);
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
    f.kind = F_SA1; f.victim = srow_cell(0, 3);  imgs[1].add_fault(f);
    f.kind = F_SA0; f.victim = scol_cell(1, 21); imgs[33].add_fault(f);
    f.kind = F_SA1; f.victim = main_cell(5, 0);  imgs[1].add_fault(f);
    f.kind = F_TF_UP; f.victim = srow_cell(1, 1); imgs[0].add_fault(f);
    f.kind = F_SA1; f.victim = scol_cell(0, 200); imgs[127].add_fault(f);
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
    f.kind = F_SA0; f.victim = srow_cell(0, 2); imgs[1].add_fault(f);
    for (int i = 0; i < 3; i++) begin
      f.kind = F_SA1; f.victim = main_cell(100, 5 + 9 * i); imgs[40].add_fault(f);
    end
    for (int i = 0; i < 5; i++) begin
      f.kind = F_SA0; f.victim = main_cell(20 + 11 * i, 4); imgs[65].add_fault(f);
    end
    for (int c = 0; c < 3; c++) setup(c, MMODE_REPAIR, 256, BG_SOLID, ALG_MARCH_CM, 4);
    for (int c = 0; c < 3; c++) start(c);
    for (int c = 0; c < 3; c++) begin
      logic [31:0] st;
      wait_done(c, st);
      chk(!st[ST_FAIL_BIT], $sformatf("repair run ctrl %0d failed, STATUS 0x%08h", c, st));
    end
    // Expected soft changes, from the read-back walk order of fuse.rst 10.F.4
    // A blamed spare retires without a move; row 10 has no main fault
    exp_rep[1].rows[0] = '{SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 0};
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
    chg = '{ent(1, 0, 0, 1, 0), ent(40, 0, 1, 0, 100), ent(65, 1, 0, 0, 4)};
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
  // Repair runs on the collar reference
  // ===========================================================================
  function automatic void stuck_cells(input int unsigned id, input int unsigned row,
                                      input int unsigned bits[$]);
    fault_t f;
    f = '0;
    f.kind = F_SA1;
    foreach (bits[i]) begin
      f.victim = main_cell(row, bits[i]);
      imgs[id].add_fault(f);
    end
  endfunction

  function automatic void spare_row_fault(input int unsigned id, input int unsigned idx,
                                          input int unsigned b, input fault_kind_e kind = F_SA0);
    fault_t f;
    f = '0;
    f.kind = kind;
    f.victim = srow_cell(idx, b);
    imgs[id].add_fault(f);
  endfunction

  // Starts controller c, waits for done and checks the log, the pass count
  // and every listed collar against the reference of the run
  task automatic run_and_check(input int unsigned c, input string tag, input int unsigned ids[$]);
    logic [31:0] st;
    start(c);
    wait_done(c, st);
    chk(st[11:8] == run_last[c], $sformatf("%s ctrl %0d last pass %0d, expected %0d (mbist.rst 1.4)",
                                           tag, c, st[11:8], run_last[c]));
    chk(!st[ST_LATE_BIT], $sformatf("%s ctrl %0d STATUS 0x%08h late", tag, c, st));
    check_log(c, tag, run_fail[c]);
    foreach (ids[i]) check_collar(ids[i], tag);
  endtask

  // Final March over the repaired memories: no fail anywhere
  task automatic final_march(input int unsigned c, input int unsigned depth, input string tag);
    setup(c, MMODE_MARCH, depth, BG_CHECKERBOARD, ALG_MARCH_A);
    ref_run(c);
    chk(!run_fail[c], $sformatf("reference: %s March fails", tag));
    run_and_check(c, tag, '{});
  endtask

  // ===========================================================================
  // Test: a retired spare row leaves its row to a spare column
  // ===========================================================================
  // Memory 0 (64x8, two spare rows, one column) takes row 0 for the wide row
  // 20 on the fly and row 1 for the one-bit row 40; spare row 1 is faulty.
  // Memory 8 has spare row 1 fused, so spare row 0 is its only free row.
  task automatic t_spare_joint();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    int unsigned at;
    ref_reset_collars();
    a = '{ent(8, 0, 1, 0, 50)};
    at = preload_block(REPAIR_BASE, a);
    apply_entries(a);
    power_up();
    stuck_cells(0, 20, '{1, 3, 5});
    stuck_cells(0, 40, '{6});
    spare_row_fault(0, 1, 2);
    stuck_cells(8, 30, '{4});
    spare_row_fault(8, 0, 0);
    setup(0, MMODE_REPAIR, 64, BG_SOLID, ALG_MARCH_CM, 6);
    ref_run(0);
    chk(!run_fail[0] && run_last[0] == 3,
        $sformatf("reference: fail %0d after %0d passes, expected repaired in 4", run_fail[0], run_last[0] + 1));
    chk(crefs[0].rep.rows[1].state == SPARE_RETIRED && crefs[0].rep.cols[0].state == SPARE_USED &&
        crefs[0].rep.cols[0].target == 6 && crefs[0].rep.rows[0].target == 20,
        "reference: mem 0 does not cover row 40 by its spare column");
    chk(crefs[8].rep.rows[0].state == SPARE_RETIRED && crefs[8].rep.cols[0].state == SPARE_USED &&
        crefs[8].rep.cols[0].target == 4, "reference: mem 8 does not cover row 30 by its spare column");
    run_and_check(0, "joint", '{0, 8, 16});
    final_march(0, 64, "joint final");
  endtask

  // ===========================================================================
  // Test: no allocation of the good spares covers the map
  // ===========================================================================
  // Memory 16 (64x8): the wide row 20 takes spare row 0, the one-bit rows 40
  // and 50 take the column and spare row 1. Spare row 1 is faulty, and one row
  // and one column cannot cover rows 20, 40 and 50.
  task automatic t_unrepairable_joint();
    int unsigned id = 16;
    fcell_t      cells [$];
    mfail_t      last [$];
    ref_reset_collars();
    power_up();
    stuck_cells(id, 20, '{1, 3, 5});
    stuck_cells(id, 40, '{6});
    stuck_cells(id, 50, '{2});
    setup(0, MMODE_REPAIR, 64, BG_SOLID, ALG_MARCH_CM, 4);
    // The spare row that takes row 50 in the first pass is the faulty one
    begin
      kd_collar_ref probe = new(id, imgs[id].spare_rows, imgs[id].spare_cols, imgs[id].width);
      mfail_t       f [$];
      kd_mem_img    copy = imgs[id].clone();
      probe.run_start(MMODE_REPAIR, 1'b0);
      march_ref(copy, probe.sel(), run_uc[0], run_nelem[0], run_depth[0], run_bg[0], f);
      foreach (f[i]) probe.fail_read(f[i].addr, f[i].bits);
      probe.run_end();
      probe.apply();
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (probe.rep.rows[i].state == SPARE_USED && probe.rep.rows[i].target != 20)
          spare_row_fault(id, i, 7);
    end
    ref_run(0);
    chk(run_fail[0] && run_last[0] == 3, $sformatf("reference: fail %0d last pass %0d", run_fail[0], run_last[0]));
    chk(crefs[id].status()[CST_UNREP_BIT], "reference: map not unrepairable");
    // Exhaustive check of the last pass with the good spares only
    foreach (mem_fails[id][i]) if (mem_fails[id][i].pass == run_last[0]) last.push_back(mem_fails[id][i]);
    fail_cells(last, imgs[id].width, cells);
    chk(min_repair(cells, imgs[id].spare_rows - 1, imgs[id].spare_cols) < 0,
        "reference: the good spares repair the map");
    run_and_check(0, "unrepairable", '{id, 0});
  endtask

  // ===========================================================================
  // Test: CLEAR_SOFT keeps a retired fused spare retired
  // ===========================================================================
  task automatic t_clear_soft_retire();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    int unsigned id = 1;   // 128x16, 4 spare rows, 2 spare columns
    int unsigned at;
    logic [31:0] v;
    ref_reset_collars();
    a = '{ent(id, 0, 0, 0, 5)};
    at = preload_block(REPAIR_BASE, a);
    apply_entries(a);
    power_up();
    spare_row_fault(id, 0, 3, F_SA1);
    stuck_cells(id, 70, '{0, 4, 8});
    setup(0, MMODE_REPAIR, 128, BG_SOLID, ALG_MARCH_CM, 5);
    ref_run(0);
    chk(crefs[id].rep.rows[0].state == SPARE_RETIRED, "reference: fused spare row 0 not retired");
    run_and_check(0, "retire", '{id});

    // Soft spares return to free, the retirement stays
    wr(mb(0, MB_CTRL), 32'(1 << CTRL_CLEAR_SOFT_BIT));
    foreach (crefs[m]) if (m / COLLARS_PER_MBIST == 0) crefs[m].clear_soft();
    cycles(8);
    check_collar(id, "clear soft");
    readback(id, RB_STATUS, v);
    chk(v[18:16] == 1, $sformatf("retired spare rows %0d after CLEAR_SOFT, expected 1 (mbist.rst 2.5)", v[18:16]));

    // A new run must not choose the retired spare again
    setup(0, MMODE_REPAIR, 128, BG_SOLID, ALG_MARCH_CM, 5);
    ref_run(0);
    foreach (mem_fails[id][i])
      chk(mem_fails[id][i].addr != 5, "reference: row 5 fails after CLEAR_SOFT");
    run_and_check(0, "after clear", '{id});
    readback(id, RB_STATUS, v);
    chk(v[18:16] == 1, $sformatf("retired spare rows %0d after the new run, expected 1", v[18:16]));
  endtask

  // ===========================================================================
  // Test: the last allowed pass fails, and only checked repair is programmed
  // ===========================================================================
  task automatic t_final_pass();
    logic [31:0] blk [$];
    logic [31:0] v;
    int unsigned next;
    ref_reset_collars();
    power_up();
    // Memory 0 is repaired in pass 0 and checked in pass 1; memory 1 needs a
    // third pass because its chosen spare row is faulty
    stuck_cells(0, 10, '{2});
    stuck_cells(1, 90, '{1, 2, 3});
    spare_row_fault(1, 0, 5);
    setup(0, MMODE_REPAIR, 128, BG_SOLID, ALG_MARCH_CM, 2);
    ref_run(0);
    chk(run_fail[0] && run_last[0] == 1, $sformatf("reference: fail %0d last pass %0d", run_fail[0], run_last[0]));
    chk(crefs[1].rep.rows[0].state == SPARE_USED && !crefs[1].rep.rows[0].dirty,
        "reference: mem 1 spare row 0 not used and unchecked");
    chk(crefs[0].rep.rows[0].state == SPARE_USED && crefs[0].rep.rows[0].dirty,
        "reference: mem 0 spare row 0 not used and checked");
    run_and_check(0, "final pass", '{0, 1});
    readback(1, RB_STATUS, v);
    chk(v[CST_FAIL_BIT] && v[CST_UNCHECKED_BIT],
        $sformatf("mem 1 RB_STATUS 0x%08h, expected fail and unchecked (mbist.rst 2.8)", v));

    // The program command burns the checked spare of memory 0 only
    kd_fuse_ref_pkg::build_block('{ent(0, 0, 0, 0, 10)}, blk);
    rd(fz(FUSE_NEXT_FREE), v);
    next = v;
    wr(fz(FUSE_CTRL), 32'(1 << CTRL_PROGRAM_BIT));
    do begin
      cycles(200);
      rd(fz(FUSE_STATUS), v);
    end while (v[ST_PROG_BUSY_BIT]);
    chk(v[ST_PROG_DONE_BIT] && !v[ST_PROG_ERROR_BIT] && v[11:8] == PROG_OK,
        $sformatf("program STATUS 0x%08h, expected done with PROG_OK", v));
    foreach (blk[i])
      chk(u_efuse.peek(next + i) == blk[i], $sformatf("fuse word %0d = 0x%08h, expected 0x%08h (mbist.rst 2.6)",
                                                     next + i, u_efuse.peek(next + i), blk[i]));
    chk(u_efuse.peek(next + blk.size()) == 0, "word after the new block not blank");
    crefs[0].set_spare(1'b0, 0, SPARE_USED, ORIGIN_FUSE, 10);
    check_collar(0, "programmed");
    check_collar(1, "not programmed");

    // Nothing checked is left to program
    wr(fz(FUSE_CTRL), 32'(1 << CTRL_CLEAR_BIT));
    wr(fz(FUSE_CTRL), 32'(1 << CTRL_PROGRAM_BIT));
    do begin
      cycles(200);
      rd(fz(FUSE_STATUS), v);
    end while (v[ST_PROG_BUSY_BIT]);
    chk(v[11:8] == PROG_NOTHING, $sformatf("second program code %0d, expected PROG_NOTHING", v[11:8]));
    chk(u_efuse.peek(next + blk.size()) == 0, "second program wrote a block");
  endtask

  // ===========================================================================
  // Test: a collar report held past the verdict timeout
  // ===========================================================================
  task automatic t_verdict_timeout();
    localparam int unsigned LATE_ID = 2 * COLLARS_PER_MBIST + 3;
    logic [31:0] st;
    logic [31:0] v;
    longint      end_cyc;
    ref_reset_collars();
    power_up();
    wr(gl(GLB_IRQ_ENABLE), 32'((1 << (IRQ_MBIST_DONE0 + 2)) | (1 << (IRQ_MBIST_FAIL0 + 2))));
    stuck_cells(LATE_ID, 10, '{1, 2, 3});
    stuck_cells(LATE_ID - 1, 5, '{1});
    g_mem[LATE_ID].u_slot.report_delay = 30;
    setup(2, MMODE_REPAIR, 64, BG_SOLID, ALG_MARCH_CM, 3);
    ref_run(2, 0);
    start(2);
    do @(posedge clk); while (mop[2].cmd != MCMD_RUN_END);
    end_cyc = cyc;
    irq_cyc = -1;
    fork
      wait (irq_cyc >= 0);
      cycles(400);
    join_any
    disable fork;
    chk(irq_cyc >= 0, "no interrupt after a late verdict");
    chk(irq_cyc - end_cyc >= VERDICT_TIMEOUT && irq_cyc - end_cyc <= VERDICT_TIMEOUT + 6,
        $sformatf("interrupt %0d cycles after RUN_END, expected %0d to %0d (mbist.rst 1.4)",
                  irq_cyc - end_cyc, VERDICT_TIMEOUT, VERDICT_TIMEOUT + 6));
    rd(mb(2, MB_STATUS), st);
    chk(st[ST_DONE_BIT] && st[ST_FAIL_BIT] && st[ST_LATE_BIT] && !st[ST_ABORTED_BIT] && st[11:8] == 0,
        $sformatf("STATUS 0x%08h, expected done, fail and late in pass 0 (mbist.rst 1.4)", st));
    rd(mb(2, MB_LATE_MASK), v);
    chk(v == 32'(1 << 3), $sformatf("LATE_MASK 0x%08h, expected 0x%08h", v, 32'(1 << 3)));
    rd(gl(GLB_IRQ_STATUS), v);
    chk(v[IRQ_MBIST_DONE0 + 2] && v[IRQ_MBIST_FAIL0 + 2], $sformatf("IRQ_STATUS 0x%08h lacks done or fail", v));
    // The late pass issues no APPLY
    check_log(2, "late", 1);
    check_collar(LATE_ID, "late");
    check_collar(LATE_ID - 1, "late");

    // The next run is on time again
    g_mem[LATE_ID].u_slot.report_delay = 0;
    wr(gl(GLB_IRQ_STATUS), '1);
    cycles(50);
    setup(2, MMODE_ANALYSE, 64, BG_SOLID, ALG_MARCH_CM);
    ref_run(2);
    run_and_check(2, "on time", '{LATE_ID, LATE_ID - 1});
    rd(mb(2, MB_LATE_MASK), v);
    chk(v == 0, $sformatf("LATE_MASK 0x%08h after an on-time run", v));
  endtask

  // ===========================================================================
  // Test: a March-mode run after a repair run leaves every analyser cleared
  // ===========================================================================
  // RB_STATUS, RB_FIRST_ADDR and RB_FIRST_BITS of one memory
  typedef logic [2:0][31:0] verdict_t;

  localparam logic [31:0] STATUS_MASK = 32'h3337_773F;

  task automatic read_verdict(input int unsigned id, output verdict_t v);
    readback(id, RB_STATUS, v[0]);
    readback(id, RB_FIRST_ADDR, v[1]);
    readback(id, RB_FIRST_BITS, v[2]);
  endtask

  // Reference words after the last run, its first failing READ from the
  // reference log of the run
  function automatic verdict_t verdict_ref(input int unsigned id);
    verdict_t e;
    mfail_t   first;
    bit       found = 1'b0;
    int       low = -1;
    int       high = -1;
    e = '0;
    e[0] = crefs[id].status();
    foreach (mem_fails[id][i])
      if (!found || mem_fails[id][i].seq < first.seq) begin
        first = mem_fails[id][i];
        found = 1'b1;
      end
    if (found) begin
      for (int b = 0; b < int'(imgs[id].width); b++)
        if (first.bits[b]) begin
          if (low < 0) low = b;
          high = b;
        end
      e[1] = {1'b1, 17'b0, 14'(first.addr)};
      e[2] = {1'b1, 15'b0, 8'(high), 8'(low)};
    end
    return e;
  endfunction

  // A cleared first fail shows only its valid bit
  function automatic bit verdict_match(input verdict_t v, input verdict_t e);
    logic [31:0] addr_mask = e[1][31] ? 32'h8000_3FFF : 32'h8000_0000;
    logic [31:0] bits_mask = e[2][31] ? 32'h8000_FFFF : 32'h8000_0000;
    return (v[0] & STATUS_MASK) == e[0] && (v[1] & addr_mask) == e[1] && (v[2] & bits_mask) == e[2];
  endfunction

  task automatic t_march_analyser();
    int unsigned blamed [NUM_MBIST];
    int unsigned unrep  [NUM_MBIST];
    int unsigned fixed  [NUM_MBIST];
    verdict_t    early  [NUM_MEMS];
    ref_reset_collars();
    power_up();

    // Per controller a failing chosen spare row, an unrepairable map and one more map
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      int unsigned base = c * COLLARS_PER_MBIST;
      do blamed[c] = base + $urandom() % COLLARS_PER_MBIST; while (imgs[blamed[c]].spare_rows == 0);
      do unrep[c] = base + $urandom() % COLLARS_PER_MBIST; while (unrep[c] == blamed[c]);
      do fixed[c] = base + $urandom() % COLLARS_PER_MBIST;
      while (fixed[c] == blamed[c] || fixed[c] == unrep[c]);
      stuck_cells(blamed[c], $urandom() % lim(blamed[c], 256), '{1, 2, 3});
      spare_row_fault(blamed[c], 0, 5);
      inject_map(unrep[c], 3, 256);
      inject_map(fixed[c], $urandom() % 3, 256);
      $display("  ctrl %0d: blamed spare row in mem %0d, unrepairable mem %0d, map in mem %0d",
               c, blamed[c], unrep[c], fixed[c]);
    end

    // Repair runs leave every analyser done, with a blame and an unrepairable verdict
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      setup(c, MMODE_REPAIR, 256, BG_SOLID, ALG_MARCH_CM, 2);
      ref_run(c);
      chk(crefs[blamed[c]].row_blame[0] && crefs[unrep[c]].status()[CST_UNREP_BIT],
          $sformatf("reference: ctrl %0d repair run gives no blame in mem %0d or no unrepairable mem %0d",
                    c, blamed[c], unrep[c]));
    end
    for (int c = 0; c < int'(NUM_MBIST); c++) start(c);
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      logic [31:0] st;
      wait_done(c, st);
      check_log(c, "repair", run_fail[c]);
      check_collar(blamed[c], "repair");
      check_collar(unrep[c], "repair");
      check_collar(fixed[c], "repair");
    end

    // One March-mode run at a time, so that each controller's first read-back
    // samples its collar before a verdict given at RUN_END would be ready
    for (int c = 0; c < int'(NUM_MBIST); c++) begin
      int unsigned first = $urandom() % COLLARS_PER_MBIST;
      logic [31:0] st;
      longint      end_cyc;
      setup(c, MMODE_MARCH, 256, BG_CHECKERBOARD, ALG_MARCH_CM);
      ref_run(c);
      start(c);
      do @(posedge clk); while (mop[c].cmd != MCMD_RUN_END);
      end_cyc = cyc;
      do rd(mb(c, MB_STATUS), st); while (!st[ST_DONE_BIT]);
      $display("  ctrl %0d: done, first read-back of mem %0d from cycle %0d after RUN_END", c,
               c * COLLARS_PER_MBIST + first, cyc - end_cyc);
      chk(cyc - end_cyc < longint'(MOP_FAIL_DELAY + RA_VERDICT_CYCLES),
          $sformatf("bench: ctrl %0d first read-back %0d cycles after RUN_END, after the analyser bound",
                    c, cyc - end_cyc));
      for (int i = 0; i < int'(COLLARS_PER_MBIST); i++) begin
        int unsigned id = c * COLLARS_PER_MBIST + (first + i) % COLLARS_PER_MBIST;
        verdict_t    e = verdict_ref(id);
        read_verdict(id, early[id]);
        chk(verdict_match(early[id], e),
            $sformatf("march mem %0d: RB_STATUS 0x%08h FIRST_ADDR 0x%08h FIRST_BITS 0x%08h, expected 0x%08h 0x%08h 0x%08h (collar 2.5, 2.8)",
                      id, early[id][0], early[id][1], early[id][2], e[0], e[1], e[2]));
      end
      check_log(c, "march", run_fail[c]);

      // Nothing changes long after the analyser bound
      cycles(25 * RA_VERDICT_CYCLES);
      for (int i = 0; i < int'(COLLARS_PER_MBIST); i++) begin
        int unsigned id = c * COLLARS_PER_MBIST + i;
        verdict_t    late;
        read_verdict(id, late);
        chk(late == early[id],
            $sformatf("march mem %0d changed after done: 0x%08h 0x%08h 0x%08h, first read 0x%08h 0x%08h 0x%08h",
                      id, late[0], late[1], late[2], early[id][0], early[id][1], early[id][2]));
      end
      check_collar(blamed[c], "march");
      check_collar(unrep[c], "march");
      check_collar(fixed[c], "march");
    end
  endtask

  // ===========================================================================
  // Test: full-depth March on the 16,384x144 memory
  // ===========================================================================
  task automatic t_full_depth();
    kd_fuse_ref_pkg::ref_entry_t a [$];
    int unsigned id = NUM_MEMS - 1;
    int unsigned at;
    fault_t      f;
    logic [31:0] v;
    mfail_t      first;
    ref_reset_collars();
    a = '{ent(id, 0, 2, 0, 9000), ent(id, 1, 1, 0, 100)};
    at = preload_block(REPAIR_BASE, a);
    apply_entries(a);
    power_up();
    f = '0;
    f.kind = F_SA1;   f.victim = main_cell(16383, 143); imgs[id].add_fault(f);
    f.kind = F_TF_UP; f.victim = main_cell(16382, 7);   imgs[id].add_fault(f);
    f.kind = F_SA0;   f.victim = srow_cell(2, 77);      imgs[id].add_fault(f);
    setup(3, MMODE_ANALYSE, 16384, BG_SOLID, ALG_MARCH_CM);
    ref_run(3);
    chk(crefs[id].row_blame[2], "reference: spare row 2 not blamed");
    chk(crefs[id].ra_done && !crefs[id].ra.unrep, "reference: top rows not repairable");
    run_and_check(3, "full depth", '{id});
    first = mem_fails[id][0];
    foreach (mem_fails[id][i]) if (mem_fails[id][i].seq < first.seq) first = mem_fails[id][i];
    readback(id, RB_FIRST_ADDR, v);
    chk(v[31] && v[13:0] == 14'(first.addr), $sformatf("RB_FIRST_ADDR 0x%08h, expected address %0d", v, first.addr));

    // The blamed spare retires and the top rows wait for the next pass
    wr(mb(3, MB_CTRL), 32'(1 << CTRL_APPLY_BIT));
    crefs[id].apply();
    cycles(8);
    check_collar(id, "full depth apply");
  endtask

  // ===========================================================================
  // Test: an abort while a partial selection starts its collars
  // ===========================================================================
  // An APB write with its setup phase in cycle s reaches the controller in
  // s+3 (control path, sections 5.3 and 6.3), and a start or abort request in
  // cycle t puts its first command on o_mop in t+2 (mbist.rst 1.11). Two
  // back-to-back writes of the APB model are 8 cycles apart.
  localparam int unsigned APB_TO_UNIT      = 3;
  localparam int unsigned REQ_TO_MOP       = 2;
  localparam int unsigned APB_BACK_TO_BACK = 8;

  // March run of the low half of controller c, aborted `after` cycles after
  // its start request; the op bus is checked against the placement
  task automatic abort_low_half(input int unsigned c, input int unsigned after, input string tag);
    longint      s_start;
    longint      s_abort;
    longint      t0;
    logic [31:0] st;
    int unsigned starts = 0;
    bit          aborted = 1'b0;
    setup(c, MMODE_MARCH, 64, BG_SOLID, ALG_MATS_P);
    wr(mb(c, MB_MEM_SEL), 32'h0000_FFFF);
    mop_seen.delete();
    mop_mon_ctrl = c;
    start(c);
    s_start = apb_setup_cyc;
    repeat (after - APB_BACK_TO_BACK) @(negedge clk);
    wr(mb(c, MB_CTRL), 32'(1 << CTRL_ABORT_BIT));
    s_abort = apb_setup_cyc;
    chk(s_abort - s_start == after,
        $sformatf("%s: abort write %0d cycles after the start write, placed for %0d", tag,
                  s_abort - s_start, after));
    wait_done(c, st);
    mop_mon_ctrl = -1;
    chk(st[11:0] == 12'h00E, $sformatf("%s: STATUS 0x%08h, expected done, fail and aborted", tag, st));

    // ABORT, RUN_START to collars 0, 1, ... on consecutive cycles, then the
    // ABORT of the abort request
    t0 = s_start + APB_TO_UNIT + REQ_TO_MOP;
    foreach (mop_seen[i]) begin
      mop_seen_t m = mop_seen[i];
      if (i == 0) begin
        chk(m.op.cmd == MCMD_ABORT && m.op.bcast && m.cyc == t0,
            $sformatf("%s: first command %s in cycle %0d, expected a broadcast ABORT in %0d",
                      tag, m.op.cmd.name(), m.cyc, t0));
      end else if (m.op.cmd == MCMD_RUN_START && !aborted) begin
        chk(!m.op.bcast && m.op.collar == starts && m.cyc == t0 + 1 + starts,
            $sformatf("%s: RUN_START to collar %0d (bcast %0d) in cycle %0d, expected collar %0d in %0d",
                      tag, m.op.collar, m.op.bcast, m.cyc, starts, t0 + 1 + starts));
        starts++;
      end else if (m.op.cmd == MCMD_ABORT && !aborted) begin
        chk(m.cyc == s_abort + APB_TO_UNIT + REQ_TO_MOP,
            $sformatf("%s: ABORT of the abort in cycle %0d, expected %0d", tag, m.cyc,
                      s_abort + APB_TO_UNIT + REQ_TO_MOP));
        aborted = 1'b1;
      end else begin
        chk(1'b0, $sformatf("%s: unexpected %s in cycle %0d", tag, m.op.cmd.name(), m.cyc));
      end
    end
    chk(aborted && starts == after - 1,
        $sformatf("%s: %0d RUN_START commands before the ABORT, expected %0d", tag, starts,
                  after - 1));
  endtask

  task automatic t_abort_partial();
    int unsigned c = $urandom() % NUM_MBIST;
    int unsigned k;
    int unsigned id;
    int unsigned after;
    int unsigned applied;
    logic [31:0] st;
    logic [31:0] v;
    ref_reset_collars();
    power_up();
    $display("  controller %0d", c);

    // March runs of the high half after each abort position. RUN_START to
    // collar 0 is on o_mop 3 cycles after the start request and acknowledged
    // 8 cycles later, so the positions run from before the first acknowledge
    // to well into the returning ones.
    for (after = 8; after <= 16; after++) begin
      string tag = $sformatf("abort %0d cycles after the start", after);
      abort_low_half(c, after, tag);
      wr(mb(c, MB_MEM_SEL), 32'hFFFF_0000);
      start(c);
      wait_done(c, st);
      chk(st == 32'h2, $sformatf("%s: next run STATUS 0x%08h, expected 0x00000002 (mbist.rst 1.4, 1.6)",
                                 tag, st));
      rd(mb(c, MB_LATE_MASK), v);
      chk(v == 0, $sformatf("%s: next run LATE_MASK 0x%08h, expected 0", tag, v));
      $display("  %s: next run STATUS 0x%08h LATE_MASK 0x%08h", tag, st, v);
    end

    // A repair run of the high half in the same position: pass 0 fails in
    // one memory, APPLY goes to every selected collar, pass 1 passes
    do k = 16 + $urandom() % 16; while (imgs[c * COLLARS_PER_MBIST + k].spare_rows == 0);
    id    = c * COLLARS_PER_MBIST + k;
    after = 11 + $urandom() % 6;
    stuck_cells(id, $urandom() % 64, '{$urandom() % imgs[id].width});
    $display("  repair run after an abort %0d cycles after the start, memory %0d", after, id);
    abort_low_half(c, after, "repair position");
    setup(c, MMODE_REPAIR, 64, BG_SOLID, ALG_MATS_P, 2);
    wr(mb(c, MB_MEM_SEL), 32'hFFFF_0000);
    ref_run(c);
    chk(!run_fail[c] && run_last[c] == 1, $sformatf("reference: fail %0d after pass %0d, expected repaired in pass 1",
                                                    run_fail[c], run_last[c]));
    mop_seen.delete();
    mop_mon_ctrl = c;
    start(c);
    wait_done(c, st);
    mop_mon_ctrl = -1;
    applied = 0;
    foreach (mop_seen[i]) begin
      if (mop_seen[i].op.cmd == MCMD_APPLY) begin
        chk(!mop_seen[i].op.bcast && mop_seen[i].op.collar == 16 + applied,
            $sformatf("repair: APPLY to collar %0d (bcast %0d), expected collar %0d", mop_seen[i].op.collar,
                      mop_seen[i].op.bcast, 16 + applied));
        applied++;
      end
    end
    chk(applied == 16, $sformatf("repair: %0d APPLY commands, expected one per selected collar (16)", applied));
    chk(st[ST_DONE_BIT] && !st[ST_FAIL_BIT] && !st[ST_ABORTED_BIT] && !st[ST_LATE_BIT] && st[11:8] == 1,
        $sformatf("repair: STATUS 0x%08h, expected done in pass 1 with no fail, abort or late", st));
    rd(mb(c, MB_LATE_MASK), v);
    chk(v == 0, $sformatf("repair: LATE_MASK 0x%08h, expected 0", v));
    check_log(c, "repair", run_fail[c]);
    check_collar(id, "repair");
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
    foreach (crefs[m])
      crefs[m] = new(m, imgs[m].spare_rows, imgs[m].spare_cols, imgs[m].width);
    case (test_name)
      "perf_march": watchdog = 120000;
      "analyse":    watchdog = 60000;
      "mem_full_depth": watchdog = 400000;
      "mem_abort_partial": watchdog = 30000;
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
      "mem_full_depth":         t_full_depth();
      "mem_spare_joint":        t_spare_joint();
      "mem_unrepairable_joint": t_unrepairable_joint();
      "mem_clear_soft_retire":  t_clear_soft_retire();
      "mem_final_pass":         t_final_pass();
      "mem_verdict_timeout":    t_verdict_timeout();
      "mem_march_analyser":     t_march_analyser();
      "mem_abort_partial":      t_abort_partial();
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
