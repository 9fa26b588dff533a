// =============================================================================
// kd_rsp_sink.sv : response ring sink, summaries and NET registers
// =============================================================================

module kd_rsp_sink
  import kd_pkg::*;
  import kd_net_pkg::*;
(
  input  logic                                i_clk,
  input  logic                                i_rst_n,

  // NET register block
  input  logic                                i_reg_valid,
  input  reg_req_t                            i_reg_req,
  output logic                                o_reg_rsp_valid,
  output reg_rsp_t                            o_reg_rsp,
  output logic [NUM_GROUPS-1:0][NUM_EPS-1:0]  o_group,

  // Response ring
  input  logic                                i_ring_valid,
  output logic                                o_ring_ready,
  input  flit_t                               i_ring_flit,

  // Sync support
  input  logic [SYNC_TAG_W-1:0]               i_sync_tag,
  input  logic                                i_sync_tag_load,
  output logic [NUM_EPS-1:0]                  o_ans_match,
  output logic [NUM_EPS-1:0]                  o_ans_fail,

  // BIST scheduler answers
  output logic                                o_sch_ans_valid,
  output logic [EP_ID_W-1:0]                  o_sch_ans_ep,
  output logic [FLIT_W-1:0]                   o_sch_ans_tag,
  output logic [FLIT_W-1:0]                   o_sch_ans_status,
  output logic [LB_ST_W-1:0]                  o_sch_ans_lb_status,

  output logic                                o_irq_overflow
);

  // ===========================================================================
  // Ring input register
  // ===========================================================================
  logic   ring_ready_r;
  logic   in_valid_r;
  flit_t  in_flit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_ready_r <= 1'b0;
      in_valid_r   <= 1'b0;
      in_flit_r    <= '0;
    end else begin
      ring_ready_r <= 1'b1;
      in_valid_r   <= i_ring_valid && ring_ready_r;
      in_flit_r    <= i_ring_flit;
    end
  end

  assign o_ring_ready = ring_ready_r;

  // ===========================================================================
  // Packet parse
  // ===========================================================================
  logic                   in_pkt_r;
  logic                   pk_bad_r;
  logic                   pk_fit_r;
  logic [PKT_LEN_W-1:0]   pk_len_r;
  logic [PKT_LEN_W-1:0]   pk_cnt_r;
  logic [EP_ID_W-1:0]     pk_ep_r;
  logic [DATA_W-1:0]      pk_tag_r;
  logic [DATA_W-1:0]      pk_status_r;
  logic [LB_ST_W-1:0]     pk_lb_status_r;

  logic [RSP_PTR_W-1:0]   wr_ptr_r;
  logic [RSP_PTR_W-1:0]   commit_ptr_r;
  logic [RSP_PTR_W-1:0]   rd_ptr_r;
  logic [RSP_PTR_W-1:0]   level;
  logic [RSP_PTR_W-1:0]   free_words;

  resp_hdr_t              hdr;
  logic                   is_hdr;
  logic                   is_word;
  logic                   flit_ends;
  logic                   hdr_bad;
  logic                   hdr_fit;
  logic                   word_over;
  logic                   pkt_ok;
  logic                   pkt_end;
  logic                   store;
  logic                   commit;
  logic                   rollback;
  logic                   drop;
  logic                   bad;
  logic                   answer;
  logic                   answer_fail;
  logic [DATA_W-1:0]      answer_status;
  logic [LB_ST_W-1:0]     answer_lb_status;

  assign hdr       = resp_hdr_t'(in_flit_r.data);
  assign is_hdr    = in_valid_r && !in_pkt_r;
  assign is_word   = in_valid_r && in_pkt_r;
  assign flit_ends = in_flit_r.last || in_flit_r.abort;
  assign level     = commit_ptr_r - rd_ptr_r;
  assign free_words = RSP_PTR_W'(RSP_FIFO_DEPTH) - level;

  // Whole packet must fit: header plus length words
  assign hdr_bad   = (hdr.ptype != PKT_RESP) || (hdr.length < PKT_LEN_W'(RSP_MIN_WORDS));
  assign hdr_fit   = (hdr.length < PKT_LEN_W'(free_words));
  assign word_over = (pk_cnt_r >= pk_len_r);

  // A packet ends well only with exactly length words and no abort
  assign pkt_end  = (is_hdr && flit_ends) || (is_word && flit_ends);
  assign pkt_ok   = is_word && flit_ends && !pk_bad_r && !word_over && !in_flit_r.abort
                 && ((pk_cnt_r + PKT_LEN_W'(1)) == pk_len_r);
  assign bad      = pkt_end && !pkt_ok;
  assign commit   = pkt_ok && pk_fit_r;
  assign drop     = pkt_ok && !pk_fit_r;
  assign rollback = bad;
  assign answer   = pkt_ok;

  // The last word of a short answer arrives in the cycle the packet ends
  assign answer_status    = (pk_cnt_r == PKT_LEN_W'(RESP_STATUS)) ? in_flit_r.data
                                                                   : pk_status_r;
  assign answer_lb_status = (pk_cnt_r == PKT_LEN_W'(RESP_LB_STATUS)) ? in_flit_r.data[LB_ST_W-1:0]
                                                                      : pk_lb_status_r;
  assign answer_fail      = answer_status[RESP_ST_FAIL_BIT];

  assign store = (is_hdr && !flit_ends && !hdr_bad && hdr_fit)
              || (is_word && in_pkt_r && pk_fit_r && !pk_bad_r && !word_over);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_pkt_r       <= 1'b0;
      pk_bad_r       <= 1'b0;
      pk_fit_r       <= 1'b0;
      pk_len_r       <= '0;
      pk_cnt_r       <= '0;
      pk_ep_r        <= '0;
      pk_tag_r       <= '0;
      pk_status_r    <= '0;
      pk_lb_status_r <= '0;
    end else if (is_hdr) begin
      in_pkt_r       <= !flit_ends;
      pk_bad_r       <= hdr_bad;
      pk_fit_r       <= hdr_fit && !hdr_bad;
      pk_len_r       <= hdr.length;
      pk_cnt_r       <= '0;
      pk_ep_r        <= hdr.ep_id;
      pk_status_r    <= '0;
      pk_lb_status_r <= '0;
    end else if (is_word) begin
      pk_cnt_r <= pk_cnt_r + PKT_LEN_W'(1);
      if (word_over) begin
        pk_bad_r <= 1'b1;
      end
      if (pk_cnt_r == PKT_LEN_W'(RESP_TAG)) begin
        pk_tag_r <= in_flit_r.data;
      end
      if (pk_cnt_r == PKT_LEN_W'(RESP_STATUS)) begin
        pk_status_r <= in_flit_r.data;
      end
      if (pk_cnt_r == PKT_LEN_W'(RESP_LB_STATUS)) begin
        pk_lb_status_r <= in_flit_r.data[LB_ST_W-1:0];
      end
      if (flit_ends) begin
        in_pkt_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Response FIFO
  // ===========================================================================
  logic                  pop;
  logic [DATA_W-1:0]     ram_rdata;
  logic [RSP_PTR_W-1:0]  wr_ptr_nxt;

  assign wr_ptr_nxt = wr_ptr_r + RSP_PTR_W'(store);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      commit_ptr_r <= '0;
      rd_ptr_r     <= '0;
    end else begin
      if (rollback) begin
        wr_ptr_r <= commit_ptr_r;
      end else begin
        wr_ptr_r <= wr_ptr_nxt;
      end
      if (commit) begin
        commit_ptr_r <= wr_ptr_nxt;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + RSP_PTR_W'(1);
      end
    end
  end

  kd_ram_1r1w #(
    .DEPTH (RSP_FIFO_DEPTH),
    .WIDTH (DATA_W)
  ) u_rsp_ram (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_wen   (store),
    .i_waddr (wr_ptr_r[RSP_FIFO_AW-1:0]),
    .i_wdata (in_flit_r.data),
    .i_ren   (pop),
    .i_raddr (rd_ptr_r[RSP_FIFO_AW-1:0]),
    .o_rdata (ram_rdata)
  );

  // ===========================================================================
  // Summaries and sync
  // ===========================================================================
  logic [NUM_EPS-1:0]    answered_r;
  logic [NUM_EPS-1:0]    fail_r;
  logic [NUM_EPS-1:0]    match_r;
  logic [NUM_EPS-1:0]    match_fail_r;
  logic [SYNC_TAG_W-1:0] tag_r;
  logic [NUM_EPS-1:0]    sum_clear;
  logic                  tag_hit;

  assign tag_hit = (pk_tag_r == DATA_W'(tag_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r   <= '0;
      fail_r       <= '0;
      match_r      <= '0;
      match_fail_r <= '0;
      tag_r        <= '0;
    end else begin
      answered_r <= answered_r & ~sum_clear;
      fail_r     <= fail_r & ~sum_clear;
      if (answer) begin
        answered_r[pk_ep_r] <= 1'b1;
        fail_r[pk_ep_r]     <= answer_fail;
      end
      if (i_sync_tag_load) begin
        tag_r        <= i_sync_tag;
        match_r      <= '0;
        match_fail_r <= '0;
      end else if (answer && tag_hit) begin
        match_r[pk_ep_r]      <= 1'b1;
        match_fail_r[pk_ep_r] <= answer_fail;
      end
    end
  end

  assign o_ans_match = match_r;
  assign o_ans_fail  = match_fail_r;

  // ===========================================================================
  // Scheduler answers
  // ===========================================================================
  logic                 sch_answer;
  logic                 sch_valid_r;
  logic [EP_ID_W-1:0]   sch_ep_r;
  logic [DATA_W-1:0]    sch_tag_r;
  logic [DATA_W-1:0]    sch_status_r;
  logic [LB_ST_W-1:0]   sch_lb_status_r;

  assign sch_answer = answer && pk_tag_r[SCHED_TAG_BIT];

  // Loaded at the edge that updates the summaries, stored or dropped alike
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sch_valid_r     <= 1'b0;
      sch_ep_r        <= '0;
      sch_tag_r       <= '0;
      sch_status_r    <= '0;
      sch_lb_status_r <= '0;
    end else begin
      sch_valid_r <= sch_answer;
      if (sch_answer) begin
        sch_ep_r        <= pk_ep_r;
        sch_tag_r       <= pk_tag_r;
        sch_status_r    <= answer_status;
        sch_lb_status_r <= answer_lb_status;
      end
    end
  end

  assign o_sch_ans_valid     = sch_valid_r;
  assign o_sch_ans_ep        = sch_ep_r;
  assign o_sch_ans_tag       = sch_tag_r;
  assign o_sch_ans_status    = sch_status_r;
  assign o_sch_ans_lb_status = sch_lb_status_r;

  // ===========================================================================
  // Counts
  // ===========================================================================
  logic [DATA_W-1:0] drop_count_r;
  logic [DATA_W-1:0] bad_count_r;
  logic              irq_r;
  logic              drop_count_write;
  logic              bad_count_write;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r <= '0;
      bad_count_r  <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_r <= drop;
      if (drop_count_write) begin
        drop_count_r <= '0;
      end else if (drop && (drop_count_r != '1)) begin
        drop_count_r <= drop_count_r + 1'b1;
      end
      if (bad_count_write) begin
        bad_count_r <= '0;
      end else if (bad && (bad_count_r != '1)) begin
        bad_count_r <= bad_count_r + 1'b1;
      end
    end
  end

  assign o_irq_overflow = irq_r;

  // ===========================================================================
  // NET registers
  // ===========================================================================
  logic [NUM_GROUPS-1:0][NUM_EPS-1:0] group_r;
  logic                    rsp_valid_r;
  reg_rsp_t                rsp_r;
  reg_rsp_t                rsp_nxt;
  logic                    data_pending_r;
  logic [REG_OFFSET_W-1:0] offset;
  logic                    is_group;
  logic [GROUP_IDX_W-1:0]  group_idx;
  logic                    wr;
  logic                    rd;

  assign offset    = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign wr        = i_reg_valid && i_reg_req.write;
  assign rd        = i_reg_valid && !i_reg_req.write;
  assign is_group  = (offset < (NET_GROUP0 + REG_OFFSET_W'(4 * NUM_GROUPS)))
                  && (offset[WORD_SHIFT-1:0] == '0);
  assign group_idx = offset[GROUP_IDX_W+WORD_SHIFT-1:WORD_SHIFT];
  assign pop       = rd && (offset == NET_RSP_DATA) && (level != '0);
  assign sum_clear = (wr && (offset == NET_SUM_CLEAR)) ? i_reg_req.wdata : '0;
  assign drop_count_write = wr && (offset == NET_DROP_COUNT);
  assign bad_count_write  = wr && (offset == NET_BAD_COUNT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else if (wr && is_group) begin
      group_r[group_idx] <= i_reg_req.wdata;
    end
  end

  assign o_group = group_r;

  always_comb begin
    rsp_nxt = '0;
    if (i_reg_req.write) begin
      rsp_nxt.error = !(is_group || (offset == NET_SUM_CLEAR)
                     || (offset == NET_DROP_COUNT) || (offset == NET_BAD_COUNT));
    end else if (is_group) begin
      rsp_nxt.rdata = group_r[group_idx];
    end else begin
      unique case (offset)
        NET_ANSWERED:   rsp_nxt.rdata = answered_r;
        NET_FAIL:       rsp_nxt.rdata = fail_r;
        NET_SUM_CLEAR:  rsp_nxt.rdata = '0;
        NET_RSP_LEVEL:  rsp_nxt.rdata = DATA_W'(level);
        NET_RSP_DATA:   rsp_nxt.error = (level == '0);
        NET_DROP_COUNT: rsp_nxt.rdata = drop_count_r;
        NET_BAD_COUNT:  rsp_nxt.rdata = bad_count_r;
        NET_SYNC_TAG:   rsp_nxt.rdata = DATA_W'(tag_r);
        NET_ANS_MATCH:  rsp_nxt.rdata = match_r;
        NET_ANS_FAIL:   rsp_nxt.rdata = match_fail_r;
        default:        rsp_nxt.error = 1'b1;
      endcase
    end
  end

  // A data read waits one more cycle for the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r    <= 1'b0;
      rsp_r          <= '0;
      data_pending_r <= 1'b0;
    end else begin
      data_pending_r <= pop;
      rsp_valid_r    <= (i_reg_valid && !pop) || data_pending_r;
      if (data_pending_r) begin
        rsp_r       <= '0;
        rsp_r.rdata <= ram_rdata;
      end else if (i_reg_valid) begin
        rsp_r <= rsp_nxt;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;

  // ===========================================================================
  // Unused inputs
  // ===========================================================================
  // Each target answers every master alike and writes whole words
  logic unused_bits;
  assign unused_bits = ^{i_reg_req.master, i_reg_req.wstrb, hdr.reserved};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ring_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(ring_ready_r) |-> o_ring_ready);
  a_no_overrun : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr_ptr_r - rd_ptr_r) <= RSP_PTR_W'(RSP_FIFO_DEPTH));
  a_store_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    store |-> ((wr_ptr_r - rd_ptr_r) < RSP_PTR_W'(RSP_FIFO_DEPTH)));
  a_commit_order : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (commit_ptr_r - rd_ptr_r) <= (wr_ptr_r - rd_ptr_r));
  a_pop_has_word : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pop |-> (level != '0));

  // Only whole packets become visible, and every dropped packet is counted
  a_commit_whole : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !commit |=> $stable(commit_ptr_r));
  a_rollback : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rollback |=> (wr_ptr_r == commit_ptr_r));
  a_drop_counted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (drop && !drop_count_write && (drop_count_r != '1)) |=>
      (drop_count_r == $past(drop_count_r) + DATA_W'(1)));

  // One tap pulse per scheduler-tagged answer, with its summary
  a_tap_per_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (answer && pk_tag_r[SCHED_TAG_BIT]) |=> o_sch_ans_valid);
  a_tap_only_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sch_ans_valid |-> $past(answer && pk_tag_r[SCHED_TAG_BIT]));
  a_tap_pulse : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sch_ans_valid |=> !o_sch_ans_valid);
  a_tap_marked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sch_ans_valid |-> o_sch_ans_tag[SCHED_TAG_BIT]);
  a_tap_answered : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sch_ans_valid |-> answered_r[o_sch_ans_ep]);
`endif

endmodule
