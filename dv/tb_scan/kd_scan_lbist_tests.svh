// =============================================================================
// kd_scan_lbist_tests.svh : logic BIST quadrant tests
// =============================================================================

  localparam slice_t      LB_MARK        = slice_t'(1) << (MAX_CHAINS - 1);
  localparam int unsigned LB_SYNC_PIN    = 0;
  // A stop pair has at most the FIFO ahead of it, taken at one flit per cycle
  localparam int unsigned LB_STOP_SLACK  = EP_FIFO_DEPTH + 2;
  // A READ meant to be held must enter this long before the segment end
  localparam int unsigned LB_HOLD_MARGIN = EP_FIFO_DEPTH + 8;
  localparam longint unsigned LB_NONE    = 64'hFFFF_FFFF_FFFF_FFFF;

  // Each whole segment checked at the pins: the cycle its start pair entered,
  // its segment end and the departure of its held answer
  longint unsigned lb_win_start [NUM_EPS][$];
  longint unsigned lb_win_end [NUM_EPS][$];
  longint unsigned lb_win_depart [NUM_EPS][$];

  // ===========================================================================
  // Segment packets
  // ===========================================================================
  function automatic word_q_t lb_regs(input word_t seed, input int unsigned count,
                                      input slice_t mask);
    word_q_t q;
    q.push_back(32'(EP_REG_LB_SEED));
    q.push_back(seed);
    q.push_back(32'(EP_REG_LB_COUNT));
    q.push_back(32'(count));
    q.push_back(32'(EP_REG_LB_MASK_LO));
    q.push_back(mask[31:0]);
    q.push_back(32'(EP_REG_LB_MASK_HI));
    q.push_back(mask[63:32]);
    return q;
  endfunction

  function automatic word_t lb_ctrl(input bit start, input bit compare);
    word_t w = '0;
    w[LB_CTRL_START_BIT]    = start;
    w[LB_CTRL_CONTINUE_BIT] = !start;
    w[LB_CTRL_COMPARE_BIT]  = compare;
    return w;
  endfunction

  // Defect-free signature of the next segment at endpoint rep once the pairs
  // have been written
  function automatic word_t lb_signature(input int unsigned rep, input word_t pairs [$],
                                         input bit start);
    ep_ref c;
    c = good[rep].clone();
    for (int i = 0; i + 1 < pairs.size(); i += 2) c.config_pair(pairs[i], pairs[i + 1]);
    return c.lb_predict(start, c.lb_count);
  endfunction

  // A CONFIG of the given pairs, then LB_EXPECT (the defect-free signature of
  // endpoint rep, or the given value) and the LB_CTRL word
  function automatic word_t p_lbist(input dest_mode_e dm, input int unsigned id,
                                    input int unsigned rep, input word_t pairs [$],
                                    input word_t ctrl, input bit use_given = 0,
                                    input word_t given = '0);
    word_t sig;
    sig = use_given ? given : lb_signature(rep, pairs, ctrl[LB_CTRL_START_BIT]);
    pairs.push_back(32'(EP_REG_LB_EXPECT));
    pairs.push_back(sig);
    pairs.push_back(32'(EP_REG_LB_CTRL));
    pairs.push_back(ctrl);
    p_config(dm, id, pairs);
    return sig;
  endfunction

  function automatic slice_t lb_random_mask(input int unsigned pct);
    slice_t m = '0;
    for (int c = 0; c < MAX_CHAINS; c++) m[c] = ($urandom % 100) < pct;
    return m;
  endfunction

  function automatic word_t lb_seed();
    word_t s;
    do s = $urandom; while (s == 0);
    return s;
  endfunction

  function automatic logic [NUM_EPS-1:0] lb_random_set(input int unsigned min_eps,
                                                       input int unsigned max_eps);
    logic [NUM_EPS-1:0] m;
    int unsigned        n;
    n = min_eps + $urandom % (max_eps - min_eps + 1);
    m = '0;
    while ($countones(m) < n) m[$urandom % NUM_EPS] = 1'b1;
    return m;
  endfunction

  function automatic int unsigned lowest(input logic [NUM_EPS-1:0] m);
    for (int e = 0; e < NUM_EPS; e++) if (m[e]) return e;
    return 0;
  endfunction

  task automatic set_group(input int unsigned g, input logic [NUM_EPS-1:0] m);
    group_regs[g] = m;
    apb_wr(ra(BLOCK_NET, NET_GROUP0 + 8'(4 * g)), m);
  endtask

  // A wait on mask, then the bench empties the response FIFO
  function automatic void p_nsync_drain(input logic [NUM_EPS-1:0] mask);
    p_nsync(mask);
    p_drain();
  endfunction

  // ===========================================================================
  // Pin timeline of a segment
  // ===========================================================================
  function automatic int unsigned lb_cap_len(input lb_event_t ev);
    return ev.loc ? 2 * ev.dead + ev.gap + 2 : 2 * ev.dead + 1;
  endfunction

  // Cycle 0 of the segment whose pair entered endpoint e in cycle t_enter:
  // two cycles before its first shift
  function automatic longint unsigned lb_cycle0(input int e, input longint unsigned t_enter,
                                                output bit found);
    found = 1'b0;
    foreach (lb_shift_runs[e][i]) begin
      if (lb_shift_runs[e][i].first > t_enter) begin
        found = 1'b1;
        return lb_shift_runs[e][i].first - 2;
      end
    end
    return 0;
  endfunction

  // Last shift and number of capture pulses that the segment sequence places
  // in cycles up to t
  function automatic void lb_scheduled(input longint unsigned x0, input lb_event_t ev,
                                       input longint unsigned t, output longint unsigned last,
                                       output int unsigned pulses);
    longint unsigned period;
    longint unsigned first;
    longint unsigned cs;
    period = longint'(ev.len) + lb_cap_len(ev) + 1;
    last   = 0;
    pulses = 0;
    for (int unsigned q = 0; q <= ev.count; q++) begin
      first = x0 + 2 + longint'(q) * period;
      if (first > t) break;
      last = (first + ev.len - 1 <= t) ? first + ev.len - 1 : t;
    end
    for (int unsigned p = 1; p <= ev.count; p++) begin
      cs = x0 + 2 + ev.len + longint'(p - 1) * period;
      if (cs + ev.dead <= t) pulses++;
      if (ev.loc && cs + ev.dead + ev.gap + 1 <= t) pulses++;
    end
  endfunction

  function automatic longint unsigned lb_depart_after(input int e, input longint unsigned t);
    foreach (lb_departs[e][i]) if (lb_departs[e][i] > t) return lb_departs[e][i];
    return LB_NONE;
  endfunction

  // How far a segment ran: whole, stopped (the last load may be short, a
  // capture sequence runs to its end) or cut by the lock or a reset (both
  // may be short)
  typedef enum int unsigned {
    LB_WHOLE,
    LB_STOP,
    LB_CUT
  } lb_span_e;

  // Checks the core pins of a segment against the segment sequence, to its
  // end or up to cycle t_cut (exclusive). Counts the shifts and capture
  // pulses from cycle 0 and returns the segment end of a whole segment, or
  // the cycle of the last shift.
  function automatic longint unsigned lb_check_pins(input int e, input longint unsigned t_enter,
                                                    input lb_event_t ev, input lb_span_e span,
                                                    input longint unsigned t_cut,
                                                    output longint unsigned shifts,
                                                    output int unsigned pulses,
                                                    output longint unsigned x0);
    longint unsigned period;
    longint unsigned seg_end;
    longint unsigned cs;
    longint unsigned last;
    lb_run_t         runs [$];
    int unsigned     c_len;
    int unsigned     per_cap;
    bit              found;
    string           what;
    what   = $sformatf("endpoint %0d segment entered at cycle %0d", e, t_enter);
    shifts = 0;
    pulses = 0;
    last   = 0;
    x0     = lb_cycle0(e, t_enter, found);
    if (!found) begin
      check(1'b0, $sformatf("%s: no shift after the pair", what));
      return 0;
    end
    check(x0 >= t_enter, $sformatf("%s: first shift in cycle %0d, before the pair could be taken",
                                   what, x0 + 2));
    c_len   = lb_cap_len(ev);
    period  = longint'(ev.len) + c_len + 1;
    per_cap = ev.loc ? 2 : 1;
    seg_end = (span == LB_WHOLE) ? x0 + longint'(ev.count) * period + ev.len + 5 : t_cut;

    // Shifts: load q in cycles 2 + q(L + C + 1) to 1 + q(L + C + 1) + L
    runs.delete();
    foreach (lb_shift_runs[e][i]) begin
      if (lb_shift_runs[e][i].first < x0 || lb_shift_runs[e][i].first >= seg_end) continue;
      runs.push_back(lb_shift_runs[e][i]);
    end
    foreach (runs[q]) begin
      bit ok;
      ok = runs[q].first == x0 + 2 + longint'(q) * period && q <= ev.count
           && (runs[q].len == ev.len || (span != LB_WHOLE && q == runs.size() - 1
                                         && runs[q].len < ev.len));
      if (!ok) begin
        check(1'b0, $sformatf("%s: shift run at cycle %0d for %0d cycles, expected load %0d at %0d for %0d",
                              what, runs[q].first, runs[q].len, q,
                              x0 + 2 + longint'(q) * period, ev.len));
        return 0;
      end
      shifts += runs[q].len;
      last    = runs[q].first + runs[q].len - 1;
    end
    if (span == LB_WHOLE) begin
      check(runs.size() == ev.count + 1, $sformatf("%s: %0d loads, expected %0d", what,
                                                   runs.size(), ev.count + 1));
    end

    // Scan enable high from cycle 1 on, low only in the capture sequences
    runs.delete();
    foreach (lb_low_runs[e][i]) begin
      if (lb_low_runs[e][i].first + lb_low_runs[e][i].len <= x0 + 1) continue;
      if (lb_low_runs[e][i].first >= seg_end) continue;
      runs.push_back(lb_low_runs[e][i]);
    end
    foreach (runs[p]) begin
      bit ok;
      cs = x0 + 2 + ev.len + longint'(p) * period;
      ok = runs[p].first == cs && p < ev.count
           && (runs[p].len == c_len || (span == LB_CUT && p == runs.size() - 1));
      if (!ok) begin
        check(1'b0, $sformatf("%s: scan enable low at cycle %0d for %0d cycles, expected capture %0d at %0d for %0d",
                              what, runs[p].first, runs[p].len, p + 1, cs, c_len));
        return 0;
      end
    end
    if (span == LB_WHOLE) begin
      check(runs.size() == ev.count, $sformatf("%s: %0d capture sequences, expected %0d", what,
                                               runs.size(), ev.count));
    end

    // Capture pulses at n = D, and at n = D + G + 1 for launch-off-capture
    foreach (lb_cap_cycles[e][i]) begin
      longint unsigned t;
      longint unsigned n;
      t = lb_cap_cycles[e][i];
      if (t <= x0 || t >= seg_end) continue;
      cs = x0 + 2 + ev.len + longint'(pulses / per_cap) * period;
      n  = (pulses % per_cap == 0) ? ev.dead : ev.dead + ev.gap + 1;
      if (t != cs + n) begin
        check(1'b0, $sformatf("%s: capture pulse at cycle %0d, expected %0d", what, t, cs + n));
        return 0;
      end
      pulses++;
    end
    if (span == LB_WHOLE) begin
      check(pulses == per_cap * ev.count, $sformatf("%s: %0d capture pulses, expected %0d", what,
                                                    pulses, per_cap * ev.count));
    end else if (span == LB_STOP) begin
      check(pulses % per_cap == 0, $sformatf("%s: a capture sequence stopped between its pulses",
                                             what));
    end
    checks++;
    return (span == LB_WHOLE) ? seg_end : last;
  endfunction

  // Every whole segment of the endpoints in mask against its pins, and the
  // READ that waited for it inside the segment. Returns the last segment end
  // of each endpoint.
  task automatic lb_check_whole(input logic [NUM_EPS-1:0] mask,
                                output longint unsigned ends [NUM_EPS],
                                output longint unsigned starts [NUM_EPS]);
    longint unsigned shifts;
    longint unsigned x0;
    longint unsigned depart;
    int unsigned     pulses;
    int unsigned     segs;
    bit              found;
    segs = 0;
    for (int e = 0; e < NUM_EPS; e++) begin
      ends[e]   = 0;
      starts[e] = 0;
      lb_win_start[e].delete();
      lb_win_end[e].delete();
      lb_win_depart[e].delete();
      if (!mask[e]) continue;
      check_eq(lb_ctrl_seen[e].size(), refs[e].lb_events.size(),
               $sformatf("endpoint %0d LB_CTRL pairs at the port", e));
      if (lb_ctrl_seen[e].size() != refs[e].lb_events.size()) continue;
      foreach (refs[e].lb_events[i]) begin
        lb_event_t ev;
        ev = refs[e].lb_events[i];
        if (ev.outcome != LB_ACCEPTED || ev.aborted) continue;
        starts[e] = lb_ctrl_seen[e][i].cycle;
        ends[e]   = lb_check_pins(e, starts[e], ev, LB_WHOLE, 0, shifts, pulses, x0);
        check_eq(shifts, ev.shifts, $sformatf("endpoint %0d segment %0d shifts", e, i));
        segs++;
        depart = LB_NONE;
        if (ev.held) begin
          found = 1'b0;
          foreach (lb_pkts[e][k]) begin
            pkt_hdr_t h;
            h = pkt_hdr_t'(lb_pkts[e][k].hdr);
            if (h.ptype == PKT_READ && lb_pkts[e][k].mask[e] && lb_pkts[e][k].word0 == ev.held_tag)
            begin
              found = 1'b1;
              check(lb_pkts[e][k].last + LB_HOLD_MARGIN < ends[e],
                    $sformatf({"endpoint %0d: the READ with tag 0x%08h entered at cycle %0d, ",
                               "too close to the segment end at %0d to be held"}, e,
                              ev.held_tag, lb_pkts[e][k].last, ends[e]));
            end
          end
          check(found, $sformatf("endpoint %0d: the held READ with tag 0x%08h not seen at the port",
                                 e, ev.held_tag));

          // The held answer leaves only after the segment end
          depart = lb_depart_after(e, x0 + 2);
          check(depart != LB_NONE && depart > ends[e],
                $sformatf("endpoint %0d: held answer left its ring output at cycle %0d, segment end %0d",
                          e, depart, ends[e]));
        end
        lb_win_start[e].push_back(starts[e]);
        lb_win_end[e].push_back(ends[e]);
        lb_win_depart[e].push_back(depart);
      end
    end
    check(mask == '0 || segs != 0, "no whole segment to check at the core pins");
    $display("INFO %s: %0d whole segments checked at the core pins", test_name, segs);
  endtask

  // Shifts and capture sequences of the aborted segment whose pair entered
  // endpoint e at t_enter, up to cycle t_cut, for the reference. The segment
  // must have kept to its sequence up to cycle t_live. Returns the cycle of
  // the last shift.
  function automatic longint unsigned lb_observe(input int e, input longint unsigned t_enter,
                                                 input lb_event_t ev, input lb_span_e span,
                                                 input longint unsigned t_cut,
                                                 input longint unsigned t_live);
    longint unsigned shifts;
    longint unsigned x0;
    longint unsigned last;
    longint unsigned due_last;
    int unsigned     pulses;
    int unsigned     due_pulses;
    last = lb_check_pins(e, t_enter, ev, span, t_cut, shifts, pulses, x0);
    lb_scheduled(x0, ev, t_live, due_last, due_pulses);
    check(last >= due_last && pulses >= due_pulses,
          $sformatf({"endpoint %0d: segment ended early, last shift at cycle %0d after %0d ",
                     "capture pulses, where the sequence has a shift at %0d and %0d pulses ",
                     "by cycle %0d"}, e, last, pulses, due_last, due_pulses, t_live));
    refs[e].lb_obs_shifts.push_back(shifts);
    refs[e].lb_obs_caps.push_back(pulses / (ev.loc ? 2 : 1));
    if (e == 0) begin
      $display("INFO %s: endpoint 0 segment cut after %0d shifts and %0d capture sequences",
               test_name, shifts, pulses / (ev.loc ? 2 : 1));
    end
    return last;
  endfunction

  // First cycle of a marked shift at endpoint e after cycle t
  function automatic longint unsigned lb_first_marked(input int e, input longint unsigned t);
    foreach (lb_shift_runs[e][i]) begin
      if (lb_shift_runs[e][i].first > t && lb_shift_runs[e][i].marked != 0) begin
        check_eq(lb_shift_runs[e][i].marked, lb_shift_runs[e][i].len,
                 $sformatf("endpoint %0d: marked SHIFT run at cycle %0d joins other shifts", e,
                           lb_shift_runs[e][i].first));
        return lb_shift_runs[e][i].first;
      end
    end
    return LB_NONE;
  endfunction

  // The event of a start, continue or stop as the reference will take it,
  // from the registers written before it
  function automatic lb_event_t lb_planned(input int unsigned e, input int unsigned count);
    lb_event_t ev;
    ev        = lb_event(1'b0, 1'b1, LB_ACCEPTED);
    ev.chains = good[e].chains;
    ev.len    = good[e].len;
    ev.loc    = good[e].loc;
    ev.dead   = good[e].dead;
    ev.gap    = good[e].gap;
    ev.count  = count;
    return ev;
  endfunction

  // A run of the main program with the LBIST monitors on
  task automatic lb_run_main(output logic [31:0] status);
    lb_mon_clear();
    lb_mon_on = 1'b1;
    run_main(status);
  endtask

  // The LBIST words of the answers of the endpoints in mask, in the order
  // the reference gave them
  function automatic void lb_expect_status(input logic [NUM_EPS-1:0] mask,
                                           input logic [LB_ST_W-1:0] bits,
                                           input logic [LB_ST_W-1:0] care, input string what);
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!mask[e]) continue;
      check_eq((refs[e].lb_status & care), bits & care,
               $sformatf("endpoint %0d reference LB_STATUS %s", e, what));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  // One broadcast CONFIG starts a segment on all 32 endpoints; an inline READ
  // and then the tagged broadcast READ are held, the second replacing the
  // first, and the 32 answers carry the signatures of the reference
  task automatic t_lbist_bcast();
    logic [31:0]     status;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    int unsigned     chains;
    int unsigned     len;
    int unsigned     count;
    bit              loc;
    slice_t          mask;
    word_t           sig;
    string           mode;
    logic [NUM_EPS-1:0] fails;
    stall_pct = $urandom % 10;
    axi_knobs(80, 40, 70, 70);
    chains = ES[$urandom % 7];
    len    = 64 + $urandom % 200;
    count  = 2 + $urandom % 4;
    loc    = $urandom % 2;
    mask   = lb_random_mask(10) & chain_mask(chains);
    if (mask == chain_mask(chains)) mask[0] = 1'b0;
    bcast_setup(chains, len, 8);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, chains, len, loc, $urandom % 4, $urandom % 4, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    sig = p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), count, mask), lb_ctrl(1, 1));
    p_read(DEST_BROADCAST, 0);
    p_nsync('1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_shift(DEST_BROADCAST, 0, 0, 1, 1, 0, 80);
    p_end();
    mode = loc ? "launch-off-capture" : "stuck-at";
    $display("INFO %s: E %0d, L %0d, P %0d, %s, chain mask 0x%016h, signature 0x%08h",
             test_name, chains, len, count, mode, mask, sig);
    lb_run_main(status);
    finish_run(status);
    lb_check_whole('1, ends, starts);
    fails = '0;
    for (int e = 0; e < NUM_EPS; e++) begin
      fails[e] = refs[e].lb_fail;
      if (refs[e].defects.size() == 0) begin
        check(!refs[e].lb_fail, $sformatf("endpoint %0d: reference fails a defect-free core", e));
      end
    end
    $display("INFO %s: endpoints failing the compare 0x%08h", test_name, fails);
  endtask

  // A segment on a group of endpoints while SHIFT packets serve the others;
  // packets to the running endpoints are consumed at full rate with the busy
  // error, and a broadcast SHIFT takes effect at the others only
  task automatic t_lbist_subset();
    logic [31:0]        status;
    logic [NUM_EPS-1:0] set;
    logic [NUM_EPS-1:0] rest;
    longint unsigned    ends [NUM_EPS];
    longint unsigned    starts [NUM_EPS];
    int unsigned        lens [NUM_EPS];
    int unsigned        in_set;
    int unsigned        out_set;
    int unsigned        busy_at;
    int unsigned        bshift;
    int unsigned        count;
    stall_pct = 0;
    axi_knobs(60, 30, 80, 80);
    set     = lb_random_set(6, 20);
    rest    = ~set;
    in_set  = lowest(set);
    out_set = lowest(rest);
    busy_at = in_set;
    for (int e = 0; e < NUM_EPS; e++) if (set[e] && $urandom % 2) busy_at = e;
    for (int e = 0; e < NUM_EPS; e++) lens[e] = 200;
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = set[e] ? 64 : 8;
      if (($urandom % NUM_EPS) < 6) add_defects(e, 1 + $urandom % 2);
    end
    setup_cores_defects();
    set_group(3, set);
    set_group(4, rest);
    count = 12 + $urandom % 4;
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 200, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_config(DEST_GROUP, 4, pair(32'(EP_REG_CHAINS), 32'd8));
    p_shift(DEST_GROUP, 3, 1, 0, 0, 1, 100);
    p_shift(DEST_GROUP, 4, 1, 0, 0, 1, 100);
    void'(p_lbist(DEST_GROUP, 3, in_set, lb_regs(lb_seed(), count, lb_random_mask(5)),
                  lb_ctrl(1, 1)));

    // During the segment
    p_shift(DEST_GROUP, 4, 1, 1, 1, 1, 80);
    p_shift(DEST_GROUP, 4, 1, 1, 0, 1, 80);
    p_config(DEST_UNICAST, busy_at, pair(32'(EP_REG_LENGTH), 32'd100));
    p_capture(DEST_GROUP, 3);
    bshift = ops.size();
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80, 0, 1, out_set);
    p_nsync('1);

    // After it: the running endpoints kept their registers and the chains
    // hold the last load
    p_shift(DEST_GROUP, 3, 1, 1, 1, 1, 80);
    p_shift(DEST_GROUP, 4, 1, 1, 1, 1, 80);
    p_shift(DEST_GROUP, 3, 0, 1, 1, 0, 80);
    p_end();
    $display("INFO %s: LBIST set 0x%08h, P %0d, busy CONFIG at endpoint %0d", test_name, set,
             count, busy_at);
    lb_run_main(status);
    finish_run(status);
    lb_check_whole(set, ends, starts);
    lb_expect_status(set, 7'(1) << LB_ST_BUSY_BIT, 7'(1) << LB_ST_BUSY_BIT,
                     "busy after packets met the segment");
    lb_expect_status(rest, '0, '1, "outside the LBIST set");

    // The broadcast SHIFT passed every running endpoint without a stall
    for (int e = 0; e < NUM_EPS; e++) begin
      bit seen;
      if (!set[e]) continue;
      seen = 1'b0;
      foreach (lb_pkts[e][k]) begin
        if (lb_pkts[e][k].hdr == ops[bshift].header() && lb_pkts[e][k].mask == '1) begin
          seen = 1'b1;
          check_eq(lb_pkts[e][k].flits, ops[bshift].length + 2,
                   $sformatf("endpoint %0d broadcast SHIFT flits", e));
          check_eq(lb_pkts[e][k].ready_low, 0,
                   $sformatf("endpoint %0d ready low during the broadcast SHIFT", e));
          check(lb_pkts[e][k].last < ends[e],
                $sformatf("endpoint %0d: broadcast SHIFT ends at cycle %0d, after the segment end %0d",
                          e, lb_pkts[e][k].last, ends[e]));
        end
      end
      check(seen, $sformatf("endpoint %0d: broadcast SHIFT not seen at the port", e));
    end
  endtask

  // A stop in the middle of a segment. The stop packet also writes DEAD,
  // which the parser must take after the segment end, so the CAPTURE right
  // behind it runs with the new D; a CHAINS write and a SHIFT follow and
  // must take full effect. A READ held before the stop and the tagged READ
  // after that SHIFT give the same words.
  //
  // The stop packet and the CAPTURE are fetched as two descriptors, which
  // reach the root without a gap. The CAPTURE's flits then wait in the
  // input FIFO while the parser waits after the stop, so its start is set
  // by the C + 6 wait and not by its arrival. An inline CAPTURE arrives
  // after the wait has ended, which leaves the bound untested.
  task automatic t_lbist_stop();
    logic [31:0]     status;
    longint unsigned t_mark;
    longint unsigned last;
    longint unsigned worst;
    longint unsigned t_stop;
    longint unsigned wait_worst;
    longint unsigned held_least;
    int unsigned     count;
    int unsigned     packets;
    int unsigned     lat;
    int unsigned     c_len;
    int unsigned     dead;
    int unsigned     dead_new;
    int              n_cal;
    int              n_cap;
    word_q_t         pairs;
    lb_event_t       ev;
    resp_t           a;
    resp_t           b;
    stall_pct = 0;
    axi_knobs(60, 30, 80, 80);
    count    = 6 + $urandom % 3;
    dead     = 1 + $urandom % 3;
    dead_new = 1 + dead % 3;
    bcast_setup(63, 300, 6);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 63, 300, $urandom % 2, $urandom % 3, dead, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    p_nsync_drain('1);

    // Idle endpoints time the FIFO with a CAPTURE
    n_cal = ops.size();
    p_capture(DEST_BROADCAST, 0);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), count, lb_random_mask(5)),
                  lb_ctrl(1, 1)));
    p_read(DEST_BROADCAST, 0);
    void'(a_waiti(300 + $urandom % (300 * count - 300)));
    pairs.delete();
    pairs.push_back(32'(EP_REG_LB_CTRL));
    pairs.push_back(32'h1 << LB_CTRL_STOP_BIT);
    pairs.push_back(32'(EP_REG_DEAD));
    pairs.push_back(32'(dead_new));
    p_config(DEST_BROADCAST, 0, pairs, 1);
    n_cap = ops.size();
    p_capture(DEST_BROADCAST, 0, 1);
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_CHAINS), 32'd64));
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100, 0, 1, -1, LB_MARK);

    // The held answers are in once that SHIFT has left pattern fetch
    void'(a_li32(1, 32'h1 << FST_IDLE_BIT));
    void'(a_li32(2, 32'h1 << FST_IDLE_BIT));
    void'(a_li32(3, SYNC_WAIT));
    void'(a_rwait({BLOCK_FETCH, FETCH_STATUS}, 1, 2, 3));
    p_drain();
    p_nsync_drain('1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80, 0, 1, -1, LB_MARK);
    p_nsync('1);
    p_end();
    lb_run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();

    // Shifts of each segment up to the CAPTURE behind the stop
    worst      = 0;
    wait_worst = 0;
    held_least = LB_NONE;
    for (int e = 0; e < NUM_EPS; e++) begin
      longint unsigned x;
      longint unsigned bound;
      longint unsigned n0;
      int              k_cal;
      int              k_stop;
      int              k_cap;
      check_eq(lb_ctrl_seen[e].size(), 2, $sformatf("endpoint %0d LB_CTRL pairs at the port", e));
      if (lb_ctrl_seen[e].size() != 2) continue;
      t_stop    = lb_ctrl_seen[e][1].cycle;
      ev        = lb_planned(e, count);
      ev.chains = 63;
      ev.dead   = dead_new;
      c_len     = lb_cap_len(ev);
      ev.dead   = dead;
      t_mark    = lb_first_marked(e, t_stop);
      check(t_mark != LB_NONE, $sformatf("endpoint %0d: no SHIFT after the stop", e));

      // Port to parser latency, from the CAPTURE on the idle endpoint
      k_cal = lb_capture_after(e, ops[n_cal].header(), 0);
      n0    = (k_cal < 0) ? LB_NONE : lb_low_after(e, lb_pkts[e][k_cal].last);
      if (n0 == LB_NONE || n0 < lb_pkts[e][k_cal].last + 2 || n0 > lb_pkts[e][k_cal].last + 41)
      begin
        check(1'b0, $sformatf("endpoint %0d: no capture sequence of the CAPTURE on the idle endpoint",
                              e));
        continue;
      end
      lat = n0 - lb_pkts[e][k_cal].last - 1;

      // The parser takes the flit after the stop pair no later than
      // C + 6 cycles after it, then one flit a cycle as they arrive: the
      // DEAD pair, then the CAPTURE, whose sequence starts in the cycle
      // after its mask flit is taken
      k_stop = lb_config_after(e, t_stop - 4);
      k_cap  = lb_capture_after(e, ops[n_cap].header(), t_stop);
      x      = t_stop + lat;
      n0     = lb_low_after(e, x + 1);
      if (k_stop < 0 || k_cap < 0 || n0 == LB_NONE || n0 > t_mark) begin
        check(1'b0, $sformatf("endpoint %0d: no capture sequence of the CAPTURE behind the stop", e));
        continue;
      end
      bound = x + lb_cap_len(ev) + 7;
      if (lb_pkts[e][k_stop].last + lat > bound) bound = lb_pkts[e][k_stop].last + lat;
      bound++;
      if (lb_pkts[e][k_cap].first + lat > bound) bound = lb_pkts[e][k_cap].first + lat;
      bound++;
      if (lb_pkts[e][k_cap].last + lat > bound) bound = lb_pkts[e][k_cap].last + lat;
      bound++;
      if (n0 - x > wait_worst) wait_worst = n0 - x;
      if (n0 - lb_pkts[e][k_cap].last - lat < held_least) begin
        held_least = n0 - lb_pkts[e][k_cap].last - lat;
      end
      check(n0 <= bound,
            $sformatf({"stop wait: endpoint %0d took the stop pair in cycle %0d and began the ",
                       "CAPTURE behind it in cycle %0d, after cycle %0d (C + 6 = %0d, latency %0d)"},
                      e, x, n0, bound, lb_cap_len(ev) + 6, lat));
      foreach (lb_low_runs[e][i]) begin
        if (lb_low_runs[e][i].first == n0) begin
          check_eq(lb_low_runs[e][i].len, c_len,
                   $sformatf("endpoint %0d: cycles of the CAPTURE behind the stop, D %0d", e,
                             dead_new));
        end
      end

      // The parser takes the stop pair after it enters, so the sequence runs
      // at least to the cycle after that
      last = lb_observe(e, lb_ctrl_seen[e][0].cycle, ev, LB_STOP, n0, t_stop + 1);
      check(last <= t_stop + LB_STOP_SLACK,
            $sformatf("endpoint %0d: shift at cycle %0d, %0d cycles after the stop entered",
                      e, last, last - t_stop));
      if (last > t_stop && last - t_stop > worst) worst = last - t_stop;

      // No capture sequence but the CAPTURE's begins after the stop has been
      // taken
      foreach (lb_low_runs[e][i]) begin
        if (lb_low_runs[e][i].first > t_stop + LB_STOP_SLACK && lb_low_runs[e][i].first < t_mark
            && lb_low_runs[e][i].first != n0) begin
          check(1'b0, $sformatf("endpoint %0d: capture sequence at cycle %0d, %0d cycles after the stop entered",
                                e, lb_low_runs[e][i].first, lb_low_runs[e][i].first - t_stop));
        end
      end
    end
    $display("INFO %s: last segment shift at most %0d cycles after the stop pair entered",
             test_name, worst);
    $display("INFO %s: CAPTURE behind the stop began at most %0d cycles after the stop pair was taken",
             test_name, wait_worst);
    $display("INFO %s: CAPTURE behind the stop began at least %0d cycles after its mask flit reached the parser",
             test_name, held_least);
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    for (int e = 0; e < NUM_EPS; e++) begin
      check(refs[e].lb_events.size() == 2 && refs[e].lb_events[1].outcome == LB_STOPPED,
            $sformatf("endpoint %0d: the stop met the running segment", e));
      check_eq(refs[e].answers.size(), 4, $sformatf("endpoint %0d reference answers", e));
      if (refs[e].answers.size() == 4) begin
        a = refs[e].answers[1];
        b = refs[e].answers[2];
        for (int w = 1; w < RESP_WORDS; w++) begin
          check_eq(a[w], b[w], $sformatf("endpoint %0d reference %s of the READs around the stop",
                                         e, resp_name(w)));
        end
      end
    end
    lb_expect_status('1, 7'(1) << LB_ST_ABORTED_BIT, '1, "after the stop");
    drain_responses(packets);
    check_eq(packets, 4 * NUM_EPS, "answers after the stop");
    expect_no_answers_left();
    sync_all();
    core_compare();
  endtask

  // The first CAPTURE with header hdr that entered endpoint e after cycle t
  function automatic int lb_capture_after(input int e, input word_t hdr,
                                          input longint unsigned t);
    foreach (lb_pkts[e][k]) begin
      if (lb_pkts[e][k].first > t && lb_pkts[e][k].hdr == hdr && lb_pkts[e][k].flits == 2) begin
        return k;
      end
    end
    return -1;
  endfunction

  // The CONFIG packet open at endpoint e after cycle t
  function automatic int lb_config_after(input int e, input longint unsigned t);
    pkt_hdr_t h;
    foreach (lb_pkts[e][k]) begin
      h = pkt_hdr_t'(lb_pkts[e][k].hdr);
      if (lb_pkts[e][k].last > t && h.ptype == PKT_CONFIG) return k;
    end
    return -1;
  endfunction

  // First cycle with scan enable low at endpoint e after cycle t
  function automatic longint unsigned lb_low_after(input int e, input longint unsigned t);
    foreach (lb_low_runs[e][i]) if (lb_low_runs[e][i].first > t) return lb_low_runs[e][i].first;
    return LB_NONE;
  endfunction

  // Answers that reached the hub's ring input after cycle t, against the
  // reference, which must have given exactly these
  function automatic void lb_ring_answers(input longint unsigned t, input string what);
    resp_t       exp_r;
    int unsigned ep;
    foreach (lb_answers[i]) begin
      ep = lb_answers[i].ep;
      check(lb_answers[i].cycle > t,
            $sformatf("endpoint %0d: answer at the hub at cycle %0d, before cycle %0d %s", ep,
                      lb_answers[i].cycle, t, what));
      if (ep >= NUM_EPS || refs[ep].answers.size() == 0) begin
        check(1'b0, $sformatf("unexpected answer from endpoint %0d %s", ep, what));
        continue;
      end
      exp_r = refs[ep].answers[0];
      refs[ep].answers.delete(0);
      for (int w = 0; w < RESP_WORDS; w++) begin
        check_eq(lb_answers[i].words[w], exp_r[w],
                 $sformatf("endpoint %0d answer %s %s", ep, resp_name(w), what));
      end
    end
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(refs[e].answers.size(), 0, $sformatf("endpoint %0d answers missing %s", e, what));
      refs[e].answers.delete();
    end
  endfunction

  // The software lock in the middle of a segment gates the core pins in the
  // cycle it rises and aborts the segment; power-on reset unlocks, a
  // continue is refused and a new segment passes
  task automatic t_lbist_lock();
    logic [31:0]     status;
    logic [31:0]     v;
    logic            err;
    longint unsigned t_lock;
    int              n1;
    int unsigned     count;
    lb_event_t       ev;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    stall_pct = 0;
    axi_knobs(60, 30, 80, 80);
    count = 8;
    bcast_setup(64, 300, 6);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 300, 0, $urandom % 3, $urandom % 3, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), count, lb_random_mask(5)),
                  lb_ctrl(1, 1)));
    n1 = ops.size();
    p_nsync('1);
    p_end();
    load_program();
    mon_clear();
    lb_mon_clear();
    lb_mon_on = 1'b1;
    start_at(MAIN_PC);
    wait_mid_lbist(300, 300 + 300 + $urandom % (300 * (count - 2)));
    apb_wr(ra(BLOCK_GLOBAL, GLB_LOCK), 32'h2);
    for (int n = 0; lock !== 1'b1; n++) begin
      @(negedge clk);
      if (n > 1000) begin
        fail("o_lock never rises after the software lock");
        finish_test();
      end
    end
    wait_cycles(3000);
    t_lock = lb_lock_cycle;
    $display("INFO %s: lock high at cycle %0d, endpoint 0 at shift %0d", test_name, t_lock,
             core_shifts[0]);
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(lb_locked_active[e], 0, $sformatf("endpoint %0d core pins active while locked", e));
    end
    apb_rd(ra(BLOCK_GLOBAL, GLB_LOCK), v);
    check_eq(v, 32'h3, "LOCK after the software lock");

    // Each segment as far as the pins went before the lock
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(lb_ctrl_seen[e].size(), 1, $sformatf("endpoint %0d LB_CTRL pairs at the port", e));
      if (lb_ctrl_seen[e].size() != 1) continue;
      ev = lb_planned(e, count);
      void'(lb_observe(e, lb_ctrl_seen[e][0].cycle, ev, LB_CUT, t_lock, t_lock - 1));
    end
    lb_mon_on = 1'b0;

    // The READ behind the start is held, and the lock abort answers it
    apply_ops(n1, -1);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].do_read(ops[n1].mask, ops[n1].tag);
      refs[e].lb_lock_abort();
    end
    $display("INFO %s: %0d answers at the hub after the lock abort", test_name, lb_answers.size());
    lb_ring_answers(t_lock, "after the lock abort");
    core_compare();

    // Power-on reset, then a refused continue and a new segment
    pulse_reset(RST_POR, n1, n1, MAIN_PC, err);
    check_eq(err, 1'b1, "START in the first cycle after power-on reset refused");
    wait_unlocked();
    for (int e = 0; e < NUM_EPS; e++) begin
      good[e].reset();
      good[e].st = refs[e].st;
      good[e].xm = refs[e].xm;
    end
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 300, 1, 1, 1, 0);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), 2, '0), lb_ctrl(0, 0)));
    p_nsync_drain('1);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), 2, '0), lb_ctrl(1, 1)));
    p_nsync('1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();
    lb_run_main(status);
    finish_run(status);
    lb_check_whole('1, ends, starts);
    for (int e = 0; e < NUM_EPS; e++) begin
      check(refs[e].lb_events.size() == 2 && refs[e].lb_events[0].outcome == LB_REFUSED,
            $sformatf("endpoint %0d: the continue after power-on reset is refused", e));
    end
  endtask

  // Waits until endpoint 0 is inside a load of a segment of loads of len
  // shifts, at least min_shifts into the run
  task automatic wait_mid_lbist(input int unsigned len, input longint unsigned min_shifts);
    longint unsigned start = cycle;
    while (core_shifts[0] < min_shifts || (core_shifts[0] % len) < len / 5
           || (core_shifts[0] % len) > 4 * len / 5) begin
      @(negedge clk);
      if (cycle - start > 100_000) begin
        fail("endpoint 0 never reaches the middle of a load");
        finish_test();
      end
    end
  endtask

  // Functional or power-on reset alone in a segment. The chains keep the
  // shifts made; the START set up in the release cycle runs a program whose
  // continue is refused, whose READ finds the LBIST words cleared, and whose
  // new segment passes. Power-on reset relocks the quadrant, so its START is
  // refused and the program starts once the lifecycle read has unlocked it.
  task automatic t_lbist_reset(input comp_rst_e kind);
    logic [31:0]     status;
    logic            err;
    int              n1;
    int unsigned     pc2;
    int unsigned     count;
    int unsigned     packets;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    stall_pct = $urandom % 10;
    axi_knobs(60, 30, 80, 80);
    count = 8;
    bcast_setup(64, 300, 6);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 300, 0, $urandom % 3, $urandom % 3, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), count, lb_random_mask(5)),
                  lb_ctrl(1, 1)));
    n1 = ops.size();
    p_nsync('1);
    p_end();

    // Second program: reset values, so the registers are written again, and
    // the sync tag starts from zero
    pc2 = here();
    void'(a_fsel(0));
    for (int e = 0; e < NUM_EPS; e++) begin
      good[e].reset();
      good[e].known = 1'b0;
    end
    tag_next = 1;
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_LB_CTRL), lb_ctrl(0, 0)));
    p_nsync_drain('1);
    p_config_ep(DEST_BROADCAST, 0, 64, 300, $urandom % 2, 1, 1, 0);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), 3, '0), lb_ctrl(1, 1)));
    p_nsync('1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();

    load_program();
    mon_clear();
    lb_mon_clear();
    lb_mon_on = 1'b1;
    start_at(MAIN_PC);
    wait_mid_lbist(300, 300 + 300 + $urandom % (300 * (count - 2)));
    lb_pulse_reset(kind, n1, pc2, err);
    if (kind == RST_FUNC) begin
      check_eq(err, 1'b0, "START in the first cycle after functional reset");
    end else begin
      check_eq(err, 1'b1, "START in the first cycle after power-on reset refused");
      wait_unlocked();
      check_eq(lb_answers.size(), 0, "answers at the hub after power-on reset");
      start_at(pc2);
    end
    wait_stop(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1, n1 + 1);
    apply_ops(ops.size(), -1, n1 + 1);
    for (int e = 0; e < NUM_EPS; e++) begin
      check(refs[e].lb_events.size() == 2 && refs[e].lb_events[0].outcome == LB_REFUSED,
            $sformatf("endpoint %0d: the continue after the reset is refused", e));
      check_eq(refs[e].answers[0][RESP_LB_STATUS], 32'h1 << LB_ST_REFUSED_BIT,
               $sformatf("endpoint %0d reference LB_STATUS after the reset", e));
    end
    drain_responses(packets);
    expect_no_answers_left();
    sync_all();
    core_compare();
    lb_check_whole('1, ends, starts);
  endtask

  // Functional or power-on reset at a negative edge in a segment; the
  // reference takes the first n1 ops and the shifts the pins made, and is
  // compared with the chains. An APB START at pc is set up in the release
  // cycle. Power-on reset also resets the TAP, which then reads IDCODE from
  // the first TCK edge that follows TMS.
  task automatic lb_pulse_reset(input comp_rst_e kind, input int n1, input int unsigned pc,
                                output logic err);
    lb_event_t       ev;
    longint unsigned t_reset;
    string           what;
    what = (kind == RST_FUNC) ? "functional reset" : "power-on reset";
    @(negedge clk);
    if (kind == RST_FUNC) rst_n = 1'b0;
    else por_n = 1'b0;
    t_reset = cycle;
    $display("INFO %s: %s at cycle %0d, endpoint 0 at shift %0d", test_name, what, cycle,
             core_shifts[0]);
    check_eq(lb_answers.size(), 0, "answers at the hub before the reset, with the READ held");
    wait_cycles(3);
    apply_ops(n1, -1);
    for (int e = 0; e < NUM_EPS; e++) begin
      check_eq(lb_ctrl_seen[e].size(), 1, $sformatf("endpoint %0d LB_CTRL pairs at the port", e));
      if (lb_ctrl_seen[e].size() != 1) continue;
      ev = refs[e].lb_events[0];
      void'(lb_observe(e, lb_ctrl_seen[e][0].cycle, ev, LB_CUT, cycle, t_reset - 1));
      refs[e].lb_abort();
      refs[e].answers.delete();
    end
    core_compare();
    for (int e = 0; e < NUM_EPS; e++) refs[e].reset();
    wait_cycles($urandom % 30);
    @(negedge clk);
    mon_clear();
    lb_mon_clear();
    fork
      if (kind == RST_FUNC) rst_n = 1'b1;
      else por_n = 1'b1;
      u_apb.write(ra(BLOCK_PROC, PROC_CTRL), (32'(pc) << CTRL_PC_LSB) | 32'h1, err);
      if (kind == RST_POR) lb_idcode_first(1'b1, what);
    join
    $display("INFO %s: reset released, START answered at cycle %0d", test_name, cycle);
  endtask

  // IDCODE scan that leaves Test-Logic-Reset at the first TCK edge that
  // follows TMS. After TRST or power-on reset the first two edges hold the
  // state whatever TMS is, so they are clocked with TMS high.
  task automatic lb_idcode_first(input bit held, input string what);
    logic [63:0] tdo;
    u_jtag.state = TAP_TEST_LOGIC_RESET;
    if (held) u_jtag.clock_n(1'b1, 2);
    u_jtag.dr_scan(0, 32, '0, tdo);
    check_eq(tdo[31:0], kd_ref_pkg::idcode(2'd1), $sformatf("IDCODE right after %s", what));
  endtask

  task automatic lb_regacc_scan(input logic write, input logic [15:0] addr,
                                output kd_ref_pkg::regacc_capture_t cap);
    logic [63:0] tdo;
    u_jtag.dr_scan(0, REGACC_W, 64'(kd_ref_pkg::regacc_pack(write, addr, '0)), tdo);
    cap = kd_ref_pkg::regacc_unpack(tdo[REGACC_W-1:0]);
  endtask

  task automatic lb_select_regacc();
    logic [7:0] captured;
    u_jtag.ir_scan(0, 8'(IR_REGACC), captured);
    check_eq(captured, 8'(IR_CAPTURE_VALUE), "Capture-IR value");
    u_jtag.idle(2);
  endtask

  // TRST, or five TMS highs, alone in a segment. A REGACC read done before
  // the reset leaves its answer in the host view, which the reset must
  // clear. After the reset an IDCODE scan leaves Test-Logic-Reset at the
  // first TCK edge that follows TMS, an APB read starts in the first i_clk
  // cycle after the reset ends, and REGACC reads the processor still
  // running. The segment must run whole and its held READ must carry the
  // reference signature.
  task automatic t_lbist_tap(input bit trst);
    logic [31:0]     status;
    logic [31:0]     v;
    logic [31:0]     id;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    longint unsigned t_reset;
    longint unsigned t_release;
    longint unsigned t_done;
    int unsigned     count;
    string           what;
    logic [NUM_EPS-1:0] clean;
    kd_ref_pkg::regacc_capture_t cap;
    what  = trst ? "TRST" : "Test-Logic-Reset";
    stall_pct = $urandom % 10;
    axi_knobs(60, 30, 80, 80);
    count = 32;
    bcast_setup(64, 300, 6);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 300, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    void'(p_lbist(DEST_BROADCAST, 0, 0, lb_regs(lb_seed(), count, lb_random_mask(5)),
                  lb_ctrl(1, 1)));
    p_nsync('1);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();
    load_program();
    mon_clear();
    lb_mon_clear();
    lb_mon_on = 1'b1;
    start_at(MAIN_PC);

    // The boot's power-on reset holds the TAP in Test-Logic-Reset for two
    // TCK edges, which the BFM has not clocked yet
    u_jtag.assume_reset();

    // A REGACC read whose answer waits in the host view. The read before it
    // shows that without a reset the next capture finds the answer.
    apb_rd(ra(BLOCK_GLOBAL, GLB_ID), id);
    lb_select_regacc();
    lb_regacc_scan(1'b0, ra(BLOCK_GLOBAL, GLB_ID), cap);
    check(!cap.busy, "first REGACC read of ID taken");
    u_jtag.idle(8);
    lb_regacc_scan(1'b0, ra(BLOCK_GLOBAL, GLB_ID), cap);
    check(!cap.busy && cap.done && !cap.error,
          $sformatf("REGACC capture before %s: busy %0b done %0b error %0b", what, cap.busy,
                    cap.done, cap.error));
    check_eq(cap.rdata, id, "REGACC read of ID before the reset");
    u_jtag.idle(8);
    wait_mid_lbist(300, 600 + $urandom % 1200);

    // The reset
    @(negedge clk);
    t_reset = cycle;
    $display("INFO %s: %s at cycle %0d, endpoint 0 at shift %0d", test_name, what, cycle,
             core_shifts[0]);
    if (trst) begin
      // Driven here rather than by the BFM's TRST task, which clocks a third
      // edge with TMS high and so delays the first access by one TCK
      u_jtag.o_trst_n = 1'b0;
      wait_cycles(20 + $urandom % 20);
      @(negedge clk);
      u_jtag.o_trst_n = 1'b1;
      t_release = cycle;
      fork
        apb_rd(ra(BLOCK_PROC, PROC_STATUS), v);
        lb_idcode_first(1'b1, what);
      join
    end else begin
      u_jtag.tlr_reset();
      fork
        lb_idcode_first(1'b0, what);
        begin
          @(posedge tck);
          t_release = cycle;
          apb_rd(ra(BLOCK_PROC, PROC_STATUS), v);
        end
      join
    end
    check_eq(v[2:0], PROC_RUNNING, $sformatf("APB PROC_STATUS right after %s", what));

    // The host view was cleared, and REGACC reaches the running processor
    lb_select_regacc();
    lb_regacc_scan(1'b0, ra(BLOCK_PROC, PROC_STATUS), cap);
    check(!cap.busy && !cap.done && !cap.error && !cap.overrun && cap.rdata == '0,
          $sformatf("REGACC capture after %s: busy %0b done %0b error %0b overrun %0b rdata 0x%08h",
                    what, cap.busy, cap.done, cap.error, cap.overrun, cap.rdata));
    u_jtag.idle(8);
    lb_regacc_scan(1'b0, ra(BLOCK_GLOBAL, GLB_ID), cap);
    check(cap.done && !cap.error, $sformatf("REGACC read of PROC_STATUS after %s answered", what));
    check_eq(cap.rdata[2:0], PROC_RUNNING, $sformatf("REGACC PROC_STATUS after %s", what));
    t_done = cycle;
    $display("INFO %s: reset released at cycle %0d, TAP accesses done at cycle %0d", test_name,
             t_release, t_done);

    wait_stop(status);
    finish_run(status);
    lb_check_whole('1, ends, starts);

    // The reset and the accesses after it fell inside every segment
    for (int e = 0; e < NUM_EPS; e++) begin
      check(starts[e] != 0 && starts[e] < t_reset && t_done < ends[e],
            $sformatf("endpoint %0d: segment from cycle %0d to %0d does not hold the %s and the accesses (cycles %0d to %0d)",
                      e, starts[e], ends[e], what, t_reset, t_done));
    end

    // Defect-free cores pass the compare
    for (int e = 0; e < NUM_EPS; e++) clean[e] = refs[e].defects.size() == 0;
    lb_expect_status(clean, (7'(1) << LB_ST_DONE_BIT) | (7'(1) << LB_ST_PASS_BIT),
                     (7'(1) << LB_ST_DONE_BIT) | (7'(1) << LB_ST_PASS_BIT) | (7'(1) << LB_ST_ABORTED_BIT),
                     $sformatf("after %s", what));
  endtask

  // A continue after a compressed SHIFT between two segments gives the
  // signature of one segment of the same total P, and runs in the
  // compressed mode
  task automatic t_lbist_continue();
    logic [31:0]     status;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    int unsigned     p1;
    int unsigned     p2;
    word_t           seed;
    slice_t          mask;
    word_t           sig1;
    word_t           sig2;
    word_t           one;
    ep_ref           c;
    word_q_t         pairs;
    stall_pct = $urandom % 10;
    axi_knobs(60, 30, 80, 80);
    p1   = 1 + $urandom % 4;
    p2   = 1 + $urandom % 4;
    seed = lb_seed();
    mask = lb_random_mask(8);
    bcast_setup(64, 150, 8);
    p_begin();
    p_config_ep(DEST_BROADCAST, 0, 64, 150, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_shift(DEST_BROADCAST, 0, 1, 0, 0, 1, 100);
    sig1 = p_lbist(DEST_BROADCAST, 0, 0, lb_regs(seed, p1, mask), lb_ctrl(1, 1));
    p_nsync_drain('1);

    // Compressed SHIFTs against the last load, then the continue
    p_mode(DEST_BROADCAST, 0, 1, 1 + $urandom % 8, $urandom % 8);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 1, 1, 1, 0, 90);
    p_shift_comp(DEST_BROADCAST, 0, 1, 1, 0, 1, 0, 0, 100);
    p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_LB_COUNT), 32'(p2)));
    c = good[0].clone();
    c.config_pair(32'(EP_REG_LB_COUNT), 32'(p1 + p2));
    one = c.lb_predict(1'b1, p1 + p2);
    pairs.delete();
    sig2 = p_lbist(DEST_BROADCAST, 0, 0, pairs, lb_ctrl(0, 1));
    check_eq(sig2, one, "reference: two segments give the signature of one of the same P");
    p_nsync('1);
    p_mode(DEST_BROADCAST, 0, 0, 1, 0);
    p_shift(DEST_BROADCAST, 0, 1, 1, 1, 1, 80);
    p_end();
    $display("INFO %s: P %0d then %0d, signatures 0x%08h and 0x%08h", test_name, p1, p2, sig1,
             sig2);
    lb_run_main(status);
    finish_run(status);
    lb_check_whole('1, ends, starts);
    for (int e = 0; e < NUM_EPS; e++) begin
      c = refs[e].clone();
      c.lb_reset();
      c.lb_seed = seed;
      c.lb_mask = mask;
      check_eq(refs[e].lb_misr, c.lb_predict(1'b1, p1 + p2),
               $sformatf("endpoint %0d reference MISR against one segment of P %0d", e, p1 + p2));
      check_eq(refs[e].lb_total, p1 + p2, $sformatf("endpoint %0d reference pattern total", e));
    end
  endtask

  // 32 endpoints, 64 chains of len, count patterns from one broadcast CONFIG:
  // every segment end against its start pair, and the 32 answers in the
  // empty response FIFO against the last segment end
  task automatic t_perf_lbist(input int unsigned len, input int unsigned count);
    logic [31:0]     status;
    logic [31:0]     v;
    longint unsigned ends [NUM_EPS];
    longint unsigned starts [NUM_EPS];
    longint unsigned limit_seg;
    longint unsigned limit_ans;
    longint unsigned worst_seg;
    longint unsigned worst_dep;
    longint unsigned last_end;
    longint unsigned last_ans;
    int              worst_ep;
    int unsigned     c_len;
    int unsigned     dead;
    int unsigned     seen;
    logic [NUM_EPS-1:0] answered;
    word_q_t         pairs;
    stall_pct = 0;
    axi_knobs(200, 50, 50, 60);
    dead = 2;
    bcast_setup(64, len, 4);
    apb_rd(ra(BLOCK_NET, NET_RSP_LEVEL), v);
    check_eq(v[9:0], 0, "RSP_LEVEL before the segments");
    p_begin();
    pairs.delete();
    pairs.push_back(32'(EP_REG_CHAINS));
    pairs.push_back(32'd64);
    pairs.push_back(32'(EP_REG_LENGTH));
    pairs.push_back(32'(len));
    pairs.push_back(32'(EP_REG_CAPMODE));
    pairs.push_back(32'h0);
    pairs.push_back(32'(EP_REG_DEAD));
    pairs.push_back(32'(dead));
    pairs.push_back(32'(EP_REG_CTRL));
    pairs.push_back(32'h3);
    pairs = {pairs, lb_regs(lb_seed(), count, '0)};
    void'(p_lbist(DEST_BROADCAST, 0, 0, pairs, lb_ctrl(1, 1)));
    p_nsync('1);
    p_end();
    lb_run_main(status);
    expect_halt(status, MAIN_HALT);
    wait_quiet();
    check_links(ops.size(), -1);
    apply_ops(ops.size(), -1);
    lb_check_whole('1, ends, starts);

    // Segment time against its own start pair. The snapshot of the held READ
    // is not visible at the ports, so the end is bounded by the departure of
    // the answer header from the endpoint's ring output, which is later.
    c_len     = 2 * dead + 1;
    limit_seg = longint'(count + 1) * len + longint'(count) * (c_len + 4) + 64;
    worst_seg = 0;
    worst_ep  = 0;
    worst_dep = 0;
    last_end  = 0;
    for (int e = 0; e < NUM_EPS; e++) begin
      longint unsigned depart;
      if (lb_win_depart[e].size() != 1 || ends[e] == 0) begin
        check(1'b0, $sformatf("endpoint %0d: no measured segment end", e));
        continue;
      end
      depart = lb_win_depart[e][0];
      if (depart == LB_NONE) continue;
      if (depart - starts[e] > worst_seg) begin
        worst_seg = depart - starts[e];
        worst_ep  = e;
      end
      if (depart - ends[e] > worst_dep) worst_dep = depart - ends[e];
      if (ends[e] > last_end) last_end = ends[e];
    end
    $display("PERF_LBIST segment: worst endpoint %0d answers %0d cycles after its start pair entered (cycle %0d), limit (P+1)L + P(C+4) + 64 = %0d",
             worst_ep, worst_seg, starts[worst_ep], limit_seg);
    $display("PERF_LBIST segment: sequence end to answer departure at most %0d cycles, endpoint 0 %0d cycles",
             worst_dep, (lb_win_depart[0].size() == 1) ? lb_win_depart[0][0] - ends[0] : 0);
    check(worst_seg <= limit_seg, $sformatf("segment time %0d above the limit %0d", worst_seg,
                                            limit_seg));

    // Answers, each counted in the cycle its last flit enters the hub
    seen     = 0;
    last_ans = 0;
    answered = '0;
    foreach (lb_answers[i]) begin
      seen++;
      if (lb_answers[i].ep < NUM_EPS) answered[lb_answers[i].ep] = 1'b1;
      if (lb_answers[i].cycle > last_ans) last_ans = lb_answers[i].cycle;
    end
    check_eq(seen, NUM_EPS, "answers at the hub ring input");
    check(&answered, $sformatf("endpoints answered at the hub ring input 0x%08h", answered));
    limit_ans = NUM_EPS * (RESP_WORDS + 1) + 128;
    $display("PERF_LBIST answers: all %0d in the response FIFO %0d cycles after the last segment end (cycle %0d), limit 32 x 12 + 128 = %0d",
             seen, (last_ans >= last_end) ? last_ans - last_end : 0, last_end, limit_ans);
    check(last_ans <= last_end + limit_ans,
          $sformatf("answers complete %0d cycles after the last segment end, limit %0d",
                    last_ans - last_end, limit_ans));
    $display("PERF_LBIST 64 chains of %0d, P %0d, stuck-at with D %0d (C %0d), 32 endpoints",
             len, count, dead, c_len);
    drain_responses(seen);
    expect_no_answers_left();
    sync_all();
    core_compare();
  endtask

  // Field use: the program waits on a sync input for each of three idle
  // slots and runs one segment in each by broadcast CONFIG (start, then two
  // continues), while SHIFT packets serve the endpoints outside the LBIST
  // set. Endpoints outside the set keep LB_COUNT at zero, so they refuse.
  task automatic t_lbist_field();
    logic [31:0]        status;
    logic [NUM_EPS-1:0] set;
    logic [NUM_EPS-1:0] rest;
    longint unsigned    ends [NUM_EPS];
    longint unsigned    starts [NUM_EPS];
    longint unsigned    slot_rise [3];
    int unsigned        lens [NUM_EPS];
    int unsigned        counts [3];
    int unsigned        total;
    int unsigned        in_set;
    word_t              seed;
    slice_t             mask;
    word_t              sig;
    word_t              one;
    ep_ref              c;
    word_q_t            pairs;
    stall_pct = $urandom % 10;
    axi_knobs(80, 40, 70, 70);
    set    = lb_random_set(16, 28);
    rest   = ~set;
    in_set = lowest(set);
    for (int e = 0; e < NUM_EPS; e++) lens[e] = 300;
    setup_cores(lens);
    for (int e = 0; e < NUM_EPS; e++) begin
      refs[e].chains_planned = set[e] ? 64 : 16;
      if (($urandom % NUM_EPS) < 6) add_defects(e, 1 + $urandom % 2);
    end
    setup_cores_defects();
    set_group(3, set);
    set_group(4, rest);
    seed  = lb_seed();
    mask  = lb_random_mask(6);
    total = 0;
    for (int k = 0; k < 3; k++) begin
      counts[k] = 4 + $urandom % 4;
      total += counts[k];
    end
    p_begin();
    void'(a_li32(7, 32'd400_000));
    p_config_ep(DEST_BROADCAST, 0, 64, 300, $urandom % 2, $urandom % 3, $urandom % 3, 1);
    p_config(DEST_GROUP, 4, pair(32'(EP_REG_CHAINS), 32'd16));
    p_shift(DEST_GROUP, 3, 1, 0, 0, 1, 100);
    p_shift(DEST_GROUP, 4, 1, 0, 0, 1, 100);
    pairs = lb_regs(seed, counts[0], mask);
    p_config(DEST_GROUP, 3, pairs);
    for (int k = 0; k < 3; k++) begin
      void'(a_syncw(LB_SYNC_PIN, 1'b1, 7));
      if (k > 0) p_config(DEST_GROUP, 3, pair(32'(EP_REG_LB_COUNT), 32'(counts[k])));
      pairs.delete();
      sig = lb_signature(in_set, pairs, k == 0);
      if (k == 2) begin
        c = good[in_set].clone();
        c.config_pair(32'(EP_REG_LB_SEED), seed);
        one = c.lb_predict(1'b1, total);
        check_eq(sig, one, "reference: three segments give the signature of one of the same P");
        sig = one;
      end
      p_config(DEST_GROUP, 3, pair(32'(EP_REG_LB_EXPECT), sig));
      p_config(DEST_BROADCAST, 0, pair(32'(EP_REG_LB_CTRL), lb_ctrl(k == 0, 1)));
      p_shift(DEST_GROUP, 4, 1, 1, 1, 1, 80);
      p_shift(DEST_GROUP, 4, 1, 1, 0, 1, 80);
      p_nsync_drain('1);
      void'(a_synco(4'(1) << LB_SYNC_PIN, 4'(1) << LB_SYNC_PIN));
      void'(a_syncw(LB_SYNC_PIN, 1'b0, 7));
      void'(a_synco(4'(1) << LB_SYNC_PIN, 4'h0));
      $display("INFO %s: slot %0d, P %0d, expected signature 0x%08h", test_name, k, counts[k],
               sig);
    end
    p_shift(DEST_GROUP, 3, 1, 1, 1, 1, 80);
    p_end();
    $display("INFO %s: LBIST set 0x%08h, total P %0d", test_name, set, total);

    // Three idle slots, each held until the program reports its segment done
    lb_mon_clear();
    lb_mon_on = 1'b1;
    load_program();
    mon_clear();
    start_at(MAIN_PC);
    fork
      for (int k = 0; k < 3; k++) begin
        wait_cycles(500 + $urandom % 3000);
        @(negedge clk);
        sync_in[LB_SYNC_PIN] = 1'b1;
        slot_rise[k] = cycle;
        wait_sync_out(1'b1);
        @(negedge clk);
        sync_in[LB_SYNC_PIN] = 1'b0;
        wait_sync_out(1'b0);
      end
      wait_stop(status);
    join
    finish_run(status);
    lb_check_whole(set, ends, starts);
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!set[e]) continue;
      check_eq(refs[e].lb_total, total, $sformatf("endpoint %0d reference pattern total", e));
      if (lb_ctrl_seen[e].size() != 3) continue;
      for (int k = 0; k < 3; k++) begin
        check(lb_ctrl_seen[e][k].cycle > slot_rise[k],
              $sformatf("endpoint %0d segment %0d begins before its idle slot", e, k));
      end
    end
    lb_expect_status(rest, 7'(1) << LB_ST_REFUSED_BIT, '1, "outside the LBIST set");

    // The endpoints outside the set shift while the segments run
    if (lb_win_start[in_set].size() == 3) begin
      for (int k = 0; k < 3; k++) begin
        longint unsigned during = 0;
        longint unsigned from;
        longint unsigned upto;
        for (int e = 0; e < NUM_EPS; e++) begin
          if (!rest[e]) continue;
          foreach (lb_shift_runs[e][i]) begin
            from = lb_shift_runs[e][i].first;
            upto = from + lb_shift_runs[e][i].len - 1;
            if (from < lb_win_start[in_set][k]) from = lb_win_start[in_set][k];
            if (upto > lb_win_end[in_set][k]) upto = lb_win_end[in_set][k];
            if (upto >= from) during += upto - from + 1;
          end
        end
        $display("INFO %s: slot %0d, %0d shifts outside the LBIST set during the segment of endpoint %0d",
                 test_name, k, during, in_set);
        check(during != 0, $sformatf("slot %0d: no shift outside the LBIST set during the segment",
                                     k));
      end
    end else begin
      check(1'b0, $sformatf("endpoint %0d: %0d whole segments, expected 3", in_set,
                            lb_win_start[in_set].size()));
    end
  endtask

  task automatic wait_sync_out(input logic level);
    longint unsigned start = cycle;
    while (sync_out[LB_SYNC_PIN] !== level) begin
      @(negedge clk);
      if (cycle - start > 400_000) begin
        fail($sformatf("sync output %0d never goes to %0b", LB_SYNC_PIN, level));
        finish_test();
      end
    end
  endtask
