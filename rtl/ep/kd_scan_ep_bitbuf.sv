// =============================================================================
// kd_scan_ep_bitbuf.sv : per-kind word buffer and slice funnel shifter
// =============================================================================

module kd_scan_ep_bitbuf
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_flush,

  // Words from the parser
  input  logic                    i_push,
  input  logic [DATA_W-1:0]       i_word,
  output logic                    o_room,

  // Slices to the shift sequencer
  input  logic [CHAIN_CNT_W-1:0]  i_width,
  output logic                    o_avail,
  input  logic                    i_take,
  output logic [MAX_CHAINS-1:0]   o_slice
);

  localparam int unsigned AVAIL_W = BITBUF_CNT_W + BIT_PTR_W + 1;

  logic [BITBUF_WORDS-1:0][DATA_W-1:0] word_r;
  logic [BITBUF_WORDS-1:0][DATA_W-1:0] word_nxt;
  logic [BITBUF_WORDS-1:0][DATA_W-1:0] shifted;
  logic [BITBUF_CNT_W-1:0]             count_r;
  logic [BITBUF_CNT_W-1:0]             count_nxt;
  logic [BIT_PTR_W-1:0]                ptr_r;
  logic [BIT_PTR_W-1:0]                ptr_nxt;
  logic [CHAIN_CNT_W-1:0]              ptr_sum;
  logic [1:0]                          drop;
  logic [BITBUF_CNT_W-1:0]             wr_idx;
  logic [AVAIL_W-1:0]                  avail_bits;
  logic [WINDOW_W-1:0]                 window;

  // ===========================================================================
  // Availability and funnel
  // ===========================================================================
  assign avail_bits = {1'b0, count_r, {BIT_PTR_W{1'b0}}} - AVAIL_W'(ptr_r);
  assign o_avail    = (avail_bits >= AVAIL_W'(i_width));
  assign o_room     = (count_r < BITBUF_CNT_W'(BITBUF_WORDS));
  assign window     = {word_r[2], word_r[1], word_r[0]};
  assign o_slice    = MAX_CHAINS'(window >> ptr_r);

  // ===========================================================================
  // Word queue update
  // ===========================================================================
  assign ptr_sum = CHAIN_CNT_W'(ptr_r) + i_width;

  always_comb begin
    drop    = 2'd0;
    ptr_nxt = ptr_r;
    if (i_take) begin
      drop    = ptr_sum[CHAIN_CNT_W-1:BIT_PTR_W];
      ptr_nxt = ptr_sum[BIT_PTR_W-1:0];
    end

    for (int i = 0; i < BITBUF_WORDS; i++) begin
      shifted[i] = '0;
      if (i + int'(drop) < BITBUF_WORDS) begin
        shifted[i] = word_r[i+int'(drop)];
      end
    end

    wr_idx    = count_r - BITBUF_CNT_W'(drop);
    word_nxt  = shifted;
    count_nxt = wr_idx;
    if (i_push) begin
      word_nxt[wr_idx[1:0]] = i_word;
      count_nxt             = wr_idx + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ptr_r   <= '0;
    end else if (i_flush) begin
      count_r <= '0;
      ptr_r   <= '0;
    end else begin
      count_r <= count_nxt;
      ptr_r   <= ptr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r <= word_nxt;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_push_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> o_room);
  a_take_avail : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> o_avail);
  a_count_range : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r <= BITBUF_CNT_W'(BITBUF_WORDS));
  a_ptr_in_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ptr_r != '0) |-> (count_r != '0));
`endif

endmodule
