// =============================================================================
// kd_scan_ref_pkg.sv : scan packet, capture and endpoint log reference
// =============================================================================

package kd_scan_ref_pkg;

  import kd_pkg::*;
  import kd_comp_ref_pkg::*;

  typedef logic [MAX_CHAINS-1:0] slice_t;
  typedef logic [DATA_W-1:0]     word_t;

  // ===========================================================================
  // Fixed capture function of every core model
  // ===========================================================================
  // Each captured bit mixes its own chain, the neighbouring chain and the
  // next position, so once and twice (launch-off-capture) give different
  // states and every chain position matters.
  localparam slice_t CAP_TAP  = 64'hA5A5_5A5A_C3C3_3C3C;
  localparam slice_t CAP_SALT = 64'h9E37_79B9_7F4A_7C15;

  typedef struct {
    int unsigned pos;
    int unsigned chain;
    logic        value;
  } defect_t;

  // A flop that captures an unknown value at every capture pulse
  typedef struct {
    int unsigned pos;
    int unsigned chain;
  } xcell_t;

  function automatic slice_t chain_mask(input int unsigned chains);
    if (chains >= MAX_CHAINS) return '1;
    return (slice_t'(1) << chains) - slice_t'(1);
  endfunction

  // One capture pulse on a state of len positions, position 0 next to scan out
  function automatic void capture_once(ref slice_t st[], input int unsigned len,
                                       ref defect_t defects[$]);
    slice_t nx[];
    nx = new[len];
    for (int unsigned p = 0; p < len; p++) begin
      nx[p] = {st[p][MAX_CHAINS-2:0], st[p][MAX_CHAINS-1]}
              ^ (st[(p + 1) % len] & CAP_TAP)
              ^ (slice_t'(p) * CAP_SALT);
    end
    foreach (defects[i]) begin
      if (defects[i].pos < len) nx[defects[i].pos][defects[i].chain] = defects[i].value;
    end
    for (int unsigned p = 0; p < len; p++) st[p] = nx[p];
  endfunction

  // Unknown flags through one capture pulse: a captured bit is unknown when
  // any bit that the capture function reads is, or when its flop is an
  // unknown source. A defect forces a known value.
  function automatic void capture_once_x(ref slice_t xm[], input int unsigned len,
                                         ref xcell_t xcells[$], ref defect_t defects[$]);
    slice_t nx[];
    nx = new[len];
    for (int unsigned p = 0; p < len; p++) begin
      nx[p] = {xm[p][MAX_CHAINS-2:0], xm[p][MAX_CHAINS-1]} | (xm[(p + 1) % len] & CAP_TAP);
    end
    foreach (xcells[i]) begin
      if (xcells[i].pos < len) nx[xcells[i].pos][xcells[i].chain] = 1'b1;
    end
    foreach (defects[i]) begin
      if (defects[i].pos < len) nx[defects[i].pos][defects[i].chain] = 1'b0;
    end
    for (int unsigned p = 0; p < len; p++) xm[p] = nx[p];
  endfunction

  // Value of an unknown source at one capture pulse, from the test seed
  function automatic logic x_draw(input longint unsigned seed, input longint unsigned pulse,
                                  input int unsigned pos, input int unsigned chain);
    longint unsigned z;
    z = seed ^ (pulse * 64'h9E37_79B9_7F4A_7C15) ^ (longint'(pos) << 8) ^ longint'(chain);
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    z = z ^ (z >> 31);
    return z[17];
  endfunction

  // ===========================================================================
  // Packet building (interface specification 4.2)
  // ===========================================================================
  function automatic int unsigned kind_words(input int unsigned chains, input int unsigned len);
    return (chains * len + DATA_W - 1) / DATA_W;
  endfunction

  // L slices of E bits, densely packed, least significant bit first
  function automatic void pack_kind(ref slice_t sl[], input int unsigned chains,
                                    input int unsigned len, ref word_t words[]);
    int unsigned nw = kind_words(chains, len);
    longint unsigned b;
    words = new[nw];
    foreach (words[i]) words[i] = '0;
    for (int unsigned k = 0; k < len; k++) begin
      for (int unsigned c = 0; c < chains; c++) begin
        b = longint'(k) * chains + c;
        words[b / DATA_W][b % DATA_W] = sl[k][c];
      end
    end
  endfunction

  // Slice k of one kind from the kind's own words (endpoint rule 2.4)
  function automatic slice_t unpack_slice(ref word_t words[], input int unsigned chains,
                                          input int unsigned k);
    slice_t s = '0;
    longint unsigned b;
    for (int unsigned c = 0; c < chains; c++) begin
      b = longint'(k) * chains + c;
      s[c] = words[b / DATA_W][b % DATA_W];
    end
    return s;
  endfunction

  // Kinds interleaved word by word in the order S, E, M
  function automatic void interleave(input bit has_s, input bit has_e, input bit has_m,
                                     ref word_t ws[], ref word_t we[], ref word_t wm[],
                                     input int unsigned nw, ref word_t payload[$]);
    for (int unsigned i = 0; i < nw; i++) begin
      if (has_s) payload.push_back(ws[i]);
      if (has_e) payload.push_back(we[i]);
      if (has_m) payload.push_back(wm[i]);
    end
  endfunction

  function automatic word_t shift_header(input bit s, input bit e, input bit m, input bit cap,
                                         input int unsigned length);
    pkt_hdr_t h;
    h         = '0;
    h.ptype   = PKT_SHIFT;
    h.kind_s  = s;
    h.kind_e  = e;
    h.kind_m  = m;
    h.capture = cap;
    h.length  = PKT_LEN_W'(length);
    return word_t'(h);
  endfunction

  // Compacted outputs of the compressed mode
  localparam int unsigned CO_OUTPUTS = 8;

  // Fields of a compressed SHIFT payload. The chain mask is zero without
  // CMASK.
  function automatic void comp_unpack(input word_t payload[$], input bit cmask,
                                      input int unsigned ci, input bit s, input bit e,
                                      input bit m, input int unsigned slices,
                                      output comp_field_a sf, output comp_field_a ef,
                                      output comp_field_a mf, output comp_chains_t blocked);
    int unsigned     sw;
    int unsigned     base;
    longint unsigned b;
    logic [23:0]     v;
    int unsigned     at;
    sw      = comp_slice_width(ci, s, e, m);
    base    = cmask ? 2 : 0;
    blocked = cmask ? {payload[1], payload[0]} : '0;
    sf      = new[slices];
    ef      = new[slices];
    mf      = new[slices];
    for (int unsigned t = 0; t < slices; t++) begin
      v = '0;
      for (int unsigned i = 0; i < sw; i++) begin
        b    = longint'(t) * sw + i;
        v[i] = payload[base + b / DATA_W][b % DATA_W];
      end
      at    = 0;
      sf[t] = '0;
      ef[t] = '0;
      mf[t] = '0;
      if (s) begin
        for (int unsigned i = 0; i < ci; i++) sf[t][i] = v[at + i];
        at += ci;
      end
      if (e) begin
        ef[t] = v[at +: 8];
        at += 8;
      end
      if (m) mf[t] = v[at +: 8];
    end
  endfunction

  // ===========================================================================
  // Logic BIST helpers
  // ===========================================================================
  function automatic bit ep_pair_legal(input word_t index, input word_t data);
    case (index)
      32'(EP_REG_CHAINS):   return data >= 1 && data <= MAX_CHAINS;
      32'(EP_REG_LENGTH):   return data >= 1 && data <= 65535;
      32'(EP_REG_CAPMODE):  return (data & ~32'h0000_FF01) == 0;
      32'(EP_REG_DEAD):     return (data & ~32'h0000_00FF) == 0;
      32'(EP_REG_CTRL):     return (data & ~32'h0000_0003) == 0;
      32'(EP_REG_CONFIG):   return comp_config_legal(data);
      32'(EP_REG_LB_SEED), 32'(EP_REG_LB_EXPECT), 32'(EP_REG_LB_MASK_LO),
      32'(EP_REG_LB_MASK_HI): return 1'b1;
      32'(EP_REG_LB_COUNT): return (data & ~32'h0000_FFFF) == 0;
      32'(EP_REG_LB_CTRL):  return kd_lbist_ref_pkg::lb_ctrl_legal(data);
      default:              return 1'b0;
    endcase
  endfunction

  // What a legal start, continue or stop pair did at an endpoint
  typedef enum int unsigned {
    LB_ACCEPTED,
    LB_REFUSED,
    LB_BUSY,
    LB_STOPPED,
    LB_IDLE_STOP
  } lb_outcome_e;

  // One such pair, with the registers an accepted segment used and what it
  // made: shifts and capture sequences, to its end or to its abort
  typedef struct {
    bit              stop;
    bit              start;
    lb_outcome_e     outcome;
    int unsigned     chains;
    int unsigned     len;
    bit              loc;
    int unsigned     dead;
    int unsigned     gap;
    int unsigned     count;
    bit              compare;
    bit              aborted;
    longint unsigned shifts;
    int unsigned     caps;
    bit              held;
    word_t           held_tag;
  } lb_event_t;

  function automatic lb_event_t lb_event(input bit stop, input bit start,
                                         input lb_outcome_e outcome);
    lb_event_t ev;
    ev.stop    = stop;
    ev.start   = start;
    ev.outcome = outcome;
    ev.chains  = 0;
    ev.len     = 0;
    ev.loc     = 1'b0;
    ev.dead    = 0;
    ev.gap     = 0;
    ev.count   = 0;
    ev.compare = 1'b0;
    ev.aborted = 1'b0;
    ev.shifts   = 0;
    ev.caps     = 0;
    ev.held     = 1'b0;
    ev.held_tag = '0;
    return ev;
  endfunction

  // The core model's capture function for the LBIST reference. It keeps the
  // chain state before each capture sequence for the core check.
  class lb_scan_core extends kd_lbist_ref_pkg::lb_core_c;
    defect_t defects[$];
    xcell_t  xcells[$];
    slice_t  cap_states[$];
    slice_t  cap_xms[$];

    virtual function void capture(ref kd_lbist_ref_pkg::lb_chains_a st,
                                  ref kd_lbist_ref_pkg::lb_chains_a xs, input int pattern,
                                  input int pulse, input bit last);
      slice_t v [];
      slice_t x [];
      v = new[st.size()];
      x = new[st.size()];
      foreach (st[p]) begin
        v[p] = st[p];
        x[p] = xs[p];
      end
      if (pulse == 0) begin
        foreach (v[p]) begin
          cap_states.push_back(v[p]);
          cap_xms.push_back(x[p]);
        end
      end
      capture_once(v, st.size(), defects);
      capture_once_x(x, st.size(), xcells, defects);
      foreach (st[p]) begin
        st[p] = v[p];
        xs[p] = x[p];
      end
    endfunction
  endclass

  // ===========================================================================
  // Endpoint and core reference
  // ===========================================================================
  typedef word_t resp_t [RESP_WORDS];
  typedef word_t word_q_t [$];

  // Response FIFO of the sink, in words, and the whole answers it holds
  localparam int unsigned RSP_FIFO_WORDS = 512;
  localparam int unsigned RSP_FIFO_PKTS  = RSP_FIFO_WORDS / (RESP_WORDS + 1);

  class ep_ref;
    int unsigned id;
    // CONFIG registers
    int unsigned chains = 1;
    int unsigned chains_planned = 1;
    int unsigned len    = 1;
    bit          loc    = 1'b0;
    int unsigned dead   = 0;
    int unsigned gap    = 0;
    // Core model mirror: physical length and state, with its defects
    int unsigned core_len;
    slice_t      st[];
    bit          known;
    defect_t     defects[$];
    // Logs
    slice_t      chain_fail;
    int unsigned patterns;
    bit          first_valid;
    int unsigned first_pat;
    int unsigned first_chain;
    int unsigned first_slice;
    int unsigned fail_count;
    bit          fmt_err;
    bit          abort_err;
    int unsigned merges;
    // Logic BIST registers, status, pattern total, MISR and the LBIST fail
    word_t       lb_seed;
    int unsigned lb_count;
    word_t       lb_expect;
    slice_t      lb_mask;
    logic [LB_ST_W-1:0] lb_status;
    word_t       lb_total;
    word_t       lb_misr;
    bit          lb_fail;
    // Running segment, PRPG load and saved states, held READ
    bit          lb_running;
    bit          lb_cmp;
    comp_gen_t   lb_g0;
    comp_gen_t   lb_saved;
    bit          lb_held;
    word_t       lb_held_tag;
    int          lb_seg;
    lb_event_t   lb_events[$];
    // Shifts and capture sequences of each aborted segment, seen at the core
    longint unsigned lb_obs_shifts[$];
    int unsigned     lb_obs_caps[$];
    // Program-time copy, which cannot size a stopped segment, so a capture
    // on the chains that the stop left unknown is no error there
    bit          planning;
    // Compressed mode and the unknown flags of the core mirror
    bit          comp;
    int unsigned ci;
    int unsigned warm;
    slice_t      xm[];
    xcell_t      xcells[$];
    longint unsigned x_seen;
    int unsigned errors;
    // Observable products: states before every capture, READ answers
    slice_t      cap_states[$];
    slice_t      cap_xms[$];
    int unsigned cap_lens[$];
    resp_t       answers[$];
    int unsigned shifts_done;

    function new(input int unsigned ep);
      id = ep;
      reset();
    endfunction

    function void reset();
      chains      = 1;
      len         = 1;
      loc         = 1'b0;
      dead        = 0;
      gap         = 0;
      comp        = 1'b0;
      ci          = 1;
      warm        = 0;
      clear_logs();
      patterns    = 0;
      lb_reset();
      cap_states.delete();
      cap_xms.delete();
      cap_lens.delete();
      answers.delete();
    endfunction

    function void ref_error(input string msg);
      errors++;
      $display("ERROR ep_ref %0d: %s", id, msg);
    endfunction

    function void clear_logs();
      chain_fail  = '0;
      first_valid = 1'b0;
      first_pat   = 0;
      first_chain = 0;
      first_slice = 0;
      fail_count  = 0;
      fmt_err     = 1'b0;
      abort_err   = 1'b0;
      merges      = 0;
      lb_fail     = 1'b0;
      lb_status[LB_ST_BUSY_BIT:0] = '0;
    endfunction

    function void lb_reset();
      lb_seed     = '0;
      lb_count    = 0;
      lb_expect   = '0;
      lb_mask     = '0;
      lb_status   = '0;
      lb_total    = '0;
      lb_misr     = '0;
      lb_fail     = 1'b0;
      lb_running  = 1'b0;
      lb_cmp      = 1'b0;
      lb_g0       = '0;
      lb_saved    = '0;
      lb_held     = 1'b0;
      lb_held_tag = '0;
      lb_seg      = -1;
      lb_events.delete();
      lb_obs_shifts.delete();
      lb_obs_caps.delete();
    endfunction

    // -------------------------------------------------------------------------
    // Logic BIST
    // -------------------------------------------------------------------------
    // A legal start or continue pair while no segment runs
    function void lb_begin(input word_t data);
      lb_event_t ev;
      ev         = lb_event(1'b0, data[LB_CTRL_START_BIT], LB_ACCEPTED);
      ev.compare = data[LB_CTRL_COMPARE_BIT];
      if ((ev.start && lb_seed == 0) || lb_count == 0 || (!ev.start && !lb_status[LB_ST_CONT_BIT]))
      begin
        lb_status[LB_ST_REFUSED_BIT] = 1'b1;
        lb_status[LB_ST_CONT_BIT]    = 1'b0;
        ev.outcome = LB_REFUSED;
        lb_events.push_back(ev);
        return;
      end
      ev.outcome = LB_ACCEPTED;
      ev.chains  = chains;
      ev.len     = len;
      ev.loc     = loc;
      ev.dead    = dead;
      ev.gap     = gap;
      ev.count   = lb_count;
      lb_events.push_back(ev);
      lb_seg = lb_events.size() - 1;
      if (ev.start) begin
        clear_logs();
        lb_misr  = '0;
        lb_total = '0;
        lb_g0    = comp_gen_t'(lb_seed);
      end else begin
        lb_g0 = lb_saved;
      end
      lb_status[LB_ST_FAIL_BIT:LB_ST_DONE_BIT] = '0;
      lb_running = 1'b1;
      lb_cmp     = ev.compare;
    endfunction

    // Runs the segment through the LBIST reference for at most max_shifts
    // shifts and max_caps capture sequences, in the order of the segment
    // sequence, and leaves the chains, the MISR and the pattern total as
    // they were then. Returns 1 when the whole segment ran.
    function bit lb_run(input longint unsigned max_shifts, input int unsigned max_caps);
      kd_lbist_ref_pkg::lb_seg_t    seg;
      kd_lbist_ref_pkg::lb_result_c r;
      lb_scan_core                  core;
      slice_t                       base [];
      slice_t                       base_x [];
      longint unsigned              full;
      longint unsigned              n;
      int unsigned                  caps;
      int unsigned                  nl;
      int unsigned                  q;
      int unsigned                  j;
      bit                           whole;
      nl = lb_events[lb_seg].len;
      if (nl != core_len) begin
        ref_error($sformatf("LBIST with L %0d on a core of length %0d", nl, core_len));
        return 1'b0;
      end
      seg.e      = lb_events[lb_seg].chains;
      seg.l      = nl;
      seg.p      = lb_events[lb_seg].count;
      seg.loc    = lb_events[lb_seg].loc;
      seg.dead   = lb_events[lb_seg].dead;
      seg.gap    = lb_events[lb_seg].gap;
      seg.mask   = comp_chains_t'(lb_mask);
      seg.g0     = lb_g0;
      seg.misr0  = lb_misr;
      seg.total0 = lb_total;
      core         = new();
      core.defects = defects;
      core.xcells  = xcells;
      r = kd_lbist_ref_pkg::lb_run(seg, core);
      if (r.x_entered != 0) ref_error($sformatf("%0d unknown compacted bits enter the MISR",
                                                r.x_entered));

      // How far it got: q whole loads and j shifts of the next, caps captures
      full  = longint'(seg.p + 1) * nl;
      n     = (max_shifts < full) ? max_shifts : full;
      caps  = (max_caps < seg.p) ? max_caps : seg.p;
      whole = (n == full) && (caps == seg.p);
      q     = n / nl;
      j     = n % nl;
      if (!((j == 0 && (caps == q || caps + 1 == q)) || (j != 0 && caps == q))
          || caps > seg.p) begin
        ref_error($sformatf({"%0d shifts and %0d capture sequences seen at the core do not ",
                             "follow the segment sequence"}, max_shifts, max_caps));
      end

      // Chains: what the last capture left, or the pre-segment state, moved on
      // by the j shifts of the load in progress
      base   = new[nl];
      base_x = new[nl];
      for (int unsigned k = 0; k < nl; k++) begin
        if (caps == 0 && q == 0) begin
          base[k]   = st[k];
          base_x[k] = xm[k];
        end else if (caps == q) begin
          base[k]   = slice_t'(r.unload[q * nl + k]);
          base_x[k] = slice_t'(r.unload_x[q * nl + k]);
        end else begin
          base[k]   = slice_t'(r.sin[(q - 1) * nl + k]);
          base_x[k] = '0;
        end
      end
      for (int unsigned k = 0; k < nl; k++) begin
        if (k < nl - j) begin
          st[k] = base[k + j];
          xm[k] = base_x[k + j];
        end else begin
          st[k] = slice_t'(r.sin[q * nl + k - (nl - j)]);
          xm[k] = '0;
        end
      end
      if (q >= 1) known = 1'b1;
      for (int unsigned k = 0; k < caps * nl; k++) begin
        cap_states.push_back(core.cap_states[k]);
        cap_xms.push_back(core.cap_xms[k]);
      end
      for (int unsigned c = 0; c < caps; c++) cap_lens.push_back(nl);
      lb_misr  = r.misr_after(int'(n));
      lb_total = r.total_after(int'(n));
      if (whole) lb_saved = r.saved;
      shifts_done += n;
      lb_events[lb_seg].shifts = n;
      lb_events[lb_seg].caps   = caps;
      return whole;
    endfunction

    // Segment end after a whole segment: verdict, then the held READ
    function void lb_end();
      if (!lb_running) return;
      if (!lb_run(64'hFFFF_FFFF_FFFF_FFFF, 32'hFFFF_FFFF)) ref_error("segment cut short");
      lb_status[LB_ST_DONE_BIT] = 1'b1;
      lb_status[LB_ST_CONT_BIT] = 1'b1;
      if (lb_cmp) begin
        if (lb_misr == lb_expect) begin
          lb_status[LB_ST_PASS_BIT] = 1'b1;
        end else begin
          lb_status[LB_ST_FAIL_BIT] = 1'b1;
          lb_fail = 1'b1;
        end
      end
      lb_running = 1'b0;
      lb_answer_held();
    endfunction

    // Segment ended by a stop or the lock after the shifts and capture
    // sequences seen at the core. Without that count (the program-time
    // model) the chains and the MISR are left unknown.
    function void lb_abort();
      if (!lb_running) return;
      if (lb_obs_shifts.size() == 0) begin
        known = 1'b0;
      end else if (lb_run(lb_obs_shifts.pop_front(), lb_obs_caps.pop_front())) begin
        ref_error("aborted segment ran to its end");
      end
      lb_events[lb_seg].aborted = 1'b1;
      lb_status[LB_ST_ABORTED_BIT] = 1'b1;
      lb_status[LB_ST_CONT_BIT]    = 1'b0;
      lb_running = 1'b0;
      lb_answer_held();
    endfunction

    function void lb_lock_abort();
      if (!lb_running) return;
      abort_err = 1'b1;
      lb_abort();
    endfunction

    function void lb_answer_held();
      if (!lb_held) return;
      lb_held = 1'b0;
      lb_events[lb_seg].held     = 1'b1;
      lb_events[lb_seg].held_tag = lb_held_tag;
      answer(lb_held_tag);
    endfunction

    // A legal LB_CTRL pair
    function void lb_control(input word_t data);
      if (data[LB_CTRL_STOP_BIT]) begin
        lb_events.push_back(lb_event(1'b1, 1'b0, lb_running ? LB_STOPPED : LB_IDLE_STOP));
        lb_abort();
      end else begin
        lb_begin(data);
      end
    endfunction

    function ep_ref clone();
      ep_ref src;
      ep_ref c;
      src = this;
      c   = new src;
      return c;
    endfunction

    // MISR after one more segment of count patterns from the stored
    // registers, run on a copy
    function word_t lb_predict(input bit start, input int unsigned count);
      ep_ref c;
      c = clone();
      c.lb_count = count;
      c.lb_held  = 1'b0;
      c.lb_begin(start ? 32'h1 : 32'h2);
      c.lb_end();
      return c.lb_misr;
    endfunction

    // Core chains of the given length, all flops zero
    function void set_core(input int unsigned l);
      core_len = l;
      st       = new[l];
      xm       = new[l];
      foreach (st[p]) st[p] = '0;
      foreach (xm[p]) xm[p] = '0;
      known       = 1'b1;
      shifts_done = 0;
    endfunction

    // STATUS bit 0 of an answer
    function bit any_fail();
      return (chain_fail != 0) || lb_fail;
    endfunction

    function bit addressed(input logic [NUM_EPS-1:0] mask);
      return mask[id];
    endfunction

    function void config_pair(input word_t index, input word_t data);
      if (!ep_pair_legal(index, data)) begin
        fmt_err = 1'b1;
        return;
      end
      // While a segment runs only a stop takes effect
      if (lb_running && !(index == 32'(EP_REG_LB_CTRL) && data[LB_CTRL_STOP_BIT])) begin
        lb_status[LB_ST_BUSY_BIT] = 1'b1;
        if (index == 32'(EP_REG_LB_CTRL)) begin
          lb_events.push_back(lb_event(1'b0, data[LB_CTRL_START_BIT], LB_BUSY));
        end
        return;
      end
      case (index)
        32'(EP_REG_CHAINS):  chains = data;
        32'(EP_REG_LENGTH):  len = data;
        32'(EP_REG_CAPMODE): begin
          loc = data[0];
          gap = data[15:8];
        end
        32'(EP_REG_DEAD):    dead = data[7:0];
        32'(EP_REG_CONFIG): begin
          if (data[0] != comp) clear_logs();
          comp = data[0];
          ci   = data[11:8];
          warm = data[21:16];
        end
        32'(EP_REG_CTRL): begin
          if (data[EP_CTRL_CLEAR_LOGS_BIT]) clear_logs();
          if (data[EP_CTRL_CLEAR_COUNT_BIT]) patterns = 0;
        end
        32'(EP_REG_LB_SEED):    lb_seed   = data;
        32'(EP_REG_LB_COUNT):   lb_count  = data;
        32'(EP_REG_LB_EXPECT):  lb_expect = data;
        32'(EP_REG_LB_MASK_LO): lb_mask[31:0]  = data;
        32'(EP_REG_LB_MASK_HI): lb_mask[63:32] = data;
        default:                lb_control(data);
      endcase
    endfunction

    function void do_config(input logic [NUM_EPS-1:0] mask, input word_t payload[$]);
      if (!addressed(mask)) return;
      if (payload.size() % 2 != 0) begin
        fmt_err = 1'b1;
        return;
      end
      for (int i = 0; i + 1 < payload.size(); i += 2) config_pair(payload[i], payload[i + 1]);
    endfunction

    function void do_capture_seq();
      slice_t  tmp [];
      defect_t d [$];
      xcell_t  x [$];
      if (!known && !planning) ref_error("capture on an unknown state");
      for (int unsigned p = 0; p < core_len; p++) begin
        cap_states.push_back(st[p]);
        cap_xms.push_back(xm[p]);
      end
      cap_lens.push_back(core_len);
      tmp = st;
      d   = defects;
      x   = xcells;
      capture_once(tmp, core_len, d);
      capture_once_x(xm, core_len, x, d);
      if (loc) begin
        capture_once(tmp, core_len, d);
        capture_once_x(xm, core_len, x, d);
      end
      st = tmp;
    endfunction

    // A SHIFT that arrives whole (length as in its header)
    function void do_shift(input logic [NUM_EPS-1:0] mask, input bit s, input bit e,
                           input bit m, input bit cap, input int unsigned length,
                           input word_t payload[$], input bit [2:0] flags = 3'b000);
      int unsigned nw;
      int unsigned nk;
      word_t       ws[];
      word_t       we[];
      word_t       wm[];
      slice_t      cm;
      slice_t      fails;
      slice_t      sl_s;
      slice_t      sl_e;
      slice_t      sl_m;
      bit          any;
      int unsigned idx;
      longint unsigned total;
      if (!addressed(mask)) return;
      if (lb_running) begin
        lb_status[LB_ST_BUSY_BIT] = 1'b1;
        return;
      end
      if (comp) begin
        do_shift_comp(s, e, m, cap, flags, length, payload);
        return;
      end
      nw = kind_words(chains, len);
      nk = int'(s) + int'(e) + int'(m);
      if (length != nk * nw) begin
        fmt_err = 1'b1;
        return;
      end
      if (len != core_len) begin
        ref_error($sformatf("bench core length %0d differs from L %0d", core_len, len));
      end
      ws  = new[nw];
      we  = new[nw];
      wm  = new[nw];
      idx = 0;
      for (int unsigned i = 0; i < nw; i++) begin
        if (s) ws[i] = payload[idx++];
        if (e) we[i] = payload[idx++];
        if (m) wm[i] = payload[idx++];
      end
      cm    = chain_mask(chains);
      any   = 1'b0;
      total = fail_count;
      for (int unsigned k = 0; k < len; k++) begin
        sl_s = s ? unpack_slice(ws, chains, k) : '0;
        if (e) begin
          sl_e  = unpack_slice(we, chains, k);
          sl_m  = m ? unpack_slice(wm, chains, k) : '1;
          fails = (st[k] ^ sl_e) & sl_m & cm;
          if (!known && fails != 0) ref_error("compare against an unknown state");
          if ((xm[k] & sl_m & cm) != 0) begin
            ref_error($sformatf("slice %0d: compared chains 0x%016h have unknown bits", k,
                                xm[k] & sl_m & cm));
          end
          if (fails != 0) begin
            if (!any && !first_valid) begin
              first_pat   = patterns;
              first_slice = k;
              for (int c = MAX_CHAINS - 1; c >= 0; c--) if (fails[c]) first_chain = c;
            end
            any        = 1'b1;
            chain_fail |= fails;
            total      += $countones(fails);
          end
        end
        x_seen += $countones(xm[k] & cm);
        st[k] = sl_s & cm;
        xm[k] = '0;
      end
      known       = 1'b1;
      shifts_done += len;
      if (any && !first_valid) first_valid = 1'b1;
      fail_count = (total > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(total);
      if (e) patterns++;
      if (cap) do_capture_seq();
    endfunction

    // Compressed SHIFT
    function void do_shift_comp(input bit s, input bit e, input bit m, input bit cap,
                                input bit [2:0] flags, input int unsigned length,
                                input word_t payload[$]);
      comp_field_a     sf;
      comp_field_a     ef;
      comp_field_a     mf;
      comp_chains_t    blocked;
      comp_chains_a    ins;
      comp_chains_a    unload;
      comp_chains_a    unknown;
      comp_out_t       fails;
      int              first_k;
      int              first_j;
      int              count;
      int              x_compared;
      int unsigned     sw;
      longint unsigned total;
      sw = comp_slice_width(ci, s, e, m);
      if (length != comp_length(flags[0], warm, len, sw)) begin
        fmt_err = 1'b1;
        return;
      end
      if (len != core_len) begin
        ref_error($sformatf("bench core length %0d differs from L %0d", core_len, len));
      end
      comp_unpack(payload, flags[0], ci, s, e, m, warm + len, sf, ef, mf, blocked);
      ins     = comp_chain_inputs(sf, ci, s, warm, len, chains);
      unload  = new[len];
      unknown = new[len];
      for (int unsigned k = 0; k < len; k++) begin
        unload[k]  = comp_chains_t'(st[k]);
        unknown[k] = comp_chains_t'(xm[k] & chain_mask(chains));
        x_seen    += $countones(unknown[k]);
      end
      comp_compare(unload, unknown, blocked, chains, warm, len, e, m, ef, mf, fails, first_k,
                   first_j, count, x_compared);
      if (x_compared != 0) begin
        ref_error($sformatf("%0d compared compacted bits have an unknown input", x_compared));
      end
      if (!known && fails != 0) ref_error("compare against an unknown state");
      if (fails != 0) begin
        if (!first_valid) begin
          first_valid = 1'b1;
          first_pat   = patterns;
          first_slice = first_k;
          first_chain = first_j;
        end
        chain_fail[CO_OUTPUTS-1:0] |= fails;
      end
      total      = longint'(fail_count) + count;
      fail_count = (total > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(total);
      for (int unsigned k = 0; k < len; k++) begin
        st[k] = slice_t'(ins[k]);
        xm[k] = '0;
      end
      known       = 1'b1;
      shifts_done += len;
      if (e) patterns++;
      if (cap) do_capture_seq();
    endfunction

    // The first n shifts of a SHIFT that was then cut by an abort flit, a
    // framing error, the lock or a reset: nothing logged, no capture
    function void do_partial(input logic [NUM_EPS-1:0] mask, input bit s, input bit e,
                             input bit m, input bit [2:0] flags, input word_t payload[$],
                             input int unsigned n, input bit abort, input bit frame);
      comp_field_a  sf;
      comp_field_a  ef;
      comp_field_a  mf;
      comp_chains_t blocked;
      comp_chains_a ins;
      word_t        ws[];
      int unsigned  nw;
      int unsigned  nk;
      slice_t       nst[];
      slice_t       nxm[];
      if (!addressed(mask)) return;
      if (abort) abort_err = 1'b1;
      if (frame) fmt_err = 1'b1;
      if (n == 0) return;
      if (n > len || len != core_len) begin
        ref_error($sformatf("%0d shifts of a cut SHIFT with L %0d, core %0d", n, len, core_len));
        known = 1'b0;
        return;
      end
      ins = new[len];
      if (comp) begin
        comp_unpack(payload, flags[0], ci, s, e, m, warm + len, sf, ef, mf, blocked);
        ins = comp_chain_inputs(sf, ci, s, warm, len, chains);
      end else begin
        // S words come first in each interleaved group
        nw  = kind_words(chains, len);
        nk  = 0;
        if (s) nk++;
        if (e) nk++;
        if (m) nk++;
        ws  = new[nw];
        for (int unsigned i = 0; i < nw; i++) begin
          if (s) ws[i] = payload[i * nk];
          else ws[i] = '0;
        end
        for (int unsigned k = 0; k < len; k++) begin
          ins[k] = comp_chains_t'(unpack_slice(ws, chains, k) & chain_mask(chains));
        end
      end
      nst = new[len];
      nxm = new[len];
      for (int unsigned p = 0; p < len; p++) begin
        if (p < len - n) begin
          nst[p] = st[p + n];
          nxm[p] = xm[p + n];
        end else begin
          nst[p] = slice_t'(ins[p - (len - n)]);
          nxm[p] = '0;
        end
      end
      st = nst;
      xm = nxm;
      shifts_done += n;
    endfunction

    // A SHIFT cut by an abort flit: some shifts made, nothing logged
    function void do_abort(input logic [NUM_EPS-1:0] mask);
      if (!addressed(mask)) return;
      abort_err = 1'b1;
      known     = 1'b0;
    endfunction

    function void do_capture(input logic [NUM_EPS-1:0] mask);
      if (!addressed(mask)) return;
      if (lb_running) begin
        lb_status[LB_ST_BUSY_BIT] = 1'b1;
        return;
      end
      do_capture_seq();
    endfunction

    // A READ during a segment is held, and a newer one replaces it. With
    // waits set, the program waits for this READ's answers, so the segment
    // is over before anything that follows.
    function void do_read(input logic [NUM_EPS-1:0] mask, input word_t tag,
                          input bit waits = 1'b0);
      if (!addressed(mask)) return;
      if (lb_running) begin
        if (lb_held && merges < 255) merges++;
        lb_held     = 1'b1;
        lb_held_tag = tag;
        if (waits) lb_end();
        return;
      end
      answer(tag);
    endfunction

    function void answer(input word_t tag);
      resp_t r;
      r[RESP_TAG]        = tag;
      r[RESP_STATUS]     = {16'h0, 8'(merges), 4'h0, comp, abort_err, fmt_err, any_fail()};
      r[RESP_PATTERNS]   = patterns;
      r[RESP_FIRST_PAT]  = first_valid ? first_pat : 0;
      r[RESP_FIRST_LOC]  = first_valid ? {1'b1, 9'h0, 6'(first_chain), 16'(first_slice)} : 0;
      r[RESP_FAIL_COUNT] = fail_count;
      r[RESP_CHAIN_LO]   = chain_fail[31:0];
      r[RESP_CHAIN_HI]   = chain_fail[63:32];
      r[RESP_LB_STATUS]  = 32'(lb_status);
      r[RESP_LB_PATTERNS] = lb_total;
      r[RESP_LB_MISR]    = lb_misr;
      answers.push_back(r);
    endfunction
  endclass

  // ===========================================================================
  // One packet of a test program, in stream order
  // ===========================================================================
  typedef enum int unsigned {
    SOP_CONFIG,
    SOP_SHIFT,
    SOP_CAPTURE,
    SOP_READ
  } sop_kind_e;

  class scan_op;
    sop_kind_e   kind;
    logic [NUM_EPS-1:0] mask;
    bit          s;
    bit          e;
    bit          m;
    bit          cap;
    int unsigned length;
    word_t       payload[$];
    bit          fetched;
    bit [2:0]    flags;
    logic [AXI_ADDR_W-1:0] addr;
    word_t       tag;
    // The program waits for this READ's answers before its next packet
    bit          waits;

    function word_t header();
      pkt_hdr_t h;
      h = '0;
      case (kind)
        SOP_CONFIG:  h.ptype = PKT_CONFIG;
        SOP_SHIFT:   h.ptype = PKT_SHIFT;
        SOP_CAPTURE: h.ptype = PKT_CAPTURE;
        default:     h.ptype = PKT_READ;
      endcase
      if (kind == SOP_SHIFT) begin
        h.kind_s  = s;
        h.kind_e  = e;
        h.kind_m  = m;
        h.capture = cap;
      end
      h.flags  = {1'b0, flags};
      h.length = PKT_LEN_W'(length);
      return word_t'(h);
    endfunction
  endclass

  function automatic string resp_name(input int unsigned w);
    case (w)
      0: return "TAG";
      1: return "STATUS";
      2: return "PATTERNS";
      3: return "FIRST_PAT";
      4: return "FIRST_LOC";
      5: return "FAIL_COUNT";
      6: return "CHAIN_LO";
      7: return "CHAIN_HI";
      8: return "LB_STATUS";
      9: return "LB_PATTERNS";
      10: return "LB_MISR";
      default: return "?";
    endcase
  endfunction

endpackage
