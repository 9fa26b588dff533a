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
  input  ep_mode_e                i_mode,
  input  logic [CI_W-1:0]         i_ci,
  input  logic [W_W-1:0]          i_warm,
  input  logic [SLICE_CNT_W-1:0]  i_slices,

  // Parser
  input  logic                    i_shift_start,
  input  logic [2:0]              i_kinds,
  input  logic                    i_capture,
  input  logic                    i_cap_start,
  input  logic                    i_pkt_end,
  input  logic                    i_pkt_ok,

  // Logic BIST segment
  input  logic                    i_lb_begin,
  input  logic                    i_lb_last,
  input  logic                    i_lb_stop,
  output logic                    o_lb_load_end,
  output logic                    o_lb_end,

  // Bit buffers, kind order S, E, M
  input  logic [2:0]              i_avail,
  input  logic [2:0][MAX_CHAINS-1:0] i_slice,
  output logic [2:0]              o_take,
  output logic                    o_flush,
  output logic [SLICE_W_W-1:0]    o_slice_width,

  // Generator, compressed mode and logic BIST
  output logic                    o_gen_step,
  output logic [CI_MAX-1:0]       o_gen_inject,
  input  logic [MAX_CHAINS-1:0]   i_gen_chain,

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

  typedef enum logic [2:0] {
    S_IDLE  = 3'd0,
    S_SHIFT = 3'd1,
    S_DRAIN = 3'd2,
    S_CAP   = 3'd3,
    S_LB    = 3'd4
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
  logic                    comp_r;
  logic [2:0]              need_r;
  logic [SLICE_W_W-1:0]    width_r;
  logic [CI_W-1:0]         exp_off_r;
  logic [SLICE_W_W-1:0]    mask_off_r;
  logic [SLICE_W_W-1:0]    width_nxt;
  logic [CI_W-1:0]         s_width;
  logic [SLICE_CNT_W-1:0]  slices_target;
  logic                    warm;
  logic [SLICE_MAX_W-1:0]  comp_slice;
  logic [CO-1:0]           exp_field;
  logic [CO-1:0]           mask_field;

  logic                    lb_r;
  logic                    lb_nxt;
  logic                    lb_fire;
  logic                    lb_load_end;

  logic                    take;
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
  // Compressed slice layout
  // ===========================================================================
  // Fields S, E and M in that order from bit 0, each only when present
  assign s_width   = i_kinds[KIND_S] ? i_ci : '0;
  assign width_nxt = SLICE_W_W'(s_width) + (i_kinds[KIND_E] ? SLICE_W_W'(CO) : '0) +
                     (i_kinds[KIND_M] ? SLICE_W_W'(CO) : '0);

  assign comp_slice   = i_slice[KIND_S][SLICE_MAX_W-1:0];
  assign exp_field    = CO'(comp_slice >> exp_off_r);
  assign mask_field   = kinds_r[KIND_M] ? CO'(comp_slice >> mask_off_r) : '1;
  assign o_gen_inject = (kinds_r[KIND_S] && !lb_r) ? comp_slice[CI_MAX-1:0] : '0;

  // ===========================================================================
  // Shift decision
  // ===========================================================================
  // In the compressed mode slices 0 to W-1 are the warm-up, which steps the
  // generator without a shift.
  assign slices_target = comp_r ? i_slices : {1'b0, i_length};
  assign warm          = comp_r && (slice_r < SLICE_CNT_W'(i_warm));
  assign slices_left   = (slice_r != slices_target);
  assign data_ready    = ((need_r & ~i_avail) == '0);
  assign take          = (state_r == S_SHIFT) && slices_left && data_ready && !i_locked &&
                         !(i_pkt_end && !i_pkt_ok) && !(seen_r && !ok_r);
  assign fire          = take && !warm;
  assign o_take        = take ? need_r : '0;
  assign o_gen_step    = (take && comp_r) || lb_fire;
  assign o_slice_width = width_r;

  // ===========================================================================
  // Logic BIST load
  // ===========================================================================
  // One shift a cycle from the generator, no bit buffer. The cycle with
  // slice_r at L is the load's last shift, which goes straight to capture.
  assign lb_load_end   = (state_r == S_LB) && (slice_r == {1'b0, i_length});
  assign lb_fire       = (state_r == S_LB) && !lb_load_end && !i_locked && !i_lb_stop;
  assign o_lb_load_end = lb_load_end;
  assign o_lb_end      = lb_r && !lb_nxt;

  always_comb begin
    state_nxt        = state_r;
    seen_nxt         = seen_r;
    ok_nxt           = ok_r;
    slice_nxt        = slice_r;
    lb_nxt           = lb_r;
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
        end else if (i_lb_begin) begin
          state_nxt   = S_LB;
          slice_nxt   = '0;
          lb_nxt      = 1'b1;
          scan_en_nxt = 1'b1;
        end
      end

      S_LB: begin
        if (lb_fire) begin
          slice_nxt = slice_r + 1'b1;
        end
        if (i_locked) begin
          scan_en_nxt = 1'b0;
          lb_nxt      = 1'b0;
          state_nxt   = S_IDLE;
        end else if (lb_load_end && !i_lb_last && !i_lb_stop) begin
          state_nxt   = S_CAP;
          cap_cnt_nxt = '0;
          scan_en_nxt = 1'b0;
          cap_en_nxt  = (cap_first == '0);
        end else if (lb_load_end || i_lb_stop) begin
          lb_nxt    = 1'b0;
          state_nxt = S_IDLE;
        end
      end

      S_SHIFT: begin
        if (take) begin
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
          lb_nxt      = 1'b0;
          state_nxt   = S_IDLE;
        end else if (cap_cnt_r == cap_last) begin
          scan_en_nxt = 1'b1;
          state_nxt   = S_IDLE;
          if (lb_r && !i_lb_stop) begin
            slice_nxt = '0;
            state_nxt = S_LB;
          end else begin
            lb_nxt = 1'b0;
          end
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
      comp_r     <= 1'b0;
      need_r     <= '0;
      width_r    <= '0;
      exp_off_r  <= '0;
      mask_off_r <= '0;
      capture_r  <= 1'b0;
      lb_r       <= 1'b0;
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
      lb_r        <= lb_nxt;
      cap_cnt_r   <= cap_cnt_nxt;
      scan_en_r   <= scan_en_nxt;
      cap_en_r    <= cap_en_nxt;
      shift_en_r  <= fire || lb_fire;
      cmp_valid_r <= fire && kinds_r[KIND_E];
      if (lb_fire) begin
        scan_in_r <= i_gen_chain;
      end else if (!fire) begin
        scan_in_r <= '0;
      end else if (comp_r) begin
        scan_in_r <= i_gen_chain;
      end else begin
        scan_in_r <= kinds_r[KIND_S] ? (i_slice[KIND_S] & emask_r) : '0;
      end
      if (state_r == S_IDLE && i_shift_start) begin
        kinds_r    <= i_kinds;
        capture_r  <= i_capture;
        comp_r     <= (i_mode == EP_MODE_COMP);
        width_r    <= width_nxt;
        exp_off_r  <= s_width;
        mask_off_r <= SLICE_W_W'(s_width) + (i_kinds[KIND_E] ? SLICE_W_W'(CO) : '0);
        if (i_mode == EP_MODE_COMP) begin
          need_r <= {2'b00, (width_nxt != '0)};
        end else begin
          need_r <= i_kinds;
        end
      end
    end
  end

  // Compare operands need no reset; cmp_valid_r qualifies them
  always_ff @(posedge i_clk) begin
    if (fire) begin
      if (comp_r) begin
        exp_r       <= MAX_CHAINS'(exp_field);
        mask_r      <= MAX_CHAINS'(mask_field);
        cmp_slice_r <= SCAN_LEN_W'(slice_r - SLICE_CNT_W'(i_warm));
      end else begin
        exp_r       <= i_slice[KIND_E];
        mask_r      <= (kinds_r[KIND_M] ? i_slice[KIND_M] : '1) & emask_r;
        cmp_slice_r <= slice_r[SCAN_LEN_W-1:0];
      end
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
    (state_r == S_SHIFT) |-> (slice_r <= slices_target));
  a_warm_no_shift : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && warm) |=> (!shift_en_r && !cmp_valid_r && (scan_in_r == '0)));
  a_scan_in_idle_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !shift_en_r |-> (scan_in_r == '0));
  a_comp_width : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_r |-> (width_r <= SLICE_W_W'(SLICE_MAX_W)));
  a_comp_one_buffer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    comp_r |-> (o_take[2:1] == '0));
  a_no_shift_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_locked |-> !(take || lb_fire));
  a_lb_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_LB) |-> lb_r);
  a_lb_no_buffer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lb_r |-> ((o_take == '0) && !cmp_valid_r));
  a_lb_begin_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lb_begin |-> ((state_r == S_IDLE) && !lb_r && !i_locked));
  a_lb_load_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_LB) |-> (slice_r <= {1'b0, i_length}));
`endif

endmodule
