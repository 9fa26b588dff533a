// =============================================================================
// kd_scan_tests.svh : scan data path tests, one per +test
// =============================================================================

  localparam int unsigned SYNC_PC     = 0;
  localparam int unsigned MAIN_PC     = 2;
  localparam logic [15:0] SYNC_HALT   = 16'h005C;
  localparam logic [15:0] MAIN_HALT   = 16'h00A1;
  localparam int unsigned SYNC_WAIT   = 200_000;
  localparam logic [1:0]  AXI_SLVERR  = 2'b10;
  localparam int unsigned DRAIN_PIN   = 1;

  // ===========================================================================
  // Boot
  // ===========================================================================
  task automatic boot();
    logic [31:0] v;
    int unsigned polls = 0;
    #0.3;
    por_n        = 1'b0;
    rst_n        = 1'b0;
    net_rst_hold = 1'b0;
    wait_cycles(2);
    net_rst_follow = 1'b1;
    wait_cycles(8);
    por_n = 1'b1;
    rst_n = 1'b1;
    fork
      begin
        wait (func_rst_n === 1'b1);
      end
      begin
        wait_cycles(200_000);
        fail("o_func_rst_n never rose after power-on");
        finish_test();
      end
    join_any
    disable fork;
    $display("INFO %s: o_func_rst_n high at cycle %0d", test_name, cycle);
    wait_cycles(4);
    do begin
      apb_rd(ra(BLOCK_GLOBAL, GLB_LOCK), v);
      if (v[LOCK_EFFECTIVE_BIT]) wait_cycles(50);
      polls++;
      if (polls > 200) begin
        fail($sformatf("quadrant never unlocks with a blank lifecycle: LOCK 0x%0h", v));
        finish_test();
      end
    end while (v[LOCK_EFFECTIVE_BIT]);
    check(lock === 1'b0, "o_lock low after an unlocked lifecycle read");
  endtask

  // ===========================================================================
  // Reference objects and core setup
  // ===========================================================================
  logic [NUM_EPS-1:0] group_regs [NUM_GROUPS];

  task automatic setup_cores(input int unsigned lens [NUM_EPS]);
    for (int e = 0; e < NUM_EPS; e++) begin
      if (refs[e] == null) refs[e] = new(e);
      if (good[e] == null) good[e] = new(e);
      good[e].planning = 1'b1;
      refs[e].set_core(lens[e]);
      good[e].set_core(lens[e]);
    end
    @(negedge clk);
    core_setup = 1'b1;
    @(negedge clk);
    core_setup = 1'b0;
  endtask

  function automatic void add_defects(input int unsigned e, input int unsigned count);
    defect_t d;
    for (int unsigned i = 0; i < count; i++) begin
      d.pos   = $urandom % refs[e].core_len;
      d.chain = $urandom % refs[e].chains_planned;
      d.value = $urandom % 2;
      refs[e].defects.push_back(d);
    end
  endfunction

  task automatic setup_cores_defects();
    @(negedge clk);
    core_setup = 1'b1;
    @(negedge clk);
    core_setup = 1'b0;
  endtask

  task automatic core_compare();
    @(negedge clk);
    core_check = 1'b1;
    @(negedge clk);
    core_check = 1'b0;
    @(negedge clk);
  endtask

  // ===========================================================================
  // Program and packet building
  // ===========================================================================
  scan_op                ops [$];
  logic [AXI_ADDR_W-1:0] mem_next;
  word_t                 tag_next;

  function automatic pkt_spec_t mkspec(input dest_mode_e dm, input int unsigned id,
                                       input pkt_type_sel_e ps, input bit s = 0,
                                       input bit e = 0, input bit m = 0, input bit cap = 0);
    pkt_spec_t sp;
    sp           = '0;
    sp.dest_mode = dm;
    sp.dest_id   = 5'(id);
    sp.ptype_sel = ps;
    sp.kind_s    = s;
    sp.kind_e    = e;
    sp.kind_m    = m;
    sp.capture   = cap;
    return sp;
  endfunction

  function automatic logic [NUM_EPS-1:0] dest_mask(input dest_mode_e dm, input int unsigned id);
    case (dm)
      DEST_UNICAST:   return NUM_EPS'(1) << id;
      DEST_GROUP:     return group_regs[id % NUM_GROUPS];
      DEST_BROADCAST: return '1;
      default:        return '0;
    endcase
  endfunction

  task automatic p_begin();
    logic [31:0] v;
    asm_start();
    // Sync stub used between runs
    void'(a_nsync(6, 7));
    void'(a_halt(SYNC_HALT));
    org(MAIN_PC);
    void'(a_fsel(0));
    ops.delete();
    apb_rd(ra(BLOCK_PROC, PROC_SYNC_TAG), v);
    tag_next = v + 1;
    mem_next = {8'h10, 32'h0}
               + AXI_ADDR_W'(($urandom % 64) * 16);
  endtask

  function automatic void apply_good(input scan_op op);
    for (int e = 0; e < NUM_EPS; e++) begin
      case (op.kind)
        SOP_CONFIG:  good[e].do_config(op.mask, op.payload);
        SOP_SHIFT:   good[e].do_shift(op.mask, op.s, op.e, op.m, op.cap, op.length, op.payload,
                                      op.flags);
        SOP_CAPTURE: good[e].do_capture(op.mask);
        default:     if (op.waits) good[e].do_read(op.mask, op.tag, 1'b1);
      endcase
    end
  endfunction

  // Payload into memory at a random word offset, then ENQ
  function automatic void emit_fetch(input scan_op op, input pkt_spec_t sp);
    logic [AXI_ADDR_W-1:0] a;
    a       = mem_next + AXI_ADDR_W'(4 * ($urandom % 4));
    op.addr = a;
    for (int unsigned i = 0; i < op.payload.size(); i++) begin
      u_axi.write_word(a + AXI_ADDR_W'(4 * i), op.payload[i]);
    end
    mem_next = ((a + AXI_ADDR_W'(4 * op.payload.size()) + 15) & ~AXI_ADDR_W'(15))
               + AXI_ADDR_W'(16 * ($urandom % 3));
    void'(a_li32(1, a[31:0]));
    void'(a_ldi(2, {8'h00, a[39:32]}));
    void'(a_li32(3, op.length));
    void'(a_enq(1, 2, 3, sp));
  endfunction

  function automatic void emit_send(input scan_op op, input pkt_spec_t sp);
    void'(a_li32(1, op.length));
    void'(a_send(1, sp));
    foreach (op.payload[i]) void'(a_word(op.payload[i]));
  endfunction

  function automatic word_q_t pair(input word_t index, input word_t data);
    word_q_t q;
    q.push_back(index);
    q.push_back(data);
    return q;
  endfunction

  function automatic void p_config(input dest_mode_e dm, input int unsigned id,
                                   input word_t pairs [$], input bit fetched = 0);
    scan_op    op = new();
    pkt_spec_t sp = mkspec(dm, id, PSEL_CONFIG);
    op.kind    = SOP_CONFIG;
    op.mask    = dest_mask(dm, id);
    op.payload = pairs;
    op.length  = pairs.size();
    op.fetched = fetched;
    if (fetched) emit_fetch(op, sp);
    else emit_send(op, sp);
    ops.push_back(op);
    apply_good(op);
  endfunction

  function automatic void p_config_ep(input dest_mode_e dm, input int unsigned id,
                                      input int unsigned chains, input int unsigned len,
                                      input bit loc, input int unsigned gap,
                                      input int unsigned dead, input bit clear,
                                      input bit fetched = 0);
    word_t pairs [$];
    pairs.push_back(32'(EP_REG_CHAINS));
    pairs.push_back(32'(chains));
    pairs.push_back(32'(EP_REG_LENGTH));
    pairs.push_back(32'(len));
    pairs.push_back(32'(EP_REG_CAPMODE));
    pairs.push_back({16'h0, 8'(gap), 7'h0, loc});
    pairs.push_back(32'(EP_REG_DEAD));
    pairs.push_back(32'(dead));
    if (clear) begin
      pairs.push_back(32'(EP_REG_CTRL));
      pairs.push_back(32'h3);
    end
    p_config(dm, id, pairs, fetched);
  endfunction

  // A SHIFT whose expected values are the defect-free response of the lowest
  // addressed endpoint, or of endpoint rep_ep; length_delta makes a
  // deliberate format error, and s_force sets stimulus bits in every slice.
  // Without emit the op is planned but no program words are written.
  function automatic void p_shift(input dest_mode_e dm, input int unsigned id, input bit s,
                                  input bit e, input bit m, input bit cap,
                                  input int unsigned mask_pct, input int length_delta = 0,
                                  input bit fetched = 1, input int rep_ep = -1,
                                  input slice_t s_force = '0, input bit emit = 1'b1);
    scan_op      op = new();
    pkt_spec_t   sp = mkspec(dm, id, PSEL_SHIFT, s, e, m, cap);
    int unsigned rep;
    int unsigned chains;
    int unsigned len;
    int unsigned nw;
    slice_t      sl_s [];
    slice_t      sl_e [];
    slice_t      sl_m [];
    word_t       ws [];
    word_t       we [];
    word_t       wm [];
    slice_t      cm;
    word_t       pl [$];
    op.kind = SOP_SHIFT;
    op.mask = dest_mask(dm, id);
    op.s    = s;
    op.e    = e;
    op.m    = m;
    op.cap  = cap;
    rep     = 0;
    for (int i = NUM_EPS - 1; i >= 0; i--) if (op.mask[i]) rep = i;
    if (rep_ep >= 0) rep = rep_ep;
    chains = good[rep].chains;
    len    = good[rep].len;
    cm     = chain_mask(chains);
    sl_s   = new[len];
    sl_e   = new[len];
    sl_m   = new[len];
    for (int unsigned k = 0; k < len; k++) begin
      sl_s[k] = ({$urandom, $urandom} | s_force) & cm;
      sl_e[k] = good[rep].st[k] & cm;
      sl_m[k] = '0;
      for (int c = 0; c < MAX_CHAINS; c++) sl_m[k][c] = ($urandom % 100) < mask_pct;
      sl_m[k] &= cm;
    end
    pack_kind(sl_s, chains, len, ws);
    pack_kind(sl_e, chains, len, we);
    pack_kind(sl_m, chains, len, wm);
    nw = kind_words(chains, len);
    interleave(s, e, m, ws, we, wm, nw, pl);
    if (length_delta < 0) begin
      repeat (-length_delta) if (pl.size() > 0) void'(pl.pop_back());
    end else begin
      repeat (length_delta) pl.push_back($urandom);
    end
    op.payload = pl;
    op.length  = op.payload.size();
    op.fetched = fetched;
    if (emit && fetched) emit_fetch(op, sp);
    else if (emit) emit_send(op, sp);
    ops.push_back(op);
    apply_good(op);
  endfunction

  function automatic void p_capture(input dest_mode_e dm, input int unsigned id,
                                    input bit fetched = 0);
    scan_op    op = new();
    pkt_spec_t sp = mkspec(dm, id, PSEL_CAPTURE);
    op.kind    = SOP_CAPTURE;
    op.mask    = dest_mask(dm, id);
    op.length  = 0;
    op.fetched = fetched;
    if (fetched) emit_fetch(op, sp);
    else emit_send(op, sp);
    ops.push_back(op);
    apply_good(op);
  endfunction

  function automatic void p_nsync(input logic [NUM_EPS-1:0] mask);
    scan_op op = new();
    op.kind   = SOP_READ;
    op.mask   = mask;
    op.length = 1;
    op.tag    = tag_next;
    op.waits  = 1'b1;
    op.payload.push_back({16'h0, tag_next[15:0]});
    tag_next++;
    void'(a_li32(4, mask));
    void'(a_li32(5, SYNC_WAIT));
    void'(a_nsync(4, 5));
    ops.push_back(op);
    apply_good(op);
  endfunction

  // ===========================================================================
  // Running programs
  // ===========================================================================
  task automatic load_program();
    apb_wr(ra(BLOCK_PROC, PROC_PROG_ADDR), 32'h0);
    for (int unsigned a = 0; a < size; a++) apb_wr(ra(BLOCK_PROC, PROC_PROG_DATA), image[a]);
  endtask

  task automatic start_at(input int unsigned pc);
    apb_wr(ra(BLOCK_PROC, PROC_CTRL), (32'(pc) << CTRL_PC_LSB) | 32'h1);
  endtask

  // Answers read out of the response FIFO during a run, compared first
  word_t rsp_buf [$];

  // The response FIFO holds 42 answers, fewer than some programs ask for.
  // Such a program raises the drain sync output and waits for the bench's
  // answer on the sync input, and the bench moves the stored answers into
  // rsp_buf meanwhile.
  function automatic void p_drain();
    void'(a_li32(7, SYNC_WAIT));
    void'(a_synco(4'(1) << DRAIN_PIN, 4'(1) << DRAIN_PIN));
    void'(a_syncw(DRAIN_PIN, 1'b1, 7));
    void'(a_synco(4'(1) << DRAIN_PIN, 4'h0));
    void'(a_syncw(DRAIN_PIN, 1'b0, 7));
  endfunction

  task automatic wait_stop(output logic [31:0] status);
    logic [31:0] level;
    logic [31:0] w;
    do begin
      wait_cycles(64);
      if (sync_out[DRAIN_PIN] && !sync_in[DRAIN_PIN]) begin
        apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), level);
        repeat (level[9:0]) begin
          apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
          rsp_buf.push_back(w);
        end
        @(negedge clk);
        sync_in[DRAIN_PIN] = 1'b1;
      end else if (!sync_out[DRAIN_PIN] && sync_in[DRAIN_PIN]) begin
        @(negedge clk);
        sync_in[DRAIN_PIN] = 1'b0;
      end
      apb_rd(ra(BLOCK_PROC, PROC_STATUS), status);
    end while (status[2:0] == PROC_RUNNING);
  endtask

  task automatic run_main(output logic [31:0] status);
    load_program();
    mon_clear();
    start_at(MAIN_PC);
    wait_stop(status);
  endtask

  // No flit on any link and no shift or capture for a while
  task automatic wait_quiet();
    longint unsigned start = cycle;
    while (cycle - last_act < 200) begin
      wait_cycles(50);
      if (cycle - start > 500_000) begin
        fail("network never goes quiet");
        finish_test();
      end
    end
  endtask

  // Ends a main program: waits for pattern fetch idle, so a read error
  // still finds the processor running, then halts
  function automatic void p_end();
    void'(a_li32(1, 32'h8));
    void'(a_li32(2, 32'h8));
    void'(a_li32(3, 32'd2_000_000));
    void'(a_rwait({BLOCK_FETCH, FETCH_STATUS}, 1, 2, 3));
    void'(a_halt(MAIN_HALT));
  endfunction

  task automatic expect_halt(input logic [31:0] status, input logic [15:0] code);
    check_eq(status[2:0], PROC_HALTED, "processor state after the run");
    check_eq(status[31:16], code, "halt code");
  endtask

  // ===========================================================================
  // Reference application and end-of-run checks
  // ===========================================================================
  // Ops before n_ok take effect; op abort_idx (or none, -1) is cut by an abort
  function automatic void apply_ops(input int n_ok, input int abort_idx, input int first = 0);
    for (int i = first; i < ops.size(); i++) begin
      for (int e = 0; e < NUM_EPS; e++) begin
        if (i < n_ok) begin
          case (ops[i].kind)
            SOP_CONFIG:  refs[e].do_config(ops[i].mask, ops[i].payload);
            SOP_SHIFT:   refs[e].do_shift(ops[i].mask, ops[i].s, ops[i].e, ops[i].m, ops[i].cap,
                                          ops[i].length, ops[i].payload, ops[i].flags);
            SOP_CAPTURE: refs[e].do_capture(ops[i].mask);
            default:     refs[e].do_read(ops[i].mask, ops[i].tag, ops[i].waits);
          endcase
        end else if (i == abort_idx) begin
          refs[e].do_abort(ops[i].mask);
        end
      end
    end
  endfunction

  // Every root link carried exactly the packets addressed to its router
  function automatic void check_links(input int n_sent, input int abort_idx, input int first = 0);
    int unsigned j;
    int unsigned w;
    for (int r = 0; r < NUM_ROUTERS; r++) begin
      j = 0;
      w = 0;
      for (int i = first; i < ops.size() && i <= n_sent; i++) begin
        if (i == n_sent && i != abort_idx) break;
        if (ops[i].mask[8*r +: 8] == 0) continue;
        if (j >= link_pkts[r].size()) begin
          check(1'b0, $sformatf("link %0d: packet for op %0d never sent", r, i));
          return;
        end
        check_eq(link_pkts[r][j].hdr, ops[i].header(),
                 $sformatf("link %0d op %0d header flit", r, i));
        check_eq(link_pkts[r][j].mask, ops[i].mask, $sformatf("link %0d op %0d mask flit", r, i));
        if (i == abort_idx) begin
          check(link_pkts[r][j].aborted, $sformatf("link %0d op %0d ends with abort", r, i));
          check(link_pkts[r][j].payload <= ops[i].length,
                $sformatf("link %0d op %0d aborted after %0d words", r, i,
                          link_pkts[r][j].payload));
        end else begin
          check(!link_pkts[r][j].aborted && link_pkts[r][j].last_ok,
                $sformatf("link %0d op %0d ends with last, no abort", r, i));
          check_eq(link_pkts[r][j].payload, ops[i].length,
                   $sformatf("link %0d op %0d payload words", r, i));
        end
        for (int unsigned k = 0; k < link_pkts[r][j].payload && k < ops[i].payload.size(); k++)
        begin
          if (link_words[r][w + k] !== ops[i].payload[k]) begin
            check(1'b0, $sformatf("link %0d op %0d payload word %0d: 0x%08h, expected 0x%08h",
                                  r, i, k, link_words[r][w + k], ops[i].payload[k]));
            break;
          end
        end
        w += link_pkts[r][j].payload;
        j++;
      end
      check_eq(link_pkts[r].size(), j, $sformatf("link %0d packet count", r));
    end
  endfunction

  // Drains the response FIFO and compares every answer with the reference
  function automatic void check_answer(input word_t words [$], inout int unsigned packets);
    resp_hdr_t   h;
    resp_t       exp_r;
    int unsigned ep;
    h = resp_hdr_t'(words[0]);
    check(h.ptype == PKT_RESP && h.length == RESP_WORDS,
          $sformatf("response header 0x%08h", words[0]));
    ep = h.ep_id;
    packets++;
    if (refs[ep].answers.size() == 0) begin
      check(1'b0, $sformatf("unexpected answer from endpoint %0d", ep));
      return;
    end
    exp_r = refs[ep].answers[0];
    refs[ep].answers.delete(0);
    for (int i = 0; i < RESP_WORDS; i++) begin
      check_eq(words[i + 1], exp_r[i], $sformatf("endpoint %0d answer %s", ep, resp_name(i)));
    end
  endfunction

  task automatic drain_responses(output int unsigned packets);
    logic [31:0] level;
    logic [31:0] w;
    resp_hdr_t   h;
    resp_t       exp_r;
    int unsigned ep;
    word_t       words [$];
    packets = 0;
    while (rsp_buf.size() >= RESP_WORDS + 1) begin
      words = rsp_buf[0:RESP_WORDS];
      repeat (RESP_WORDS + 1) void'(rsp_buf.pop_front());
      check_answer(words, packets);
    end
    check_eq(rsp_buf.size(), 0, "answer words read during the run");
    rsp_buf.delete();
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), level);
    check(level[9:0] % (RESP_WORDS + 1) == 0,
          $sformatf("RSP_LEVEL %0d is not whole packets", level[9:0]));
    while (level[9:0] != 0) begin
      apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
      h = resp_hdr_t'(w);
      check(h.ptype == PKT_RESP && h.length == RESP_WORDS,
            $sformatf("response header 0x%08h", w));
      ep = h.ep_id;
      packets++;
      if (refs[ep].answers.size() == 0) begin
        check(1'b0, $sformatf("unexpected answer from endpoint %0d", ep));
        for (int i = 0; i < RESP_WORDS; i++) apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
      end else begin
        exp_r = refs[ep].answers[0];
        refs[ep].answers.delete(0);
        for (int i = 0; i < RESP_WORDS; i++) begin
          apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
          check_eq(w, exp_r[i], $sformatf("endpoint %0d answer %s", ep, resp_name(i)));
        end
      end
      apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), level);
    end
  endtask

  function automatic void expect_no_answers_left();
    for (int e = 0; e < NUM_EPS; e++) begin
      check(refs[e].answers.size() == 0,
            $sformatf("endpoint %0d: %0d expected answers missing", e, refs[e].answers.size()));
      refs[e].answers.delete();
    end
  endfunction

  // READ to a mask through the sync stub, then every answer and the flag
  task automatic sync_check(input logic [NUM_EPS-1:0] mask);
    logic [31:0] v;
    logic [31:0] status;
    logic [NUM_EPS-1:0] fails;
    int unsigned packets;
    apb_rd(ra(BLOCK_PROC, PROC_SYNC_TAG), v);
    fails = '0;
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].do_read(mask, v + 1);
      if (mask[e] && refs[e].any_fail()) fails[e] = 1'b1;
    end
    apb_wr(ra(BLOCK_PROC, PROC_GPR0 + 8'd24), mask);
    apb_wr(ra(BLOCK_PROC, PROC_GPR0 + 8'd28), SYNC_WAIT);
    apb_wr(ra(BLOCK_PROC, PROC_FLAGS), 32'h0);
    apb_wr(ra(BLOCK_PROC, PROC_FSEL), 32'h0);
    start_at(SYNC_PC);
    wait_stop(status);
    expect_halt(status, SYNC_HALT);
    apb_rd(ra(BLOCK_PROC, PROC_FLAGS), v);
    check_eq(v[0], fails != 0, $sformatf("NSYNC flag for mask 0x%08h", mask));
    apb_rd(ra(BLOCK_NET, NET_ANS_MATCH), v);
    check_eq(v & mask, mask, "ANS_MATCH after NSYNC");
    apb_rd(ra(BLOCK_NET, NET_ANS_FAIL), v);
    check_eq(v & mask, fails, "ANS_FAIL after NSYNC");
    drain_responses(packets);
    check_eq(packets, $countones(mask), "answers in the response FIFO");
    expect_no_answers_left();
  endtask

  task automatic sync_all();
    sync_check(32'h0000_FFFF);
    sync_check(32'hFFFF_0000);
  endtask

  // Full end-of-run check of a run in which every op took effect
  task automatic finish_run(input logic [31:0] status);
    int unsigned packets;
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    drain_responses(packets);
    expect_no_answers_left();
    sync_all();
    core_compare();
  endtask

  function automatic void axi_knobs(input int unsigned mean, input int unsigned spread,
                                    input int unsigned ar_pct, input int unsigned r_pct);
    u_axi.lat_mean    = mean;
    u_axi.lat_spread  = spread;
    u_axi.arready_pct = ar_pct;
    u_axi.rvalid_pct  = r_pct;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  localparam int unsigned ES [7] = '{1, 2, 31, 32, 33, 63, 64};
  localparam int unsigned LS [6] = '{1, 2, 31, 32, 33, 1000};

  // Every E and L value across the 32 endpoints, unicast, random masks,
  // defects, both capture modes, random link stalls
  task automatic t_matrix();
    int unsigned lens [NUM_EPS];
    int unsigned ch   [NUM_EPS];
    logic [31:0] status;
    for (int e = 0; e < NUM_EPS; e++) begin
      ch[e]   = ES[e % 7];
      lens[e] = LS[e % 6];
    end
    stall_pct = 5 + $urandom % 20;
    axi_knobs(60, 40, 70, 70);
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = ch[e];
      if ($urandom % 2) add_defects(e, 1 + $urandom % 3);
    end
    setup_cores_defects();
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    for (int e = 0; e < NUM_EPS; e++) begin
      p_config_ep(DEST_UNICAST, e, ch[e], lens[e], $urandom % 2, $urandom % 4, $urandom % 4, 0,
                  e % 3 == 0);
    end
    for (int e = 0; e < NUM_EPS; e++) p_shift(DEST_UNICAST, e, 1, $urandom % 2, 0, 1, 100);
    for (int e = 0; e < NUM_EPS; e++) p_shift(DEST_UNICAST, e, 1, 1, 1, 1, 40 + $urandom % 60);
    for (int e = 0; e < NUM_EPS; e++) p_shift(DEST_UNICAST, e, 0, 1, $urandom % 2, 0,
                                              40 + $urandom % 60);
    p_end();
    $display("INFO %s: %0d ops, %0d program words, stall %0d%%", test_name, ops.size(), size,
             stall_pct);
    run_main(status);
    finish_run(status);
  endtask

  // Unicast, group and broadcast delivery, fetched and inline, CAPTURE packets
  task automatic t_deliver();
    int unsigned lens [NUM_EPS];
    logic [31:0] status;
    logic [NUM_EPS-1:0] grp;
    int unsigned x;
    int unsigned y;
    for (int e = 0; e < NUM_EPS; e++) lens[e] = 33;
    stall_pct = $urandom % 20;
    axi_knobs(80, 60, 60, 80);
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = 33;
      if ($urandom % 3 == 0) add_defects(e, 1 + $urandom % 2);
    end
    setup_cores_defects();
    grp = {$urandom} | 32'h0000_0101;
    for (int g = 0; g < NUM_GROUPS; g++) group_regs[g] = '0;
    group_regs[5] = grp;
    group_regs[9] = ~grp;
    apb_wr(ra(BLOCK_NET, NET_GROUP0 + 8'd20), grp);
    apb_wr(ra(BLOCK_NET, NET_GROUP0 + 8'd36), ~grp);
    x = $urandom % NUM_EPS;
    y = $urandom % NUM_EPS;
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 33, 33, 0, 0, 1, 1);
    p_config_ep(DEST_GROUP, 9, 33, 33, 1, 2, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_GROUP, 5, 1, 1, 1, 1, 70);
    p_shift(DEST_GROUP, 9, 1, 1, 0, 1, 100, 0, 0);
    p_capture(DEST_UNICAST, x);
    p_shift(DEST_UNICAST, y, 1, 1, 1, 1, 80);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 90);
    p_capture(DEST_GROUP, 5);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 90);
    p_end();
    $display("INFO %s: group 0x%08h, x %0d, y %0d, stall %0d%%", test_name, grp, x, y,
             stall_pct);
    run_main(status);
    finish_run(status);
  endtask

  // Common setup of a broadcast test at one E and L
  task automatic bcast_setup(input int unsigned chains, input int unsigned len,
                             input int unsigned defect_eps);
    int unsigned lens [NUM_EPS];
    for (int e = 0; e < NUM_EPS; e++) lens[e] = len;
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = chains;
      if (($urandom % NUM_EPS) < defect_eps) add_defects(e, 1 + $urandom % 3);
    end
    setup_cores_defects();
  endtask

  // Read error in the middle of a packet (DR-15), then recovery
  task automatic t_axi_err();
    logic [31:0] status;
    logic [31:0] v;
    logic [31:0] completed0;
    logic [AXI_ADDR_W-1:0] bad;
    int abort_idx;
    int n_ok;
    int fetched_ok;
    int j;
    stall_pct = $urandom % 10;
    axi_knobs(200, 50, 60, 70);
    bcast_setup(64, 200, 8);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_ENABLE), 32'h4);
    apb_rd(ra(BLOCK_FETCH, FETCH_COMPLETED), completed0);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 200, 0, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    for (int p = 0; p < 5; p++) p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();
    bad = ops[4].addr + AXI_ADDR_W'(4 * (100 + $urandom % 1000));
    u_axi.arm_error(bad);
    $display("INFO %s: read error at 0x%010h (op 4 at 0x%010h)", test_name, bad, ops[4].addr);
    run_main(status);
    check_eq(status[2:0], PROC_ERROR, "processor stops with an error");
    check_eq(status[7:4], PERR_FETCH, "processor error code");
    check_eq(u_axi.errors_injected, 1, "read error injected once");
    wait_quiet();
    // Which packet the root cut
    abort_idx = -1;
    j         = 0;
    for (int i = 0; i < ops.size(); i++) begin
      if (j < link_pkts[0].size()) begin
        if (link_pkts[0][j].aborted) abort_idx = i;
        j++;
      end
    end
    n_ok = (abort_idx >= 0) ? abort_idx : link_pkts[0].size();
    $display("INFO %s: %0d packets complete, aborted op %0d", test_name, n_ok, abort_idx);
    check(n_ok <= 4, $sformatf("packets after the failing descriptor went out: %0d", n_ok));
    check(abort_idx < 0 || link_pkts[0].size() == abort_idx + 1, "no packet after the abort");
    check_links(n_ok, abort_idx);
    // Fetch status, error address, interrupt
    do begin
      apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v);
    end while (v[FST_DRAINING_BIT]);
    check_eq(v, 32'h8 | 32'h1 | (32'(AXI_SLVERR) << FST_RRESP_LSB), "FETCH_STATUS in halt");
    apb_rd(ra(BLOCK_FETCH, FETCH_ERR_ADDR_LO), v);
    check_eq(v, u_axi.injected_addr[31:0], "FETCH_ERR_ADDR_LO");
    apb_rd(ra(BLOCK_FETCH, FETCH_ERR_ADDR_HI), v);
    check_eq(v, 32'(u_axi.injected_addr[39:32]), "FETCH_ERR_ADDR_HI");
    fetched_ok = 0;
    for (int i = 0; i < n_ok; i++) if (ops[i].fetched) fetched_ok++;
    apb_rd(ra(BLOCK_FETCH, FETCH_COMPLETED), v);
    check_eq(v - completed0, fetched_ok, "FETCH_COMPLETED counts the packets before the abort");
    apb_rd(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), v);
    check(v[IRQ_FETCH_ERROR], $sformatf("IRQ_STATUS fetch error bit: 0x%0h", v));
    check(irq === 1'b1, "o_irq high with the fetch error enabled");
    // Endpoints: completed patterns logged, the cut one discarded
    apply_ops(n_ok, abort_idx);
    core_compare();
    // Clear and recover
    apb_wr(ra(BLOCK_FETCH, FETCH_CTRL), 32'h1);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), 32'hFFFF);
    wait_cycles(4);
    apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v);
    check_eq(v, 32'h8, "FETCH_STATUS after the clear");
    check(irq === 1'b0, "o_irq low after the clear");
    sync_all();
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 70);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 70);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // Fetch status after a format error: idle in halt, FORMAT_ERROR, RRESP 0
  localparam int unsigned FETCH_FORMAT_BIT = 6;

  // Waits out the drain, then checks the halt status, the error address
  // (the descriptor's, bits 1:0 zero) and the interrupt of a format error
  task automatic expect_format_error(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] v;
    int unsigned polls = 0;
    do begin
      apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v);
      if (++polls > 1000) begin
        fail("fetch never leaves the drain state");
        break;
      end
    end while (v[FST_DRAINING_BIT]);
    check_eq(v, (32'h1 << FST_IDLE_BIT) | (32'h1 << FETCH_FORMAT_BIT),
             "FETCH_STATUS in halt after the format error");
    apb_rd(ra(BLOCK_FETCH, FETCH_ERR_ADDR_LO), v);
    check_eq(v, {addr[31:2], 2'b00}, "FETCH_ERR_ADDR_LO holds the descriptor address");
    apb_rd(ra(BLOCK_FETCH, FETCH_ERR_ADDR_HI), v);
    check_eq(v, 32'(addr[39:32]), "FETCH_ERR_ADDR_HI holds the descriptor address");
    apb_rd(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), v);
    check(v[IRQ_FETCH_ERROR], $sformatf("IRQ_STATUS fetch error bit: 0x%0h", v));
    check(irq === 1'b1, "o_irq high with the fetch error enabled");
  endtask

  task automatic clear_fetch_error();
    logic [31:0] v;
    apb_wr(ra(BLOCK_FETCH, FETCH_CTRL), 32'h1);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), 32'hFFFF);
    wait_cycles(4);
    apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v);
    check_eq(v, 32'h1 << FST_IDLE_BIT, "FETCH_STATUS after the clear");
    check(irq === 1'b0, "o_irq low after the clear");
  endtask

  // A fetched packet with DEST_MASK stops the pattern with a format error,
  // first behind a packet in progress, then alone; never a silent discard
  task automatic t_fetch_dest_mask();
    logic [31:0] status;
    logic [31:0] v;
    logic [31:0] accepted0;
    logic [31:0] completed0;
    int          bad_idx;
    int          abort_idx;
    int          n_ok;
    int          fetched_ok;
    int          fetched_in;
    int          j;
    stall_pct = $urandom % 10;
    axi_knobs(150, 50, 60, 70);
    bcast_setup(64, 120, 8);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_ENABLE), 32'h1 << IRQ_FETCH_ERROR);
    apb_rd(ra(BLOCK_FETCH, FETCH_ACCEPTED), accepted0);
    apb_rd(ra(BLOCK_FETCH, FETCH_COMPLETED), completed0);

    // Behind packets in progress: the wait lets the first fetched packets
    // start before the DEST_MASK descriptor is queued
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 120, 0, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    for (int p = 0; p < 3; p++) p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    void'(a_waiti(300 + $urandom % 900));
    bad_idx = ops.size();
    p_shift(DEST_MASK, $urandom % NUM_EPS, 1, 1, 1, 1, 80);
    for (int p = 0; p < 2; p++) p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();
    run_main(status);
    check_eq(status[2:0], PROC_ERROR, "processor stops with an error");
    check_eq(status[7:4], PERR_FETCH, "processor error code");
    wait_quiet();
    abort_idx = -1;
    j         = 0;
    for (int i = 0; i < ops.size(); i++) begin
      if (ops[i].mask[7:0] == 0) continue;
      if (j < link_pkts[0].size()) begin
        if (link_pkts[0][j].aborted) abort_idx = i;
        j++;
      end
    end
    n_ok = (abort_idx >= 0) ? abort_idx : j;
    $display("INFO %s: DEST_MASK op %0d at 0x%010h, %0d ops complete, aborted op %0d",
             test_name, bad_idx, ops[bad_idx].addr, n_ok, abort_idx);
    check(n_ok < bad_idx, $sformatf("%0d packets sent, the DEST_MASK op is %0d", n_ok, bad_idx));
    check(abort_idx < 0 || link_pkts[0].size() == abort_idx + 1, "no packet after the abort");
    check(abort_idx >= 0, "the packet in progress at the format error ends with an abort flit");
    check_links(n_ok, abort_idx);
    expect_format_error(ops[bad_idx].addr);
    fetched_ok = 0;
    fetched_in = 0;
    for (int i = 0; i <= bad_idx; i++) begin
      if (ops[i].fetched && i < n_ok) fetched_ok++;
      if (ops[i].fetched) fetched_in++;
    end
    apb_rd(ra(BLOCK_FETCH, FETCH_ACCEPTED), v);
    check_eq(v - accepted0, fetched_in, "FETCH_ACCEPTED counts up to the DEST_MASK descriptor");
    apb_rd(ra(BLOCK_FETCH, FETCH_COMPLETED), v);
    check_eq(v - completed0, fetched_ok, "FETCH_COMPLETED counts the packets before the abort");
    apply_ops(n_ok, abort_idx);
    core_compare();
    clear_fetch_error();
    sync_all();

    // Alone, with the fetch idle: nothing on any link, no abort flit
    p_begin();
    p_shift(DEST_MASK, $urandom % NUM_EPS, 1, 1, 0, 1, 80);
    p_end();
    run_main(status);
    check_eq(status[2:0], PROC_ERROR, "processor stops with an error, DEST_MASK alone");
    check_eq(status[7:4], PERR_FETCH, "processor error code, DEST_MASK alone");
    wait_quiet();
    for (int r = 0; r < NUM_ROUTERS; r++)
      check_eq(link_pkts[r].size(), 0, $sformatf("link %0d carries nothing", r));
    expect_format_error(ops[0].addr);
    clear_fetch_error();

    // Recovery
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 70);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 70);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // Broadcast READs while nobody reads the response FIFO (DR-6)
  task automatic t_rsp_drop();
    logic [31:0] status;
    logic [31:0] v;
    logic [31:0] w;
    logic [31:0] drops0;
    resp_hdr_t   h;
    int unsigned seen [NUM_EPS];
    int unsigned stored;
    stall_pct = $urandom % 15;
    axi_knobs(40, 20, 80, 80);
    bcast_setup(2, 2, 16);
    apb_rd(ra(BLOCK_NET, NET_DROP_COUNT), drops0);
    stored = (RSP_FIFO_PKTS < 3 * NUM_EPS) ? RSP_FIFO_PKTS : 3 * NUM_EPS;
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 2, 2, 0, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 100);
    for (int i = 0; i < 3; i++) p_nsync('1);
    p_end();
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    core_compare();
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), v);
    check_eq(v[9:0], stored * (RESP_WORDS + 1),
             $sformatf("RSP_LEVEL holds %0d whole packets", stored));
    apb_rd(ra(BLOCK_NET, NET_DROP_COUNT), v);
    check_eq(v - drops0, 3 * NUM_EPS - stored, "DROP_COUNT");
    apb_rd(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), v);
    check(v[IRQ_RSP_OVERFLOW], "IRQ_STATUS response overflow bit");
    apb_rd(ra(BLOCK_NET, NET_ANSWERED), v);
    check_eq(v, 32'hFFFF_FFFF, "ANSWERED after the READs");
    for (int e = 0; e < NUM_EPS; e++) seen[e] = 0;
    // Stored packets are the earliest answers, each whole, in READ order per
    // endpoint
    for (int p = 0; p < int'(stored); p++) begin
      apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
      h = resp_hdr_t'(w);
      check(h.ptype == PKT_RESP && h.length == RESP_WORDS, $sformatf("stored header 0x%08h", w));
      check(seen[h.ep_id] < 3, $sformatf("endpoint %0d stored more than three times", h.ep_id));
      for (int i = 0; i < RESP_WORDS; i++) begin
        apb_rd(ra(BLOCK_NET, NET_RSP_DATA), w);
        if (seen[h.ep_id] < 3)
          check_eq(w, refs[h.ep_id].answers[seen[h.ep_id]][i],
                   $sformatf("stored answer %0d of endpoint %0d %s", seen[h.ep_id], h.ep_id,
                             resp_name(i)));
      end
      seen[h.ep_id]++;
    end
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), v);
    check_eq(v[9:0], 0, $sformatf("RSP_LEVEL after reading %0d packets", stored));
    for (int e = 0; e < NUM_EPS; e++) refs[e].answers.delete();
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), 32'hFFFF);
    sync_all();
  endtask

  // One broadcast READ to every endpoint after SHIFT traffic with failing
  // chains: all 32 answers fit the FIFO, are read back whole and none drops
  task automatic t_bcast_read();
    logic [31:0]        status;
    logic [31:0]        v;
    logic [31:0]        drops0;
    logic [NUM_EPS-1:0] fails;
    int unsigned        packets;
    stall_pct = $urandom % 15;
    axi_knobs(80, 40, 70, 70);
    bcast_setup(40, 45, 14);
    for (int e = 0; e < NUM_EPS; e += 5) add_defects(e, 2);
    setup_cores_defects();
    apb_wr(ra(BLOCK_NET, NET_SUM_CLEAR), 32'hFFFF_FFFF);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), 32'hFFFF);
    apb_rd(ra(BLOCK_NET, NET_DROP_COUNT), drops0);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 40, 45, $urandom % 2, $urandom % 3, 1, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    for (int p = 0; p < 3; p++) p_shift(DEST_BROADCAST, 0, 1, 1, $urandom % 2, 1, 85);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 85);
    p_end();
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), v);
    check_eq(v[9:0], 0, "RSP_LEVEL before the READ");

    // The READ, through the sync stub
    apb_rd(ra(BLOCK_PROC, PROC_SYNC_TAG), v);
    fails = '0;
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].do_read('1, v + 1);
      if (refs[e].any_fail()) fails[e] = 1'b1;
    end
    check(fails != 0 && fails != '1, $sformatf("some endpoints fail, not all: 0x%08h", fails));
    apb_wr(ra(BLOCK_PROC, PROC_GPR0 + 8'd24), 32'hFFFF_FFFF);
    apb_wr(ra(BLOCK_PROC, PROC_GPR0 + 8'd28), SYNC_WAIT);
    apb_wr(ra(BLOCK_PROC, PROC_FLAGS), 32'h0);
    apb_wr(ra(BLOCK_PROC, PROC_FSEL), 32'h0);
    start_at(SYNC_PC);
    wait_stop(status);
    expect_halt(status, SYNC_HALT);
    wait_quiet();
    apb_rd(ra(BLOCK_PROC, PROC_FLAGS), v);
    check_eq(v[0], 1'b1, "NSYNC flag with failing endpoints");
    apb_rd(ra(BLOCK_NET, NET_ANS_MATCH), v);
    check_eq(v, 32'hFFFF_FFFF, "ANS_MATCH after the broadcast READ");
    apb_rd(ra(BLOCK_NET, NET_ANS_FAIL), v);
    check_eq(v, fails, "ANS_FAIL after the broadcast READ");
    apb_rd(ra(BLOCK_NET, NET_ANSWERED), v);
    check_eq(v, 32'hFFFF_FFFF, "ANSWERED after the broadcast READ");
    apb_rd(ra(BLOCK_NET, NET_FAIL), v);
    check_eq(v, fails, "FAIL after the broadcast READ");

    // Every answer stored, none dropped
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), v);
    check_eq(v[9:0], NUM_EPS * (RESP_WORDS + 1), "RSP_LEVEL holds all 32 answers");
    apb_rd(ra(BLOCK_NET, NET_DROP_COUNT), v);
    check_eq(v - drops0, 0, "DROP_COUNT after the broadcast READ");
    apb_rd(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), v);
    check(!v[IRQ_RSP_OVERFLOW], "no response overflow event");
    drain_responses(packets);
    check_eq(packets, NUM_EPS, "answers read through RSP_DATA");
    expect_no_answers_left();
    core_compare();
  endtask

  // Inline READ right after the last descriptor sees its compare (DR-5)
  task automatic t_inline_read();
    logic [31:0] status;
    logic [31:0] v;
    logic [NUM_EPS-1:0] fails;
    int unsigned packets;
    stall_pct = 0;
    axi_knobs(200, 30, 50, 60);
    bcast_setup(64, 300, 0);
    for (int e = 0; e < 16; e += 3) add_defects(e, 2);
    setup_cores_defects();
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 300, 0, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 0, 1, 100);
    p_nsync(32'h0000_FFFF);
    p_end();
    apb_wr(ra(BLOCK_PROC, PROC_FLAGS), 32'h0);
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    fails = '0;
    for (int e = 0; e < 16; e++) if (refs[e].any_fail()) fails[e] = 1'b1;
    check(fails != 0, "defects make the last pattern fail");
    apb_rd(ra(BLOCK_PROC, PROC_FLAGS), v);
    check_eq(v[0], fails != 0, "NSYNC flag after the last descriptor");
    for (int e = 0; e < 16; e++) begin
      check_eq(refs[e].answers[0][RESP_PATTERNS], 2, "reference pattern count");
    end
    core_compare();
    drain_responses(packets);
    check_eq(packets, 16, "answers of the inline READ");
    expect_no_answers_left();
    sync_all();
  endtask

  // Test-Logic-Reset by five TMS highs while packets are in flight
  task automatic t_tlr();
    logic [31:0] status;
    stall_pct = $urandom % 20;
    axi_knobs(100, 60, 70, 70);
    bcast_setup(32, 64, 10);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 32, 64, 1, 1, 2, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    for (int p = 0; p < 6; p++) p_shift(DEST_BROADCAST, 0, 1, 1, $urandom % 2, 1, 75);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 75);
    p_end();
    load_program();
    mon_clear();
    start_at(MAIN_PC);
    fork
      begin
        for (int i = 0; i < 3; i++) begin
          wait_cycles(300 + $urandom % 800);
          u_jtag.tlr_reset();
          $display("INFO %s: Test-Logic-Reset at cycle %0d", test_name, cycle);
        end
      end
    join
    wait_stop(status);
    finish_run(status);
  endtask

  // Length mismatch and an illegal CONFIG value are ignored with a format error
  task automatic t_format();
    logic [31:0] status;
    stall_pct = $urandom % 15;
    axi_knobs(50, 30, 70, 70);
    bcast_setup(31, 31, 8);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 31, 31, 0, 0, 0, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80, -1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 80, 2);
    p_config(DEST_UNICAST, 3, pair(32'(EP_REG_CHAINS), 32'h0));
    p_shift(DEST_BROADCAST, 0, 1, 1, 0, 1, 80);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 80);
    p_end();
    run_main(status);
    finish_run(status);
    for (int e = 0; e < NUM_EPS; e++) check(refs[e].fmt_err, "reference format error set");
  endtask

  // Root utilization in the broadcast target case
  task automatic t_perf();
    logic [31:0] status;
    real         util;
    real         util_all;
    stall_pct = 0;
    axi_knobs(200, 50, 50, 60);
    bcast_setup(64, 1000, 6);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 1000, 0, 0, 2, 1);
    for (int p = 0; p < 6; p++) p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 90);
    p_end();
    run_main(status);
    util     = 100.0 * real'(spay_cycles) / real'(spay_last - spay_first + 1);
    util_all = 100.0 * real'(pay_cycles) / real'(pay_last - pay_first + 1);
    $display("UTIL root SHIFT payload cycles %0d over %0d cycles (cycle %0d to %0d): %0.2f%%",
             spay_cycles, spay_last - spay_first + 1, spay_first, spay_last, util);
    $display("UTIL including the inline CONFIG and the first fetch latency: %0d over %0d: %0.2f%%",
             pay_cycles, pay_last - pay_first + 1, util_all);
    $display("UTIL AXI latency 200+-50, ARREADY 50%%, RVALID 60%%, most bursts outstanding %0d",
             u_axi.max_outstanding);
    check(util >= 90.0, $sformatf("root utilization %0.2f%% below 90%%", util));
    finish_run(status);
  endtask

  // One run at L = 65,535
  task automatic t_long();
    logic [31:0] status;
    stall_pct = 0;
    axi_knobs(100, 50, 70, 80);
    bcast_setup(3, 65535, 8);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 3, 65535, 0, 0, 1, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 80);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // ===========================================================================
  // SEND stopped after its execute cycle
  // ===========================================================================
  // SYNCO on MARK_PIN is seen on o_sync in the cycle after its execute
  // (test processor, 3.5), and every instruction between the second SYNCO
  // and SEND takes 3 cycles (3.1). A CTRL write with APB setup in cycle s
  // reaches the processor in s+3 (control path, 5.3 and 6.3), and a read
  // error beat in cycle b raises the fetch error in b+1 (fetch and network,
  // 2.4). The processor sees either cause one cycle later (test processor,
  // 7.3).
  localparam int unsigned MARK_PIN         = 2;
  localparam int unsigned WAIT_MARKS       = 20;
  localparam int unsigned MARK_TO_MARK     = 3 + WAIT_MARKS + 3;
  localparam int unsigned MARK_TO_SEND     = 4 * 3;
  localparam int unsigned APB_TO_SEEN      = 3 + 1;
  localparam int unsigned BEAT_TO_SEEN     = 1 + 1;
  localparam int unsigned SEND_WORDS       = 12;

  // APB pins are taken at the rising edge, because the APB model drives them
  // at the falling edge; everything is read at the falling edge, where cycle
  // is the number of the current cycle
  logic            mark_psel_q     = 1'b0;
  logic            mark_penable_q  = 1'b0;
  logic            mark_q          = 1'b0;
  longint unsigned mark_apb_setup  = 0;
  longint unsigned mark_rise       = 0;
  longint unsigned mark_fall       = 0;
  longint unsigned mark_err_beat   = 0;

  always @(posedge clk) begin
    mark_psel_q    <= psel;
    mark_penable_q <= penable;
  end

  always @(negedge clk) begin
    if (mark_psel_q && !mark_penable_q) mark_apb_setup = cycle - 1;
    if (sync_out[MARK_PIN] && !mark_q) mark_rise = cycle;
    if (!sync_out[MARK_PIN] && mark_q) mark_fall = cycle;
    mark_q = sync_out[MARK_PIN];
    if (rvalid && rready && rresp != AXI_RESP_OKAY) mark_err_beat = cycle;
  end

  // One run of the marked program: a CTRL abort (or, with by_fetch, a read
  // error of a pending descriptor) seen in cycle fetch + seen_at of SEND. The
  // program first clears the endpoints' logs and counts and loads their
  // chains, so each run starts from a state the reference knows.
  task automatic send_stop_case(input int unsigned seen_at, input bit by_fetch);
    string             tag;
    scan_op            send_op;
    pkt_spec_t         sp;
    int unsigned       send_pc;
    int                fetch_idx;
    longint unsigned   send_fetch;
    longint unsigned   setup;
    longint unsigned   t0;
    logic [31:0]       status;
    logic [31:0]       v;
    logic [NUM_EPS-1:0] read_mask;
    bit                fetch_cut;
    if (by_fetch) tag = $sformatf("fetch error seen at SEND fetch + %0d", seen_at);
    else tag = $sformatf("CTRL ABORT seen at SEND fetch + %0d", seen_at);

    // Program
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100, 0, 0);
    fetch_idx = -1;
    if (by_fetch) begin
      fetch_idx = ops.size();
      p_config(DEST_UNICAST, NUM_EPS - 1, pair(32'(EP_REG_DEAD), 32'h0), 1'b1);
      axi_knobs(4, 0, 100, 0);
      u_axi.arm_error(ops[fetch_idx].addr);
    end
    void'(a_synco(4'(1) << MARK_PIN, 4'(1) << MARK_PIN));
    void'(a_waiti(WAIT_MARKS));
    void'(a_synco(4'(1) << MARK_PIN, 4'h0));
    void'(a_ldi(4, 16'(SEND_WORDS)));
    void'(a_lui(4, 16'h0));
    void'(a_ldi(5, 16'h0));
    void'(a_lui(5, 16'h0));
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 100, 0, 0, -1, '0, 1'b0);
    send_op = ops[$];
    check_eq(send_op.length, SEND_WORDS, {tag, ": SEND payload words"});
    sp      = mkspec(DEST_BROADCAST, 0, PSEL_SHIFT, 1, 1, 1, 1);
    send_pc = a_word(enc(OP_SEND, 4, 5, 0, sp));
    foreach (send_op.payload[i]) void'(a_word(send_op.payload[i]));
    void'(a_halt(MAIN_HALT));

    // Run, with the stop placed from the first mark
    load_program();
    mon_clear();
    mark_rise     = 0;
    mark_fall     = 0;
    mark_err_beat = 0;
    start_at(MAIN_PC);
    t0 = cycle;
    while (mark_rise == 0) begin
      @(negedge clk);
      if (cycle - t0 > 5000) begin
        fail({tag, ": o_sync mark never rose"});
        finish_test();
      end
    end
    send_fetch = mark_rise + MARK_TO_MARK + MARK_TO_SEND;
    if (by_fetch) begin
      setup = send_fetch + seen_at - BEAT_TO_SEEN;
      while (cycle < setup - 1) @(negedge clk);
      u_axi.rvalid_pct = 100;
    end else begin
      setup = send_fetch + seen_at - APB_TO_SEEN;
      while (cycle < setup - 1) @(negedge clk);
      apb_wr(ra(BLOCK_PROC, PROC_CTRL), 32'h1 << CTRL_ABORT_BIT);
      check_eq(mark_apb_setup, setup, {tag, ": cycle of the abort's APB setup"});
    end
    wait_stop(status);
    u_axi.rvalid_pct = 100;

    // Placement at the pins
    check_eq(mark_fall, mark_rise + MARK_TO_MARK, {tag, ": cycle of the second mark"});
    if (by_fetch) check_eq(mark_err_beat, setup, {tag, ": cycle of the error beat"});

    // Processor
    check_eq(status[15:0], by_fetch ? 16'h0073 : 16'h00A3, {tag, ": STATUS"});
    apb_rd(ra(BLOCK_PROC, PROC_ERR_PC), v);
    check_eq(v, send_pc, {tag, ": ERR_PC"});

    // Root links: the whole SEND after the execute cycle, nothing of it
    // before. The pending descriptor's packet, if the root opened it, ends
    // with an abort flit; otherwise it never appears.
    wait_quiet();
    fetch_cut = by_fetch && link_pkts[NUM_ROUTERS - 1].size() > fetch_idx &&
                link_pkts[NUM_ROUTERS - 1][fetch_idx].aborted;
    $display("INFO %s: STATUS 0x%04h, packets on the links %0d %0d %0d %0d, fetched packet cut %0d",
             tag, status[15:0], link_pkts[0].size(), link_pkts[1].size(), link_pkts[2].size(),
             link_pkts[3].size(), fetch_cut);
    if (by_fetch && !fetch_cut) ops.delete(fetch_idx);
    if (seen_at <= 2) begin
      check_links(ops.size() - 1, -1);
      apply_ops(ops.size() - 1, -1);
    end else if (fetch_cut) begin
      check_links(ops.size(), fetch_idx);
      apply_ops(fetch_idx, fetch_idx);
      apply_ops(ops.size(), -1, fetch_idx + 1);
    end else begin
      check_links(ops.size(), -1);
      apply_ops(ops.size(), -1);
    end

    // Endpoints: chain states and captures of all, answers of one per router
    core_compare();
    if (by_fetch) begin
      do apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v); while (v[FST_DRAINING_BIT]);
      clear_fetch_error();
    end
    read_mask = '0;
    for (int r = 0; r < NUM_ROUTERS; r++) read_mask[8 * r + $urandom % 8] = 1'b1;
    sync_check(read_mask);
  endtask

  task automatic t_send_stop();
    logic [31:0] status;
    stall_pct = 0;
    axi_knobs(4, 0, 100, 100);
    bcast_setup(8, 16, 0);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 8, 16, 0, 0, 0, 1);
    p_end();
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    for (int unsigned j = 3; j <= 5; j++) send_stop_case(j, 1'b0);
    for (int unsigned j = 3; j <= 4; j++) send_stop_case(j, 1'b1);
    send_stop_case(2, 1'b0);
  endtask

  // ===========================================================================
  // Dispatcher
  // ===========================================================================
  `include "kd_test_case.svh"

  `KD_TEST_CASE("matrix",           t_matrix())
  `KD_TEST_CASE("deliver",          t_deliver())
  `KD_TEST_CASE("axi_err",          t_axi_err())
  `KD_TEST_CASE("rsp_drop",         t_rsp_drop())
  `KD_TEST_CASE("bcast_read",       t_bcast_read())
  `KD_TEST_CASE("fetch_dest_mask",  t_fetch_dest_mask())
  `KD_TEST_CASE("inline_read",      t_inline_read())
  `KD_TEST_CASE("tlr",              t_tlr())
  `KD_TEST_CASE("format",           t_format())
  `KD_TEST_CASE("perf",             t_perf())
  `KD_TEST_CASE("long",             t_long())
  `KD_TEST_CASE("send_stop",        t_send_stop())
  `KD_TEST_CASE("comp_bcast",       t_comp_bcast())
  `KD_TEST_CASE("comp_mode",        t_comp_mode())
  `KD_TEST_CASE("comp_mixed",       t_comp_mixed())
  `KD_TEST_CASE("comp_sizes",       t_comp_sizes())
  `KD_TEST_CASE("comp_axi_err",     t_comp_axi_err())
  `KD_TEST_CASE("comp_frame",       t_comp_frame())
  `KD_TEST_CASE("comp_lock",        t_comp_lock())
  `KD_TEST_CASE("comp_reset_func",  t_comp_reset(RST_FUNC))
  `KD_TEST_CASE("comp_reset_por",   t_comp_reset(RST_POR))
  `KD_TEST_CASE("comp_reset_tap",   t_comp_reset_tap())
  `KD_TEST_CASE("comp_encode",      t_comp_encode())
  `KD_TEST_CASE("perf_comp",        t_perf_comp(12))
  `KD_TEST_CASE("perf_comp_short",  t_perf_comp(3))
  `KD_TEST_CASE("lbist_bcast",      t_lbist_bcast())
  `KD_TEST_CASE("lbist_subset",     t_lbist_subset())
  `KD_TEST_CASE("lbist_stop",       t_lbist_stop())
  `KD_TEST_CASE("lbist_lock",       t_lbist_lock())
  `KD_TEST_CASE("lbist_reset",      t_lbist_reset(RST_FUNC))
  `KD_TEST_CASE("lbist_por",        t_lbist_reset(RST_POR))
  `KD_TEST_CASE("lbist_trst",       t_lbist_tap(1'b1))
  `KD_TEST_CASE("lbist_tlr",        t_lbist_tap(1'b0))
  `KD_TEST_CASE("lbist_continue",   t_lbist_continue())
  `KD_TEST_CASE("lbist_field",      t_lbist_field())
  `KD_TEST_CASE("perf_lbist",       t_perf_lbist(1000, 100))
  `KD_TEST_CASE("perf_lbist_short", t_perf_lbist(100, 10))

`undef KD_TEST_CASE

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "matrix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    case (test_name)
      "long":  watchdog_limit = 3_000_000;
      "comp_sizes": watchdog_limit = 1_500_000;
      "perf":  watchdog_limit = 400_000;
      "perf_lbist": watchdog_limit = 1_500_000;
      default: watchdog_limit = 600_000;
    endcase
    $display("INFO test %s seed %0d watchdog %0d cycles", test_name, seed, watchdog_limit);
    boot();
    test_go = 1'b1;
    @(posedge clk);
    if (!test_found) fail($sformatf("unknown test %s", test_name));
    else wait (test_done);
    finish_test();
  end
