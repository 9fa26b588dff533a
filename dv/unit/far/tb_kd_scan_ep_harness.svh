// =============================================================================
// tb_kd_scan_ep_harness.svh : endpoint bench harness, reference and packets
// =============================================================================
// Included in tb_kd_scan_ep, tb_kd_scan_ep_comp and tb_kd_scan_ep_lbist after
// EP_ID, WATCHDOG and BENCH.

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  // A build that defines KD_FAIL_COUNT_W narrows the endpoint's fail count
`ifdef KD_FAIL_COUNT_W
  localparam int FAIL_COUNT_W = `KD_FAIL_COUNT_W;
`else
  localparam int FAIL_COUNT_W = DATA_W;
`endif
  localparam bit [32:0] FAIL_COUNT_MAX = (33'd1 << FAIL_COUNT_W) - 1;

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
  logic [MAX_CHAINS-1:0] scan_out_x;

  always #1 clk = !clk;

  // The default build passes no parameter, so the same bench also takes the
  // unit's netlist, which has none
`ifdef KD_FAIL_COUNT_W
  kd_scan_ep #(
    .FAIL_COUNT_W (FAIL_COUNT_W)
  ) u_dut (
`else
  kd_scan_ep u_dut (
`endif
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
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_lock       (lock),
    .i_scan_en    (scan_en),
    .i_shift_en   (shift_en),
    .i_cap_en     (cap_en),
    .i_scan_in    (scan_in),
    .o_scan_out   (scan_out),
    .o_scan_out_x (scan_out_x)
  );

  int unsigned cycle = 0;
  int          errors = 0;
  int unsigned seed = 1;
  string       test_name = "all";

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0t cycle %0d: %s", $time, cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL %s %s seed %0d: watchdog at cycle %0d", BENCH, test_name, seed, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Stimulus driver
  // ===========================================================================
  flit_t       in_q [$];
  int          in_gap_pct = 0;
  int unsigned in_xfers = 0;
  int unsigned in_pops = 0;
  int unsigned in_stop_at = '1;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_xfers++;
      end
      if (!in_valid || in_ready) begin
        if (in_q.size() != 0 && ($urandom_range(99) >= in_gap_pct) &&
            (in_xfers < in_stop_at)) begin
          in_valid <= 1'b1;
          in_flit  <= in_q.pop_front();
          in_pops++;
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
  words_t      last_answer;

  // Order of packets on the ring output, own (O) or passed (P), while set
  bit          record_order = 1'b0;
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
      words_t want;
      int     m;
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
    last_answer = mon_words;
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
        if (record_order) begin
          order = {order, mon_own ? "O" : "P"};
        end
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
  // Chain input monitor
  // ===========================================================================
  // While check_chain_inputs is set, every o_shift_en cycle takes the next
  // expected chain input. A SHIFT cut by an abort, framing error, lock or
  // reset leaves entries behind, which the test drops with sin_flush once
  // the endpoint is idle.
  bit          check_chain_inputs = 1'b1;
  slice_t      sin_q [$];
  int unsigned sin_checked = 0;

  // Unload of each shift as the reference has it: value, unknown flags, and
  // whether the reference knows the chains at all
  slice_t      sout_q [$];
  slice_t      soutx_q [$];
  bit          soutv_q [$];
  int unsigned sout_checked = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (shift_en && check_chain_inputs) begin
        if (sin_q.size() == 0) begin
          fail("shift with no expected chain input");
        end else begin
          slice_t want;
          want = sin_q.pop_front();
          if (scan_in !== want) begin
            fail($sformatf("chain inputs %h, want %h", scan_in, want));
          end
          sin_checked++;
          if (sout_q.size() != 0) begin
            slice_t value;
            slice_t value_x;
            value   = sout_q.pop_front();
            value_x = soutx_q.pop_front();
            if (soutv_q.pop_front()) begin
              if (scan_out_x !== value_x || ((scan_out ^ value) & ~value_x) != '0) begin
                fail($sformatf("unload %h unknown %h, reference %h unknown %h", scan_out,
                               scan_out_x, value, value_x));
              end
              sout_checked++;
            end
          end
        end
      end else if (!shift_en && scan_in !== '0) begin
        fail($sformatf("chain inputs %h without a shift", scan_in));
      end
    end
  end

  function automatic void sin_flush();
    sin_q.delete();
    sout_q.delete();
    soutx_q.delete();
    soutv_q.delete();
  endfunction

  // ===========================================================================
  // Reference model of the endpoint
  // ===========================================================================
  int           r_e = 1;
  int           r_l = 1;
  bit           r_loc = 1'b0;
  int           r_gap = 0;
  int           r_dead = 0;
  bit           r_mode = 1'b0;
  int           r_ci = 1;
  int           r_w = 0;
  comp_chains_a r_state;
  comp_chains_a r_xs;
  comp_chains_a r_gold;
  bit           r_known = 1'b0;
  slice_t       r_fail_bits = '0;
  bit [31:0]    r_patterns = 0;
  bit           r_first_v = 1'b0;
  bit [31:0]    r_first_pat = 0;
  int           r_first_slice = 0;
  int           r_first_chain = 0;
  bit [31:0]    r_fail_count = 0;
  bit           r_fmt = 1'b0;
  bit           r_abort = 1'b0;
  bit           r_locked = 1'b0;

  // Logic BIST log bit and answer words
  bit           r_lb_fail = 1'b0;
  bit [6:0]     r_lb_status = '0;
  bit [31:0]    r_lb_patterns = 0;
  bit [31:0]    r_lb_misr = 0;

  // A bench that defines FAR_LBIST models logic BIST segments: its
  // lb_on_pair and lb_on_read see every CONFIG pair and READ first, in
  // stream order, and return 1 for those they have handled

  // Transfer index of the data word of the pair being modelled
  int unsigned  cfg_data_flit = 0;

  // Result of the newest compressed compare in the reference
  comp_out_t    last_fails;
  int           last_first_k;
  int           last_first_j;
  int           last_count;

  // Logs and pattern counter, kept across a SHIFT that a lock will cut
  typedef struct {
    slice_t    fail_bits;
    bit [31:0] patterns;
    bit [31:0] fail_count;
    bit        first_v;
    bit [31:0] first_pat;
    int        first_slice;
    int        first_chain;
  } ref_logs_t;

  function automatic ref_logs_t ref_logs();
    ref_logs_t logs;
    logs.fail_bits   = r_fail_bits;
    logs.patterns    = r_patterns;
    logs.fail_count  = r_fail_count;
    logs.first_v     = r_first_v;
    logs.first_pat   = r_first_pat;
    logs.first_slice = r_first_slice;
    logs.first_chain = r_first_chain;
    return logs;
  endfunction

  function automatic void ref_restore(ref_logs_t logs);
    r_fail_bits   = logs.fail_bits;
    r_patterns    = logs.patterns;
    r_fail_count  = logs.fail_count;
    r_first_v     = logs.first_v;
    r_first_pat   = logs.first_pat;
    r_first_slice = logs.first_slice;
    r_first_chain = logs.first_chain;
  endfunction

  function automatic void ref_clear_logs();
    r_fail_bits   = '0;
    r_first_v     = 1'b0;
    r_first_pat   = 0;
    r_first_slice = 0;
    r_first_chain = 0;
    r_fail_count  = 0;
    r_fmt         = 1'b0;
    r_abort       = 1'b0;
    r_lb_fail     = 1'b0;
    r_lb_status[5:0] = '0;
    epoch++;
  endfunction

  function automatic void ref_reset();
    r_e     = 1;
    r_l     = 1;
    r_loc   = 1'b0;
    r_gap   = 0;
    r_dead  = 0;
    r_mode  = 1'b0;
    r_ci    = 1;
    r_w     = 0;
    r_known = 1'b0;
    r_patterns = 0;
    r_lb_status   = '0;
    r_lb_patterns = 0;
    r_lb_misr     = 0;
    ref_clear_logs();
  endfunction

  function automatic slice_t emask(int e);
    return (e >= 64) ? '1 : ((64'd1 << e) - 1);
  endfunction

  function automatic int words_per_kind();
    return (r_e * r_l + 31) / 32;
  endfunction

  // Exactly one of start, continue and stop; compare only with start or
  // continue
  function automatic bit ref_lb_ctrl_legal(bit [31:0] data);
    return (data[31:4] == 0) && ($countones(data[3:0] & 4'b1011) == 1) &&
           !(data[2] && data[3]);
  endfunction

  // CONFIG pair legality and effect, from the register table
  function automatic bit ref_pair_legal(bit [31:0] idx, bit [31:0] data);
    bit legal;
    legal = 1'b0;
    case (idx)
      32'h0: legal = (data >= 1) && (data <= 64);
      32'h1: legal = (data >= 1) && (data <= 65535);
      32'h2: legal = ((data & ~32'h0000_FF01) == 0);
      32'h3: legal = (data <= 255);
      32'h4: legal = (data <= 3);
      32'h5: legal = comp_config_legal(data);
      32'h6, 32'h8, 32'h9, 32'hA: legal = 1'b1;
      32'h7: legal = (data <= 65535);
      32'hB: legal = ref_lb_ctrl_legal(data);
      default: legal = 1'b0;
    endcase
    return legal;
  endfunction

  // Logic BIST registers are left to a bench that defines FAR_LBIST
  function automatic void ref_config(bit [31:0] idx, bit [31:0] data);
`ifdef FAR_LBIST
    if (lb_on_pair(idx, data)) return;
`endif
    if (!ref_pair_legal(idx, data)) begin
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
      32'h4: begin
        if (data[0]) ref_clear_logs();
        if (data[1]) r_patterns = 0;
      end
      32'h6, 32'h7, 32'h8, 32'h9, 32'hA, 32'hB: ;
      default: begin
        if (data[0] != r_mode) ref_clear_logs();
        r_mode = data[0];
        r_ci   = int'(data[11:8]);
        r_w    = int'(data[21:16]);
      end
    endcase
  endfunction

  function automatic void ref_snapshot(bit [31:0] tag);
    words_t w;
    w[RESP_TAG]        = tag;
    w[RESP_STATUS]     = {28'd0, r_mode, r_abort, r_fmt, (r_fail_bits != '0) || r_lb_fail};
    w[RESP_PATTERNS]   = r_patterns;
    w[RESP_FIRST_PAT]  = r_first_v ? r_first_pat : 0;
    w[RESP_FIRST_LOC]  = r_first_v ? {1'b1, 9'd0, 6'(r_first_chain), 16'(r_first_slice)} : 0;
    w[RESP_FAIL_COUNT] = r_fail_count;
    w[RESP_CHAIN_LO]   = r_fail_bits[31:0];
    w[RESP_CHAIN_HI]   = r_fail_bits[63:32];
    w[RESP_LB_STATUS]   = 32'(r_lb_status);
    w[RESP_LB_PATTERNS] = r_lb_patterns;
    w[RESP_LB_MISR]     = r_lb_misr;
    ans_words.push_back(w);
    ans_epoch.push_back(epoch);
  endfunction

  // Merge one SHIFT's compare into the logs
  function automatic void ref_merge(slice_t fails, int first_k, int first_c, int count);
    if (fails != '0 && !r_first_v) begin
      r_first_v     = 1'b1;
      r_first_pat   = r_patterns;
      r_first_slice = first_k;
      r_first_chain = first_c;
    end
    r_fail_bits |= fails;
    r_fail_count = ({1'b0, r_fail_count} + 33'(count) > FAIL_COUNT_MAX) ? 32'(FAIL_COUNT_MAX) :
                   r_fail_count + 32'(count);
    r_patterns++;
  endfunction

  // Uncompressed compare of the unload against E under M
  function automatic void uncomp_compare(input comp_chains_a expv, input comp_chains_a mask,
                                         input bit km, output slice_t fails,
                                         output int first_k, output int first_c,
                                         output int count);
    fails   = '0;
    count   = 0;
    first_k = -1;
    first_c = 0;
    for (int k = 0; k < r_l; k++) begin
      slice_t d;
      slice_t sel;
      sel = (km ? mask[k] : '1) & emask(r_e);
      if ((r_xs[k] & sel) != '0) $fatal(1, "test bug: compared chain bit is unknown");
      d = (r_state[k] ^ expv[k]) & sel;
      if (d != '0 && first_k < 0) begin
        first_k = k;
        for (int c = 63; c >= 0; c--) begin
          if (d[c]) first_c = c;
        end
      end
      fails |= d;
      count += $countones(d);
    end
  endfunction

  // ===========================================================================
  // Capture plan and reference capture
  // ===========================================================================
  bit  plan_x_en = 1'b0;
  int  plan_id = 0;
  bit  plan_pol = 1'b0;
  int  plan_fc [$];
  int  plan_fp [$];
  int  plan_uc [$];
  int  plan_up [$];

  function automatic void set_plan(bit x_en, int id, bit pol, int fc [$], int fp [$]);
    plan_x_en = x_en;
    plan_id   = id;
    plan_pol  = pol;
    plan_fc   = fc;
    plan_fp   = fp;
  endfunction

  // Unknown sources of the next capture only
  function automatic void set_plan_unknowns(int uc [$], int up [$]);
    plan_uc = uc;
    plan_up = up;
  endfunction

  function automatic void clear_plan();
    plan_x_en = 1'b0;
    plan_id   = 0;
    plan_pol  = 1'b0;
    plan_fc.delete();
    plan_fp.delete();
    plan_uc.delete();
    plan_up.delete();
  endfunction

  // One capture sequence in the reference and in the core's queues. The
  // fault-free copy r_gold sees the same draws and no flips.
  function automatic void ref_capture();
    int npulse;
    int none [$];
    u_core.expect_load(r_known, r_state);
    u_core.expect_plan_x(plan_x_en, plan_id, plan_pol, plan_fc, plan_fp, plan_uc, plan_up);
    if (r_known) begin
      comp_chains_a gx;
      npulse = r_loc ? 2 : 1;
      r_gold = new[r_l];
      gx     = new[r_l];
      for (int p = 0; p < r_l; p++) begin
        r_gold[p] = r_state[p];
        gx[p]     = r_xs[p];
      end
      for (int n = 0; n < npulse; n++) begin
        u_core.capture_array_x(r_state, r_xs, r_l, plan_x_en, plan_id, plan_pol, n,
                               n == npulse - 1, plan_fc, plan_fp, plan_uc, plan_up);
        u_core.capture_array_x(r_gold, gx, r_l, plan_x_en, plan_id, plan_pol, n, 1'b0, none,
                               none, plan_uc, plan_up);
      end
    end
    clear_plan();
  endfunction

  // Withdraws the newest expected capture, one that a lock will cut
  function automatic void drop_capture();
    void'(u_core.chk_enable.pop_back());
    void'(u_core.chk_state.pop_back());
    u_core.cancel_plan();
  endfunction

  function automatic void ref_load(comp_chains_a sin);
    r_state = new[r_l];
    r_xs    = new[r_l];
    r_gold  = new[r_l];
    for (int p = 0; p < r_l; p++) begin
      r_state[p] = sin[p];
      r_xs[p]    = '0;
      r_gold[p]  = sin[p];
    end
    r_known = 1'b1;
  endfunction

  // Unload of the L shifts about to happen, from the reference chains
  function automatic void push_unload();
    for (int k = 0; k < r_l; k++) begin
      sout_q.push_back(r_known ? r_state[k] : '0);
      soutx_q.push_back(r_known ? r_xs[k] : '0);
      soutv_q.push_back(r_known);
    end
  endfunction

  // ===========================================================================
  // Packet builder
  // ===========================================================================
  bit [31:0] dest_mask = 32'd1 << EP_ID;
  bit        rand_flags = 1'b1;

  function automatic void push_hdr(bit [31:0] hdr, bit [31:0] mask, bit last_at_mask);
    in_q.push_back(mk_flit(hdr, 1'b0));
    in_q.push_back(mk_flit(mask, last_at_mask));
  endfunction

  // Header flags other than CMASK are ignored, so they are drawn at random
  function automatic bit [31:0] with_flags(bit [31:0] hdr, bit cmask);
    bit [3:0] flags;
    flags    = rand_flags ? 4'($urandom) : 4'd0;
    flags[0] = cmask;
    hdr[23:20] = flags;
    return hdr;
  endfunction

  // Kind, capture and flag bits of other packet types are ignored as well
  function automatic bit [31:0] other_hdr(pkt_type_e t, int unsigned len);
    bit [31:0] hdr;
    hdr = mk_hdr(t, 0, 0, 0, 0, len);
    if (rand_flags) hdr[27:20] = 8'($urandom);
    return hdr;
  endfunction

  task automatic send_config(bit [31:0] pairs [$]);
    push_hdr(other_hdr(PKT_CONFIG, pairs.size()), dest_mask, pairs.size() == 0);
    for (int i = 0; i < pairs.size(); i++) begin
      in_q.push_back(mk_flit(pairs[i], i == pairs.size() - 1));
    end
    for (int i = 0; i + 1 < pairs.size(); i += 2) begin
      cfg_data_flit = in_pops + in_q.size() - pairs.size() + i + 1;
      ref_config(pairs[i], pairs[i+1]);
    end
  endtask

  task automatic cfg1(bit [31:0] idx, bit [31:0] data);
    bit [31:0] p [$];
    p.push_back(idx);
    p.push_back(data);
    send_config(p);
  endtask

  task automatic set_mode(bit mode, int ci, int w);
    cfg1(32'h5, comp_config_word(mode, ci, w));
  endtask

  task automatic clear_logs();
    cfg1(32'h4, 32'h1);
  endtask

  task automatic send_read(bit [31:0] tag);
    push_hdr(other_hdr(PKT_READ, 1), dest_mask, 1'b0);
    in_q.push_back(mk_flit(tag, 1'b1));
`ifdef FAR_LBIST
    if (lb_on_read(tag)) return;
`endif
    ref_snapshot(tag);
  endtask

  task automatic send_capture();
    push_hdr(other_hdr(PKT_CAPTURE, 0), dest_mask, 1'b1);
    if (r_locked) begin
      r_abort = 1'b1;
      clear_plan();
      return;
    end
    ref_capture();
  endtask

  // Uncompressed payload: S, E and M words in turn, bit c of slice k at bit
  // k * E + c of its kind
  function automatic void uncomp_payload(ref bit [31:0] pay [$], input bit ks, input bit ke,
                                         input bit km, input comp_chains_a stim,
                                         input comp_chains_a expv, input comp_chains_a mask);
    bit [31:0] ws [$];
    bit [31:0] we [$];
    bit [31:0] wm [$];
    int        n;
    n = words_per_kind();
    for (int w = 0; w < n; w++) begin
      ws.push_back('0);
      we.push_back('0);
      wm.push_back('0);
    end
    for (int k = 0; k < r_l; k++) begin
      for (int c = 0; c < r_e; c++) begin
        int b;
        b = k * r_e + c;
        if (ks) ws[b / 32][b % 32] = stim[k][c];
        if (ke) we[b / 32][b % 32] = expv[k][c];
        if (km) wm[b / 32][b % 32] = mask[k][c];
      end
    end
    for (int w = 0; w < n; w++) begin
      if (ks) pay.push_back(ws[w]);
      if (ke) pay.push_back(we[w]);
      if (km) pay.push_back(wm[w]);
    end
  endfunction

  // One SHIFT in either mode, its payload from the chain slices
  // (uncompressed) or from the S, E and M fields (compressed). Framing: 0
  // exact, 1 ends after cut_at payload words, 2 runs one word past its
  // length, 3 abort flit at payload word cut_at, 4 sent whole but cut by a
  // lock that the test raises. A negative cut_at ends one word early or
  // aborts halfway. Pad bits and warm-up E and M fields carry random junk.
  task automatic send_shift_packet(bit comp, bit ks, bit ke, bit km, bit cap, bit cm,
                                   comp_chains_t chain_mask, comp_chains_a stim,
                                   comp_chains_a expv, comp_chains_a mask, comp_field_a s,
                                   comp_field_a ex, comp_field_a m, int framing,
                                   int len_error, int cut_at);
    bit [31:0]    pay [$];
    comp_field_a  ex_sent;
    comp_field_a  m_sent;
    comp_chains_a sin;
    int           len;
    bit           complete;

    // Payload and chain inputs
    if (comp) begin
      int slices;
      int sw;
      int nbits;
      slices  = r_w + r_l;
      sw      = comp_slice_width(r_ci, ks, ke, km);
      ex_sent = new[slices];
      m_sent  = new[slices];
      if (ke && ex.size() != slices) $fatal(1, "test bug: %0d E fields", ex.size());
      for (int t = 0; t < slices; t++) begin
        ex_sent[t] = (t < r_w || !ke) ? 8'($urandom) : ex[t];
        m_sent[t]  = (t < r_w || !km || m.size() != slices) ? 8'($urandom) : m[t];
      end
      comp_payload(pay, cm, chain_mask, r_ci, ks, ke, km, s, ex_sent, m_sent, slices);
      nbits = slices * sw;
      if (nbits % 32 != 0) begin
        pay[pay.size() - 1] |= $urandom << (nbits % 32);
      end
      len = comp_length(cm, r_w, r_l, sw);
      if (pay.size() != len) $fatal(1, "test bug: payload %0d words, length %0d", pay.size(), len);
      sin = comp_chain_inputs(s, r_ci, ks, r_w, r_l, r_e);
    end else begin
      uncomp_payload(pay, ks, ke, km, stim, expv, mask);
      sin = new[r_l];
      for (int k = 0; k < r_l; k++) sin[k] = ks ? (stim[k] & emask(r_e)) : '0;
    end

    // Framing
    len = pay.size() + len_error;
    for (int i = 0; i < len_error; i++) pay.push_back($urandom);
    for (int i = 0; i < -len_error && pay.size() != 0; i++) void'(pay.pop_back());
    if (cut_at < 0) cut_at = (framing == 1) ? pay.size() - 1 : pay.size() / 2;
    if (framing == 1) begin
      while (pay.size() > cut_at && pay.size() != 0) void'(pay.pop_back());
    end
    if (framing == 2) pay.push_back($urandom);
    push_hdr(with_flags(mk_hdr(PKT_SHIFT, ks, ke, km, cap, len), cm), dest_mask,
             pay.size() == 0);
    for (int i = 0; i < pay.size(); i++) begin
      bit ab;
      ab = (framing == 3) && (i == cut_at);
      in_q.push_back(mk_flit(pay[i], (i == pay.size() - 1) || (ab && 1'($urandom)), ab));
      if (ab) break;
    end

    // Reference
    if (len_error != 0) begin
      r_fmt = 1'b1;
      clear_plan();
      return;
    end
    if (r_locked) begin
      r_abort = 1'b1;
      clear_plan();
      return;
    end
    if (check_chain_inputs) begin
      for (int k = 0; k < r_l; k++) sin_q.push_back(sin[k]);
      push_unload();
    end
    complete = (framing == 0) || (framing == 3 && cut_at >= pay.size());
    if (!complete) begin
      if (framing >= 3) r_abort = 1'b1;
      else r_fmt = 1'b1;
      r_known = 1'b0;
      clear_plan();
      return;
    end
    if (ke) begin
      slice_t fails;
      int     first_k;
      int     first_c;
      int     count;
      if (!r_known) $fatal(1, "test bug: compare with unknown chain state");
      if (comp) begin
        comp_out_t out_fails;
        int        x_compared;
        comp_compare(r_state, r_xs, cm ? chain_mask : '0, r_e, r_w, r_l, ke, km, ex_sent,
                     m_sent, out_fails, first_k, first_c, count, x_compared);
        if (x_compared != 0) begin
          fail($sformatf("reference: %0d compared outputs have an unknown input", x_compared));
          $display("FAIL %s %s seed %0d: unknown reaches a compared output", BENCH, test_name,
                   seed);
          $fatal(1, "unknown compared");
        end
        fails        = slice_t'(out_fails);
        last_fails   = out_fails;
        last_first_k = first_k;
        last_first_j = first_c;
        last_count   = count;
      end else begin
        uncomp_compare(expv, mask, km, fails, first_k, first_c, count);
      end
      ref_merge(fails, first_k, first_c, count);
    end
    ref_load(sin);
    if (cap) ref_capture();
    else clear_plan();
  endtask

  // Uncompressed SHIFT. CMASK is drawn at random along with the other
  // header flags, because the uncompressed mode ignores it.
  task automatic send_shift(bit ks, bit ke, bit km, bit cap, comp_chains_a stim,
                            comp_chains_a expv, comp_chains_a mask, int framing = 0,
                            int len_error = 0);
    send_shift_packet(1'b0, ks, ke, km, cap, rand_flags && 1'($urandom), '0, stim, expv, mask,
                      no_fields(), no_fields(), no_fields(), framing, len_error, -1);
  endtask

  // Compressed SHIFT
  task automatic send_cshift(bit ks, bit ke, bit km, bit cap, bit cm, comp_chains_t chain_mask,
                             comp_field_a s, comp_field_a ex, comp_field_a m,
                             int framing = 0, int len_error = 0, int cut_at = -1);
    comp_chains_a none;
    send_shift_packet(1'b1, ks, ke, km, cap, cm, chain_mask, none, none, none, s, ex, m,
                      framing, len_error, cut_at);
  endtask

  // ===========================================================================
  // Test helpers
  // ===========================================================================
  int tag_next = 32'h100;

  // Harness wait bound
  // A harness wait longer than WAIT_LIMIT cycles ends the run with the name
  // of the task, well before the bench watchdog. The longest legal wait of
  // the endpoint benches is printed at the end of every run.
  localparam int unsigned WAIT_LIMIT = 1_000_000;

  int unsigned wait_longest = 0;
  string       wait_longest_in = "none";

  task automatic wait_step(string name, int unsigned since);
    @(posedge clk);
    if (cycle - since > wait_longest) begin
      wait_longest    = cycle - since;
      wait_longest_in = name;
    end
    if (cycle - since > WAIT_LIMIT) begin
      $display("FAIL %s %s seed %0d: %s waited more than %0d cycles, from cycle %0d to %0d",
               BENCH, test_name, seed, name, WAIT_LIMIT, since, cycle);
      $display("  queued %0d valid %0d ready %0d answers due %0d ring queued %0d passing %0d",
               in_q.size(), in_valid, in_ready, ans_words.size(), ring_q.size(), pass_q.size());
      $fatal(1, name);
    end
  endtask

  task automatic wait_idle();
    int unsigned since;
    since = cycle;
    while (in_q.size() != 0 || in_valid) wait_step("wait_idle", since);
    repeat (60) @(posedge clk);
  endtask

  // Send a READ and wait for every expected answer
  task automatic sync_read();
    int unsigned since;
    send_read(tag_next++);
    since = cycle;
    while (ans_words.size() != 0) wait_step("sync_read", since);
    repeat (4) @(posedge clk);
  endtask

  function automatic comp_field_a rand_fields(int n, int width);
    comp_field_a f;
    f = new[n];
    for (int t = 0; t < n; t++) f[t] = 8'($urandom) & 8'((1 << width) - 1);
    return f;
  endfunction

  function automatic comp_chains_a rand_slices(int l);
    comp_chains_a sl;
    sl = new[l];
    for (int k = 0; k < l; k++) sl[k] = {$urandom, $urandom};
    return sl;
  endfunction

  function automatic comp_field_a no_fields();
    comp_field_a f;
    return f;
  endfunction

  // Reset in mid-traffic: queues, expected captures and the reference start
  // again, and reset ends with the core model at one position
  task automatic reset_in_traffic();
    rst_n <= 1'b0;
    @(posedge clk);
    in_q.delete();
    ring_q.delete();
    pass_q.delete();
    ans_words.delete();
    ans_epoch.delete();
    u_core.chk_enable.delete();
    u_core.chk_state.delete();
    while (u_core.plan_x.size() != 0) u_core.cancel_plan();
    repeat (5) @(posedge clk);
    if (in_ready || ring_in_ready || ring_out_valid) fail("ports active in reset");
    sin_flush();
    ref_reset();
    u_core.set_length(1);
    u_core.set_timing(0, 0, 1'b0);
    rst_n <= 1'b1;
  endtask

  // ===========================================================================
  // Start and end of a run
  // ===========================================================================
  task automatic start_test(int ring_packets);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    void'($urandom(seed));
    u_core.set_draw_seed(int'(seed));
    $display("%s %s seed %0d", BENCH, test_name, seed);
    ref_reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    in_gap_pct = 10;
    for (int i = 0; i < ring_packets; i++) ring_send($urandom_range(8));
  endtask

  task automatic finish_test();
    int unsigned since;
    sync_read();
    since = cycle;
    while (ring_q.size() != 0 || pass_q.size() != 0) wait_step("finish_test", since);
    repeat (20) @(posedge clk);

    errors += u_core.errors;
    if (u_core.chk_enable.size() != 0) fail("expected captures that never happened");
    if (sin_q.size() != 0) fail($sformatf("%0d expected shifts never happened", sin_q.size()));
    if (sout_q.size() != 0) fail("unload checks left over");
    $display("answers %0d merged %0d captures %0d shifts %0d checked %0d unloads %0d", answers,
             skipped, u_core.seq_count, u_core.shift_count, sin_checked, sout_checked);
    $display("WAIT longest harness wait %0d cycles in %s, limit %0d", wait_longest,
             wait_longest_in, WAIT_LIMIT);
    if (errors == 0 && answers > 0) begin
      $display("PASS %s %s seed %0d", BENCH, test_name, seed);
    end else begin
      $display("FAIL %s %s seed %0d errors %0d", BENCH, test_name, seed, errors);
      $fatal(1, "failed");
    end
    $finish;
  endtask
