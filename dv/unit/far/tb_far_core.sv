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
  output logic [MAX_CHAINS-1:0] o_scan_out
);

  // Chain state, position p of every chain at index (head + p) mod len
  int      len = 1;
  int      head = 0;
  slice_t  mem [MAXL];

  // Defects: chain, position, stuck value, applied after every capture pulse
  int      defect_chain [$];
  int      defect_pos   [$];
  bit      defect_val   [$];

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
      mem[p] = '0;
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
  endfunction

  function automatic void add_defect(int c, int p, bit v);
    defect_chain.push_back(c);
    defect_pos.push_back(p);
    defect_val.push_back(v);
  endfunction

  function automatic slice_t get_pos(int p);
    return mem[(head + p) % len];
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
    slice_t nxt [];
    nxt = new[l];
    for (int p = 0; p < l; p++) begin
      nxt[p] = st[p] ^ st[(p + 1) % l] ^ cap_const(p);
    end
    for (int d = 0; d < defect_chain.size(); d++) begin
      if (defect_pos[d] < l) begin
        nxt[defect_pos[d]][defect_chain[d]] = defect_val[d];
      end
    end
    st = nxt;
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
      mem[head] = i_scan_in;
      head      = (head + 1) % len;
      shift_count++;
    end

    if (i_cap_en) begin
      slice_t st [];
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
      for (int p = 0; p < len; p++) begin
        st[p] = get_pos(p);
      end
      capture_array(st, len);
      for (int p = 0; p < len; p++) begin
        mem[p] = st[p];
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

    o_scan_out <= mem[head];
  end

endmodule
