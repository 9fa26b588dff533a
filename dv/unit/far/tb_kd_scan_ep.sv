// =============================================================================
// tb_kd_scan_ep.sv : scan endpoint unit test against a reference model
// =============================================================================

module tb_kd_scan_ep;

  import kd_pkg::*;
  import tb_far_pkg::*;
  import kd_comp_ref_pkg::*;

  localparam int          EP_ID    = 5;
  localparam int unsigned WATCHDOG = 3_000_000;
  localparam string       BENCH    = "tb_kd_scan_ep";

  `include "tb_kd_scan_ep_harness.svh"

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  // Expected values: the fault-free response with a few deliberate flips
  function automatic void make_expected(ref comp_chains_a expv, input int flips_pct);
    expv = new[r_l];
    for (int k = 0; k < r_l; k++) begin
      expv[k] = r_state[k];
      if ($urandom_range(99) < flips_pct) begin
        expv[k][$urandom_range(r_e - 1)] ^= 1'b1;
      end
    end
  endfunction

  task automatic setup(int e, int l, bit loc, int gap, int dead, int defects);
    bit [31:0] p [$];
    sync_read();
    u_core.clear_defects();
    for (int d = 0; d < defects; d++) begin
      u_core.add_defect($urandom_range(e - 1), $urandom_range(l - 1), 1'($urandom));
    end
    u_core.set_length(l);
    u_core.set_timing(dead, gap, loc);
    p = '{32'h0, 32'(e), 32'h1, 32'(l), 32'h2, {16'd0, 8'(gap), 7'd0, loc}, 32'h3, 32'(dead),
          32'h4, 32'h3};
    send_config(p);
    r_known = 1'b0;
  endtask

  // One load with capture, then patterns with compare, then a READ
  task automatic run_config(int e, int l, int patterns);
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    setup(e, l, 1'($urandom), $urandom_range(3), $urandom_range(3), $urandom_range(3));
    stim = rand_slices(l);
    send_shift(1, 0, 0, 1, stim, expv, mask);
    for (int n = 0; n < patterns; n++) begin
      bit ks;
      bit km;
      int mode;
      ks   = ($urandom_range(3) != 0);
      km   = ($urandom_range(2) != 0);
      mode = $urandom_range(5);
      stim = rand_slices(l);
      mask = rand_slices(l);
      make_expected(expv, 3);
      if (mode == 0) begin
        // Capture by a separate CAPTURE packet
        send_shift(ks, 1, km, 0, stim, expv, mask);
        send_capture();
      end else begin
        send_shift(ks, 1, km, 1, stim, expv, mask);
      end
      if (mode == 1) begin
        // A SHIFT without kinds loads zeros
        send_shift(0, 0, 0, 1, stim, expv, mask);
      end
    end
    make_expected(expv, 2);
    mask = rand_slices(l);
    send_shift(0, 1, 1, 0, stim, expv, mask);
    send_read(tag_next++);
  endtask

  task automatic reload();
    comp_chains_a stim;
    comp_chains_a none;
    stim = rand_slices(r_l);
    send_shift(1, 0, 0, 1, stim, none, none);
  endtask

  // ===========================================================================
  // Directed phases
  // ===========================================================================
  task automatic phase_format();
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    int           shifts;
    bit [31:0]    bad [$];
    setup(7, 9, 1'b0, 0, 1, 0);
    reload();
    sync_read();

    // Wrong SHIFT length: consumed whole, no shift
    shifts = u_core.shift_count;
    stim = rand_slices(r_l);
    send_shift(1, 0, 0, 1, stim, expv, mask, 0, 1);
    send_shift(1, 0, 0, 1, stim, expv, mask, 0, -1);
    sync_read();
    if (u_core.shift_count != shifts) fail("SHIFT with a bad length shifted");

    // Illegal CONFIG values leave the registers alone
    cfg1(32'h4, 32'h1);
    bad = '{32'h0, 32'd0, 32'h0, 32'd65, 32'h1, 32'd0, 32'h1, 32'h0001_0000, 32'h2, 32'h2,
            32'h3, 32'd256, 32'h4, 32'd4, 32'h5, 32'd1, 32'h100, 32'd1};
    send_config(bad);
    sync_read();
    shifts = u_core.shift_count;
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    sync_read();
    if (u_core.shift_count != shifts + 9) fail("registers changed by illegal CONFIG");

    // Odd CONFIG length is rejected whole
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 3), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b0));
    in_q.push_back(mk_flit(32'd3, 1'b0));
    in_q.push_back(mk_flit(32'h0, 1'b1));
    r_fmt = 1'b1;
    // CAPTURE with a payload and READ with two words
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1));
    push_hdr(mk_hdr(PKT_READ, 0, 0, 0, 0, 2), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'hDEAD, 1'b0));
    in_q.push_back(mk_flit(32'hBEEF, 1'b1));
    // Unknown type
    push_hdr(32'h7000_0000, dest_mask, 1'b1);
    sync_read();
    shifts = u_core.shift_count;
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    sync_read();
    if (u_core.shift_count != shifts + 9) fail("odd CONFIG changed a register");

    // Packets not addressed here and one-flit packets are ignored silently
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_SHIFT, 1, 0, 0, 0, 5), ~dest_mask, 1'b0);
    for (int i = 0; i < 5; i++) in_q.push_back(mk_flit($urandom, i == 4, i == 4));
    in_q.push_back(mk_flit(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 0), 1'b1));
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 0), ~dest_mask, 1'b1);
    sync_read();

    // Framing errors: short and long payloads discard the pattern
    make_expected(expv, 20);
    mask = rand_slices(r_l);
    send_shift(1, 1, 1, 1, stim, expv, mask, 1);
    reload();
    make_expected(expv, 20);
    send_shift(1, 1, 1, 1, stim, expv, mask, 2);
    reload();
    sync_read();
  endtask

  // Framing corners of every packet type; each group ends with a READ
  task automatic phase_framing();
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    int           shifts;
    setup(3, 4, 1'b0, 0, 0, 0);
    reload();

    // Abort on the mask flit
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_SHIFT, 1, 0, 0, 1, 1), dest_mask, 1'b1);
    in_q[$].abort = 1'b1;
    r_abort = 1'b1;
    send_read(tag_next++);

    // Empty CONFIG is fine; an empty CONFIG with words is not
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 0), dest_mask, 1'b1);
    send_read(tag_next++);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 0), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1));
    r_fmt = 1'b1;
    send_read(tag_next++);

    // CONFIG ending at its mask, at an index word, and aborted
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 2), dest_mask, 1'b1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 2), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1));
    r_fmt = 1'b1;
    send_read(tag_next++);
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 2), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1, 1'b1));
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 2), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b0));
    in_q.push_back(mk_flit(32'd9, 1'b0, 1'b1));
    r_abort = 1'b1;
    send_read(tag_next++);

    // Short and long CONFIG keep the pairs they completed
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 4), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b0));
    in_q.push_back(mk_flit(32'd5, 1'b1));
    ref_config(32'h0, 32'd5);
    r_fmt = 1'b1;
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, 2), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h1, 1'b0));
    in_q.push_back(mk_flit(32'd6, 1'b0));
    in_q.push_back(mk_flit(32'h1, 1'b1));
    ref_config(32'h1, 32'd6);
    send_read(tag_next++);
    sync_read();
    u_core.set_length(6);
    r_known = 1'b0;
    reload();
    make_expected(expv, 10);
    send_shift(1, 1, 0, 1, stim, expv, mask);

    // SHIFT without kinds but with words, CAPTURE with words, READ aborted
    // and READ running past its tag
    cfg1(32'h4, 32'h1);
    sync_read();
    shifts = u_core.shift_count;
    push_hdr(mk_hdr(PKT_SHIFT, 0, 0, 0, 1, 0), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1));
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 0), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'h0, 1'b1));
    r_fmt = 1'b1;
    push_hdr(mk_hdr(PKT_READ, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'hBAD0, 1'b1, 1'b1));
    r_abort = 1'b1;
    push_hdr(mk_hdr(PKT_READ, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(32'hBAD1, 1'b0));
    in_q.push_back(mk_flit(32'hBAD2, 1'b1));
    sync_read();
    if (u_core.shift_count != shifts) fail("rejected SHIFT shifted");
    reload();
    sync_read();
  endtask

  task automatic phase_abort();
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    setup(33, 200, 1'b1, 2, 2, 1);
    reload();
    cfg1(32'h4, 32'h3);
    make_expected(expv, 50);
    stim = rand_slices(r_l);
    send_shift(1, 1, 0, 1, stim, expv, mask, 3);
    reload();
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    sync_read();

    // An abort inside a rejected packet still counts
    cfg1(32'h4, 32'h1);
    push_hdr(mk_hdr(PKT_SHIFT, 1, 0, 0, 0, 3), dest_mask, 1'b0);
    in_q.push_back(mk_flit($urandom, 1'b0));
    in_q.push_back(mk_flit($urandom, 1'b0));
    in_q.push_back(mk_flit($urandom, 1'b0, 1'b1));
    r_fmt   = 1'b1;
    r_abort = 1'b1;
    sync_read();
  endtask

  task automatic phase_lock();
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    int           shifts;
    ref_logs_t    kept;
    int unsigned  since;
    setup(64, 1000, 1'b0, 0, 1, 0);
    reload();
    sync_read();
    cfg1(32'h4, 32'h3);
    sync_read();

    // Lock in the middle of a load
    shifts = u_core.shift_count;
    stim = rand_slices(r_l);
    make_expected(expv, 30);
    kept = ref_logs();
    send_shift(1, 1, 0, 1, stim, expv, mask, 0);
    // The builder assumed completion; undo that in the reference
    drop_capture();
    ref_restore(kept);
    r_abort = 1'b1;
    r_known = 1'b0;
    since = cycle;
    while (u_core.shift_count < shifts + 300) wait_step("phase_lock: 300 shifts", since);
    lock <= 1'b1;
    r_locked = 1'b1;
    @(posedge clk);
    if (u_core.shift_count > shifts + 301) fail("shift after lock");
    shifts = u_core.shift_count;
    sync_read();
    // Work while locked is consumed without effect
    cfg1(32'h4, 32'h1);
    sync_read();
    reload();
    send_capture();
    sync_read();
    if (u_core.shift_count != shifts) fail("shift while locked");
    repeat (20) @(posedge clk);
    lock <= 1'b0;
    r_locked = 1'b0;
    repeat (3) @(posedge clk);
    reload();
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    sync_read();

    // Longest capture timing, then a lock inside a capture sequence
    setup(2, 5, 1'b1, 255, 255, 0);
    reload();
    sync_read();
    cfg1(32'h4, 32'h3);
    sync_read();
    shifts = u_core.shift_count;
    stim = rand_slices(r_l);
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    drop_capture();
    r_known = 1'b0;
    r_abort = 1'b1;
    since = cycle;
    while (u_core.shift_count < shifts + r_l) wait_step("phase_lock: last shift", since);
    since = cycle;
    while (!u_core.in_seq) wait_step("phase_lock: capture sequence", since);
    repeat (100) @(posedge clk);
    shifts = u_core.cap_count;
    lock <= 1'b1;
    repeat (20) @(posedge clk);
    lock <= 1'b0;
    repeat (300) @(posedge clk);
    if (u_core.cap_count != shifts) fail("capture after a lock abort");
    reload();
    sync_read();
  endtask

  task automatic phase_snapshot();
    comp_chains_a stim;
    comp_chains_a expv;
    comp_chains_a mask;
    int           skipped_before;
    int unsigned  since;
    setup(31, 33, 1'b0, 0, 0, 2);
    reload();
    make_expected(expv, 40);
    mask = rand_slices(r_l);
    send_shift(1, 1, 1, 1, stim, expv, mask);
    // READ then an immediate clear: the answer shows the logs before it.
    // The ring is idle first so neither answer is merged away.
    sync_read();
    since = cycle;
    while (ring_q.size() != 0 || pass_q.size() != 0 || mon_in_pkt) begin
      wait_step("phase_snapshot: quiet ring", since);
    end
    skipped_before = skipped;
    send_read(tag_next++);
    cfg1(32'h4, 32'h3);
    send_read(tag_next++);
    since = cycle;
    while (ans_words.size() != 0) wait_step("phase_snapshot: placement answers", since);
    if (skipped != skipped_before) fail("snapshot placement answers were merged");

    // Merge: with the ring stalled a newer READ replaces the waiting one
    since = cycle;
    while (ring_q.size() != 0 || pass_q.size() != 0 || mon_in_pkt) begin
      wait_step("phase_snapshot: quiet ring before the merge", since);
    end
    repeat (10) @(posedge clk);
    skipped_before = skipped;
    ring_ready_pct = 0;
    repeat (10) @(posedge clk);
    send_read(tag_next++);
    repeat (30) @(posedge clk);
    send_read(tag_next++);
    repeat (30) @(posedge clk);
    send_read(tag_next++);
    repeat (30) @(posedge clk);
    ring_ready_pct = 70;
    since = cycle;
    while (ans_words.size() != 0) wait_step("phase_snapshot: merged answers", since);
    if (skipped != skipped_before + 1) begin
      fail($sformatf("merge test skipped %0d answers, want 1", skipped - skipped_before));
    end

    // The merge count saturates
    ring_ready_pct = 0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < 260; i++) send_read(tag_next++);
    wait_idle();
    ring_ready_pct = 70;
    since = cycle;
    while (ans_words.size() != 0) wait_step("phase_snapshot: saturated merge answers", since);
  endtask

  task automatic phase_fairness();
    int first_o;
    int last_o;
    int start;
    int unsigned since;
    sync_read();
    record_order   = 1'b1;
    start          = order.len();
    ring_gap_pct   = 0;
    ring_ready_pct = 100;
    for (int i = 0; i < 40; i++) ring_send(11);
    repeat (20) @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      send_read(tag_next++);
      repeat (9) @(posedge clk);
    end
    since = cycle;
    while (ring_q.size() != 0 || ans_words.size() != 0) begin
      wait_step("phase_fairness: ring and answers", since);
    end
    repeat (50) @(posedge clk);
    first_o = -1;
    last_o  = -1;
    for (int i = start; i < order.len(); i++) begin
      if (order[i] == "O") begin
        if (first_o < 0) first_o = i;
        last_o = i;
      end
    end
    for (int i = first_o; i < last_o; i++) begin
      if (order[i] == order[i+1]) begin
        fail($sformatf("ring insertion not alternating: %s", order.substr(first_o, last_o)));
        break;
      end
    end
    begin
      int owns;
      owns = 0;
      for (int i = start; i < order.len(); i++) begin
        if (order[i] == "O") owns++;
      end
      // 30 READs over about 360 cycles against 12-flit ring packets
      if (owns < 10) fail($sformatf("own packets starved: %0d answers", owns));
    end
    $display("fairness order %s", order.substr(first_o, last_o));
    record_order   = 1'b0;
    ring_gap_pct   = 50;
    ring_ready_pct = 70;
  endtask

  task automatic phase_throughput();
    comp_chains_a stim;
    comp_chains_a none;
    comp_chains_a expv;
    int unsigned  x0;
    int unsigned  c0;
    int unsigned  since;
    int           words;
    setup(64, 1000, 1'b0, 0, 0, 0);
    reload();
    sync_read();
    in_gap_pct = 0;
    stim = rand_slices(r_l);
    make_expected(expv, 1);
    x0 = in_xfers;
    c0 = cycle;
    send_shift(1, 1, 1, 0, stim, expv, stim, 0, 0);
    words = 3 * words_per_kind() + 2;
    since = cycle;
    while (in_xfers < x0 + words) wait_step("phase_throughput: payload flits", since);
    $display("throughput: %0d flits in %0d cycles", words, cycle - c0);
    if ((cycle - c0) > words + words / 50 + 20) fail("endpoint below one flit per cycle");
    in_gap_pct = 10;
  endtask

  task automatic phase_reset();
    comp_chains_a stim;
    comp_chains_a none;
    setup(64, 1000, 1'b0, 0, 0, 0);
    reload();
    stim = rand_slices(r_l);
    send_shift(1, 0, 0, 1, stim, none, none);
    repeat (700) @(posedge clk);
    reset_in_traffic();
    // Packets presented from the first cycle after reset
    reload();
    send_read(tag_next++);
    reload();
    send_read(tag_next++);
    sync_read();
  endtask


  // ===========================================================================
  // Fail count saturation
  // ===========================================================================
  // A SHIFT with exactly n failing bits, then a READ whose fail count must
  // be want
  task automatic count_fails(int n, bit [31:0] want);
    comp_chains_a expv;
    comp_chains_a none;
    int           bits [$];
    for (int b = 0; b < r_e * r_l; b++) bits.push_back(b);
    for (int i = bits.size() - 1; i > 0; i--) begin
      int j;
      int b;
      j       = $urandom_range(i);
      b       = bits[i];
      bits[i] = bits[j];
      bits[j] = b;
    end
    expv = new[r_l];
    for (int k = 0; k < r_l; k++) expv[k] = r_state[k];
    for (int i = 0; i < n; i++) expv[bits[i] / r_e][bits[i] % r_e] ^= 1'b1;
    send_shift(1, 1, 0, 1, rand_slices(r_l), expv, none);
    sync_read();
    if (r_fail_count != want) begin
      fail($sformatf("reference: fail count %0d after %0d failing bits, want %0d", r_fail_count,
                     n, want));
    end
    if (last_answer[RESP_FAIL_COUNT] != want) begin
      fail($sformatf("fail count %0d after %0d failing bits, want %0d",
                     last_answer[RESP_FAIL_COUNT], n, want));
    end
  endtask

  // The count is driven up to its top, past it by one bit and by a whole
  // unload, and must hold there until a clear. This needs a build with a
  // narrow count, because 32 bits would take 2^32 failing bits.
  task automatic test_fail_saturation();
    localparam int E = 64;
    localparam int L = 16;
    bit [31:0] top;
    if (FAIL_COUNT_MAX > E * L) begin
      fail($sformatf("a %0d-bit fail count cannot saturate here, it needs a narrow build",
                     FAIL_COUNT_W));
      return;
    end
    top = 32'(FAIL_COUNT_MAX);
    setup(E, L, 1'($urandom), $urandom_range(3), $urandom_range(3), 0);
    reload();
    sync_read();

    // Up to the top
    count_fails(int'(top / 2), top / 2);
    count_fails(int'(top - 1 - top / 2), top - 1);
    count_fails(1, top);

    // Past it, then held
    count_fails(1, top);
    count_fails(E * L, top);
    count_fails(0, top);
    sync_read();
    if (last_answer[RESP_FAIL_COUNT] != top) fail("saturated fail count not held");

    // A clear starts it again, and one SHIFT alone can saturate it
    clear_logs();
    count_fails(3, 3);
    clear_logs();
    count_fails(E * L, top);
    $display("SATURATION %0d-bit fail count held at %0d", FAIL_COUNT_W, top);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int e_list [7] = '{1, 2, 31, 32, 33, 63, 64};
    int l_list [6] = '{1, 2, 31, 32, 33, 1000};
    int quick;
    if (!$value$plusargs("quick=%d", quick)) quick = 0;
    rand_flags = 1'b0;
    start_test(6);

    if (test_name == "all") begin
      foreach (e_list[ie]) begin
        foreach (l_list[il]) begin
          if (quick == 0 || l_list[il] != 1000 || ie % 3 == 0) begin
            run_config(e_list[ie], l_list[il], (l_list[il] == 1000) ? 2 : 3);
            if ($urandom_range(3) == 0) ring_send($urandom_range(12));
          end
        end
      end
      if (quick == 0) begin
        // Longest chain the endpoint accepts
        run_config(2, 65535, 1);
      end

      // These phases cut a SHIFT and send the next at once, which leaves
      // the expected chain inputs out of step, so only the load checks at
      // capture run there
      sync_read();
      check_chain_inputs = 1'b0;
      phase_format();
      phase_framing();
      phase_abort();
      phase_lock();
      sync_read();
      sin_flush();
      check_chain_inputs = 1'b1;

      phase_snapshot();
      phase_fairness();
      phase_throughput();
      phase_reset();
    end else if (test_name == "fail_sat") begin
      test_fail_saturation();
    end else begin
      fail($sformatf("no test named %s", test_name));
    end
    finish_test();
  end

endmodule
