// =============================================================================
// kd_lbist_ref_pkg.sv : reference model of endpoint logic BIST
// =============================================================================

package kd_lbist_ref_pkg;

  import kd_comp_ref_pkg::*;

  typedef comp_chains_t lb_slice_t;
  typedef lb_slice_t    lb_chains_a [];

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam bit [31:0] LB_REG_SEED    = 32'h6;
  localparam bit [31:0] LB_REG_COUNT   = 32'h7;
  localparam bit [31:0] LB_REG_EXPECT  = 32'h8;
  localparam bit [31:0] LB_REG_MASK_LO = 32'h9;
  localparam bit [31:0] LB_REG_MASK_HI = 32'hA;
  localparam bit [31:0] LB_REG_CTRL    = 32'hB;

  localparam int LB_CTRL_START    = 0;
  localparam int LB_CTRL_CONTINUE = 1;
  localparam int LB_CTRL_COMPARE  = 2;
  localparam int LB_CTRL_STOP     = 3;

  localparam int LB_ST_DONE    = 0;
  localparam int LB_ST_ABORTED = 1;
  localparam int LB_ST_PASS    = 2;
  localparam int LB_ST_FAIL    = 3;
  localparam int LB_ST_REFUSED = 4;
  localparam int LB_ST_BUSY    = 5;
  localparam int LB_ST_CONT    = 6;

  function automatic bit [31:0] lb_ctrl_word(bit start, bit cont, bit compare, bit stop);
    return {28'd0, stop, compare, cont, start};
  endfunction

  function automatic bit lb_ctrl_legal(bit [31:0] data);
    int ops;
    ops = int'(data[LB_CTRL_START]) + int'(data[LB_CTRL_CONTINUE]) + int'(data[LB_CTRL_STOP]);
    return (data[31:4] == 0) && (ops == 1) && !(data[LB_CTRL_COMPARE] && data[LB_CTRL_STOP]);
  endfunction

  // Legality of a data word at one of the six indices
  function automatic bit lb_reg_legal(bit [31:0] idx, bit [31:0] data);
    case (idx)
      LB_REG_COUNT: return data[31:16] == 0;
      LB_REG_CTRL:  return lb_ctrl_legal(data);
      default:      return 1'b1;
    endcase
  endfunction

  // ===========================================================================
  // MISR
  // ===========================================================================
  // q(x) = x^32 + x^22 + x^2 + x + 1; compacted bit j enters cell 4j
  localparam bit [32:0] LB_MISR_POLY = 33'h1_0040_0007;
  localparam int        LB_MISR_STEP = 4;

  function automatic bit [31:0] lb_misr_step(bit [31:0] m, comp_out_t d);
    bit [31:0] n;
    n = {m[30:0], 1'b0};
    if (m[31]) n ^= LB_MISR_POLY[31:0];
    for (int j = 0; j < COMP_CO; j++) begin
      n[LB_MISR_STEP * j] ^= d[j];
    end
    return n;
  endfunction

  // ===========================================================================
  // PRPG
  // ===========================================================================
  function automatic comp_gen_t lb_prpg_step(comp_gen_t g);
    return comp_gen_step(g, 0, '0);
  endfunction

  function automatic comp_gen_t lb_prpg_advance(comp_gen_t g, longint unsigned steps);
    for (longint unsigned n = 0; n < steps; n++) g = lb_prpg_step(g);
    return g;
  endfunction

  // ===========================================================================
  // Segment parameters and core capture
  // ===========================================================================
  typedef struct {
    int        e;
    int        l;
    int        p;
    bit        loc;
    int        dead;
    int        gap;
    lb_slice_t mask;
    bit [31:0] g0;
    bit [31:0] misr0;
    bit [31:0] total0;
  } lb_seg_t;

  // One capture pulse on the L positions of all 64 chains: st holds values
  // and xs unknown flags by position (0 next to scan out). Pattern counts
  // from 1 within the segment, and pulse is 0, or 1 for the capture pulse of
  // launch-off-capture, with last set on the final pulse of the sequence.
  virtual class lb_core_c;
    pure virtual function void capture(ref lb_chains_a st, ref lb_chains_a xs,
                                       input int pattern, input int pulse, input bit last);
  endclass

  // Capture with every flop the inverse of its own value, as in the worked
  // example
  class lb_invert_core_c extends lb_core_c;
    virtual function void capture(ref lb_chains_a st, ref lb_chains_a xs, input int pattern,
                                  input int pulse, input bit last);
      foreach (st[i]) st[i] = ~st[i];
    endfunction
  endclass

  // ===========================================================================
  // Segment results
  // ===========================================================================
  // Per shift s = q * L + j of the segment: PRPG after its step, chain
  // inputs, and for s >= L the unload, its unknown flags, the compacted
  // byte and the MISR after it entered. For s < L the MISR is misr0.
  class lb_result_c;
    lb_seg_t   seg;
    comp_gen_t prpg [];
    lb_slice_t sin [];
    lb_slice_t unload [];
    lb_slice_t unload_x [];
    comp_out_t compact [];
    bit [31:0] misr [];
    bit [31:0] saved;
    bit [31:0] total;
    bit [31:0] signature;
    lb_chains_a chains;
    int        x_entered;

    function int shifts();
      return (seg.p + 1) * seg.l;
    endfunction

    // MISR and pattern total after the first n shifts of the segment
    function bit [31:0] misr_after(int n);
      if (n <= 0) return seg.misr0;
      if (n > shifts()) n = shifts();
      return misr[n - 1];
    endfunction

    function bit [31:0] total_after(int n);
      int loads;
      if (n > shifts()) n = shifts();
      loads = n / seg.l;
      return seg.total0 + 32'((loads > 0) ? loads - 1 : 0);
    endfunction
  endclass

  // Compacted unload of one shift through the session mask
  function automatic comp_out_t lb_compact(lb_slice_t unload, lb_slice_t mask, int e);
    return comp_compact(unload, mask, e);
  endfunction

  function automatic lb_result_c lb_run(lb_seg_t seg, lb_core_c core);
    lb_result_c r;
    lb_chains_a st;
    lb_chains_a xs;
    comp_gen_t  g;
    bit [31:0]  m;
    int         n;
    r = new;
    r.seg      = seg;
    n          = (seg.p + 1) * seg.l;
    r.prpg     = new[n];
    r.sin      = new[n];
    r.unload   = new[n];
    r.unload_x = new[n];
    r.compact  = new[n];
    r.misr     = new[n];
    st = new[seg.l];
    xs = new[seg.l];
    foreach (st[i]) begin
      st[i] = '0;
      xs[i] = '1;
    end
    g = seg.g0;
    m = seg.misr0;
    r.x_entered = 0;
    for (int q = 0; q <= seg.p; q++) begin
      if (q == seg.p) r.saved = g;

      // Load q unloads the response to pattern q and loads pattern q + 1
      for (int j = 0; j < seg.l; j++) begin
        int s;
        s = q * seg.l + j;
        g = lb_prpg_step(g);
        r.prpg[s] = g;
        r.sin[s]  = comp_phase_shift(g, seg.e);
        if (q > 0) begin
          comp_out_t value;
          comp_out_t value_x;
          comp_compact_x(st[j], xs[j], seg.mask, seg.e, value, value_x);
          r.unload[s]   = st[j];
          r.unload_x[s] = xs[j];
          r.compact[s]  = value;
          r.x_entered  += $countones(value_x);
          m = lb_misr_step(m, value);
        end else begin
          r.unload[s]   = '0;
          r.unload_x[s] = '1;
          r.compact[s]  = '0;
        end
        r.misr[s] = m;
      end
      for (int j = 0; j < seg.l; j++) begin
        st[j] = r.sin[q * seg.l + j];
        xs[j] = '0;
      end

      // Capture of pattern q + 1
      if (q < seg.p) begin
        int pulses;
        pulses = seg.loc ? 2 : 1;
        for (int pulse = 0; pulse < pulses; pulse++) begin
          core.capture(st, xs, q + 1, pulse, pulse == pulses - 1);
        end
      end
    end
    r.signature = m;
    r.total     = seg.total0 + 32'(seg.p);
    r.chains    = st;
    return r;
  endfunction

  // Segment that continues where r ended, with its registers
  function automatic lb_seg_t lb_next_seg(lb_result_c r);
    lb_seg_t seg;
    seg        = r.seg;
    seg.g0     = r.saved;
    seg.misr0  = r.signature;
    seg.total0 = r.total;
    return seg;
  endfunction

  // ===========================================================================
  // Pin timing
  // ===========================================================================
  function automatic int lb_cap_len(bit loc, int dead, int gap);
    return loc ? (2 * dead + gap + 2) : (2 * dead + 1);
  endfunction

  function automatic int lb_seg_cap_len(lb_seg_t seg);
    return lb_cap_len(seg.loc, seg.dead, seg.gap);
  endfunction

  // Cycle of shift j of load q
  function automatic longint lb_shift_cycle(lb_seg_t seg, int q, int j);
    return 2 + longint'(q) * (seg.l + lb_seg_cap_len(seg) + 1) + j;
  endfunction

  // Cycle n = 0 of the capture sequence of pattern p, 1 to P
  function automatic longint lb_capture_cycle(lb_seg_t seg, int p);
    return 2 + seg.l + longint'(p - 1) * (seg.l + lb_seg_cap_len(seg) + 1);
  endfunction

  // Segment end e; the segment takes cycles 0 to e
  function automatic longint lb_end_cycle(lb_seg_t seg);
    return longint'(seg.p) * (seg.l + lb_seg_cap_len(seg) + 1) + seg.l + 5;
  endfunction

  // Pins in cycle t of a completed segment, and the shift index q * L + j
  // made in it (-1 for none). scan_known is clear in cycle 0, where scan
  // enable keeps its value from before the segment.
  typedef struct {
    bit shift_en;
    bit scan_en;
    bit cap_en;
    bit scan_known;
    int shift;
  } lb_pins_t;

  function automatic lb_pins_t lb_pins(lb_seg_t seg, longint t);
    lb_pins_t pins;
    longint   period;
    longint   r;
    int       c;
    pins.shift_en   = 1'b0;
    pins.scan_en    = 1'b1;
    pins.cap_en     = 1'b0;
    pins.scan_known = (t != 0);
    pins.shift      = -1;
    if (t <= 1) return pins;
    c      = lb_seg_cap_len(seg);
    period = seg.l + c + 1;
    r      = (t - 2) % period;
    if ((t - 2) / period <= seg.p && r < seg.l) begin
      pins.shift_en = 1'b1;
      pins.shift    = int'((t - 2) / period) * seg.l + int'(r);
    end else if ((t - 2) / period < seg.p && r >= seg.l && r < seg.l + c) begin
      longint nc;
      nc = r - seg.l;
      pins.scan_en = 1'b0;
      pins.cap_en  = (nc == seg.dead) || (seg.loc && nc == seg.dead + seg.gap + 1);
    end
    return pins;
  endfunction

  // ===========================================================================
  // Endpoint LBIST state across segments
  // ===========================================================================
  // Registers of the register table, the answer words and CONT. The test
  // calls write for each legal pair taken while no segment runs, begin_seg
  // for a start or continue pair, then finish or abort at the segment end.
  class lb_ep_c;
    bit [31:0] seed;
    bit [31:0] count;
    bit [31:0] expect_sig;
    lb_slice_t mask;
    bit [6:0]  status;
    bit [31:0] misr;
    bit [31:0] total;
    bit [31:0] saved;
    bit        fail;
    bit        compare;

    function new();
      reset();
    endfunction

    function void reset();
      seed       = 0;
      count      = 0;
      expect_sig = 0;
      mask       = '0;
      status     = '0;
      misr       = 0;
      total      = 0;
      saved      = 0;
      fail       = 1'b0;
      compare    = 1'b0;
    endfunction

    // CTRL clear logs, a change of mode and a start
    function void clear_logs();
      status[5:0] = '0;
      fail        = 1'b0;
    endfunction

    function void write(bit [31:0] idx, bit [31:0] data);
      case (idx)
        LB_REG_SEED:    seed = data;
        LB_REG_COUNT:   count = data;
        LB_REG_EXPECT:  expect_sig = data;
        LB_REG_MASK_LO: mask[31:0] = data;
        LB_REG_MASK_HI: mask[63:32] = data;
        default: ;
      endcase
    endfunction

    // A start or continue pair taken while idle. Returns 1 when the segment
    // begins, and then seg is filled from the registers; start also means
    // the endpoint logs are cleared.
    function bit begin_seg(bit [31:0] ctrl, bit locked, int e, int l, bit loc, int dead,
                           int gap, output lb_seg_t seg);
      bit start;
      start = ctrl[LB_CTRL_START];
      if (locked || count == 0 || (start && seed == 0) ||
          (!start && !status[LB_ST_CONT])) begin
        status[LB_ST_REFUSED] = 1'b1;
        status[LB_ST_CONT]    = 1'b0;
        return 1'b0;
      end
      if (start) begin
        clear_logs();
        misr  = 0;
        total = 0;
      end
      status[3:0] = '0;
      compare     = ctrl[LB_CTRL_COMPARE];
      seg.e      = e;
      seg.l      = l;
      seg.p      = int'(count);
      seg.loc    = loc;
      seg.dead   = dead;
      seg.gap    = gap;
      seg.mask   = mask;
      seg.g0     = start ? seed : saved;
      seg.misr0  = misr;
      seg.total0 = total;
      return 1'b1;
    endfunction

    // Completed segment: signature, total, saved state and verdict
    function void finish(lb_result_c r);
      misr  = r.signature;
      total = r.total;
      saved = r.saved;
      status[LB_ST_DONE] = 1'b1;
      status[LB_ST_CONT] = 1'b1;
      if (compare) begin
        if (misr == expect_sig) begin
          status[LB_ST_PASS] = 1'b1;
        end else begin
          status[LB_ST_FAIL] = 1'b1;
          fail = 1'b1;
        end
      end
    endfunction

    // Segment ended by a stop or the lock after n shifts reached the core
    function void abort(lb_result_c r, int n);
      misr  = r.misr_after(n);
      total = r.total_after(n);
      status[LB_ST_ABORTED] = 1'b1;
      status[LB_ST_CONT]    = 1'b0;
    endfunction

    function void busy();
      status[LB_ST_BUSY] = 1'b1;
    endfunction
  endclass

endpackage
