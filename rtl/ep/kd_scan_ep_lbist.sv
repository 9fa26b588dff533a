// =============================================================================
// kd_scan_ep_lbist.sv : logic BIST segment control and status
// =============================================================================

module kd_scan_ep_lbist
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_lock,
  input  logic                    i_locked,

  // CONFIG registers and pair effects
  input  logic [GEN_W-1:0]        i_seed,
  input  logic [LB_COUNT_W-1:0]   i_count,
  input  logic [MISR_W-1:0]       i_expect,
  input  logic                    i_start,
  input  logic                    i_continue,
  input  logic                    i_compare,
  input  logic                    i_stop,
  input  logic                    i_clear_logs,
  input  logic                    i_busy_err,

  // Shift sequencer
  output logic                    o_begin,
  output logic                    o_last,
  output logic                    o_stop,
  input  logic                    i_load_end,
  input  logic                    i_seq_end,
  input  logic                    i_shift,

  // Pattern generator
  output logic                    o_gen_load,
  output logic [GEN_W-1:0]        o_gen_value,
  input  logic [GEN_W-1:0]        i_gen_state,

  // Signature register
  output logic                    o_misr_clear,
  output logic                    o_misr_enable,
  input  logic [MISR_W-1:0]       i_misr,

  // Logs
  output logic                    o_running,
  output logic                    o_clear_logs,
  output logic                    o_fail,
  output logic                    o_abort_err,
  output logic                    o_seg_end,
  output logic [LB_ST_W-1:0]      o_status,
  output logic [LB_TOTAL_W-1:0]   o_total
);

  // The segment end follows the sequencer's last shift or capture cycle by
  // TAIL_W cycles: two for the last unload to reach the MISR, one for the
  // compare and one to show the status.
  localparam int unsigned TAIL_W = 4;

  logic                    running_r;
  logic [TAIL_W-1:0]       tail_r;
  logic [LB_COUNT_W-1:0]   left_r;
  logic                    unload_r;
  logic                    compare_r;
  logic                    stop_r;
  logic                    abort_r;
  logic                    lock_seen_r;
  logic [GEN_W-1:0]        saved_r;
  logic [1:0]              enter_r;
  logic [LB_TOTAL_W-1:0]   total_r;

  logic                    done_r;
  logic                    aborted_r;
  logic                    pass_r;
  logic                    fail_r;
  logic                    refused_r;
  logic                    busy_r;
  logic                    cont_r;

  logic                    request;
  logic                    refuse;
  logic                    start_seg;
  logic                    live;
  logic                    lock_hit;
  logic                    made;
  logic                    finish;
  logic                    aborted;
  logic                    match;

  // ===========================================================================
  // Start and continue
  // ===========================================================================
  assign request   = i_start || i_continue;
  assign refuse    = i_locked || (i_start && (i_seed == '0)) || (i_count == '0) ||
                     (i_continue && !cont_r);
  assign start_seg = request && !refuse;

  assign o_begin      = start_seg;
  assign o_gen_load   = start_seg;
  assign o_gen_value  = i_start ? i_seed : saved_r;
  assign o_misr_clear = start_seg && i_start;
  assign o_clear_logs = start_seg && i_start;

  // ===========================================================================
  // Segment
  // ===========================================================================
  // A stop or the lock counts until the cycle before the segment end, which
  // is the last one that can still change the status.
  assign live     = running_r && !tail_r[TAIL_W-1];
  assign lock_hit = live && i_locked;
  assign finish   = tail_r[TAIL_W-2];
  assign aborted  = abort_r || i_stop || i_locked;
  assign match    = (i_misr == i_expect);

  // A shift reaches the core only when the lock did not gate it at the pin
  assign made = running_r && unload_r && i_shift && !i_lock;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      tail_r      <= '0;
      left_r      <= '0;
      unload_r    <= 1'b0;
      compare_r   <= 1'b0;
      stop_r      <= 1'b0;
      abort_r     <= 1'b0;
      lock_seen_r <= 1'b0;
      enter_r     <= '0;
    end else begin
      tail_r  <= {tail_r[TAIL_W-2:0], i_seq_end};
      enter_r <= {enter_r[0], made};
      if (start_seg) begin
        running_r   <= 1'b1;
        left_r      <= i_count;
        unload_r    <= 1'b0;
        compare_r   <= i_compare;
        stop_r      <= 1'b0;
        abort_r     <= 1'b0;
        lock_seen_r <= 1'b0;
      end else if (tail_r[TAIL_W-1]) begin
        running_r <= 1'b0;
        stop_r    <= 1'b0;
      end else if (running_r) begin
        if (i_load_end) begin
          unload_r <= 1'b1;
          if (left_r != '0) begin
            left_r <= left_r - 1'b1;
          end
        end
        if (i_stop) begin
          stop_r  <= 1'b1;
          abort_r <= 1'b1;
        end
        if (lock_hit) begin
          abort_r     <= 1'b1;
          lock_seen_r <= 1'b1;
        end
      end
    end
  end

  // The state at the start of load P, read only by a continue, which CONT
  // allows only after a completed segment has written it
  always_ff @(posedge i_clk) begin
    if (running_r && i_load_end && (left_r == LB_COUNT_W'(1))) begin
      saved_r <= i_gen_state;
    end
  end

  assign o_last        = (left_r == '0);
  assign o_stop        = stop_r;
  assign o_running     = running_r;
  assign o_seg_end     = tail_r[TAIL_W-1];
  assign o_misr_enable = enter_r[1];
  assign o_abort_err   = lock_hit && !lock_seen_r;
  assign o_fail        = finish && !aborted && compare_r && !match;

  // ===========================================================================
  // Pattern total
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      total_r <= '0;
    end else if (start_seg && i_start) begin
      total_r <= '0;
    end else if (made && i_load_end) begin
      total_r <= total_r + 1'b1;
    end
  end

  assign o_total = total_r;

  // ===========================================================================
  // Status
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r    <= 1'b0;
      aborted_r <= 1'b0;
      pass_r    <= 1'b0;
      fail_r    <= 1'b0;
      refused_r <= 1'b0;
      busy_r    <= 1'b0;
      cont_r    <= 1'b0;
    end else begin
      if (i_clear_logs || o_clear_logs) begin
        refused_r <= 1'b0;
        busy_r    <= 1'b0;
      end
      if (i_clear_logs || start_seg) begin
        done_r    <= 1'b0;
        aborted_r <= 1'b0;
        pass_r    <= 1'b0;
        fail_r    <= 1'b0;
      end
      if (request && refuse) begin
        refused_r <= 1'b1;
        cont_r    <= 1'b0;
      end
      if (i_busy_err) begin
        busy_r <= 1'b1;
      end
      if (finish) begin
        done_r    <= !aborted;
        aborted_r <= aborted;
        pass_r    <= !aborted && compare_r && match;
        fail_r    <= !aborted && compare_r && !match;
        cont_r    <= !aborted;
      end
    end
  end

  always_comb begin
    o_status                    = '0;
    o_status[LB_ST_DONE_BIT]    = done_r;
    o_status[LB_ST_ABORTED_BIT] = aborted_r;
    o_status[LB_ST_PASS_BIT]    = pass_r;
    o_status[LB_ST_FAIL_BIT]    = fail_r;
    o_status[LB_ST_REFUSED_BIT] = refused_r;
    o_status[LB_ST_BUSY_BIT]    = busy_r;
    o_status[LB_ST_CONT_BIT]    = cont_r;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_request_running : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    request |-> !running_r);
  a_one_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_start && i_continue));
  a_load_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_gen_load |-> (o_gen_value != '0));
  a_misr_only_unload : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_misr_enable |-> $past(made, 2));
  a_misr_in_segment : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_misr_enable |-> running_r);
  a_no_made_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lock |-> !made);
  a_load_end_shifts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (running_r && i_load_end) |-> i_shift);
  a_seq_end_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_seq_end |-> (running_r && (tail_r == '0)));
  a_tail_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(tail_r));
  a_stop_running : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop |-> running_r);
  a_last_load_counted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (finish && !aborted) |-> (left_r == '0));
`endif

endmodule
