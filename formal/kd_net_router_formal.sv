// =============================================================================
// kd_net_router_formal.sv : router delivery, order and response bound harness
// =============================================================================

module kd_net_router_formal
  import kd_pkg::*;
  import kd_ep_pkg::*;
#(
  parameter int unsigned OUTPUTS     = 2,
  parameter bit          BOUND_CHECK = 1'b0,
  parameter int unsigned READY_GAP   = 1,
  parameter int unsigned COVER_AGE   = 12
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  logic                     i_valid,
  input  logic                     i_last,
  input  logic                     i_abort,
  input  logic [OUTPUTS-1:0]       i_sel,
  input  logic [1:0]               i_data,
  input  logic                     i_mark_first,
  input  logic                     i_mark_second,
  input  logic [ROUTER_FANOUT-1:0] i_ready
);

  // Flit layout: the router byte of router 0, then fields the router never
  // reads (position in the packet, packet select, payload and two markers)
  localparam int unsigned POS_LSB    = 8;
  localparam int unsigned PSEL_LSB   = 16;
  localparam int unsigned PAY_LSB    = 24;
  localparam int unsigned SECOND_BIT = FLIT_W - 2;
  localparam int unsigned FIRST_BIT  = FLIT_W - 1;

  localparam int unsigned IN_DEPTH  = ROUTER_IN_DEPTH;
  localparam int unsigned OUT_DEPTH = ROUTER_OUT_DEPTH;
  localparam int unsigned IN_SLOTS  = IN_DEPTH + 1;
  localparam int unsigned OUT_SLOTS = OUT_DEPTH + 2;
  localparam int unsigned IN_PTR_W  = $clog2(IN_DEPTH);
  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned IN_CNT_W  = $clog2(IN_DEPTH + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Response bound, with every output ready at least once in STEP cycles
  localparam int unsigned STEP  = READY_GAP + 1;
  localparam int unsigned LIMIT = IN_DEPTH - LINK_ROUND_TRIP + 2 + (2 * OUT_SLOTS - 1) * STEP;
  localparam int unsigned TIME_W = 8;
  localparam int unsigned STALL_W = $clog2(READY_GAP + 1);

  localparam logic [1:0] POS_HDR  = 2'd0;
  localparam logic [1:0] POS_MASK = 2'd1;
  localparam logic [1:0] POS_PAY  = 2'd2;

  // ===========================================================================
  // Router
  // ===========================================================================
  logic                      ready;
  logic [ROUTER_FANOUT-1:0]  valid;
  flit_t [ROUTER_FANOUT-1:0] flits;
  flit_t                     flit_in;
  logic                      take;
  logic [1:0]                pos_r;
  logic [OUTPUTS-1:0]        pkt_sel_r;
  logic [OUTPUTS-1:0]        psel_in;

  assign psel_in = (pos_r == POS_MASK) ? i_sel : (pos_r == POS_PAY) ? pkt_sel_r : '0;

  always_comb begin
    flit_in                            = '0;
    flit_in.last                       = i_last;
    flit_in.abort                      = i_abort;
    flit_in.data[OUTPUTS-1:0]          = i_sel;
    flit_in.data[POS_LSB +: 2]         = pos_r;
    flit_in.data[PSEL_LSB +: OUTPUTS]  = psel_in;
    flit_in.data[PAY_LSB +: 2]         = i_data;
    flit_in.data[SECOND_BIT]           = i_mark_second;
    flit_in.data[FIRST_BIT]            = i_mark_first;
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
  // Packet framing of the input stream
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r     <= POS_HDR;
      pkt_sel_r <= '0;
    end else if (take) begin
      if (pos_r == POS_MASK) begin
        pkt_sel_r <= i_sel;
      end
      if (i_last || i_abort) begin
        pos_r <= POS_HDR;
      end else if (pos_r != POS_PAY) begin
        pos_r <= pos_r + 2'd1;
      end
    end
  end

  // ===========================================================================
  // Tracked flits
  // ===========================================================================
  // Two flits, the second taken after the first, carry a marker bit of their
  // own. A header learns its outputs from the next flit.
  logic               first_seen_r;
  logic               first_known_r;
  flit_t              first_flit_r;
  logic [OUTPUTS-1:0] first_dest_r;
  logic [OUTPUTS-1:0] first_done_r;
  logic               second_seen_r;
  logic               second_known_r;
  flit_t              second_flit_r;
  logic [OUTPUTS-1:0] second_dest_r;
  logic [OUTPUTS-1:0] second_done_r;
  logic               known_now;

  assign known_now = (pos_r != POS_HDR) || i_last || i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_seen_r   <= 1'b0;
      first_known_r  <= 1'b0;
      first_flit_r   <= '0;
      first_dest_r   <= '0;
      first_done_r   <= '0;
      second_seen_r  <= 1'b0;
      second_known_r <= 1'b0;
      second_flit_r  <= '0;
      second_dest_r  <= '0;
      second_done_r  <= '0;
    end else begin
      if (take && i_mark_first) begin
        first_seen_r  <= 1'b1;
        first_flit_r  <= flit_in;
        first_known_r <= known_now;
        first_dest_r  <= psel_in;
      end
      if (take && i_mark_second) begin
        second_seen_r  <= 1'b1;
        second_flit_r  <= flit_in;
        second_known_r <= known_now;
        second_dest_r  <= psel_in;
      end
      if (take && (pos_r == POS_MASK)) begin
        if (first_seen_r && !first_known_r) begin
          first_known_r <= 1'b1;
          first_dest_r  <= i_sel;
        end
        if (second_seen_r && !second_known_r) begin
          second_known_r <= 1'b1;
          second_dest_r  <= i_sel;
        end
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        if (valid[j] && i_ready[j] && flits[j].data[FIRST_BIT]) begin
          first_done_r[j] <= 1'b1;
        end
        if (valid[j] && i_ready[j] && flits[j].data[SECOND_BIT]) begin
          second_done_r[j] <= 1'b1;
        end
      end
    end
  end

  // Age of the first tracked flit from the cycle its outputs are known, and
  // the cycles each output has held ready low in a row
  logic                          first_pending;
  logic [TIME_W-1:0]              first_age_r;
  logic [OUTPUTS-1:0][STALL_W-1:0] gap_r;

  assign first_pending = first_known_r && ((first_dest_r & ~first_done_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_age_r <= '0;
      gap_r       <= '0;
    end else begin
      if (first_pending && (first_age_r != '1)) begin
        first_age_r <= first_age_r + TIME_W'(1);
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        if (i_ready[j]) begin
          gap_r[j] <= '0;
        end else if (gap_r[j] != STALL_W'(READY_GAP)) begin
          gap_r[j] <= gap_r[j] + STALL_W'(1);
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
  logic  held_r;
  flit_t held_flit_r;

  always_ff @(posedge i_clk) begin
    held_r      <= i_rst_n && i_valid && !ready;
    held_flit_r <= flit_in;
  end

  // One reset at the start, a refused flit is held, each marker goes on one
  // flit and the second marker only after the first
  always_comb begin
    assume (i_rst_n == !init_r);
    if (held_r) begin
      assume (i_valid);
      assume (flit_in == held_flit_r);
    end
    if (first_seen_r) begin
      assume (!i_mark_first);
    end
    if (!first_seen_r || second_seen_r) begin
      assume (!i_mark_second);
    end
    assume (!(i_mark_first && i_mark_second));
  end

  // For the bound, no output holds ready low for more than READY_GAP cycles
  // in a row while the first tracked flit is owed
  always_comb begin
    if (BOUND_CHECK && first_pending) begin
      for (int j = 0; j < OUTPUTS; j++) begin
        assume (i_ready[j] || (gap_r[j] < STALL_W'(READY_GAP)));
      end
    end
  end

  // ===========================================================================
  // Router contents in arrival order
  // ===========================================================================
  // Input side: the staged flit, then the input buffer from its head. Output
  // side, per output: the skid output, the skid slot, then the FIFO.
  logic  [IN_SLOTS-1:0]              in_valid;
  flit_t [IN_SLOTS-1:0]              in_flit;
  logic  [OUTPUTS-1:0][OUT_SLOTS-1:0] out_valid;
  flit_t [OUTPUTS-1:0][OUT_SLOTS-1:0] out_flit;

  logic [IN_PTR_W-1:0]  in_rd;
  logic [IN_CNT_W-1:0]  in_count;
  logic [IN_PTR_W:0]    in_index;

  assign in_rd    = u_dut.u_in_rx.u_fifo.rd_ptr_r;
  assign in_count = u_dut.u_in_rx.u_fifo.count_r;

  always_comb begin
    in_valid = '0;
    in_flit  = '0;
    in_index = '0;
    in_valid[0] = u_dut.stage_valid_r;
    in_flit[0]  = u_dut.stage_flit_r;
    for (int k = 0; k < IN_DEPTH; k++) begin
      in_index = (IN_PTR_W + 1)'(in_rd) + (IN_PTR_W + 1)'(k);
      if (in_index >= (IN_PTR_W + 1)'(IN_DEPTH)) begin
        in_index = in_index - (IN_PTR_W + 1)'(IN_DEPTH);
      end
      in_valid[k+1] = (IN_CNT_W'(k) < in_count);
      in_flit[k+1]  = u_dut.u_in_rx.u_fifo.mem_r[in_index[IN_PTR_W-1:0]];
    end
  end

  logic [OUTPUTS-1:0][OUT_PTR_W-1:0]  out_rd;
  logic [OUTPUTS-1:0][OUT_PTR_W-1:0]  out_wr;
  logic [OUTPUTS-1:0][OUT_CNT_W-1:0]  out_count;
  logic [ROUTER_FANOUT-1:0]           out_busy;

  for (genvar j = 0; j < ROUTER_FANOUT; j++) begin : g_busy
    assign out_busy[j] = (u_dut.g_out[j].u_out_fifo.count_r != '0)
                      || u_dut.g_out[j].u_out_skid.out_valid_r
                      || u_dut.g_out[j].u_out_skid.skid_valid_r;
  end

  for (genvar j = 0; j < OUTPUTS; j++) begin : g_view
    logic [OUT_PTR_W-1:0] rd;
    logic [OUT_CNT_W-1:0] count;
    logic [OUT_PTR_W:0]   index;

    assign rd           = u_dut.g_out[j].u_out_fifo.rd_ptr_r;
    assign count        = u_dut.g_out[j].u_out_fifo.count_r;
    assign out_rd[j]    = rd;
    assign out_wr[j]    = u_dut.g_out[j].u_out_fifo.wr_ptr_r;
    assign out_count[j] = count;

    always_comb begin
      out_valid[j]    = '0;
      out_flit[j]     = '0;
      index           = '0;
      out_valid[j][0] = u_dut.g_out[j].u_out_skid.out_valid_r;
      out_flit[j][0]  = u_dut.g_out[j].u_out_skid.out_data_r;
      out_valid[j][1] = u_dut.g_out[j].u_out_skid.skid_valid_r;
      out_flit[j][1]  = u_dut.g_out[j].u_out_skid.skid_data_r;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        index = (OUT_PTR_W + 1)'(rd) + (OUT_PTR_W + 1)'(k);
        if (index >= (OUT_PTR_W + 1)'(OUT_DEPTH)) begin
          index = index - (OUT_PTR_W + 1)'(OUT_DEPTH);
        end
        out_valid[j][k+2] = (OUT_CNT_W'(k) < count);
        out_flit[j][k+2]  = u_dut.g_out[j].u_out_fifo.mem_r[index[OUT_PTR_W-1:0]];
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // Framing: each flit on the input side follows from the one before it,
  // starting from the stage state, and the last one leads to pos_r.
  function automatic logic [1:0] pos_of(flit_t flit);
    return flit.data[POS_LSB +: 2];
  endfunction

  function automatic logic [OUTPUTS-1:0] psel_of(flit_t flit);
    return flit.data[PSEL_LSB +: OUTPUTS];
  endfunction

  function automatic logic well_formed(flit_t flit);
    flit_t field_mask;
    field_mask                           = '0;
    field_mask.last                      = 1'b1;
    field_mask.abort                     = 1'b1;
    field_mask.data[OUTPUTS-1:0]         = '1;
    field_mask.data[POS_LSB +: 2]        = '1;
    field_mask.data[PSEL_LSB +: OUTPUTS] = '1;
    field_mask.data[PAY_LSB +: 2]        = '1;
    field_mask.data[SECOND_BIT]          = 1'b1;
    field_mask.data[FIRST_BIT]           = 1'b1;
    return ((flit & ~field_mask) == '0) && (pos_of(flit) != 2'd3)
        && ((pos_of(flit) != POS_MASK) || (psel_of(flit) == flit.data[OUTPUTS-1:0]))
        && ((pos_of(flit) != POS_HDR) || (psel_of(flit) == '0));
  endfunction

  logic [IN_SLOTS:0][1:0]         next_pos;
  logic [IN_SLOTS:0][OUTPUTS-1:0] next_sel;
  logic [IN_SLOTS-1:0]            in_chain_ok;

  always_comb begin
    next_pos    = '0;
    next_sel    = '0;
    in_chain_ok = '1;
    next_pos[0] = u_dut.stage_first_r ? POS_HDR : POS_PAY;
    next_sel[0] = u_dut.sel_r[OUTPUTS-1:0];
    for (int k = 0; k < IN_SLOTS; k++) begin
      next_pos[k+1] = next_pos[k];
      next_sel[k+1] = next_sel[k];
      if (in_valid[k]) begin
        if (k == 0) begin
          in_chain_ok[k] = (u_dut.stage_first_r == (pos_of(in_flit[k]) == POS_HDR))
                        && ((pos_of(in_flit[k]) == POS_HDR)
                            || (psel_of(in_flit[k]) == u_dut.sel_r[OUTPUTS-1:0]));
        end else begin
          in_chain_ok[k] = (pos_of(in_flit[k]) == next_pos[k])
                        && ((pos_of(in_flit[k]) != POS_PAY) || (psel_of(in_flit[k]) == next_sel[k]));
        end
        if (in_flit[k].last || in_flit[k].abort) begin
          next_pos[k+1] = POS_HDR;
        end else if (pos_of(in_flit[k]) == POS_HDR) begin
          next_pos[k+1] = POS_MASK;
        end else begin
          next_pos[k+1] = POS_PAY;
          next_sel[k+1] = psel_of(in_flit[k]);
        end
      end
    end
  end

  // Where each tracked flit is: index on the input side, or per output
  logic [IN_SLOTS-1:0]               first_in;
  logic [IN_SLOTS-1:0]               second_in;
  logic [OUTPUTS-1:0][OUT_SLOTS-1:0] first_out;
  logic [OUTPUTS-1:0][OUT_SLOTS-1:0] second_out;
  logic [IN_SLOTS-1:0]               in_after_first;

  always_comb begin
    for (int k = 0; k < IN_SLOTS; k++) begin
      first_in[k]  = in_valid[k] && in_flit[k].data[FIRST_BIT];
      second_in[k] = in_valid[k] && in_flit[k].data[SECOND_BIT];
    end
    // Slots behind the first tracked flit on the input side
    in_after_first = '0;
    for (int k = 1; k < IN_SLOTS; k++) begin
      in_after_first[k] = in_after_first[k-1] || first_in[k-1];
    end
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < OUT_SLOTS; k++) begin
        first_out[j][k]  = out_valid[j][k] && out_flit[j][k].data[FIRST_BIT];
        second_out[j][k] = out_valid[j][k] && out_flit[j][k].data[SECOND_BIT];
      end
    end
  end

  // Outputs of a header on the input side come from the flit behind it
  logic [OUTPUTS-1:0] first_hdr_dest;
  logic               first_hdr_next;
  logic [OUTPUTS-1:0] second_hdr_dest;
  logic               second_hdr_next;

  always_comb begin
    first_hdr_dest  = '0;
    first_hdr_next  = 1'b0;
    second_hdr_dest = '0;
    second_hdr_next = 1'b0;
    for (int k = 0; k < IN_SLOTS - 1; k++) begin
      if (first_in[k] && in_valid[k+1]) begin
        first_hdr_next = 1'b1;
        first_hdr_dest = in_flit[k+1].data[OUTPUTS-1:0];
      end
      if (second_in[k] && in_valid[k+1]) begin
        second_hdr_next = 1'b1;
        second_hdr_dest = in_flit[k+1].data[OUTPUTS-1:0];
      end
    end
  end

  logic first_input;
  logic second_input;

  assign first_input  = (first_in != '0);
  assign second_input = (second_in != '0);

  // ===========================================================================
  // Cycles left for the first tracked flit
  // ===========================================================================
  // first_left is an upper bound on the cycles until the first tracked flit
  // has left all its outputs, and it falls by at least one every cycle while
  // the flit is owed, which makes age plus first_left an invariant. An output
  // register is taken within the gap it has left and every later flit within
  // STEP cycles. On the input side a flit ahead leaves the stage every cycle
  // unless an output holds more than OUT_DEPTH-1 flits, counting those still
  // ahead on the input side, and such an output frees room with each delivery.
  // Once out of the stage the flit waits behind at most OUT_SLOTS-1 flits.
  function automatic logic [TIME_W-1:0] deliver_time(logic presented, logic [STALL_W-1:0] gap,
                                                     logic [TIME_W-1:0] flits);
    if (flits == '0) begin
      return '0;
    end
    if (presented) begin
      return TIME_W'(READY_GAP) - TIME_W'(gap) + (flits - TIME_W'(1)) * TIME_W'(STEP);
    end
    return flits * TIME_W'(STEP);
  endfunction

  logic [TIME_W-1:0]                in_ahead;
  logic [OUTPUTS-1:0][TIME_W-1:0]   out_occupancy;
  logic [OUTPUTS-1:0][TIME_W-1:0]   out_ahead;
  logic [TIME_W-1:0]                input_wait;
  logic [TIME_W-1:0]                output_wait;
  logic [TIME_W-1:0]                first_left;

  always_comb begin
    in_ahead      = '0;
    out_occupancy = '0;
    out_ahead     = '0;
    for (int k = 0; k < IN_SLOTS; k++) begin
      if (in_valid[k] && !in_after_first[k] && !first_in[k]) begin
        in_ahead = in_ahead + TIME_W'(1);
      end
    end
    for (int j = 0; j < OUTPUTS; j++) begin
      for (int k = 0; k < OUT_SLOTS; k++) begin
        if (out_valid[j][k]) begin
          out_occupancy[j] = out_occupancy[j] + TIME_W'(1);
        end
      end
      for (int k = 0; k < OUT_SLOTS; k++) begin
        if (first_out[j][k]) begin
          out_ahead[j] = '0;
          for (int m = 0; m < k; m++) begin
            if (out_valid[j][m]) begin
              out_ahead[j] = out_ahead[j] + TIME_W'(1);
            end
          end
        end
      end
    end

    input_wait  = '0;
    output_wait = '0;
    for (int j = 0; j < OUTPUTS; j++) begin
      if (out_occupancy[j] + in_ahead > TIME_W'(OUT_DEPTH - 1)) begin
        if (deliver_time(out_valid[j][0], gap_r[j],
                         out_occupancy[j] + in_ahead - TIME_W'(OUT_DEPTH - 1)) > input_wait) begin
          input_wait = deliver_time(out_valid[j][0], gap_r[j],
                                    out_occupancy[j] + in_ahead - TIME_W'(OUT_DEPTH - 1));
        end
      end
      if (first_out[j] != '0) begin
        if (deliver_time(out_valid[j][0], gap_r[j], out_ahead[j] + TIME_W'(1)) > output_wait) begin
          output_wait = deliver_time(out_valid[j][0], gap_r[j], out_ahead[j] + TIME_W'(1));
        end
      end
    end

    if (first_input) begin
      first_left = in_ahead + TIME_W'(!in_valid[0]) + TIME_W'(1) + input_wait
                + TIME_W'(OUT_SLOTS * STEP);
    end else begin
      first_left = output_wait;
    end
  end

  logic [1:0] warm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      warm_r <= '0;
    end else if (warm_r != 2'd3) begin
      warm_r <= warm_r + 2'd1;
    end
  end

  always @(posedge i_clk) begin
    if (!init_r) begin
      // Reset release
      if (warm_r >= 2'd2) begin
        assert (u_dut.u_rst_sync.u_sync.stage_r == 2'b11);
      end else if (warm_r == 2'd1) begin
        assert (u_dut.u_rst_sync.u_sync.stage_r[0]);
      end
      if (!u_dut.rst_n) begin
        assert (!u_dut.u_in_rx.ready_r);
        assert (pos_r == POS_HDR);
        assert (!first_seen_r && !second_seen_r);
      end

      // Buffers
      assert (in_count <= IN_CNT_W'(IN_DEPTH - LINK_ROUND_TRIP + 1));
      if (u_dut.u_in_rx.ready_r) begin
        assert (in_count <= IN_CNT_W'(IN_DEPTH - LINK_ROUND_TRIP));
      end
      assert (in_rd < IN_PTR_W'(IN_DEPTH));
      assert (u_dut.u_in_rx.u_fifo.wr_ptr_r
              == IN_PTR_W'(((IN_PTR_W + 2)'(in_rd) + (IN_PTR_W + 2)'(in_count)) % IN_DEPTH));
      for (int j = OUTPUTS; j < ROUTER_FANOUT; j++) begin
        assert (!out_busy[j]);
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        assert (out_count[j] <= OUT_CNT_W'(OUT_DEPTH));
        assert (out_rd[j] < OUT_PTR_W'(OUT_DEPTH));
        assert (out_wr[j] == OUT_PTR_W'(((OUT_PTR_W + 2)'(out_rd[j])
                                          + (OUT_PTR_W + 2)'(out_count[j])) % OUT_DEPTH));
        if (out_valid[j][1]) begin
          assert (out_valid[j][0]);
        end
      end

      // Framing
      assert ((u_dut.sel_r >> OUTPUTS) == '0);
      for (int k = 0; k < IN_SLOTS; k++) begin
        if (in_valid[k]) begin
          assert (well_formed(in_flit[k]));
          assert (in_chain_ok[k]);
        end
      end
      assert (pos_r == next_pos[IN_SLOTS]);
      if (pos_r == POS_PAY) begin
        assert (pkt_sel_r == next_sel[IN_SLOTS]);
      end

      // First tracked flit: at most one copy on each side, unchanged, and on
      // the input side or else on the way to every output it has not reached
      assert ($countones(first_in) <= 1);
      if (!first_seen_r) begin
        assert (!first_input);
        assert (!first_known_r);
        assert (first_done_r == '0);
      end
      for (int k = 0; k < IN_SLOTS; k++) begin
        if (first_in[k]) begin
          assert (in_flit[k] == first_flit_r);
          if (pos_of(in_flit[k]) != POS_HDR) begin
            assert (first_known_r && (first_dest_r == psel_of(in_flit[k])));
          end else if (in_flit[k].last || in_flit[k].abort) begin
            assert (first_known_r && (first_dest_r == '0));
          end else begin
            assert (first_known_r == first_hdr_next);
            if (first_hdr_next) begin
              assert (first_dest_r == first_hdr_dest);
            end
          end
        end
      end
      if (first_seen_r && !first_input) begin
        assert (first_known_r);
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        assert ($countones(first_out[j]) <= 1);
        for (int k = 0; k < OUT_SLOTS; k++) begin
          if (first_out[j][k]) begin
            assert (out_flit[j][k] == first_flit_r);
          end
        end
        if (!first_seen_r || first_input) begin
          assert (first_out[j] == '0);
          assert (!first_done_r[j]);
        end else begin
          assert (32'(first_out[j] != '0) + 32'(first_done_r[j]) == 32'(first_dest_r[j]));
        end
      end

      // Second tracked flit: the same, and behind the first
      assert ($countones(second_in) <= 1);
      if (!second_seen_r) begin
        assert (!second_input);
        assert (!second_known_r);
        assert (second_done_r == '0);
      end else begin
        assert (first_seen_r);
      end
      for (int k = 0; k < IN_SLOTS; k++) begin
        if (second_in[k]) begin
          assert (in_flit[k] == second_flit_r);
          if (first_input) begin
            assert (in_after_first[k]);
          end
          if (pos_of(in_flit[k]) != POS_HDR) begin
            assert (second_known_r && (second_dest_r == psel_of(in_flit[k])));
          end else if (in_flit[k].last || in_flit[k].abort) begin
            assert (second_known_r && (second_dest_r == '0));
          end else begin
            assert (second_known_r == second_hdr_next);
            if (second_hdr_next) begin
              assert (second_dest_r == second_hdr_dest);
            end
          end
        end
      end
      if (second_seen_r && !second_input) begin
        assert (second_known_r);
      end
      if (first_input && second_seen_r) begin
        assert (second_input);
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        assert ($countones(second_out[j]) <= 1);
        for (int k = 0; k < OUT_SLOTS; k++) begin
          if (second_out[j][k]) begin
            assert (out_flit[j][k] == second_flit_r);
            if (first_dest_r[j] && !first_done_r[j]) begin
              assert (first_out[j] != '0);
              for (int m = k; m < OUT_SLOTS; m++) begin
                assert (!first_out[j][m]);
              end
            end
          end
        end
        if (!second_seen_r || second_input) begin
          assert (second_out[j] == '0);
          assert (!second_done_r[j]);
        end else begin
          assert (32'(second_out[j] != '0) + 32'(second_done_r[j]) == 32'(second_dest_r[j]));
        end
        if (second_done_r[j] && first_dest_r[j]) begin
          assert (first_done_r[j]);
        end
      end

      // Response bound
      if (!first_known_r) begin
        assert (first_age_r == '0);
      end
      if (BOUND_CHECK && first_pending) begin
        assert (first_age_r + first_left <= TIME_W'(LIMIT));
      end

      // =====================================================================
      // Properties
      // =====================================================================
      for (int j = OUTPUTS; j < ROUTER_FANOUT; j++) begin
        assert (!valid[j]);
      end
      if (BOUND_CHECK && first_pending) begin
        assert (first_age_r <= TIME_W'(LIMIT));
      end
      for (int j = 0; j < OUTPUTS; j++) begin
        // Only to its own outputs, once, unchanged
        if (valid[j] && flits[j].data[FIRST_BIT]) begin
          assert (first_known_r && first_dest_r[j] && !first_done_r[j]);
          assert (flits[j] == first_flit_r);
        end
        if (valid[j] && flits[j].data[SECOND_BIT]) begin
          assert (second_known_r && second_dest_r[j] && !second_done_r[j]);
          assert (flits[j] == second_flit_r);

          // In order
          if (first_dest_r[j]) begin
            assert (first_done_r[j]);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cases reached
  // ===========================================================================
  // Both tracked flits delivered on a shared output, the first on both, and
  // the first owed behind a full input buffer and then a full output FIFO
  always @(posedge i_clk) begin
    if (!init_r) begin
      cover (second_done_r[0] && first_dest_r[0]);
      cover (first_done_r == '1);
      cover (first_pending && first_input
             && (in_count == IN_CNT_W'(IN_DEPTH - LINK_ROUND_TRIP + 1)));
      cover (first_pending && (out_count[0] == OUT_CNT_W'(OUT_DEPTH)) && !first_done_r[0]);
      cover (first_pending && (first_age_r == TIME_W'(COVER_AGE)));
    end
  end
`endif

endmodule
