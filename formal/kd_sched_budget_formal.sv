// =============================================================================
// kd_sched_budget_formal.sv : scheduler fit and load harness
// =============================================================================

module kd_sched_budget_formal
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_lock,
  input  logic                          i_reg_valid,
  input  reg_req_t                      i_reg_req,
  input  logic [NUM_MBIST-1:0]          i_mb_start_ready,
  input  logic [NUM_MBIST-1:0]          i_mb_end,
  input  eng_end_e [NUM_MBIST-1:0]      i_mb_end_result,
  input  logic                          i_ict_start_ready,
  input  logic                          i_ict_end,
  input  eng_end_e                      i_ict_end_result,
  input  logic                          i_fuse_busy,
  input  logic                          i_net_req_ready,
  input  logic                          i_net_ready,
  input  logic                          i_ans_valid,
  input  logic [EP_ID_W-1:0]            i_ans_ep,
  input  logic [FLIT_W-1:0]             i_ans_tag,
  input  logic [FLIT_W-1:0]             i_ans_status,
  input  logic [LB_ST_W-1:0]            i_ans_lb_status
);

  logic                           reg_rsp_valid;
  reg_rsp_t                       reg_rsp;
  logic [NUM_MBIST-1:0]           mb_start_valid;
  logic [COLLARS_PER_MBIST-1:0]   mb_mem_sel;
  logic [NUM_MBIST-1:0]           mb_abort;
  logic [NUM_MBIST-1:0]           mb_own;
  logic                           ict_start_valid;
  logic                           ict_abort;
  logic                           ict_own;
  logic                           fuse_prog_block;
  logic                           net_run;
  logic                           net_req_valid;
  pkt_req_t                       net_req;
  logic                           net_valid;
  logic [FLIT_W-1:0]              net_data;
  logic                           net_last;
  logic                           irq_done;
  logic                           irq_error;

  kd_bist_sched #(
    .JOBS (JOBS)
  ) u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_reg_valid       (i_reg_valid),
    .i_reg_req         (i_reg_req),
    .o_reg_rsp_valid   (reg_rsp_valid),
    .o_reg_rsp         (reg_rsp),
    .o_mb_start_valid  (mb_start_valid),
    .i_mb_start_ready  (i_mb_start_ready),
    .o_mb_mem_sel      (mb_mem_sel),
    .o_mb_abort        (mb_abort),
    .i_mb_end          (i_mb_end),
    .i_mb_end_result   (i_mb_end_result),
    .o_mb_own          (mb_own),
    .o_ict_start_valid (ict_start_valid),
    .i_ict_start_ready (i_ict_start_ready),
    .o_ict_abort       (ict_abort),
    .i_ict_end         (i_ict_end),
    .i_ict_end_result  (i_ict_end_result),
    .o_ict_own         (ict_own),
    .i_fuse_busy       (i_fuse_busy),
    .o_fuse_prog_block (fuse_prog_block),
    .o_net_run         (net_run),
    .o_net_req_valid   (net_req_valid),
    .i_net_req_ready   (i_net_req_ready),
    .o_net_req         (net_req),
    .o_net_valid       (net_valid),
    .i_net_ready       (i_net_ready),
    .o_net_data        (net_data),
    .o_net_last        (net_last),
    .i_ans_valid       (i_ans_valid),
    .i_ans_ep          (i_ans_ep),
    .i_ans_tag         (i_ans_tag),
    .i_ans_status      (i_ans_status),
    .i_ans_lb_status   (i_ans_lb_status),
    .o_irq_done        (irq_done),
    .o_irq_error       (irq_error)
  );

  // ===========================================================================
  // Observed state
  // ===========================================================================
  localparam int unsigned SUM_W = SCH_WEIGHT_W + SCHED_JOB_W + 1;

  logic                      take;
  logic [SCHED_JOB_W-1:0]    take_job;
  logic [SCH_WEIGHT_W-1:0]   load;
  logic [SCH_WEIGHT_W-1:0]   budget;
  logic [SCH_WEIGHT_W-1:0]   take_weight;
  logic [SUM_W-1:0]          charged_sum;

  assign take        = u_dut.take;
  assign take_job    = u_dut.take_job;
  assign load        = u_dut.load;
  assign budget      = u_dut.budget;
  assign take_weight = u_dut.job_table[take_job].weight;

  always_comb begin
    charged_sum = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (u_dut.charged[j]) begin
        charged_sum = charged_sum + SUM_W'(u_dut.job_table[j].weight);
      end
    end
  end

  // ===========================================================================
  // Register bus: one request, answered before the next
  // ===========================================================================
  logic init_r = 1'b1;
  logic owed_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else if (i_reg_valid) begin
      owed_r <= 1'b1;
    end else if (reg_rsp_valid) begin
      owed_r <= 1'b0;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (owed_r || reg_rsp_valid) begin
      assume (!i_reg_valid);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r && i_rst_n) begin
      if (take) begin
        assert ((32'(take_job) < JOBS)
                && ((SCH_LOAD_W'(load) + SCH_LOAD_W'(take_weight)) <= SCH_LOAD_W'(budget)));
      end
      assert (SUM_W'(load) == charged_sum);
      assert (load <= budget);
    end
  end

  // ===========================================================================
  // Inductive strengthening
  // ===========================================================================
  logic                   running;
  logic                   lb_offered;
  logic [SCHED_JOB_W-1:0] req_job;
  logic [SCH_WEIGHT_W-1:0] req_weight;

  assign running    = (u_dut.u_jobs.batch_r_state == BATCH_RUNNING);
  assign lb_offered = u_dut.lb_start_offered;
  assign req_job    = u_dut.u_admit.req_job_r;
  assign req_weight = u_dut.job_table[req_job].weight;

  always_comb begin
    if (!init_r && i_rst_n) begin
      for (int j = 0; j < JOBS; j++) begin
        if (u_dut.u_jobs.held_r[j]) begin
          assert (u_dut.u_jobs.state_r[j] == JOB_LOST);
        end
        if ((u_dut.u_jobs.state_r[j] == JOB_RUNNING) || (u_dut.u_jobs.state_r[j] == JOB_STOPPING)) begin
          assert (running);
        end
        if (u_dut.u_admit.elig_r[j]) begin
          assert ((SCH_LOAD_W'(load) + SCH_LOAD_W'(u_dut.job_table[j].weight))
                  <= SCH_LOAD_W'(budget));
          assert ((u_dut.u_jobs.state_r[j] == JOB_PENDING) || !u_dut.batch_open);
          assert (u_dut.u_admit.startable[j] || !u_dut.batch_open);
        end
      end
      assert ((3'(u_dut.u_admit.mb_req_r[0]) + 3'(u_dut.u_admit.mb_req_r[1])
               + 3'(u_dut.u_admit.mb_req_r[2]) + 3'(u_dut.u_admit.mb_req_r[3])
               + 3'(u_dut.u_admit.ict_req_r) + 3'(lb_offered)) <= 3'd1);
      if ((u_dut.u_admit.mb_req_r != '0) || u_dut.u_admit.ict_req_r || lb_offered) begin
        assert (running);
        assert (32'(req_job) < JOBS);
        assert (u_dut.u_jobs.state_r[req_job] == JOB_PENDING);
        assert ((SCH_LOAD_W'(load) + SCH_LOAD_W'(req_weight)) <= SCH_LOAD_W'(budget));
      end
    end
  end
`endif

endmodule
