// =============================================================================
// kd_link_throttle.sv : random-stall relay on one valid/ready link
// =============================================================================
// With stall_pct zero the link is a plain wire. Otherwise the relay is a
// registered hop that obeys the link protocol on both sides: its ready is a
// flop output, its presented flit is held until taken, and it presents a
// new flit only when a random gate is open.

module kd_link_throttle (
  input  logic          i_clk,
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

  always @(posedge i_clk) begin
    flit_t head;
    // The sender holds a presented flit until taken (specification 4.1)
    if (held_valid && !(i_valid && i_flit == held_flit)) begin
      errors++;
      if (errors <= 5) $display("ERROR link %m: flit changed or withdrawn before taken at %0t",
                                $time);
    end
    held_valid = i_valid && !o_ready;
    held_flit  = i_flit;

    if (stall_pct != 0) begin
      if (i_valid && ready_r) fifo.push_back(i_flit);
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

  assign o_valid = (stall_pct == 0) ? i_valid : valid_r;
  assign o_flit  = (stall_pct == 0) ? i_flit : flit_r;
  assign o_ready = (stall_pct == 0) ? i_ready : ready_r;

endmodule
