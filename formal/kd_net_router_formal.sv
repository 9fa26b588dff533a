// =============================================================================
// kd_net_router_formal.sv : replication, order and framing harness
// =============================================================================

module kd_net_router_formal
  import kd_pkg::*;
  import kd_ep_pkg::*;
#(
  parameter int unsigned OUTPUTS = 2
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_valid,
  input  logic                     i_last,
  input  logic                     i_abort,
  input  logic [ROUTER_FANOUT-1:0] i_mask,
  input  logic [ROUTER_FANOUT-1:0] i_ready
);

  localparam int unsigned TAG_W   = 4;
  localparam int unsigned TAGS    = 1 << TAG_W;
  localparam int unsigned TAG_LSB = FLIT_W - TAG_W;

  // ===========================================================================
  // Router with tagged flits
  // ===========================================================================
  // Every flit carries its arrival number in its top data bits and the
  // router byte of router 0 in its low bits, so each output can be checked
  // against the arrival order.
  logic                            ready;
  logic [ROUTER_FANOUT-1:0]        valid;
  flit_t [ROUTER_FANOUT-1:0]       flits;
  flit_t                           flit_in;
  logic [TAG_W-1:0]                in_tag_r;
  logic                            take;

  always_comb begin
    flit_in                                 = '0;
    flit_in.last                            = i_last;
    flit_in.abort                           = i_abort;
    flit_in.data[ROUTER_FANOUT-1:0]         = i_mask;
    flit_in.data[TAG_LSB +: TAG_W]          = in_tag_r;
  end

  assign take = i_valid && ready;

  kd_net_router u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_router_id (ROUTER_ID_W'(0)),
    .i_valid     (i_valid),
    .o_ready     (ready),
    .i_flit      (flit_in),
    .o_valid     (valid),
    .i_ready     (i_ready),
    .o_flit      (flits)
  );

  // ===========================================================================
  // Reference: destination of every flit taken
  // ===========================================================================
  logic [TAGS-1:0][ROUTER_FANOUT-1:0] dest_r;
  logic [TAGS-1:0]                    known_r;
  logic [TAGS-1:0]                    ends_r;
  logic [TAGS-1:0]                    abort_r;
  logic [TAGS-1:0][ROUTER_FANOUT-1:0] byte_r;
  logic [1:0]                         pos_r;
  logic [TAG_W-1:0]                   hdr_tag_r;
  logic [ROUTER_FANOUT-1:0]           pkt_mask_r;

  // Position 0 is the first header flit, 1 the mask flit, 2 the rest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_tag_r   <= '0;
      dest_r     <= '0;
      known_r    <= '0;
      ends_r     <= '0;
      abort_r    <= '0;
      byte_r     <= '0;
      pos_r      <= '0;
      hdr_tag_r  <= '0;
      pkt_mask_r <= '0;
    end else if (take) begin
      in_tag_r          <= in_tag_r + TAG_W'(1);
      ends_r[in_tag_r]  <= i_last;
      abort_r[in_tag_r] <= i_abort;
      byte_r[in_tag_r]  <= i_mask;
      if (pos_r == 2'd0) begin
        hdr_tag_r         <= in_tag_r;
        dest_r[in_tag_r]  <= '0;
        known_r[in_tag_r] <= i_last || i_abort;
      end else if (pos_r == 2'd1) begin
        pkt_mask_r         <= i_mask;
        dest_r[hdr_tag_r]  <= i_mask;
        known_r[hdr_tag_r] <= 1'b1;
        dest_r[in_tag_r]   <= i_mask;
        known_r[in_tag_r]  <= 1'b1;
      end else begin
        dest_r[in_tag_r]  <= pkt_mask_r;
        known_r[in_tag_r] <= 1'b1;
      end
      if (i_last || i_abort) begin
        pos_r <= 2'd0;
      end else if (pos_r != 2'd2) begin
        pos_r <= pos_r + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Per-output expectation
  // ===========================================================================
  // Each output must deliver, next, the oldest flit after its last delivery
  // whose destination includes it
  logic [ROUTER_FANOUT-1:0][TAG_W-1:0] next_r;
  logic [ROUTER_FANOUT-1:0][TAG_W-1:0] expect_tag;
  logic [ROUTER_FANOUT-1:0]            expect_any;

  always_comb begin
    expect_tag   = '0;
    expect_any   = '0;
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = TAGS - 1; k >= 0; k--) begin
        if ((TAG_W'(k) >= next_r[j]) && (TAG_W'(k) < in_tag_r) && known_r[k] && dest_r[k][j]) begin
          expect_tag[j] = TAG_W'(k);
          expect_any[j] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
    end else begin
      for (int j = 0; j < ROUTER_FANOUT; j++) begin
        if (valid[j] && i_ready[j]) begin
          next_r[j] <= flits[j].data[TAG_LSB +: TAG_W] + TAG_W'(1);
        end
      end
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  logic        held_r;
  logic        held_last_r;
  logic        held_abort_r;
  logic [ROUTER_FANOUT-1:0] held_mask_r;

  always_ff @(posedge i_clk) begin
    held_r       <= i_rst_n && i_valid && !ready;
    held_last_r  <= i_last;
    held_abort_r <= i_abort;
    held_mask_r  <= i_mask;
  end

  // One reset at the start; the input holds a refused flit; the tag does
  // not wrap within the bound. Only the first OUTPUTS outputs are ever
  // selected, which keeps the proof small while two outputs still contend.
  always_comb begin
    assume ((i_mask >> OUTPUTS) == '0);
    assume (i_rst_n == !init_r);
    if (held_r) begin
      assume (i_valid);
      assume (i_last == held_last_r);
      assume (i_abort == held_abort_r);
      assume (i_mask == held_mask_r);
    end
    assume (in_tag_r != '1);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!init_r) begin
      for (int j = OUTPUTS; j < ROUTER_FANOUT; j++) begin
        assert (!valid[j]);
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        if (valid[j]) begin
          assert (expect_any[j]);
          assert (flits[j].data[TAG_LSB +: TAG_W] == expect_tag[j]);
          assert (flits[j].last == ends_r[expect_tag[j]]);
          assert (flits[j].abort == abort_r[expect_tag[j]]);
          assert (flits[j].data[ROUTER_FANOUT-1:0] == byte_r[expect_tag[j]]);
        end
      end
    end
  end
`endif

endmodule
