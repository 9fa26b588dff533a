// =============================================================================
// kd_ict_tests.svh : directed and random tests of the engine bench
// =============================================================================

  // ---------------------------------------------------------------------------
  // Thesis example, section 4.4.2.6: eleven nets, shorts {1,5} {2,6} {7,10}
  // ---------------------------------------------------------------------------
  task automatic test_thesis();
    // Table of the example: first-set code and response, then the second-set
    // drive and response in the order applied (member vectors, then group)
    string code_tab [11] = '{"111000", "110100", "110010", "110001", "101100", "101010",
                             "101001", "100110", "100101", "100011", "011100"};
    string resp_tab [11] = '{"111000", "111110", "111011", "110001", "101100", "111110",
                             "111011", "111110", "100101", "100011", "111110"};
    string drv2_tab [11] = '{"000000", "100010", "100001", "000000", "000000", "010010",
                             "010001", "001010", "000000", "000000", "000110"};
    string rsp2_tab [11] = '{"000000", "110010", "110001", "000000", "000000", "110010",
                             "110001", "001110", "000000", "000000", "001110"};
    ict_faults         f;
    ict_ref            r;
    logic [DATA_W-1:0] d;
    f = new();
    f.add_short('{1, 5});
    f.add_short('{2, 6});
    f.add_short('{7, 10});
    run_and_check(f, 11, 0, 1'b0, 1'b0, 3, "thesis", r);
    check(r.vectors == 12, "thesis: model applies 12 vectors");
    check(mon_drive.size() == 12, "thesis: 12 vectors applied");
    for (int v = 0; v < 12 && v < mon_drive.size(); v++) begin
      for (int l = 0; l < 11; l++) begin
        bit exp_d;
        bit exp_r;
        if (v < 6) begin
          exp_d = (code_tab[l][v] == "1");
          exp_r = (resp_tab[l][v] == "1");
        end else begin
          exp_d = (drv2_tab[l][v-6] == "1");
          exp_r = (rsp2_tab[l][v-6] == "1");
        end
        check(mon_drive[v][l] == exp_d, $sformatf("thesis: vector %0d drive of net %0d", v + 1, l));
        check(mon_resp[v][l] == exp_r, $sformatf("thesis: vector %0d response of net %0d", v + 1, l));
      end
      check(mon_drive[v][D2D_LANES-1:11] == '0, $sformatf("thesis: vector %0d untested lanes", v + 1));
    end
    check_lanes(r, "thesis", 0, 11);
    u_bfm.read(ICT_GROUPS, d);
    check(d == 2, "thesis: G = 2");
    u_bfm.read(ICT_KMAX, d);
    check(d == 4, "thesis: K = 4");
    // Short groups numbered by lowest lane: {1,5} 0, {2,6} 1, {7,10} 2
    check(r.entry_short[0] == 0 && r.entry_short[1] == 1 && r.entry_short[4] == 2,
          "thesis: short numbering");
    $display("thesis: 12 vectors, every code and response equal to the example");
  endtask

  // ---------------------------------------------------------------------------
  // Size, spare, dominance and open-value corners
  // ---------------------------------------------------------------------------
  task automatic test_directed(int unsigned seed);
    int ns [2] = '{2, 512};
    int ss [2] = '{0, 16};
    int case_id = 0;
    foreach (ns[i]) foreach (ss[j]) for (int dom = 0; dom < 2; dom++) begin
      for (int ov = 0; ov < 2; ov++) begin
        ict_faults f = new();
        ict_ref    r;
        int        sh [$][$];
        int        op [$];
        seed_rng(seed * 1000 + case_id);
        random_faults(f, ns[i], ss[j], (ns[i] + ss[j] > 4) ? 4 : 1, (ns[i] + ss[j] > 4) ? 4 : 1,
                      sh, op);
        run_and_check(f, ns[i], ss[j], dom[0], ov[0], rnd_range(3, 9),
                      $sformatf("directed N=%0d S=%0d dom=%0d open=%0d", ns[i], ss[j], dom, ov), r);
        check_lanes(r, "directed", 0, (ns[i] < 16) ? ns[i] : 16);
        if (ss[j] != 0) check_lanes(r, "directed spares", D2D_FUNC_LANES, ss[j]);
        case_id++;
      end
    end
    // Fault-free run and a lone short on N=2
    begin
      ict_faults f = new();
      ict_ref    r;
      run_and_check(f, 2, 0, 1'b0, 1'b0, 3, "N=2 clean", r);
      check(r.vectors == 2 && r.p == 2 && !r.fail, "N=2 clean: p = 2, two vectors, pass");
      f.add_short('{0, 1});
      run_and_check(f, 2, 0, 1'b1, 1'b1, 3, "N=2 short", r);
      check(r.nshort == 1, "N=2 short: one short");
      check_lanes(r, "N=2 short", 0, 2);

      // A short whose other member is open leaves lane 20 with a response of its own
      f.clear();
      f.add_short('{20, 21});
      f.add_open(21);
      run_and_check(f, 64, 0, 1'b0, 1'b0, 3, "short with an open member", r);
      check(r.nuncl == 1, "short with an open member: one unclassified net");
      check_lanes(r, "short with an open member", 16, 16);
    end
    $display("directed: %0d corner runs", case_id + 3);
  endtask

  // ---------------------------------------------------------------------------
  // Faults on spares; remap skips faulty and untested spares
  // ---------------------------------------------------------------------------
  task automatic test_spare();
    ict_faults f = new();
    ict_ref    r;
    f.add_open(D2D_FUNC_LANES + 3);
    f.add_short('{7, D2D_FUNC_LANES + 8});
    f.add_open(40);
    f.add_open(41);
    run_and_check(f, 100, 16, 1'b0, 1'b1, 4, "spare faults", r);
    check(!r.remap_valid[3] && !r.remap_valid[8], "spare: faulty spares unused");
    check(r.remap_valid[0] && r.remap_lane[0] == 7, "spare: lane 7 on spare 512");
    check(!r.unrepairable, "spare: repairable");
    check_lanes(r, "spare", D2D_FUNC_LANES, 16);

    // Spares beyond S are not good, whatever they read
    f.clear();
    f.add_open(3);
    f.add_open(9);
    f.add_open(D2D_FUNC_LANES);
    run_and_check(f, 64, 2, 1'b1, 1'b0, 3, "spare S=2", r);
    check(r.unrepairable && r.remap_valid[1] && !r.remap_valid[0], "spare S=2: one good spare");
    $display("spare: remap excludes faulty and untested spares");
  endtask

  task automatic test_unrepairable();
    ict_faults f = new();
    ict_ref    r;
    for (int i = 0; i < 6; i++) f.add_open(10 * i + 5);
    run_and_check(f, 512, 4, 1'b0, 1'b0, 3, "unrepairable", r);
    check(r.unrepairable, "unrepairable: flagged");
    f.clear();
    for (int i = 0; i < 17; i++) f.add_open(i * 3);
    run_and_check(f, 512, 16, 1'b1, 1'b1, 3, "unrepairable 17", r);
    check(r.unrepairable, "unrepairable 17: flagged");
    $display("unrepairable: flagged when good spares run out");
  endtask

  task automatic test_too_many();
    ict_faults f = new();
    ict_ref    r;
    // 64 faulty nets still fit the table
    for (int k = 0; k < 16; k++) f.add_short('{8 * k, 8 * k + 1, 8 * k + 2, 8 * k + 3});
    run_and_check(f, 512, 0, 1'b0, 1'b0, 3, "64 faulty", r);
    check(!r.too_many && r.entry_lane.size() == 64, "64 faulty: diagnosed");
    f.clear();
    for (int l = 0; l < 70; l++) f.add_open(l * 7);
    run_and_check(f, 512, 16, 1'b0, 1'b1, 3, "too many", r);
    check(r.too_many && r.unrepairable, "too many: status");
    $display("too many: run ends after the first set");
  endtask

  // ---------------------------------------------------------------------------
  // Lock and software abort mid-run, then a clean run
  // ---------------------------------------------------------------------------
  task automatic test_abort(int unsigned seed);
    ict_faults         f = new();
    ict_ref            r;
    logic [DATA_W-1:0] d;
    int                sh [$][$];
    int                op [$];
    seed_rng(seed + 77);
    random_faults(f, 512, 16, 4, 4, sh, op);
    u_pkg.configure(f, 1'b1, 1'b0);
    for (int k = 0; k < 4; k++) begin
      int delay = rnd_range(10, 1500);
      configure(512, 16, 1'b1, 1'b0, 3);
      start_run();
      repeat (delay) @(posedge i_clk);
      #1;
      check(d2d_test_en, "abort: run still driving");
      if (k[0]) begin
        i_lock = 1'b1;
        #0.1;
        check(!d2d_test_en, "abort: test enable low in the cycle lock rises");
        u_bfm.write(ICT_CTRL, 32'h1, 1'b1);
        @(posedge i_clk);
        #1;
        i_lock = 1'b0;
      end else begin
        u_bfm.write(ICT_CTRL, 32'h3);
      end
      repeat (3) @(posedge i_clk);
      #1;
      check(!d2d_test_en && d2d_tx == '0, "abort: lanes idle");
      read_status(d);
      check(d == (32'h1 << ICT_ST_ABORTED_BIT), $sformatf("abort: status 0x%0h", d));
      u_bfm.read(ICT_COUNTS, d);
      check(d == 0, "abort: counts cleared");
      u_bfm.read(ICT_VECTORS, d);
      check(d == 0, "abort: vectors cleared");
      u_bfm.read(ICT_RES_DATA, d);
      check(d == 0, "abort: window cleared");
      check(remap_valid == '0 && !done, "abort: remap and done low");
    end
    // Abort while idle does nothing
    u_bfm.write(ICT_CTRL, 32'h2);
    run_and_check(f, 512, 16, 1'b1, 1'b0, 3, "after abort", r);
    $display("abort: lock and software abort mid-run");
  endtask

  // ---------------------------------------------------------------------------
  // Register map errors, per-master windows
  // ---------------------------------------------------------------------------
  task automatic test_regs();
    logic [DATA_W-1:0] d;
    logic [DATA_W-1:0] e;
    ict_faults         f = new();
    ict_ref            r;
    reset_dut();
    u_bfm.read(ICT_CONFIG, d);
    check(d == 32'h200, "regs: CONFIG reset");
    u_bfm.read(ICT_SETTLE, d);
    check(d == 8, "regs: SETTLE reset");
    u_bfm.read(ICT_CTRL, d, 1'b1);
    u_bfm.read(8'hF0, d, 1'b1);
    u_bfm.read(8'h3C, d, 1'b1);
    u_bfm.read(8'h42, d, 1'b1);
    u_bfm.write(ICT_STATUS, 32'h0, 1'b1);
    u_bfm.write(ICT_VECTORS, 32'h0, 1'b1);
    u_bfm.write(ICT_REMAP0, 32'h0, 1'b1);
    u_bfm.write(ICT_LANE_DATA, 32'h0, 1'b1);
    u_bfm.write(ICT_CONFIG, 32'h1, 1'b1);
    u_bfm.write(ICT_CONFIG, 32'h201, 1'b1);
    u_bfm.write(ICT_CONFIG, (32'd17 << ICT_CFG_S_LSB) | 32'd10, 1'b1);
    u_bfm.write(ICT_SETTLE, 32'd2, 1'b1);
    u_bfm.write(ICT_LANE_ADDR, 32'd528, 1'b1);
    u_bfm.read(ICT_RES_ADDR, d, 1'b1, reg_master_e'(2'd3));
    u_bfm.read(ICT_CONFIG, d);
    check(d == 32'h200, "regs: CONFIG unchanged by refused writes");
    u_bfm.read(ICT_SETTLE, d);
    check(d == 8, "regs: SETTLE unchanged by refused writes");

    // Busy: idle-only registers refuse, windows refuse, status reads
    f.add_short('{3, 4});
    u_pkg.configure(f, 1'b0, 1'b0);
    configure(16, 0, 1'b0, 1'b0, 3);
    start_run();
    u_bfm.write(ICT_CONFIG, 32'd20, 1'b1);
    u_bfm.write(ICT_SETTLE, 32'd5, 1'b1);
    u_bfm.write(ICT_CTRL, 32'h1, 1'b1);
    u_bfm.read(ICT_RES_DATA, d, 1'b1);
    u_bfm.read(ICT_LANE_DATA, d, 1'b1);
    read_status(d);
    check(d[ICT_ST_BUSY_BIT], "regs: busy while running");
    wait_done();
    r = new(16, 0, 1'b0, 1'b0);
    r.run(f);
    check_results(r, "regs run");

    // Window addresses are kept per master
    u_bfm.write(ICT_RES_ADDR, 32'd1, 1'b0, MASTER_APB);
    u_bfm.write(ICT_RES_ADDR, 32'd0, 1'b0, MASTER_TAP);
    u_bfm.read(ICT_RES_DATA, d, 1'b0, MASTER_TAP);
    u_bfm.read(ICT_RES_DATA, e, 1'b0, MASTER_APB);
    check(d[9:0] == 3 && e[9:0] == 4, "regs: per-master result address");
    u_bfm.read(ICT_RES_ADDR, d, 1'b0, MASTER_TAP);
    u_bfm.read(ICT_RES_ADDR, e, 1'b0, MASTER_APB);
    check(d == 1 && e == 2, "regs: result address advances per master");
    u_bfm.write(ICT_LANE_ADDR, 32'd527, 1'b0, MASTER_PROC);
    u_bfm.read(ICT_LANE_DATA, d, 1'b0, MASTER_PROC);
    check(u_bfm.last_latency == 2, "regs: window answers two cycles after the request");
    u_bfm.read(ICT_LANE_ADDR, d, 1'b0, MASTER_PROC);
    check(d == 0, "regs: lane address wraps");
    u_bfm.read(ICT_STATUS, d);
    check(u_bfm.last_latency == 1, "regs: answers one cycle after the request");

    // Start while locked answers error
    i_lock = 1'b1;
    u_bfm.write(ICT_CTRL, 32'h1, 1'b1);
    i_lock = 1'b0;
    $display("regs: map, errors and per-master windows");
  endtask

  // ---------------------------------------------------------------------------
  // Functional reset mid-run, an access in the first cycle after it
  // ---------------------------------------------------------------------------
  task automatic test_reset(int unsigned seed);
    ict_faults         f = new();
    ict_ref            r;
    logic [DATA_W-1:0] d;
    bit                err_bit;
    int                sh [$][$];
    int                op [$];
    seed_rng(seed + 99);
    random_faults(f, 300, 8, 4, 4, sh, op);
    u_pkg.configure(f, 1'b0, 1'b1);
    configure(300, 8, 1'b0, 1'b1, 5);
    start_run();
    repeat (rnd_range(100, 3000)) @(posedge i_clk);
    #1;
    i_rst_n = 1'b0;
    #0.1;
    check(!d2d_test_en && d2d_tx == '0, "reset: lanes idle at once");
    repeat (2) @(posedge i_clk);
    #1;
    check(!reg_rsp_valid, "reset: no answer in reset");
    i_rst_n = 1'b1;
    // First cycle after release
    u_bfm.access(MASTER_APB, 1'b0, ICT_STATUS, '0, d, err_bit);
    check(!err_bit, "reset: first access answers");
    check(d == 0, "reset: status reset");
    u_bfm.read(ICT_CONFIG, d);
    check(d == 32'h200, "reset: config reset");
    check(remap_valid == '0 && !done && !fail, "reset: outputs reset");
    run_and_check(f, 300, 8, 1'b0, 1'b1, 5, "after reset", r);
    $display("reset: mid-run reset and access after release");
  endtask

  // ---------------------------------------------------------------------------
  // First cycles after each reset: result window, counts, then a full run
  // ---------------------------------------------------------------------------
  // Resets while idle after a run, in mid-run and in the cycle after a start.
  // The window and counts are read from the first cycle after release. The
  // first run after the reset has two shorts and three opens under both
  // dominances, so the group, member and level fields of every entry are
  // compared with the model.
  task automatic test_reset_first(int unsigned seed);
    ict_faults         f = new();
    ict_ref            r;
    logic [DATA_W-1:0] d;
    logic [DATA_W-1:0] aux;
    bit                err_bit;
    int                sh [$][$];
    int                op [$];
    seed_rng(seed + 131);
    for (int k = 0; k < 3; k++) begin
      bit wired_and  = k[0];
      bit open_value = !k[0];
      int n          = rnd_range(24, 200);

      f.clear();
      f.add_short('{3, 9, 17});
      f.add_short('{5, 11});
      f.add_open(7);
      f.add_open(20);
      f.add_open(D2D_FUNC_LANES + 1);
      u_pkg.configure(f, wired_and, open_value);

      // Reset point
      unique case (k)
        0: run_and_check(f, n, 4, wired_and, open_value, 3, "reset-first idle", r);
        1: begin
          configure(n, 4, wired_and, open_value, 3);
          start_run();
          repeat (rnd_range(20, 400)) @(posedge i_clk);
        end
        default: begin
          configure(n, 4, wired_and, open_value, 3);
          start_run();
        end
      endcase
      #1;
      i_rst_n = 1'b0;
      repeat (2) @(posedge i_clk);
      #1;
      i_rst_n = 1'b1;

      // First accesses after release
      u_bfm.access(MASTER_APB, 1'b0, ICT_COUNTS, '0, d, err_bit);
      check(!err_bit && (d == 0), $sformatf("reset-first %0d: counts 0x%0h", k, d));
      u_bfm.write(ICT_RES_ADDR, 32'h0);
      for (int e = 0; e < 4; e++) begin
        u_bfm.read(ICT_RES_AUX, aux);
        u_bfm.read(ICT_RES_DATA, d);
        check((d == '0) && (aux == '0), $sformatf("reset-first %0d: entry %0d reads zero", k, e));
      end
      u_bfm.read(ICT_GROUPS, d);
      check(d == 0, $sformatf("reset-first %0d: groups", k));
      u_bfm.read(ICT_KMAX, d);
      check(d == 0, $sformatf("reset-first %0d: K", k));
      check(remap_valid == '0 && !done && !fail, $sformatf("reset-first %0d: outputs", k));

      // First run after the reset
      run_and_check(f, n, 4, wired_and, open_value, 3, $sformatf("reset-first %0d run", k), r);
    end
    $display("reset-first: window and first run after three resets");
  endtask

  // ---------------------------------------------------------------------------
  // Random configurations against the model
  // ---------------------------------------------------------------------------
  task automatic test_random(int unsigned seed, int cases);
    for (int c = 0; c < cases; c++) begin
      ict_faults f = new();
      ict_ref    r;
      int        sh [$][$];
      int        op [$];
      int        n;
      int        s;
      seed_rng(seed * 100003 + c);
      n = (rnd() % 4 == 0) ? rnd_range(2, 40) : rnd_range(2, 512);
      s = rnd_range(0, 16);
      random_faults(f, n, s, 4, 4, sh, op);
      run_and_check(f, n, s, rnd() % 2, rnd() % 2, rnd_range(3, 8),
                    $sformatf("random case %0d seed %0d N=%0d S=%0d", c, seed * 100003 + c, n, s), r);
    end
    $display("random: %0d cases", cases);
  endtask

  // ---------------------------------------------------------------------------
  // Diagnosis target: 512 lanes, up to four shorts and four opens
  // ---------------------------------------------------------------------------
  task automatic test_perf(int unsigned seed, int cases);
    int     exact_count = 0;
    int     bound_fail = 0;
    int     max_vectors = 0;
    longint sum_vectors = 0;
    longint start_cycle;
    longint run_cycles = 0;
    string  misses [$];
    for (int c = 0; c < cases; c++) begin
      ict_faults         f = new();
      ict_ref            r;
      int                sh [$][$];
      int                op [$];
      int unsigned       case_seed = seed * 100003 + c;
      bit                exact;
      bit                wired_and;
      bit                open_value;
      logic [DATA_W-1:0] vec;
      logic [DATA_W-1:0] p;
      logic [DATA_W-1:0] g;
      logic [DATA_W-1:0] k;
      seed_rng(case_seed);
      random_faults(f, 512, 0, 4, 4, sh, op);
      wired_and  = rnd() % 2;
      open_value = rnd() % 2;
      r = new(512, 0, wired_and, open_value);
      r.run(f);
      u_pkg.configure(f, wired_and, open_value);
      configure(512, 0, wired_and, open_value, 3);
      start_cycle = cycle;
      start_run();
      wait_done();
      run_cycles += cycle - start_cycle;
      check_results(r, $sformatf("perf case %0d seed %0d", c, case_seed));
      diagnosed_exactly(sh, op, exact);
      u_bfm.read(ICT_VECTORS, vec);
      u_bfm.read(ICT_P, p);
      u_bfm.read(ICT_GROUPS, g);
      u_bfm.read(ICT_KMAX, k);
      if (vec > p + g + k) bound_fail++;
      if (int'(vec) > max_vectors) max_vectors = int'(vec);
      sum_vectors += vec;
      if (exact) exact_count++;
      else misses.push_back($sformatf("case %0d seed %0d shorts %p opens %p", c, case_seed, sh, op));
    end
    $display("perf-ict: %0d cases on 512 lanes, %0d diagnosed exactly (%0.2f%%)",
             cases, exact_count, 100.0 * exact_count / cases);
    $display("perf-ict: vector count above p+K+G in %0d cases; max %0d, mean %0.2f vectors",
             bound_fail, max_vectors, real'(sum_vectors) / cases);
    $display("perf-ict: mean run %0.0f cycles from start to done", real'(run_cycles) / cases);
    $display("perf-ict: %0d misses", misses.size());
    foreach (misses[i]) $display("perf-ict miss: %s", misses[i]);
    check(exact_count * 100 >= cases * 99, "perf: at least 99% diagnosed exactly");
    check(bound_fail == 0, "perf: vector count never above p+K+G");
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler port helpers
  // ---------------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) @(posedge i_clk);
    #1;
  endtask

  task automatic clear_segments();
    seg_drive.delete();
    seg_resp.delete();
    seg_cycles.delete();
    seg_start.delete();
    mon_drive.delete();
    mon_resp.delete();
  endtask

  // Take in the first cycle with ready high; t is the take cycle
  task automatic sched_start(output longint t, input bit with_abort = 1'b0);
    int waited;
    waited = 0;
    tick();
    while (!sched_ready) begin
      tick();
      waited++;
      if (waited > RUN_WATCHDOG) $fatal(1, "start ready never rose");
    end
    t           = cycle;
    sched_valid = 1'b1;
    sched_abort = with_abort;
    tick();
    sched_valid = 1'b0;
    sched_abort = 1'b0;
    check(take_cycles.size() != 0 && take_cycles[$] == t,
          $sformatf("start with valid and ready in cycle %0d taken", t));
  endtask

  task automatic wait_report(int ends, output longint e);
    int waited;
    waited = 0;
    while (end_cycles.size() <= ends) begin
      tick();
      waited++;
      if (waited > RUN_WATCHDOG) $fatal(1, "no end report after %0d cycles", waited);
    end
    e = end_cycles[ends];
  endtask

  task automatic expect_report(int ends, longint e, eng_end_e result, string what);
    tick(8);
    check(end_cycles.size() == ends + 1, $sformatf("%s: %0d end reports", what, end_cycles.size() - ends));
    if (end_cycles.size() > ends) begin
      check(end_cycles[ends] == e, $sformatf("%s: report in cycle %0d, expected %0d", what,
            end_cycles[ends], e));
      check(end_results[ends] == result, $sformatf("%s: result %0d, expected %0d", what,
            end_results[ends], result));
    end
  endtask

  task automatic expect_ready(longint from, longint to, bit value, string what);
    for (longint c = from; c <= to; c++) begin
      if (!ready_hist.exists(c) || ready_hist[c] != value) begin
        check(1'b0, $sformatf("%s: start ready not %0b in cycle %0d", what, value, c));
        return;
      end
    end
  endtask

  task automatic pulse_abort_at(longint c);
    tick();
    while (cycle < c) tick();
    check(cycle == c, $sformatf("abort pulse meant for cycle %0d came in %0d", c, cycle));
    sched_abort = 1'b1;
    tick();
    sched_abort = 1'b0;
  endtask

  // Aborted run: STATUS aborted only, results as after a start, lanes idle
  task automatic expect_aborted(string what);
    logic [DATA_W-1:0] d;
    read_status(d);
    check(d == (32'h1 << ICT_ST_ABORTED_BIT), $sformatf("%s: status 0x%0h", what, d));
    u_bfm.read(ICT_COUNTS, d);
    check(d == 0, {what, ": counts cleared"});
    u_bfm.read(ICT_VECTORS, d);
    check(d == 0, {what, ": vectors cleared"});
    check(!d2d_test_en && d2d_tx == '0 && !done && remap_valid == '0, {what, ": lanes and outputs idle"});
  endtask

  // Scheduled run against the model, with its report at done
  task automatic sched_run_and_check(ict_faults f, int n, int s, bit wired_and, bit open_value,
                                     int settle, string tag, output ict_ref r, output longint t,
                                     output longint e);
    int ends;
    r = new(n, s, wired_and, open_value);
    r.run(f);
    u_pkg.configure(f, wired_and, open_value);
    configure(n, s, wired_and, open_value, settle);
    clear_segments();
    ends = end_cycles.size();
    sched_start(t);
    wait_report(ends, e);
    tick();
    check(done_rises.size() != 0 && done_rises[$] == e, $sformatf("%s: report in the done cycle", tag));
    check(enable_rises.size() != 0 && enable_rises[$] == t + 3, $sformatf("%s: test enable rose in cycle %0d, take %0d",
          tag, enable_rises.size() ? enable_rises[$] : -1, t));
    check_results(r, tag);
    expect_report(ends, e, r.fail ? ENG_FAIL : ENG_PASS, tag);
  endtask

  // A faulted package on 64 lanes with a deterministic run length
  function automatic ict_faults sched_faults();
    ict_faults f = new();
    f.add_short('{3, 9});
    f.add_open(20);
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // Start ready
  // ---------------------------------------------------------------------------
  task automatic test_sched_ready(int unsigned seed);
    ict_faults f;
    ict_ref    r;
    longint    v;
    longint    t;
    longint    e;
    longint    d;
    int        ends;
    seed_rng(seed + 211);
    hist_on = 1'b1;

    // High in the cycle after the edge that samples reset high
    i_rst_n = 1'b0;
    tick(3);
    i_rst_n = 1'b1;
    v = cycle;
    tick(20);
    expect_ready(v, v, 1'b0, "in reset");
    expect_ready(v + 1, v + 18, 1'b1, "idle after reset");
    check(take_cycles.size() == 0 && !d2d_test_en, "ready without valid starts nothing");

    // Low in the cycle the lock is high; a held valid is taken as it falls
    f = sched_faults();
    u_pkg.configure(f, 1'b0, 1'b0);
    configure(64, 0, 1'b0, 1'b0, 3);
    i_lock = 1'b1;
    v = cycle;
    tick(2);
    sched_valid = 1'b1;
    tick(10);
    i_lock = 1'b0;
    d = cycle;
    tick();
    sched_valid = 1'b0;
    expect_ready(v, d - 1, 1'b0, "lock");
    check(take_cycles.size() != 0 && take_cycles[$] == d, "take in the cycle the lock falls");
    ends = end_cycles.size();
    wait_report(ends, e);
    tick(4);
    expect_ready(d + 1, e, 1'b0, "scheduled run");
    expect_ready(e + 1, e + 3, 1'b1, "after the scheduled run");

    // A direct run holds it low until it ends and reports nothing
    ends = end_cycles.size();
    clear_segments();
    u_bfm.write(ICT_CTRL, 32'h1);
    v = req_cycles[$];
    tick();
    sched_valid = 1'b1;
    while (take_cycles.size() == 0 || take_cycles[$] <= v) tick();
    sched_valid = 1'b0;
    t = take_cycles[$];
    d = done_rises[$];
    check(d > v, "direct run done");
    expect_ready(v + 1, d, 1'b0, "direct run");
    check(t > d && t <= d + 2, $sformatf("take in cycle %0d after a direct run done in %0d", t, d));
    $display("INFO: direct run done in cycle %0d, queued start taken in %0d", d, t);
    wait_report(ends, e);
    check(e > t, "the first report belongs to the scheduled run");
    expect_report(ends, e, ENG_FAIL, "run queued behind a direct run");
    expect_ready(t + 1, t + 2, 1'b0, "two cycles after a take");
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // End reports of completed runs
  // ---------------------------------------------------------------------------
  task automatic test_sched_end(int unsigned seed);
    ict_faults f;
    ict_ref    r;
    longint    t;
    longint    e;
    longint    v;
    int        ends;
    int        sh [$][$];
    int        op [$];
    seed_rng(seed + 223);
    reset_dut();

    // Pass, fail and a random case
    f = new();
    sched_run_and_check(f, 64, 2, 1'b0, 1'b0, 3, "scheduled clean run", r, t, e);
    f = sched_faults();
    sched_run_and_check(f, 64, 0, 1'b1, 1'b1, 4, "scheduled failing run", r, t, e);
    f = new();
    random_faults(f, 512, 16, 4, 4, sh, op);
    sched_run_and_check(f, 512, 16, rnd() % 2, rnd() % 2, rnd_range(3, 8), "scheduled random run",
                        r, t, e);

    // Too many faulty nets ends at done with a fail report
    f = new();
    for (int l = 0; l < 70; l++) f.add_open(l * 7);
    sched_run_and_check(f, 512, 16, 1'b0, 1'b1, 3, "scheduled too many", r, t, e);
    check(r.too_many, "scheduled too many: model agrees");

    // The same run started directly takes as long and reports nothing
    f = sched_faults();
    sched_run_and_check(f, 64, 0, 1'b0, 1'b0, 3, "scheduled length", r, t, e);
    ends = end_cycles.size();
    clear_segments();
    u_bfm.write(ICT_CTRL, 32'h1);
    v = req_cycles[$];
    wait_done();
    tick(8);
    check(end_cycles.size() == ends, "direct run: no end report");
    check(done_rises[$] - v == e - t, $sformatf("direct run length %0d, scheduled %0d",
          done_rises[$] - v, e - t));
    check(enable_rises[$] == v + 3, "direct run: test enable three cycles after the write");
    check_results(r, "direct run");
  endtask

  // ---------------------------------------------------------------------------
  // Aborts of scheduled runs
  // ---------------------------------------------------------------------------
  task automatic test_sched_abort(int unsigned seed);
    ict_faults f;
    ict_ref    r;
    longint    t;
    longint    e;
    longint    c;
    longint    v;
    longint    len;
    int        ends;
    int        enables;
    seed_rng(seed + 227);
    reset_dut();
    f = sched_faults();
    sched_run_and_check(f, 64, 0, 1'b0, 1'b0, 3, "abort reference run", r, t, e);
    len = e - t;

    // Scheduler abort in mid-run
    ends = end_cycles.size();
    sched_start(t);
    c = t + rnd_range(4, int'(len) - 10);
    pulse_abort_at(c);
    wait_report(ends, e);
    expect_report(ends, e, ENG_ABORTED, "scheduler abort");
    check(e == c + 2, $sformatf("scheduler abort in %0d reported in %0d", c, e));
    check(done_rises[$] < t, "scheduler abort: no done");
    expect_aborted("scheduler abort");

    // Abort in the take cycle: no lane is driven
    ends    = end_cycles.size();
    enables = enable_rises.size();
    sched_start(t, 1'b1);
    wait_report(ends, e);
    expect_report(ends, e, ENG_ABORTED, "abort in the take cycle");
    check(e == t + 3, $sformatf("abort in the take cycle %0d reported in %0d", t, e));
    check(enable_rises.size() == enables, "abort in the take cycle: test enable stayed low");
    expect_aborted("abort in the take cycle");

    // Aborts around the natural end
    for (int k = 4; k >= -1; k--) begin
      string what;
      what = $sformatf("abort %0d cycles before the natural end", k);
      clear_segments();
      ends = end_cycles.size();
      sched_start(t);
      c = t + len - k;
      pulse_abort_at(c);
      wait_report(ends, e);
      if (k >= 2) begin
        expect_report(ends, e, ENG_ABORTED, what);
        check(e == c + 2, $sformatf("%s: reported in %0d, abort in %0d", what, e, c));
        expect_aborted(what);
      end else begin
        expect_report(ends, e, ENG_FAIL, what);
        check(e == t + len, $sformatf("%s: reported in %0d, natural end %0d", what, e, t + len));
        check_results(r, what);
      end
    end

    // CTRL abort of a scheduled run
    ends = end_cycles.size();
    sched_start(t);
    tick(rnd_range(5, 300));
    u_bfm.write(ICT_CTRL, 32'h2);
    c = req_cycles[$];
    wait_report(ends, e);
    expect_report(ends, e, ENG_ABORTED, "CTRL abort");
    check(e == c + 2, $sformatf("CTRL abort in %0d reported in %0d", c, e));
    expect_aborted("CTRL abort");

    // Lock in mid-run, and in the cycle after the take
    for (int i = 0; i < 2; i++) begin
      string what;
      what = i ? "lock in the cycle after the take" : "lock in mid-run";
      ends = end_cycles.size();
      sched_start(t);
      if (i == 0) tick(rnd_range(5, 300));
      c = cycle;
      i_lock = 1'b1;
      tick(4);
      i_lock = 1'b0;
      wait_report(ends, e);
      expect_report(ends, e, ENG_ABORTED, what);
      check(e == ((c == t + 1) ? c + 2 : c + 1), $sformatf("%s: lock in %0d (take %0d) reported in %0d",
            what, c, t, e));
      expect_aborted(what);
    end

    // Scheduler abort in a direct run and while idle is ignored
    ends = end_cycles.size();
    clear_segments();
    u_bfm.write(ICT_CTRL, 32'h1);
    v = req_cycles[$];
    pulse_abort_at(v + 3);
    pulse_abort_at(v + 100);
    wait_done();
    check(done_rises[$] - v == len, "direct run with scheduler aborts: length");
    check_results(r, "direct run with scheduler aborts");
    pulse_abort_at(cycle + 2);
    tick(8);
    check(end_cycles.size() == ends, "scheduler aborts outside a scheduled run: no report");
    check(done, "scheduler abort while idle: done kept");

    // Lock in the cycle before done is due, after fail is final: a direct
    // run keeps fail beside aborted, a scheduled run shows aborted only
    for (int i = 0; i < 2; i++) begin
      string             what;
      logic [DATA_W-1:0] d;
      what = i ? "scheduled run locked before done" : "direct run locked before done";
      ends = end_cycles.size();
      clear_segments();
      if (i == 0) begin
        u_bfm.write(ICT_CTRL, 32'h1);
        v = req_cycles[$];
      end else begin
        sched_start(t);
        v = t;
      end
      tick();
      while (cycle < v + len - 1) tick();
      c      = cycle;
      i_lock = 1'b1;
      tick(4);
      i_lock = 1'b0;
      if (i == 0) begin
        tick(8);
        check(end_cycles.size() == ends, {what, ": no report"});
        read_status(d);
        check(d == ((32'h1 << ICT_ST_ABORTED_BIT) | (32'h1 << ICT_ST_FAIL_BIT)),
              $sformatf("%s: status 0x%0h", what, d));
        check(fail && !done, {what, ": fail kept, done low"});
      end else begin
        wait_report(ends, e);
        expect_report(ends, e, ENG_ABORTED, what);
        check(e == c + 1, $sformatf("%s: lock in %0d reported in %0d", what, c, e));
        expect_aborted(what);
        check(!fail, {what, ": fail low"});
      end
    end

    // A reset stops a scheduled run without a report
    ends = end_cycles.size();
    sched_start(t);
    tick(rnd_range(5, 300));
    i_rst_n = 1'b0;
    tick(2);
    i_rst_n = 1'b1;
    tick(int'(len) + 50);
    check(end_cycles.size() == ends, "reset in a scheduled run: no report");
  endtask

  // ---------------------------------------------------------------------------
  // Ownership
  // ---------------------------------------------------------------------------
  task automatic expect_write(logic [REG_OFFSET_W-1:0] offset, logic [DATA_W-1:0] data, bit exp_err,
                              string what);
    logic [DATA_W-1:0] d;
    bit                err;
    u_bfm.access(MASTER_APB, 1'b1, offset, data, d, err);
    check(err == exp_err, $sformatf("%s: error %0b, expected %0b", what, err, exp_err));
  endtask

  task automatic test_sched_own(int unsigned seed);
    ict_faults         f;
    ict_ref            r;
    logic [DATA_W-1:0] st;
    logic [DATA_W-1:0] d;
    longint            t;
    longint            e;
    longint            c;
    bit                err;
    int                ends;
    int                takes;
    int                enables;
    seed_rng(seed + 229);
    reset_dut();
    f = sched_faults();
    sched_run_and_check(f, 64, 0, 1'b0, 1'b0, 3, "ownership reference run", r, t, e);

    // Owned and idle: CTRL start and abort refused, nothing starts
    read_status(st);
    sched_own = 1'b1;
    enables   = enable_rises.size();
    takes     = take_cycles.size();
    expect_write(ICT_CTRL, 32'h1, 1'b1, "owned CTRL start");
    expect_write(ICT_CTRL, 32'h2, 1'b1, "owned idle CTRL abort");
    expect_write(ICT_CTRL, 32'h3, 1'b1, "owned CTRL start and abort");
    tick(10);
    check(enable_rises.size() == enables && take_cycles.size() == takes, "owned: nothing started");
    read_status(d);
    check(d == st, $sformatf("owned: STATUS 0x%0h, was 0x%0h", d, st));
    expect_write(ICT_SETTLE, 32'd3, 1'b0, "owned SETTLE write");
    expect_write(ICT_RES_ADDR, 32'd0, 1'b0, "owned RES_ADDR write");
    check_results(r, "owned, after refused writes");

    // Owned run: CTRL abort refused, the run ends with its own result
    clear_segments();
    ends = end_cycles.size();
    sched_start(t);
    tick(rnd_range(5, 200));
    expect_write(ICT_CTRL, 32'h2, 1'b1, "owned busy CTRL abort");
    wait_report(ends, e);
    expect_report(ends, e, ENG_FAIL, "owned run with a refused abort");
    check_results(r, "owned run with a refused abort");

    // Ownership falling in a run: it still reports, and CTRL abort works again
    clear_segments();
    ends = end_cycles.size();
    sched_start(t);
    tick(rnd_range(5, 200));
    sched_own = 1'b0;
    wait_report(ends, e);
    expect_report(ends, e, ENG_FAIL, "run after the ownership fell");
    sched_own = 1'b1;
    ends = end_cycles.size();
    sched_start(t);
    tick(rnd_range(5, 200));
    sched_own = 1'b0;
    u_bfm.access(MASTER_APB, 1'b1, ICT_CTRL, 32'h2, d, err);
    check(!err, "CTRL abort after the ownership fell: accepted");
    c = req_cycles[$];
    wait_report(ends, e);
    expect_report(ends, e, ENG_ABORTED, "CTRL abort after the ownership fell");
    check(e == c + 2, "CTRL abort after the ownership fell: report cycle");

    // Not owned: a direct start is accepted and reports nothing
    ends = end_cycles.size();
    clear_segments();
    expect_write(ICT_CTRL, 32'h1, 1'b0, "CTRL start not owned");
    wait_done();
    tick(8);
    check(end_cycles.size() == ends, "direct run not owned: no report");
    check_results(r, "direct run not owned");
  endtask


  // ---------------------------------------------------------------------------
  // Register requests in the take cycle
  // ---------------------------------------------------------------------------
  task automatic req_at_take(bit write, logic [REG_OFFSET_W-1:0] offset, logic [DATA_W-1:0] data,
                             output bit err, output logic [DATA_W-1:0] rdata, output longint t);
    int waited;
    waited = 0;
    tick();
    while (!sched_ready) begin
      tick();
      if (++waited > RUN_WATCHDOG) $fatal(1, "start ready never rose");
    end
    t                      = cycle;
    sched_valid            = 1'b1;
    u_bfm.o_reg_valid      = 1'b1;
    u_bfm.o_reg_req.master = MASTER_APB;
    u_bfm.o_reg_req.write  = write;
    u_bfm.o_reg_req.addr   = {BLOCK_ICT, offset};
    u_bfm.o_reg_req.wdata  = data;
    u_bfm.o_reg_req.wstrb  = '1;
    u_bfm.outstanding      = 1;
    tick();
    sched_valid       = 1'b0;
    u_bfm.o_reg_valid = 1'b0;
    u_bfm.o_reg_req   = '0;
    waited            = 1;
    while (!reg_rsp_valid) begin
      tick();
      if (++waited > 64) $fatal(1, "no answer in the take cycle case");
    end
    err   = reg_rsp.error;
    rdata = reg_rsp.rdata;
    tick();
    check(take_cycles.size() != 0 && take_cycles[$] == t, $sformatf("take in cycle %0d", t));
  endtask

  task automatic test_sched_collide(int unsigned seed);
    ict_faults         f;
    ict_ref            r;
    logic [DATA_W-1:0] st;
    logic [DATA_W-1:0] cfg;
    logic [DATA_W-1:0] d;
    bit                err;
    longint            t;
    longint            e;
    longint            len;
    int                ends;
    int                enables;
    string             names [$];
    seed_rng(seed + 233);
    reset_dut();
    f = sched_faults();
    sched_run_and_check(f, 64, 0, 1'b0, 1'b0, 3, "collision reference run", r, t, e);
    len = e - t;

    names = '{"CTRL start", "owned CTRL start", "owned CTRL abort", "CONFIG write", "SETTLE write",
              "RES_DATA read", "RES_AUX read", "LANE_DATA read", "STATUS read", "CONFIG read",
              "RES_ADDR write"};
    foreach (names[i]) begin
      string what;
      bit    write;
      bit    exp_err;
      logic [REG_OFFSET_W-1:0] offset;
      logic [DATA_W-1:0]       data;
      what = {names[i], " in the take cycle"};
      data = 32'h0;
      case (names[i])
        "CTRL start":       begin write = 1'b1; offset = ICT_CTRL;      data = 32'h1; exp_err = 1'b1; end
        "owned CTRL start": begin write = 1'b1; offset = ICT_CTRL;      data = 32'h1; exp_err = 1'b1; end
        "owned CTRL abort": begin write = 1'b1; offset = ICT_CTRL;      data = 32'h2; exp_err = 1'b1; end
        "CONFIG write":     begin write = 1'b1; offset = ICT_CONFIG;    data = 32'd100; exp_err = 1'b1; end
        "SETTLE write":     begin write = 1'b1; offset = ICT_SETTLE;    data = 32'd9; exp_err = 1'b1; end
        "RES_DATA read":    begin write = 1'b0; offset = ICT_RES_DATA;  exp_err = 1'b1; end
        "RES_AUX read":     begin write = 1'b0; offset = ICT_RES_AUX;   exp_err = 1'b1; end
        "LANE_DATA read":   begin write = 1'b0; offset = ICT_LANE_DATA; exp_err = 1'b1; end
        "STATUS read":      begin write = 1'b0; offset = ICT_STATUS;    exp_err = 1'b0; end
        "CONFIG read":      begin write = 1'b0; offset = ICT_CONFIG;    exp_err = 1'b0; end
        default:            begin write = 1'b1; offset = ICT_RES_ADDR;  data = 32'd1; exp_err = 1'b0; end
      endcase
      read_status(st);
      u_bfm.read(ICT_CONFIG, cfg);
      clear_segments();
      sched_own = (names[i].substr(0, 4) == "owned");
      ends = end_cycles.size();
      req_at_take(write, offset, data, err, d, t);
      check(err == exp_err, $sformatf("%s: error %0b, expected %0b", what, err, exp_err));
      if (names[i] == "STATUS read") check(d == st, $sformatf("%s: 0x%0h, before the start 0x%0h", what, d, st));
      if (names[i] == "CONFIG read") check(d == cfg, $sformatf("%s: 0x%0h, before the start 0x%0h", what, d, cfg));
      wait_report(ends, e);
      sched_own = 1'b0;
      expect_report(ends, e, ENG_FAIL, what);
      check(e - t == len, $sformatf("%s: run length %0d, expected %0d", what, e - t, len));
      check(enable_rises[$] == t + 3, {what, ": test enable three cycles after the take"});
      u_bfm.read(ICT_CONFIG, d);
      check(d == cfg, {what, ": CONFIG kept"});
      u_bfm.read(ICT_SETTLE, d);
      check(d == 3, {what, ": SETTLE kept"});
      check_results(r, what);
    end

    // CTRL abort, not owned, in the take cycle ends the run before any lane is driven
    ends    = end_cycles.size();
    enables = enable_rises.size();
    req_at_take(1'b1, ICT_CTRL, 32'h2, err, d, t);
    check(!err, "CTRL abort in the take cycle: accepted");
    wait_report(ends, e);
    expect_report(ends, e, ENG_ABORTED, "CTRL abort in the take cycle");
    check(e == t + 3, $sformatf("CTRL abort in the take cycle %0d: reported in %0d", t, e));
    check(enable_rises.size() == enables, "CTRL abort in the take cycle: test enable stayed low");
    expect_aborted("CTRL abort in the take cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Stops at the end of the compare, each followed by a faulted run
  // ---------------------------------------------------------------------------
  // A short between two tested lanes of the configuration
  function automatic ict_faults short_pair(int n, int s);
    ict_faults f = new();
    int        pool [$];
    int        a;
    int        b;
    for (int l = 0; l < n; l++) pool.push_back(l);
    for (int i = 0; i < s; i++) pool.push_back(D2D_FUNC_LANES + i);
    a = pool[rnd_range(0, pool.size() - 1)];
    do b = pool[rnd_range(0, pool.size() - 1)]; while (b == a);
    f.add_short((a < b) ? '{a, b} : '{b, a});
    return f;
  endfunction

  // A fault-free run ends with the compare. A CTRL or scheduler abort in
  // cycle E-k of such a run, E its natural end, aborts it for k of 2 or more
  // and is ignored for k of 1 (4.5). Whatever it met, the next run compares
  // every tested lane with its code (4.1) and finds the short.
  task automatic test_abort_compare_end(int unsigned seed);
    ict_faults clean;
    ict_faults f;
    ict_ref    r;
    int        cfg_n [2];
    int        cfg_s [2];
    int        cfg_settle [2];
    bit        cfg_and [2];
    longint    q0;
    longint    len;
    longint    c;
    longint    e;
    int        ends;
    seed_rng(seed + 331);
    reset_dut();
    clean      = new();
    cfg_n      = '{17, rnd_range(2, 512)};
    cfg_s      = '{7, rnd_range(0, 16)};
    cfg_settle = '{9, rnd_range(3, 12)};
    cfg_and    = '{1'b0, 1'(rnd() % 2)};
    for (int i = 0; i < 2; i++) begin
      // Length of the fault-free run, start request to done
      u_pkg.configure(clean, cfg_and[i], 1'b0);
      configure(cfg_n[i], cfg_s[i], cfg_and[i], 1'b0, cfg_settle[i]);
      start_run();
      q0 = req_cycles[$];
      wait_done();
      len = done_rises[$] - q0;
      $display("INFO: abort at the compare end: N %0d S %0d SETTLE %0d dominance %0d, fault-free run %0d cycles",
               cfg_n[i], cfg_s[i], cfg_settle[i], cfg_and[i], len);
      for (int sched = 0; sched < 2; sched++) begin
        for (int k = 1; k <= 8; k++) begin
          string what;
          what = $sformatf("%s abort in E-%0d (N %0d S %0d SETTLE %0d)", sched ? "scheduler" : "CTRL",
                           k, cfg_n[i], cfg_s[i], cfg_settle[i]);
          u_pkg.configure(clean, cfg_and[i], 1'b0);
          clear_segments();
          ends = end_cycles.size();
          if (sched) begin
            sched_start(q0);
            pulse_abort_at(q0 + len - k);
            c = q0 + len - k;
          end else begin
            u_bfm.write(ICT_CTRL, 32'h1);
            q0 = req_cycles[$];
            while (cycle < q0 + len - k - 1) tick();
            u_bfm.write(ICT_CTRL, 32'h2);
            c = req_cycles[$];
            check(c == q0 + len - k, $sformatf("%s: abort request in cycle %0d, meant for %0d", what, c,
                  q0 + len - k));
          end
          what = $sformatf("%s, cycle %0d", what, c);
          tick(8);
          if (k >= 2) begin
            expect_aborted(what);
            if (sched) expect_report(ends, c + 2, ENG_ABORTED, what);
          end else begin
            logic [DATA_W-1:0] d;
            read_status(d);
            check(d == (32'h1 << ICT_ST_DONE_BIT), $sformatf("%s: status 0x%0h, abort ignored", what, d));
            check(done_rises[$] == q0 + len, $sformatf("%s: done in %0d, natural end %0d", what,
                  done_rises[$], q0 + len));
            if (sched) expect_report(ends, q0 + len, ENG_PASS, what);
          end
          // The next run, a short between two tested lanes
          f = short_pair(cfg_n[i], cfg_s[i]);
          run_and_check(f, cfg_n[i], cfg_s[i], cfg_and[i], 1'b0, cfg_settle[i], {what, ", next run"}, r);
          check(r.fail, {what, ": model fails the short"});
        end
      end
    end
    $display("abort at the compare end: every next run compared");
  endtask

  // A run whose 65th faulty net is lane 526, the last but one, stops too
  // many in the cycle in which lane 527 is selected for the compare. The
  // next run compares every tested lane (4.1, 4.2).
  task automatic test_too_many_last(int unsigned seed);
    ict_faults f;
    ict_ref    r;
    int        pool [$];
    bit        wired_and;
    bit        open_value;
    seed_rng(seed + 337);
    reset_dut();
    for (int round = 0; round < 3; round++) begin
      string what;
      wired_and  = 1'(rnd() % 2);
      open_value = 1'(rnd() % 2);
      what       = $sformatf("too many at lane %0d, round %0d", D2D_LANES - 2, round);
      f = new();
      pool.delete();
      for (int l = 0; l < D2D_LANES - 2; l++) pool.push_back(l);
      for (int k = 0; k < TABLE; k++) begin
        int pick = rnd_range(0, pool.size() - 1);
        f.add_open(pool[pick]);
        pool.delete(pick);
      end
      f.add_open(D2D_LANES - 2);
      run_and_check(f, 512, 16, wired_and, open_value, 3, what, r);
      check(r.too_many, {what, ": model stops too many"});
      f = short_pair(512, 16);
      run_and_check(f, 512, 16, wired_and, open_value, 3, {what, ", next run"}, r);
      check(r.fail, {what, ": model fails the short"});
    end
    $display("too many at the last but one lane: next runs compared");
  endtask
