// =============================================================================
// kd_scan_ep_ring.sv : response ring pass-through with own-packet insertion
// =============================================================================

module kd_scan_ep_ring
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                i_clk,
  input  logic                i_rst_n,
  input  logic [EP_ID_W-1:0]  i_ep_id,

  // Ring in
  input  logic                i_ring_valid,
  output logic                o_ring_ready,
  input  flit_t               i_ring_flit,

  // Ring out
  output logic                o_ring_valid,
  input  logic                i_ring_ready,
  output flit_t               o_ring_flit,

  // Own packet
  input  logic                i_snap_valid,
  input  resp_words_t         i_snap,
  output logic                o_snap_take
);

  typedef enum logic [1:0] {
    R_IDLE = 2'd0,
    R_PASS = 2'd1,
    R_OWN  = 2'd2
  } rstate_e;

  rstate_e                state_r;
  rstate_e                state_nxt;
  logic                   prio_own_r;
  logic                   prio_own_nxt;
  resp_words_t            send_r;
  logic [RESP_IDX_W-1:0]  idx_r;
  logic [RESP_IDX_W-1:0]  idx_nxt;

  logic                   in_pop;
  logic                   in_valid;
  flit_t                  in_flit;

  logic                   out_valid;
  logic                   out_ready;
  flit_t                  out_flit;
  flit_t                  own_hdr_flit;
  resp_hdr_t              own_hdr;
  logic                   grant_own;
  logic                   in_ends;

  // ===========================================================================
  // Ring input buffer
  // ===========================================================================
  assign in_ends = in_flit.last || in_flit.abort;

  kd_link_rx #(
    .DEPTH (RING_IN_DEPTH)
  ) u_in_rx (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_valid (i_ring_valid),
    .o_ready (o_ring_ready),
    .i_flit  (i_ring_flit),
    .o_valid (in_valid),
    .i_ready (in_pop),
    .o_flit  (in_flit)
  );

  // ===========================================================================
  // Arbitration at packet boundaries
  // ===========================================================================
  always_comb begin
    own_hdr        = '0;
    own_hdr.ptype  = PKT_RESP;
    own_hdr.ep_id  = i_ep_id;
    own_hdr.length = PKT_LEN_W'(RESP_WORDS);
    own_hdr_flit   = '{last: 1'b0, abort: 1'b0, data: own_hdr};
  end

  assign grant_own = i_snap_valid && (!in_valid || prio_own_r);

  always_comb begin
    state_nxt    = state_r;
    prio_own_nxt = prio_own_r;
    idx_nxt      = idx_r;
    out_valid    = 1'b0;
    out_flit     = in_flit;
    in_pop       = 1'b0;
    o_snap_take  = 1'b0;

    case (state_r)
      R_IDLE: begin
        if (grant_own) begin
          out_valid = 1'b1;
          out_flit  = own_hdr_flit;
          if (out_ready) begin
            o_snap_take  = 1'b1;
            idx_nxt      = '0;
            prio_own_nxt = 1'b0;
            state_nxt    = R_OWN;
          end
        end else if (in_valid) begin
          out_valid = 1'b1;
          if (out_ready) begin
            in_pop       = 1'b1;
            prio_own_nxt = 1'b1;
            state_nxt    = in_ends ? R_IDLE : R_PASS;
          end
        end
      end

      R_PASS: begin
        out_valid = in_valid;
        if (in_valid && out_ready) begin
          in_pop    = 1'b1;
          state_nxt = in_ends ? R_IDLE : R_PASS;
        end
      end

      default: begin
        out_valid = 1'b1;
        out_flit  = '{last: (idx_r == RESP_IDX_W'(RESP_WORDS - 1)), abort: 1'b0,
                      data: send_r[idx_r]};
        if (out_ready) begin
          idx_nxt = idx_r + 1'b1;
          if (idx_r == RESP_IDX_W'(RESP_WORDS - 1)) begin
            state_nxt = R_IDLE;
          end
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= R_IDLE;
      prio_own_r <= 1'b1;
      idx_r      <= '0;
    end else begin
      state_r    <= state_nxt;
      prio_own_r <= prio_own_nxt;
      idx_r      <= idx_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_snap_take) begin
      send_r <= i_snap;
    end
  end

  // ===========================================================================
  // Ring output
  // ===========================================================================
  kd_skid #(
    .WIDTH (FLIT_BITS)
  ) u_out_skid (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (1'b0),
    .i_valid (out_valid),
    .o_ready (out_ready),
    .i_data  (out_flit),
    .o_valid (o_ring_valid),
    .i_ready (i_ring_ready),
    .o_data  (o_ring_flit)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_take_in_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_snap_take |-> (state_r == R_IDLE));
`endif

endmodule
