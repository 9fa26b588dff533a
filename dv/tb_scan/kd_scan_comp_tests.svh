// =============================================================================
// kd_scan_comp_tests.svh : compressed-mode quadrant tests
// =============================================================================

  typedef enum int unsigned {
    RST_FUNC,
    RST_POR
  } comp_rst_e;

  // S fields for the next p_shift_comp in place of random ones
  comp_field_a s_fields;
  bit          s_given = 1'b0;

  // ===========================================================================
  // Compressed packets
  // ===========================================================================
  function automatic void p_config_comp(input dest_mode_e dm, input int unsigned id,
                                        input int unsigned chains, input int unsigned len,
                                        input bit loc, input int unsigned gap,
                                        input int unsigned dead, input int unsigned ci,
                                        input int unsigned warm, input bit clear,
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
    pairs.push_back(32'(EP_REG_CONFIG));
    pairs.push_back(comp_config_word(1'b1, ci, warm));
    if (clear) begin
      pairs.push_back(32'(EP_REG_CTRL));
      pairs.push_back(32'h3);
    end
    p_config(dm, id, pairs, fetched);
  endfunction

  function automatic void p_mode(input dest_mode_e dm, input int unsigned id, input bit mode,
                                 input int unsigned ci, input int unsigned warm);
    p_config(dm, id, pair(32'(EP_REG_CONFIG), comp_config_word(mode, ci, warm)));
  endfunction

  // Inline READ with a tag outside the sync stub's range, so no NSYNC
  // counts its answers. Bit 31 stays clear, as the root clears it in every
  // READ that is not the scheduler's.
  function automatic void p_read(input dest_mode_e dm, input int unsigned id);
    scan_op    op = new();
    pkt_spec_t sp = mkspec(dm, id, PSEL_READ);
    op.kind   = SOP_READ;
    op.mask   = dest_mask(dm, id);
    op.length = 1;
    op.tag    = {16'h0C0D, 16'($urandom)};
    op.payload.push_back(op.tag);
    emit_send(op, sp);
    ops.push_back(op);
  endfunction

  // A compressed SHIFT. Expected values are the fault-free compacted unload
  // of the lowest addressed endpoint. With cmask, a chain that carries an
  // unknown bit is blocked with probability block_pct, and every output an
  // unblocked unknown reaches is masked (without M, every such chain is
  // blocked). mask_pct is the share of the other outputs compared.
  function automatic void p_shift_comp(input dest_mode_e dm, input int unsigned id,
                                       input bit s, input bit e, input bit m, input bit cap,
                                       input bit cmask, input int unsigned block_pct,
                                       input int unsigned mask_pct,
                                       input int length_delta = 0, input bit fetched = 1);
    scan_op       op = new();
    pkt_spec_t    sp;
    int unsigned  rep;
    int unsigned  chains;
    int unsigned  len;
    int unsigned  ci;
    int unsigned  warm;
    comp_chains_a unload;
    comp_chains_a unknown;
    comp_chains_t xchains;
    comp_chains_t blocked;
    comp_field_a  sf;
    comp_field_a  ef;
    comp_field_a  mf;
    bit [31:0]    words [$];
    op.kind  = SOP_SHIFT;
    op.mask  = dest_mask(dm, id);
    op.s     = s;
    op.e     = e;
    op.m     = m;
    op.cap   = cap;
    op.flags = {2'($urandom), cmask};
    sp       = mkspec(dm, id, PSEL_SHIFT, s, e, m, cap);
    sp.flags = op.flags;
    rep      = 0;
    for (int i = NUM_EPS - 1; i >= 0; i--) if (op.mask[i]) rep = i;
    chains = good[rep].chains;
    len    = good[rep].len;
    ci     = good[rep].ci;
    warm   = good[rep].warm;

    // Unload and the union of unknown flags over the addressed endpoints
    unload  = new[len];
    unknown = new[len];
    xchains = '0;
    for (int unsigned k = 0; k < len; k++) begin
      unload[k]  = comp_chains_t'(good[rep].st[k]);
      unknown[k] = '0;
      for (int x = 0; x < NUM_EPS; x++) begin
        if (op.mask[x]) unknown[k] |= comp_chains_t'(good[x].xm[k] & chain_mask(chains));
      end
      xchains |= unknown[k];
    end

    // Chain mask
    blocked = '0;
    if (cmask) begin
      for (int c = 0; c < MAX_CHAINS; c++) begin
        if (xchains[c]) blocked[c] = !m || (($urandom % 100) < block_pct);
        else blocked[c] = ($urandom % 100) < 5;
      end
    end

    // Fields: random stimulus, expected from the reference, random warm-up
    // E and M, extra masking
    sf = new[warm + len];
    foreach (sf[t]) sf[t] = comp_field_t'($urandom);
    if (s_given) begin
      if (s_fields.size() != warm + len) begin
        $display("ERROR %s: %0d given S fields for %0d slices", test_name, s_fields.size(),
                 warm + len);
        errors++;
      end
      foreach (sf[t]) if (t < s_fields.size()) sf[t] = s_fields[t];
    end
    comp_expect(ef, mf, unload, unknown, blocked, chains, warm, len);
    for (int unsigned t = 0; t < warm; t++) begin
      ef[t] = comp_field_t'($urandom);
      mf[t] = comp_field_t'($urandom);
    end
    for (int unsigned t = warm; t < warm + len; t++) begin
      for (int j = 0; j < CO_OUTPUTS; j++) if (($urandom % 100) >= mask_pct) mf[t][j] = 1'b0;
    end
    comp_payload(words, cmask, blocked, ci, s, e, m, sf, ef, mf, warm + len);

    foreach (words[i]) op.payload.push_back(words[i]);
    if (length_delta < 0) begin
      repeat (-length_delta) if (op.payload.size() > 0) void'(op.payload.pop_back());
    end else begin
      repeat (length_delta) op.payload.push_back($urandom);
    end
    op.length  = op.payload.size();
    op.fetched = fetched;
    if (fetched) emit_fetch(op, sp);
    else emit_send(op, sp);
    ops.push_back(op);
    apply_good(op);
  endfunction

  // ===========================================================================
  // Unknowns, draws and cut SHIFTs
  // ===========================================================================
  // Unknown sources at random places, the same in the reference and the
  // fault-free copy
  function automatic void add_unknowns(input int unsigned e, input int unsigned count);
    xcell_t x;
    for (int unsigned i = 0; i < count; i++) begin
      x.pos   = $urandom % refs[e].core_len;
      x.chain = $urandom % refs[e].chains_planned;
      refs[e].xcells.push_back(x);
      good[e].xcells.push_back(x);
    end
  endfunction

  function automatic void copy_unknowns(input int unsigned from, input int unsigned to);
    refs[to].xcells = refs[from].xcells;
    good[to].xcells = refs[from].xcells;
  endfunction

  // Runs the built program once per draw polarity, each time from zeroed
  // chains, and checks each run in full
  task automatic run_both_draws();
    logic [31:0] status;
    longint unsigned seen;
    for (int pol = 0; pol < 2; pol++) begin
      x_flip = pol[0];
      for (int e = 0; e < NUM_EPS; e++) begin
        refs[e].set_core(refs[e].core_len);
        refs[e].x_seen = 0;
      end
      setup_cores_defects();
      run_main(status);
      finish_run(status);
      seen = 0;
      for (int e = 0; e < NUM_EPS; e++) seen += refs[e].x_seen;
      $display("INFO %s: draw %0d done at cycle %0d, %0d unknown unload bits", test_name, pol,
               cycle, seen);
    end
  endtask

  // Shifts of the full SHIFTs of ops first to last-1 at endpoint e
  function automatic longint unsigned full_shifts(input int e, input int first, input int last);
    longint unsigned n = 0;
    for (int i = first; i < last; i++) begin
      if (ops[i].kind == SOP_SHIFT && ops[i].mask[e]) n += refs[e].len;
    end
    return n;
  endfunction

  // Applies ops first to n_ok-1, except that op cut[e] stops early at
  // endpoint e (an abort or framing error there). Its shift count is what the
  // core saw less the shifts of every other SHIFT.
  function automatic void apply_ops_cut(input int first, input int n_ok, input int cut [NUM_EPS],
                                        input bit abort, input bit frame,
                                        input longint unsigned base [NUM_EPS]);
    longint unsigned n;
    int              last;
    for (int e = 0; e < NUM_EPS; e++) begin
      last = (cut[e] >= n_ok) ? cut[e] + 1 : n_ok;
      for (int i = first; i < last; i++) begin
        if (i == cut[e]) begin
          n = core_shifts[e] - base[e] - refs[e].shifts_done
              - full_shifts(e, i + 1, n_ok);
          $display("INFO %s: endpoint %0d op %0d cut after %0d shifts", test_name, e, i, n);
          refs[e].do_partial(ops[i].mask, ops[i].s, ops[i].e, ops[i].m, ops[i].flags,
                             ops[i].payload, int'(n), abort, frame);
          continue;
        end
        case (ops[i].kind)
          SOP_CONFIG:  refs[e].do_config(ops[i].mask, ops[i].payload);
          SOP_SHIFT:   refs[e].do_shift(ops[i].mask, ops[i].s, ops[i].e, ops[i].m, ops[i].cap,
                                        ops[i].length, ops[i].payload, ops[i].flags);
          SOP_CAPTURE: refs[e].do_capture(ops[i].mask);
          default:     refs[e].do_read(ops[i].mask, ops[i].tag);
        endcase
      end
    end
  endfunction

  // Applies ops first to last-1 as far as the cores got: every SHIFT whose
  // shifts all happened, then the first n shifts of the one that was stopped
  function automatic void apply_progress(input int first, input int last,
                                         input longint unsigned upto [NUM_EPS]);
    longint unsigned n;
    for (int e = 0; e < NUM_EPS; e++) begin
      for (int i = first; i < last; i++) begin
        if (ops[i].kind == SOP_SHIFT && ops[i].mask[e]) begin
          if (refs[e].shifts_done + refs[e].len > upto[e]) begin
            n = upto[e] - refs[e].shifts_done;
            refs[e].do_partial(ops[i].mask, ops[i].s, ops[i].e, ops[i].m, ops[i].flags,
                               ops[i].payload, int'(n), 1'b0, 1'b0);
            if (e == 0) $display("INFO %s: op %0d stopped after %0d shifts", test_name, i, n);
            break;
          end
          refs[e].do_shift(ops[i].mask, ops[i].s, ops[i].e, ops[i].m, ops[i].cap, ops[i].length,
                           ops[i].payload, ops[i].flags);
        end else if (ops[i].kind == SOP_CONFIG) begin
          refs[e].do_config(ops[i].mask, ops[i].payload);
        end
      end
    end
  endfunction

  // Waits until endpoint 0 is between 20% and 60% into a SHIFT of length
  // len, at least min_shifts into the run
  task automatic wait_mid_shift(input int unsigned len, input longint unsigned min_shifts);
    longint unsigned start = cycle;
    while (core_shifts[0] < min_shifts || (core_shifts[0] % len) < len / 5
           || (core_shifts[0] % len) > 3 * len / 5) begin
      @(negedge clk);
      if (cycle - start > 400_000) begin
        fail("endpoint 0 never reaches the middle of a SHIFT");
        finish_test();
      end
    end
  endtask

  function automatic logic [NUM_EPS-1:0] failing_eps();
    logic [NUM_EPS-1:0] f = '0;
    for (int e = 0; e < NUM_EPS; e++) f[e] = refs[e].any_fail();
    return f;
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Broadcast to 32 endpoints with unknowns blocked by the chain mask or
  // masked by M, defects in some cores, both capture modes
  task automatic t_comp_bcast();
    int unsigned chains;
    int unsigned len;
    int unsigned ci;
    int unsigned warm;
    logic [NUM_EPS-1:0] fails;
    chains    = 33 + $urandom % 32;
    len       = 60 + $urandom % 80;
    ci        = 1 + $urandom % 8;
    warm      = $urandom % 20;
    stall_pct = $urandom % 15;
    x_seed    = {$urandom, $urandom};
    axi_knobs(100, 50, 70, 70);
    bcast_setup(chains, len, 10);
    add_unknowns(0, 4 + $urandom % 5);
    for (int e = 1; e < NUM_EPS; e++) copy_unknowns(0, e);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, chains, len, $urandom % 2, $urandom % 3, $urandom % 3, ci,
                  warm, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, $urandom % 2, 0, 100);
    for (int p = 0; p < 3; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 50, 90);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 0, 0, 95);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 0, 1, 1, 100, 100, 0, 0);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 1, 0, $urandom % 2, 0, 100);
    p_capture(DEST_BROADCAST, 0);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 1, 1, 50, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 0, 0, 1, $urandom % 2, 0, 100, 0, $urandom % 2);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 50, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 50, 90);
    p_end();
    $display("INFO %s: E %0d L %0d CI %0d W %0d, %0d unknown sources, %0d ops", test_name,
             chains, len, ci, warm, refs[0].xcells.size(), ops.size());
    run_both_draws();
    fails = failing_eps();
    check(fails != 0 && fails != '1, $sformatf("some endpoints fail, not all: 0x%08h", fails));
    for (int e = 0; e < NUM_EPS; e++) begin
      check(refs[e].x_seen != 0, $sformatf("endpoint %0d unloaded no unknown bit", e));
    end
  endtask

  // Mode changes between packets clear the logs; CONFIG writes that keep the
  // mode clear nothing, even with a new CI or W; illegal words are ignored
  task automatic t_comp_mode();
    logic [31:0]        status;
    logic [NUM_EPS-1:0] ma;
    logic [NUM_EPS-1:0] mb;
    int unsigned        ci;
    int unsigned        warm;
    stall_pct = $urandom % 15;
    axi_knobs(80, 40, 70, 70);
    bcast_setup(40, 50, 12);
    ma = '0;
    mb = '0;
    for (int i = 0; i < 3; i++) begin
      ma[$urandom % NUM_EPS] = 1'b1;
      mb[$urandom % NUM_EPS] = 1'b1;
    end
    ci   = 1 + $urandom % 8;
    warm = $urandom % 64;
    p_begin();

    // Uncompressed fails first
    p_config_ep(DEST_BROADCAST, 0, 40, 50, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 90);

    // Into the compressed mode right behind a broadcast READ, whose
    // snapshots must keep the uncompressed logs: logs cleared, pattern
    // counter kept
    p_read(DEST_BROADCAST, 0);
    p_mode(DEST_BROADCAST, 0, 1'b1, ci, warm);

    // The broadcast answers leave before the next READ, which would replace
    // a snapshot still waiting for the ring, and the bench empties the
    // response FIFO, which the six waits would overflow
    void'(a_waiti(2000));
    p_drain();
    p_nsync(ma);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90, 0, 0);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 0, 1, 0, 0, 100, 0, 0);
    p_nsync(mb);

    // Same mode, new CI and W: nothing cleared, the next SHIFT uses them
    p_mode(DEST_BROADCAST, 0, 1'b1, 1 + (ci % 8), (warm + 17) % 64);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, $urandom % 2, 0, 90, 0, 0);
    p_nsync(ma);

    // Illegal words: CI of 0 and 9, a bit outside the fields, a mode change
    // with CI 15; each sets the format error and changes nothing
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CONFIG), 32'h0000_0001));
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CONFIG), 32'h0000_0901));
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CONFIG), 32'h0040_0101));
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CONFIG), 32'h0000_0F00));
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 80);
    p_nsync(mb);

    // Back to the uncompressed mode, then a same-mode write with a new CI
    p_mode(DEST_BROADCAST, 0, 1'b0, ci, warm);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 90, 0, 0);
    p_nsync(ma);
    p_mode(DEST_BROADCAST, 0, 1'b0, 8, 63);
    p_shift(DEST_BROADCAST, 0, 1, 1, 0, 1, 100);
    p_nsync(mb);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // Even endpoints compressed and odd ones uncompressed at once: broadcasts
  // in either format are taken by one half and refused with a format error
  // by the other, and group SHIFTs serve each half in its own mode
  task automatic t_comp_mixed();
    logic [31:0]        status;
    logic [NUM_EPS-1:0] even;
    even = '0;
    for (int e = 0; e < NUM_EPS; e += 2) even[e] = 1'b1;
    for (int g = 0; g < NUM_GROUPS; g++) group_regs[g] = '0;
    group_regs[5] = even;
    group_regs[9] = ~even;
    apb_wr(ra(BLOCK_NET, NET_GROUP0 + 8'd20), even);
    apb_wr(ra(BLOCK_NET, NET_GROUP0 + 8'd36), ~even);
    stall_pct = $urandom % 15;
    axi_knobs(80, 40, 70, 70);
    bcast_setup(40, 50, 12);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 40, 50, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_mode(DEST_GROUP, 5, 1'b1, 1 + $urandom % 8, $urandom % 64);
    p_shift(DEST_GROUP, 9, 1, 0, 0, 1, 100);
    p_shift_comp(DEST_GROUP, 5, 1, 0, 0, 1, $urandom % 2, 0, 100);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_shift(DEST_BROADCAST, 1, 1, 1, 1, 1, 90);
    p_shift_comp(DEST_GROUP, 5, 1, 1, 1, 1, 1, 0, 90, 0, 0);
    p_shift(DEST_GROUP, 9, 1, 1, 1, 1, 90, 0, 0);
    p_shift_comp(DEST_GROUP, 5, 0, 1, 1, 0, 1, 0, 90);
    p_shift(DEST_GROUP, 9, 0, 1, 1, 0, 90);
    p_end();
    run_main(status);
    finish_run(status);
    for (int e = 0; e < NUM_EPS; e++) check(refs[e].fmt_err, "reference format error set");
  endtask

  // One endpoint per combination of E at 1 and 64, L at 1 and 1,000, CI at 1
  // and 8 and W at 0 and 63, two of each; unknowns in half of them
  task automatic t_comp_sizes();
    int unsigned lens [NUM_EPS];
    int unsigned ch   [NUM_EPS];
    int unsigned cis  [NUM_EPS];
    int unsigned ws   [NUM_EPS];
    int unsigned idx;
    for (int e = 0; e < NUM_EPS; e++) begin
      idx     = e % 16;
      ch[e]   = idx[0] ? 64 : 1;
      lens[e] = idx[1] ? 1000 : 1;
      cis[e]  = idx[2] ? 8 : 1;
      ws[e]   = idx[3] ? 63 : 0;
    end
    stall_pct = $urandom % 10;
    x_seed    = {$urandom, $urandom};
    axi_knobs(60, 40, 70, 70);
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = ch[e];
      if ($urandom % 2) add_defects(e, 1 + $urandom % 3);
      if (e >= 16) add_unknowns(e, 1 + $urandom % 3);
    end
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    for (int e = 0; e < NUM_EPS; e++) begin
      p_config_comp(DEST_UNICAST, e, ch[e], lens[e], $urandom % 2, $urandom % 4, $urandom % 4,
                    cis[e], ws[e], 1, e % 3 == 0);
    end
    for (int e = 0; e < NUM_EPS; e++)
      p_shift_comp(DEST_UNICAST, e, 1, 0, 0, 1, $urandom % 2, 0, 100, 0, lens[e] > 1);
    for (int e = 0; e < NUM_EPS; e++)
      p_shift_comp(DEST_UNICAST, e, 1, 1, 1, 1, 1, 50, 85, 0, lens[e] > 1);
    for (int e = 0; e < NUM_EPS; e++)
      p_shift_comp(DEST_UNICAST, e, 0, 1, $urandom % 2, 0, 1, 50, 85, 0, lens[e] > 1);
    p_end();
    $display("INFO %s: %0d ops, %0d program words, stall %0d%%", test_name, ops.size(), size,
             stall_pct);
    run_both_draws();
  endtask

  // AXI read error in the middle of a compressed packet: the cut pattern
  // logs nothing, its shifts stay made, and the next run compares on them
  task automatic t_comp_axi_err();
    logic [31:0]     status;
    logic [31:0]     v;
    logic [AXI_ADDR_W-1:0] bad;
    int              abort_idx;
    int              n_ok;
    int              j;
    int              cut [NUM_EPS];
    longint unsigned base [NUM_EPS];
    stall_pct = $urandom % 10;
    axi_knobs(200, 50, 60, 70);
    bcast_setup(64, 300, 8);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_ENABLE), 32'h1 << IRQ_FETCH_ERROR);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 300, $urandom % 2, 1, 1, 4, 8, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 5; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_end();
    bad = ops[4].addr + AXI_ADDR_W'(4 * ($urandom % ops[4].length));
    u_axi.arm_error(bad);
    $display("INFO %s: read error at 0x%010h (op 4 at 0x%010h, %0d words)", test_name, bad,
             ops[4].addr, ops[4].length);
    run_main(status);
    check_eq(status[2:0], PROC_ERROR, "processor stops with an error");
    check_eq(status[7:4], PERR_FETCH, "processor error code");
    wait_quiet();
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
    do begin
      apb_rd(ra(BLOCK_FETCH, FETCH_STATUS), v);
    end while (v[FST_DRAINING_BIT]);
    check_eq(v, 32'h8 | 32'h1 | (32'(AXI_SLVERR) << FST_RRESP_LSB), "FETCH_STATUS in halt");
    for (int e = 0; e < NUM_EPS; e++) cut[e] = abort_idx;
    for (int e = 0; e < NUM_EPS; e++) base[e] = 0;
    apply_ops_cut(0, n_ok, cut, 1'b1, 1'b0, base);
    core_compare();
    apb_wr(ra(BLOCK_FETCH, FETCH_CTRL), 32'h1);
    apb_wr(ra(BLOCK_GLOBAL, GLB_IRQ_STATUS), 32'hFFFF);
    sync_all();

    // The next patterns compare against the chains as the cut left them
    for (int e = 0; e < NUM_EPS; e++) begin
      good[e].st = refs[e].st;
      good[e].xm = refs[e].xm;
    end
    p_begin();
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CTRL), 32'h3));
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 0, 90);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // Framing errors from a link cut: in the chain-mask words, in the warm-up
  // and in the shifts, each at a few endpoints of a broadcast
  task automatic t_comp_frame();
    logic [31:0]     status;
    int              cut [NUM_EPS];
    int unsigned     where [NUM_EPS];
    longint unsigned base [NUM_EPS];
    int unsigned     warm_words;
    int unsigned     sel;
    logic [NUM_EPS-1:0] cut_mask;
    stall_pct = $urandom % 10;
    axi_knobs(80, 40, 70, 70);
    bcast_setup(64, 200, 10);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 200, $urandom % 2, 1, 1, 4, 63, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 3; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 0, 90);
    p_end();

    // 63 warm-up slices of 20 bits fill 39 whole words after the mask words
    warm_words = (63 * 20) / 32;
    cut_mask   = '0;
    for (int e = 0; e < NUM_EPS; e++) begin
      cut[e]      = -1;
      cut_pkt[e]  = -1;
      base[e]     = 0;
    end
    for (int i = 0; i < 9; i++) begin
      sel = $urandom % NUM_EPS;
      if (cut_mask[sel]) continue;
      cut_mask[sel] = 1'b1;
      cut[sel]      = 2 + $urandom % 2;
      case (i % 3)
        0:       where[sel] = $urandom % 2;
        1:       where[sel] = 2 + $urandom % warm_words;
        default: where[sel] = 2 + warm_words + 2 + $urandom % (ops[cut[sel]].length - warm_words - 5);
      endcase
      // Flit index: two header flits before the payload word
      cut_pkt[sel]  = cut[sel];
      cut_flit[sel] = 2 + where[sel];
      $display("INFO %s: endpoint %0d op %0d cut at payload word %0d of %0d", test_name, sel,
               cut[sel], where[sel], ops[cut[sel]].length);
    end
    setup_cores_defects();
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(cuts_done[e], cut_mask[e], $sformatf("endpoint %0d link cuts", e));
      cut_pkt[e] = -1;
    end
    check_links(ops.size(), -1);
    apply_ops_cut(0, ops.size(), cut, 1'b0, 1'b1, base);
    sync_all();
    core_compare();
  endtask

  // Software lock in the middle of a compressed SHIFT: shifting stops at once
  // and stays stopped; power-on reset unlocks, and the next patterns compare
  // against the chains as the lock left them
  task automatic t_comp_lock();
    logic [31:0]     status;
    logic [31:0]     v;
    logic            err;
    longint unsigned held_shifts [NUM_EPS];
    longint unsigned held_pulses [NUM_EPS];
    longint unsigned t_lock;
    int              n1;
    stall_pct = 0;
    axi_knobs(100, 50, 70, 70);
    bcast_setup(64, 1000, 6);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 1000, $urandom % 2, 1, 2, 4, 8, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 4; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_end();
    n1 = ops.size();
    load_program();
    mon_clear();
    start_at(MAIN_PC);
    wait_mid_shift(1000, 1000 + $urandom % 2000);
    apb_wr(ra(BLOCK_GLOBAL, GLB_LOCK), 32'h2);
    while (lock !== 1'b1) @(negedge clk);
    t_lock = cycle;
    $display("INFO %s: lock high at cycle %0d, endpoint 0 at shift %0d", test_name, t_lock,
             core_shifts[0]);

    // Nothing shifts or captures from the edge after the lock rises
    for (int e = 0; e < NUM_EPS; e++) begin
      held_shifts[e] = core_shifts[e];
      held_pulses[e] = core_pulses[e];
    end
    wait_cycles(3000);
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(core_shifts[e], held_shifts[e], $sformatf("endpoint %0d shifts while locked", e));
      check_eq(core_pulses[e], held_pulses[e], $sformatf("endpoint %0d captures while locked", e));
    end
    apb_rd(ra(BLOCK_GLOBAL, GLB_LOCK), v);
    check_eq(v, 32'h3, "LOCK after the software lock");
    u_apb.read(ra(BLOCK_PROC, PROC_STATUS), v, err);
    check_eq(err, 1'b1, "PROC_STATUS refused while locked");

    // Power-on reset clears the software lock
    apply_progress(0, n1, held_shifts);
    pulse_reset(RST_POR, n1, n1, MAIN_PC, err);
    check_eq(err, 1'b1, "START in the first cycle after power-on reset refused");
    wait_unlocked();
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(core_shifts[e], refs[e].shifts_done,
               $sformatf("endpoint %0d shifts after power-on reset", e));
    end

    // New patterns on the chains as they were left
    for (int e = 0; e < NUM_EPS; e++) begin
      good[e].reset();
      good[e].st = refs[e].st;
      good[e].xm = refs[e].xm;
    end
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 1000, $urandom % 2, 1, 2, 4, 8, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 0, 90);
    p_end();
    run_main(status);
    finish_run(status);
  endtask

  // Functional or power-on reset pin alone, asserted and released at a
  // negative edge. In reset, the reference takes the ops first to last-1 as
  // far as the cores got, returns to its reset state and is compared with the
  // chains. An APB START at pc is set up in the release cycle.
  task automatic pulse_reset(input comp_rst_e kind, input int first, input int last,
                             input int unsigned pc, output logic err);
    longint unsigned upto [NUM_EPS];
    @(negedge clk);
    if (kind == RST_FUNC) rst_n = 1'b0;
    else por_n = 1'b0;
    $display("INFO %s: %s reset at cycle %0d, endpoint 0 at shift %0d", test_name,
             (kind == RST_FUNC) ? "functional" : "power-on", cycle, core_shifts[0]);
    wait_cycles(3);
    for (int e = 0; e < NUM_EPS; e++) upto[e] = core_shifts[e];
    apply_progress(first, last, upto);
    core_compare();
    for (int e = 0; e < NUM_EPS; e++) refs[e].reset();
    wait_cycles($urandom % 30);
    @(negedge clk);
    mon_clear();
    fork
      if (kind == RST_FUNC) rst_n = 1'b1;
      else por_n = 1'b1;
      u_apb.write(ra(BLOCK_PROC, PROC_CTRL), (32'(pc) << CTRL_PC_LSB) | 32'h1, err);
    join
    $display("INFO %s: reset released, START answered at cycle %0d", test_name, cycle);
  endtask

  task automatic wait_unlocked();
    logic [31:0] v;
    int unsigned polls = 0;
    fork
      begin
        wait (func_rst_n === 1'b1);
      end
      begin
        wait_cycles(200_000);
        fail("o_func_rst_n never rose after the reset");
        finish_test();
      end
    join_any
    disable fork;
    do begin
      apb_rd(ra(BLOCK_GLOBAL, GLB_LOCK), v);
      if (v[LOCK_EFFECTIVE_BIT]) wait_cycles(50);
      if (++polls > 200) begin
        fail($sformatf("quadrant never unlocks after the reset: LOCK 0x%0h", v));
        finish_test();
      end
    end while (v[LOCK_EFFECTIVE_BIT]);
    check_eq(v, 32'h0, "LOCK after the reset");
  endtask

  // Functional or power-on reset alone in the middle of a compressed SHIFT.
  // The chains keep what was shifted, the endpoints return to the
  // uncompressed mode, and a START set up in the release cycle runs the
  // second program (refused after power-on reset, which relocks).
  task automatic t_comp_reset(input comp_rst_e kind);
    logic [31:0] status;
    logic [31:0] v;
    logic        err;
    int          n1;
    int unsigned pc2;
    stall_pct = $urandom % 10;
    axi_knobs(100, 50, 70, 70);
    bcast_setup(64, 600, 8);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 600, $urandom % 2, 1, 2, 1 + $urandom % 8,
                  $urandom % 64, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 4; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_end();
    n1  = ops.size();

    // Second program: the endpoints are back in the uncompressed mode, and
    // the first SHIFT loads without compare because the cut is at a random
    // shift
    pc2 = here();
    void'(a_fsel(0));
    p_config_comp(DEST_BROADCAST, 0, 64, 600, $urandom % 2, 1, 2, 4, 8, 0);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 2; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_end();
    load_program();
    mon_clear();
    start_at(MAIN_PC);
    wait_mid_shift(600, 600 + $urandom % 1800);

    pulse_reset(kind, 0, n1, pc2, err);
    if (kind == RST_FUNC) begin
      check_eq(err, 1'b0, "START in the first cycle after functional reset");
    end else begin
      check_eq(err, 1'b1, "START in the first cycle after power-on reset refused");
      wait_unlocked();
      wait_cycles(500);
      for (int e = 0; e < NUM_EPS; e++) begin
        check_eq(core_shifts[e], refs[e].shifts_done,
                 $sformatf("endpoint %0d shifts after power-on reset", e));
      end
      mon_clear();
      start_at(pc2);
    end
    wait_stop(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1, n1);
    apply_ops(ops.size(), -1, n1);
    drain_responses(v);
    expect_no_answers_left();
    sync_all();
    core_compare();
  endtask

  // TRST and Test-Logic-Reset during compressed SHIFTs change nothing on the
  // scan path; an IDCODE scan starts right after each TRST
  task automatic t_comp_reset_tap();
    logic [31:0]  status;
    logic [63:0]  tdo;
    stall_pct = $urandom % 15;
    axi_knobs(100, 60, 70, 70);
    bcast_setup(64, 400, 10);
    add_unknowns(0, 3 + $urandom % 3);
    for (int e = 1; e < NUM_EPS; e++) copy_unknowns(0, e);
    x_seed = {$urandom, $urandom};
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 400, 1, 1, 2, 1 + $urandom % 8, $urandom % 64, 1);
    p_shift_comp(DEST_BROADCAST, 0, 1, 0, 0, 1, 1, 0, 100);
    for (int p = 0; p < 5; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 50, 90);
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 50, 90);
    p_end();
    for (int pol = 0; pol < 2; pol++) begin
      x_flip = pol[0];
      for (int e = 0; e < NUM_EPS; e++) refs[e].set_core(refs[e].core_len);
      setup_cores_defects();
      load_program();
      mon_clear();
      start_at(MAIN_PC);
      for (int i = 0; i < 4; i++) begin
        wait_mid_shift(400, 400 * (i + 1));
        if (i % 2 == 0) begin
          u_jtag.trst_reset();
          u_jtag.dr_scan(0, 32, '0, tdo);
          check_eq(tdo[31:0], kd_ref_pkg::idcode(2'd1), "IDCODE scanned right after TRST");
          $display("INFO %s: TRST at cycle %0d", test_name, cycle);
        end else begin
          u_jtag.tlr_reset();
          $display("INFO %s: Test-Logic-Reset at cycle %0d", test_name, cycle);
        end
      end
      wait_stop(status);
      finish_run(status);
    end
  endtask

  // Shift utilization of a compressed broadcast at the stated load: CI 4,
  // W 8, S, E and M with a chain mask, 64 chains of 1,000, AXI latency 200
  task automatic t_perf_comp(input int unsigned patterns);
    logic [31:0] status;
    real         util;
    real         util_min;
    real         util_sum;
    int          worst;
    stall_pct = 0;
    axi_knobs(200, 50, 50, 60);
    bcast_setup(64, 1000, 6);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 1000, 0, 0, 2, 4, 8, 1);
    for (int p = 0; p < patterns; p++) p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_end();
    for (int e = 0; e < NUM_EPS; e++) util_shifts[e] = 0;
    util_on = 1'b1;
    run_main(status);
    wait_quiet();
    util_on  = 1'b0;
    util_min = 100.0;
    util_sum = 0.0;
    worst    = 0;
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(util_shifts[e], 64'(patterns) * 1000, $sformatf("endpoint %0d shifts", e));
      util = 100.0 * real'(util_shifts[e]) / real'(util_last[e] - util_first[e] + 1);
      util_sum += util;
      if (util < util_min) begin
        util_min = util;
        worst    = e;
      end
    end
    $display("SHIFT_UTIL %0.1f%% (lowest endpoint %0d: %0d shifts over cycles %0d to %0d, mean %0.2f%%)",
             util_min, worst, util_shifts[worst], util_first[worst], util_last[worst],
             util_sum / NUM_EPS);
    $display("SHIFT_UTIL %0d patterns, AXI latency 200+-50, ARREADY 50%%, RVALID 60%%, most bursts outstanding %0d",
             patterns, u_axi.max_outstanding);
    check(util_min >= 90.0, $sformatf("shift utilization %0.2f%% below 90%%", util_min));
    finish_run(status);
  endtask

  // Patterns encoded by the NumPy GF(2) encoder from care bits: every care
  // bit is in its chain position at the capture, at every endpoint
  task automatic t_comp_encode();
    string       path;
    int          fd;
    int          n;
    int          index;
    int          pseed;
    int          ci;
    int          warm;
    int          chains;
    int          len;
    int          ncare;
    int          field;
    int          chain;
    int          pos;
    int          value;
    int unsigned wrong;
    int unsigned pats;
    int unsigned packets;
    logic [31:0] status;
    int unsigned care_chain [3][$];
    int unsigned care_pos [3][$];
    bit          care_value [3][$];
    if (!$value$plusargs("encoded=%s", path)) begin
      fail("no +encoded file of encoded patterns");
      finish_test();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      finish_test();
    end
    stall_pct = $urandom % 10;
    axi_knobs(200, 50, 60, 70);
    bcast_setup(64, 1000, 6);
    p_begin();
    p_config_comp(DEST_BROADCAST, 0, 64, 1000, $urandom % 2, 1, 2, 4, 8, 1);
    pats = 0;
    for (int p = 0; p < 3; p++) begin
      n = $fscanf(fd, "P %d %d %d %d %d %d %d\n", index, pseed, ci, warm, chains, len, ncare);
      if (n != 7) break;
      check(ci == 4 && warm == 8 && chains == 64 && len == 1000,
            $sformatf("encoded pattern %0d: CI %0d W %0d E %0d L %0d", index, ci, warm,
                      chains, len));
      s_fields = new[warm + len];
      for (int t = 0; t < warm + len; t++) begin
        void'($fscanf(fd, "%h\n", field));
        s_fields[t] = comp_field_t'(field);
      end
      for (int i = 0; i < ncare; i++) begin
        void'($fscanf(fd, "%d %d %d\n", chain, pos, value));
        care_chain[p].push_back(chain);
        care_pos[p].push_back(pos);
        care_value[p].push_back(value[0]);
      end
      s_given = 1'b1;
      p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
      s_given = 1'b0;
      pats++;
    end
    $fclose(fd);
    check(pats == 3, $sformatf("%0d encoded patterns read from %s", pats, path));
    p_shift_comp(DEST_BROADCAST, 0, 0, 1, 1, 0, 1, 0, 90);
    p_end();
    run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);

    // Care bits in the reference loads; core_compare then holds every core
    // to the same loads
    for (int e = 0; e < NUM_EPS; e++) begin
      wrong = 0;
      for (int p = 0; p < int'(pats); p++) begin
        foreach (care_pos[p][i]) begin
          if (refs[e].cap_states[p * 1000 + care_pos[p][i]][care_chain[p][i]]
              !== care_value[p][i]) wrong++;
        end
      end
      check(wrong == 0, $sformatf("endpoint %0d: %0d care bits not at their positions", e,
                                  wrong));
    end
    $display("INFO %s: %0d patterns of %0d care bits checked at 32 endpoints", test_name, pats,
             care_pos[0].size());
    drain_responses(packets);
    expect_no_answers_left();
    sync_all();
    core_compare();
  endtask
