// =============================================================================
// kd_sched_top_tests.svh : scheduler tests of the whole quadrant
// =============================================================================

  localparam logic [15:0] HALT_GOOD = 16'h600D;
  localparam logic [15:0] HALT_WAIT = 16'hBAD1;
  localparam int unsigned FLAG_WAIT = 3;
  localparam int unsigned JOB_SLACK = 64;

  typedef logic [11:0] uc_t;

  int unsigned batch_budget  = 0;
  int unsigned batch_stagger = 0;

  kd_scan_ref_pkg::ep_ref refs [NUM_EPS];

  // ===========================================================================
  // Boot and resets
  // ===========================================================================
  task automatic wait_unlocked();
    logic [31:0] v;
    int unsigned polls = 0;
    do begin
      rd(ra(BLOCK_GLOBAL, GLB_LOCK), v);
      if (v[LOCK_EFFECTIVE_BIT]) wait_cycles(50);
      polls++;
      if (polls > 400) begin
        check(1'b0, $sformatf("quadrant never unlocks with a blank lifecycle: LOCK 0x%0h", v));
        finish_test();
      end
    end while (v[LOCK_EFFECTIVE_BIT]);
  endtask

  task automatic boot();
    #0.3;
    por_n = 1'b0;
    rst_n = 1'b0;
    wait_cycles(10);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wait (func_rst_n === 1'b1);
    wait_cycles(4);
    wait_unlocked();
    // The fuse program output is random until the first edge of reset, which
    // the macro model can count as a short pulse
    u_efuse.violations = 0;
    u_pkg.check_en     = 1'b1;
    mon_on             = 1'b1;
  endtask

  // ===========================================================================
  // Cores and endpoint mirrors
  // ===========================================================================
  task automatic set_cores(input int unsigned len);
    for (int e = 0; e < NUM_EPS; e++) begin
      core_len[e] = len;
      refs[e]     = new(e);
      refs[e].set_core(len);
    end
    @(negedge clk);
    core_setup = 1'b1;
    @(negedge clk);
    core_setup = 1'b0;
  endtask

  function automatic kd_scan_ref_pkg::word_q_t lb_pairs(input int unsigned chains,
                                                        input int unsigned len,
                                                        input logic [31:0] lb_seed,
                                                        input int unsigned count,
                                                        input logic [63:0] chain_mask,
                                                        input int unsigned dead = 0);
    kd_scan_ref_pkg::word_q_t q;
    q.push_back(32'(EP_REG_CHAINS));
    q.push_back(32'(chains));
    q.push_back(32'(EP_REG_LENGTH));
    q.push_back(32'(len));
    q.push_back(32'(EP_REG_CAPMODE));
    q.push_back(32'h0);
    q.push_back(32'(EP_REG_DEAD));
    q.push_back(32'(dead));
    q.push_back(32'(EP_REG_LB_SEED));
    q.push_back(lb_seed);
    q.push_back(32'(EP_REG_LB_COUNT));
    q.push_back(32'(count));
    q.push_back(32'(EP_REG_LB_MASK_LO));
    q.push_back(chain_mask[31:0]);
    q.push_back(32'(EP_REG_LB_MASK_HI));
    q.push_back(chain_mask[63:32]);
    return q;
  endfunction

  // Applies the pairs to the mirrors of mask and appends LB_EXPECT with the
  // signature that a started segment will give
  function automatic logic [31:0] lb_prepare(input logic [31:0] mask,
                                             inout kd_scan_ref_pkg::word_q_t pairs,
                                             input bit good_expect = 1'b1);
    logic [31:0] sig;
    int          first;
    sig   = '0;
    first = -1;
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!mask[e]) continue;
      for (int i = 0; i + 1 < pairs.size(); i += 2) refs[e].config_pair(pairs[i], pairs[i + 1]);
      if (first < 0) first = e;
    end
    // Every endpoint of a set starts from the same core state, so one
    // prediction serves the set
    if (first >= 0) sig = refs[first].lb_predict(1'b1, refs[first].lb_count);
    pairs.push_back(32'(EP_REG_LB_EXPECT));
    pairs.push_back(good_expect ? sig : ~sig);
    for (int e = 0; e < NUM_EPS; e++) if (mask[e]) refs[e].config_pair(pairs[pairs.size() - 2], pairs[pairs.size() - 1]);
    return sig;
  endfunction

  // The mirror of a completed scheduled segment: clear pair, start pair
  function automatic void lb_mirror_done(input logic [31:0] mask, input bit compare);
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!mask[e]) continue;
      refs[e].config_pair(32'(EP_REG_CTRL), 32'h1);
      refs[e].config_pair(32'(EP_REG_LB_CTRL), compare ? 32'h5 : 32'h1);
      refs[e].lb_end();
    end
  endfunction

  task automatic set_group(input int unsigned g, input logic [31:0] mask);
    wr(ra(BLOCK_NET, NET_GROUP0 + 8'(4 * g)), mask);
  endtask

  // ===========================================================================
  // Processor programs
  // ===========================================================================
  function automatic pkt_spec_t group_spec(input int unsigned g, input pkt_type_sel_e ps);
    pkt_spec_t sp;
    sp           = '0;
    sp.dest_mode = DEST_GROUP;
    sp.dest_id   = 5'(g);
    sp.ptype_sel = ps;
    return sp;
  endfunction

  function automatic void p_send_config(input int unsigned g, input kd_scan_ref_pkg::word_q_t pairs);
    void'(a_li32(1, pairs.size()));
    void'(a_send(1, group_spec(g, PSEL_CONFIG)));
    foreach (pairs[i]) void'(a_word(pairs[i]));
  endfunction

  logic [AXI_ADDR_W-1:0] axi_next = {8'h20, 32'h0};

  function automatic void p_enq_config(input int unsigned g, input kd_scan_ref_pkg::word_q_t pairs);
    logic [AXI_ADDR_W-1:0] a;
    a = axi_next;
    foreach (pairs[i]) u_axi.write_word(a + AXI_ADDR_W'(4 * i), pairs[i]);
    axi_next = ((a + AXI_ADDR_W'(4 * pairs.size()) + 63) & ~AXI_ADDR_W'(63));
    void'(a_li32(1, a[31:0]));
    void'(a_ldi(2, {8'h00, a[39:32]}));
    void'(a_li32(3, pairs.size()));
    void'(a_enq(1, 2, 3, group_spec(g, PSEL_CONFIG)));
  endfunction

  function automatic void p_rwr(input logic [15:0] addr, input logic [31:0] value);
    void'(a_li32(5, value));
    void'(a_rwr(addr, 5));
  endfunction

  function automatic void p_job(input int j);
    p_rwr(sr(SR_JOB_SEL), j);
    p_rwr(sr(SR_JOB_CTRL), job_ctrl_word(tbl[j].kind, tbl[j].target, tbl[j].cont, tbl[j].compare,
                                          tbl[j].barrier, tbl[j].stop_on_fail));
    p_rwr(sr(SR_JOB_MASK), tbl[j].mask);
    p_rwr(sr(SR_JOB_WEIGHT), tbl[j].weight);
    p_rwr(sr(SR_JOB_TIMEOUT), tbl[j].timeout);
  endfunction

  // Waits for the batch with RWAIT on STATUS: state DONE or ABORTED
  function automatic void p_wait_batch(input int unsigned max_cycles);
    int unsigned fail_at;
    void'(a_li32(1, 32'h2));
    void'(a_li32(2, 32'h2));
    void'(a_li32(3, max_cycles));
    void'(a_rwait(sr(SR_STATUS), 1, 2, 3));
    fail_at = a_jfs(FLAG_WAIT, 0);
    void'(a_halt(HALT_GOOD));
    patch(fail_at, here());
    void'(a_halt(HALT_WAIT));
  endfunction

  task automatic run_program(input int unsigned max_cycles, output logic [31:0] status);
    longint unsigned t0;
    wr(ra(BLOCK_PROC, PROC_PROG_ADDR), 32'h0);
    for (int unsigned a = 0; a < size; a++) wr(ra(BLOCK_PROC, PROC_PROG_DATA), image[a]);
    wr(ra(BLOCK_PROC, PROC_CTRL), 32'h1);
    t0 = cycle;
    do begin
      wait_cycles(64);
      rd(ra(BLOCK_PROC, PROC_STATUS), status);
      if (cycle - t0 > max_cycles) begin
        check(1'b0, "program still running");
        finish_test();
      end
    end while (status[2:0] == PROC_RUNNING);
  endtask

  // ===========================================================================
  // Engines
  // ===========================================================================
  function automatic uc_t el(input march_order_e order, input int n, input march_op_e o0,
                             input march_op_e o1 = MOP_W0);
    uc_t u;
    u        = '0;
    u[1:0]   = order;
    u[3:2]   = 2'(n - 1);
    u[5:4]   = o0;
    u[7:6]   = (n > 1) ? o1 : MOP_W0;
    return u;
  endfunction

  uc_t         mc_uc [NUM_MBIST][16];
  int unsigned mc_depth [NUM_MBIST];

  // March C- on controller c
  task automatic march_setup(input int unsigned c, input int unsigned depth,
                             input mbist_mode_e mode = MMODE_MARCH, input int unsigned passes = 1);
    uc_t u [6];
    u[0] = el(ORDER_EITHER, 1, MOP_W0);
    u[1] = el(ORDER_UP, 2, MOP_R0, MOP_W1);
    u[2] = el(ORDER_UP, 2, MOP_R1, MOP_W0);
    u[3] = el(ORDER_DOWN, 2, MOP_R0, MOP_W1);
    u[4] = el(ORDER_DOWN, 2, MOP_R1, MOP_W0);
    u[5] = el(ORDER_EITHER, 1, MOP_R0);
    foreach (mc_uc[c][i]) mc_uc[c][i] = (i < 6) ? u[i] : '0;
    mc_depth[c] = depth;
    wr(mb(c, MB_MODE), 32'(mode));
    wr(mb(c, MB_PASSES), passes);
    wr(mb(c, MB_DEPTH), depth);
    wr(mb(c, MB_BG), 32'(BG_SOLID));
    wr(mb(c, MB_NELEM), 6);
    for (int i = 0; i < 6; i++) wr(mb(c, MB_UCODE0 + 8'(4 * i)), 32'(u[i]));
  endtask

  kd_a2_ref_pkg::a2_faults_t pkg_faults;

  // Interconnect engine on n lanes, with one short when asked
  task automatic ict_setup(input int unsigned n, input bit with_short = 1'b0);
    logic [31:0] w;
    kd_a2_ref_pkg::a2_clear_faults(pkg_faults);
    if (with_short) begin
      pkg_faults.short_id[1] = 0;
      pkg_faults.short_id[n - 1] = 0;
    end
    u_pkg.set_faults(pkg_faults);
    w                   = '0;
    w[9:0]              = 10'(n);
    wr(ra(BLOCK_ICT, ICT_CONFIG), w);
    wr(ra(BLOCK_ICT, ICT_SETTLE), 32'd4);
  endtask

  // A stuck-at-0 cell in memory id at a row every run sweeps
  function automatic void add_sa0(input int unsigned id, input int unsigned row);
    kd_mem_ref_pkg::fault_t f;
    f                = '0;
    f.kind           = kd_mem_ref_pkg::F_SA0;
    f.victim.region  = kd_mem_ref_pkg::REG_MAIN;
    f.victim.row     = row;
    f.victim.bitpos  = 0;
    kd_mem_ref_pkg::imgs[id].add_fault(f);
  endfunction

  // ===========================================================================
  // Job table and batches
  // ===========================================================================
  function automatic job_cfg_t job(input int kind, input int target, input logic [31:0] mask,
                                   input int unsigned weight, input logic [31:0] timeout = 0,
                                   input bit compare = 1'b1, input bit barrier = 1'b0,
                                   input bit stop_on_fail = 1'b0);
    job_cfg_t c;
    c.kind         = kind;
    c.target       = target;
    c.mask         = mask;
    c.weight       = weight;
    c.timeout      = timeout;
    c.cont         = 1'b0;
    c.compare      = compare;
    c.barrier      = barrier;
    c.stop_on_fail = stop_on_fail;
    return c;
  endfunction

  task automatic write_job(input int j, input job_cfg_t c, input bit exp_err = 1'b0);
    if (!exp_err) tbl[j] = c;
    wr(sr(SR_JOB_SEL), j);
    wr(sr(SR_JOB_CTRL), job_ctrl_word(c.kind, c.target, c.cont, c.compare, c.barrier,
                                      c.stop_on_fail), exp_err);
    wr(sr(SR_JOB_MASK), c.mask, exp_err);
    wr(sr(SR_JOB_WEIGHT), c.weight, exp_err);
    wr(sr(SR_JOB_TIMEOUT), c.timeout, exp_err);
  endtask

  // JOB_STATE of entry j
  task automatic job_state(input int j, output logic [31:0] v);
    wr(sr(SR_JOB_SEL), j);
    rd(sr(SR_JOB_STATE), v);
  endtask

  // An entry that holds a lost charge cannot be written
  task automatic clear_table();
    logic [31:0] v;
    for (int j = 0; j < SCHED_JOBS; j++) begin
      job_state(j, v);
      if (v[4]) continue;
      write_job(j, job(KIND_NONE, 0, 0, 0));
    end
  endtask

  task automatic set_limits(input int unsigned budget, input int unsigned stagger);
    batch_budget  = budget;
    batch_stagger = stagger;
    wr(sr(SR_BUDGET), budget);
    wr(sr(SR_STAGGER), stagger);
  endtask

  task automatic run_batch();
    wr(sr(SR_CTRL), 32'h1);
  endtask

  task automatic wait_batch(input longint unsigned max_cycles);
    logic [31:0]     st;
    longint unsigned t0 = cycle;
    do begin
      wait_cycles(32);
      rd(sr(SR_STATUS), st);
      if (cycle - t0 > max_cycles) begin
        check(1'b0, $sformatf("batch still running after %0d cycles", max_cycles));
        finish_test();
      end
    end while (st[1:0] == BS_RUNNING);
    wait_cycles(8);
  endtask

  // Every register and entry against the model, and the spacing of the
  // taken starts read from JOB_START
  longint unsigned batch_starts [$];

  task automatic compare_model(input string tag, input bit spacing = 1'b1);
    logic [31:0] v;
    logic [31:0] m;
    int          code;
    longint      starts [$];
    int unsigned gap;
    check(model.batch_state != BS_RUNNING, $sformatf("%s: model batch still running", tag));
    foreach (model.jobs[j]) begin
      wr(sr(SR_JOB_SEL), j);
      rd(sr(SR_JOB_STATE), v);
      code = model.code_of(j);
      check(v[3:0] == 4'(code), $sformatf("%s: job %0d state %s, model %s", tag, j,
                                          state_name(int'(v[3:0])), state_name(code)));
      check(v[4] == model.jobs[j].held, $sformatf("%s: job %0d held bit %b, model %b", tag, j,
                                                   v[4], model.jobs[j].held));
      check_sub("job-batch", v[15:8] == model.jobs[j].batch,
                $sformatf("%s: job %0d batch number %0d, model %0d", tag, j, v[15:8],
                          model.jobs[j].batch));
      rd(sr(SR_JOB_START), v);
      check(v == model.jobs[j].start_bc, $sformatf("%s: job %0d start cycle %0d, model %0d", tag, j,
                                                   v, model.jobs[j].start_bc));
      if (code inside {JS_RUNNING, JS_STOPPING, JS_PASSED, JS_FAILED, JS_ABORTED, JS_ERROR,
                       JS_TIMED_OUT, JS_LOST} && model.jobs[j].batch == model.batch_no) begin
        starts.push_back(longint'(v));
      end
      rd(sr(SR_JOB_END), v);
      check(v == model.jobs[j].end_bc, $sformatf("%s: job %0d end cycle %0d, model %0d", tag, j, v,
                                                 model.jobs[j].end_bc));
    end
    for (int r = 0; r < 8; r++) begin
      logic [7:0] off;
      off = (r == 0) ? SR_STATUS : (r == 1) ? SR_COUNT_A : (r == 2) ? SR_COUNT_B :
            (r == 3) ? SR_BUDGET : (r == 4) ? SR_STAGGER : (r == 5) ? SR_LOAD :
            (r == 6) ? SR_PEAK : SR_CYCLE;
      rd(sr(off), v);
      void'(model.read_reg(off, MASTER_APB, m));
      if (off == SR_STATUS) begin
        check_sub("job-batch", v[15:8] == m[15:8], $sformatf("%s: STATUS batch number", tag));
        v[15:8] = m[15:8];
      end
      check(v == m, $sformatf("%s: register 0x%02h reads 0x%08h, model 0x%08h", tag, off, v, m));
    end
    if (spacing) begin
      starts.sort();
      gap = (batch_stagger > 3) ? batch_stagger : 3;
      for (int i = 1; i < starts.size(); i++) begin
        check(starts[i] - starts[i-1] >= gap, $sformatf("%s: taken starts at batch cycles %0d and %0d, closer than %0d",
                                                       tag, starts[i-1], starts[i], gap));
      end
    end
  endtask

  task automatic expect_state(input int j, input int code, input string tag);
    logic [31:0] v;
    wr(sr(SR_JOB_SEL), j);
    rd(sr(SR_JOB_STATE), v);
    check(v[3:0] == 4'(code), $sformatf("%s: job %0d ends %s, expected %s", tag, j,
                                        state_name(int'(v[3:0])), state_name(code)));
  endtask

  // ===========================================================================
  // Response FIFO
  // ===========================================================================
  typedef struct {
    int unsigned ep;
    logic [31:0] words [RESP_WORDS];
  } answer_t;

  answer_t answers [$];

  task automatic drain_answers();
    logic [31:0] level;
    logic [31:0] w;
    answer_t     a;
    resp_hdr_t   rh;
    int unsigned idx;
    idx = 0;
    forever begin
      rd(ra(BLOCK_NET, NET_RSP_LEVEL), level);
      if (level[9:0] == 0) break;
      repeat (level[9:0]) begin
        rd(ra(BLOCK_NET, NET_RSP_DATA), w);
        if (idx == 0) begin
          rh   = resp_hdr_t'(w);
          a.ep = rh.ep_id;
        end
        else a.words[idx-1] = w;
        idx++;
        if (idx == RESP_WORDS + 1) begin
          answers.push_back(a);
          idx = 0;
        end
      end
    end
  endtask

  // The scheduler's answers of job j: every endpoint of mask once, with the
  // given LB_STATUS bits and signature
  function automatic void check_lb_answers(input int j, input logic [31:0] mask,
                                           input logic [LB_ST_W-1:0] bits,
                                           input logic [LB_ST_W-1:0] care,
                                           input bit check_sig, input logic [31:0] sig,
                                           input string tag);
    logic [31:0] seen;
    seen = '0;
    foreach (answers[i]) begin
      if (!answers[i].words[0][SCHED_TAG_BIT] || answers[i].words[0][3:0] != 4'(j)) continue;
      if (answers[i].words[0][4]) continue;
      check(mask[answers[i].ep], $sformatf("%s: answer of job %0d from endpoint %0d outside its mask",
                                           tag, j, answers[i].ep));
      seen[answers[i].ep] = 1'b1;
      check((answers[i].words[8][LB_ST_W-1:0] & care) == (bits & care),
            $sformatf("%s: endpoint %0d LB_STATUS 0x%02h, expected 0x%02h under 0x%02h", tag,
                      answers[i].ep, answers[i].words[8][LB_ST_W-1:0], bits, care));
      if (check_sig) check(answers[i].words[10] == sig,
                           $sformatf("%s: endpoint %0d signature 0x%08h, expected 0x%08h", tag,
                                     answers[i].ep, answers[i].words[10], sig));
    end
    check(seen == mask, $sformatf("%s: job %0d answered by 0x%08h, mask 0x%08h", tag, j, seen, mask));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  localparam logic [LB_ST_W-1:0] LB_DONE_PASS = 7'h05;
  localparam logic [LB_ST_W-1:0] LB_CARE      = 7'h3F;

  // A program writes the table and RUN, and waits with RWAIT on STATUS
  task automatic t_mixed_proc();
    logic [31:0] status;
    logic [31:0] v;
    logic [31:0] mask_a;
    logic [31:0] mask_b;
    logic [31:0] sig_a;
    logic [31:0] sig_b;
    kd_scan_ref_pkg::word_q_t pa;
    kd_scan_ref_pkg::word_q_t pb;
    set_cores(12);
    mask_a = 32'h0000_000F << (4 * ($urandom % 2));
    mask_b = 32'h0F00_0000 >> (4 * ($urandom % 2));
    set_group(0, mask_a);
    set_group(1, mask_b);
    march_setup(0, 64);
    march_setup(2, 64);
    ict_setup(16);
    pa    = lb_pairs(8, 12, $urandom | 1, 3, '0);
    sig_a = lb_prepare(mask_a, pa);
    pb    = lb_pairs(16, 12, $urandom | 1, 2, 64'h2);
    sig_b = lb_prepare(mask_b, pb);
    tbl[0] = job(KIND_MARCH, 0, $urandom | 1, 30);
    tbl[1] = job(KIND_LBIST, 0, mask_a, 25);
    tbl[2] = job(KIND_ICT, 0, 0, 40);
    tbl[3] = job(KIND_MARCH, 2, '1, 30);
    tbl[4] = job(KIND_LBIST, 0, mask_b, 25, 0, 1'b1, 1'b1);
    for (int j = 5; j < SCHED_JOBS; j++) tbl[j] = job(KIND_NONE, 0, 0, 0);
    batch_budget  = 80;
    batch_stagger = $urandom % 40;
    asm_start();
    void'(a_fsel(FLAG_WAIT));
    p_send_config(0, pa);
    p_send_config(1, pb);
    for (int j = 0; j < SCHED_JOBS; j++) p_job(j);
    p_rwr(sr(SR_BUDGET), batch_budget);
    p_rwr(sr(SR_STAGGER), batch_stagger);
    p_rwr(sr(SR_CTRL), 32'h1);
    p_wait_batch(200_000);
    run_program(300_000, status);
    check_eq(status[2:0], PROC_HALTED, "processor state after the batch");
    check_eq(status[31:16], HALT_GOOD, "halt code after RWAIT on STATUS");
    rd(sr(SR_STATUS), v);
    check_eq(v[1:0], BS_DONE, "batch state");
    compare_model("mixed");
    for (int j = 0; j < 5; j++) expect_state(j, JS_PASSED, "mixed");
    drain_answers();
    check_lb_answers(1, mask_a, LB_DONE_PASS, LB_CARE, 1'b1, sig_a, "mixed");
    check_lb_answers(4, mask_b, LB_DONE_PASS, LB_CARE, 1'b1, sig_b, "mixed");
    rd(mb(0, MB_FAIL_MASK), v);
    check_eq(v, 0, "controller 0 FAIL_MASK");
    rd(ra(BLOCK_ICT, ICT_STATUS), v);
    check(v[ICT_ST_DONE_BIT] && !v[ICT_ST_FAIL_BIT], $sformatf("interconnect STATUS 0x%0h", v));
  endtask

  // CONFIG descriptors enqueued through pattern fetch just before RUN: the
  // endpoints run the new seed and pattern count
  task automatic t_config_fetch();
    logic [31:0] status;
    logic [31:0] mask;
    logic [31:0] sig_old;
    logic [31:0] sig_new;
    kd_scan_ref_pkg::word_q_t p_old;
    kd_scan_ref_pkg::word_q_t p_new;
    set_cores(10);
    mask = 32'h00FF_0000;
    set_group(2, mask);
    u_axi.lat_mean   = 200;
    u_axi.lat_spread = 20;

    // Old configuration sent inline and left in the endpoints
    p_old   = lb_pairs(8, 10, 32'h1234_5679, 2, '0);
    sig_old = lb_prepare(mask, p_old);
    asm_start();
    p_send_config(2, p_old);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, status);
    check_eq(status[31:16], HALT_GOOD, "setup program");

    clear_table();
    write_job(0, job(KIND_LBIST, 0, mask, 10));
    set_limits(100, 0);
    p_new   = lb_pairs(8, 10, $urandom | 32'h100, 5, '0);
    sig_new = lb_prepare(mask, p_new);
    check(sig_new != sig_old, "new configuration gives another signature");
    asm_start();
    void'(a_fsel(FLAG_WAIT));
    p_enq_config(2, p_new);
    p_rwr(sr(SR_CTRL), 32'h1);
    p_wait_batch(100_000);
    run_program(150_000, status);
    check_eq(status[31:16], HALT_GOOD, "halt code after RWAIT on STATUS");
    compare_model("fetch");
    expect_state(0, JS_PASSED, "fetch");
    drain_answers();
    check_lb_answers(0, mask, LB_DONE_PASS, LB_CARE, 1'b1, sig_new, "fetch");
    foreach (answers[i]) begin
      if (answers[i].words[0][SCHED_TAG_BIT]) check_eq(answers[i].words[9], 5, "LB_PATTERNS of the new count");
    end
  endtask

  // An interconnect, a March and a logic BIST job that time out
  task automatic t_timeout();
    logic [31:0] v;
    logic [31:0] mask;
    longint unsigned t_end;
    kd_scan_ref_pkg::word_q_t p;
    set_cores(60);
    mask = 32'h0000_3000;
    set_group(3, mask);
    p = lb_pairs(8, 60, $urandom | 1, 40, '0);
    void'(lb_prepare(mask, p));
    asm_start();
    p_send_config(3, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    march_setup(1, 128);
    ict_setup(512);
    clear_table();
    write_job(0, job(KIND_ICT, 0, 0, 10, 150 + $urandom % 100));
    write_job(1, job(KIND_MARCH, 1, '1, 10, 300 + $urandom % 100));
    write_job(2, job(KIND_LBIST, 0, mask, 10, 400 + $urandom % 100));
    set_limits(100, $urandom % 8);
    run_batch();
    wait_batch(50_000);
    t_end = cycle;
    compare_model("timeout");
    expect_state(0, JS_TIMED_OUT, "timeout");
    expect_state(1, JS_TIMED_OUT, "timeout");
    expect_state(2, JS_TIMED_OUT, "timeout");
    rd(ra(BLOCK_ICT, ICT_STATUS), v);
    check(v[ICT_ST_ABORTED_BIT] && !v[ICT_ST_BUSY_BIT], $sformatf("interconnect STATUS 0x%0h after its timeout", v));
    rd(mb(1, MB_STATUS), v);
    check(v[ST_ABORTED_BIT] && !v[ST_RUNNING_BIT], $sformatf("controller 1 STATUS 0x%0h after its timeout", v));
    drain_answers();
    check_lb_answers(2, mask, 7'h02, 7'h33, 1'b0, 0, "timeout stop");
    // Engines really stopped: no activity at all for a while
    mon_active_cycles = 0;
    wait_cycles(2000);
    check(mon_active_cycles == 0, $sformatf("%0d cycles of engine activity after the batch", mon_active_cycles));
    check(!d2d_test_en, "test drive off");
  endtask

  // A refused start (pattern count zero) and a start meeting a segment begun
  // before RUN both end the job with ERROR
  task automatic t_refuse_busy();
    logic [31:0] v;
    logic [31:0] m_ref;
    logic [31:0] m_busy;
    kd_scan_ref_pkg::word_q_t p;
    kd_scan_ref_pkg::word_q_t q;
    set_cores(40);
    m_ref  = 32'h0000_0003;
    m_busy = 32'h0000_0300;
    set_group(4, m_ref);
    set_group(5, m_busy);
    p = lb_pairs(8, 40, $urandom | 1, 0, '0);
    q = lb_pairs(8, 40, $urandom | 1, 60, '0);
    q.push_back(32'(EP_REG_LB_CTRL));
    q.push_back(32'h1);
    asm_start();
    p_send_config(4, p);
    p_send_config(5, q);
    void'(a_halt(HALT_GOOD));
    // The direct segment is not charged
    mon_direct_ok = 1'b1;
    run_program(20_000, v);
    clear_table();
    write_job(0, job(KIND_LBIST, 0, m_ref, 10));
    write_job(1, job(KIND_LBIST, 0, m_busy, 10));
    set_limits(50, 0);
    run_batch();
    wait_batch(100_000);
    mon_direct_ok = 1'b0;
    compare_model("refuse-busy");
    expect_state(0, JS_ERROR, "refused start");
    expect_state(1, JS_ERROR, "busy start");
    drain_answers();
    check_lb_answers(0, m_ref, 7'h10, 7'h10, 1'b0, 0, "refused");
    check_lb_answers(1, m_busy, 7'h20, 7'h20, 1'b0, 0, "busy");
    rd(sr(SR_COUNT_A), v);
    check_eq(v[28:24], 2, "COUNT_A error count");
  endtask

  // A collar read-back and a fuse program command during a batch that names
  // the controller: both answer error and change nothing
  task automatic t_own_block();
    logic [31:0] v;
    logic [31:0] rb_before;
    logic [31:0] fz_before;
    int unsigned bits_before;
    march_setup(1, 128);
    march_setup(3, 64);
    ict_setup(64);
    wr(mb(1, MB_RB_SEL), {19'h0, 5'(7), 4'h0, 4'(RB_STATUS)});
    rd(mb(1, MB_RB_DATA), rb_before);
    rd(ra(BLOCK_FUSE, FUSE_STATUS), fz_before);
    bits_before = u_efuse.bits_programmed;
    clear_table();
    write_job(0, job(KIND_MARCH, 1, '1, 10));
    write_job(1, job(KIND_ICT, 0, 0, 10));
    set_limits(100, 0);
    run_batch();
    wait_cycles(20);
    wr(mb(1, MB_RB_SEL), {19'h0, 5'(9), 4'h0, 4'(RB_SPARE_ROW0)}, 1'b1);
    rd(mb(1, MB_RB_SEL), v);
    check_eq(v[12:0], {5'(7), 4'h0, 4'(RB_STATUS)}, "RB_SEL after the refused write");
    rd(mb(1, MB_RB_DATA), v);
    check_eq(v, rb_before, "RB_DATA after the refused read-back");
    wr(mb(1, MB_CTRL), 32'h2, 1'b1);
    wr(ra(BLOCK_ICT, ICT_CTRL), 32'h2, 1'b1);
    wr(ra(BLOCK_FUSE, FUSE_CTRL), 32'h1 << CTRL_PROGRAM_BIT, 1'b1);
    rd(ra(BLOCK_FUSE, FUSE_STATUS), v);
    check_eq(v[ST_PROG_CODE_LSB+:4], 8, "fuse program code PROG_ERR_BLOCKED");
    check(!v[ST_PROG_BUSY_BIT], "fuse program not running");
    // A controller the batch does not name keeps its read-back
    wr(mb(3, MB_RB_SEL), {19'h0, 5'(2), 4'h0, 4'(RB_STATUS)});
    wait_batch(50_000);
    check_eq(u_efuse.bits_programmed, bits_before, "eFuse bits programmed");
    compare_model("own");
    expect_state(0, JS_PASSED, "own");
    expect_state(1, JS_PASSED, "own");
  endtask

  // ABORT in mid-batch
  task automatic t_abort();
    logic [31:0] v;
    logic [31:0] mask;
    kd_scan_ref_pkg::word_q_t p;
    set_cores(40);
    mask = 32'hF000_0000;
    set_group(6, mask);
    p = lb_pairs(8, 40, $urandom | 1, 30, '0);
    void'(lb_prepare(mask, p));
    asm_start();
    p_send_config(6, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    march_setup(0, 128);
    march_setup(3, 128);
    ict_setup(256);
    clear_table();
    write_job(0, job(KIND_MARCH, 0, '1, 30));
    write_job(1, job(KIND_LBIST, 0, mask, 30));
    write_job(2, job(KIND_ICT, 0, 0, 30));
    write_job(3, job(KIND_MARCH, 3, $urandom | 1, 30));
    write_job(4, job(KIND_MARCH, 0, '1, 30));
    set_limits(70, $urandom % 20);
    run_batch();
    wait_cycles(100 + $urandom % 600);
    wr(sr(SR_CTRL), 32'h2);
    wait_batch(20_000);
    rd(sr(SR_STATUS), v);
    check_eq(v[1:0], BS_ABORTED, "batch state after ABORT");
    compare_model("abort");
    mon_active_cycles = 0;
    wait_cycles(500);
    check(mon_active_cycles == 0, "engines stopped after ABORT");
  endtask

  // The lock in mid-batch. No master reaches the scheduler while locked, and
  // only power-on reset, which also resets the scheduler, unlocks it, so the
  // end of the batch is seen at the scheduler's ports and at the engines.
  task automatic t_lock();
    logic [31:0]  v;
    bist_status_t bs;
    int           rises;
    int           pulses;
    march_setup(2, 128);
    ict_setup(512);
    clear_table();
    write_job(0, job(KIND_MARCH, 2, '1, 20));
    write_job(1, job(KIND_ICT, 0, 0, 20));
    write_job(2, job(KIND_MARCH, 2, '1, 20));
    set_limits(60, 0);
    run_batch();
    wait_cycles(200 + $urandom % 400);

    // Jobs 0 and 1 run, job 2 waits for controller 2
    rd(sr(SR_STATUS), v);
    check_eq(v[1:0], BS_RUNNING, "batch state before the lock");
    rd(sr(SR_STATES_LO), v);
    check_eq(v[11:0], {4'(JS_PENDING), 4'(JS_RUNNING), 4'(JS_RUNNING)}, "STATES_LO before the lock");
    rd(sr(SR_COUNT_A), v);
    check_eq(v, 0, "COUNT_A before the lock");
    rd(sr(SR_COUNT_B), v);
    check_eq(v, 0, "COUNT_B before the lock");
    rd(sr(SR_LOAD), v);
    check_eq(v, 40, "LOAD before the lock");

    // Batch done pulse: once, in the cycle after the first locked one
    rises  = lock_rises.size();
    pulses = done_pulses.size();
    wr(ra(BLOCK_GLOBAL, GLB_LOCK), 32'h1 << LOCK_SOFTWARE_BIT);
    rd(sr(SR_STATUS), v, 1'b1);
    wr(sr(SR_CTRL), 32'h1, 1'b1);
    mon_active_cycles = 0;
    wait_cycles(300);
    check(lock_rises.size() == rises + 1, "the scheduler sees the lock rise once");
    check(done_pulses.size() == pulses + 1 && lock_rises.size() == rises + 1
          && done_pulses[pulses] == lock_rises[rises] + 1,
          $sformatf("o_irq_done pulses %0d times after the lock", done_pulses.size() - pulses));
    check(mon_active_cycles == 0, "no engine activity while locked");
    check(!d2d_test_en, "test drive off while locked");
    check(!irq, "o_irq low while locked");

    // Controller 2 reports its aborted run, the interconnect engine no done
    rd(ra(BLOCK_GLOBAL, GLB_BIST_PASS), v);
    bs = bist_status_t'(v[BIST_STATUS_W-1:0]);
    check(bs.mbist_done[2] && !bs.mbist_pass[2] && !bs.ict_done,
          $sformatf("BIST_PASS 0x%04h after the lock", v[15:0]));

    por_cycle(1'b1);
    rd(sr(SR_STATUS), v);
    check_eq(v, 0, "STATUS after power-on reset");
    rd(sr(SR_STATES_LO), v);
    check_eq(v, 0, "STATES_LO after power-on reset");
    rd(sr(SR_COUNT_B), v);
    check_eq(v, 0, "COUNT_B after power-on reset");
  endtask

  // Power-on reset pulse, then the first access right after it ends
  task automatic por_cycle(input bit expect_locked);
    logic [31:0] v;
    logic        err;
    @(negedge clk);
    por_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    por_n = 1'b1;
    u_apb.read(sr(SR_STATUS), v, err);
    check(err === expect_locked, $sformatf("first access after power-on reset answered error %b", err));
    wait (func_rst_n === 1'b1);
    wait_unlocked();
  endtask

  // A reset alone in mid-batch, then an access in the first cycle after it
  task automatic t_reset(input int kind);
    logic [31:0] v;
    logic        err;
    logic [31:0] mask;
    kd_scan_ref_pkg::word_q_t p;
    set_cores(30);
    mask = 32'h0000_00F0;
    set_group(7, mask);
    p = lb_pairs(8, 30, $urandom | 1, 6, '0);
    void'(lb_prepare(mask, p));
    asm_start();
    p_send_config(7, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    march_setup(1, 128);
    ict_setup(128);
    clear_table();
    write_job(0, job(KIND_MARCH, 1, '1, 20));
    write_job(1, job(KIND_LBIST, 0, mask, 20));
    write_job(2, job(KIND_ICT, 0, 0, 20));
    write_job(3, job(KIND_MARCH, 1, 32'h5555_5555, 20));
    set_limits(45, 0);
    run_batch();
    wait_cycles(150 + $urandom % 400);
    rd(sr(SR_STATUS), v);
    check_eq(v[1:0], BS_RUNNING, "batch state before the reset");
    case (kind)
      0: begin
        @(negedge clk);
        rst_n = 1'b0;
        wait_cycles(3);
        @(negedge clk);
        rst_n = 1'b1;
        u_apb.read(sr(SR_STATUS), v, err);
        check(err === 1'b0, "first access after the functional reset answers");
        check_eq(v, 0, "STATUS right after the functional reset");
        rd(sr(SR_STATES_LO), v);
        check_eq(v, 0, "STATES_LO after the functional reset");
        rd(sr(SR_LOAD), v);
        check_eq(v, 0, "LOAD after the functional reset");
        rd(ra(BLOCK_GLOBAL, GLB_IRQ_RAW), v);
        check(v[IRQ_SCHED_DONE] == 1'b0, "no batch done event from the reset");
        wait (func_rst_n === 1'b1);
      end
      1: begin
        por_cycle(1'b1);
        rd(sr(SR_STATUS), v);
        check_eq(v, 0, "STATUS after power-on reset");
        rd(sr(SR_STATES_LO), v);
        check_eq(v, 0, "STATES_LO after power-on reset");
      end
      default: begin
        u_jtag.trst_reset();
        u_apb.read(sr(SR_STATUS), v, err);
        check(err === 1'b0 && v[1:0] == BS_RUNNING,
              $sformatf("first access after TRST: error %b STATUS 0x%0h", err, v));
        u_jtag.tlr_reset();
        u_apb.read(sr(SR_STATUS), v, err);
        check(err === 1'b0 && v[1:0] == BS_RUNNING,
              $sformatf("first access after Test-Logic-Reset: error %b STATUS 0x%0h", err, v));
        wait_batch(50_000);
        compare_model("tap-reset");
        for (int j = 0; j < 4; j++) expect_state(j, JS_PASSED, "tap-reset");
        return;
      end
    endcase
    mon_active_cycles = 0;
    wait_cycles(300);
    check(mon_active_cycles == 0, "engines stopped by the reset");
    // The quadrant runs a new batch after the reset
    set_cores(30);
    p = lb_pairs(8, 30, $urandom | 1, 2, '0);
    set_group(7, mask);
    void'(lb_prepare(mask, p));
    asm_start();
    p_send_config(7, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    march_setup(1, 64);
    ict_setup(32);
    write_job(0, job(KIND_MARCH, 1, '1, 20));
    write_job(1, job(KIND_LBIST, 0, mask, 20));
    write_job(2, job(KIND_ICT, 0, 0, 20));
    set_limits(45, 0);
    run_batch();
    wait_batch(50_000);
    compare_model("after-reset");
    for (int j = 0; j < 3; j++) expect_state(j, JS_PASSED, "after-reset");
  endtask

  // ===========================================================================
  // Memory select
  // ===========================================================================
  typedef struct {
    logic [31:0] status;
    logic [31:0] spare;
  } collar_rb_t;

  task automatic collar_rb(input int unsigned c, input int unsigned k, input rb_index_e idx,
                           output logic [31:0] data);
    wr(mb(c, MB_RB_SEL), {19'h0, 5'(k), 4'h0, 4'(idx)});
    rd(mb(c, MB_RB_DATA), data);
  endtask

  // One run on controller c with mask sel: direct through MEM_SEL, or as
  // a job of a batch
  task automatic mem_sel_run(input int unsigned c, input logic [31:0] sel, input bit scheduled);
    logic [31:0]              v;
    logic [31:0]              faulty;
    collar_rb_t               prior [COLLARS_PER_MBIST];
    collar_rb_t               later;
    kd_mem_ref_pkg::kd_mem_img snap [COLLARS_PER_MBIST];
    int unsigned              writes [COLLARS_PER_MBIST];
    string                    tag;
    tag    = scheduled ? "scheduled" : "direct";
    faulty = '0;
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      int unsigned id = c * COLLARS_PER_MBIST + k;
      kd_mem_ref_pkg::imgs[id].clear_faults();
      if ($urandom % 3 == 0) begin
        add_sa0(id, $urandom % 64);
        faulty[k] = 1'b1;
      end
    end
    march_setup(c, 128, MMODE_REPAIR, 4);
    wr(mb(c, MB_CTRL), 32'h10);
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      int unsigned id = c * COLLARS_PER_MBIST + k;
      collar_rb(c, k, RB_STATUS, prior[k].status);
      collar_rb(c, k, RB_SPARE_ROW0, prior[k].spare);
      snap[k]   = kd_mem_ref_pkg::imgs[id].clone();
      writes[k] = kd_mem_ref_pkg::imgs[id].writes;
    end
    if (scheduled) begin
      clear_table();
      write_job(0, job(KIND_MARCH, c, sel, 10));
      set_limits(10, 0);
      run_batch();
      wait_batch(50_000);
      compare_model(tag);
      expect_state(0, JS_PASSED, tag);
    end else begin
      mon_direct_ok = 1'b1;
      wr(mb(c, MB_MEM_SEL), sel);
      wr(mb(c, MB_CTRL), 32'h1);
      do begin
        wait_cycles(64);
        rd(mb(c, MB_STATUS), v);
      end while (!v[ST_DONE_BIT]);
      mon_direct_ok = 1'b0;
    end
    rd(mb(c, MB_FAIL_MASK), v);
    check_eq(v, sel & faulty, $sformatf("%s controller %0d FAIL_MASK", tag, c));
    forever begin
      rd(mb(c, MB_LOG_TAG), v);
      if (!v[31]) break;
      rd(mb(c, MB_LOG_MASK), v);
      check((v & ~sel) == 0, $sformatf("%s log entry 0x%08h outside the selection 0x%08h", tag, v, sel));
      wr(mb(c, MB_LOG_POP), 32'h1);
    end
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      int unsigned id = c * COLLARS_PER_MBIST + k;
      kd_mem_ref_pkg::kd_mem_img img;
      img = kd_mem_ref_pkg::imgs[id];
      if (sel[k]) begin
        check(img.writes > writes[k], $sformatf("%s: selected memory %0d never written", tag, id));
        continue;
      end
      check(img.writes == writes[k], $sformatf("%s: unselected memory %0d written %0d times", tag, id,
                                               img.writes - writes[k]));
      for (int unsigned a = 0; a < img.depth; a++) begin
        if (img.main_word(a) !== snap[k].main_word(a)) begin
          check(1'b0, $sformatf("%s: unselected memory %0d word %0d changed", tag, id, a));
          break;
        end
      end
      collar_rb(c, k, RB_STATUS, later.status);
      collar_rb(c, k, RB_SPARE_ROW0, later.spare);
      check(later.status == prior[k].status && later.spare == prior[k].spare,
            $sformatf("%s: unselected collar %0d read-back changed: status 0x%0h to 0x%0h, spare 0x%0h to 0x%0h",
                      tag, id, prior[k].status, later.status, prior[k].spare, later.spare));
    end
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      kd_mem_ref_pkg::imgs[c * COLLARS_PER_MBIST + k].clear_faults();
    end
    wr(mb(c, MB_MEM_SEL), '1);
  endtask

  task automatic t_mem_sel();
    for (int i = 0; i < 2; i++) begin
      logic [31:0] sel;
      do sel = $urandom; while (sel == 0 || sel == '1);
      mem_sel_run($urandom % NUM_MBIST, sel, 1'b0);
      do sel = $urandom; while (sel == 0 || sel == '1);
      mem_sel_run($urandom % NUM_MBIST, sel, 1'b1);
    end
  endtask

  // ===========================================================================
  // Lost job: a held charge into the next batch
  // ===========================================================================
  // The response ring is held at the hub, so the stopped endpoints' answers
  // stay on the ring past the second timeout; the late answer arrives when
  // the bench lets the ring go.
  task automatic ring_hold(input bit on);
    u_ring_hold.stall_pct = on ? 100 : 1;
  endtask

  task automatic t_lost();
    logic [31:0] v;
    logic [31:0] starts [5];
    logic [31:0] m_lost;
    logic [31:0] m_next;
    kd_scan_ref_pkg::word_q_t p;
    set_cores(80);
    m_lost = 32'h00F0_0000;
    m_next = 32'h0300_0000;
    set_group(8, m_lost | m_next);
    p = lb_pairs(8, 80, $urandom | 1, 40, '0);
    void'(lb_prepare(m_lost | m_next, p));
    asm_start();
    p_send_config(8, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    march_setup(0, 128);

    // Batch 1: the job is lost
    ring_hold(1'b1);
    clear_table();
    write_job(0, job(KIND_LBIST, 0, m_lost, 40, 120));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    compare_model("lost");
    expect_state(0, JS_LOST, "lost");
    rd(sr(SR_STATUS), v);
    check(v[4], "STATUS charge held after the batch");
    rd(sr(SR_LOAD), v);
    check_eq(v, 40, "LOAD held by the lost job");

    // Batch 2: a March job runs; the second logic BIST job fits only once
    // the late answer releases the charge
    write_job(1, job(KIND_MARCH, 0, '1, 50));
    write_job(2, job(KIND_LBIST, 0, m_next, 40, 0));
    write_job(0, job(KIND_LBIST, 0, m_lost, 40), 1'b1);
    run_batch();
    wait_cycles(300);
    job_state(0, v);
    check(v[4], "job 0 charge still held in the next batch");
    rd(sr(SR_STATES_LO), v);
    check_eq(v[11:8], JS_PENDING, "job 2 waits for the charge");
    ring_hold(1'b0);
    wait_batch(50_000);
    compare_model("late-report");
    job_state(0, v);
    check(!v[4], "late answer released the charge");
    expect_state(0, JS_LOST, "late-report");
    expect_state(1, JS_PASSED, "late-report");
    expect_state(2, JS_PASSED, "late-report");
    drain_answers();

    // Batch 3: lost again, released by RELEASE before the answer arrives
    ring_hold(1'b1);
    write_job(0, job(KIND_LBIST, 0, m_lost, 40, 120));
    write_job(1, job(KIND_NONE, 0, 0, 0));
    write_job(2, job(KIND_NONE, 0, 0, 0));
    run_batch();
    wait_batch(20_000);
    expect_state(0, JS_LOST, "lost-again");
    wait_cycles(200);
    wr(sr(SR_CTRL), 32'h4);
    rd(sr(SR_LOAD), v);
    check_eq(v, 0, "LOAD after RELEASE");
    rd(sr(SR_STATUS), v);
    check(!v[4], "STATUS charge held clear after RELEASE");
    ring_hold(1'b0);
    wait_cycles(2000);
    compare_model("release");
    expect_state(0, JS_LOST, "release");
    rd(sr(SR_LOAD), v);
    check_eq(v, 0, "LOAD after the late answer of a released job");

    // Batch 4: March and interconnect jobs with a timeout of one or two
    // cycles. The abort pulse reaches the engine in cycle s + T + 1, so the
    // job is lost in cycle s + 2T + 1, before the engine reports its abort
    // (March three cycles after the pulse, interconnect two). The late report
    // releases the charge, and the second job on each engine starts after it.
    march_setup(2, 64);
    march_setup(3, 64);
    ict_setup(32);
    clear_table();
    write_job(0, job(KIND_MARCH, 2, '1, 20, 1));
    write_job(1, job(KIND_ICT, 0, 0, 20, 1));
    write_job(2, job(KIND_MARCH, 3, '1, 20, 2));
    write_job(3, job(KIND_MARCH, 2, '1, 20));
    write_job(4, job(KIND_ICT, 0, 0, 20));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    compare_model("lost-engine");
    for (int j = 0; j < 5; j++) begin
      logic [31:0] end_bc;
      expect_state(j, (j < 3) ? JS_LOST : JS_PASSED, "lost-engine");
      rd(sr(SR_JOB_START), starts[j]);
      rd(sr(SR_JOB_END), end_bc);
      if (j < 3) begin
        check_eq(end_bc - starts[j], 2 * tbl[j].timeout + 1, $sformatf("job %0d cycles from start to loss", j));
      end
      rd(sr(SR_JOB_STATE), v);
      check(!v[4], $sformatf("job %0d charge still held after the batch: JOB_STATE 0x%0h", j, v));
    end
    check(starts[3] > starts[0] + 5, $sformatf("job 3 taken at %0d, before the late report of job 0 taken at %0d",
                                               starts[3], starts[0]));
    check(starts[4] > starts[1] + 4, $sformatf("job 4 taken at %0d, before the late report of job 1 taken at %0d",
                                               starts[4], starts[1]));
    rd(sr(SR_STATUS), v);
    check(!v[4] && v[3], $sformatf("STATUS 0x%0h after lost engine jobs", v));
    rd(sr(SR_LOAD), v);
    check_eq(v, 0, "LOAD after the late reports");
    rd(mb(2, MB_STATUS), v);
    check(v[ST_DONE_BIT] && !v[ST_FAIL_BIT], $sformatf("controller 2 STATUS 0x%0h after its second job", v));

    // Batch 5: the next RUN meets the late report of a job lost with a
    // timeout of one cycle. The late report comes one cycle after the batch
    // end, too soon for a register access to follow it, so the RUN write is
    // placed by measuring: each try moves it by the distance from its RUN
    // to the late report of the try before. The charge is held in the RUN
    // cycle, so the job stays out of the new batch and keeps LOST.
    march_setup(3, 64);
    march_setup(2, 64);
    clear_table();
    write_job(0, job(KIND_MARCH, 3, '1, 20));
    write_job(1, job(KIND_MARCH, 2, '1, 20, 1, 1'b1, 1'b1));
    set_limits(100, 0);
    begin
      longint delay;
      bit     met;
      delay = 600;
      met   = 1'b0;
      for (int attempt = 0; attempt < 5 && !met; attempt++) begin
        logic   err;
        int     runs_before;
        int     ends_before;
        longint late;
        longint run_at;
        runs_before = run_writes.size();
        ends_before = mb_ends[2].size();
        run_batch();
        wait_cycles(int'(delay));
        u_apb.write(sr(SR_CTRL), 32'h1, err);
        wait_batch(20_000);
        check(run_writes.size() == runs_before + 2, "two RUN writes seen at the scheduler");
        if (run_writes.size() != runs_before + 2 || mb_ends[2].size() == ends_before) break;
        run_at = run_writes[runs_before + 1];
        late   = mb_ends[2][ends_before];
        check(err === run_write_errors[runs_before + 1],
              $sformatf("RUN %0d cycles before the late report answered error %b, model %b",
                        late - run_at, err, run_write_errors[runs_before + 1]));
        compare_model($sformatf("run-at-report try %0d", attempt));
        $display("INFO sched-top-%s.%0d: RUN %0d cycles before the late report, error %b", test_name,
                 seed, late - run_at, err);
        if (late == run_at) begin
          met = 1'b1;
          check(!err, "RUN in the cycle of the late report accepted");
          expect_state(1, JS_LOST, "run-at-report");
          rd(sr(SR_JOB_STATE), v);
          check(!v[4], $sformatf("job 1 charge released at the RUN edge: JOB_STATE 0x%0h", v));
          rd(sr(SR_JOB_START), v);
          check(v != 0, "job 1 keeps the start cycle of its own batch");
          expect_state(0, JS_PASSED, "run-at-report");
          rd(sr(SR_COUNT_B), v);
          check_eq(v[12:8], 1, "COUNT_B lost count");
        end
        delay += late - run_at;
        if (delay < 0) delay = 0;
      end
      check(met, "no RUN met the late report of the lost job");
    end
  endtask

  // ===========================================================================
  // Failed, skipped and aborted engine jobs
  // ===========================================================================
  // Stuck-at cells in a random half of the memories of controller c that
  // the next run selects; returns the faulty ones
  function automatic logic [31:0] march_faults(input int unsigned c, input logic [31:0] sel);
    logic [31:0] faulty;
    faulty = '0;
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      kd_mem_ref_pkg::imgs[c * COLLARS_PER_MBIST + k].clear_faults();
      if (sel[k] && ($urandom % 2 == 0)) faulty[k] = 1'b1;
    end
    if (faulty == 0) for (int k = 0; k < COLLARS_PER_MBIST; k++) if (sel[k] && faulty == 0) faulty[k] = 1'b1;
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      kd_mem_ref_pkg::fault_t f;
      if (!faulty[k]) continue;
      f               = '0;
      f.kind          = ($urandom % 2 == 0) ? kd_mem_ref_pkg::F_SA0 : kd_mem_ref_pkg::F_SA1;
      f.victim.region = kd_mem_ref_pkg::REG_MAIN;
      f.victim.row    = $urandom % 64;
      f.victim.bitpos = $urandom % 8;
      kd_mem_ref_pkg::imgs[c * COLLARS_PER_MBIST + k].add_fault(f);
    end
    return faulty;
  endfunction

  task automatic march_clear_faults(input int unsigned c);
    for (int k = 0; k < COLLARS_PER_MBIST; k++) kd_mem_ref_pkg::imgs[c * COLLARS_PER_MBIST + k].clear_faults();
  endtask

  // A short of lanes 1 and n-1, or one open lane
  task automatic ict_fault_setup(input int unsigned n);
    logic [31:0] w;
    kd_a2_ref_pkg::a2_clear_faults(pkg_faults);
    if ($urandom % 2 == 0) begin
      pkg_faults.short_id[1]     = 0;
      pkg_faults.short_id[n - 1] = 0;
    end else begin
      pkg_faults.open[$urandom % n] = 1'b1;
      pkg_faults.open_value         = 1'($urandom);
    end
    u_pkg.set_faults(pkg_faults);
    w      = '0;
    w[9:0] = 10'(n);
    wr(ra(BLOCK_ICT, ICT_CONFIG), w);
    wr(ra(BLOCK_ICT, ICT_SETTLE), 32'd4);
  endtask

  task automatic t_failures();
    logic [31:0]     v;
    logic [31:0]     sel;
    logic [31:0]     faulty;
    logic [31:0]     ict_before;
    int unsigned     spacing_before;
    longint unsigned t0;

    // Batch 1: STAGGER at its largest. A failing interconnect run, a
    // failing March run and a passing one, each start 1,023 cycles apart.
    march_setup(0, 64);
    march_setup(1, 64);
    ict_fault_setup(16 + $urandom % 48);
    do sel = $urandom; while (sel == 0);
    faulty = march_faults(0, sel);
    march_clear_faults(1);
    clear_table();
    write_job(0, job(KIND_ICT, 0, 0, 10 + $urandom % 20));
    write_job(1, job(KIND_MARCH, 0, sel, 10 + $urandom % 20));
    write_job(2, job(KIND_MARCH, 1, '1, 10 + $urandom % 20));
    set_limits(100, 1023);
    wr(sr(SR_STAGGER), 1024, 1'b1);
    rd(sr(SR_STAGGER), v);
    check_eq(v, 1023, "STAGGER after a write of 1,024");
    spacing_before = spacing_seen;
    run_batch();
    wait_batch(20_000);
    compare_model("stagger");
    expect_state(0, JS_FAILED, "stagger");
    expect_state(1, JS_FAILED, "stagger");
    expect_state(2, JS_PASSED, "stagger");
    check(spacing_seen - spacing_before == 2, $sformatf("monitor checked %0d start gaps at STAGGER 1023, expected 2",
                                                        spacing_seen - spacing_before));
    rd(mb(0, MB_FAIL_MASK), v);
    check_eq(v, faulty, "controller 0 FAIL_MASK of the failed job");
    rd(mb(1, MB_FAIL_MASK), v);
    check_eq(v, 0, "controller 1 FAIL_MASK of the passed job");
    rd(ra(BLOCK_ICT, ICT_STATUS), v);
    check(v[ICT_ST_DONE_BIT] && v[ICT_ST_FAIL_BIT] && !v[ICT_ST_ABORTED_BIT],
          $sformatf("interconnect STATUS 0x%0h after the failed job", v));

    // Batch 2: the failing March job stops the batch on fail, and the
    // interconnect and logic BIST jobs that did not fit beside it are skipped
    faulty = march_faults(0, '1);
    ict_setup(64);
    rd(ra(BLOCK_ICT, ICT_STATUS), ict_before);
    write_job(0, job(KIND_MARCH, 0, '1, 60, 0, 1'b1, 1'b0, 1'b1));
    write_job(1, job(KIND_ICT, 0, 0, 50));
    write_job(2, job(KIND_LBIST, 0, 32'h0000_0003, 50));
    set_limits(100, $urandom % 8);
    run_batch();
    wait_batch(20_000);
    compare_model("stop-on-fail");
    expect_state(0, JS_FAILED, "stop-on-fail");
    expect_state(1, JS_SKIPPED, "stop-on-fail");
    expect_state(2, JS_SKIPPED, "stop-on-fail");
    rd(sr(SR_STATUS), v);
    check(v[1:0] == BS_DONE && v[2], $sformatf("STATUS 0x%0h after a stop on fail", v));
    rd(mb(0, MB_FAIL_MASK), v);
    check_eq(v, faulty, "controller 0 FAIL_MASK of the stopping job");
    rd(ra(BLOCK_ICT, ICT_STATUS), v);
    check_eq(v, ict_before, "interconnect STATUS of the skipped job");
    march_clear_faults(0);

    // Batch 3: ABORT while the interconnect job runs. The second
    // interconnect job waits for the engine and is skipped.
    ict_setup(512);
    write_job(0, job(KIND_ICT, 0, 0, 20));
    write_job(1, job(KIND_ICT, 0, 0, 20));
    write_job(2, job(KIND_NONE, 0, 0, 0));
    set_limits(100, 0);
    run_batch();
    t0 = cycle;
    do begin
      rd(sr(SR_STATES_LO), v);
      if (cycle - t0 > 2000) begin
        check(1'b0, "interconnect job never starts");
        finish_test();
      end
    end while (v[3:0] != 4'(JS_RUNNING));
    wait_cycles(50 + $urandom % 300);
    rd(sr(SR_STATES_LO), v);
    check_eq(v[3:0], JS_RUNNING, "interconnect job state just before the ABORT");
    wr(sr(SR_CTRL), 32'h2);
    wait_batch(20_000);
    compare_model("abort-ict");
    expect_state(0, JS_ABORTED, "abort-ict");
    expect_state(1, JS_SKIPPED, "abort-ict");
    rd(sr(SR_STATUS), v);
    check_eq(v[1:0], BS_ABORTED, "batch state after ABORT");
    rd(ra(BLOCK_ICT, ICT_STATUS), v);
    check(v[ICT_ST_ABORTED_BIT] && !v[ICT_ST_BUSY_BIT] && !v[ICT_ST_FAIL_BIT],
          $sformatf("interconnect STATUS 0x%0h after ABORT", v));
    mon_active_cycles = 0;
    wait_cycles(500);
    check(mon_active_cycles == 0, "engines stopped after ABORT");
  endtask

  // ===========================================================================
  // Seeded random batches against the model
  // ===========================================================================
  task automatic t_schedule(input int unsigned batches);
    logic [31:0] v;
    logic [31:0] lb_sets [4];
    kd_scan_ref_pkg::word_q_t p;
    set_cores(16);
    for (int g = 0; g < 4; g++) begin
      lb_sets[g] = 32'hFF << (8 * g);
      set_group(8 + g, lb_sets[g]);
    end
    for (int unsigned b = 0; b < batches; b++) begin
      int unsigned n;
      int unsigned total;
      asm_start();
      for (int g = 0; g < 4; g++) begin
        p = lb_pairs(4, 16, $urandom | 1, 1 + $urandom % 3, '0);
        void'(lb_prepare(lb_sets[g], p));
        p_send_config(8 + g, p);
      end
      void'(a_halt(HALT_GOOD));
      run_program(40_000, v);
      for (int c = 0; c < NUM_MBIST; c++) march_setup(c, 64);
      ict_setup(8 + $urandom % 56, $urandom % 4 == 0);
      n     = 2 + $urandom % 8;
      total = 0;
      for (int j = 0; j < SCHED_JOBS; j++) begin
        job_cfg_t c;
        int       kind;
        c = job(KIND_NONE, 0, 0, 0);
        if (j < int'(n)) begin
          kind = 1 + $urandom % 3;
          if (kind == KIND_MARCH) c = job(KIND_MARCH, $urandom % 4, $urandom | 1, 1 + $urandom % 60);
          else if (kind == KIND_ICT) c = job(KIND_ICT, 0, 0, 1 + $urandom % 60);
          else c = job(KIND_LBIST, 0, lb_sets[$urandom % 4] & ($urandom | 32'h0101_0101), 1 + $urandom % 60);
          if ($urandom % 6 == 0) c.timeout = 20 + $urandom % 800;
          c.barrier      = ($urandom % 5 == 0);
          c.stop_on_fail = ($urandom % 6 == 0);
          if ($urandom % 12 == 0) c.weight = 200;
          total += c.weight;
        end
        job_state(j, v);
        if (v[4]) continue;
        write_job(j, c);
      end
      set_limits(30 + $urandom % 120, ($urandom % 8 == 0) ? 1023 : ($urandom % 4 == 0) ? 0 : $urandom % 60);
      run_batch();
      if ($urandom % 8 == 0) begin
        wait_cycles(50 + $urandom % 800);
        wr(sr(SR_CTRL), 32'h2);
      end
      wait_batch(100_000);
      compare_model($sformatf("batch %0d", b));
      drain_answers();
      answers.delete();
      rd(sr(SR_STATUS), v);
      if (v[4]) begin
        wait_cycles(500);
        wr(sr(SR_CTRL), 32'h4);
      end
    end
  endtask

  // ===========================================================================
  // Events in one cycle
  // ===========================================================================
  // An end report or a table write under the lock cannot be reached here.
  // The register bus refuses the scheduler while locked and only a bus
  // write sets the lock after the boot, so no table write reaches the block
  // with the lock high, and the outcome of a report under the lock is lost
  // to the power-on reset that unlocks the quadrant.

  // The endpoints of mask run segments of count patterns of len shifts
  task automatic lb_setup(input int unsigned g, input logic [31:0] mask, input int unsigned len,
                          input int unsigned count, input int unsigned dead = 0,
                          output logic [31:0] sig);
    logic [31:0] v;
    kd_scan_ref_pkg::word_q_t p;
    set_group(g, mask);
    p   = lb_pairs(8, len, $urandom | 1, count, '0, dead);
    sig = lb_prepare(mask, p);
    asm_start();
    p_send_config(g, p);
    void'(a_halt(HALT_GOOD));
    run_program(20_000, v);
    check_eq(v[31:16], HALT_GOOD, "endpoint setup program");
  endtask

  task automatic job_times(input int j, output logic [31:0] start_bc, output logic [31:0] end_bc);
    wr(sr(SR_JOB_SEL), j);
    rd(sr(SR_JOB_START), start_bc);
    rd(sr(SR_JOB_END), end_bc);
  endtask

  // Cycle of the last RUN that the scheduler took; a batch cycle b is then
  // in cycle run + 1 + b
  function automatic longint last_run();
    return (run_writes.size() != 0) ? run_writes[run_writes.size() - 1] : -1;
  endfunction

  // Scheduler READs of job j in batch b seen at the root's output: 1 for a
  // stop READ, 0 for a start READ, in the order sent
  function automatic void sched_reads_of(input int j, input logic [7:0] b, output int kinds [$],
                                         output longint at [$]);
    kinds.delete();
    at.delete();
    foreach (sched_reads[i]) begin
      if (sched_reads[i].tag[3:0] != 4'(j) || sched_reads[i].tag[15:8] != b) continue;
      kinds.push_back(int'(sched_reads[i].tag[TAG_STOP_BIT]));
      at.push_back(sched_reads[i].at);
    end
  endfunction

  // Answer cycle of the last answer that job j of batch b counts: the
  // first answer of every endpoint of mask, one cycle after its pulse
  function automatic longint last_answer(input int j, input logic [7:0] b, input logic [31:0] mask);
    logic [31:0] seen;
    longint      last;
    seen = '0;
    last = -1;
    foreach (ans_events[i]) begin
      if (ans_events[i].tag[3:0] != 4'(j) || ans_events[i].tag[15:8] != b) continue;
      if (!mask[ans_events[i].ep] || seen[ans_events[i].ep]) continue;
      seen[ans_events[i].ep] = 1'b1;
      last = ans_events[i].at + 1;
    end
    return (seen == mask) ? last : -1;
  endfunction

  // A CTRL write that the scheduler sees in cycle target, or as close as
  // the register path allows; the path latency is learned from each write
  int unsigned ctrl_lat     = 6;
  longint      ring_open_at = -1;

  task automatic ctrl_at(input longint target, input logic [31:0] cmd, output longint seen,
                         output logic err);
    longint t0;
    int     n;
    while (longint'(cycle) + longint'(ctrl_lat) < target) @(negedge clk);
    t0 = longint'(cycle);
    n  = ctrl_writes.size();
    u_apb.write(sr(SR_CTRL), cmd, err);
    seen = (ctrl_writes.size() > n) ? ctrl_writes[n].at : -1;
    if (seen >= t0) ctrl_lat = int'(seen - t0);
  endtask

  task automatic t_meet();
    logic [31:0] v;
    logic [31:0] st [3];
    logic [31:0] en [3];
    logic [31:0] m_a;
    logic [31:0] m_b;
    logic [31:0] m_c;
    logic [31:0] m_d;
    logic [31:0] sig_b;
    logic [31:0] unused;
    logic [7:0]  b;
    int          kinds [$];
    longint      at [$];
    int unsigned d0;
    int unsigned d_end;
    set_cores(20);
    m_a = 32'h0000_0003;
    m_b = 32'h0000_0300;
    m_c = 32'h0003_0000;
    m_d = 32'h0300_0000;
    lb_setup(10, m_a, 20, 40, 0, unused);
    lb_setup(11, m_b, 20, 8, 0, sig_b);
    lb_setup(12, m_c, 20, 6, 0, unused);
    lb_setup(13, m_d, 20, 40, 0, unused);

    // A start taken in the end cycle of a failing stop-on-fail job. The
    // first batch measures that job, the second sets STAGGER to its length.
    march_setup(0, 64);
    march_setup(1, 64);
    ict_setup(16);
    void'(march_faults(0, '1));
    march_clear_faults(1);
    clear_table();
    write_job(0, job(KIND_MARCH, 0, '1, 10, 0, 1'b1, 1'b0, 1'b1));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    job_times(0, st[0], en[0]);
    d0 = en[0] - st[0];
    check(d0 >= 3 && d0 <= 1023, $sformatf("failing March job of %0d cycles, no STAGGER reaches its end", d0));
    write_job(1, job(KIND_MARCH, 1, '1, 10));
    write_job(2, job(KIND_ICT, 0, 0, 10));
    set_limits(100, d0);
    run_batch();
    wait_batch(20_000);
    compare_model("start-at-fail");
    for (int j = 0; j < 3; j++) job_times(j, st[j], en[j]);
    check(st[1] == en[0], $sformatf("job 1 taken at batch cycle %0d, the stop-on-fail job ends at %0d",
                                    st[1], en[0]));
    expect_state(0, JS_FAILED, "start-at-fail");
    expect_state(1, JS_PASSED, "start-at-fail");
    expect_state(2, JS_SKIPPED, "start-at-fail");
    rd(sr(SR_STATUS), v);
    check(v[1:0] == BS_DONE && v[2], $sformatf("STATUS 0x%0h after the stop on fail", v));
    march_clear_faults(0);

    // Three timeouts in one cycle: two logic BIST jobs and a March job taken
    // 40 cycles apart. The stop packets go in job order.
    march_setup(2, 128);
    clear_table();
    write_job(0, job(KIND_LBIST, 0, m_a, 10, 300, 1'b0));
    write_job(1, job(KIND_MARCH, 2, '1, 10, 260));
    write_job(2, job(KIND_LBIST, 0, m_d, 10, 220, 1'b0));
    set_limits(100, 40);
    run_batch();
    wait_batch(20_000);
    compare_model("timeouts-one-cycle");
    for (int j = 0; j < 3; j++) begin
      job_times(j, st[j], en[j]);
      expect_state(j, JS_TIMED_OUT, "timeouts-one-cycle");
    end
    check(st[0] + 300 == st[1] + 260 && st[1] + 260 == st[2] + 220,
          $sformatf("timeouts in batch cycles %0d, %0d and %0d", st[0] + 300, st[1] + 260, st[2] + 220));
    rd(sr(SR_STATUS), v);
    b = v[15:8];
    sched_reads_of(0, b, kinds, at);
    begin
      longint stop0;
      stop0 = (kinds.size() == 2 && kinds[1] == 1) ? at[1] : -1;
      sched_reads_of(2, b, kinds, at);
      check(stop0 >= 0 && kinds.size() == 2 && kinds[1] == 1 && at[1] > stop0,
            "stop READ of job 0 ahead of the stop READ of job 2");
    end

    // A logic BIST start issued while the stop of another waits: job 0 times
    // out two cycles before job 1's start request is offered. Its timeout is
    // also its second timeout, so it must cover the stop time of two
    // endpoints, 1 + 85 + 48 cycles, for the job to end TIMED_OUT.
    clear_table();
    write_job(0, job(KIND_LBIST, 0, m_a, 10, 158, 1'b0));
    write_job(1, job(KIND_LBIST, 0, m_b, 10));
    set_limits(100, 160);
    run_batch();
    wait_batch(20_000);
    compare_model("start-while-stop-waits");
    job_times(0, st[0], en[0]);
    job_times(1, st[1], en[1]);
    check(st[1] - st[0] == 160, $sformatf("job 1 taken %0d cycles after job 0, STAGGER 160", st[1] - st[0]));
    expect_state(0, JS_TIMED_OUT, "start-while-stop-waits");
    expect_state(1, JS_PASSED, "start-while-stop-waits");
    rd(sr(SR_STATUS), v);
    b = v[15:8];
    sched_reads_of(0, b, kinds, at);
    begin
      longint stop0;
      stop0 = (kinds.size() == 2 && kinds[1] == 1) ? at[1] : -1;
      sched_reads_of(1, b, kinds, at);
      check(stop0 >= 0 && kinds.size() >= 1 && kinds[0] == 0 && at[0] < stop0,
            "start READ of job 1 ahead of the stop READ of job 0");
    end
    drain_answers();
    check_lb_answers(1, m_b, LB_DONE_PASS, LB_CARE, 1'b1, sig_b, "start-while-stop-waits");
    answers.delete();

    // The last answer in the cycle of the job's own timeout: the first batch
    // measures the job, the second gives it that timeout
    clear_table();
    write_job(0, job(KIND_LBIST, 0, m_c, 10, 0, 1'b0));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    job_times(0, st[0], en[0]);
    expect_state(0, JS_PASSED, "answer measure");
    d_end = en[0];
    write_job(0, job(KIND_LBIST, 0, m_c, 10, en[0] - st[0], 1'b0));
    run_batch();
    wait_batch(20_000);
    compare_model("answer-at-timeout");
    job_times(0, st[0], en[0]);
    check(en[0] - st[0] == tbl[0].timeout, $sformatf("job ends %0d cycles after its take, timeout %0d",
                                                     en[0] - st[0], tbl[0].timeout));
    expect_state(0, JS_PASSED, "answer-at-timeout");
    rd(sr(SR_STATUS), v);
    sched_reads_of(0, v[15:8], kinds, at);
    check(kinds.size() == 1 && kinds[0] == 0, "no stop READ for a job ended by its answer");

    // The last answer in the cycle of an ABORT, placed by measuring. A try
    // whose job ends by its answer gives the answer's distance from RUN.
    write_job(0, job(KIND_LBIST, 0, m_c, 10, 0, 1'b0));
    begin
      bit     met;
      longint off;
      met = 1'b0;
      off = 1 + longint'(d_end);
      for (int attempt = 0; attempt < 4 && !met; attempt++) begin
        longint seen;
        longint r;
        longint last;
        logic   err;
        run_batch();
        r = last_run();
        ctrl_at(r + off, 32'h2, seen, err);
        wait_batch(20_000);
        compare_model($sformatf("answer-at-abort try %0d", attempt));
        rd(sr(SR_STATUS), v);
        b    = v[15:8];
        last = last_answer(0, b, m_c);
        job_state(0, v);
        $display("INFO sched-top-%s.%0d: ABORT %0d cycles before the last answer", test_name, seed,
                 last - seen);
        if (seen == last) begin
          met = 1'b1;
          check_eq(v[3:0], JS_PASSED, "job ended by its answer in the ABORT cycle");
          rd(sr(SR_STATUS), v);
          check_eq(v[1:0], BS_ABORTED, "batch state after the ABORT");
          sched_reads_of(0, b, kinds, at);
          check(kinds.size() == 1, "no stop READ for a job ended by its answer in the ABORT cycle");
        end else if (v[3:0] == 4'(JS_PASSED) && last >= 0) off = last - r;
      end
      check(met, "no ABORT met the last answer");
    end

    // RELEASE in the answer cycle of the late last answer of a lost job.
    // The ring is opened a measured distance before the RELEASE.
    begin
      bit     met;
      longint lead;
      met  = 1'b0;
      lead = 60;
      for (int attempt = 0; attempt < 4 && !met; attempt++) begin
        longint seen;
        longint target;
        longint opened;
        longint last;
        logic   err;
        @(negedge clk);
        ring_gate[NUM_EPS-1] = 1'b1;
        write_job(0, job(KIND_LBIST, 0, m_c, 40, 60, 1'b0));
        run_batch();
        wait_batch(20_000);
        expect_state(0, JS_LOST, "release-at-answer");
        rd(sr(SR_STATUS), v);
        b      = v[15:8];
        target       = longint'(cycle) + lead + 40;
        opened       = target - lead;
        ring_open_at = opened;
        fork
          begin
            while (longint'(cycle) < ring_open_at) @(negedge clk);
            ring_gate[NUM_EPS-1] = 1'b0;
          end
        join_none
        ctrl_at(target, 32'h4, seen, err);
        wait_cycles(400);
        compare_model($sformatf("release-at-answer try %0d", attempt));
        last = last_answer(0, b, m_c);
        $display("INFO sched-top-%s.%0d: RELEASE %0d cycles before the late answer", test_name, seed,
                 last - seen);
        if (seen == last) begin
          met = 1'b1;
          rd(sr(SR_LOAD), v);
          check_eq(v, 0, "LOAD after RELEASE in the cycle of the late answer");
          rd(sr(SR_STATUS), v);
          check(!v[4], $sformatf("STATUS 0x%0h: charge held after RELEASE and the late answer", v));
          expect_state(0, JS_LOST, "release-at-answer");
          rd(sr(SR_COUNT_B), v);
          check_eq(v[12:8], 1, "COUNT_B lost count");
        end
        if (last >= 0) lead = last - opened;
      end
      check(met, "no RELEASE met the late answer");
    end
  endtask

  // A lost logic BIST job's charge released by RELEASE while the next batch
  // runs. Job 0 needs the lost job's endpoints and fits beside the March
  // job only once that ends; STAGGER is at its largest.
  task automatic t_release_next();
    logic [31:0] v;
    logic [31:0] st [4];
    logic [31:0] en [4];
    logic [31:0] m_lost;
    logic [31:0] unused;
    set_cores(40);
    m_lost = 32'h0000_0F00;
    lb_setup(9, m_lost, 40, 40, 0, unused);
    march_setup(0, 128);
    ict_setup(64);

    // Batch 1: job 1 is lost, its stop answers held on the ring
    @(negedge clk);
    ring_gate[NUM_EPS-1] = 1'b1;
    clear_table();
    write_job(1, job(KIND_LBIST, 0, m_lost, 40, 120));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    compare_model("lost");
    expect_state(1, JS_LOST, "lost");

    // Batch 2
    write_job(0, job(KIND_LBIST, 0, m_lost, 60, 0, 1'b0));
    write_job(2, job(KIND_MARCH, 0, '1, 50));
    write_job(3, job(KIND_ICT, 0, 0, 10));
    set_limits(100, 1023);
    run_batch();
    wait_cycles(300);
    rd(sr(SR_STATES_LO), v);
    check_eq(v[15:0], {4'(JS_PENDING), 4'(JS_RUNNING), 4'(JS_LOST), 4'(JS_PENDING)},
             "STATES_LO before RELEASE");
    rd(sr(SR_LOAD), v);
    check_eq(v, 90, "LOAD with the held charge");
    wr(sr(SR_CTRL), 32'h4);
    rd(sr(SR_LOAD), v);
    check_eq(v, 50, "LOAD after RELEASE");
    job_state(1, v);
    check(v[3:0] == 4'(JS_LOST) && !v[4], $sformatf("job 1 JOB_STATE 0x%0h after RELEASE", v));
    rd(sr(SR_STATES_LO), v);
    check_eq(v[3:0], JS_PENDING, "job 0 still waits beside the March job");
    @(negedge clk);
    ring_gate[NUM_EPS-1] = 1'b0;
    wait_batch(50_000);
    compare_model("release-next");
    for (int j = 0; j < 4; j++) job_times(j, st[j], en[j]);
    expect_state(0, JS_PASSED, "release-next");
    expect_state(1, JS_LOST, "release-next");
    expect_state(2, JS_PASSED, "release-next");
    expect_state(3, JS_PASSED, "release-next");
    check(st[3] - st[2] == 1023, $sformatf("job 3 taken %0d cycles after job 2, STAGGER 1,023", st[3] - st[2]));
    check(st[0] > en[2] && st[0] - st[3] >= 1023,
          $sformatf("job 0 taken at batch cycle %0d, job 2 ends at %0d, job 3 taken at %0d", st[0],
                    en[2], st[3]));
    rd(sr(SR_LOAD), v);
    check_eq(v, 0, "LOAD after the batch");
  endtask

  // ===========================================================================
  // Stopped logic BIST jobs and the second timeout
  // ===========================================================================
  localparam logic [7:0]  SR_STOP_TIMEOUT    = 8'h50;
  localparam int unsigned STOP_TIMEOUT_RESET = 4096;

  // A logic BIST job with timeout zero whose endpoint 0 never answers,
  // stopped by ABORT: it is lost STOP_TIMEOUT cycles after its stop reaches
  // the root, and the batch ends. The reference model has no STOP_TIMEOUT,
  // so the case checks the specification's numbers directly.
  task automatic t_no_hang();
    logic [31:0] v;
    logic [31:0] st;
    logic [31:0] en;
    logic [31:0] mask;
    logic [31:0] unused;
    longint      r;
    longint      a;
    set_cores(20);
    mask = 32'h0000_000F;
    lb_setup(12, mask, 20, 200, 0, unused);
    rd(sr(SR_STOP_TIMEOUT), v);
    check_eq(v, STOP_TIMEOUT_RESET, "STOP_TIMEOUT after reset");
    wr(sr(SR_STOP_TIMEOUT), 0, 1'b1);
    rd(sr(SR_STOP_TIMEOUT), v);
    check_eq(v, STOP_TIMEOUT_RESET, "STOP_TIMEOUT after a write of zero");

    @(negedge clk);
    ring_gate[0] = 1'b1;
    clear_table();
    write_job(0, job(KIND_LBIST, 0, mask, 30, 0, 1'b0));
    set_limits(100, 0);
    run_batch();
    wait_cycles(300);
    rd(sr(SR_STATES_LO), v);
    check_eq(v[3:0], JS_RUNNING, "job 0 state before the ABORT");
    wr(sr(SR_CTRL), 32'h2);
    wait_batch(STOP_TIMEOUT_RESET + 4000);
    r = last_run();
    a = (stop_takes.size() != 0) ? stop_takes[stop_takes.size() - 1] : -1;
    check(a > r, "stop CONFIG request taken by the root after the ABORT");
    job_times(0, st, en);
    expect_state(0, JS_LOST, "no-hang");
    check_eq(en, 32'(a - r - 1) + STOP_TIMEOUT_RESET, "JOB_END: the stop's take plus STOP_TIMEOUT");
    rd(sr(SR_STATUS), v);
    check(v[1:0] == BS_ABORTED && v[4], $sformatf("STATUS 0x%0h after the lost job", v));
    rd(sr(SR_LOAD), v);
    check_eq(v, 30, "LOAD held by the lost job");

    // The silent endpoint speaks: its late answer releases the charge
    @(negedge clk);
    ring_gate[0] = 1'b0;
    wait_cycles(500);
    rd(sr(SR_LOAD), v);
    check_eq(v, 0, "LOAD after the late answer");
    rd(sr(SR_STATUS), v);
    check(!v[4], $sformatf("STATUS 0x%0h after the late answer", v));
    expect_state(0, JS_LOST, "no-hang late answer");
  endtask

  // A logic BIST job on every endpoint stopped by a timeout of exactly the
  // specified stop time, C + 85 + 24N cycles, ends TIMED_OUT
  localparam int unsigned STOP_DEAD = 20;

  task automatic t_stop_time();
    logic [31:0] v;
    logic [31:0] unused;
    int unsigned t_min;
    longint      a;
    longint      last;
    t_min = (2 * STOP_DEAD + 1) + 85 + 24 * NUM_EPS;
    set_cores(16);
    lb_setup(13, '1, 16, 60, STOP_DEAD, unused);
    clear_table();
    write_job(0, job(KIND_LBIST, 0, '1, 10, t_min, 1'b0));
    set_limits(100, 0);
    run_batch();
    wait_batch(20_000);
    compare_model("stop-time");
    expect_state(0, JS_TIMED_OUT, "stop-time");
    rd(sr(SR_STATUS), v);
    a    = (stop_takes.size() != 0) ? stop_takes[stop_takes.size() - 1] : -1;
    last = last_answer(0, v[15:8], '1);
    check(a > last_run() && last > a, "stop take and last answer seen at the ports");
    check(last - a <= longint'(t_min), $sformatf("stop time %0d cycles, specified at most %0d",
                                                last - a, t_min));
    $display("INFO sched-top-%s.%0d: stop time %0d of %0d cycles", test_name, seed, last - a, t_min);
  endtask

  // ===========================================================================
  // Concurrency target
  // ===========================================================================
  localparam int unsigned SCH_PICK_DELAY_T = 2;

  // Batch length bound from the model: jobs taken in table order whenever
  // they fit, with the observed durations, the pick delay and the spacing
  function automatic longint unsigned model_schedule(input longint unsigned dur [SCHED_JOBS],
                                                     input int unsigned n,
                                                     input int unsigned budget);
    longint unsigned start [SCHED_JOBS];
    longint unsigned finish [SCHED_JOBS];
    bit              started [SCHED_JOBS];
    longint unsigned t;
    longint unsigned last_take;
    bit              any_take;
    int unsigned     done_jobs;
    longint unsigned worst;
    t         = 0;
    any_take  = 1'b0;
    last_take = 0;
    done_jobs = 0;
    foreach (started[j]) started[j] = 1'b0;
    while (done_jobs < n) begin
      int unsigned load = 0;
      for (int j = 0; j < int'(n); j++) if (started[j] && finish[j] > t) load += tbl[j].weight;
      for (int j = 0; j < int'(n); j++) begin
        if (started[j] || load + tbl[j].weight > budget) continue;
        if (any_take && t < last_take + 3) continue;
        start[j]   = t + SCH_PICK_DELAY_T;
        finish[j]  = start[j] + dur[j];
        started[j] = 1'b1;
        any_take   = 1'b1;
        last_take  = start[j];
        done_jobs++;
        break;
      end
      t++;
    end
    worst = 0;
    for (int j = 0; j < int'(n); j++) if (finish[j] > worst) worst = finish[j];
    return worst;
  endfunction

  task automatic t_perf();
    logic [31:0]     v;
    logic [31:0]     start_bc;
    logic [31:0]     end_bc;
    longint unsigned dur [SCHED_JOBS];
    longint unsigned longest;
    longint unsigned bound;
    int unsigned     total;
    kd_scan_ref_pkg::word_q_t p;
    watchdog_limit = 2_000_000;
    set_cores(1000);
    for (int pass = 0; pass < 2; pass++) begin
      p = lb_pairs(64, 1000, 32'hACE1_0000 + pass, 100, '0);
      void'(lb_prepare('1, p));
      asm_start();
      p_send_config(0, p);
      void'(a_halt(HALT_GOOD));
      set_group(0, '1);
      run_program(40_000, v);
      for (int c = 0; c < NUM_MBIST; c++) march_setup(c, 128);
      ict_setup(512);
      clear_table();
      for (int c = 0; c < NUM_MBIST; c++) write_job(c, job(KIND_MARCH, c, '1, 100));
      write_job(4, job(KIND_ICT, 0, 0, 150));
      write_job(5, job(KIND_LBIST, 0, '1, 400));
      total = 4 * 100 + 150 + 400;
      set_limits(pass == 0 ? (total + 1) / 2 : total, 0);
      run_batch();
      wait_batch(1_500_000);
      compare_model($sformatf("perf budget %0d", batch_budget));
      longest = 0;
      for (int j = 0; j < 6; j++) begin
        expect_state(j, JS_PASSED, "perf");
        wr(sr(SR_JOB_SEL), j);
        rd(sr(SR_JOB_START), start_bc);
        rd(sr(SR_JOB_END), end_bc);
        dur[j] = longint'(end_bc - start_bc);
        if (dur[j] > longest) longest = dur[j];
      end
      rd(sr(SR_CYCLE), v);
      bound = (pass == 0) ? model_schedule(dur, 6, batch_budget) : longest;
      bound += JOB_SLACK * 6;
      $display("PERF_SCHED budget %0d of %0d: batch %0d cycles, bound %0d, durations March %0d %0d %0d %0d, ICT %0d, LBIST %0d",
               batch_budget, total, v, bound, dur[0], dur[1], dur[2], dur[3], dur[4], dur[5]);
      check(longint'(v) <= bound, $sformatf("batch of %0d cycles exceeds the bound %0d", v, bound));
      drain_answers();
      answers.delete();
      set_cores(1000);
    end
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  initial begin
    int unsigned batches;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "mixed_proc";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 4;
    void'($urandom(seed));
    $display("INFO sched-top-%s.%0d: start", test_name, seed);
    boot();
    case (test_name)
      "mixed_proc":   t_mixed_proc();
      "config_fetch": t_config_fetch();
      "timeout":      t_timeout();
      "refuse_busy":  t_refuse_busy();
      "own_block":    t_own_block();
      "abort":        t_abort();
      "lock":         t_lock();
      "reset_func":   t_reset(0);
      "reset_por":    t_reset(1);
      "reset_tap":    t_reset(2);
      "mem_sel":      t_mem_sel();
      "lost":         t_lost();
      "failures":     t_failures();
      "schedule":     t_schedule(batches);
      "perf":         t_perf();
      "meet":         t_meet();
      "release_next": t_release_next();
      "no_hang":      t_no_hang();
      "stop_time":    t_stop_time();
      default: begin
        check(1'b0, $sformatf("unknown test %s", test_name));
      end
    endcase
    wait_cycles(20);
    finish_test();
  end
