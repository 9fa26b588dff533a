// =============================================================================
// kd_bist_sched_pkt.sv : logic BIST packets and answer tracking
// =============================================================================

module kd_bist_sched_pkt
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_lock,

  // Jobs
  input  sched_job_t [JOBS-1:0]                 i_table,
  input  logic [SCH_BATCH_W-1:0]                i_batch_num,
  input  logic [JOBS-1:0][SCH_BATCH_W-1:0]      i_job_batch,
  input  logic [JOBS-1:0]                       i_lb_live,
  input  logic [JOBS-1:0]                       i_held,
  input  logic                                  i_release,
  input  logic [JOBS-1:0]                       i_stop_wait,
  input  logic                                  i_halt_now,

  // Admission
  input  logic                                  i_issue,
  input  logic [SCHED_JOB_W-1:0]                i_issue_job,
  input  sched_job_t                            i_issue_entry,
  output logic                                  o_start_offered,
  output logic                                  o_take,
  output logic                                  o_idle,

  // Stops
  output logic                                  o_stop_pick,
  output logic [SCHED_JOB_W-1:0]                o_stop_pick_job,
  output logic                                  o_stop_taken,
  output logic [SCHED_JOB_W-1:0]                o_stop_taken_job,

  // Root third source
  output logic                                  o_net_req_valid,
  input  logic                                  i_net_req_ready,
  output pkt_req_t                              o_net_req,
  output logic                                  o_net_valid,
  input  logic                                  i_net_ready,
  output logic [FLIT_W-1:0]                     o_net_data,
  output logic                                  o_net_last,

  // Sink tap
  input  logic                                  i_ans_valid,
  input  logic [EP_ID_W-1:0]                    i_ans_ep,
  input  logic [FLIT_W-1:0]                     i_ans_tag,
  input  logic [LB_ST_W-1:0]                    i_ans_lb_status,

  // Job ends
  output logic                                  o_ans_done,
  output logic [SCHED_JOB_W-1:0]                o_ans_done_job,
  output sched_lb_flags_t                       o_ans_done_flags
);

  localparam int unsigned WORD_W = 2;

  // The builder takes the mask and the LBIST flags of an issued entry
  logic unused_entry;
  assign unused_entry = ^{i_issue_entry.kind, i_issue_entry.target, i_issue_entry.barrier,
                          i_issue_entry.stop_on_fail, i_issue_entry.weight,
                          i_issue_entry.timeout};

  // Only the job and batch fields of a tag are checked
  logic unused_tag;
  assign unused_tag = ^{i_ans_tag[FLIT_W-1:SCH_TAG_BATCH_LSB+SCH_BATCH_W],
                        i_ans_tag[SCH_TAG_BATCH_LSB-1:SCH_TAG_JOB_LSB+SCHED_JOB_W]};

  // ===========================================================================
  // Packet builder
  // ===========================================================================
  sched_pb_state_e          state_r;
  logic                     stop_r;
  logic                     locked_r;
  logic [SCHED_JOB_W-1:0]   job_r;
  logic [NUM_EPS-1:0]       mask_r;
  logic [FLIT_W-1:0]        control_r;
  logic [WORD_W-1:0]        word_r;

  logic                     stop_any;
  logic [SCHED_JOB_W-1:0]   stop_job;
  logic                     req_taken;
  logic                     word_taken;
  logic                     word_last;

  always_comb begin
    stop_job = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (i_stop_wait[j]) begin
        stop_job = SCHED_JOB_W'(j);
      end
    end
  end

  assign stop_any   = (i_stop_wait != '0);
  assign req_taken  = o_net_req_valid && i_net_req_ready;
  assign word_taken = o_net_valid && i_net_ready;
  assign word_last  = (state_r == PB_READ_DATA)
                      || (32'(word_r) == (stop_r ? SCH_STOP_LEN : SCH_START_LEN) - 1);

  // Start pairs: CTRL clear logs, then LB_CTRL start or continue with compare
  logic [FLIT_W-1:0] start_control;

  always_comb begin
    start_control = '0;
    start_control[LB_CTRL_START_BIT]    = !i_issue_entry.lb_continue;
    start_control[LB_CTRL_CONTINUE_BIT] = i_issue_entry.lb_continue;
    start_control[LB_CTRL_COMPARE_BIT]  = i_issue_entry.lb_compare;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= PB_IDLE;
      stop_r   <= 1'b0;
      locked_r <= 1'b0;
      job_r    <= '0;
      word_r   <= '0;
    end else begin
      unique case (state_r)
        PB_IDLE: begin
          locked_r <= 1'b0;
          word_r   <= '0;
          if (i_issue) begin
            state_r <= PB_CFG_REQ;
            stop_r  <= 1'b0;
            job_r   <= i_issue_job;
          end else if (stop_any && !i_lock) begin
            state_r <= PB_CFG_REQ;
            stop_r  <= 1'b1;
            job_r   <= stop_job;
          end
        end
        PB_CFG_REQ: begin
          if (i_lock || (!req_taken && !stop_r && i_halt_now)) begin
            state_r <= PB_IDLE;
          end else if (req_taken) begin
            state_r <= PB_CFG_DATA;
          end
        end
        PB_CFG_DATA: begin
          if (i_lock) begin
            locked_r <= 1'b1;
          end
          if (word_taken) begin
            word_r <= word_r + WORD_W'(1);
            if (word_last) begin
              state_r <= (i_lock || locked_r) ? PB_IDLE : PB_READ_REQ;
            end
          end
        end
        PB_READ_REQ: begin
          if (i_lock) begin
            state_r <= PB_IDLE;
          end else if (req_taken) begin
            state_r <= PB_READ_DATA;
          end
        end
        PB_READ_DATA: begin
          if (word_taken) begin
            state_r <= PB_IDLE;
          end
        end
        default: state_r <= PB_IDLE;
      endcase
    end
  end

  // Packet contents, read only outside PB_IDLE
  always_ff @(posedge i_clk) begin
    if (state_r == PB_IDLE) begin
      if (i_issue) begin
        mask_r    <= i_issue_entry.mask;
        control_r <= start_control;
      end else begin
        mask_r    <= i_table[stop_job].mask;
        control_r <= FLIT_W'(1) << LB_CTRL_STOP_BIT;
      end
    end
  end

  // ===========================================================================
  // Packet outputs
  // ===========================================================================
  logic [FLIT_W-1:0] tag;

  always_comb begin
    tag                                       = '0;
    tag[SCHED_TAG_BIT]                        = 1'b1;
    tag[SCH_TAG_BATCH_LSB+:SCH_BATCH_W]       = i_batch_num;
    tag[SCH_TAG_STOP_BIT]                     = stop_r;
    tag[SCH_TAG_JOB_LSB+:SCHED_JOB_W]         = job_r;

    o_net_req                = '0;
    o_net_req.spec.dest_mode = DEST_MASK;
    o_net_req.mask           = mask_r;
    if (state_r == PB_READ_REQ) begin
      o_net_req.spec.ptype_sel = PSEL_READ;
      o_net_req.length         = PKT_LEN_W'(SCH_READ_LEN);
    end else begin
      o_net_req.spec.ptype_sel = PSEL_CONFIG;
      o_net_req.length         = PKT_LEN_W'(stop_r ? SCH_STOP_LEN : SCH_START_LEN);
    end

    o_net_data = '0;
    if (state_r == PB_READ_DATA) begin
      o_net_data = tag;
    end else if (stop_r) begin
      o_net_data = (word_r[0] == 1'b0) ? FLIT_W'(EP_REG_LB_CTRL) : control_r;
    end else begin
      unique case (word_r)
        2'd0:    o_net_data = FLIT_W'(EP_REG_CTRL);
        2'd1:    o_net_data = FLIT_W'(1) << EP_CTRL_CLEAR_LOGS_BIT;
        2'd2:    o_net_data = FLIT_W'(EP_REG_LB_CTRL);
        default: o_net_data = control_r;
      endcase
    end
  end

  assign o_net_req_valid  = ((state_r == PB_CFG_REQ) || (state_r == PB_READ_REQ)) && !i_lock;
  assign o_net_valid      = (state_r == PB_CFG_DATA) || (state_r == PB_READ_DATA);
  assign o_net_last       = o_net_valid && word_last;
  assign o_start_offered  = (state_r == PB_CFG_REQ) && !stop_r;
  assign o_take           = o_start_offered && req_taken;
  assign o_idle           = (state_r == PB_IDLE);
  assign o_stop_pick      = (state_r == PB_IDLE) && !i_issue && stop_any && !i_lock;
  assign o_stop_pick_job  = stop_job;
  assign o_stop_taken     = (state_r == PB_CFG_REQ) && stop_r && req_taken;
  assign o_stop_taken_job = job_r;

  // ===========================================================================
  // Answer tracking
  // ===========================================================================
  logic                       ans_valid_r;
  logic [EP_ID_W-1:0]         ans_ep_r;
  logic [SCHED_JOB_W-1:0]     ans_job_r;
  logic [SCH_BATCH_W-1:0]     ans_batch_r;
  logic [LB_ST_W-1:0]         ans_status_r;
  logic [NUM_EPS-1:0]         pending_r;
  sched_lb_flags_t [JOBS-1:0] flags_r;

  logic                       job_ok;
  logic                       counted;
  logic [NUM_EPS-1:0]         ep_bit;
  logic [NUM_EPS-1:0]         rest;
  logic [NUM_EPS-1:0]         answered_mask;
  logic                       answered_compare;
  sched_lb_flags_t            outcome;
  logic [NUM_EPS-1:0]         release_mask;
  logic [JOBS-1:0]            take_of_job;
  logic [JOBS-1:0]            count_of_job;

  assign job_ok   = (32'(ans_job_r) < JOBS);
  assign answered_mask    = i_table[ans_job_r].mask;
  assign answered_compare = i_table[ans_job_r].lb_compare;
  assign ep_bit   = NUM_EPS'(1) << ans_ep_r;
  assign counted  = ans_valid_r && job_ok && i_lb_live[ans_job_r]
                    && (i_job_batch[ans_job_r] == ans_batch_r)
                    && ((answered_mask & pending_r & ep_bit) != '0);
  assign rest     = pending_r & answered_mask & ~ep_bit;

  // Endpoint outcome, first matching rule
  always_comb begin
    outcome = '0;
    if (ans_status_r[LB_ST_REFUSED_BIT] || ans_status_r[LB_ST_BUSY_BIT]) begin
      outcome.error = 1'b1;
    end else if (ans_status_r[LB_ST_ABORTED_BIT]) begin
      outcome.aborted = 1'b1;
    end else if (ans_status_r[LB_ST_DONE_BIT]) begin
      outcome.failed = answered_compare && !ans_status_r[LB_ST_PASS_BIT];
    end else begin
      outcome.error = 1'b1;
    end
  end

  // Per-job start take and counted answer
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      take_of_job[j]  = o_take && (32'(job_r) == j);
      count_of_job[j] = counted && (32'(ans_job_r) == j);
    end
  end

  always_comb begin
    release_mask = '0;
    for (int j = 0; j < JOBS; j++) begin
      // A March job's mask selects memories, not endpoints
      if (i_release && i_held[j] && i_lb_live[j]) begin
        release_mask = release_mask | i_table[j].mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ans_valid_r <= 1'b0;
      pending_r   <= '0;
      flags_r     <= '0;
    end else begin
      ans_valid_r <= i_ans_valid;
      if (i_lock) begin
        pending_r <= '0;
      end else begin
        pending_r <= (pending_r & ~(counted ? ep_bit : '0) & ~release_mask)
                     | (o_take ? mask_r : '0);
      end
      for (int j = 0; j < JOBS; j++) begin
        if (take_of_job[j]) begin
          flags_r[j] <= '0;
        end else if (count_of_job[j]) begin
          flags_r[j] <= flags_r[j] | outcome;
        end
      end
    end
  end

  // Answer fields are read only under ans_valid_r
  always_ff @(posedge i_clk) begin
    if (i_ans_valid) begin
      ans_ep_r     <= i_ans_ep;
      ans_job_r    <= i_ans_tag[SCH_TAG_JOB_LSB+:SCHED_JOB_W];
      ans_batch_r  <= i_ans_tag[SCH_TAG_BATCH_LSB+:SCH_BATCH_W];
      ans_status_r <= i_ans_lb_status;
    end
  end

  assign o_ans_done       = counted && (rest == '0) && !i_lock;
  assign o_ans_done_job   = ans_job_r;
  assign o_ans_done_flags = job_ok ? (flags_r[ans_job_r] | outcome) : outcome;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [NUM_EPS-1:0] live_mask;

  always_comb begin
    live_mask = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (i_lb_live[j]) begin
        live_mask = live_mask | i_table[j].mask;
      end
    end
  end

  a_pending_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (pending_r & ~live_mask) == '0);
  a_take_disjoint : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take |-> ((mask_r & pending_r) == '0));
  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_net_req_valid && !i_net_req_ready && !i_lock && !i_halt_now)
      |=> (o_net_req_valid || i_lock) && $stable(o_net_req));
  a_word_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_net_valid && !i_net_ready) |=> o_net_valid && $stable(o_net_data) && $stable(o_net_last));
  a_data_after_req : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_net_valid |-> (state_r == PB_CFG_DATA) || (state_r == PB_READ_DATA));
  a_start_of_issue : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && (state_r == PB_IDLE)) |=> (mask_r == i_table[job_r].mask));

  // One answer per endpoint per job: answered_r[j] holds the endpoints
  // counted for job j since its start, and the job ends at the answer that
  // completes its mask
  logic [JOBS-1:0][NUM_EPS-1:0] answered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      answered_r <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        answered_r[j] <= take_of_job[j] ? '0 : (answered_r[j] | (count_of_job[j] ? ep_bit : '0));
      end
    end
  end

  a_one_answer_per_endpoint : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    counted |-> ((answered_r[ans_job_r] & ep_bit) == '0));
  a_end_at_last_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ans_done |-> ((answered_r[ans_job_r] | ep_bit) == answered_mask));
`endif

endmodule
