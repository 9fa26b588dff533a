// =============================================================================
// tb_kd_scan_ep.sv : scan endpoint unit test against a reference model
// =============================================================================

module tb_kd_scan_ep;

  import kd_pkg::*;
  import tb_far_pkg::*;

  localparam int          EP_ID    = 5;
  localparam int unsigned WATCHDOG = 3_000_000;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  lock = 1'b0;
  logic                  in_valid = 1'b0;
  logic                  in_ready;
  flit_t                 in_flit = '0;
  logic                  ring_in_valid = 1'b0;
  logic                  ring_in_ready;
  flit_t                 ring_in_flit = '0;
  logic                  ring_out_valid;
  logic                  ring_out_ready = 1'b0;
  flit_t                 ring_out_flit;
  logic                  scan_en;
  logic                  shift_en;
  logic                  cap_en;
  logic [MAX_CHAINS-1:0] scan_in;
  logic [MAX_CHAINS-1:0] scan_out;

  always #1 clk = !clk;

  kd_scan_ep u_dut (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_lock       (lock),
    .i_ep_id      (EP_ID_W'(EP_ID)),
    .i_valid      (in_valid),
    .o_ready      (in_ready),
    .i_flit       (in_flit),
    .i_ring_valid (ring_in_valid),
    .o_ring_ready (ring_in_ready),
    .i_ring_flit  (ring_in_flit),
    .o_ring_valid (ring_out_valid),
    .i_ring_ready (ring_out_ready),
    .o_ring_flit  (ring_out_flit),
    .o_scan_en    (scan_en),
    .o_shift_en   (shift_en),
    .o_cap_en     (cap_en),
    .o_scan_in    (scan_in),
    .i_scan_out   (scan_out)
  );

  tb_far_core u_core (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_lock     (lock),
    .i_scan_en  (scan_en),
    .i_shift_en (shift_en),
    .i_cap_en   (cap_en),
    .i_scan_in  (scan_in),
    .o_scan_out (scan_out)
  );

  int unsigned cycle = 0;
  int          errors = 0;
  int unsigned seed = 1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0t: %s", $time, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_kd_scan_ep: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Stimulus driver
  // ===========================================================================
  flit_t       in_q [$];
  int          in_gap_pct = 0;
  int unsigned in_xfers = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_xfers++;
      end
      if (!in_valid || in_ready) begin
        if (in_q.size() != 0 && ($urandom_range(99) >= in_gap_pct)) begin
          in_valid <= 1'b1;
          in_flit  <= in_q.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Ring upstream driver and downstream monitor
  // ===========================================================================
  flit_t       ring_q [$];
  flit_t       pass_q [$];
  int          ring_gap_pct = 50;
  int          ring_ready_pct = 70;
  int          ring_pkt_id = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_in_valid <= 1'b0;
    end else if (!ring_in_valid || ring_in_ready) begin
      if (ring_q.size() != 0 && ($urandom_range(99) >= ring_gap_pct)) begin
        ring_in_valid <= 1'b1;
        ring_in_flit  <= ring_q.pop_front();
      end else begin
        ring_in_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    ring_out_ready <= ($urandom_range(99) < ring_ready_pct);
  end

  task automatic ring_send(int words);
    resp_hdr_t h;
    int        other;
    other    = (EP_ID + 1 + $urandom_range(30)) % NUM_EPS;
    h        = '0;
    h.ptype  = PKT_RESP;
    h.ep_id  = EP_ID_W'(other);
    h.length = PKT_LEN_W'(words);
    ring_q.push_back(mk_flit(h, words == 0));
    pass_q.push_back(mk_flit(h, words == 0));
    for (int w = 0; w < words; w++) begin
      bit [31:0] d;
      d = {16'(ring_pkt_id), 16'(w)};
      ring_q.push_back(mk_flit(d, w == words - 1));
      pass_q.push_back(mk_flit(d, w == words - 1));
    end
    ring_pkt_id++;
  endtask

  // Expected answers, matched by tag; a skipped answer was merged away
  typedef bit [RESP_WORDS-1:0][31:0] words_t;

  words_t      ans_words [$];
  int          ans_epoch [$];
  int          merges_by_epoch [int];
  int          epoch = 0;
  int          answers = 0;
  int          skipped = 0;
  bit          mon_in_pkt = 1'b0;
  bit          mon_own = 1'b0;
  int          mon_idx = 0;
  words_t      mon_words;
  string       order = "";

  function automatic bit is_own_hdr(flit_t f);
    resp_hdr_t h;
    h = resp_hdr_t'(f.data);
    return (h.ptype == PKT_RESP) && (h.ep_id == EP_ID_W'(EP_ID)) &&
           (h.length == PKT_LEN_W'(RESP_WORDS)) && !f.last && !f.abort;
  endfunction

  function automatic void check_answer();
    int found;
    found = -1;
    for (int i = 0; i < ans_words.size(); i++) begin
      if (ans_words[i][RESP_TAG] == mon_words[RESP_TAG]) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("answer with unknown tag %h", mon_words[RESP_TAG]));
      return;
    end
    for (int i = 0; i < found; i++) begin
      int e;
      e = ans_epoch[1];
      if (!merges_by_epoch.exists(e)) begin
        merges_by_epoch[e] = 0;
      end
      if (merges_by_epoch[e] < 255) begin
        merges_by_epoch[e]++;
      end
      void'(ans_words.pop_front());
      void'(ans_epoch.pop_front());
      skipped++;
    end
    begin
      words_t    want;
      int        m;
      want = ans_words.pop_front();
      m    = merges_by_epoch.exists(ans_epoch[0]) ? merges_by_epoch[ans_epoch[0]] : 0;
      void'(ans_epoch.pop_front());
      want[RESP_STATUS][RESP_ST_MERGE_LSB +: RESP_ST_MERGE_W] = 8'(m);
      for (int w = 0; w < RESP_WORDS; w++) begin
        if (mon_words[w] !== want[w]) begin
          fail($sformatf("answer tag %h word %0d: got %h want %h", want[RESP_TAG], w,
                         mon_words[w], want[w]));
        end
      end
    end
    answers++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      mon_in_pkt = 1'b0;
    end else if (ring_out_valid && ring_out_ready) begin
      flit_t f;
      f = ring_out_flit;
      if (!mon_in_pkt) begin
        mon_in_pkt = 1'b1;
        mon_own    = is_own_hdr(f);
        mon_idx    = 0;
        order      = {order, mon_own ? "O" : "P"};
        if (!mon_own) begin
          if (pass_q.size() == 0 || pass_q[0] !== f) begin
            fail($sformatf("ring pass-through header %h unexpected", f.data));
          end
          if (pass_q.size() != 0) begin
            void'(pass_q.pop_front());
          end
        end
      end else if (mon_own) begin
        mon_words[mon_idx] = f.data;
        if (f.abort || (f.last != (mon_idx == RESP_WORDS - 1))) begin
          fail("own answer framing");
        end
        mon_idx++;
        if (mon_idx == RESP_WORDS) begin
          check_answer();
        end
      end else begin
        if (pass_q.size() == 0 || pass_q[0] !== f) begin
          fail($sformatf("ring pass-through flit %h/%0d unexpected", f.data, f.last));
        end
        if (pass_q.size() != 0) begin
          void'(pass_q.pop_front());
        end
      end
      if (f.last || f.abort) begin
        mon_in_pkt = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Reference model of the endpoint
  // ===========================================================================
  int          r_e = 1;
  int          r_l = 1;
  bit          r_loc = 1'b0;
  int          r_gap = 0;
  int          r_dead = 0;
  slice_t      r_state [];
  bit          r_known = 1'b0;
  slice_t      r_chain_fail = '0;
  bit [31:0]   r_patterns = 0;
  bit          r_first_v = 1'b0;
  bit [31:0]   r_first_pat = 0;
  int          r_first_slice = 0;
  int          r_first_chain = 0;
  bit [31:0]   r_fail_count = 0;
  bit          r_fmt = 1'b0;
  bit          r_abort = 1'b0;
  bit          r_locked = 1'b0;

  function automatic void ref_reset();
    r_e          = 1;
    r_l          = 1;
    r_loc        = 1'b0;
    r_gap        = 0;
    r_dead       = 0;
    r_known      = 1'b0;
    r_chain_fail = '0;
    r_patterns   = 0;
    r_first_v    = 1'b0;
    r_first_pat  = 0;
    r_first_slice = 0;
    r_first_chain = 0;
    r_fail_count = 0;
    r_fmt        = 1'b0;
    r_abort      = 1'b0;
    epoch++;
  endfunction

  function automatic slice_t emask(int e);
    return (e >= 64) ? '1 : ((64'd1 << e) - 1);
  endfunction

  function automatic int words_per_kind();
    return (r_e * r_l + 31) / 32;
  endfunction

  // CONFIG pair legality and effect, from the register table
  function automatic void ref_config(bit [31:0] idx, bit [31:0] data);
    bit legal;
    legal = 1'b0;
    case (idx)
      32'h0: legal = (data >= 1) && (data <= 64);
      32'h1: legal = (data >= 1) && (data <= 65535);
      32'h2: legal = ((data & ~32'h0000_FF01) == 0);
      32'h3: legal = (data <= 255);
      32'h4: legal = (data <= 3);
      default: legal = 1'b0;
    endcase
    if (!legal) begin
      r_fmt = 1'b1;
      return;
    end
    case (idx)
      32'h0: r_e = int'(data);
      32'h1: r_l = int'(data);
      32'h2: begin
        r_loc = data[0];
        r_gap = int'(data[15:8]);
      end
      32'h3: r_dead = int'(data);
      default: begin
        if (data[0]) begin
          r_chain_fail  = '0;
          r_first_v     = 1'b0;
          r_first_pat   = 0;
          r_first_slice = 0;
          r_first_chain = 0;
          r_fail_count  = 0;
          r_fmt         = 1'b0;
          r_abort       = 1'b0;
          epoch++;
        end
        if (data[1]) begin
          r_patterns = 0;
        end
      end
    endcase
  endfunction

  function automatic void ref_snapshot(bit [31:0] tag);
    words_t w;
    w[RESP_TAG]        = tag;
    w[RESP_STATUS]     = {29'd0, r_abort, r_fmt, (r_chain_fail != '0)};
    w[RESP_PATTERNS]   = r_patterns;
    w[RESP_FIRST_PAT]  = r_first_v ? r_first_pat : 0;
    w[RESP_FIRST_LOC]  = r_first_v ? {1'b1, 9'd0, 6'(r_first_chain), 16'(r_first_slice)} : 0;
    w[RESP_FAIL_COUNT] = r_fail_count;
    w[RESP_CHAIN_LO]   = r_chain_fail[31:0];
    w[RESP_CHAIN_HI]   = r_chain_fail[63:32];
    ans_words.push_back(w);
    ans_epoch.push_back(epoch);
  endfunction

  // ===========================================================================
  // Packet builder
  // ===========================================================================
  bit [31:0] dest_mask = 32'd1 << EP_ID;

  function automatic void push_hdr(bit [31:0] hdr, bit [31:0] mask, bit last_at_mask);
    in_q.push_back(mk_flit(hdr, 1'b0));
    in_q.push_back(mk_flit(mask, last_at_mask));
  endfunction

  task automatic send_config(bit [31:0] pairs [$]);
    push_hdr(mk_hdr(PKT_CONFIG, 0, 0, 0, 0, pairs.size()), dest_mask, pairs.size() == 0);
    for (int i = 0; i < pairs.size(); i++) begin
      in_q.push_back(mk_flit(pairs[i], i == pairs.size() - 1));
    end
    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      ref_config(pairs[i], pairs[i+1]);
    end
  endtask

  task automatic cfg1(bit [31:0] idx, bit [31:0] data);
    bit [31:0] p [$];
    p.push_back(idx);
    p.push_back(data);
    send_config(p);
  endtask

  task automatic send_read(bit [31:0] tag);
    push_hdr(mk_hdr(PKT_READ, 0, 0, 0, 0, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(tag, 1'b1));
    ref_snapshot(tag);
  endtask

  task automatic send_capture();
    push_hdr(mk_hdr(PKT_CAPTURE, 0, 0, 0, 0, 0), dest_mask, 1'b1);
    if (r_locked) begin
      r_abort = 1'b1;
      return;
    end
    u_core.expect_load(r_known, r_state);
    if (r_known) begin
      u_core.capture_array(r_state, r_l);
      if (r_loc) begin
        u_core.capture_array(r_state, r_l);
      end
    end
  endtask

  function automatic void pack(slice_t sl [], ref bit [31:0] words [$]);
    int n;
    n = words_per_kind();
    words.delete();
    for (int w = 0; w < n; w++) begin
      words.push_back('0);
    end
    for (int k = 0; k < r_l; k++) begin
      for (int c = 0; c < r_e; c++) begin
        int b;
        b = k * r_e + c;
        words[b / 32][b % 32] = sl[k][c];
      end
    end
  endfunction

  // Framing: 0 exact, 1 ends early, 2 runs past its length, 3 abort in payload
  task automatic send_shift(bit ks, bit ke, bit km, bit cap, slice_t stim [], slice_t expv [],
                            slice_t mask [], int framing = 0, int len_error = 0);
    bit [31:0] ws [$];
    bit [31:0] we [$];
    bit [31:0] wm [$];
    bit [31:0] pay [$];
    int        kinds;
    int        len;
    int        n;
    bit        complete;
    if (ks) pack(stim, ws);
    if (ke) pack(expv, we);
    if (km) pack(mask, wm);
    n     = words_per_kind();
    kinds = int'(ks) + int'(ke) + int'(km);
    for (int w = 0; w < n; w++) begin
      if (ks) pay.push_back(ws[w]);
      if (ke) pay.push_back(we[w]);
      if (km) pay.push_back(wm[w]);
    end
    len = kinds * n + len_error;
    if (len_error > 0) begin
      for (int i = 0; i < len_error; i++) pay.push_back($urandom);
    end else if (len_error < 0) begin
      for (int i = 0; i < -len_error; i++) void'(pay.pop_back());
    end
    if (framing == 1) begin
      void'(pay.pop_back());
    end else if (framing == 2) begin
      pay.push_back($urandom);
    end
    push_hdr(mk_hdr(PKT_SHIFT, ks, ke, km, cap, len), dest_mask, pay.size() == 0);
    for (int i = 0; i < pay.size(); i++) begin
      bit ab;
      ab = (framing == 3) && (i == pay.size() / 2);
      in_q.push_back(mk_flit(pay[i], (i == pay.size() - 1) || (ab && 1'($urandom)), ab));
      if (ab) break;
    end

    // Reference
    if (len_error != 0) begin
      r_fmt = 1'b1;
      return;
    end
    if (r_locked) begin
      r_abort = 1'b1;
      return;
    end
    complete = (framing == 0) || (framing == 3 && pay.size() == 0);
    if (!complete) begin
      if (framing == 3) r_abort = 1'b1;
      else r_fmt = 1'b1;
      r_known = 1'b0;
      return;
    end
    if (ke) begin
      slice_t fails;
      int     cnt;
      bit     any;
      if (!r_known) begin
        $fatal(1, "test bug: compare with unknown chain state");
      end
      fails = '0;
      cnt   = 0;
      any   = 1'b0;
      for (int k = 0; k < r_l; k++) begin
        slice_t d;
        d = (r_state[k] ^ expv[k]) & (km ? mask[k] : '1) & emask(r_e);
        if (d != '0) begin
          if (!any && !r_first_v) begin
            r_first_slice = k;
            for (int c = 63; c >= 0; c--) begin
              if (d[c]) r_first_chain = c;
            end
          end
          any = 1'b1;
        end
        fails |= d;
        cnt += $countones(d);
      end
      if (any && !r_first_v) begin
        r_first_v   = 1'b1;
        r_first_pat = r_patterns;
      end
      r_chain_fail |= fails;
      r_fail_count = ({1'b0, r_fail_count} + 33'(cnt) > 33'hFFFF_FFFF) ? 32'hFFFF_FFFF :
                     r_fail_count + 32'(cnt);
      r_patterns++;
    end
    r_state = new[r_l];
    for (int k = 0; k < r_l; k++) begin
      r_state[k] = ks ? (stim[k] & emask(r_e)) : '0;
    end
    r_known = 1'b1;
    if (cap) begin
      u_core.expect_load(1'b1, r_state);
      u_core.capture_array(r_state, r_l);
      if (r_loc) begin
        u_core.capture_array(r_state, r_l);
      end
    end
  endtask

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  int tag_next = 32'h100;

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (in_q.size() != 0 || in_valid) begin
      @(posedge clk);
    end
    repeat (60) @(posedge clk);
  endtask

  // Send a READ and wait for every expected answer
  task automatic sync_read();
    send_read(tag_next++);
    while (ans_words.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  function automatic void rand_slices(ref slice_t sl [], input int l);
    sl = new[l];
    for (int k = 0; k < l; k++) begin
      sl[k] = {$urandom, $urandom};
    end
  endfunction

  // Expected values: the fault-free response with a few deliberate flips
  function automatic void make_expected(ref slice_t expv [], input int flips_pct);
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
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    setup(e, l, 1'($urandom), $urandom_range(3), $urandom_range(3), $urandom_range(3));
    rand_slices(stim, l);
    send_shift(1, 0, 0, 1, stim, expv, mask);
    for (int n = 0; n < patterns; n++) begin
      bit ks;
      bit km;
      int mode;
      ks   = ($urandom_range(3) != 0);
      km   = ($urandom_range(2) != 0);
      mode = $urandom_range(5);
      rand_slices(stim, l);
      rand_slices(mask, l);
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
    rand_slices(mask, l);
    send_shift(0, 1, 1, 0, stim, expv, mask);
    send_read(tag_next++);
  endtask

  task automatic reload();
    slice_t stim [];
    slice_t none [];
    rand_slices(stim, r_l);
    send_shift(1, 0, 0, 1, stim, none, none);
  endtask

  // ===========================================================================
  // Directed phases
  // ===========================================================================
  task automatic phase_format();
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    int     shifts;
    bit [31:0] bad [$];
    setup(7, 9, 1'b0, 0, 1, 0);
    reload();
    sync_read();

    // Wrong SHIFT length: consumed whole, no shift
    shifts = u_core.shift_count;
    rand_slices(stim, r_l);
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
    rand_slices(mask, r_l);
    send_shift(1, 1, 1, 1, stim, expv, mask, 1);
    reload();
    make_expected(expv, 20);
    send_shift(1, 1, 1, 1, stim, expv, mask, 2);
    reload();
    sync_read();
  endtask

  // Framing corners of every packet type; each group ends with a READ
  task automatic phase_framing();
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    int     shifts;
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
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    setup(33, 200, 1'b1, 2, 2, 1);
    reload();
    cfg1(32'h4, 32'h3);
    make_expected(expv, 50);
    rand_slices(stim, r_l);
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
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    int     shifts;
    setup(64, 1000, 1'b0, 0, 1, 0);
    reload();
    sync_read();
    cfg1(32'h4, 32'h3);
    sync_read();

    // Lock in the middle of a load
    shifts = u_core.shift_count;
    rand_slices(stim, r_l);
    make_expected(expv, 30);
    send_shift(1, 1, 0, 1, stim, expv, mask, 0);
    // The builder assumed completion; undo that in the reference
    r_patterns--;
    r_chain_fail  = '0;
    r_first_v     = 1'b0;
    r_first_pat   = 0;
    r_first_slice = 0;
    r_first_chain = 0;
    r_fail_count  = 0;
    r_abort       = 1'b1;
    r_known       = 1'b0;
    void'(u_core.chk_enable.pop_back());
    void'(u_core.chk_state.pop_back());
    while (u_core.shift_count < shifts + 300) @(posedge clk);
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
    rand_slices(stim, r_l);
    make_expected(expv, 0);
    send_shift(1, 1, 0, 1, stim, expv, mask);
    void'(u_core.chk_enable.pop_back());
    void'(u_core.chk_state.pop_back());
    r_known = 1'b0;
    r_abort = 1'b1;
    while (u_core.shift_count < shifts + r_l) @(posedge clk);
    while (!u_core.in_seq) @(posedge clk);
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
    slice_t stim [];
    slice_t expv [];
    slice_t mask [];
    int     skipped_before;
    setup(31, 33, 1'b0, 0, 0, 2);
    reload();
    make_expected(expv, 40);
    rand_slices(mask, r_l);
    send_shift(1, 1, 1, 1, stim, expv, mask);
    // READ then an immediate clear: the answer shows the logs before it.
    // The ring is idle first so neither answer is merged away.
    sync_read();
    while (ring_q.size() != 0 || pass_q.size() != 0 || mon_in_pkt) @(posedge clk);
    skipped_before = skipped;
    send_read(tag_next++);
    cfg1(32'h4, 32'h3);
    send_read(tag_next++);
    while (ans_words.size() != 0) @(posedge clk);
    if (skipped != skipped_before) fail("snapshot placement answers were merged");

    // Merge: with the ring stalled a newer READ replaces the waiting one
    while (ring_q.size() != 0 || pass_q.size() != 0 || mon_in_pkt) @(posedge clk);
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
    while (ans_words.size() != 0) @(posedge clk);
    if (skipped != skipped_before + 1) begin
      fail($sformatf("merge test skipped %0d answers, want 1", skipped - skipped_before));
    end

    // The merge count saturates
    ring_ready_pct = 0;
    repeat (10) @(posedge clk);
    for (int i = 0; i < 260; i++) send_read(tag_next++);
    wait_idle();
    ring_ready_pct = 70;
    while (ans_words.size() != 0) @(posedge clk);
  endtask

  task automatic phase_fairness();
    int first_o;
    int last_o;
    int start;
    sync_read();
    start          = order.len();
    ring_gap_pct   = 0;
    ring_ready_pct = 100;
    for (int i = 0; i < 40; i++) ring_send(11);
    repeat (20) @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      send_read(tag_next++);
      repeat (9) @(posedge clk);
    end
    while (ring_q.size() != 0 || ans_words.size() != 0) @(posedge clk);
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
    ring_gap_pct   = 50;
    ring_ready_pct = 70;
  endtask

  task automatic phase_throughput();
    slice_t stim [];
    slice_t none [];
    int unsigned x0;
    int unsigned c0;
    int          words;
    slice_t expv [];
    setup(64, 1000, 1'b0, 0, 0, 0);
    reload();
    sync_read();
    in_gap_pct = 0;
    rand_slices(stim, r_l);
    make_expected(expv, 1);
    x0 = in_xfers;
    c0 = cycle;
    send_shift(1, 1, 1, 0, stim, expv, stim, 0, 0);
    words = 3 * words_per_kind() + 2;
    while (in_xfers < x0 + words) @(posedge clk);
    $display("throughput: %0d flits in %0d cycles", words, cycle - c0);
    if ((cycle - c0) > words + words / 50 + 20) fail("endpoint below one flit per cycle");
    in_gap_pct = 10;
  endtask

  task automatic phase_reset();
    slice_t stim [];
    slice_t none [];
    setup(64, 1000, 1'b0, 0, 0, 0);
    reload();
    rand_slices(stim, r_l);
    send_shift(1, 0, 0, 1, stim, none, none);
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    in_q.delete();
    ring_q.delete();
    pass_q.delete();
    ans_words.delete();
    ans_epoch.delete();
    u_core.chk_enable.delete();
    u_core.chk_state.delete();
    repeat (5) @(posedge clk);
    if (in_ready || ring_in_ready || ring_out_valid) fail("ports active in reset");
    ref_reset();
    u_core.set_length(1);
    u_core.set_timing(0, 0, 1'b0);
    rst_n <= 1'b1;
    // Packets presented from the first cycle after reset
    reload();
    send_read(tag_next++);
    reload();
    send_read(tag_next++);
    sync_read();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int e_list [7] = '{1, 2, 31, 32, 33, 63, 64};
    int l_list [6] = '{1, 2, 31, 32, 33, 1000};
    int quick;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("quick=%d", quick)) quick = 0;
    void'($urandom(seed));
    $display("tb_kd_scan_ep seed %0d", seed);
    ref_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    in_gap_pct = 10;
    for (int i = 0; i < 6; i++) ring_send($urandom_range(8));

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
    phase_format();
    phase_framing();
    phase_abort();
    phase_lock();
    phase_snapshot();
    phase_fairness();
    phase_throughput();
    phase_reset();
    sync_read();
    while (ring_q.size() != 0 || pass_q.size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);

    errors += u_core.errors;
    if (u_core.chk_enable.size() != 0) fail("expected captures that never happened");
    $display("answers %0d merged %0d captures %0d shifts %0d", answers, skipped,
             u_core.seq_count, u_core.shift_count);
    if (errors == 0 && answers > 0) begin
      $display("PASS tb_kd_scan_ep seed %0d", seed);
    end else begin
      $display("FAIL tb_kd_scan_ep seed %0d errors %0d", seed, errors);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
