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

  // Timer outputs, cut
  input  logic [JOBS-1:0]               i_expire,

  // Packet builder outputs, cut
  input  logic                          i_lb_start_offered,
  input  logic                          i_lb_take,
  input  logic                          i_builder_idle,
  input  logic                          i_stop_pick,
  input  logic [SCHED_JOB_W-1:0]        i_stop_pick_job,
  input  logic                          i_stop_taken,
  input  logic [SCHED_JOB_W-1:0]        i_stop_taken_job,
  input  logic                          i_ans_done,
  input  logic [SCHED_JOB_W-1:0]        i_ans_done_job,
  input  sched_lb_flags_t               i_ans_done_flags
);

  // ===========================================================================
  // Registers, job states and admission
  // ===========================================================================
  sched_job_t [JOBS-1:0]                  job_table;
  logic [SCH_WEIGHT_W-1:0]                budget;
  logic [SCH_STAGGER_W-1:0]               stagger;
  logic [SCH_TIMEOUT_W-1:0]               stop_timeout;
  logic                                   run;
  logic                                   abort;
  logic                                   release_charges;
  logic [JOBS-1:0]                        job_write;
  logic                                   reg_rsp_valid;
  reg_rsp_t                               reg_rsp;

  sched_job_state_e [JOBS-1:0]            job_state;
  logic [JOBS-1:0]                        pending;
  logic [JOBS-1:0]                        active;
  logic [JOBS-1:0]                        charged;
  logic [JOBS-1:0]                        charged_nxt;
  logic [JOBS-1:0]                        held;
  logic [JOBS-1:0]                        lb_live;
  logic [JOBS-1:0]                        stop_wait;
  logic [JOBS-1:0][SCH_BATCH_W-1:0]       job_batch;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]       job_start_read;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]       job_end_read;
  logic [JOBS-1:0][SCH_BATCH_W-1:0]       job_batch_read;
  sched_batch_e                           batch;
  logic                                   batch_open;
  logic                                   halt_now;
  logic [SCH_BATCH_W-1:0]                 batch_num;
  logic [SCH_CYCLE_W-1:0]                 cycle;
  logic                                   fail_stop;
  logic                                   error;
  logic [JOBS-1:0]                        timer_load;
  logic [JOBS-1:0]                        timer_stop;
  logic [JOBS-1:0]                        count_en;

  logic [NUM_MBIST-1:0]                   mb_abort;
  logic                                   ict_abort;
  logic [NUM_MBIST-1:0]                   mb_own;
  logic                                   ict_own;
  logic                                   fuse_prog_block;
  logic                                   net_run;
  logic                                   irq_done;
  logic                                   irq_error;

  logic                                   take;
  logic [SCHED_JOB_W-1:0]                 take_job;
  logic                                   req_offered;
  logic                                   startable_any;
  logic [SCH_WEIGHT_W-1:0]                load;
  logic [SCH_WEIGHT_W-1:0]                peak;
  logic                                   lb_issue;
  logic [SCHED_JOB_W-1:0]                 lb_issue_job;
  sched_job_t                             issue_entry;
  logic [NUM_MBIST-1:0]                   mb_start_valid;
  logic [COLLARS_PER_MBIST-1:0]           mb_mem_sel;
  logic                                   ict_start_valid;

  kd_bist_sched_regs #(
    .JOBS (JOBS)
  ) u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (reg_rsp_valid),
    .o_reg_rsp       (reg_rsp),
    .o_table         (job_table),
    .o_budget        (budget),
    .o_stagger       (stagger),
    .o_stop_timeout  (stop_timeout),
    .o_run           (run),
    .o_abort         (abort),
    .o_release       (release_charges),
    .o_job_write     (job_write),
    .i_batch         (batch),
    .i_batch_num     (batch_num),
    .i_fail_stop     (fail_stop),
    .i_error         (error),
    .i_load          (load),
    .i_peak          (peak),
    .i_cycle         (cycle),
    .i_job_state     (job_state),
    .i_job_held      (held),
    .i_job_start     (job_start_read),
    .i_job_end       (job_end_read),
    .i_job_batch     (job_batch_read)
  );

  kd_bist_sched_jobs #(
    .JOBS (JOBS)
  ) u_jobs (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_table           (job_table),
    .i_budget          (budget),
    .i_run             (run),
    .i_abort           (abort),
    .i_release         (release_charges),
    .i_job_write       (job_write),
    .i_take            (take),
    .i_take_job        (take_job),
    .i_req_offered     (req_offered),
    .i_builder_idle    (i_builder_idle),
    .i_startable_any   (startable_any),
    .i_stop_pick       (i_stop_pick),
    .i_stop_pick_job   (i_stop_pick_job),
    .i_stop_taken      (i_stop_taken),
    .i_stop_taken_job  (i_stop_taken_job),
    .i_ans_done        (i_ans_done),
    .i_ans_done_job    (i_ans_done_job),
    .i_ans_done_flags  (i_ans_done_flags),
    .i_mb_end          (i_mb_end),
    .i_mb_end_result   (i_mb_end_result),
    .i_ict_end         (i_ict_end),
    .i_ict_end_result  (i_ict_end_result),
    .i_expire          (i_expire),
    .o_timer_load      (timer_load),
    .o_timer_stop      (timer_stop),
    .o_count_en        (count_en),
    .o_state           (job_state),
    .o_pending         (pending),
    .o_active          (active),
    .o_charged         (charged),
    .o_charged_nxt     (charged_nxt),
    .o_held            (held),
    .o_lb_live         (lb_live),
    .o_stop_wait       (stop_wait),
    .o_job_batch       (job_batch),
    .o_job_start_read  (job_start_read),
    .o_job_end_read    (job_end_read),
    .o_job_batch_read  (job_batch_read),
    .o_batch           (batch),
    .o_batch_open      (batch_open),
    .o_halt_now        (halt_now),
    .o_batch_num       (batch_num),
    .o_cycle           (cycle),
    .o_fail_stop       (fail_stop),
    .o_error           (error),
    .o_mb_abort        (mb_abort),
    .o_ict_abort       (ict_abort),
    .o_mb_own          (mb_own),
    .o_ict_own         (ict_own),
    .o_fuse_prog_block (fuse_prog_block),
    .o_net_run         (net_run),
    .o_irq_done        (irq_done),
    .o_irq_error       (irq_error)
  );

  kd_bist_sched_admit #(
    .JOBS (JOBS)
  ) u_admit (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_lock             (i_lock),
    .i_table            (job_table),
    .i_budget           (budget),
    .i_stagger          (stagger),
    .i_run              (run),
    .i_pending          (pending),
    .i_active           (active),
    .i_charged          (charged),
    .i_charged_nxt      (charged_nxt),
    .i_batch_open       (batch_open),
    .i_running          (batch == BATCH_RUNNING),
    .i_halt_now         (halt_now),
    .i_fuse_busy        (i_fuse_busy),
    .i_builder_idle     (i_builder_idle),
    .i_stop_waiting     (stop_wait != '0),
    .i_lb_start_offered (i_lb_start_offered),
    .i_lb_take          (i_lb_take),
    .o_lb_issue         (lb_issue),
    .o_lb_issue_job     (lb_issue_job),
    .o_issue_entry      (issue_entry),
    .o_mb_start_valid   (mb_start_valid),
    .i_mb_start_ready   (i_mb_start_ready),
    .o_mb_mem_sel       (mb_mem_sel),
    .o_ict_start_valid  (ict_start_valid),
    .i_ict_start_ready  (i_ict_start_ready),
    .o_take             (take),
    .o_take_job         (take_job),
    .o_req_offered      (req_offered),
    .o_startable_any    (startable_any),
    .o_load             (load),
    .o_peak             (peak)
  );

  // ===========================================================================
  // Observed state
  // ===========================================================================
  localparam int unsigned SUM_W = SCH_WEIGHT_W + SCHED_JOB_W + 1;

  logic                      running;
  logic                      mb_offered;
  logic                      ict_offered;
  logic [SCHED_JOB_W-1:0]    req_job;

  assign running     = (batch == BATCH_RUNNING);
  assign mb_offered  = (u_admit.mb_req_r != '0);
  assign ict_offered = u_admit.ict_req_r;
  assign req_job     = u_admit.req_job_r;

  function automatic logic fits(input logic [SCH_WEIGHT_W-1:0] weight);
    return (SCH_LOAD_W'(load) + SCH_LOAD_W'(weight)) <= SCH_LOAD_W'(budget);
  endfunction

  // ===========================================================================
  // Charged weights
  // ===========================================================================
  // term_r[j] follows the load sum's term of job j one cycle late, as LOAD
  // follows the load sum. The proof shows that it is the weight of job j when
  // job j is charged and zero otherwise, and that LOAD is the sum of the
  // terms, which together say that LOAD is the sum of the charged weights.
  logic [JOBS-1:0][SUM_W-1:0] next_term;
  logic [JOBS-1:0][SUM_W-1:0] take_term;
  logic [JOBS-1:0][SUM_W-1:0] term_r;
  logic [SUM_W-1:0]           term_sum;
  logic [SUM_W-1:0]           take_weight;
  logic                       term_bounded;

  always_comb begin
    term_bounded = 1'b1;
    term_sum     = '0;
    for (int j = 0; j < JOBS; j++) begin
      next_term[j] = charged_nxt[j] ? SUM_W'(job_table[j].weight) : '0;
      take_term[j] = (take && (32'(take_job) == j)) ? SUM_W'(job_table[j].weight) : '0;
      if ((term_r[j] >= SUM_W'(1 << SCH_WEIGHT_W))
          || ({1'b0, next_term[j]} > ({1'b0, term_r[j]} + {1'b0, take_term[j]}))) begin
        term_bounded = 1'b0;
      end
      term_sum = term_sum + term_r[j];
    end
    take_weight = (take && (32'(take_job) < JOBS)) ? SUM_W'(job_table[take_job].weight) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      term_r <= '0;
    end else begin
      term_r <= next_term;
    end
  end

  // ===========================================================================
  // Packet builder guarantees
  // ===========================================================================
  // Proved on kd_bist_sched_pkt by sched-pkt: a start is taken only while
  // offered and unlocked, and a start offer begins only after an LBIST issue.
  logic init_r = 1'b1;
  logic lb_issue_r;
  logic lb_kept_r;

  always_ff @(posedge i_clk) begin
    init_r     <= 1'b0;
    lb_issue_r <= i_rst_n && lb_issue;
    lb_kept_r  <= i_rst_n && i_lb_start_offered && !i_lb_take && !i_lock;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_lb_take) begin
      assume (i_lb_start_offered && !i_lock);
    end
    if (!init_r && i_lb_start_offered) begin
      assume (lb_issue_r || lb_kept_r);
    end
  end

  // Proved by sched-sum for every operand: when no term of the load sum
  // exceeds the term now plus the weight taken, the load sum is at most the
  // sum of the terms now plus the weight taken
  always_comb begin
    if (term_bounded) begin
      assume (u_admit.load_sum <= term_sum + take_weight);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r) begin
      if (take) begin
        assert ((32'(take_job) < JOBS) && fits(job_table[take_job].weight));
      end
      for (int j = 0; j < JOBS; j++) begin
        assert (term_r[j] == (charged[j] ? SUM_W'(job_table[j].weight) : '0));
      end
      assert (SUM_W'(load) == term_sum);
      assert (load <= budget);
    end
  end

  // ===========================================================================
  // Inductive invariants
  // ===========================================================================
  // A job charged next is charged now or taken now, so each term of the load
  // sum is within its bound. An offered start belongs to a job that fits, in
  // a running batch, and only one start is offered. An eligible job of an
  // open batch still fits and can still start, so the batch cannot end under
  // its pick.
  // The next charges that the load sum reads agree with those of the job
  // next-state logic, given that a held job is lost and that only a running
  // batch has running, stopping or pending jobs.
  always_comb begin
    if (!init_r) begin
      assert (term_bounded);
      for (int j = 0; j < JOBS; j++) begin
        assert (charged_nxt[j] == ((u_jobs.state_nxt[j] == JOB_RUNNING)
                                   || (u_jobs.state_nxt[j] == JOB_STOPPING)
                                   || u_jobs.held_nxt[j]));
        if (held[j]) begin
          assert (job_state[j] == JOB_LOST);
        end
        if (active[j]) begin
          assert (running);
        end
      end
      if (req_offered) begin
        assert (running && (32'(req_job) < JOBS) && fits(job_table[req_job].weight));
      end
      assert (!(mb_offered && (ict_offered || i_lb_start_offered)));
      assert (!(ict_offered && i_lb_start_offered));
      for (int j = 0; j < JOBS; j++) begin
        if (u_admit.elig_r[j] && batch_open) begin
          assert (fits(job_table[j].weight) && u_admit.startable[j]);
        end
      end
    end
  end
`endif

endmodule
