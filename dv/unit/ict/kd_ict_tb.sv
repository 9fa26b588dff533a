// =============================================================================
// kd_ict_tb.sv : engine-level bench of the interconnect test engine
// =============================================================================

module kd_ict_tb;

  import kd_pkg::*;
  import kd_ict_pkg::*;
  import kd_ict_ref_pkg::*;

  localparam int CLK_HALF_NS  = 1;
  localparam int RUN_WATCHDOG = 200000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic i_clk;
  logic i_rst_n;
  logic i_lock;
  longint cycle;
  longint max_cycles;
  int     errors;

  initial begin
    i_clk = 1'b0;
    forever #(CLK_HALF_NS) i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // DUT, package model, register master
  // ===========================================================================
  logic                                         reg_valid;
  reg_req_t                                     reg_req;
  logic                                         reg_rsp_valid;
  reg_rsp_t                                     reg_rsp;
  logic [D2D_LANES-1:0]                         d2d_tx;
  logic                                         d2d_test_en;
  logic [D2D_LANES-1:0]                         d2d_rx;
  logic [D2D_SPARE_LANES-1:0]                   remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]   remap_lane;
  logic                                         done;
  logic                                         fail;
  logic                                         irq_done;
  logic                                         sched_valid;
  logic                                         sched_ready;
  logic                                         sched_abort;
  logic                                         sched_end;
  eng_end_e                                     sched_result;
  logic                                         sched_own;

  kd_ict u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_reg_valid       (reg_valid),
    .i_reg_req         (reg_req),
    .o_reg_rsp_valid   (reg_rsp_valid),
    .o_reg_rsp         (reg_rsp),
    .o_d2d_tx          (d2d_tx),
    .o_d2d_test_en     (d2d_test_en),
    .i_d2d_rx          (d2d_rx),
    .o_d2d_remap_valid (remap_valid),
    .o_d2d_remap_lane  (remap_lane),
    .o_done            (done),
    .o_fail            (fail),
    .o_irq_done        (irq_done),
    .i_sched_start_valid (sched_valid),
    .o_sched_start_ready (sched_ready),
    .i_sched_abort       (sched_abort),
    .o_sched_end         (sched_end),
    .o_sched_end_result  (sched_result),
    .i_sched_own         (sched_own)
  );

  kd_ict_d2d_model u_pkg (
    .i_clk (i_clk),
    .i_tx  (d2d_tx),
    .o_rx  (d2d_rx)
  );

  kd_ict_reg_bfm u_bfm (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .o_reg_valid     (reg_valid),
    .o_reg_req       (reg_req),
    .i_reg_rsp_valid (reg_rsp_valid),
    .i_reg_rsp       (reg_rsp)
  );

  // ===========================================================================
  // Lane monitor
  // ===========================================================================
  // A segment is a stretch of cycles with test enable high and the drive
  // unchanged. The vectors are picked out of the segments after the run
  // (check_vectors), because a sweep passes through partial vectors.
  lanes_t seg_drive [$];
  lanes_t seg_resp [$];
  int     seg_cycles [$];
  longint seg_start [$];
  lanes_t mon_drive [$];
  lanes_t mon_resp [$];
  bit     cur_wired_and;
  int     cur_settle;
  int     fail_rise_cycle;
  int     done_rise_cycle;
  logic   done_q;
  logic   fail_q;
  logic   test_en_q;

  always @(posedge i_clk) begin
    lanes_t drive;
    lanes_t resp;
    int     last;
    drive = cur_wired_and ? ~lanes_t'(d2d_tx) : lanes_t'(d2d_tx);
    resp  = cur_wired_and ? ~lanes_t'(d2d_rx) : lanes_t'(d2d_rx);
    last  = seg_drive.size() - 1;
    if (i_rst_n && d2d_test_en) begin
      if (!test_en_q) check(drive == '0, "monitor: test enable rose with a lane dominant");
      if (!test_en_q || (last < 0) || (drive != seg_drive[last])) begin
        seg_drive.push_back(drive);
        seg_resp.push_back(resp);
        seg_cycles.push_back(1);
        seg_start.push_back(cycle);
      end else begin
        seg_resp[last]   = resp;
        seg_cycles[last] = seg_cycles[last] + 1;
      end
    end
    test_en_q <= i_rst_n && d2d_test_en;
    done_q    <= done;
    fail_q    <= fail;
    if (done && !done_q) begin
      done_rise_cycle = int'(cycle);
      if (!irq_done) $fatal(1, "monitor: done rose without the interrupt pulse");
    end
    if (fail && !fail_q) fail_rise_cycle = int'(cycle);
    if (irq_done && !done) $fatal(1, "monitor: interrupt without done");
    if (i_lock && d2d_test_en) $fatal(1, "monitor: test enable high while locked");
    if (!d2d_test_en && !i_lock && (d2d_tx != '0)) $fatal(1, "monitor: drive while test enable low");
  end

  // ===========================================================================
  // Scheduler port monitor
  // ===========================================================================
  // Per-cycle history keyed by the cycle count that the posedge samples
  bit       hist_on;
  bit       ready_hist [longint];
  longint   take_cycles [$];
  longint   end_cycles [$];
  eng_end_e end_results [$];
  longint   done_rises [$];
  longint   enable_rises [$];
  longint   req_cycles [$];
  logic     take_m;
  logic     done_m;
  logic     enable_m;
  logic     rst_m = 1'b1;

  always @(posedge i_clk) begin
    if (hist_on) ready_hist[cycle] = sched_ready;
    if (i_rst_n && sched_valid && sched_ready) take_cycles.push_back(cycle);
    if (i_rst_n && done && !done_m) done_rises.push_back(cycle);
    if (i_rst_n && d2d_test_en && !enable_m) enable_rises.push_back(cycle);
    if (i_rst_n && reg_valid) req_cycles.push_back(cycle);
    if (i_rst_n && sched_end) begin
      end_cycles.push_back(cycle);
      end_results.push_back(sched_result);
      if (done && !done_m && !irq_done) $fatal(1, "monitor: end report at done without the interrupt");
    end
    // The ready register is reset synchronously, so it is checked from the
    // second cycle of a reset on
    if (sched_ready && (i_lock || (!i_rst_n && !rst_m))) begin
      errors++;
      $display("ERROR: start ready high while locked or in reset (cycle %0d)", cycle);
    end
    if (i_rst_n && take_m && sched_ready) begin
      errors++;
      $display("ERROR: start ready high in the cycle after a take (cycle %0d)", cycle);
    end
    take_m   <= i_rst_n && sched_valid && sched_ready;
    done_m   <= i_rst_n && done;
    enable_m <= i_rst_n && d2d_test_en;
    rst_m    <= i_rst_n;
  end

  // ===========================================================================
  // Random numbers, seeded per case
  // ===========================================================================
  int unsigned rng_state;

  function automatic void seed_rng(int unsigned seed);
    rng_state = seed * 32'h9E3779B9 + 32'h6A09E667;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // ===========================================================================
  // Run helpers
  // ===========================================================================
  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      $display("ERROR: check failed: %s (cycle %0d)", what, cycle);
    end
  endtask

  task automatic reset_dut();
    i_rst_n = 1'b0;
    repeat (3) @(posedge i_clk);
    #1;
    i_rst_n = 1'b1;
  endtask

  task automatic configure(int n, int s, bit wired_and, bit open_value, int settle);
    u_bfm.write(ICT_CONFIG, (32'(n) << ICT_CFG_N_LSB) | (32'(s) << ICT_CFG_S_LSB)
                | (32'(wired_and) << ICT_CFG_DOM_BIT) | (32'(open_value) << ICT_CFG_OPEN_BIT));
    u_bfm.write(ICT_SETTLE, 32'(settle));
    cur_wired_and = wired_and;
    cur_settle    = settle;
  endtask

  task automatic start_run();
    seg_drive.delete();
    seg_resp.delete();
    seg_cycles.delete();
    seg_start.delete();
    mon_drive.delete();
    mon_resp.delete();
    u_bfm.write(ICT_CTRL, 32'h1);
  endtask

  task automatic wait_done();
    int waited = 0;
    while (!irq_done) begin
      @(posedge i_clk);
      #1;
      waited++;
      if (waited > RUN_WATCHDOG) $fatal(1, "run watchdog: no done after %0d cycles", waited);
    end
    @(posedge i_clk);
    #1;
  endtask

  task automatic read_status(output logic [DATA_W-1:0] st);
    u_bfm.read(ICT_STATUS, st);
  endtask

  // Vectors at the lanes, in the order of the model. A segment holds k equal
  // vectors when its drive equals them for at least k*SETTLE cycles, because
  // a capture comes SETTLE or more cycles after the last lane write and the
  // next sweep starts after it. Any other segment is a sweep state, in which
  // a lane may be dominant only if the vector before or after drives it. Some
  // reading of the segments must apply every vector. A vector equal to the
  // drive already on the lanes adds no segment, so only VECTORS counts it.
  task automatic check_vectors(ict_ref r, string tag);
    int     expected;
    int     segments;
    int     from [][];
    int     last_segment;
    int     last_vector;
    int     v;
    lanes_t prior;
    lanes_t next;
    lanes_t stray;
    expected = r.vec_drive.size();
    segments = seg_drive.size();
    mon_drive.delete();
    mon_resp.delete();
    check(segments != 0, {tag, " lanes never driven with test enable high"});

    // Readings: from[i][v] is -1, or the vector count before segment i-1 on
    // a reading that applies v vectors up to the end of it
    from = new[segments + 1];
    foreach (from[i]) begin
      from[i] = new[expected + 1];
      foreach (from[i][j]) from[i][j] = -1;
    end
    from[0][0] = 0;
    for (int i = 0; i < segments; i++) begin
      for (int u = 0; u <= expected; u++) begin
        if (from[i][u] < 0) continue;

        // Held vectors
        for (int k = 1; u + k <= expected; k++) begin
          if ((seg_drive[i] != r.vec_drive[u + k - 1]) || (seg_cycles[i] < k * cur_settle)) break;
          if (from[i + 1][u + k] < 0) from[i + 1][u + k] = u;
        end

        // Sweep state
        prior = (u > 0) ? r.vec_drive[u - 1] : lanes_t'(0);
        next  = (u < expected) ? r.vec_drive[u] : lanes_t'(0);
        if (((seg_drive[i] & ~(prior | next)) == '0) && (from[i + 1][u] < 0)) from[i + 1][u] = u;
      end
    end

    // Failing run: the reading with the most vectors, the latest among equals.
    // Its next segment fits neither a held vector nor a sweep state.
    last_segment = segments;
    last_vector  = expected;
    if (from[segments][expected] < 0) begin
      last_vector = 0;
      for (int i = 0; i <= segments; i++) begin
        for (int u = 0; u <= expected; u++) begin
          if ((from[i][u] >= 0) && (u >= last_vector)) begin
            last_segment = i;
            last_vector  = u;
          end
        end
      end
      if (last_segment < segments) begin
        int lane = 0;
        prior = (last_vector > 0) ? r.vec_drive[last_vector - 1] : lanes_t'(0);
        next  = (last_vector < expected) ? r.vec_drive[last_vector] : lanes_t'(0);
        stray = seg_drive[last_segment] & ~(prior | next);
        while ((lane < LANES - 1) && !stray[lane]) lane++;
        check(1'b0, $sformatf("%s lane %0d dominant at cycle %0d, after %0d of %0d vectors", tag,
              lane, seg_start[last_segment], last_vector, expected));
      end else begin
        check(1'b0, $sformatf("%s vector %0d of %0d never held for %0d cycles", tag,
              last_vector + 1, expected, cur_settle));
      end
    end

    // Held vectors of the reading
    v = last_vector;
    for (int i = last_segment; i > 0; i--) begin
      int u = from[i][v];
      for (int k = u; k < v; k++) begin
        mon_drive.push_front(seg_drive[i - 1]);
        mon_resp.push_front(seg_resp[i - 1]);
      end
      v = u;
    end
  endtask

  // Compare every register result and the remap ports with the model
  task automatic check_results(ict_ref r, string tag);
    logic [DATA_W-1:0] d;
    logic [DATA_W-1:0] aux;
    int                nent;

    read_status(d);
    check(d[ICT_ST_BUSY_BIT] == 1'b0, {tag, " busy"});
    check(d[ICT_ST_DONE_BIT] == 1'b1, {tag, " done"});
    check(d[ICT_ST_FAIL_BIT] == r.fail, {tag, " fail"});
    check(d[ICT_ST_TOO_MANY_BIT] == r.too_many, {tag, " too many"});
    check(d[ICT_ST_UNREP_BIT] == r.unrepairable, {tag, " unrepairable"});
    check(d[ICT_ST_ABORTED_BIT] == 1'b0, {tag, " aborted"});
    check(done && (fail == r.fail), {tag, " done/fail levels"});
    check(!r.fail || (fail_rise_cycle < done_rise_cycle), {tag, " fail final before done"});

    u_bfm.read(ICT_P, d);
    check(int'(d) == r.p, $sformatf("%s p %0d exp %0d", tag, d, r.p));
    u_bfm.read(ICT_VECTORS, d);
    check(int'(d) == r.vectors, $sformatf("%s vectors %0d exp %0d", tag, d, r.vectors));
    check(int'(d) <= r.p + r.kmax + r.groups, {tag, " vector bound"});
    u_bfm.read(ICT_GROUPS, d);
    check(int'(d) == r.groups, $sformatf("%s G %0d exp %0d", tag, d, r.groups));
    u_bfm.read(ICT_KMAX, d);
    check(int'(d) == r.kmax, $sformatf("%s K %0d exp %0d", tag, d, r.kmax));
    u_bfm.read(ICT_COUNTS, d);
    nent = r.entry_lane.size();
    check(int'(d[ICT_CNT_FAULTY_LSB+:8]) == nent, $sformatf("%s faulty %0d exp %0d", tag,
          d[ICT_CNT_FAULTY_LSB+:8], nent));
    check(int'(d[ICT_CNT_SHORTS_LSB+:8]) == r.nshort, {tag, " short count"});
    check(int'(d[ICT_CNT_OPENS_LSB+:8]) == r.nopen, {tag, " open count"});
    check(int'(d[ICT_CNT_UNCL_LSB+:8]) == r.nuncl, {tag, " unclassified count"});

    check_vectors(r, tag);
    if (!r.too_many) begin
      check(mon_drive.size() == r.vectors, $sformatf("%s applied %0d vectors, exp %0d", tag,
            mon_drive.size(), r.vectors));
    end else begin
      check(mon_drive.size() == r.p, {tag, " applied vectors (too many)"});
    end
    foreach (mon_resp[v]) begin
      check(mon_resp[v] == r.vec_resp[v], $sformatf("%s response of vector %0d", tag, v + 1));
    end

    u_bfm.write(ICT_RES_ADDR, 32'h0);
    for (int e = 0; e < TABLE; e++) begin
      u_bfm.read(ICT_RES_AUX, aux);
      u_bfm.read(ICT_RES_DATA, d);
      if (e < nent) begin
        check(d[ICT_RES_VALID_BIT], $sformatf("%s entry %0d valid", tag, e));
        check(int'(d[ICT_RES_LANE_LSB+:D2D_LANE_W]) == r.entry_lane[e],
              $sformatf("%s entry %0d lane %0d exp %0d", tag, e, d[9:0], r.entry_lane[e]));
        check(int'(d[ICT_RES_KIND_LSB+:2]) == r.entry_kind[e],
              $sformatf("%s entry %0d kind %0d exp %0d", tag, e, d[13:12], r.entry_kind[e]));
        check(int'(d[ICT_RES_SHORT_LSB+:6]) == r.entry_short[e],
              $sformatf("%s entry %0d short id", tag, e));
        check(d[ICT_RES_LEVEL_BIT] == r.entry_level[e], $sformatf("%s entry %0d level", tag, e));
        check(d[ICT_RES_STUCK_BIT] == ((r.entry_kind[e] == KIND_OPEN)
              && (r.entry_level[e] != r.open_value)), $sformatf("%s entry %0d stuck", tag, e));
        check(aux[ICT_AUX_RESP_LSB+:ICT_CODE_W] == r.entry_resp[e],
              $sformatf("%s entry %0d response", tag, e));
        if (!r.too_many) begin
          check(int'(aux[ICT_AUX_GROUP_LSB+:6]) == r.entry_group[e],
                $sformatf("%s entry %0d group", tag, e));
          check(int'(aux[ICT_AUX_MEMBER_LSB+:6]) == r.entry_member[e],
                $sformatf("%s entry %0d member", tag, e));
        end
      end else begin
        check((d == '0) && (aux == '0), $sformatf("%s entry %0d reads zero", tag, e));
      end
      if (e >= nent + 1) break;
    end

    for (int i = 0; i < D2D_SPARE_LANES; i++) begin
      u_bfm.read(ICT_REMAP0 + REG_OFFSET_W'(4 * i), d);
      check(d[ICT_REMAP_VALID_BIT] == r.remap_valid[i], $sformatf("%s remap %0d valid", tag, i));
      check(remap_valid[i] == r.remap_valid[i], $sformatf("%s remap port %0d valid", tag, i));
      if (r.remap_valid[i]) begin
        check(int'(d[D2D_LANE_W-1:0]) == r.remap_lane[i], $sformatf("%s remap %0d lane", tag, i));
        check(int'(remap_lane[i]) == r.remap_lane[i], $sformatf("%s remap port %0d lane", tag, i));
      end
    end
  endtask

  // Codes and first-set responses of the tested lanes
  task automatic check_lanes(ict_ref r, string tag, int first, int count);
    logic [DATA_W-1:0] d;
    u_bfm.write(ICT_LANE_ADDR, 32'(first));
    for (int l = first; l < first + count; l++) begin
      u_bfm.read(ICT_LANE_DATA, d);
      check(d[ICT_LD_CODE_LSB+:ICT_CODE_W] == r.code[l],
            $sformatf("%s lane %0d code %03h exp %03h", tag, l, d[11:0], r.code[l]));
      if (r.is_tested[l]) begin
        check(d[ICT_LD_RESP_LSB+:ICT_CODE_W] == r.resp[l],
              $sformatf("%s lane %0d response %03h exp %03h", tag, l, d[27:16], r.resp[l]));
      end
    end
  endtask

  // Full run against the model
  task automatic run_and_check(ict_faults f, int n, int s, bit wired_and, bit open_value,
                               int settle, string tag, output ict_ref r);
    r = new(n, s, wired_and, open_value);
    r.run(f);
    u_pkg.configure(f, wired_and, open_value);
    configure(n, s, wired_and, open_value, settle);
    start_run();
    wait_done();
    check_results(r, tag);
  endtask

  // ===========================================================================
  // Random faults on disjoint tested lanes
  // ===========================================================================
  function automatic void random_faults(ict_faults f, int n, int s, int max_shorts,
                                        int max_opens, output int injected_shorts [$][$],
                                        output int injected_opens [$]);
    int pool [$];
    int nshort;
    int nopen;
    f.clear();
    injected_shorts.delete();
    injected_opens.delete();
    for (int l = 0; l < n; l++) pool.push_back(l);
    for (int i = 0; i < s; i++) pool.push_back(D2D_FUNC_LANES + i);
    nshort = rnd_range(0, max_shorts);
    nopen  = rnd_range(0, max_opens);
    for (int k = 0; k < nshort; k++) begin
      int size = rnd_range(2, 4);
      int lanes [$];
      if (pool.size() < size) break;
      for (int m = 0; m < size; m++) begin
        int pick = rnd_range(0, pool.size() - 1);
        lanes.push_back(pool[pick]);
        pool.delete(pick);
      end
      lanes.sort();
      f.add_short(lanes);
      injected_shorts.push_back(lanes);
    end
    for (int k = 0; k < nopen; k++) begin
      int pick;
      if (pool.size() == 0) break;
      pick = rnd_range(0, pool.size() - 1);
      f.add_open(pool[pick]);
      injected_opens.push_back(pool[pick]);
      pool.delete(pick);
    end
    injected_opens.sort();
  endfunction

  // Diagnosis read from the registers equals the injected faults
  task automatic diagnosed_exactly(int injected_shorts [$][$], int injected_opens [$],
                                   output bit exact);
    logic [DATA_W-1:0] d;
    int                nent;
    int                short_lanes [int][$];
    int                opens [$];
    int                uncl;
    int                sid;
    exact = 1'b1;
    u_bfm.read(ICT_COUNTS, d);
    nent = int'(d[ICT_CNT_FAULTY_LSB+:8]);
    uncl = 0;
    u_bfm.write(ICT_RES_ADDR, 32'h0);
    for (int e = 0; e < nent; e++) begin
      u_bfm.read(ICT_RES_DATA, d);
      unique case (int'(d[ICT_RES_KIND_LSB+:2]))
        KIND_SHORT: begin
          sid = int'(d[ICT_RES_SHORT_LSB+:6]);
          short_lanes[sid].push_back(int'(d[9:0]));
        end
        KIND_OPEN:  opens.push_back(int'(d[9:0]));
        default:    uncl++;
      endcase
    end
    if (uncl != 0) exact = 1'b0;
    if (opens != injected_opens) exact = 1'b0;
    if (short_lanes.num() != injected_shorts.size()) begin
      exact = 1'b0;
    end else begin
      foreach (injected_shorts[k]) begin
        bit found = 1'b0;
        foreach (short_lanes[g]) if (short_lanes[g] == injected_shorts[k]) found = 1'b1;
        if (!found) exact = 1'b0;
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "kd_ict_tests.svh"

  task automatic report(string name, int err_mark);
    if (errors == err_mark) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors - err_mark);
  endtask

  initial begin
    string       test;
    int unsigned seed;
    int          cases;
    int          err_mark;
    errors     = 0;
    cycle      = 0;
    max_cycles = 64'd400_000_000;
    i_lock     = 1'b0;
    i_rst_n    = 1'b0;
    cur_wired_and = 1'b0;
    cur_settle    = 8;
    sched_valid   = 1'b0;
    sched_abort   = 1'b0;
    sched_own     = 1'b0;
    hist_on       = 1'b0;
    test_en_q     = 1'b0;
    fail_rise_cycle = 0;
    done_rise_cycle = 0;
    if (!$value$plusargs("TEST=%s", test)) test = "ci";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASES=%d", cases)) cases = 100;
    void'($value$plusargs("MAXCYC=%d", max_cycles));
    if (cases < 1) $fatal(1, "CASES must be at least 1, got %0d", cases);
    $display("kd_ict_tb: test %s seed %0d cases %0d", test, seed, cases);
    seed_rng(seed);
    reset_dut();

    unique case (test)
      "thesis":   begin err_mark = errors; test_thesis();            report("ict-thesis", err_mark); end
      "directed": begin err_mark = errors; test_directed(seed);      report("ict-directed", err_mark); end
      "spare":    begin err_mark = errors; test_spare();             report("ict-spare", err_mark); end
      "unrep":    begin err_mark = errors; test_unrepairable();      report("ict-unrepairable", err_mark); end
      "toomany":  begin err_mark = errors; test_too_many();          report("ict-too-many", err_mark); end
      "abort":    begin err_mark = errors; test_abort(seed);         report("ict-abort", err_mark); end
      "abort_cmp": begin
        err_mark = errors; test_abort_compare_end(seed); report("ict-abort-compare-end", err_mark);
      end
      "toomany_last": begin
        err_mark = errors; test_too_many_last(seed); report("ict-too-many-last", err_mark);
      end
      "regs":     begin err_mark = errors; test_regs();              report("ict-regs", err_mark); end
      "reset":    begin err_mark = errors; test_reset(seed);         report("ict-reset", err_mark); end
      "reset_first": begin
        err_mark = errors; test_reset_first(seed); report("ict-reset-first", err_mark);
      end
      "random":   begin err_mark = errors; test_random(seed, cases); report("ict-random", err_mark); end
      "perf":     begin err_mark = errors; test_perf(seed, cases);   report("ict-perf", err_mark); end
      "sched_port": begin
        err_mark = errors; test_sched_ready(seed);  report("ict-sched-ready", err_mark);
        err_mark = errors; test_sched_end(seed);    report("ict-sched-end", err_mark);
        err_mark = errors; test_sched_abort(seed);  report("ict-sched-abort", err_mark);
      end
      "sched_own": begin
        err_mark = errors; test_sched_own(seed);     report("ict-sched-own", err_mark);
        err_mark = errors; test_sched_collide(seed); report("ict-sched-collide", err_mark);
      end
      "ci": begin
        err_mark = errors; test_thesis();            report("ict-thesis", err_mark);
        err_mark = errors; test_regs();              report("ict-regs", err_mark);
        err_mark = errors; test_directed(seed);      report("ict-directed", err_mark);
        err_mark = errors; test_spare();             report("ict-spare", err_mark);
        err_mark = errors; test_unrepairable();      report("ict-unrepairable", err_mark);
        err_mark = errors; test_too_many();          report("ict-too-many", err_mark);
        err_mark = errors; test_abort(seed);         report("ict-abort", err_mark);
        err_mark = errors; test_abort_compare_end(seed); report("ict-abort-compare-end", err_mark);
        err_mark = errors; test_too_many_last(seed); report("ict-too-many-last", err_mark);
        err_mark = errors; test_reset(seed);         report("ict-reset", err_mark);
        err_mark = errors; test_random(seed, cases); report("ict-random", err_mark);
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    if (errors != 0) begin
      $fatal(1, "FAIL: %s, %0d errors", test, errors);
    end
    $display("kd_ict_tb: %s done, %0d cycles", test, cycle);
    $finish;
  end

endmodule
