// =============================================================================
// kd_scan_ep_log.sv : endpoint logs, pattern counter and READ snapshot
// =============================================================================

module kd_scan_ep_log
  import kd_pkg::*;
  import kd_ep_pkg::*;
#(
  parameter int unsigned FAIL_COUNT_W = DATA_W
)
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // Completed SHIFT
  input  logic                    i_commit,
  input  logic                    i_commit_pattern,
  input  logic [MAX_CHAINS-1:0]   i_chain_fail,
  input  logic [DATA_W-1:0]       i_fail_count,
  input  logic                    i_first_valid,
  input  logic [SCAN_LEN_W-1:0]   i_first_slice,
  input  logic [CHAIN_IDX_W-1:0]  i_first_chain,

  // Events
  input  logic                    i_clear_logs,
  input  logic                    i_clear_count,
  input  logic                    i_fmt_err,
  input  logic                    i_abort_err,
  input  ep_mode_e                i_mode,

  // Logic BIST
  input  logic                    i_lb_fail,
  input  logic [LB_ST_W-1:0]      i_lb_status,
  input  logic [LB_TOTAL_W-1:0]   i_lb_total,
  input  logic [MISR_W-1:0]       i_lb_misr,
  input  logic                    i_seg_end,

  // READ snapshot, or a READ held until the segment end
  input  logic                    i_read_req,
  input  logic                    i_hold_req,
  input  logic [DATA_W-1:0]       i_read_tag,
  output logic                    o_snap_valid,
  output resp_words_t             o_snap,
  input  logic                    i_snap_take
);

  logic [MAX_CHAINS-1:0]   chain_fail_r;
  logic [DATA_W-1:0]       patterns_r;
  logic                    first_valid_r;
  logic [DATA_W-1:0]       first_pat_r;
  logic [SCAN_LEN_W-1:0]   first_slice_r;
  logic [CHAIN_IDX_W-1:0]  first_chain_r;
  logic [FAIL_COUNT_W-1:0] fail_count_r;
  logic                    fmt_err_r;
  logic                    abort_err_r;
  logic                    lb_fail_r;
  logic                    held_r;
  logic [DATA_W-1:0]       held_tag_r;
  logic                    replace;
  logic                    snap_req;
  logic [DATA_W-1:0]       snap_tag;
  logic [MERGE_W-1:0]      merge_r;
  logic [MERGE_W-1:0]      merge_nxt;
  logic                    snap_valid_r;
  resp_words_t             snap_r;
  resp_words_t             snap_nxt;
  logic                    merging;
  logic [DATA_W:0]         count_sum;
  logic                    count_sat;
  logic [DATA_W-1:0]       status_word;
  logic [DATA_W-1:0]       loc_word;

  // ===========================================================================
  // Logs
  // ===========================================================================
  assign count_sum = (DATA_W + 1)'(fail_count_r) + (DATA_W + 1)'(i_fail_count);
  assign count_sat = (count_sum >> FAIL_COUNT_W) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_fail_r  <= '0;
      patterns_r    <= '0;
      first_valid_r <= 1'b0;
      first_pat_r   <= '0;
      first_slice_r <= '0;
      first_chain_r <= '0;
      fail_count_r  <= '0;
      fmt_err_r     <= 1'b0;
      abort_err_r   <= 1'b0;
      lb_fail_r     <= 1'b0;
    end else begin
      if (i_commit) begin
        chain_fail_r <= chain_fail_r | i_chain_fail;
        fail_count_r <= count_sat ? '1 : count_sum[FAIL_COUNT_W-1:0];
        if (i_first_valid && !first_valid_r) begin
          first_valid_r <= 1'b1;
          first_pat_r   <= patterns_r;
          first_slice_r <= i_first_slice;
          first_chain_r <= i_first_chain;
        end
        if (i_commit_pattern) begin
          patterns_r <= patterns_r + 1'b1;
        end
      end
      if (i_clear_logs) begin
        chain_fail_r  <= '0;
        first_valid_r <= 1'b0;
        first_pat_r   <= '0;
        first_slice_r <= '0;
        first_chain_r <= '0;
        fail_count_r  <= '0;
        fmt_err_r     <= 1'b0;
        abort_err_r   <= 1'b0;
        lb_fail_r     <= 1'b0;
      end
      if (i_clear_count) begin
        patterns_r <= '0;
      end
      // An error in the same cycle as a clear survives it
      if (i_fmt_err) begin
        fmt_err_r <= 1'b1;
      end
      if (i_abort_err) begin
        abort_err_r <= 1'b1;
      end
      if (i_lb_fail) begin
        lb_fail_r <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Held READ
  // ===========================================================================
  // A READ taken in the segment end cycle replaces a held one and is
  // answered in that same cycle.
  assign replace  = i_hold_req && held_r;
  assign snap_req = i_read_req || (i_seg_end && (held_r || i_hold_req));
  assign snap_tag = (i_seg_end && !i_hold_req) ? held_tag_r : i_read_tag;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else if (i_seg_end) begin
      held_r <= 1'b0;
    end else if (i_hold_req) begin
      held_r <= 1'b1;
    end
  end

  // Qualified by held_r
  always_ff @(posedge i_clk) begin
    if (i_hold_req) begin
      held_tag_r <= i_read_tag;
    end
  end

  // ===========================================================================
  // Snapshot
  // ===========================================================================
  assign merging = snap_req && snap_valid_r && !i_snap_take;

  // A replaced held READ and a replaced waiting snapshot each count
  always_comb begin
    merge_nxt = merge_r;
    if (replace && (merge_nxt != '1)) begin
      merge_nxt = merge_nxt + 1'b1;
    end
    if (merging && (merge_nxt != '1)) begin
      merge_nxt = merge_nxt + 1'b1;
    end
  end

  always_comb begin
    status_word = '0;
    status_word[RESP_ST_FAIL_BIT]                     = (chain_fail_r != '0) || lb_fail_r;
    status_word[RESP_ST_FORMAT_BIT]                   = fmt_err_r;
    status_word[RESP_ST_ABORT_BIT]                    = abort_err_r;
    status_word[RESP_ST_COMP_BIT]                     = (i_mode == EP_MODE_COMP);
    status_word[RESP_ST_MERGE_LSB +: RESP_ST_MERGE_W] = merge_nxt;

    loc_word = '0;
    if (first_valid_r) begin
      loc_word[LOC_VALID_BIT]                    = 1'b1;
      loc_word[LOC_CHAIN_LSB +: CHAIN_IDX_W]     = first_chain_r;
      loc_word[LOC_SLICE_LSB +: SCAN_LEN_W]      = first_slice_r;
    end

    snap_nxt                   = '0;
    snap_nxt[RESP_TAG]         = snap_tag;
    snap_nxt[RESP_STATUS]      = status_word;
    snap_nxt[RESP_PATTERNS]    = patterns_r;
    snap_nxt[RESP_FIRST_PAT]   = first_valid_r ? first_pat_r : '0;
    snap_nxt[RESP_FIRST_LOC]   = loc_word;
    snap_nxt[RESP_FAIL_COUNT]  = DATA_W'(fail_count_r);
    snap_nxt[RESP_CHAIN_LO]    = chain_fail_r[DATA_W-1:0];
    snap_nxt[RESP_CHAIN_HI]    = chain_fail_r[MAX_CHAINS-1:DATA_W];
    snap_nxt[RESP_LB_STATUS]   = DATA_W'(i_lb_status);
    snap_nxt[RESP_LB_PATTERNS] = i_lb_total;
    snap_nxt[RESP_LB_MISR]     = i_lb_misr;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_r      <= '0;
      snap_valid_r <= 1'b0;
      snap_r       <= '0;
    end else begin
      if (snap_req || replace) begin
        merge_r <= merge_nxt;
      end
      if (snap_req) begin
        snap_valid_r <= 1'b1;
        snap_r       <= snap_nxt;
      end else if (i_snap_take) begin
        snap_valid_r <= 1'b0;
      end
      if (i_clear_logs) begin
        merge_r <= '0;
      end
    end
  end

  assign o_snap_valid = snap_valid_r;
  assign o_snap       = snap_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  if ((FAIL_COUNT_W < 1) || (FAIL_COUNT_W > DATA_W)) begin : g_count_w_check
    $error("kd_scan_ep_log: FAIL_COUNT_W must be 1 to DATA_W");
  end

`ifndef SYNTHESIS
  a_take_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_snap_take |-> snap_valid_r);
  a_no_read_and_commit : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(snap_req && (i_commit || i_clear_logs)));
  a_read_or_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_read_req && (i_hold_req || i_seg_end)));
`endif

endmodule
