// =============================================================================
// kd_fifo_formal.sv : order, loss and overflow proof harness for kd_fifo
// =============================================================================

module kd_fifo_formal #(
  parameter int unsigned WIDTH = 3,
  parameter int unsigned DEPTH = 3
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,
  input  logic             i_valid,
  input  logic             i_ready
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic [CNT_W-1:0] o_count;
  logic [CNT_W-1:0] o_free;
  logic [WIDTH-1:0] in_seq_r;
  logic [WIDTH-1:0] out_seq_r;
  logic             push;
  logic             pop;

  // Every accepted word carries its own sequence number, so a lost,
  // repeated or reordered word shows up as a wrong number at the output.
  kd_fifo #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_dut (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_valid (i_valid),
    .o_ready (o_ready),
    .i_data  (in_seq_r),
    .o_valid (o_valid),
    .i_ready (i_ready),
    .o_data  (o_data),
    .o_count (o_count),
    .o_free  (o_free)
  );

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;

  // ===========================================================================
  // Reference counters
  // ===========================================================================
  // A flush also drops a word pushed in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_seq_r  <= '0;
      out_seq_r <= '0;
    end else begin
      if (push) begin
        in_seq_r <= in_seq_r + WIDTH'(1);
      end
      if (pop) begin
        out_seq_r <= out_seq_r + WIDTH'(1);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      assert (CNT_W'(in_seq_r - out_seq_r) == o_count);
      assert (o_count <= CNT_W'(DEPTH));
      assert (o_free == CNT_W'(DEPTH) - o_count);
      assert (o_ready == (o_count != CNT_W'(DEPTH)));
      assert (o_valid == (o_count != '0));
      if (o_valid) begin
        assert (o_data == out_seq_r);
      end
    end
  end
`endif

endmodule
