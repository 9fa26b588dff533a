// =============================================================================
// kd_skid_formal.sv : order, loss and overflow proof harness for kd_skid
// =============================================================================

module kd_skid_formal #(
  parameter int unsigned WIDTH = 3
) (
  input  logic i_clk,
  input  logic i_rst_n,
  input  logic i_flush,
  input  logic i_valid,
  input  logic i_ready
);

  logic             o_ready;
  logic             o_valid;
  logic [WIDTH-1:0] o_data;
  logic [WIDTH-1:0] in_seq_r;
  logic [WIDTH-1:0] out_seq_r;
  logic [WIDTH-1:0] held;
  logic             push;
  logic             pop;

  // Words carry their sequence number, as in the FIFO harness
  kd_skid #(
    .WIDTH (WIDTH)
  ) u_dut (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_valid (i_valid),
    .o_ready (o_ready),
    .i_data  (in_seq_r),
    .o_valid (o_valid),
    .i_ready (i_ready),
    .o_data  (o_data)
  );

  assign push = i_valid && o_ready;
  assign pop  = o_valid && i_ready;
  assign held = in_seq_r - out_seq_r;

  // ===========================================================================
  // Reference counters
  // ===========================================================================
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
      assert (held <= WIDTH'(2));
      assert (o_ready == (held < WIDTH'(2)));
      assert (o_valid == (held != '0));
      if (o_valid) begin
        assert (o_data == out_seq_r);
      end
    end
  end
`endif

endmodule
