// =============================================================================
// kd_bist_sched.sv : power-budgeted BIST scheduler, register block 10
// =============================================================================

module kd_bist_sched
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_lock,

  // Register slave
  input  logic                                  i_reg_valid,
  input  reg_req_t                              i_reg_req,
  output logic                                  o_reg_rsp_valid,
  output reg_rsp_t                              o_reg_rsp,

  // March controllers
  output logic [NUM_MBIST-1:0]                  o_mb_start_valid,
  input  logic [NUM_MBIST-1:0]                  i_mb_start_ready,
  output logic [COLLARS_PER_MBIST-1:0]          o_mb_mem_sel,
  output logic [NUM_MBIST-1:0]                  o_mb_abort,
  input  logic [NUM_MBIST-1:0]                  i_mb_end,
  input  eng_end_e [NUM_MBIST-1:0]              i_mb_end_result,
  output logic [NUM_MBIST-1:0]                  o_mb_own,

  // Interconnect engine
  output logic                                  o_ict_start_valid,
  input  logic                                  i_ict_start_ready,
  output logic                                  o_ict_abort,
  input  logic                                  i_ict_end,
  input  eng_end_e                              i_ict_end_result,
  output logic                                  o_ict_own,

  // Fuse controller
  input  logic                                  i_fuse_busy,
  output logic                                  o_fuse_prog_block,

  // Root third source
  output logic                                  o_net_run,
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
  input  logic [FLIT_W-1:0]                     i_ans_status,
  input  logic [LB_ST_W-1:0]                    i_ans_lb_status,

  // Interrupt events
  output logic                                  o_irq_done,
  output logic                                  o_irq_error
);

  // The job result comes from LB_STATUS alone
  logic unused_status;
  assign unused_status = ^i_ans_status;

  // ===========================================================================
  // Wiring
  // ===========================================================================
  sched_job_t [JOBS-1:0]                  job_table;
  logic [SCH_WEIGHT_W-1:0]                budget;
  logic [SCH_STAGGER_W-1:0]               stagger;
  logic [SCH_TIMEOUT_W-1:0]               stop_timeout;
  logic                                   run;
  logic                                   abort;
  logic                                   release_charges;
  logic [JOBS-1:0]                        job_write;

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
  logic [JOBS-1:0]                        expire;

  logic                                   take;
  logic [SCHED_JOB_W-1:0]                 take_job;
  logic                                   req_offered;
  logic                                   startable_any;
  logic [SCH_WEIGHT_W-1:0]                load;
  logic [SCH_WEIGHT_W-1:0]                peak;
  logic                                   lb_issue;
  logic [SCHED_JOB_W-1:0]                 lb_issue_job;
  sched_job_t                             issue_entry;

  logic                                   lb_start_offered;
  logic                                   lb_take;
  logic                                   builder_idle;
  logic                                   stop_pick;
  logic [SCHED_JOB_W-1:0]                 stop_pick_job;
  logic                                   stop_taken;
  logic [SCHED_JOB_W-1:0]                 stop_taken_job;
  logic                                   ans_done;
  logic [SCHED_JOB_W-1:0]                 ans_done_job;
  sched_lb_flags_t                        ans_done_flags;

  // ===========================================================================
  // Registers and job table
  // ===========================================================================
  kd_bist_sched_regs #(
    .JOBS (JOBS)
  ) u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (o_reg_rsp_valid),
    .o_reg_rsp       (o_reg_rsp),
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

  // ===========================================================================
  // Job states and batch control
  // ===========================================================================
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
    .i_builder_idle    (builder_idle),
    .i_startable_any   (startable_any),
    .i_stop_pick       (stop_pick),
    .i_stop_pick_job   (stop_pick_job),
    .i_stop_taken      (stop_taken),
    .i_stop_taken_job  (stop_taken_job),
    .i_ans_done        (ans_done),
    .i_ans_done_job    (ans_done_job),
    .i_ans_done_flags  (ans_done_flags),
    .i_mb_end          (i_mb_end),
    .i_mb_end_result   (i_mb_end_result),
    .i_ict_end         (i_ict_end),
    .i_ict_end_result  (i_ict_end_result),
    .i_expire          (expire),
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
    .o_mb_abort        (o_mb_abort),
    .o_ict_abort       (o_ict_abort),
    .o_mb_own          (o_mb_own),
    .o_ict_own         (o_ict_own),
    .o_fuse_prog_block (o_fuse_prog_block),
    .o_net_run         (o_net_run),
    .o_irq_done        (o_irq_done),
    .o_irq_error       (o_irq_error)
  );

  // ===========================================================================
  // Timeouts
  // ===========================================================================
  kd_bist_sched_timer #(
    .JOBS (JOBS)
  ) u_timer (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_table        (job_table),
    .i_stop_timeout (stop_timeout),
    .i_load         (timer_load),
    .i_stop         (timer_stop),
    .i_count_en     (count_en),
    .o_expire       (expire)
  );

  // ===========================================================================
  // Admission and load
  // ===========================================================================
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
    .i_builder_idle     (builder_idle),
    .i_stop_waiting     (stop_wait != '0),
    .i_lb_start_offered (lb_start_offered),
    .i_lb_take          (lb_take),
    .o_lb_issue         (lb_issue),
    .o_lb_issue_job     (lb_issue_job),
    .o_issue_entry      (issue_entry),
    .o_mb_start_valid   (o_mb_start_valid),
    .i_mb_start_ready   (i_mb_start_ready),
    .o_mb_mem_sel       (o_mb_mem_sel),
    .o_ict_start_valid  (o_ict_start_valid),
    .i_ict_start_ready  (i_ict_start_ready),
    .o_take             (take),
    .o_take_job         (take_job),
    .o_req_offered      (req_offered),
    .o_startable_any    (startable_any),
    .o_load             (load),
    .o_peak             (peak)
  );

  // ===========================================================================
  // Logic BIST packets and answers
  // ===========================================================================
  kd_bist_sched_pkt #(
    .JOBS (JOBS)
  ) u_pkt (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_lock           (i_lock),
    .i_table          (job_table),
    .i_batch_num      (batch_num),
    .i_job_batch      (job_batch),
    .i_lb_live        (lb_live),
    .i_held           (held),
    .i_release        (release_charges),
    .i_stop_wait      (stop_wait),
    .i_halt_now       (halt_now),
    .i_issue          (lb_issue),
    .i_issue_job      (lb_issue_job),
    .i_issue_entry    (issue_entry),
    .o_start_offered  (lb_start_offered),
    .o_take           (lb_take),
    .o_idle           (builder_idle),
    .o_stop_pick      (stop_pick),
    .o_stop_pick_job  (stop_pick_job),
    .o_stop_taken     (stop_taken),
    .o_stop_taken_job (stop_taken_job),
    .o_net_req_valid  (o_net_req_valid),
    .i_net_req_ready  (i_net_req_ready),
    .o_net_req        (o_net_req),
    .o_net_valid      (o_net_valid),
    .i_net_ready      (i_net_ready),
    .o_net_data       (o_net_data),
    .o_net_last       (o_net_last),
    .i_ans_valid      (i_ans_valid),
    .i_ans_ep         (i_ans_ep),
    .i_ans_tag        (i_ans_tag),
    .i_ans_lb_status  (i_ans_lb_status),
    .o_ans_done       (ans_done),
    .o_ans_done_job   (ans_done_job),
    .o_ans_done_flags (ans_done_flags)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic                     run_given_r;
  logic [SCH_CYCLE_W-1:0]   since_take_r;
  logic                     taken_before_r;
  logic [SCH_WEIGHT_W+SCHED_JOB_W:0] charged_sum;
  logic                     mb_taken;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_given_r    <= 1'b0;
      since_take_r   <= '0;
      taken_before_r <= 1'b0;
    end else begin
      if (run) begin
        run_given_r    <= 1'b0;
        taken_before_r <= 1'b0;
      end else if (o_net_run) begin
        run_given_r <= 1'b1;
      end
      if (take) begin
        since_take_r   <= SCH_CYCLE_W'(1);
        taken_before_r <= 1'b1;
      end else if (since_take_r != '1) begin
        since_take_r <= since_take_r + SCH_CYCLE_W'(1);
      end
    end
  end

  // Charged: running, stopping, or lost with its charge held
  always_comb begin
    charged_sum = '0;
    for (int j = 0; j < JOBS; j++) begin
      if ((job_state[j] == JOB_RUNNING) || (job_state[j] == JOB_STOPPING)
          || ((job_state[j] == JOB_LOST) && held[j])) begin
        charged_sum = charged_sum + (SCH_WEIGHT_W + SCHED_JOB_W + 1)'(job_table[j].weight);
      end
    end
  end

  assign mb_taken = ((o_mb_start_valid & i_mb_start_ready) != '0);

  a_load_le_budget : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load <= budget);
  a_load_is_sum : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SCH_WEIGHT_W + SCHED_JOB_W + 1)'(load) == charged_sum);
  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({o_mb_start_valid, o_ict_start_valid, lb_start_offered && o_net_req_valid}));
  a_stagger : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (take && taken_before_r) |-> (since_take_r >= SCH_CYCLE_W'(stagger))
                                 && (since_take_r >= SCH_CYCLE_W'(SCH_MIN_SPACING)));
  a_no_start_locked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lock |-> !mb_taken && !(o_ict_start_valid && i_ict_start_ready)
               && !(o_net_req_valid && i_net_req_ready));
  a_no_packet_before_run : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_net_req_valid |-> run_given_r && (batch == BATCH_RUNNING));

  // A stopped job is STOPPING for at most its second timeout after its stop
  // reaches the engine: its own timeout, or STOP_TIMEOUT when that is zero
  logic [JOBS-1:0]                   stop_reach;
  logic [JOBS-1:0]                   stop_reached_r;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]  stop_wait_r;
  logic [JOBS-1:0][SCH_CYCLE_W-1:0]  second_timeout;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      stop_reach[j] = (job_state[j] == JOB_STOPPING)
                      && (((job_table[j].kind == KIND_LBIST) && stop_taken
                           && (32'(stop_taken_job) == j))
                          || ((job_table[j].kind == KIND_MARCH)
                              && o_mb_abort[job_table[j].target])
                          || ((job_table[j].kind == KIND_ICT) && o_ict_abort));
      second_timeout[j] = (job_table[j].timeout != '0) ? job_table[j].timeout : stop_timeout;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_reached_r <= '0;
      stop_wait_r    <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (stop_reach[j]) begin
          stop_reached_r[j] <= 1'b1;
          stop_wait_r[j]    <= SCH_CYCLE_W'(1);
        end else if (job_state[j] != JOB_STOPPING) begin
          stop_reached_r[j] <= 1'b0;
        end else if (stop_reached_r[j]) begin
          stop_wait_r[j] <= stop_wait_r[j] + SCH_CYCLE_W'(1);
        end
      end
    end
  end

  for (genvar j = 0; j < JOBS; j++) begin : g_stop_bound
    a_stop_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((job_state[j] == JOB_STOPPING) && stop_reached_r[j])
        |-> (stop_wait_r[j] <= second_timeout[j]));
  end

  // A March job that starts had its start taken by its own controller, with
  // its own mask on the memory select
  logic [JOBS-1:0] march_start_of_job;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      march_start_of_job[j] = o_mb_start_valid[job_table[j].target]
                              && i_mb_start_ready[job_table[j].target]
                              && (o_mb_mem_sel == job_table[j].mask);
    end
  end

  for (genvar j = 0; j < JOBS; j++) begin : g_march_start
    a_march_start_mask : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((job_table[j].kind == KIND_MARCH) && $past(job_state[j] == JOB_PENDING)
       && ((job_state[j] == JOB_RUNNING) || (job_state[j] == JOB_STOPPING)))
        |-> $past(march_start_of_job[j]));
  end
`endif

endmodule
