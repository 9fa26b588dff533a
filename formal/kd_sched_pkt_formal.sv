// =============================================================================
// kd_sched_pkt_formal.sv : packet builder start offer harness
// =============================================================================

module kd_sched_pkt_formal
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_lock,
  input  sched_job_t [JOBS-1:0]             i_table,
  input  logic [SCH_BATCH_W-1:0]            i_batch_num,
  input  logic [JOBS-1:0][SCH_BATCH_W-1:0]  i_job_batch,
  input  logic [JOBS-1:0]                   i_lb_live,
  input  logic [JOBS-1:0]                   i_held,
  input  logic                              i_release,
  input  logic [JOBS-1:0]                   i_stop_wait,
  input  logic                              i_halt_now,
  input  logic                              i_issue,
  input  logic [SCHED_JOB_W-1:0]            i_issue_job,
  input  logic                              i_net_req_ready,
  input  logic                              i_net_ready,
  input  logic                              i_ans_valid,
  input  logic [EP_ID_W-1:0]                i_ans_ep,
  input  logic [FLIT_W-1:0]                 i_ans_tag,
  input  logic [LB_ST_W-1:0]                i_ans_lb_status
);

  logic                     start_offered;
  logic                     take;
  logic                     idle;
  logic                     stop_pick;
  logic [SCHED_JOB_W-1:0]   stop_pick_job;
  logic                     stop_taken;
  logic [SCHED_JOB_W-1:0]   stop_taken_job;
  logic                     net_req_valid;
  pkt_req_t                 net_req;
  logic                     net_valid;
  logic [FLIT_W-1:0]        net_data;
  logic                     net_last;
  logic                     ans_done;
  logic [SCHED_JOB_W-1:0]   ans_done_job;
  sched_lb_flags_t          ans_done_flags;

  kd_bist_sched_pkt #(
    .JOBS (JOBS)
  ) u_dut (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_lock           (i_lock),
    .i_table          (i_table),
    .i_batch_num      (i_batch_num),
    .i_job_batch      (i_job_batch),
    .i_lb_live        (i_lb_live),
    .i_held           (i_held),
    .i_release        (i_release),
    .i_stop_wait      (i_stop_wait),
    .i_halt_now       (i_halt_now),
    .i_issue          (i_issue),
    .i_issue_job      (i_issue_job),
    .i_issue_entry    (i_table[i_issue_job]),
    .o_start_offered  (start_offered),
    .o_take           (take),
    .o_idle           (idle),
    .o_stop_pick      (stop_pick),
    .o_stop_pick_job  (stop_pick_job),
    .o_stop_taken     (stop_taken),
    .o_stop_taken_job (stop_taken_job),
    .o_net_req_valid  (net_req_valid),
    .i_net_req_ready  (i_net_req_ready),
    .o_net_req        (net_req),
    .o_net_valid      (net_valid),
    .i_net_ready      (i_net_ready),
    .o_net_data       (net_data),
    .o_net_last       (net_last),
    .i_ans_valid      (i_ans_valid),
    .i_ans_ep         (i_ans_ep),
    .i_ans_tag        (i_ans_tag),
    .i_ans_lb_status  (i_ans_lb_status),
    .o_ans_done       (ans_done),
    .o_ans_done_job   (ans_done_job),
    .o_ans_done_flags (ans_done_flags)
  );

  logic init_r = 1'b1;
  logic issue_r;
  logic kept_r;

  always_ff @(posedge i_clk) begin
    init_r  <= 1'b0;
    issue_r <= i_rst_n && i_issue;
    kept_r  <= i_rst_n && start_offered && !take && !i_lock;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // The guarantees that the budget proof assumes of the packet builder
  always_comb begin
    if (!init_r) begin
      if (take) begin
        assert (start_offered && !i_lock);
      end
      if (start_offered) begin
        assert (issue_r || kept_r);
      end
    end
  end
`endif

endmodule
