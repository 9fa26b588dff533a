// =============================================================================
// kd_fifo.sv : synchronous flop FIFO with occupancy and free-space counts
// =============================================================================

module kd_fifo #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 4,
  localparam int unsigned CNT_W = $clog2(DEPTH + 1),
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,

  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,

  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data,

  output logic [CNT_W-1:0] o_count,
  output logic [CNT_W-1:0] o_free
);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [CNT_W-1:0]            count_r;
  logic                        push;
  logic                        pop;

  assign o_ready = (count_r != CNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;
  assign o_free  = CNT_W'(DEPTH) - count_r;

  function automatic logic [PTR_W-1:0] ptr_inc(input logic [PTR_W-1:0] ptr);
    if (ptr == PTR_W'(DEPTH - 1)) begin
      return '0;
    end
    return ptr + PTR_W'(1);
  endfunction

  // Storage needs no reset; occupancy does
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else if (i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      case ({push, pop})
        2'b10:   count_r <= count_r + CNT_W'(1);
        2'b01:   count_r <= count_r - CNT_W'(1);
        default: count_r <= count_r;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= CNT_W'(DEPTH));
  a_hold_when_stalled : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_valid && !i_ready) |=> o_valid);

  // Nothing lost or repeated: the pointers stay count_r apart
  a_no_write_full : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> (count_r < CNT_W'(DEPTH)));
  a_count_step : assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
    1'b1 |=> (count_r == $past(count_r) + CNT_W'($past(push)) - CNT_W'($past(pop))));
  a_ptr_distance : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wr_ptr_r) == ((32'(rd_ptr_r) + 32'(count_r)) % DEPTH));
`endif

endmodule
