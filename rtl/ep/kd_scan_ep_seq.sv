// =============================================================================
// kd_scan_ep_seq.sv : shift and capture sequencer of the scan endpoint
// =============================================================================

module kd_scan_ep_seq
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_locked,

  // Configuration
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [SCAN_LEN_W-1:0]   i_length,
  input  capture_mode_e           i_capmode,
  input  logic [GAP_W-1:0]        i_gap,
  input  logic [DEAD_W-1:0]       i_dead,

  // Parser
  input  logic                    i_shift_start,
  input  logic [2:0]              i_kinds,
  input  logic                    i_capture,
  input  logic                    i_cap_start,
  input  logic                    i_pkt_end,
  input  logic                    i_pkt_ok,

  // Bit buffers, kind order S, E, M
  input  logic [2:0]              i_avail,
  input  logic [2:0][MAX_CHAINS-1:0] i_slice,
  output logic [2:0]              o_take,
  output logic                    o_flush,

  // Core interface, before the lock gate
  output logic                    o_scan_en,
  output logic                    o_shift_en,
  output logic                    o_cap_en,
  output logic [MAX_CHAINS-1:0]   o_scan_in,

  // Compare stage, aligned with o_shift_en
  output logic                    o_cmp_valid,
  output logic [MAX_CHAINS-1:0]   o_cmp_exp,
  output logic [MAX_CHAINS-1:0]   o_cmp_mask,
  output logic [SCAN_LEN_W-1:0]   o_cmp_slice,
  input  logic                    i_cmp_busy,

  // Logs
  output logic                    o_commit,
  output logic                    o_commit_pattern,
  output logic                    o_abort_err,
  output logic                    o_idle
);

  typedef enum logic [1:0] {
    S_IDLE  = 2'd0,
    S_SHIFT = 2'd1,
    S_DRAIN = 2'd2,
    S_CAP   = 2'd3
  } sstate_e;

  localparam int unsigned CAP_CNT_W = 10;
  localparam int unsigned KIND_S    = 0;
  localparam int unsigned KIND_E    = 1;
  localparam int unsigned KIND_M    = 2;

  sstate_e                 state_r;
  sstate_e                 state_nxt;
  logic [2:0]              kinds_r;
  logic                    capture_r;
  logic                    seen_r;
  logic                    ok_r;
  logic                    seen_nxt;
  logic                    ok_nxt;
  logic [SCAN_LEN_W:0]     slice_r;
  logic [SCAN_LEN_W:0]     slice_nxt;
  logic [CAP_CNT_W-1:0]    cap_cnt_r;
  logic [CAP_CNT_W-1:0]    cap_cnt_nxt;
  logic                    scan_en_r;
  logic                    scan_en_nxt;
  logic                    cap_en_r;
  logic                    cap_en_nxt;
  logic                    shift_en_r;
  logic [MAX_CHAINS-1:0]   scan_in_r;
  logic                    cmp_valid_r;
  logic [MAX_CHAINS-1:0]   exp_r;
  logic [MAX_CHAINS-1:0]   mask_r;
  logic [SCAN_LEN_W-1:0]   cmp_slice_r;
  logic [MAX_CHAINS-1:0]   emask_r;

  logic                    fire;
  logic                    data_ready;
  logic                    slices_left;
  logic [CAP_CNT_W-1:0]    cap_first;
  logic [CAP_CNT_W-1:0]    cap_second;
  logic [CAP_CNT_W-1:0]    cap_last;

  // ===========================================================================
  // Chain mask
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emask_r <= '0;
    end else begin
      for (int c = 0; c < MAX_CHAINS; c++) begin
        emask_r[c] <= (CHAIN_CNT_W'(c) < i_chains);
      end
    end
  end

  // ===========================================================================
  // Capture timing
  // ===========================================================================
  assign cap_first  = CAP_CNT_W'(i_dead);
  assign cap_second = CAP_CNT_W'(i_dead) + CAP_CNT_W'(i_gap) + CAP_CNT_W'(1);
  assign cap_last   = (i_capmode == CAPMODE_LOC) ? cap_second + CAP_CNT_W'(i_dead)
                                                 : CAP_CNT_W'(i_dead) << 1;

  function automatic logic cap_pulse(input logic [CAP_CNT_W-1:0] n,
                                     input logic [CAP_CNT_W-1:0] first,
                                     input logic [CAP_CNT_W-1:0] second,
                                     input logic                 loc);
    return (n == first) || (loc && (n == second));
  endfunction

  // ===========================================================================
  // Shift decision
  // ===========================================================================
  assign slices_left = (slice_r != {1'b0, i_length});
  assign data_ready  = ((kinds_r & ~i_avail) == '0);
  assign fire        = (state_r == S_SHIFT) && slices_left && data_ready && !i_locked &&
                       !(i_pkt_end && !i_pkt_ok) && !(seen_r && !ok_r);
  assign o_take      = fire ? kinds_r : '0;

  always_comb begin
    state_nxt        = state_r;
    seen_nxt         = seen_r;
    ok_nxt           = ok_r;
    slice_nxt        = slice_r;
    cap_cnt_nxt      = cap_cnt_r;
    scan_en_nxt      = scan_en_r;
    cap_en_nxt       = 1'b0;
    o_flush          = 1'b0;
    o_commit         = 1'b0;
    o_commit_pattern = 1'b0;
    o_abort_err      = 1'b0;

    case (state_r)
      S_IDLE: begin
        if (i_locked) begin
          scan_en_nxt = 1'b0;
        end else if (i_shift_start) begin
          state_nxt   = S_SHIFT;
          slice_nxt   = '0;
          seen_nxt    = i_pkt_end;
          ok_nxt      = i_pkt_ok;
          scan_en_nxt = 1'b1;
        end else if (i_cap_start) begin
          state_nxt   = S_CAP;
          cap_cnt_nxt = '0;
          scan_en_nxt = 1'b0;
          cap_en_nxt  = (cap_first == '0);
        end
      end

      S_SHIFT: begin
        if (fire) begin
          slice_nxt = slice_r + 1'b1;
        end
        if (i_pkt_end) begin
          seen_nxt = 1'b1;
          ok_nxt   = i_pkt_ok;
        end
        if (i_locked) begin
          o_abort_err = 1'b1;
          scan_en_nxt = 1'b0;
          ok_nxt      = 1'b0;
          o_flush     = 1'b1;
          state_nxt   = S_DRAIN;
        end else if ((i_pkt_end && !i_pkt_ok) || (seen_r && !ok_r)) begin
          ok_nxt    = 1'b0;
          o_flush   = 1'b1;
          state_nxt = S_DRAIN;
        end else if (!slices_left && seen_r) begin
          o_flush   = 1'b1;
          state_nxt = S_DRAIN;
        end
      end

      S_DRAIN: begin
        if (i_locked) begin
          scan_en_nxt = 1'b0;
          if (ok_r) begin
            o_abort_err = 1'b1;
            ok_nxt      = 1'b0;
          end
        end
        if (!i_cmp_busy) begin
          state_nxt = S_IDLE;
          if (ok_r && !i_locked) begin
            o_commit         = 1'b1;
            o_commit_pattern = kinds_r[KIND_E];
            if (capture_r) begin
              state_nxt   = S_CAP;
              cap_cnt_nxt = '0;
              scan_en_nxt = 1'b0;
              cap_en_nxt  = (cap_first == '0);
            end
          end
        end
      end

      default: begin
        if (i_locked) begin
          o_abort_err = 1'b1;
          scan_en_nxt = 1'b0;
          state_nxt   = S_IDLE;
        end else if (cap_cnt_r == cap_last) begin
          scan_en_nxt = 1'b1;
          state_nxt   = S_IDLE;
        end else begin
          cap_cnt_nxt = cap_cnt_r + 1'b1;
          cap_en_nxt  = cap_pulse(cap_cnt_nxt, cap_first, cap_second,
                                  i_capmode == CAPMODE_LOC);
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      kinds_r    <= '0;
      capture_r  <= 1'b0;
      seen_r     <= 1'b0;
      ok_r       <= 1'b0;
      slice_r    <= '0;
      cap_cnt_r  <= '0;
      scan_en_r  <= 1'b0;
      cap_en_r   <= 1'b0;
      shift_en_r <= 1'b0;
      scan_in_r  <= '0;
      cmp_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      seen_r      <= seen_nxt;
      ok_r        <= ok_nxt;
      slice_r     <= slice_nxt;
      cap_cnt_r   <= cap_cnt_nxt;
      scan_en_r   <= scan_en_nxt;
      cap_en_r    <= cap_en_nxt;
      shift_en_r  <= fire;
      scan_in_r   <= (fire && kinds_r[KIND_S]) ? (i_slice[KIND_S] & emask_r) : '0;
      cmp_valid_r <= fire && kinds_r[KIND_E];
      if (state_r == S_IDLE && i_shift_start) begin
        kinds_r   <= i_kinds;
        capture_r <= i_capture;
      end
    end
  end

  // Compare operands need no reset; cmp_valid_r qualifies them
  always_ff @(posedge i_clk) begin
    if (fire) begin
      exp_r       <= i_slice[KIND_E];
      mask_r      <= (kinds_r[KIND_M] ? i_slice[KIND_M] : '1) & emask_r;
      cmp_slice_r <= slice_r[SCAN_LEN_W-1:0];
    end
  end

  assign o_scan_en   = scan_en_r;
  assign o_shift_en  = shift_en_r;
  assign o_cap_en    = cap_en_r;
  assign o_scan_in   = scan_in_r;
  assign o_cmp_valid = cmp_valid_r;
  assign o_cmp_exp   = exp_r;
  assign o_cmp_mask  = mask_r;
  assign o_cmp_slice = cmp_slice_r;
  assign o_idle      = (state_r == S_IDLE) && !shift_en_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_shift_has_scan_en : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shift_en_r |-> scan_en_r);
  a_cap_no_scan_en : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cap_en_r |-> !scan_en_r);
  a_no_shift_and_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(shift_en_r && cap_en_r));
  a_slice_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_SHIFT) |-> (slice_r <= {1'b0, i_length}));
`endif

endmodule
