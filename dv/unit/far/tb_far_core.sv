// =============================================================================
// tb_far_core.sv : core model with 64 circular chains and capture checks
// =============================================================================

module tb_far_core
  import kd_pkg::*;
  import tb_far_pkg::*;
(
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic                  i_lock,
  input  logic                  i_scan_en,
  input  logic                  i_shift_en,
  input  logic                  i_cap_en,
  input  logic [MAX_CHAINS-1:0] i_scan_in,
  output logic [MAX_CHAINS-1:0] o_scan_out,
  output logic [MAX_CHAINS-1:0] o_scan_out_x
);

  // Chain state, position p of every chain at index (head + p) mod len
  int      len = 1;
  int      head = 0;
  slice_t  mem [MAXL];

  // Defects: chain, position, stuck value, applied after every capture pulse
  int      defect_chain [$];
  int      defect_pos   [$];
  bit      defect_val   [$];

  // Inverting defects: the flop captures the inverse of its capture
  // function at every pulse
  int      invert_chain [$];
  int      invert_pos   [$];

  // Unknown capture sources, flags per position, and the plan of each
  // expected capture sequence: unknowns on or off, draw, and bit flips
  // applied after its last pulse. Without a plan nothing is unknown.
  slice_t  xmem [MAXL];
  int      unk_chain [$];
  int      unk_pos   [$];
  int      draw_seed = 1;
  bit      plan_x     [$];
  int      plan_id    [$];
  bit      plan_pol   [$];
  int      plan_flips [$];
  int      flip_chain [$];
  int      flip_pos   [$];
  int      plan_unks  [$];
  int      punk_chain [$];
  int      punk_pos   [$];
  bit      cur_x = 1'b0;
  int      cur_id = 0;
  bit      cur_pol = 1'b0;
  int      cur_flip_chain [$];
  int      cur_flip_pos   [$];
  int      cur_unk_chain  [$];
  int      cur_unk_pos    [$];

  // Capture timing expectation
  int      exp_dead = 0;
  int      exp_gap = 0;
  bit      exp_loc = 1'b0;

  // Load checks, one per expected capture sequence
  bit      chk_enable [$];
  slice_t  chk_state  [$][];

  int      shift_count = 0;
  int      cap_count = 0;
  int      seq_count = 0;
  int      errors = 0;

  // Sequence monitor
  bit      scan_en_prev = 1'b0;
  bit      in_seq = 1'b0;
  bit      seq_locked = 1'b0;
  int      seq_n = 0;
  int      pulse_at [$];

  function automatic void set_length(int l);
    len  = l;
    head = 0;
    for (int p = 0; p < MAXL; p++) begin
      mem[p]  = '0;
      xmem[p] = '0;
    end
  endfunction

  function automatic void set_timing(int dead, int gap, bit loc);
    exp_dead = dead;
    exp_gap  = gap;
    exp_loc  = loc;
  endfunction

  function automatic void clear_defects();
    defect_chain.delete();
    defect_pos.delete();
    defect_val.delete();
    invert_chain.delete();
    invert_pos.delete();
  endfunction

  function automatic void add_invert(int c, int p);
    invert_chain.push_back(c);
    invert_pos.push_back(p);
  endfunction

  function automatic void add_defect(int c, int p, bit v);
    defect_chain.push_back(c);
    defect_pos.push_back(p);
    defect_val.push_back(v);
  endfunction

  function automatic slice_t get_pos(int p);
    return mem[(head + p) % len];
  endfunction

  function automatic slice_t get_unknown(int p);
    return xmem[(head + p) % len];
  endfunction

  function automatic void clear_unknowns();
    unk_chain.delete();
    unk_pos.delete();
  endfunction

  function automatic void add_unknown(int c, int p);
    unk_chain.push_back(c);
    unk_pos.push_back(p);
  endfunction

  function automatic void set_draw_seed(int s);
    draw_seed = s;
  endfunction

  function automatic void expect_plan(bit x_en, int id, bit pol, int fl_chain [$],
                                      int fl_pos [$]);
    int none [$];
    expect_plan_x(x_en, id, pol, fl_chain, fl_pos, none, none);
  endfunction

  // A plan with unknown sources of its own, beside the common ones
  function automatic void expect_plan_x(bit x_en, int id, bit pol, int fl_chain [$],
                                        int fl_pos [$], int ux_chain [$], int ux_pos [$]);
    plan_unks.push_back(ux_chain.size());
    for (int i = 0; i < ux_chain.size(); i++) begin
      punk_chain.push_back(ux_chain[i]);
      punk_pos.push_back(ux_pos[i]);
    end
    plan_x.push_back(x_en);
    plan_id.push_back(id);
    plan_pol.push_back(pol);
    plan_flips.push_back(fl_chain.size());
    for (int i = 0; i < fl_chain.size(); i++) begin
      flip_chain.push_back(fl_chain[i]);
      flip_pos.push_back(fl_pos[i]);
    end
  endfunction

  // Drops the newest plan, for a capture that a lock or abort cancelled
  function automatic void cancel_plan();
    int n;
    if (plan_x.size() == 0) return;
    n = plan_unks.pop_back();
    for (int i = 0; i < n; i++) begin
      void'(punk_chain.pop_back());
      void'(punk_pos.pop_back());
    end
    n = plan_flips.pop_back();
    void'(plan_x.pop_back());
    void'(plan_id.pop_back());
    void'(plan_pol.pop_back());
    for (int i = 0; i < n; i++) begin
      void'(flip_chain.pop_back());
      void'(flip_pos.pop_back());
    end
  endfunction

  // Value of an unknown flop, from the seed, the draw id and the flop. The
  // polarity inverts every value, so two runs see opposite draws.
  function automatic bit draw_bit(int id, int c, int p, int pulse, bit pol);
    bit [63:0] h;
    h = ({32'(draw_seed), 32'(id)} ^ 64'h243F_6A88_85A3_08D3) * 64'h9E37_79B9_7F4A_7C15;
    h ^= {16'(c), 32'(p), 16'(pulse)};
    h *= 64'hBF58_476D_1CE4_E5B9;
    h ^= h >> 31;
    h *= 64'h94D0_49BB_1331_11EB;
    h ^= h >> 29;
    return h[40] ^ pol;
  endfunction
  function automatic void expect_load(bit enable, slice_t st[]);
    chk_enable.push_back(enable);
    chk_state.push_back(st);
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("ERROR core model @%0t: %s", $time, msg);
  endfunction

  // Reference capture shared with the test: applies the capture function and
  // the defects once.
  function automatic void capture_array(ref slice_t st[], input int l);
    slice_t xs [];
    int     none [$];
    xs = new[l];
    capture_array_x(st, xs, l, 1'b0, 0, 1'b0, 0, 1'b0, none, none, none, none);
  endfunction

  // Capture with unknown flags: a flop is unknown when an input of its
  // capture function is, a defect makes it known, and an unknown source
  // makes it unknown with a drawn value. Flips go on after the last pulse.
  function automatic void capture_array_x(ref slice_t st[], ref slice_t xs[], input int l,
                                          input bit x_en, input int id, input bit pol,
                                          input int pulse, input bit last,
                                          input int fl_chain [$], input int fl_pos [$],
                                          input int ux_chain [$], input int ux_pos [$]);
    slice_t nxt [];
    slice_t nx [];
    int     src_chain [$];
    int     src_pos [$];
    nxt = new[l];
    nx  = new[l];
    for (int p = 0; p < l; p++) begin
      nxt[p] = st[p] ^ st[(p + 1) % l] ^ cap_const(p);
      nx[p]  = xs[p] | xs[(p + 1) % l];
    end
    for (int d = 0; d < defect_chain.size(); d++) begin
      if (defect_pos[d] < l) begin
        nxt[defect_pos[d]][defect_chain[d]] = defect_val[d];
        nx[defect_pos[d]][defect_chain[d]]  = 1'b0;
      end
    end
    for (int d = 0; d < invert_chain.size(); d++) begin
      if (invert_pos[d] < l) begin
        nxt[invert_pos[d]][invert_chain[d]] ^= 1'b1;
      end
    end
    if (x_en) begin
      src_chain = {unk_chain, ux_chain};
      src_pos   = {unk_pos, ux_pos};
      for (int u = 0; u < src_chain.size(); u++) begin
        if (src_pos[u] < l) begin
          nx[src_pos[u]][src_chain[u]]  = 1'b1;
          nxt[src_pos[u]][src_chain[u]] = draw_bit(id, src_chain[u], src_pos[u], pulse, pol);
        end
      end
    end
    if (last) begin
      for (int f = 0; f < fl_chain.size(); f++) begin
        if (fl_pos[f] < l) begin
          nxt[fl_pos[f]][fl_chain[f]] ^= 1'b1;
        end
      end
    end
    st = nxt;
    xs = nx;
  endfunction

  // ===========================================================================
  // Chains and capture sequence timing
  // ===========================================================================
  // One block, so the sequence start is seen before the pulse it contains
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_seq       = 1'b0;
      scan_en_prev = 1'b0;
    end else begin
      if (i_lock) begin
        seq_locked = 1'b1;
      end
      if (scan_en_prev && !i_scan_en && !i_lock) begin
        in_seq     = 1'b1;
        seq_locked = 1'b0;
        seq_n      = 0;
        pulse_at.delete();
      end
    end

    if (i_shift_en) begin
      if (!i_scan_en) begin
        fail("shift without scan enable");
      end
      mem[head]  = i_scan_in;
      xmem[head] = '0;
      head       = (head + 1) % len;
      shift_count++;
    end

    if (i_cap_en) begin
      slice_t st [];
      slice_t xs [];
      bit     last_pulse;
      if (i_scan_en) begin
        fail("capture with scan enable high");
      end
      if (i_shift_en) begin
        fail("capture and shift together");
      end
      if (!in_seq) begin
        fail("capture pulse outside a capture sequence");
      end else if (pulse_at.size() == 0) begin
        // First pulse of a sequence: the load must be complete
        if (chk_enable.size() == 0) begin
          fail("capture sequence without an expected load");
        end else begin
          bit     en;
          slice_t want [];
          en   = chk_enable.pop_front();
          want = chk_state.pop_front();
          cur_x   = 1'b0;
          cur_id  = 0;
          cur_pol = 1'b0;
          cur_flip_chain.delete();
          cur_flip_pos.delete();
          cur_unk_chain.delete();
          cur_unk_pos.delete();
          if (plan_x.size() != 0) begin
            int n;
            n = plan_unks.pop_front();
            for (int i = 0; i < n; i++) begin
              cur_unk_chain.push_back(punk_chain.pop_front());
              cur_unk_pos.push_back(punk_pos.pop_front());
            end
            cur_x   = plan_x.pop_front();
            cur_id  = plan_id.pop_front();
            cur_pol = plan_pol.pop_front();
            n       = plan_flips.pop_front();
            for (int i = 0; i < n; i++) begin
              cur_flip_chain.push_back(flip_chain.pop_front());
              cur_flip_pos.push_back(flip_pos.pop_front());
            end
          end
          if (en) begin
            for (int p = 0; p < len; p++) begin
              if (get_pos(p) !== want[p]) begin
                fail($sformatf("load mismatch at position %0d: got %h want %h",
                               p, get_pos(p), want[p]));
                break;
              end
            end
          end
        end
      end
      st = new[len];
      xs = new[len];
      for (int p = 0; p < len; p++) begin
        st[p] = get_pos(p);
        xs[p] = get_unknown(p);
      end
      last_pulse = (pulse_at.size() == (exp_loc ? 1 : 0));
      capture_array_x(st, xs, len, cur_x, cur_id, cur_pol, pulse_at.size(), last_pulse,
                      cur_flip_chain, cur_flip_pos, cur_unk_chain, cur_unk_pos);
      for (int p = 0; p < len; p++) begin
        mem[p]  = st[p];
        xmem[p] = xs[p];
      end
      head = 0;
      cap_count++;
    end

    if (i_lock && (i_scan_en || i_shift_en || i_cap_en || (i_scan_in != '0))) begin
      fail("core outputs active while locked");
    end

    if (i_rst_n && in_seq) begin
      if (i_scan_en) begin
        int want_low;
        want_low = exp_loc ? (2 * exp_dead + exp_gap + 2) : (2 * exp_dead + 1);
        if (!seq_locked) begin
          if (exp_loc) begin
            if (pulse_at.size() != 2 || pulse_at[0] != exp_dead ||
                pulse_at[1] != exp_dead + exp_gap + 1) begin
              fail($sformatf("LOC pulses at %p, want %0d and %0d", pulse_at, exp_dead,
                             exp_dead + exp_gap + 1));
            end
          end else if (pulse_at.size() != 1 || pulse_at[0] != exp_dead) begin
            fail($sformatf("stuck-at pulse at %p, want %0d", pulse_at, exp_dead));
          end
          if (seq_n != want_low) begin
            fail($sformatf("scan enable low %0d cycles, want %0d", seq_n, want_low));
          end
        end
        in_seq = 1'b0;
        seq_count++;
      end else begin
        if (i_cap_en) begin
          pulse_at.push_back(seq_n);
        end
        seq_n++;
      end
    end
    scan_en_prev = i_scan_en;

    o_scan_out   <= mem[head];
    o_scan_out_x <= xmem[head];
  end

endmodule
