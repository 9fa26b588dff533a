// =============================================================================
// tb_kd_scan_ep_lbist.sv : scan endpoint logic BIST unit test
// =============================================================================

module tb_kd_scan_ep_lbist;

  import kd_pkg::*;
  import tb_far_pkg::*;
  import kd_comp_ref_pkg::*;
  import kd_lbist_ref_pkg::*;

  localparam int          EP_ID     = 13;
  localparam int unsigned WATCHDOG  = 60_000_000;
  localparam string       BENCH     = "tb_kd_scan_ep_lbist";
  localparam longint      NEVER     = 64'h3FFF_FFFF_FFFF_FFFF;
  localparam int          XFER_KEEP = 8192;
  localparam int          GAP_PCT   = 10;
  localparam int          READY_PCT = 70;

`define FAR_LBIST
  `include "tb_kd_scan_ep_harness.svh"

  // ===========================================================================
  // Core capture for the reference model
  // ===========================================================================
  // The reference calls the core model's own capture function, so defects,
  // inversions and unknown draws are the ones the core applies
  class far_capture_c extends lb_core_c;
    bit x_en;
    int id;
    bit pol;
    virtual function void capture(ref lb_chains_a st, ref lb_chains_a xs, input int pattern,
                                  input int pulse, input bit last);
      int none [$];
      u_core.capture_array_x(st, xs, st.size(), x_en, id + pattern, pol, pulse, last, none,
                             none, none, none);
    endfunction
  endclass

  // ===========================================================================
  // Logic BIST reference, in stream order
  // ===========================================================================
  lb_ep_c       lb;
  far_capture_c capture_cb;
  bit           lb_active = 1'b0;
  lb_seg_t      cur_seg;
  lb_result_c   cur_res;
  bit [31:0]    held_tags [$];
  int           seg_count = 0;

  // Set by a test around a start or continue pair
  bit           lb_force_locked = 1'b0;
  bit           start_from_idle = 1'b0;
  bit           seg_x_en = 1'b0;
  bit           seg_pol = 1'b0;
  int           seg_id = 0;

  // Port to parser latency of a flit into an idle endpoint, and READ tag
  // word at the port to answer header on the ring, both measured once
  int           lin_cal = -1;
  int           ans_cal = -1;

  function automatic void lb_pull();
    lb.status = r_lb_status;
    lb.fail   = r_lb_fail;
    lb.misr   = r_lb_misr;
    lb.total  = r_lb_patterns;
  endfunction

  function automatic void lb_push();
    r_lb_status   = lb.status;
    r_lb_fail     = lb.fail;
    r_lb_misr     = lb.misr;
    r_lb_patterns = lb.total;
  endfunction

  function automatic longint lmin(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint lmax(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // ===========================================================================
  // Segment monitor
  // ===========================================================================
  bit          mon_on = 1'b0;
  bit          mon_idle = 1'b0;
  longint      mon_plan_t0 = -1;
  bit          prev_scan_en = 1'b0;
  bit          mon_waits = 1'b0;
  int unsigned mon_flit = 0;
  longint      mon_t_data = -1;
  longint      mon_t0 = -1;
  longint      mon_cut = NEVER;
  longint      mon_lock = NEVER;
  longint      mon_last = 0;
  longint      mon_fin = 0;
  bit          mon_auto_fin = 1'b0;
  int          mon_shifts = 0;
  int          mon_want_shifts = 0;
  lb_seg_t     mon_seg;
  lb_result_c  mon_res;
  bit          check_ready = 1'b0;
  int          ready_low = 0;

  longint      xfer_cycle [XFER_KEEP];
  int unsigned xfers_seen = 0;
  longint      hdr_cycles [$];
  bit          hdr_in_pkt = 1'b0;

  // Cycle n = 0 of the capture sequence that holds relative cycle t, or -1
  function automatic longint capture_start(lb_seg_t seg, longint t);
    longint period;
    longint r;
    int     c;
    if (t < 2) return -1;
    c      = lb_seg_cap_len(seg);
    period = seg.l + c + 1;
    r      = (t - 2) % period;
    if ((t - 2) / period < seg.p && r >= seg.l && r < seg.l + c) return t - (r - seg.l);
    return -1;
  endfunction

  // Shifts in relative cycles before t
  function automatic int shifts_before(lb_seg_t seg, longint t);
    int n;
    n = 0;
    for (int q = 0; q <= seg.p; q++) begin
      longint first;
      first = lb_shift_cycle(seg, q, 0);
      if (t <= first) break;
      n += (t - first >= seg.l) ? seg.l : int'(t - first);
    end
    return n;
  endfunction

  function automatic lb_pins_t mon_expect(longint t);
    lb_pins_t w;
    w.shift_en   = 1'b0;
    w.cap_en     = 1'b0;
    w.scan_en    = 1'b1;
    w.scan_known = 1'b1;
    w.shift      = -1;
    if (t <= 0) begin
      w.scan_known = 1'b0;
      return w;
    end
    if (t >= mon_lock) begin
      w.scan_en = 1'b0;
      return w;
    end
    if (t > mon_cut) begin
      longint cs;
      cs = capture_start(mon_seg, t);
      if (cs < 0 || cs > mon_cut) return w;
    end
    return lb_pins(mon_seg, t);
  endfunction

  function automatic void mon_step();
    longint   t;
    lb_pins_t want;
    if (mon_t_data < 0) begin
      if (xfers_seen <= mon_flit) return;
      mon_t_data = xfer_cycle[mon_flit % XFER_KEEP];
    end
    if (cycle <= mon_t_data) return;
    // Cycle 0 is found from the first shift, two cycles later, because the
    // parser's latency behind the input FIFO is the design's own. A lock in
    // cycle 0 to 2 leaves no shift, so those cases use the planned cycle 0.
    if (mon_t0 < 0) begin
      if (mon_plan_t0 >= 0 && mon_lock <= 2) begin
        mon_t0 = mon_plan_t0;
      end else if (shift_en) begin
        mon_t0 = cycle - 2;
        if (!prev_scan_en) fail($sformatf("segment %0d: scan enable low in cycle 1", seg_count));
        if (mon_plan_t0 >= 0 && mon_t0 != mon_plan_t0) begin
          fail($sformatf("test bug: segment %0d began in cycle %0d, planned %0d", seg_count,
                         mon_t0, mon_plan_t0));
        end
        if (mon_idle && lin_cal >= 0 && mon_t0 != mon_t_data + lin_cal) begin
          $display("NOTE segment %0d: start data word to cycle 0 took %0d cycles, %0d when calibrated",
                   seg_count, mon_t0 - mon_t_data, lin_cal);
        end
      end else begin
        if (cap_en && mon_idle) fail("capture pulse before the first shift of a segment");
        if (cycle > mon_t_data + 400) begin
          fail("segment never shifted");
          mon_on = 1'b0;
          if (lb_active) finalize_abort(0, 0, 1'b0);
        end
        return;
      end
    end
    t    = cycle - mon_t0;
    want = mon_expect(t);
    if (shift_en !== want.shift_en || cap_en !== want.cap_en ||
        (want.scan_known && scan_en !== want.scan_en)) begin
      fail($sformatf("segment %0d cycle %0d: shift_en %0d scan_en %0d cap_en %0d, want %0d %0d %0d",
                     seg_count, t, shift_en, scan_en, cap_en, want.shift_en, want.scan_en,
                     want.cap_en));
    end
    if (shift_en) begin
      if (want.shift_en && scan_in !== mon_res.sin[want.shift]) begin
        fail($sformatf("segment %0d shift %0d (cycle %0d): chain inputs %h, want %h", seg_count,
                       want.shift, t, scan_in, mon_res.sin[want.shift]));
      end
      mon_shifts++;
    end
    if (check_ready && t >= 1 && t <= lmin(mon_cut, lb_end_cycle(mon_seg)) && !in_ready) begin
      ready_low++;
    end
    if (mon_auto_fin && t == mon_fin) begin
      finalize_done();
    end
    if (t >= mon_last) begin
      if (mon_shifts != mon_want_shifts) begin
        fail($sformatf("segment %0d made %0d shifts, want %0d", seg_count, mon_shifts,
                       mon_want_shifts));
      end
      mon_on = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    // The bench stops the monitor at a reset, because the first packet
    // after it can arm the monitor in the same time step as reset ends
    if (!rst_n) begin
      hdr_in_pkt = 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        xfer_cycle[xfers_seen % XFER_KEEP] = cycle;
        xfers_seen++;
      end
      if (ring_out_valid && ring_out_ready) begin
        if (!hdr_in_pkt) begin
          if (is_own_hdr(ring_out_flit)) hdr_cycles.push_back(cycle);
          hdr_in_pkt = !(ring_out_flit.last || ring_out_flit.abort);
        end else if (ring_out_flit.last || ring_out_flit.abort) begin
          hdr_in_pkt = 1'b0;
        end
      end
      if (mon_on) mon_step();
      prev_scan_en = scan_en;
    end
  end

  // ===========================================================================
  // Stream-order handling of pairs and READs
  // ===========================================================================
  function automatic void push_held();
    foreach (held_tags[i]) ref_snapshot(held_tags[i]);
    held_tags.delete();
  endfunction

  // A segment that runs to its end
  function automatic void finalize_done();
    if (!lb_active) return;
    if (in_q.size() != 0 || in_valid) begin
      fail("test bug: packets still queued near the end of a segment");
    end
    lb_pull();
    lb.finish(cur_res);
    lb_push();
    r_state = cur_res.chains;
    r_gold  = new[r_l];
    r_xs    = new[r_l];
    for (int p = 0; p < r_l; p++) begin
      r_gold[p] = r_state[p];
      r_xs[p]   = '0;
    end
    r_known = 1'b1;
    push_held();
    lb_active = 1'b0;
  endfunction

  // A segment ended by a stop or the lock after n shifts reached the core
  // and caps capture sequences applied their first pulse; the expected
  // shifts and loads beyond them are withdrawn from the tail of the queues
  function automatic void finalize_abort(int n, int caps, bit by_lock);
    int drop;
    lb_pull();
    lb.abort(cur_res, n);
    lb_push();
    if (by_lock) r_abort = 1'b1;
    if (check_chain_inputs) begin
      drop = cur_res.shifts() - n;
      for (int i = 0; i < drop && sin_q.size() != 0; i++) begin
        void'(sin_q.pop_back());
        void'(sout_q.pop_back());
        void'(soutx_q.pop_back());
        void'(soutv_q.pop_back());
      end
    end
    for (int i = 0; i < cur_seg.p - caps && u_core.chk_enable.size() != 0; i++) begin
      void'(u_core.chk_enable.pop_back());
      void'(u_core.chk_state.pop_back());
      u_core.cancel_plan();
    end
    r_known         = 1'b0;
    mon_want_shifts = n;
    mon_auto_fin    = 1'b0;
    push_held();
    lb_active = 1'b0;
  endfunction

  // Unknown draws of the next segment in the reference capture
  function automatic void arm_capture();
    capture_cb.x_en = seg_x_en;
    capture_cb.id   = seg_id;
    capture_cb.pol  = seg_pol;
  endfunction

  // Start or continue pair taken while no segment runs
  function automatic void lb_begin(bit [31:0] ctrl);
    lb_seg_t seg;
    bit      ok;
    lb_pull();
    ok = lb.begin_seg(ctrl, r_locked || lb_force_locked, r_e, r_l, r_loc, r_dead, r_gap, seg);
    if (!ok) begin
      lb_push();
      return;
    end
    if (ctrl[LB_CTRL_START]) ref_clear_logs();
    lb_push();
    seg_count++;
    arm_capture();
    cur_seg   = seg;
    cur_res   = lb_run(seg, capture_cb);
    lb_active = 1'b1;
    if (cur_res.x_entered != 0) begin
      fail($sformatf("reference: %0d unknown bits reach the MISR", cur_res.x_entered));
    end

    // Loads the core model checks at each capture, and its plans
    for (int p = 1; p <= seg.p; p++) begin
      slice_t st [];
      int     none [$];
      st = new[seg.l];
      for (int j = 0; j < seg.l; j++) st[j] = cur_res.sin[(p - 1) * seg.l + j];
      u_core.expect_load(1'b1, st);
      u_core.expect_plan_x(seg_x_en, seg_id + p, seg_pol, none, none, none, none);
    end

    // Chain inputs and unload of every shift; load 0 unloads what the
    // chains held before
    if (check_chain_inputs) begin
      for (int s = 0; s < cur_res.shifts(); s++) begin
        sin_q.push_back(cur_res.sin[s]);
        if (s < seg.l) begin
          sout_q.push_back(r_known ? r_state[s] : '0);
          soutx_q.push_back(r_known ? r_xs[s] : '0);
          soutv_q.push_back(r_known);
        end else begin
          sout_q.push_back(cur_res.unload[s]);
          soutx_q.push_back(cur_res.unload_x[s]);
          soutv_q.push_back(1'b1);
        end
      end
    end
    r_known = 1'b0;

    mon_seg         = seg;
    mon_res         = cur_res;
    mon_flit        = cfg_data_flit;
    mon_idle        = start_from_idle;
    mon_plan_t0     = -1;
    mon_waits       = 1'b0;
    mon_t_data      = -1;
    mon_t0          = -1;
    mon_cut         = NEVER;
    mon_lock        = NEVER;
    mon_shifts      = 0;
    mon_want_shifts = cur_res.shifts();
    mon_last        = lb_end_cycle(seg) + 6;
    mon_fin         = lmax(2, lb_end_cycle(seg) - 5 - lmax(lin_cal, 0));
    mon_auto_fin    = 1'b1;
    ready_low       = 0;
    mon_on          = 1'b1;
  endfunction

  function automatic bit lb_on_pair(bit [31:0] idx, bit [31:0] data);
    bit legal;
    legal = ref_pair_legal(idx, data);
    if (!lb_active && mon_on && !mon_waits) begin
      fail("test bug: CONFIG pair queued while a segment winds down");
    end
    if (lb_active) begin
      if (!legal) begin
        r_fmt = 1'b1;
      end else if (idx == LB_REG_CTRL && data[LB_CTRL_STOP]) begin
        // The stop task ends the segment in the reference
      end else begin
        r_lb_status[LB_ST_BUSY] = 1'b1;
      end
      return 1'b1;
    end
    if (!legal) return 1'b0;
    if (idx >= LB_REG_SEED && idx <= LB_REG_MASK_HI) begin
      lb.write(idx, data);
      return 1'b1;
    end
    if (idx == LB_REG_CTRL) begin
      if (!data[LB_CTRL_STOP]) lb_begin(data);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit lb_on_read(bit [31:0] tag);
    if (!lb_active) return 1'b0;
    held_tags.push_back(tag);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Packets and timing helpers
  // ===========================================================================
  function automatic bit addressed(bit [31:0] mask);
    return mask[EP_ID];
  endfunction

  // A SHIFT that a running segment consumes whole: header length len, sent
  // payload words (len unless given, so that the packet can end early or run
  // past its length), an abort flit at word abort_at (or none)
  task automatic raw_shift(bit [31:0] mask, bit ks, bit ke, bit km, bit cap, int len,
                           int abort_at = -1, int sent = -1);
    if (sent < 0) sent = len;
    push_hdr(mk_hdr(PKT_SHIFT, ks, ke, km, cap, len), mask, sent == 0);
    for (int i = 0; i < sent; i++) begin
      bit ab;
      ab = (i == abort_at);
      in_q.push_back(mk_flit($urandom, (i == sent - 1) || ab, ab));
      if (ab) break;
    end
    if (addressed(mask) && lb_active) begin
      r_lb_status[LB_ST_BUSY] = 1'b1;
      if (abort_at >= 0 && abort_at < sent) r_abort = 1'b1;
    end else if (addressed(mask)) begin
      fail("test bug: raw SHIFT outside a segment");
    end
  endtask

  // CAPTURE, with len payload words that a running segment consumes
  task automatic raw_capture(bit [31:0] mask, int len = 0);
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, len), mask, len == 0);
    for (int i = 0; i < len; i++) in_q.push_back(mk_flit($urandom, i == len - 1));
    if (addressed(mask)) begin
      if (!lb_active) fail("test bug: raw CAPTURE outside a segment");
      r_lb_status[LB_ST_BUSY] = 1'b1;
    end
  endtask

  // CONFIG of an odd length, which fails its check and is ignored whole
  task automatic raw_config_odd(bit [31:0] words [$]);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, words.size()), dest_mask, words.size() == 0);
    foreach (words[i]) in_q.push_back(mk_flit(words[i], i == words.size() - 1));
    if (words.size() % 2 == 0) fail("test bug: CONFIG of an even length");
    r_fmt = 1'b1;
  endtask

  // READ that is never answered: an abort flit on its tag word, or a tag
  // word without last followed by one word too many
  task automatic raw_read_cut(bit by_abort);
    push_hdr(mk_hdr(PKT_READ, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    if (by_abort) begin
      in_q.push_back(mk_flit(tag_next++, 1'b0, 1'b1));
      r_abort = 1'b1;
    end else begin
      in_q.push_back(mk_flit(tag_next++, 1'b0));
      in_q.push_back(mk_flit($urandom, 1'b1));
      r_fmt = 1'b1;
    end
  endtask

  // CONFIG pairs to other endpoints only
  task automatic raw_config_other(bit [31:0] pairs [$]);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, pairs.size()), ~dest_mask, pairs.size() == 0);
    foreach (pairs[i]) in_q.push_back(mk_flit(pairs[i], i == pairs.size() - 1));
  endtask

  task automatic lb_regs(bit [31:0] seed_word, int count, bit [31:0] expect_sig,
                         slice_t mask);
    bit [31:0] p [$];
    p = '{LB_REG_SEED, seed_word, LB_REG_COUNT, 32'(count), LB_REG_EXPECT, expect_sig,
          LB_REG_MASK_LO, mask[31:0], LB_REG_MASK_HI, mask[63:32]};
    send_config(p);
  endtask

  task automatic lb_go(bit start, bit compare);
    cfg1(LB_REG_CTRL, lb_ctrl_word(start, !start, compare, 1'b0));
  endtask

  // A wait that does not end within WAIT_MAX cycles ends the run
  localparam int unsigned WAIT_MAX = 2_000_000;

  task automatic stuck(string what, int unsigned since);
    if (cycle - since > WAIT_MAX) begin
      $display("FAIL %s %s seed %0d: stuck waiting for %s at cycle %0d", BENCH, test_name, seed,
               what, cycle);
      $display("  queued %0d valid %0d ready %0d transfers %0d pops %0d start word %0d at %0d",
               in_q.size(), in_valid, in_ready, xfers_seen, in_pops, mon_flit, mon_t_data);
      $display("  segment %0d active %0d monitor %0d t0 %0d shifts %0d/%0d expected shifts %0d captures %0d in sequence %0d",
               seg_count, lb_active, mon_on, mon_t0, mon_shifts, mon_want_shifts, sin_q.size(),
               u_core.chk_enable.size(), u_core.in_seq);
      $fatal(1, "stuck");
    end
  endtask

  task automatic wait_hdr(int n);
    int unsigned since;
    since = cycle;
    while (hdr_cycles.size() <= n) begin
      @(posedge clk);
      stuck("an answer", since);
    end
  endtask

  task automatic wait_answers();
    int unsigned since;
    since = cycle;
    while (ans_words.size() != 0) begin
      @(posedge clk);
      stuck("the expected answers", since);
    end
  endtask

  // Nothing queued or in flight at the endpoint
  task automatic wait_quiet();
    int unsigned since;
    since = cycle;
    // A capture sequence cut by the lock ends only at the next rise of scan
    // enable, so the core model's sequence flag is waited for only when unlocked
    while (in_q.size() != 0 || in_valid || sin_q.size() != 0 || u_core.chk_enable.size() != 0 ||
           (u_core.in_seq && !u_core.seq_locked) || mon_on || lb_active) begin
      @(posedge clk);
      stuck("an idle endpoint", since);
    end
    repeat (16) @(posedge clk);
  endtask

  task automatic wait_ring_quiet();
    int unsigned since;
    since = cycle;
    while (ans_words.size() != 0 || ring_q.size() != 0 || pass_q.size() != 0 || mon_in_pkt ||
           ring_in_valid || ring_out_valid) begin
      @(posedge clk);
      stuck("a quiet ring", since);
    end
    repeat (4) @(posedge clk);
  endtask

  // Transfer of input flit number flit at the port
  task automatic wait_xfer(int unsigned flit);
    int unsigned since;
    since = cycle;
    while (xfers_seen <= flit) begin
      @(posedge clk);
      stuck("an input transfer", since);
    end
  endtask

  // Relative cycle t of the running segment, once the monitor has found it
  task automatic wait_seg_cycle(longint t);
    int unsigned since;
    since = cycle;
    while (mon_t0 < 0 || cycle < mon_t0 + t) begin
      @(posedge clk);
      stuck("a cycle of the segment", since);
    end
  endtask

  task automatic at_negedge(longint c);
    if (c <= longint'(cycle)) begin
      fail($sformatf("test bug: cycle %0d already passed at %0d", c, cycle));
      return;
    end
    do @(negedge clk); while (longint'(cycle) < c);
  endtask

  // Start or continue from an idle endpoint
  task automatic lb_go_idle(bit start, bit compare);
    wait_quiet();
    start_from_idle = 1'b1;
    lb_go(start, compare);
    start_from_idle = 1'b0;
  endtask

  // One segment from an idle endpoint, then its answer
  task automatic run_segment(bit start, bit compare);
    lb_go_idle(start, compare);
    lb_end();
    sync_read();
  endtask

  // Stimulus and ring at full rate, for cases timed to the cycle
  task automatic full_rate();
    wait_quiet();
    wait_ring_quiet();
    ring_ready_pct = 100;
    in_gap_pct     = 0;
  endtask

  task automatic normal_rate();
    ring_ready_pct = READY_PCT;
    in_gap_pct     = GAP_PCT;
  endtask

  task automatic set_lock(bit value);
    lock     <= value;
    r_locked = value;
  endtask

  // Start or continue pair pushed into an idle endpoint in the negedge of
  // cycle k with the input at full rate, so its data word crosses the port
  // in cycle k + 4 and the segment's cycle 0 is k + 4 + lin_cal
  task automatic lb_go_at(bit start, bit compare, output longint t0, output longint k);
    wait_quiet();
    in_gap_pct = 0;
    k = cycle + 2;
    at_negedge(k);
    start_from_idle = 1'b1;
    lb_go(start, compare);
    start_from_idle = 1'b0;
    t0 = k + 4 + lin_cal;
    if (lb_active) mon_plan_t0 = t0;
  endtask

  // The segment and its monitor are over, and the next packet reaches the
  // endpoint after the segment end
  task automatic lb_end();
    int unsigned since;
    since = cycle;
    while (lb_active || mon_on) begin
      @(posedge clk);
      stuck("the segment end", since);
    end
    if (check_ready && ready_low != 0) begin
      fail($sformatf("o_ready low in %0d cycles of a segment", ready_low));
    end
    repeat (2) @(posedge clk);
  endtask

  // Stop pair taken in absolute cycle x of a segment begun at t0; with_lock
  // raises i_lock in cycle x - 1, so the registered lock rises in cycle x
  task automatic lb_stop_abs(longint t0, longint x, bit with_lock, int hold = 30);
    int unsigned flit;
    longint      cut;
    longint      y;
    longint      cs;
    int          n;
    int          caps;
    if (!lb_active) fail("test bug: stop planned after the segment end");
    mon_auto_fin = 1'b0;
    at_negedge(x - lin_cal - 4);
    flit = in_pops + in_q.size() + 3;
    cfg1(LB_REG_CTRL, lb_ctrl_word(1'b0, 1'b0, 1'b0, 1'b1));
    cut  = x + 1 - t0;
    y    = with_lock ? x - 1 - t0 : NEVER;
    n    = shifts_before(cur_seg, lmin(cut + 1, y));
    caps = 0;
    for (int p = 1; p <= cur_seg.p; p++) begin
      cs = lb_capture_cycle(cur_seg, p);
      if (cs <= cut && cs + cur_seg.dead < y) caps++;
    end
    mon_cut   = cut;
    mon_lock  = y;
    mon_waits = 1'b1;
    cs        = capture_start(cur_seg, cut);
    if (with_lock) mon_last = y + 12;
    else if (cs >= 0) mon_last = cs + lb_seg_cap_len(cur_seg);
    else mon_last = cut + 1;
    finalize_abort(n, caps, with_lock);
    if (with_lock) begin
      at_negedge(x - 1);
      set_lock(1'b1);
    end
    wait_xfer(flit);
    if (xfer_cycle[flit % XFER_KEEP] != x - lin_cal) begin
      fail($sformatf("test bug: stop data word at the port in cycle %0d, planned %0d",
                     xfer_cycle[flit % XFER_KEEP], x - lin_cal));
    end
    if (with_lock) begin
      repeat (hold) @(posedge clk);
      @(negedge clk);
      set_lock(1'b0);
    end
  endtask

  // i_lock high from absolute cycle y for hold cycles, inside a segment
  // begun at t0, with a READ pushed as it rises when read_at_lock is set.
  // Nothing follows until the lock has been low for 20 cycles, so the pins
  // are watched over the whole lock.
  task automatic lb_lock_abs(longint t0, longint y, int hold, bit read_at_lock,
                             output int unsigned read_flit);
    int caps;
    int n;
    if (!lb_active) fail("test bug: lock planned after the segment end");
    mon_auto_fin = 1'b0;
    n    = shifts_before(cur_seg, y - t0);
    caps = 0;
    for (int p = 1; p <= cur_seg.p; p++) begin
      if (lb_capture_cycle(cur_seg, p) + cur_seg.dead < y - t0) caps++;
    end
    mon_lock = y - t0;
    mon_last = y - t0 + hold + 15;
    finalize_abort(n, caps, 1'b1);
    at_negedge(y);
    set_lock(1'b1);
    read_flit = in_pops + in_q.size() + 2;
    if (read_at_lock) send_read(tag_next++);
    repeat (hold) @(posedge clk);
    @(negedge clk);
    set_lock(1'b0);
    repeat (20) @(posedge clk);
  endtask

  // Reset in the middle of traffic, with the bench's own state
  task automatic lb_reset();
    reset_in_traffic();
    if (scan_en !== 1'b0 || shift_en !== 1'b0 || cap_en !== 1'b0 || scan_in !== '0) begin
      fail($sformatf("core outputs in reset: scan_en %b shift_en %b cap_en %b chain inputs %h",
                     scan_en, shift_en, cap_en, scan_in));
    end
    lb.reset();
    lb_active = 1'b0;
    held_tags.delete();
    mon_on     = 1'b0;
    xfers_seen = in_pops;
    u_core.clear_defects();
    u_core.clear_unknowns();
  endtask

  task automatic setup(int e, int l, bit loc, int gap, int dead);
    bit [31:0] p [$];
    sync_read();
    wait_quiet();
    u_core.clear_defects();
    u_core.clear_unknowns();
    u_core.set_length(l);
    u_core.set_timing(dead, gap, loc);
    p = '{32'h0, 32'(e), 32'h1, 32'(l), 32'h2, {16'd0, 8'(gap), 7'd0, loc}, 32'h3, 32'(dead)};
    send_config(p);
    r_known = 1'b0;
  endtask

  // Segment record of p patterns under mask with the registers as they stand
  function automatic lb_seg_t seg_of(int p, slice_t mask, bit [31:0] g0, bit [31:0] misr0,
                                     bit [31:0] total0);
    lb_seg_t seg;
    seg.e      = r_e;
    seg.l      = r_l;
    seg.p      = p;
    seg.loc    = r_loc;
    seg.dead   = r_dead;
    seg.gap    = r_gap;
    seg.mask   = mask;
    seg.g0     = g0;
    seg.misr0  = misr0;
    seg.total0 = total0;
    return seg;
  endfunction

  function automatic bit [31:0] rand_seed();
    bit [31:0] s;
    s = $urandom;
    if (s == 0) s = 32'h1;
    return s;
  endfunction

  // Chains, length and capture timing, then a random seed, p patterns, no
  // expected signature and the session mask
  task automatic lb_setup(int e, int l, bit loc, int gap, int dead, int p, slice_t mask,
                          output lb_seg_t seg);
    setup(e, l, loc, gap, dead);
    lb_regs(rand_seed(), p, 0, mask);
    seg = seg_of(p, mask, lb.seed, 0, 0);
  endtask

  function automatic slice_t rand_mask(int e, int pct);
    slice_t m;
    m = '0;
    for (int c = 0; c < 64; c++) begin
      if ($urandom_range(99) < pct) m[c] = 1'b1;
    end
    return m;
  endfunction

  // Model of a segment with the registers as they stand, without running it
  function automatic lb_result_c predict(bit [31:0] g0, int p, slice_t mask, bit [31:0] misr0,
                                         bit [31:0] total0);
    arm_capture();
    return lb_run(seg_of(p, mask, g0, misr0, total0), capture_cb);
  endfunction

  function automatic void expect_status(string what, bit [6:0] want);
    if (last_answer[RESP_LB_STATUS] != 32'(want)) begin
      fail($sformatf("%s: LB_STATUS %h, want %h", what, last_answer[RESP_LB_STATUS], want));
    end
  endfunction

  // ===========================================================================
  // Calibration
  // ===========================================================================
  // The two latencies that the endpoint specification leaves to the design
  // are measured once: a READ into an idle endpoint, and a start into an
  // idle endpoint anchored on its first shift. A second start then checks
  // that cycle 0 comes back at the same place.
  task automatic calibrate();
    int unsigned flit;
    int          n_hdr;
    setup(1, 1, 1'b0, 0, 0);
    full_rate();
    repeat (4) @(posedge clk);
    flit  = in_pops + in_q.size() + 2;
    n_hdr = hdr_cycles.size();
    send_read(tag_next++);
    wait_hdr(n_hdr);
    ans_cal = int'(hdr_cycles[n_hdr] - xfer_cycle[flit % XFER_KEEP]);

    lb_regs(32'h1234_5678, 1, 0, '0);
    lb_go_idle(1'b1, 1'b0);
    lb_end();
    lin_cal = int'(mon_t0 - mon_t_data);
    sync_read();
    run_segment(1'b1, 1'b0);
    if (mon_t0 - mon_t_data != lin_cal) begin
      fail($sformatf("second start into an idle endpoint: cycle 0 %0d cycles after its data word, first %0d",
                     mon_t0 - mon_t_data, lin_cal));
    end
    $display("LATENCY start data word to cycle 0: %0d, READ tag word to answer header: %0d",
             lin_cal, ans_cal);
    if (lin_cal < 1 || lin_cal > 40 || ans_cal < 1) begin
      $display("FAIL %s %s seed %0d: latencies out of range, nothing else can be timed", BENCH,
               test_name, seed);
      $fatal(1, "calibration");
    end
    normal_rate();
  endtask

  // ===========================================================================
  // lbist_sig
  // ===========================================================================
  int sig_segments = 0;
  int sig_runs = 0;

  // One test of total p patterns split into parts segments. Bit 0 of
  // variant selects launch-off-capture and bit 1 a session mask, so that
  // consecutive runs take all four.
  task automatic sig_run(int e, int l, int p, int parts, bit big_timing, int variant);
    bit          loc;
    int          gap;
    int          dead;
    slice_t      mask;
    bit [31:0]   seed_word;
    int          sizes [$];
    int          left;
    lb_result_c  part;
    lb_result_c  whole;
    bit [31:0]   misr;
    bit [31:0]   total;
    bit [31:0]   state;
    loc  = variant[0];
    gap  = big_timing ? 255 : $urandom_range(3);
    dead = big_timing ? 255 : $urandom_range(3);
    setup(e, l, loc, gap, dead);
    if ($urandom_range(3) == 0) set_mode(1'($urandom), $urandom_range(1, 8), $urandom_range(63));
    mask      = variant[1] ? rand_mask(e, 25) : '0;
    if (variant[1] && e >= 2) begin
      if ((mask & emask(e)) == '0) mask[$urandom_range(e - 1)] = 1'b1;
      if ((mask & emask(e)) == emask(e)) mask[$urandom_range(e - 1)] = 1'b0;
    end
    seed_word = rand_seed();
    seg_x_en  = 1'b0;
    if (parts > p) parts = p;
    left = p;
    for (int i = 0; i < parts; i++) begin
      int s;
      s = (i == parts - 1) ? left : $urandom_range(1, left - (parts - 1 - i));
      sizes.push_back(s);
      left -= s;
    end

    misr  = 0;
    total = 0;
    state = seed_word;
    foreach (sizes[i]) begin
      bit        compare;
      bit [31:0] expect_sig;
      part       = predict(state, sizes[i], mask, misr, total);
      compare    = 1'($urandom);
      expect_sig = part.signature ^ (($urandom_range(3) == 0) ? (32'd1 << $urandom_range(31)) : 0);
      lb_regs(seed_word, sizes[i], expect_sig, mask);
      if ($urandom_range(1)) lb_go_idle(i == 0, compare);
      else lb_go(i == 0, compare);
      lb_end();
      sync_read();
      if (cur_res.signature != part.signature) fail("reference: split prediction differs");
      misr  = part.signature;
      total = part.total;
      state = part.saved;
      sig_segments++;
    end

    // The split test gives the signature and total of one segment
    whole = predict(seed_word, p, mask, 0, 0);
    if (whole.signature != misr || whole.total != total) begin
      fail($sformatf("reference: %0d segments give %h/%0d, one segment %h/%0d", sizes.size(),
                     misr, total, whole.signature, whole.total));
    end
    if (last_answer[RESP_LB_MISR] != whole.signature ||
        last_answer[RESP_LB_PATTERNS] != whole.total) begin
      fail($sformatf("E %0d L %0d P %0d in %0d segments: MISR %h total %0d, one segment %h %0d",
                     e, l, p, sizes.size(), last_answer[RESP_LB_MISR],
                     last_answer[RESP_LB_PATTERNS], whole.signature, whole.total));
    end
    sig_runs++;
  endtask

  // One pattern on two chains of the largest L, with compare and a READ
  // held from the start. The answer and its cycle are checked against the
  // segment sequence as well as against the model.
  task automatic sig_long_chains();
    localparam int L = 65535;
    localparam int P = 1;
    localparam int C = 1;
    lb_result_c want;
    bit [31:0]  seed_word;
    int         n_hdr;
    int         shifts;
    longint     t0;
    longint     k;
    longint     e;
    setup(2, L, 1'b0, 0, 0);
    seed_word = rand_seed();
    seg_x_en  = 1'b0;
    want      = predict(seed_word, P, '0, 0, 0);
    lb_regs(seed_word, P, want.signature, '0);
    full_rate();
    shifts = u_core.shift_count;
    n_hdr  = hdr_cycles.size();
    lb_go_at(1'b1, 1'b1, t0, k);
    if (!lb_active) fail("start of two chains of 65535 refused in the reference");
    send_read(tag_next++);
    e = P * (L + C + 1) + L + 5;
    if (lb_end_cycle(cur_seg) != e) begin
      fail($sformatf("reference: end cycle %0d, want %0d", lb_end_cycle(cur_seg), e));
    end
    lb_end();
    wait_hdr(n_hdr);
    wait_answers();

    // End cycle and answer words
    if (mon_t0 != t0) fail($sformatf("L %0d: cycle 0 at %0d, planned %0d", L, mon_t0, t0));
    if (hdr_cycles[n_hdr] != t0 + e + (ans_cal - lin_cal)) begin
      fail($sformatf("L %0d: held READ answered in cycle %0d of the segment, want the end %0d plus %0d",
                     L, hdr_cycles[n_hdr] - t0, e, ans_cal - lin_cal));
    end
    if (last_answer[RESP_TAG] != 32'(tag_next - 1)) begin
      fail($sformatf("L %0d: answer tag %h, want the held READ %h", L, last_answer[RESP_TAG],
                     tag_next - 1));
    end
    expect_status("two chains of 65535", 7'b100_0101);
    if (last_answer[RESP_LB_PATTERNS] != P || last_answer[RESP_LB_MISR] != want.signature) begin
      fail($sformatf("L %0d: LB_PATTERNS %0d LB_MISR %h, want %0d and %h", L,
                     last_answer[RESP_LB_PATTERNS], last_answer[RESP_LB_MISR], P, want.signature));
    end
    if (u_core.shift_count != shifts + (P + 1) * L) begin
      fail($sformatf("L %0d: %0d shifts reached the core, want %0d", L,
                     u_core.shift_count - shifts, (P + 1) * L));
    end
    normal_rate();
    sig_runs++;
    sig_segments++;
  endtask

  task automatic test_sig(int quick);
    int e_list [7] = '{1, 2, 31, 32, 33, 63, 64};
    int l_list [6] = '{1, 2, 31, 32, 33, 1000};
    int variant;
    variant = 0;
    foreach (e_list[ie]) begin
      foreach (l_list[il]) begin
        for (int p = 1; p <= 3; p++) begin
          if (quick && (ie + il + p) % 4 != 0) continue;
          sig_run(e_list[ie], l_list[il], p, $urandom_range(1, 3), 1'b0, variant++);
        end
      end
    end

    // P of 100 on a subset, split in one to three segments
    foreach (e_list[ie]) begin
      foreach (l_list[il]) begin
        if (!(ie inside {0, 3, 6}) || !(il inside {0, 4, 5})) continue;
        if (quick && !(ie == 6 && il == 4)) continue;
        sig_run(e_list[ie], l_list[il], 100, $urandom_range(1, 3), 1'b0, variant++);
      end
    end

    // Longest capture sequence, the largest P on one-bit chains and the
    // largest L on two chains
    sig_run(33, 31, 3, 2, 1'b1, 3);
    if (!quick) sig_run(64, 1, 65535, 1, 1'b0, $urandom_range(3));
    if (!quick) sig_long_chains();
    $display("SIG %0d tests in %0d segments equal the model bit for bit, split and whole",
             sig_runs, sig_segments);
  endtask

  // ===========================================================================
  // lbist_config
  // ===========================================================================
  // Nothing shifts after a refused pair: the chain input monitor fails on
  // a shift nobody expects, and the count is checked once the READ returns
  task automatic refuse_check(string what, int shifts = -1);
    sync_read();
    if (!last_answer[RESP_LB_STATUS][LB_ST_REFUSED] || last_answer[RESP_LB_STATUS][LB_ST_CONT]) begin
      fail($sformatf("%s: not refused", what));
    end
    if (shifts >= 0 && u_core.shift_count != shifts) fail($sformatf("%s: shifted", what));
  endtask

  task automatic lb_refused(string what, bit start, bit compare);
    int shifts;
    wait_quiet();
    shifts = u_core.shift_count;
    lb_go(start, compare);
    refuse_check(what, shifts);
  endtask

  // Each word alone at register idx sets the format error
  task automatic expect_illegal(string name, bit [31:0] idx, bit [31:0] words [$]);
    foreach (words[i]) begin
      clear_logs();
      cfg1(idx, words[i]);
      sync_read();
      if (!last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) begin
        fail($sformatf("%s %h without format error", name, words[i]));
      end
    end
  endtask

  task automatic test_config();
    bit [31:0]  bad [$];
    lb_result_c want;
    lb_seg_t    seg;
    longint     t0;
    longint     k;

    // Reset values: answer words zero, seed and count zero refuse a start
    lb_reset();
    sync_read();
    expect_status("after reset", '0);
    setup(5, 9, 1'b0, 0, 1);
    lb_refused("start with reset registers", 1'b1, 1'b0);

    // Each refusal of its own
    clear_logs();
    lb_regs(32'h0, 3, 0, '0);
    lb_refused("start with seed zero", 1'b1, 1'b1);
    clear_logs();
    lb_regs(rand_seed(), 0, 0, '0);
    lb_refused("start with P zero", 1'b1, 1'b0);
    clear_logs();
    lb_regs(rand_seed(), 2, 0, '0);
    lb_refused("continue after reset", 1'b0, 1'b0);
    sync_read();
    if (last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) fail("refusal set the format error");

    // Legal words of every register take no format error
    clear_logs();
    lb_regs($urandom, 65535, $urandom, {$urandom, $urandom});
    lb_regs($urandom, 1, $urandom, {$urandom, $urandom});
    cfg1(LB_REG_CTRL, lb_ctrl_word(0, 0, 0, 1));
    sync_read();
    if (last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) fail("legal LBIST words set the format error");
    if (last_answer[RESP_LB_STATUS] != 0) fail("stop with no segment changed the status");

    // Illegal LB_COUNT and LB_CTRL words: format error, nothing stored or begun
    lb_regs(rand_seed(), 2, 0, '0);
    for (int b = 16; b < 32; b++) bad.push_back(32'd1 << b | 32'd7);
    expect_illegal("LB_COUNT", LB_REG_COUNT, bad);
    bad = '{32'h0, 32'h3, 32'h4, 32'h7, 32'h9, 32'hA, 32'hB, 32'hC, 32'hD, 32'hE, 32'hF, 32'h10,
            32'h11, 32'h12, 32'h8000_0001, 32'h0001_0002, 32'h0000_0105};
    expect_illegal("LB_CTRL", LB_REG_CTRL, bad);

    // A completed segment: DONE and CONT, PASS then FAIL by compare
    clear_logs();
    want = predict(lb.seed, 2, '0, 0, 0);
    cfg1(LB_REG_EXPECT, want.signature);
    run_segment(1'b1, 1'b1);
    expect_status("passing segment", 7'b100_0101);
    cfg1(LB_REG_EXPECT, ~want.signature);
    run_segment(1'b1, 1'b1);
    expect_status("failing segment", 7'b100_1001);
    if (!last_answer[RESP_STATUS][RESP_ST_FAIL_BIT]) fail("failing compare without STATUS bit 0");

    // Continue is accepted while CONT is set, with its own MISR start
    run_segment(1'b0, 1'b0);
    expect_status("continued segment", 7'b100_0001);

    // Start while locked, then a continue after the refusal
    wait_quiet();
    set_lock(1'b1);
    repeat (3) @(posedge clk);
    lb_refused("continue while locked", 1'b0, 1'b0);
    lb_refused("start while locked", 1'b1, 1'b0);
    @(negedge clk);
    set_lock(1'b0);
    repeat (3) @(posedge clk);
    lb_refused("continue after a refused one", 1'b0, 1'b0);

    // A start clears REFUSED; an aborted segment then refuses a continue
    run_segment(1'b1, 1'b0);
    expect_status("start after refusals", 7'b100_0001);

    // Seed zero refuses only a start. The refused start clears CONT, keeps
    // DONE, the MISR, the pattern total and the format error of an illegal
    // pair before it.
    cfg1(LB_REG_SEED, 32'h0);
    run_segment(1'b0, 1'b0);
    expect_status("continue with seed zero", 7'b100_0001);
    cfg1(32'h0, 32'd0);
    lb_refused("start with seed zero after a segment", 1'b1, 1'b0);
    expect_status("start with seed zero after a segment", 7'b001_0001);
    if (!last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT] || last_answer[RESP_LB_MISR] == 0 ||
        last_answer[RESP_LB_PATTERNS] == 0) begin
      fail("refused start cleared the logs, the MISR or the pattern total");
    end
    cfg1(LB_REG_SEED, rand_seed());
    cfg1(LB_REG_COUNT, 40);
    setup(9, 30, 1'b0, 0, 0);
    wait_quiet();
    in_gap_pct = 0;
    lb_go_at(1'b1, 1'b0, t0, k);
    lb_stop_abs(t0, t0 + 300, 1'b0);
    lb_end();
    sync_read();
    expect_status("stopped segment", 7'b000_0010);
    lb_refused("continue after an aborted segment", 1'b0, 1'b0);
    sync_read();
    expect_status("continue after abort", 7'b001_0010);

    // CHAINS, LENGTH and the start in one packet: the segment uses the new
    // values
    begin
      bit [31:0] p [$];
      wait_quiet();
      u_core.set_length(17);
      p = '{32'h0, 32'd40, 32'h1, 32'd17, LB_REG_COUNT, 32'd2, LB_REG_CTRL,
            lb_ctrl_word(1, 0, 0, 0)};
      start_from_idle = 1'b1;
      send_config(p);
      start_from_idle = 1'b0;
      lb_end();
      sync_read();
      expect_status("start after CHAINS and LENGTH in one packet", 7'b100_0001);
    end

    // A start right behind a SHIFT with a long capture sequence waits for
    // it, and load 0 unloads what that capture took
    lb_setup(23, 19, 1'b1, 3, 40, 2, rand_mask(23, 20), seg);
    wait_quiet();
    begin
      int          seqs;
      int unsigned since;
      seqs = u_core.seq_count;
      send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
      since = cycle;
      while (sin_q.size() != 0) begin
        @(posedge clk);
        stuck("the last shift of the SHIFT", since);
      end
      lb_go(1'b1, 1'b0);
      if (u_core.seq_count != seqs) fail("test bug: capture sequence over before the start");
    end
    lb_end();
    sync_read();

    // A continue with other CHAINS and LENGTH loads the saved state into
    // the new chains
    setup(61, 7, 1'b0, 0, 2);
    lb_go(1'b0, 1'b0);
    lb_end();
    sync_read();
    expect_status("continue with other CHAINS and LENGTH", 7'b100_0001);
    in_gap_pct = 10;
  endtask

  // ===========================================================================
  // lbist_busy
  // ===========================================================================
  task automatic test_busy();
    bit [31:0] p [$];
    lb_seg_t   seg;
    int        words;
    int        shifts;
    lb_setup(8, 300, 1'($urandom), $urandom_range(2), $urandom_range(2), 6, rand_mask(8, 20), seg);
    wait_quiet();
    in_gap_pct  = 0;
    check_ready = 1'b1;
    lb_go_idle(1'b1, 1'b0);
    words = 3 * ((r_e * r_l + 31) / 32);

    // Addressed SHIFTs of every kind, wrong lengths, framing errors, an
    // abort, and CAPTUREs. None is checked, so the format error stays clear.
    raw_shift(dest_mask, 1, 1, 1, 1, words);
    raw_shift(dest_mask, 1, 0, 0, 0, 5);
    raw_shift(dest_mask, 0, 1, 1, 1, 0);
    raw_shift(dest_mask, 1, 1, 0, 1, 40, 17);
    raw_shift(dest_mask, 1, 1, 1, 0, words, -1, words - 9);
    raw_shift(dest_mask, 0, 1, 0, 1, 12, -1, 20);
    raw_capture(dest_mask);
    raw_capture(dest_mask, 3);

    // Other endpoints' packets and a broadcast
    raw_shift(~dest_mask, 1, 1, 1, 0, words);
    raw_capture(~dest_mask);
    raw_config_other('{LB_REG_CTRL, lb_ctrl_word(0, 0, 0, 1), 32'h4, 32'h1});
    raw_shift('1, 1, 1, 1, 1, words);
    lb_end();
    sync_read();
    if (!last_answer[RESP_LB_STATUS][LB_ST_BUSY] || last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT] ||
        !last_answer[RESP_STATUS][RESP_ST_ABORT_BIT]) begin
      fail("SHIFTs and CAPTUREs in a segment: want the busy and abort errors, no format error");
    end

    // A CONFIG of odd length holding a stop and a CHAINS pair is ignored
    // whole, with the format error and no busy error
    clear_logs();
    lb_go_idle(1'b0, 1'b0);
    raw_config_odd('{32'h0, 32'd3, LB_REG_CTRL, lb_ctrl_word(0, 0, 0, 1), LB_REG_CTRL});
    lb_end();
    sync_read();
    if (last_answer[RESP_LB_STATUS][LB_ST_BUSY] || !last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT] ||
        !last_answer[RESP_LB_STATUS][LB_ST_DONE]) begin
      fail("CONFIG of odd length in a segment: want the format error only and a complete segment");
    end

    // CONFIG pairs of every register, legal and illegal
    clear_logs();
    lb_go_idle(1'b0, 1'b0);
    p = '{32'h0, 32'd5, 32'h1, 32'd7, 32'h2, 32'h0000_0301, 32'h3, 32'd4, 32'h4, 32'd3,
          32'h5, comp_config_word(!r_mode, 2, 3), LB_REG_SEED, 32'h1111, LB_REG_COUNT, 32'd9,
          LB_REG_EXPECT, 32'hABCD, LB_REG_MASK_LO, 32'hFF, LB_REG_MASK_HI, 32'hFF,
          LB_REG_CTRL, lb_ctrl_word(1, 0, 0, 0), LB_REG_CTRL, lb_ctrl_word(0, 1, 1, 0)};
    send_config(p);
    p = '{32'h0, 32'd0, LB_REG_COUNT, 32'h0001_0000, LB_REG_CTRL, 32'h3, 32'hC, 32'd1};
    send_config(p);
    lb_end();
    check_ready = 1'b0;
    sync_read();
    if (!last_answer[RESP_LB_STATUS][LB_ST_BUSY] || !last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) begin
      fail("CONFIG pairs in a segment: want the busy and format errors");
    end

    // Nothing took effect: the old E and L, and the old LBIST registers
    shifts = u_core.shift_count;
    send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
    sync_read();
    if (u_core.shift_count != shifts + r_l) fail("a SHIFT after the busy segment lost");
    run_segment(1'b0, 1'b0);
    in_gap_pct = GAP_PCT;
  endtask

  // ===========================================================================
  // lbist_read
  // ===========================================================================
  task automatic test_read();
    longint     t0;
    longint     k;
    int         n_hdr;
    int         skipped_before;
    bit [31:0]  words_a [RESP_WORDS];
    bit [31:0]  words_b [RESP_WORDS];
    lb_seg_t    seg;
    lb_setup(16, 40, 1'b1, 1, 2, 3, rand_mask(16, 10), seg);
    full_rate();

    // A READ held over the segment and answered at its end
    n_hdr = hdr_cycles.size();
    lb_go_idle(1'b1, 1'b0);
    send_read(tag_next++);
    lb_end();
    wait_hdr(n_hdr);
    if (hdr_cycles[n_hdr] != mon_t0 + lb_end_cycle(mon_seg) + (ans_cal - lin_cal)) begin
      fail($sformatf("held READ answered in cycle %0d of the segment, want the end %0d plus %0d",
                     hdr_cycles[n_hdr] - mon_t0, lb_end_cycle(mon_seg), ans_cal - lin_cal));
    end
    sync_read();

    // A READ whose tag word is taken in the end cycle itself is answered
    // with that cycle's snapshot
    begin
      longint e;
      full_rate();
      lb_go_at(1'b1, 1'b0, t0, k);
      e = t0 + lb_end_cycle(cur_seg);
      at_negedge(e - lin_cal - 3);
      if (lb_active) fail("test bug: segment not complete in the reference before its end");
      n_hdr = hdr_cycles.size();
      send_read(tag_next++);
      lb_end();
      wait_hdr(n_hdr);
      if (hdr_cycles[n_hdr] != e + (ans_cal - lin_cal)) begin
        fail($sformatf("READ taken in the end cycle answered %0d cycles after it, want %0d",
                       hdr_cycles[n_hdr] - e, ans_cal - lin_cal));
      end
      sync_read();
    end

    // A newer READ replaces it and counts the merge; the snapshot shows
    // the busy error of a later SHIFT. READs cut by an abort or a framing
    // error are not held and replace nothing.
    clear_logs();
    wait_quiet();
    wait_ring_quiet();
    skipped_before = skipped;
    lb_go_idle(1'b0, 1'b0);
    send_read(tag_next++);
    send_read(tag_next++);
    raw_read_cut(1'b1);
    raw_read_cut(1'b0);
    raw_shift(dest_mask, 1, 0, 0, 0, 3);
    lb_end();
    wait_answers();
    if (skipped != skipped_before + 1) fail("newer held READ did not replace the older one");
    if (last_answer[RESP_STATUS][15:8] != 1 || !last_answer[RESP_LB_STATUS][LB_ST_BUSY]) begin
      fail("held snapshot without the merge count or the busy error");
    end
    if (!last_answer[RESP_STATUS][RESP_ST_ABORT_BIT] || !last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) begin
      fail("held snapshot without the abort and format errors of the cut READs");
    end

    // READ then stop, and stop then READ: the same words
    for (int order = 0; order < 2; order++) begin
      wait_quiet();
      wait_ring_quiet();
      lb_go_at(1'b1, 1'b0, t0, k);
      if (order == 0) send_read(tag_next++);
      lb_stop_abs(t0, t0 + 2 + 3 * 40 / 2, 1'b0);
      if (order == 1) send_read(tag_next++);
      lb_end();
      wait_answers();
      for (int w = 1; w < RESP_WORDS; w++) begin
        if (order == 0) words_a[w] = last_answer[w];
        else words_b[w] = last_answer[w];
      end
    end
    for (int w = 1; w < RESP_WORDS; w++) begin
      if (words_a[w] != words_b[w]) begin
        fail($sformatf("READ before and after a stop differ in word %0d: %h and %h", w,
                       words_a[w], words_b[w]));
      end
    end
    if (!words_a[RESP_LB_STATUS][LB_ST_ABORTED]) fail("stopped segment not ABORTED in the answer");
    normal_rate();
  endtask

  // Start timed to the cycle from an idle endpoint and ring, with a READ
  // held from the start when held is set
  task automatic lb_go_timed(bit held, output longint t0, output int n_hdr);
    longint k;
    full_rate();
    n_hdr = hdr_cycles.size();
    lb_go_at(1'b1, 1'b0, t0, k);
    if (held) send_read(tag_next++);
  endtask

  // ===========================================================================
  // lbist_stop
  // ===========================================================================
  // Stop with its data word in relative cycle x, a READ held before it and
  // packets queued right behind it
  task automatic stop_case(string what, longint x, bit held);
    longint      t0;
    int          n_hdr;
    longint      bound;
    longint      cs;
    int unsigned read_flit;
    longint      last_end;
    lb_go_timed(held, t0, n_hdr);
    lb_stop_abs(t0, t0 + x, 1'b0);

    // Without a held READ, one right behind the stop bounds the segment end
    // instead. The parser takes nothing until the cycle after the end, and
    // then its header, mask and tag words in turn.
    read_flit = in_pops + in_q.size() + 2;
    if (!held) send_read(tag_next++);

    // Behind the stop: a load with capture and a READ, which the parser
    // starts only after the segment end
    send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
    send_read(tag_next++);
    lb_end();
    sync_read();
    cs       = capture_start(cur_seg, x + 1);
    bound    = lmax(x + 1, (cs >= 0) ? cs + lb_seg_cap_len(cur_seg) - 1 : 0) + 4;
    last_end = t0 + bound;
    if (!held) last_end = lmax(last_end + 3, xfer_cycle[read_flit % XFER_KEEP] + lin_cal);
    if (hdr_cycles[n_hdr] > last_end + (ans_cal - lin_cal)) begin
      fail($sformatf("%s: segment end after cycle %0d", what, bound));
    end
    if (!last_answer[RESP_LB_STATUS][LB_ST_ABORTED] || last_answer[RESP_LB_STATUS][LB_ST_DONE]) begin
      fail($sformatf("%s: not aborted", what));
    end

    // Compare after the stop works, and a continue is refused
    begin
      comp_chains_a expv;
      comp_chains_a none;
      expv = r_state;
      send_shift(1, 1, 0, 0, rand_slices(r_l), expv, none);
    end
    lb_refused($sformatf("continue after %s", what), 1'b0, 1'b0);
    normal_rate();
  endtask

  task automatic test_stop();
    lb_seg_t seg;
    int      l;
    int      p;
    l = 50;
    p = 4;
    lb_setup(10, l, 1'b0, 0, 20, p, rand_mask(10, 20), seg);
    stop_case("stop in a load", lb_shift_cycle(seg, 2, 17) - 1, 1'b1);
    stop_case("stop in a capture sequence", lb_capture_cycle(seg, 2) + 10, 1'b1);
    stop_case("stop at the first cycle of a capture sequence", lb_capture_cycle(seg, 3) - 1,
              1'b0);
    stop_case("stop just before a capture sequence", lb_capture_cycle(seg, 3) - 2, 1'b0);
    stop_case("stop at the last shift", lb_shift_cycle(seg, p, l - 1) - 1, 1'b1);
    stop_case("stop after the last shift", lb_shift_cycle(seg, p, l - 1) + 1, 1'b0);
    stop_case("stop right behind the start", 4, 1'b0);

    // A stop in the cycle before the segment end aborts it; one in the end
    // cycle itself finds the segment complete
    stop_case("stop in the cycle before the end", lb_end_cycle(seg) - 1, 1'b1);
    begin
      longint      t0;
      longint      k;
      int unsigned flit;
      wait_quiet();
      lb_go_at(1'b1, 1'b0, t0, k);
      mon_waits = 1'b1;
      at_negedge(t0 + lb_end_cycle(seg) - lin_cal - 4);
      if (lb_active) fail("test bug: segment not complete in the reference before its end");
      flit = in_pops + in_q.size() + 3;
      cfg1(LB_REG_CTRL, lb_ctrl_word(0, 0, 0, 1));
      lb_end();
      sync_read();
      if (xfer_cycle[flit % XFER_KEEP] != t0 + lb_end_cycle(seg) - lin_cal) begin
        fail("test bug: stop for the segment end cycle off its place");
      end
      if (!last_answer[RESP_LB_STATUS][LB_ST_DONE] || last_answer[RESP_LB_STATUS][LB_ST_ABORTED] ||
          !last_answer[RESP_LB_STATUS][LB_ST_CONT]) begin
        fail("stop in the segment end cycle changed the segment");
      end
      run_segment(1'b0, 1'b0);
    end

    // Launch-off-capture, stop between the launch and capture pulses
    lb_setup(33, 20, 1'b1, 5, 3, 3, '0, seg);
    stop_case("stop between launch and capture", lb_capture_cycle(seg, 1) + 5, 1'b1);

    // Stop while idle does nothing
    wait_quiet();
    clear_logs();
    cfg1(LB_REG_CTRL, lb_ctrl_word(0, 0, 0, 1));
    sync_read();
    if (last_answer[RESP_STATUS][2:0] != 0 || last_answer[RESP_LB_STATUS][5:0] != 0) begin
      fail("stop while idle logged something");
    end
  endtask

  // ===========================================================================
  // lbist_lock
  // ===========================================================================
  function automatic void expect_lock_abort(string what);
    if (!last_answer[RESP_LB_STATUS][LB_ST_ABORTED] || !last_answer[RESP_STATUS][RESP_ST_ABORT_BIT]) begin
      fail($sformatf("%s: not aborted with the abort error", what));
    end
  endfunction

  // Without a held READ, a READ whose tag word reaches the parser after the
  // lock bounds the segment end instead: held, it is answered at the end,
  // and otherwise at once
  task automatic lock_case(string what, longint y, bit held);
    longint      t0;
    int          n_hdr;
    int unsigned read_flit;
    longint      last_end;
    clear_logs();
    lb_go_timed(held, t0, n_hdr);
    lb_lock_abs(t0, t0 + y, 25, !held, read_flit);
    lb_end();
    sync_read();
    last_end = t0 + y + 1 + 4;
    if (!held) last_end = lmax(last_end, xfer_cycle[read_flit % XFER_KEEP] + lin_cal);
    if (hdr_cycles[n_hdr] > last_end + (ans_cal - lin_cal)) begin
      fail($sformatf("%s: segment end more than 4 cycles after the registered lock", what));
    end
    expect_lock_abort(what);
    lb_refused($sformatf("continue after %s", what), 1'b0, 1'b0);
    normal_rate();
  endtask

  task automatic test_lock();
    lb_seg_t seg;
    longint  t0;
    longint  k;
    lb_setup(20, 40, 1'b0, 0, 12, 3, rand_mask(20, 15), seg);
    lock_case("lock in a load", lb_shift_cycle(seg, 1, 13), 1'b1);
    lock_case("lock in load 0", lb_shift_cycle(seg, 0, 3), 1'b0);
    lock_case("lock before a capture pulse", lb_capture_cycle(seg, 2) + 5, 1'b1);
    lock_case("lock after a capture pulse", lb_capture_cycle(seg, 1) + 15, 1'b0);
    lock_case("lock at the last shift", lb_shift_cycle(seg, 3, 39), 1'b1);
    lock_case("lock in the cycle the start is taken", 0, 1'b1);

    // Between the launch and capture pulses
    lb_setup(64, 25, 1'b1, 6, 4, 2, '0, seg);
    lock_case("lock between launch and capture", lb_capture_cycle(seg, 2) + 7, 1'b1);

    // Stop and registered lock in the same cycle
    wait_quiet();
    clear_logs();
    in_gap_pct = 0;
    lb_go_at(1'b1, 1'b0, t0, k);
    lb_stop_abs(t0, t0 + lb_shift_cycle(seg, 1, 10), 1'b1);
    send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
    lb_end();
    sync_read();
    expect_lock_abort("stop with the lock");

    // Start pair taken in the cycle the registered lock rises: refused
    wait_quiet();
    clear_logs();
    lb_force_locked = 1'b1;
    lb_go_at(1'b1, 1'b0, t0, k);
    lb_force_locked = 1'b0;
    at_negedge(k + 4 + lin_cal - 1);
    set_lock(1'b1);
    repeat (20) @(posedge clk);
    @(negedge clk);
    set_lock(1'b0);
    refuse_check("start as the registered lock rises");
    in_gap_pct = GAP_PCT;
  endtask

  // ===========================================================================
  // lbist_reset
  // ===========================================================================
  task automatic test_reset();
    lb_seg_t    seg;
    bit [31:0]  seed_word;
    bit [31:0]  p [$];

    // Reset in a segment, then a start as the first packet
    lb_setup(64, 200, 1'b0, 0, 1, 5, '0, seg);
    lb_go_idle(1'b1, 1'b0);
    wait_seg_cycle(500);
    lb_reset();
    seed_word = rand_seed();
    p = '{LB_REG_SEED, seed_word, LB_REG_COUNT, 32'd3, LB_REG_CTRL, lb_ctrl_word(1, 0, 1, 0)};
    start_from_idle = 1'b1;
    send_config(p);
    start_from_idle = 1'b0;
    lb_end();
    sync_read();
    if (!last_answer[RESP_LB_STATUS][LB_ST_DONE] || !last_answer[RESP_LB_STATUS][LB_ST_CONT]) begin
      fail("start as the first packet after reset did not complete");
    end

    // Reset in a segment, then a continue as the first packet
    lb_setup(7, 60, 1'b1, 1, 1, 4, '0, seg);
    lb_go_idle(1'b1, 1'b0);
    wait_seg_cycle(150);
    lb_reset();
    p = '{LB_REG_COUNT, 32'd3, LB_REG_CTRL, lb_ctrl_word(0, 1, 0, 0)};
    send_config(p);
    refuse_check("continue as the first packet after reset");
    if (last_answer[RESP_LB_MISR] != 0 || last_answer[RESP_LB_PATTERNS] != 0) begin
      fail("reset left the MISR or pattern total");
    end

    // Reset in a capture sequence, then a SHIFT as the first packet
    lb_setup(3, 10, 1'b0, 0, 100, 2, '0, seg);
    lb_go_idle(1'b1, 1'b0);
    wait_seg_cycle(lb_capture_cycle(seg, 1) + 30);
    if (!u_core.in_seq) fail("test bug: reset planned in a capture sequence falls outside it");
    lb_reset();
    send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
    sync_read();
    expect_status("SHIFT as the first packet after reset", '0);
  endtask

  // ===========================================================================
  // lbist_logs
  // ===========================================================================
  task automatic test_logs();
    lb_result_c   whole;
    comp_chains_a expv;
    comp_chains_a none;
    bit [31:0]    seed_word;
    slice_t       mask;
    int           p1;
    int           p2;

    // Scan logs with a fail, a format error and an abort error
    setup(12, 20, 1'b0, 0, 0);
    send_shift(1, 0, 0, 1, rand_slices(r_l), none, none);
    expv = r_state;
    expv[3][5] ^= 1'b1;
    send_shift(1, 1, 0, 1, rand_slices(r_l), expv, none);
    cfg1(32'h0, 32'd0);
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1, 1'b1));
    r_fmt   = 1'b1;
    r_abort = 1'b1;
    sync_read();
    if (last_answer[RESP_STATUS][2:0] != 3'b111 || last_answer[RESP_PATTERNS] == 0) begin
      fail("test bug: scan logs not set up");
    end

    // Start clears them and keeps the pattern counter
    seed_word = rand_seed();
    mask      = rand_mask(12, 30);
    lb_regs(seed_word, 3, 32'hDEAD_BEEF, mask);
    run_segment(1'b1, 1'b1);
    if (last_answer[RESP_STATUS][2:1] != 0 || last_answer[RESP_FAIL_COUNT] != 0 ||
        last_answer[RESP_CHAIN_LO] != 0 || last_answer[RESP_FIRST_LOC] != 0) begin
      fail("start did not clear the scan logs");
    end
    if (!last_answer[RESP_STATUS][RESP_ST_FAIL_BIT] || !last_answer[RESP_LB_STATUS][LB_ST_FAIL]) begin
      fail("failing compare without STATUS bit 0 and FAIL");
    end

    // CTRL clear logs clears the verdict, CONT survives and a continue is
    // accepted
    clear_logs();
    sync_read();
    expect_status("after CTRL clear", 7'b100_0000);
    if (last_answer[RESP_STATUS][RESP_ST_FAIL_BIT]) fail("CTRL clear left STATUS bit 0");
    run_segment(1'b0, 1'b1);

    // A mode change clears the verdict as well, and LBIST runs compressed
    set_mode(1'b1, 4, 2);
    sync_read();
    expect_status("after a mode change", 7'b100_0000);
    cfg1(32'h4, 32'h2);
    run_segment(1'b0, 1'b0);
    if (!last_answer[RESP_STATUS][3]) fail("compressed mode lost in the answer");

    // Continue after a compressed SHIFT between segments gives one segment
    // of the total
    setup(40, 24, 1'b1, 2, 1);
    set_mode(1'b1, 5, 3);
    seed_word = rand_seed();
    mask      = rand_mask(40, 10);
    p1        = $urandom_range(1, 4);
    p2        = $urandom_range(1, 4);
    whole     = predict(seed_word, p1 + p2, mask, 0, 0);
    lb_regs(seed_word, p1, 0, mask);
    lb_go_idle(1'b1, 1'b0);
    lb_end();
    begin
      comp_field_a ex;
      comp_field_a m;
      comp_expect(ex, m, r_gold, r_xs, '0, r_e, r_w, r_l);
      send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
    end
    send_capture();
    send_read(tag_next++);
    lb_regs(seed_word, p2, whole.signature, mask);
    run_segment(1'b0, 1'b1);
    expect_status("continue after a compressed SHIFT", 7'b100_0101);
    if (last_answer[RESP_LB_MISR] != whole.signature) begin
      fail("continue after a compressed SHIFT does not give one segment's signature");
    end
  endtask

  // ===========================================================================
  // lbist_detect
  // ===========================================================================
  task automatic test_detect(int faults);
    int changed;
    int caught;
    int unchanged;
    int per;
    per       = 20;
    changed   = 0;
    caught    = 0;
    unchanged = 0;
    for (int f = 0; f < faults; f++) begin
      lb_result_c good;
      lb_result_c bad;
      bit [31:0]  seed_word;
      slice_t     mask;
      int         c;
      int         pos;
      int         kind;
      int         p;
      bit         differs;
      if (f % per == 0) begin
        setup($urandom_range(1, 64), $urandom_range(1, 32), 1'($urandom), $urandom_range(2),
              $urandom_range(2));
      end
      p         = $urandom_range(1, 6);
      seed_word = rand_seed();
      mask      = rand_mask(r_e, 20);
      u_core.clear_defects();

      // One fault in a chain that is not blocked
      c       = $urandom_range(r_e - 1);
      mask[c] = 1'b0;
      good    = predict(seed_word, p, mask, 0, 0);
      pos  = $urandom_range(r_l - 1);
      kind = $urandom_range(2);
      if (kind == 2) u_core.add_invert(c, pos);
      else u_core.add_defect(c, pos, 1'(kind));
      bad = predict(seed_word, p, mask, 0, 0);
      differs = 1'b0;
      for (int s = r_l; s < good.shifts(); s++) begin
        if (good.compact[s] != bad.compact[s]) differs = 1'b1;
      end

      lb_regs(seed_word, p, good.signature, mask);
      lb_go(1'b1, 1'b1);
      lb_end();
      sync_read();
      if (differs) begin
        changed++;
        if (last_answer[RESP_LB_MISR] != good.signature &&
            last_answer[RESP_LB_STATUS][LB_ST_FAIL]) begin
          caught++;
        end else begin
          fail($sformatf("fault chain %0d position %0d kind %0d changes the unload stream, not the signature",
                         c, pos, kind));
        end
      end else begin
        unchanged++;
        if (last_answer[RESP_LB_MISR] != good.signature) begin
          fail("fault without effect on the unload stream changed the signature");
        end
      end
      u_core.clear_defects();
    end
    $display("DETECT %0d/%0d faults that change the compacted unload stream change the signature (%0d leave the stream unchanged, %0d faults)",
             caught, changed, unchanged, faults);
  endtask

  // ===========================================================================
  // lbist_unknown
  // ===========================================================================
  task automatic test_unknown(int cases);
    int clean;
    int unloaded;
    clean    = 0;
    unloaded = 0;
    for (int i = 0; i < cases; i++) begin
      slice_t     mask;
      bit [31:0]  seed_word;
      bit [31:0]  sig [2];
      lb_result_c want;
      int         p;
      int         nunk;
      int         blocked [$];
      int         xbits;
      setup($urandom_range(2, 64), $urandom_range(1, 40), 1'($urandom), $urandom_range(2),
            $urandom_range(2));
      mask = rand_mask(r_e, 30);
      if ((mask & emask(r_e)) == '0) mask[$urandom_range(r_e - 1)] = 1'b1;
      blocked.delete();
      for (int c = 0; c < r_e; c++) begin
        if (mask[c]) blocked.push_back(c);
      end

      // The first unknown and most others in blocked chains below E, the
      // rest anywhere outside the compared chains
      nunk = $urandom_range(1, 8);
      for (int u = 0; u < nunk; u++) begin
        int c;
        if (u == 0 || $urandom_range(3) != 0) c = blocked[$urandom_range(blocked.size() - 1)];
        else do c = $urandom_range(63); while (!mask[c] && c < r_e);
        u_core.add_unknown(c, $urandom_range(r_l - 1));
      end
      seed_word = rand_seed();
      p         = $urandom_range(1, 5);
      seg_x_en  = 1'b1;
      seg_id    = 5000 + 100 * i;
      seg_pol   = 1'b0;
      want      = predict(seed_word, p, mask, 0, 0);
      xbits     = 0;
      for (int sh = r_l; sh < want.shifts(); sh++) begin
        xbits += $countones(want.unload_x[sh] & emask(r_e));
      end
      if (xbits == 0) fail("test bug: no unknown bit reaches the unload");
      unloaded += xbits;
      lb_regs(seed_word, p, want.signature, mask);
      for (int run = 0; run < 2; run++) begin
        seg_pol = 1'(run);
        lb_go(1'b1, 1'b1);
        lb_end();
        sync_read();
        sig[run] = last_answer[RESP_LB_MISR];
      end
      seg_x_en = 1'b0;
      if (sig[0] == sig[1] && sig[0] == want.signature) clean++;
      else fail($sformatf("unknowns in blocked chains: signatures %h and %h, model %h", sig[0],
                          sig[1], want.signature));
      u_core.clear_unknowns();
    end
    $display("UNKNOWN %0d/%0d cases with unknowns in blocked chains give the model's signature under both draws (%0d unknown unload bits)",
             clean, cases, unloaded);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int    quick;
    int    faults;
    int    cases;
    string known [$];
    if (!$value$plusargs("quick=%d", quick)) quick = 0;
    if (!$value$plusargs("faults=%d", faults)) faults = quick ? 100 : 1000;
    if (!$value$plusargs("cases=%d", cases)) cases = quick ? 10 : 60;
    lb         = new;
    capture_cb = new;
    start_test(4);
    known = '{"all", "lbist_sig", "lbist_config", "lbist_busy", "lbist_read", "lbist_stop",
              "lbist_lock", "lbist_reset", "lbist_logs", "lbist_detect", "lbist_unknown"};
    if (!(test_name inside {known})) fail($sformatf("no test named %s", test_name));
    calibrate();

    if (test_name == "all" || test_name == "lbist_config") test_config();
    if (test_name == "all" || test_name == "lbist_sig") test_sig(quick);
    if (test_name == "all" || test_name == "lbist_busy") test_busy();
    if (test_name == "all" || test_name == "lbist_read") test_read();
    if (test_name == "all" || test_name == "lbist_stop") test_stop();
    if (test_name == "all" || test_name == "lbist_lock") test_lock();
    if (test_name == "all" || test_name == "lbist_reset") test_reset();
    if (test_name == "all" || test_name == "lbist_logs") test_logs();
    if (test_name == "all" || test_name == "lbist_detect") test_detect(faults);
    if (test_name == "all" || test_name == "lbist_unknown") test_unknown(cases);
    wait_quiet();
    finish_test();
  end

endmodule
