// =============================================================================
// kd_link_throttle.sv : random-stall relay on one valid/ready link
// =============================================================================
// With stall_pct zero the link is a plain wire. Otherwise the relay is a
// registered hop that obeys the link protocol on both sides: its ready is a
// flop output, its presented flit is held until taken, and it presents a
// new flit only when a random gate is open.

module kd_link_throttle (
  input  logic          i_clk,
  input  logic          i_rst_n = 1'b1,
  input  logic          i_valid,
  output logic          o_ready,
  input  kd_pkg::flit_t i_flit,
  output logic          o_valid,
  input  logic          i_ready,
  output kd_pkg::flit_t o_flit
);

  import kd_pkg::*;

  int unsigned stall_pct = 0;
  int unsigned errors    = 0;
  int unsigned max_fill  = 0;

  logic  ready_r = 1'b0;
  logic  valid_r = 1'b0;
  flit_t flit_r  = '0;
  flit_t fifo [$];

  logic  held_valid = 1'b0;
  flit_t held_flit;

  // Framing fault: flit cut_flit of packet cut_pkt (counted from the last
  // counter clear) leaves with last set, and the rest of that packet is
  // taken from the sender and dropped
  int          cut_pkt   = -1;
  int unsigned cut_flit  = 0;
  int unsigned pkts      = 0;
  int unsigned flit_idx  = 0;
  bit          dropping  = 1'b0;
  int unsigned cuts_done = 0;

  logic  at_cut;
  flit_t in_flit;

  always_comb begin
    at_cut       = (cut_pkt >= 0) && (pkts == unsigned'(cut_pkt)) && (flit_idx == cut_flit)
                   && !dropping;
    in_flit      = i_flit;
    in_flit.last = i_flit.last | at_cut;
  end

  function automatic void clear_counters();
    pkts     = 0;
    flit_idx = 0;
    dropping = 1'b0;
  endfunction

  always @(posedge i_clk) begin
    flit_t head;
    bit    take;
    bit    cut_now;
    bit    drop_now;
    take     = i_valid && o_ready;
    cut_now  = at_cut;
    drop_now = dropping;
    if (take) begin
      if (drop_now) begin
        if (i_flit.last || i_flit.abort) begin
          dropping = 1'b0;
          pkts++;
          flit_idx = 0;
        end
      end else if (i_flit.last || i_flit.abort) begin
        if (cut_now) cuts_done++;
        pkts++;
        flit_idx = 0;
      end else if (cut_now) begin
        cuts_done++;
        dropping = 1'b1;
      end else begin
        flit_idx++;
      end
    end
    // The sender holds a presented flit until taken (specification 4.1).
    // A reset on either side drops the flit and whatever the relay held.
    if (!i_rst_n) begin
      held_valid = 1'b0;
      fifo.delete();
      dropping = 1'b0;
      valid_r <= 1'b0;
      ready_r <= 1'b0;
    end
    if (i_rst_n && held_valid && !(i_valid && i_flit == held_flit)) begin
      errors++;
      if (errors <= 5) $display("ERROR link %m: flit changed or withdrawn before taken at %0t",
                                $time);
    end
    held_valid = i_valid && !o_ready;
    held_flit  = i_flit;

    if (stall_pct != 0 && i_rst_n) begin
      if (take && !drop_now) fifo.push_back(in_flit);
      if (valid_r && i_ready) valid_r <= 1'b0;
      if (!valid_r || i_ready) begin
        if (fifo.size() != 0 && ($urandom % 100) >= stall_pct) begin
          head = fifo.pop_front();
          valid_r <= 1'b1;
          flit_r  <= head;
        end else begin
          valid_r <= 1'b0;
        end
      end
      if (fifo.size() > max_fill) max_fill = fifo.size();
      ready_r <= fifo.size() < LINK_ROUND_TRIP;
    end
  end

  assign o_valid = (stall_pct == 0) ? (i_valid && !dropping) : valid_r;
  assign o_flit  = (stall_pct == 0) ? in_flit : flit_r;
  assign o_ready = dropping || ((stall_pct == 0) ? i_ready : ready_r);

endmodule
