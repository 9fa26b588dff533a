// =============================================================================
// kd_ict_top_tests.svh : interconnect engine test bodies at kd_top
// =============================================================================
// Included by kd_tb_ict_top.sv. Each test runs after boot and leaves the
// PASS/FAIL line to the caller.

  localparam longint unsigned RUN_MAX_CYCLES = 200_000;

  function automatic bist_status_t bist_of(input logic [DATA_W-1:0] w);
    return bist_status_t'(w[BIST_STATUS_W-1:0]);
  endfunction

  task automatic wait_test_en(input longint unsigned max_cycles);
    longint unsigned t0 = cycle;
    while (d2d_test_en !== 1'b1) begin
      @(posedge clk);
      if (cycle - t0 > max_cycles) begin
        chk(1'b0, $sformatf("o_d2d_test_en not high within %0d cycles of the start", max_cycles));
        finish_test();
      end
    end
  endtask

  task automatic run_and_check(input a2_cfg_t c, input a2_faults_t f, input int unsigned settle,
                               input int unsigned pkg_delay, input string tag);
    a2_result_t r;
    string      dom;
    dom = c.wired_and ? "AND" : "OR";
    f.wired_and  = c.wired_and;
    f.open_value = c.open_value;
    a2_run(c, f, r);
    $display("INFO %s: N=%0d S=%0d dom=%s open=%0d settle=%0d delay=%0d faults:%s",
             tag, c.n, c.s, dom, c.open_value, settle, pkg_delay,
             faults_str(f));
    $display("INFO %s: model p=%0d K=%0d G=%0d vectors=%0d faulty=%0d shorts=%0d opens=%0d uncl=%0d unrep=%0d too_many=%0d",
             tag, r.p, r.k, r.g, r.vectors, r.faulty, r.shorts, r.opens, r.uncl, r.unrep,
             r.too_many);
    start_run(c, f, settle, pkg_delay);
    wait_idle(RUN_MAX_CYCLES);
    check_run(c, r, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Thesis example: N = 11, wired-OR shorts {1,5}, {2,6}, {7,10} (ict.rst 2.4)
  // ---------------------------------------------------------------------------
  task automatic t_example11();
    a2_cfg_t     c;
    a2_faults_t  f;
    a2_result_t  r;
    int unsigned codes [11] = '{6'b111000, 6'b110100, 6'b110010, 6'b110001, 6'b101100,
                                6'b101010, 6'b101001, 6'b100110, 6'b100101, 6'b100011,
                                6'b011100};
    int unsigned lanes [6]  = '{1, 2, 5, 6, 7, 10};
    int unsigned shortn [6] = '{0, 1, 0, 1, 2, 2};
    int unsigned groups [6] = '{0, 1, 0, 1, 0, 0};
    int unsigned member [6] = '{0, 0, 1, 1, 2, 3};

    c.n = 11; c.s = 0; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    f.short_id[1] = 0; f.short_id[5]  = 0;
    f.short_id[2] = 1; f.short_id[6]  = 1;
    f.short_id[7] = 2; f.short_id[10] = 2;
    a2_run(c, f, r);

    // Reference against the thesis table 4.15 and ict.rst 2.4
    chk(r.p == 6 && r.k == 4 && r.g == 2 && r.vectors == 12,
        $sformatf("reference: p=%0d K=%0d G=%0d vectors=%0d, spec 6/4/2/12", r.p, r.k, r.g,
                  r.vectors));
    for (int t = 0; t < 11; t++) begin
      chk(r.code[t] == codes[t], $sformatf("reference code of net %0d is %b", t, r.code[t]));
    end
    chk(r.resp[1] == 6'b111110 && r.resp[10] == 6'b111110 && r.resp[2] == 6'b111011,
        "reference first-set responses differ from the thesis");
    chk(r.faulty == 6 && r.shorts == 3 && r.opens == 0 && r.uncl == 0,
        "reference counts differ from the thesis");
    for (int e = 0; e < 6; e++) begin
      chk(r.lane[e] == lanes[e] && r.kind[e] == KIND_SHORT && r.short_no[e] == shortn[e] &&
          r.group[e] == groups[e] && r.member[e] == member[e],
          $sformatf("reference entry %0d differs from the thesis", e));
    end
    // No spare: six faulty functional lanes are unrepairable (ict.rst 4.3)
    chk(r.unrep == 1'b1, "reference: S=0 with faulty lanes must be unrepairable");

    run_and_check(c, f, ICT_SETTLE_RST, 0, "example11");
  endtask

  // ---------------------------------------------------------------------------
  // Random cases on 512 lanes with 16 spares
  // ---------------------------------------------------------------------------
  task automatic t_random();
    int unsigned cases = 4;
    bit          flip_dom;
    bit          flip_open;
    void'($value$plusargs("cases=%d", cases));
    flip_dom  = $urandom_range(1, 0);
    flip_open = $urandom_range(1, 0);
    for (int unsigned i = 0; i < cases; i++) begin
      a2_cfg_t     c;
      a2_faults_t  f;
      bit          used [A2_LANES];
      int unsigned n_shorts;
      int unsigned n_opens;
      int unsigned d;
      for (int l = 0; l < A2_LANES; l++) used[l] = 1'b0;
      c.n          = D2D_FUNC_LANES;
      c.s          = D2D_SPARE_LANES;
      c.wired_and  = i[0] ^ flip_dom;
      c.open_value = i[1] ^ flip_open;
      a2_clear_faults(f);
      n_shorts = $urandom_range(4, 0);
      n_opens  = $urandom_range(4, 0);
      if (n_shorts + n_opens == 0) n_shorts = 1;
      for (int unsigned s = 0; s < n_shorts; s++) begin
        int unsigned size;
        size = $urandom_range(4, 2);
        for (int unsigned m = 0; m < size; m++) begin
          f.short_id[pick_lane(used, A2_LANES)] = s;
        end
      end
      for (int unsigned o = 0; o < n_opens; o++) begin
        f.open[pick_lane(used, A2_LANES)] = 1'b1;
      end
      d = $urandom_range(2, 0);
      run_and_check(c, f, ICT_SETTLE_MIN + d + $urandom_range(4, 0), d,
                    $sformatf("random case %0d", i));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Remap at kd_top's ports (ict.rst 4.3)
  // ---------------------------------------------------------------------------
  task automatic t_remap();
    a2_cfg_t    c;
    a2_faults_t f;
    a2_result_t r;

    // Faulty spares 0, 2 and 5 are skipped; six functional lanes fit
    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    f.open[512]     = 1'b1;
    f.short_id[514] = 0; f.short_id[517] = 0;
    f.short_id[10]  = 1; f.short_id[200] = 1;
    f.short_id[40]  = 2; f.short_id[41]  = 2; f.short_id[42] = 2;
    f.open[300]     = 1'b1;
    f.wired_and = c.wired_and; f.open_value = c.open_value;
    a2_run(c, f, r);
    chk(!r.unrep && !r.remap_valid[0] && !r.remap_valid[2] && !r.remap_valid[5] &&
        r.remap_valid[1] && r.remap_lane[1] == 10 && r.remap_valid[8] && r.remap_lane[8] == 300,
        "reference remap of the spare-skip case");
    run_and_check(c, f, 6, 1, "remap spare skip");

    // Unrepairable: S = 4, spare 1 open, five faulty functional lanes
    c.n = D2D_FUNC_LANES; c.s = 4; c.wired_and = 1'b1; c.open_value = 1'b1;
    a2_clear_faults(f);
    f.open[513] = 1'b1;
    f.open[5] = 1'b1; f.open[6] = 1'b1;
    f.short_id[7] = 0; f.short_id[100] = 0; f.short_id[101] = 0;
    f.wired_and = c.wired_and; f.open_value = c.open_value;
    a2_run(c, f, r);
    chk(r.unrep && r.remap_valid[0] && r.remap_lane[0] == 5 && !r.remap_valid[1] &&
        r.remap_valid[2] && r.remap_lane[2] == 6 && r.remap_valid[3] && r.remap_lane[3] == 7,
        "reference remap of the unrepairable case");
    run_and_check(c, f, 8, 0, "remap unrepairable");

    // Exactly enough: S = 2, two faulty functional lanes
    c.n = 300; c.s = 2; c.wired_and = 1'b0; c.open_value = 1'b1;
    a2_clear_faults(f);
    f.open[299] = 1'b1;
    f.open[0]   = 1'b1;
    run_and_check(c, f, 8, 0, "remap exact");

    // Fault-free: nothing mapped, repairable
    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    run_and_check(c, f, 8, 0, "remap fault-free");
  endtask

  // ---------------------------------------------------------------------------
  // Done interrupt and BIST_PASS (control.rst 7.3, 7.4)
  // ---------------------------------------------------------------------------
  task automatic t_irq_done(input a2_cfg_t c, input a2_faults_t f, input string tag);
    a2_result_t        r;
    logic [DATA_W-1:0] data;
    bist_status_t      bs;
    longint unsigned   t0;
    f.wired_and  = c.wired_and;
    f.open_value = c.open_value;
    a2_run(c, f, r);
    start_run(c, f, 8, 0);
    // Start clears o_done and the remap outputs (ict.rst 4.1)
    repeat (4) @(posedge clk);
    chk(d2d_remap_valid === '0, {tag, ": o_d2d_remap_valid not cleared by the start"});
    // BIST_PASS ict bits and the done cause are clear during the run
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b0 && bs.ict_pass == 1'b0,
        $sformatf("%s: BIST_PASS ict done/pass %b%b during the run", tag, bs.ict_done, bs.ict_pass));
    rd_expect(glb_addr(GLB_IRQ_STATUS), 32'h1 << IRQ_ICT_DONE, 0, {tag, " IRQ_STATUS during run"});
    chk(irq === 1'b0, {tag, ": o_irq high during the run"});
    t0 = cycle;
    while (irq !== 1'b1) begin
      @(posedge clk);
      if (cycle - t0 > RUN_MAX_CYCLES) begin
        chk(1'b0, {tag, ": o_irq never rose"});
        finish_test();
      end
    end
    rd_expect(glb_addr(GLB_IRQ_STATUS), 32'h7FFF, 32'h1 << IRQ_ICT_DONE, {tag, " IRQ_STATUS"});
    rd_expect(glb_addr(GLB_IRQ_RAW), 32'h7FFF, 32'h1 << IRQ_ICT_DONE, {tag, " IRQ_RAW"});
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b1 && bs.ict_pass == !r.fail,
        $sformatf("%s: BIST_PASS ict done=%b pass=%b, expected 1 and %b", tag, bs.ict_done,
                  bs.ict_pass, !r.fail));
    check_run(c, r, tag);
    // Clear the cause: o_irq falls
    wr(glb_addr(GLB_IRQ_STATUS), 32'h1 << IRQ_ICT_DONE);
    rd_expect(glb_addr(GLB_IRQ_STATUS), 32'h7FFF, 0, {tag, " IRQ_STATUS after clear"});
    repeat (3) @(posedge clk);
    chk(irq === 1'b0, {tag, ": o_irq high after the cause was cleared"});
    // ict bits hold while idle
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b1 && bs.ict_pass == !r.fail, {tag, ": BIST_PASS ict bits did not hold"});
  endtask

  task automatic t_irq_bist();
    a2_cfg_t           c;
    a2_faults_t        f;
    logic [DATA_W-1:0] data;
    bist_status_t      bs;
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b0 && bs.ict_pass == 1'b0, "BIST_PASS ict bits set before any run");
    wr(glb_addr(GLB_IRQ_ENABLE), 32'h1 << IRQ_ICT_DONE);
    chk(irq === 1'b0, "o_irq high before any run");

    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    t_irq_done(c, f, "irq pass");

    c.wired_and = 1'b1; c.open_value = 1'b0;
    f.open[77] = 1'b1;
    f.short_id[3] = 0; f.short_id[520] = 0;
    t_irq_done(c, f, "irq fail");

    c.n = 2; c.s = 0; c.wired_and = 1'b0; c.open_value = 1'b1;
    a2_clear_faults(f);
    t_irq_done(c, f, "irq pass N=2");
  endtask

  // ---------------------------------------------------------------------------
  // Software lock mid-run (ict.rst 4.2, 4.4; interface.rst 6.2)
  // ---------------------------------------------------------------------------
  task automatic t_lock_abort();
    a2_cfg_t           c;
    a2_faults_t        f;
    logic [DATA_W-1:0] data;
    bist_status_t      bs;

    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    f.open[3] = 1'b1;
    f.short_id[60] = 0; f.short_id[61] = 0;
    run_and_check(c, f, 8, 0, "lock first run");
    chk(d2d_remap_valid != '0, "first run left no remap entry");
    wr(glb_addr(GLB_IRQ_STATUS), '1);
    wr(glb_addr(GLB_IRQ_ENABLE), 32'h1 << IRQ_ICT_DONE);

    start_run(c, f, 8, 0);
    wait_test_en(2000);
    repeat ($urandom_range(800, 100)) @(posedge clk);
    chk(d2d_test_en === 1'b1, "run ended before the lock write");
    wr(glb_addr(GLB_LOCK), 32'h1 << LOCK_SOFTWARE_BIT);
    repeat (3) @(posedge clk);
    chk(lock === 1'b1, "o_lock not high after the software lock write");
    chk(lock_rise_en_before == 1'b1, "o_d2d_test_en was low in the cycle before the lock rose");
    chk(lock_rise_en_at == 1'b0,
        $sformatf("o_d2d_test_en still high in cycle %0d, when o_lock rose", lock_rise_cycle));
    chk(d2d_remap_valid === '0, "remap outputs valid after an aborted run");
    // Longer than a whole run: nothing resumes, no done, no interrupt
    for (int i = 0; i < 20_000; i++) begin
      @(posedge clk);
      if (d2d_test_en !== 1'b0 || d2d_tx !== '0 || irq !== 1'b0) begin
        chk(1'b0, $sformatf("after lock: test_en=%b tx!=0:%b irq=%b", d2d_test_en,
                            d2d_tx !== '0, irq));
        break;
      end
    end
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b0 && bs.ict_pass == 1'b0,
        $sformatf("BIST_PASS ict done=%b pass=%b after the lock abort", bs.ict_done, bs.ict_pass));
    rd_expect(glb_addr(GLB_LOCK), 32'h3, 32'h3, "LOCK effective and software bits");
    rd_error(ict_addr(ICT_STATUS), "ICT STATUS while locked");
    wr_error(ict_addr(ICT_CTRL), 32'h1, "ICT start while locked");
    repeat (200) @(posedge clk);
    chk(d2d_test_en === 1'b0, "o_d2d_test_en high after a start while locked");
  endtask

  // ---------------------------------------------------------------------------
  // CTRL abort and the busy and range rules (ict.rst 4.2, 5.1, 5.3)
  // ---------------------------------------------------------------------------
  task automatic t_ctrl_abort();
    a2_cfg_t           c;
    a2_faults_t        f;
    logic [DATA_W-1:0] data;
    bist_status_t      bs;

    // Range errors while idle
    wr_error(ict_addr(ICT_CONFIG), 32'h0000_0001, "CONFIG N=1");
    wr_error(ict_addr(ICT_CONFIG), 32'h0000_0201 | (32'h0 << ICT_CFG_S_LSB), "CONFIG N=513");
    wr_error(ict_addr(ICT_CONFIG), 32'h0000_0200 | (32'd17 << ICT_CFG_S_LSB), "CONFIG S=17");
    wr_error(ict_addr(ICT_SETTLE), 32'd2, "SETTLE=2");
    rd_expect(ict_addr(ICT_CONFIG), 32'h031F_03FF, 32'h0000_0200, "CONFIG unchanged by errors");
    rd_expect(ict_addr(ICT_SETTLE), 32'hFFFF, ICT_SETTLE_RST, "SETTLE unchanged by errors");
    rd_error(ict_addr(ICT_CTRL), "read of CTRL");
    wr_error(ict_addr(ICT_STATUS), 32'h0, "write of STATUS");
    wr_error(ict_addr(8'h38), 32'h0, "unmapped offset 0x38");
    wr(ict_addr(ICT_CTRL), 32'h2);  // abort while idle answers without error
    rd_expect(ict_addr(ICT_STATUS), 32'h3F, 0, "STATUS after idle abort");

    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b1; c.open_value = 1'b1;
    a2_clear_faults(f);
    f.open[7] = 1'b1;
    f.short_id[8] = 0; f.short_id[515] = 0;
    run_and_check(c, f, 8, 0, "abort first run");
    wr(glb_addr(GLB_IRQ_STATUS), '1);
    wr(glb_addr(GLB_IRQ_ENABLE), 32'h1 << IRQ_ICT_DONE);

    start_run(c, f, 8, 0);
    wait_test_en(2000);
    rd_expect(ict_addr(ICT_STATUS), 32'h3F, 32'h1, "STATUS busy");
    wr_error(ict_addr(ICT_CTRL), 32'h1, "start while busy");
    wr_error(ict_addr(ICT_CONFIG), 32'h0000_0100, "CONFIG while busy");
    wr_error(ict_addr(ICT_SETTLE), 32'd20, "SETTLE while busy");
    rd_error(ict_addr(ICT_RES_DATA), "RES_DATA while busy");
    rd_error(ict_addr(ICT_RES_AUX), "RES_AUX while busy");
    rd_error(ict_addr(ICT_LANE_DATA), "LANE_DATA while busy");
    chk(d2d_test_en === 1'b1, "run ended before the abort write");
    wr(ict_addr(ICT_CTRL), 32'h2);
    wait_idle(1000);
    rd_expect(ict_addr(ICT_STATUS), 32'h3F, 32'h1 << ICT_ST_ABORTED_BIT, "STATUS after abort");
    check_cleared("after abort");
    chk(d2d_test_en === 1'b0, "o_d2d_test_en high after the abort");
    rd_expect(glb_addr(GLB_IRQ_STATUS), 32'h1 << IRQ_ICT_DONE, 0, "IRQ_STATUS after abort");
    chk(irq === 1'b0, "o_irq high after the abort");
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b0, "BIST_PASS ict_done after the abort");
    rd_expect(ict_addr(ICT_CONFIG), 32'h031F_03FF, config_word(c), "CONFIG unchanged by busy write");
    rd_expect(ict_addr(ICT_SETTLE), 32'hFFFF, 8, "SETTLE unchanged by busy write");

    // A new run after the abort completes normally
    c.wired_and = 1'b0;
    run_and_check(c, f, 5, 1, "run after abort");
  endtask

  // ---------------------------------------------------------------------------
  // More than 64 faulty nets (ict.rst 4.2 too many)
  // ---------------------------------------------------------------------------
  task automatic t_too_many();
    a2_cfg_t    c;
    a2_faults_t f;
    bit         used [A2_LANES];
    for (int l = 0; l < A2_LANES; l++) used[l] = 1'b0;
    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES;
    c.wired_and  = $urandom_range(1, 0);
    c.open_value = $urandom_range(1, 0);
    a2_clear_faults(f);
    for (int i = 0; i < 70; i++) f.open[pick_lane(used, A2_LANES)] = 1'b1;
    run_and_check(c, f, 8, 0, "too many");
  endtask

  // ---------------------------------------------------------------------------
  // DR-1: opens never reported as a short; a lone all-ones short with G = 1
  // ---------------------------------------------------------------------------
  task automatic t_dr1();
    a2_cfg_t    c;
    a2_faults_t f;
    a2_result_t r;

    // Two opens with equal responses are two opens
    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b0; c.open_value = 1'b0;
    a2_clear_faults(f);
    f.open[40] = 1'b1; f.open[300] = 1'b1;
    f.wired_and = c.wired_and; f.open_value = c.open_value;
    a2_run(c, f, r);
    chk(r.opens == 2 && r.shorts == 0 && r.g == 1, "reference: DR-1 two opens");
    run_and_check(c, f, 8, 0, "dr1 two opens");

    // N = 6: codes 1100 and 0011 OR to all ones; G = 1, the G vector drives nothing
    c.n = 6; c.s = 0; c.wired_and = 1'b0; c.open_value = 1'b1;
    a2_clear_faults(f);
    f.short_id[0] = 0; f.short_id[5] = 0;
    f.wired_and = c.wired_and; f.open_value = c.open_value;
    a2_run(c, f, r);
    chk(r.p == 4 && r.g == 1 && r.k == 2 && r.vectors == 7 && r.shorts == 1 && r.opens == 0,
        "reference: DR-1 lone all-ones short");
    run_and_check(c, f, 8, 0, "dr1 all-ones short");

    // Same, plus an open reading 1 in the same group
    f.open[2] = 1'b1;
    a2_run(c, f, r);
    chk(r.g == 1 && r.k == 3 && r.shorts == 1 && r.opens == 1, "reference: DR-1 short and open");
    run_and_check(c, f, 8, 0, "dr1 short and open");

    // Wired-AND mirror: analysis sees the same, physical levels inverted
    c.wired_and = 1'b1; c.open_value = 1'b0;
    run_and_check(c, f, 8, 0, "dr1 wired-AND mirror");
  endtask

  // ---------------------------------------------------------------------------
  // Functional reset mid-run (ict.rst 4.4)
  // ---------------------------------------------------------------------------
  task automatic t_func_reset();
    a2_cfg_t           c;
    a2_faults_t        f;
    logic [DATA_W-1:0] data;
    bist_status_t      bs;

    c.n = D2D_FUNC_LANES; c.s = D2D_SPARE_LANES; c.wired_and = 1'b1; c.open_value = 1'b0;
    a2_clear_faults(f);
    f.open[9] = 1'b1;
    f.short_id[100] = 0; f.short_id[101] = 0; f.short_id[527] = 0;
    run_and_check(c, f, 8, 0, "reset first run");
    wr(glb_addr(GLB_IRQ_ENABLE), 32'h1 << IRQ_ICT_DONE);
    wr(glb_addr(GLB_IRQ_STATUS), '1);

    wr(ict_addr(ICT_SETTLE), 30);
    wr(ict_addr(ICT_CTRL), 32'h1);
    wait_test_en(2000);
    repeat ($urandom_range(900, 50)) @(posedge clk);
    chk(d2d_test_en === 1'b1, "run ended before the functional reset");
    @(negedge clk);
    rst_n = 1'b0;
    #0.1;
    chk(d2d_test_en === 1'b0, "o_d2d_test_en high after i_rst_n fell");
    chk(d2d_tx === '0, "o_d2d_tx nonzero after i_rst_n fell");
    chk(d2d_remap_valid === '0, "o_d2d_remap_valid not cleared by i_rst_n");
    repeat (20) @(negedge clk);
    chk(d2d_test_en === 1'b0 && d2d_tx === '0, "lanes driven during functional reset");
    rst_n = 1'b1;
    wait (func_rst_n === 1'b1);
    data = '1;
    while (data[LOCK_EFFECTIVE_BIT] !== 1'b0) begin
      rd(glb_addr(GLB_LOCK), data);
      repeat (20) @(posedge clk);
    end
    rd_expect(ict_addr(ICT_STATUS), 32'h3F, 0, "STATUS after functional reset");
    rd_expect(ict_addr(ICT_CONFIG), 32'h031F_03FF, 32'h0000_0200, "CONFIG after functional reset");
    rd_expect(ict_addr(ICT_SETTLE), 32'hFFFF, ICT_SETTLE_RST, "SETTLE after functional reset");
    check_cleared("after functional reset");
    rd(glb_addr(GLB_BIST_PASS), data);
    bs = bist_of(data);
    chk(bs.ict_done == 1'b0 && bs.ict_pass == 1'b0, "BIST_PASS ict bits after functional reset");
    repeat (20_000) @(posedge clk);
    chk(d2d_test_en === 1'b0, "a run resumed after functional reset");
    rd_expect(glb_addr(GLB_IRQ_STATUS), 32'h7FFF, 0, "IRQ_STATUS after functional reset");
    chk(irq === 1'b0, "o_irq high after functional reset");

    // The engine runs again from reset values
    c.wired_and = 1'b0;
    run_and_check(c, f, 8, 0, "run after functional reset");
  endtask

  // ---------------------------------------------------------------------------
  // Abort at the end of the compare step, then a run with a short (ict.rst 4.1, 4.2)
  // ---------------------------------------------------------------------------
  // An APB write with its setup phase in cycle s is granted in s+1 and reaches
  // the unit in s+3 (control path, sections 5.3 and 6.3). A start request in
  // cycle q raises o_d2d_test_en in q+3 (ict.rst 1.3), and done in cycle d
  // raises o_irq in d+2 (control path, section 7.3).
  localparam int unsigned APB_TO_UNIT      = 3;
  localparam int unsigned START_TO_TEST_EN = 3;
  localparam int unsigned DONE_TO_IRQ      = 2;
  localparam int unsigned ABORT_SETTLE     = 9;

  // APB write whose setup phase falls in cycle `setup`, checked at the pins
  task automatic wr_at(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                       input longint unsigned setup, input string tag);
    if (cycle + 1 >= setup) begin
      chk(1'b0, $sformatf("%s: write setup cycle %0d already passed", tag, setup));
      finish_test();
    end
    do @(negedge clk); while (cycle < setup - 1);
    wr(addr, data);
    chk(apb_setup_cycle == setup,
        $sformatf("%s: write setup in cycle %0d, placed for %0d", tag, apb_setup_cycle, setup));
  endtask

  // Start request cycle of the last start_run, checked against o_d2d_test_en
  task automatic start_request(input string tag, output longint unsigned q);
    q = apb_setup_cycle + APB_TO_UNIT;
    wait_test_en(100);
    chk(test_en_rise_cycle == q + START_TO_TEST_EN,
        $sformatf("%s: o_d2d_test_en rose in cycle %0d, start request in %0d", tag,
                  test_en_rise_cycle, q));
  endtask

  task automatic t_abort_compare_end();
    int unsigned ns [2] = '{17, 16};
    wr(glb_addr(GLB_IRQ_ENABLE), 32'h1 << IRQ_ICT_DONE);
    for (int i = 0; i < 2; i++) begin
      a2_cfg_t         c;
      a2_faults_t      none;
      a2_faults_t      f;
      a2_result_t      r_none;
      a2_result_t      r;
      int unsigned     la;
      int unsigned     lb;
      longint unsigned q;
      longint unsigned len;
      logic [DATA_W-1:0] st;
      string           tag;

      c.n          = ns[i];
      c.s          = 7;
      c.wired_and  = $urandom_range(1, 0);
      c.open_value = $urandom_range(1, 0);
      a2_clear_faults(none);
      none.wired_and  = c.wired_and;
      none.open_value = c.open_value;
      f  = none;
      la = $urandom_range(c.n - 1, 0);
      do lb = $urandom_range(c.n - 1, 0); while (lb == la);
      f.short_id[la] = 0;
      f.short_id[lb] = 0;
      a2_run(c, none, r_none);
      a2_run(c, f, r);
      chk(!r_none.fail && r.fail && !r.unrep && r.faulty == 2 && r.shorts == 1,
          $sformatf("reference: N=%0d short {%0d,%0d} not one repairable short", c.n, la, lb));

      // Undisturbed run: L from the start request to done
      tag = $sformatf("N=%0d S=%0d", c.n, c.s);
      wr(glb_addr(GLB_IRQ_STATUS), '1);
      start_run(c, none, ABORT_SETTLE, 0);
      start_request({tag, " first run"}, q);
      wait_idle(RUN_MAX_CYCLES);
      repeat (DONE_TO_IRQ + 2) @(posedge clk);
      chk(irq === 1'b1 && irq_rise_cycle > q,
          $sformatf("%s first run: no o_irq at done", tag));
      len = irq_rise_cycle - DONE_TO_IRQ - q;
      $display("INFO %s SETTLE=%0d dom=%s: L=%0d cycles from the start request to done; short {%0d,%0d}",
               tag, ABORT_SETTLE, c.wired_and ? "AND" : "OR", len, la, lb);
      rd_expect(ict_addr(ICT_STATUS), 32'h3F, 32'h2, {tag, " first run STATUS"});
      check_run(c, r_none, {tag, " first run"}, 1'b0);

      // Abort requests from L-8 to L-1, each followed by a run with the short
      for (longint unsigned k = len - 8; k < len; k++) begin
        string at;
        at = $sformatf("%s abort at L-%0d", tag, len - k);
        wr(glb_addr(GLB_IRQ_STATUS), '1);
        start_run(c, none, ABORT_SETTLE, 0);
        start_request(at, q);
        wr_at(ict_addr(ICT_CTRL), 32'h1 << ICT_CTRL_ABORT_BIT, q + k - APB_TO_UNIT, at);
        wait_idle(1000);
        rd(ict_addr(ICT_STATUS), st);
        // ict.rst does not say whether a direct run takes an abort requested
        // one cycle before done, so both ends are accepted there
        if (k + 2 <= len) begin
          chk(st[5:0] == 6'h20, $sformatf("%s: STATUS 0x%02h, expected aborted 0x20", at, st[5:0]));
        end else begin
          chk(st[5:0] == 6'h20 || st[5:0] == 6'h02,
              $sformatf("%s: STATUS 0x%02h, expected aborted 0x20 or done 0x02", at, st[5:0]));
          $display("INFO %s: STATUS 0x%02h", at, st[5:0]);
        end

        start_run(c, f, ABORT_SETTLE, 0);
        wait_idle(RUN_MAX_CYCLES);
        rd_expect(ict_addr(ICT_STATUS), 32'h3F, 32'h6, {at, ", next run STATUS"});
        check_run(c, r, {at, ", next run"}, 1'b0);
      end
    end
  endtask
