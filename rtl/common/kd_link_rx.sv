// =============================================================================
// kd_link_rx.sv : link receive buffer with registered ready
// =============================================================================

module kd_link_rx
  import kd_pkg::*;
#(
  parameter int unsigned  DEPTH      = LINK_ROUND_TRIP + 1,
  parameter int unsigned  ROUND_TRIP = LINK_ROUND_TRIP,
  localparam int unsigned CNT_W      = $clog2(DEPTH + 1)
) (
  input  logic  i_clk,
  input  logic  i_rst_n,

  // Link side
  input  logic  i_valid,
  output logic  o_ready,
  input  flit_t i_flit,

  // Consumer side
  output logic  o_valid,
  input  logic  i_ready,
  output flit_t o_flit
);

  logic             push;
  logic             pop;
  logic             fifo_ready;
  logic [CNT_W-1:0] count;
  logic [CNT_W-1:0] free;
  logic [CNT_W:0]   free_nxt;
  logic             ready_r;

  assign push    = i_valid && ready_r;
  assign pop     = o_valid && i_ready;
  assign o_ready = ready_r;

  kd_fifo #(
    .WIDTH ($bits(flit_t)),
    .DEPTH (DEPTH)
  ) u_fifo (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (1'b0),
    .i_valid (push),
    .o_ready (fifo_ready),
    .i_data  (i_flit),
    .o_valid (o_valid),
    .i_ready (i_ready),
    .o_data  (o_flit),
    .o_count (count),
    .o_free  (free)
  );

  // Ready is registered from the free space after this edge's push and pop
  always_comb begin
    free_nxt = {1'b0, free};
    if (push) begin
      free_nxt = free_nxt - 1'b1;
    end
    if (pop) begin
      free_nxt = free_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= (free_nxt >= (CNT_W + 1)'(ROUND_TRIP));
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Occupancy is covered by the free count
  logic unused_count;
  assign unused_count = ^count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_depth_covers_trip : assert property (@(posedge i_clk) DEPTH >= ROUND_TRIP + 1);
  a_no_write_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> fifo_ready)
    else $error("link buffer written while full");
`endif

endmodule
