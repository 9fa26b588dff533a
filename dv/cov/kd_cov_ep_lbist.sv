// =============================================================================
// kd_cov_ep_lbist.sv : endpoint logic BIST segment cover points
// =============================================================================

module kd_cov_ep_lbist
  import kd_pkg::*;
  import kd_ep_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_begin,
  input  logic                    i_start,
  input  logic                    i_continue,
  input  logic [CHAIN_CNT_W-1:0]  i_chains,
  input  logic [SCAN_LEN_W-1:0]   i_length,
  input  logic [LB_COUNT_W-1:0]   i_count,
  input  logic [GEN_W-1:0]        i_seed,
  input  logic                    i_locked,
  input  logic [LB_ST_W-1:0]      i_status,
  input  logic                    i_compare,
  input  logic                    i_seg_end,
  input  logic                    i_stop,
  input  logic                    i_lock_abort,
  input  logic                    i_parse_busy,
  input  pkt_type_e               i_busy_type,
  input  logic                    i_cfg_busy,
  input  logic                    i_hold,
  input  logic                    i_held
);

  logic request;
  logic done;

  assign request = i_start || i_continue;
  assign done    = i_seg_end && i_status[LB_ST_DONE_BIT];

  // Segment shape at an accepted start
  covergroup cg_lb_start;
    cp_chains: coverpoint i_chains {
      bins e1  = {1};
      bins e64 = {64};
    }
    cp_length: coverpoint i_length {
      bins l1     = {1};
      bins l65535 = {65535};
    }
    cp_count: coverpoint i_count {
      bins p1     = {1};
      bins p65535 = {65535};
    }
  endgroup

  cg_lb_start cg_lb_start_inst = new();

  always @(posedge i_clk) begin
    if (i_rst_n && i_begin && i_start) begin
      cg_lb_start_inst.sample();
    end
  end

  // Segments and their ends
  c_start: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_begin && i_start);
  c_continue: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_begin && i_continue);
  c_end_compare: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && i_compare);
  c_end_no_compare: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    done && !i_compare);
  c_stop: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_stop);
  c_lock_abort: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lock_abort);

  // Refusals, each with no other cause present
  c_refuse_locked: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    request && i_locked);
  c_refuse_seed_zero: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !i_locked && (i_seed == '0) && (i_count != '0));
  c_refuse_count_zero: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    request && !i_locked && (i_count == '0) && !(i_start && (i_seed == '0)) &&
    !(i_continue && !i_status[LB_ST_CONT_BIT]));
  c_refuse_no_continue: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_continue && !i_locked && (i_count != '0) && !i_status[LB_ST_CONT_BIT]);

  // Packets met by a running segment
  c_busy_shift: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_parse_busy && (i_busy_type == PKT_SHIFT));
  c_busy_capture: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_parse_busy && (i_busy_type == PKT_CAPTURE));
  c_busy_config: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cfg_busy);
  c_held_read_replaced: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold && i_held);

endmodule

bind kd_scan_ep kd_cov_ep_lbist u_cov_ep_lbist (
  .i_clk        (i_clk),
  .i_rst_n      (rst_n),
  .i_begin      (lb_begin),
  .i_start      (lb_start),
  .i_continue   (lb_continue),
  .i_chains     (chains),
  .i_length     (length),
  .i_count      (lb_count),
  .i_seed       (lb_seed),
  .i_locked     (locked_r),
  .i_status     (lb_status),
  .i_compare    (u_lbist.compare_r),
  .i_seg_end    (seg_end),
  .i_stop       (lb_stop),
  .i_lock_abort (lb_abort_err),
  .i_parse_busy (parse_busy_err),
  .i_busy_type  (u_parse.hdr_type_r),
  .i_cfg_busy   (cfg_busy_err),
  .i_hold       (hold_req),
  .i_held       (u_log.held_r)
);
