// =============================================================================
// kd_scan_ref_pkg.sv : scan packet, capture and endpoint log reference
// =============================================================================

package kd_scan_ref_pkg;

  import kd_pkg::*;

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
    // Observable products: states before every capture, READ answers
    slice_t      cap_states[$];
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
      clear_logs();
      patterns    = 0;
      cap_states.delete();
      cap_lens.delete();
      answers.delete();
      shifts_done = 0;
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
    endfunction

    // Core chains of the given length, all flops zero
    function void set_core(input int unsigned l);
      core_len = l;
      st       = new[l];
      foreach (st[p]) st[p] = '0;
      known = 1'b1;
    endfunction

    function bit addressed(input logic [NUM_EPS-1:0] mask);
      return mask[id];
    endfunction

    function void config_pair(input word_t index, input word_t data);
      case (index)
        32'(EP_REG_CHAINS): begin
          if (data >= 1 && data <= MAX_CHAINS) chains = data;
          else fmt_err = 1'b1;
        end
        32'(EP_REG_LENGTH): begin
          if (data >= 1 && data <= 65535) len = data;
          else fmt_err = 1'b1;
        end
        32'(EP_REG_CAPMODE): begin
          if ((data & ~32'h0000_FF01) == 0) loc = data[0];
          else fmt_err = 1'b1;
        end
        32'(EP_REG_DEAD): begin
          if ((data & ~32'h0000_00FF) != 0) fmt_err = 1'b1;
        end
        32'(EP_REG_CTRL): begin
          if ((data & ~32'h0000_0003) != 0) fmt_err = 1'b1;
          else begin
            if (data[EP_CTRL_CLEAR_LOGS_BIT]) clear_logs();
            if (data[EP_CTRL_CLEAR_COUNT_BIT]) patterns = 0;
          end
        end
        default: fmt_err = 1'b1;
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
      if (!known) begin
        $display("ERROR ep_ref %0d: capture on an unknown state", id);
      end
      for (int unsigned p = 0; p < core_len; p++) cap_states.push_back(st[p]);
      cap_lens.push_back(core_len);
      tmp = st;
      d   = defects;
      capture_once(tmp, core_len, d);
      if (loc) capture_once(tmp, core_len, d);
      st = tmp;
    endfunction

    // A SHIFT that arrives whole (length as in its header)
    function void do_shift(input logic [NUM_EPS-1:0] mask, input bit s, input bit e,
                           input bit m, input bit cap, input int unsigned length,
                           input word_t payload[$]);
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
      nw = kind_words(chains, len);
      nk = int'(s) + int'(e) + int'(m);
      if (length != nk * nw) begin
        fmt_err = 1'b1;
        return;
      end
      if (len != core_len) begin
        $display("ERROR ep_ref %0d: bench core length %0d differs from L %0d", id, core_len,
                 len);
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
          if (!known && fails != 0) begin
            $display("ERROR ep_ref %0d: compare against an unknown state", id);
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
        st[k] = sl_s & cm;
      end
      known       = 1'b1;
      shifts_done += len;
      if (any && !first_valid) first_valid = 1'b1;
      fail_count = (total > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(total);
      if (e) patterns++;
      if (cap) do_capture_seq();
    endfunction

    // A SHIFT cut by an abort flit: some shifts made, nothing logged
    function void do_abort(input logic [NUM_EPS-1:0] mask);
      if (!addressed(mask)) return;
      abort_err = 1'b1;
      known     = 1'b0;
    endfunction

    function void do_capture(input logic [NUM_EPS-1:0] mask);
      if (!addressed(mask)) return;
      do_capture_seq();
    endfunction

    function void do_read(input logic [NUM_EPS-1:0] mask, input word_t tag);
      resp_t r;
      if (!addressed(mask)) return;
      r[RESP_TAG]        = tag;
      r[RESP_STATUS]     = {16'h0, 8'(merges), 5'h0, abort_err, fmt_err, (chain_fail != 0)};
      r[RESP_PATTERNS]   = patterns;
      r[RESP_FIRST_PAT]  = first_valid ? first_pat : 0;
      r[RESP_FIRST_LOC]  = first_valid ? {1'b1, 9'h0, 6'(first_chain), 16'(first_slice)} : 0;
      r[RESP_FAIL_COUNT] = fail_count;
      r[RESP_CHAIN_LO]   = chain_fail[31:0];
      r[RESP_CHAIN_HI]   = chain_fail[63:32];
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
    logic [AXI_ADDR_W-1:0] addr;
    word_t       tag;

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
      default: return "?";
    endcase
  endfunction

endpackage
