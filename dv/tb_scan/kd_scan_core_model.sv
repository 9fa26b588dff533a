// =============================================================================
// kd_scan_core_model.sv : core of 64 scan chains with fixed capture
// =============================================================================

module kd_scan_core_model (
  input  logic                          i_clk,
  input  logic                          i_scan_en,
  input  logic                          i_shift_en,
  input  logic                          i_cap_en,
  input  logic [kd_pkg::MAX_CHAINS-1:0] i_scan_in,
  output logic [kd_pkg::MAX_CHAINS-1:0] o_scan_out
);

  import kd_pkg::*;
  import kd_scan_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Circular buffer: position p lives at ring[(head + p) % len]
  int unsigned     len  = 1;
  int unsigned     head = 0;
  slice_t          ring [];
  defect_t         defects [$];
  // Flops that capture unknown values, drawn from x_seed; x_flip inverts
  // every draw for the second run of a pattern
  xcell_t          xcells [$];
  longint unsigned x_seed = 0;
  bit              x_flip = 1'b0;
  bit              in_capture = 1'b0;
  longint unsigned shifts     = 0;
  longint unsigned pulses     = 0;
  int unsigned     protocol_errors = 0;
  // States seen at the first capture pulse of each sequence
  slice_t          cap_states [$];
  int unsigned     cap_lens   [$];

  initial begin
    ring       = new[1];
    ring[0]    = '0;
    o_scan_out = '0;
  end

  // Chains of l flops, all zero
  function automatic void set_length(input int unsigned l);
    len  = l;
    head = 0;
    ring = new[l];
    foreach (ring[p]) ring[p] = '0;
    o_scan_out = '0;
    cap_states.delete();
    cap_lens.delete();
    shifts = 0;
    pulses = 0;
  endfunction

  function automatic void add_defect(input int unsigned pos, input int unsigned chain,
                                     input logic value);
    defect_t d;
    d.pos   = pos;
    d.chain = chain;
    d.value = value;
    defects.push_back(d);
  endfunction

  function automatic bit forced(input int unsigned pos, input int unsigned chain);
    foreach (defects[i]) if (defects[i].pos == pos && defects[i].chain == chain) return 1'b1;
    return 1'b0;
  endfunction

  function automatic slice_t at(input int unsigned pos);
    return ring[(head + pos) % len];
  endfunction

  function automatic void linear(ref slice_t st[]);
    st = new[len];
    for (int unsigned p = 0; p < len; p++) st[p] = ring[(head + p) % len];
  endfunction

  // ---------------------------------------------------------------------------
  // Shift and capture
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    slice_t st [];
    if (i_shift_en && i_cap_en) begin
      protocol_errors++;
      $display("ERROR core %m: shift and capture enables together at %0t", $time);
    end
    if (i_shift_en && !i_scan_en) begin
      protocol_errors++;
      $display("ERROR core %m: shift enable without scan enable at %0t", $time);
    end
    if (i_cap_en && i_scan_en) begin
      protocol_errors++;
      $display("ERROR core %m: capture enable with scan enable at %0t", $time);
    end
    if (i_shift_en) begin
      ring[head] = i_scan_in;
`ifdef KD_SCAN_MUTATE
      // Bench self-check only: one misplaced scan bit must fail the test
      if (shifts == 37) ring[head][0] = ~ring[head][0];
`endif
      head       = (head + 1) % len;
      shifts++;
    end else if (i_cap_en) begin
      linear(st);
      if (!in_capture) begin
        for (int unsigned p = 0; p < len; p++) cap_states.push_back(st[p]);
        cap_lens.push_back(len);
      end
      capture_once(st, len, defects);
      foreach (xcells[i]) begin
        if (xcells[i].pos < len && !forced(xcells[i].pos, xcells[i].chain)) begin
          st[xcells[i].pos][xcells[i].chain] = x_draw(x_seed, pulses, xcells[i].pos,
                                                      xcells[i].chain) ^ x_flip;
        end
      end
      for (int unsigned p = 0; p < len; p++) ring[p] = st[p];
      head = 0;
      pulses++;
    end
    if (i_cap_en) in_capture = 1'b1;
    else if (i_scan_en) in_capture = 1'b0;
    o_scan_out <= ring[head];
  end

endmodule
