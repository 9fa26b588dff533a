// =============================================================================
// kd_bist_sched_regs.sv : scheduler registers and job table
// =============================================================================

module kd_bist_sched_regs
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

  // Configuration
  output sched_job_t [JOBS-1:0]                 o_table,
  output logic [SCH_WEIGHT_W-1:0]               o_budget,
  output logic [SCH_STAGGER_W-1:0]              o_stagger,
  output logic [SCH_TIMEOUT_W-1:0]              o_stop_timeout,

  // Commands, in the request cycle
  output logic                                  o_run,
  output logic                                  o_abort,
  output logic                                  o_release,
  output logic [JOBS-1:0]                       o_job_write,

  // Status
  input  sched_batch_e                          i_batch,
  input  logic [SCH_BATCH_W-1:0]                i_batch_num,
  input  logic                                  i_fail_stop,
  input  logic                                  i_error,
  input  logic [SCH_WEIGHT_W-1:0]               i_load,
  input  logic [SCH_WEIGHT_W-1:0]               i_peak,
  input  logic [SCH_CYCLE_W-1:0]                i_cycle,
  input  sched_job_state_e [JOBS-1:0]           i_job_state,
  input  logic [JOBS-1:0]                       i_job_held,
  input  logic [JOBS-1:0][SCH_CYCLE_W-1:0]      i_job_start,
  input  logic [JOBS-1:0][SCH_CYCLE_W-1:0]      i_job_end,
  input  logic [JOBS-1:0][SCH_BATCH_W-1:0]      i_job_batch
);

  localparam int unsigned RESULTS = 8;

  // Count order of COUNT_A then COUNT_B
  localparam sched_job_state_e RESULT_CODE [RESULTS] = '{
    JOB_PASSED, JOB_FAILED, JOB_ABORTED, JOB_ERROR,
    JOB_TIMED_OUT, JOB_LOST, JOB_SKIPPED, JOB_REFUSED
  };

  // ===========================================================================
  // Registers
  // ===========================================================================
  sched_job_t [JOBS-1:0]                     table_r;
  logic [SCH_WEIGHT_W-1:0]                   budget_r;
  logic [SCH_STAGGER_W-1:0]                  stagger_r;
  logic [SCH_TIMEOUT_W-1:0]                  stop_timeout_r;
  logic [NUM_MASTERS-1:0][SCHED_JOB_W-1:0]   sel_r;
  logic                                      rsp_valid_r;
  reg_rsp_t                                  rsp_r;

  logic [REG_OFFSET_W-1:0]                   offset;
  logic [DATA_W-1:0]                         wdata;
  logic                                      write;
  logic                                      master_ok;
  logic [SCHED_JOB_W-1:0]                    sel;
  logic                                      sel_ok;
  logic                                      running;

  // Byte strobes are ignored: every write is a whole word
  logic unused_strb;
  assign unused_strb = ^i_reg_req.wstrb;

  assign offset    = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign wdata     = i_reg_req.wdata;
  assign write     = i_reg_req.write;
  assign master_ok = (i_reg_req.master < MASTER_W'(NUM_MASTERS));
  assign sel       = master_ok ? sel_r[i_reg_req.master] : '0;
  assign sel_ok    = (32'(sel) < JOBS);
  assign running   = (i_batch == BATCH_RUNNING);

  // ===========================================================================
  // Result counts
  // ===========================================================================
  sched_job_state_e [JOBS-1:0]     read_state;
  logic [RESULTS-1:0][SCH_COUNT_W-1:0] count;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      read_state[j] = (table_r[j].kind == KIND_NONE) ? JOB_EMPTY : i_job_state[j];
    end
  end

  always_comb begin
    for (int r = 0; r < RESULTS; r++) begin
      count[r] = '0;
      for (int j = 0; j < JOBS; j++) begin
        count[r] = count[r] + SCH_COUNT_W'(read_state[j] == RESULT_CODE[r]);
      end
    end
  end

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                         err;
  logic [DATA_W-1:0]            rdata;
  logic                         run_nxt;
  logic                         abort_nxt;
  logic                         release_nxt;
  logic                         budget_we;
  logic                         stagger_we;
  logic                         stop_timeout_we;
  logic                         sel_we;
  logic                         job_we;
  logic [SCH_CTRL_W-1:0]        command;
  sched_job_t                   entry;
  sched_job_t                   entry_nxt;

  assign command = wdata[SCH_CTRL_W-1:0];
  assign entry   = table_r[sel];

  always_comb begin
    err             = 1'b0;
    rdata           = '0;
    run_nxt         = 1'b0;
    abort_nxt       = 1'b0;
    release_nxt     = 1'b0;
    budget_we       = 1'b0;
    stagger_we      = 1'b0;
    stop_timeout_we = 1'b0;
    sel_we          = 1'b0;
    job_we          = 1'b0;
    entry_nxt       = entry;

    if (!master_ok) begin
      err = 1'b1;
    end else begin
      unique case (offset)
        SCH_CTRL: begin
          if (!write || (wdata[DATA_W-1:SCH_CTRL_W] != '0)) begin
            err = 1'b1;
          end else if (command[SCH_CTRL_RUN_BIT]
                       && (command[SCH_CTRL_ABORT_BIT] || running || i_lock)) begin
            err = 1'b1;
          end else begin
            run_nxt     = command[SCH_CTRL_RUN_BIT];
            abort_nxt   = command[SCH_CTRL_ABORT_BIT] && running;
            release_nxt = command[SCH_CTRL_RELEASE_BIT];
          end
        end
        SCH_STATUS: begin
          err = write;
          rdata[SCH_ST_BATCH_LSB+:SCH_ST_BATCH_W]     = i_batch;
          rdata[SCH_ST_FAIL_STOP_BIT]                 = i_fail_stop;
          rdata[SCH_ST_ERROR_BIT]                     = i_error;
          rdata[SCH_ST_HELD_BIT]                      = |i_job_held;
          rdata[SCH_ST_BATCH_NUM_LSB+:SCH_BATCH_W]    = i_batch_num;
        end
        SCH_COUNT_A: begin
          err = write;
          for (int r = 0; r < 4; r++) begin
            rdata[r*SCH_COUNT_STRIDE+:SCH_COUNT_W] = count[r];
          end
        end
        SCH_COUNT_B: begin
          err = write;
          for (int r = 0; r < 4; r++) begin
            rdata[r*SCH_COUNT_STRIDE+:SCH_COUNT_W] = count[r+4];
          end
        end
        SCH_BUDGET: begin
          if (write) begin
            err       = running || (wdata[DATA_W-1:SCH_WEIGHT_W] != '0)
                        || (wdata[SCH_WEIGHT_W-1:0] < i_load);
            budget_we = !err;
          end
          rdata[SCH_WEIGHT_W-1:0] = budget_r;
        end
        SCH_STAGGER: begin
          if (write) begin
            err        = running || (wdata[DATA_W-1:SCH_STAGGER_W] != '0);
            stagger_we = !err;
          end
          rdata[SCH_STAGGER_W-1:0] = stagger_r;
        end
        SCH_LOAD: begin
          err = write;
          rdata[SCH_WEIGHT_W-1:0] = i_load;
        end
        SCH_PEAK: begin
          err = write;
          rdata[SCH_WEIGHT_W-1:0] = i_peak;
        end
        SCH_CYCLE: begin
          err   = write;
          rdata = i_cycle;
        end
        SCH_STATES_LO, SCH_STATES_HI: begin
          err = write;
          for (int i = 0; i < SCH_STATES_PER_WORD; i++) begin
            if ((offset == SCH_STATES_LO) && (i < JOBS)) begin
              rdata[i*SCH_STATE_W+:SCH_STATE_W] = read_state[i];
            end else if ((offset == SCH_STATES_HI) && (i + SCH_STATES_PER_WORD < JOBS)) begin
              rdata[i*SCH_STATE_W+:SCH_STATE_W] = read_state[i+SCH_STATES_PER_WORD];
            end
          end
        end
        SCH_JOB_SEL: begin
          if (write) begin
            err    = (wdata[DATA_W-1:SCHED_JOB_W] != '0);
            sel_we = !err;
          end
          rdata[SCHED_JOB_W-1:0] = sel;
        end
        SCH_JOB_CTRL: begin
          if (write) begin
            err    = running || !sel_ok || i_job_held[sel] || ((wdata & ~SCH_JC_FIELDS) != '0);
            job_we = !err;
            entry_nxt.kind         = wdata[SCH_JC_KIND_LSB+:SCH_KIND_W];
            entry_nxt.target       = wdata[SCH_JC_TARGET_LSB+:SCH_TARGET_W];
            entry_nxt.lb_continue  = wdata[SCH_JC_CONTINUE_BIT];
            entry_nxt.lb_compare   = wdata[SCH_JC_COMPARE_BIT];
            entry_nxt.barrier      = wdata[SCH_JC_BARRIER_BIT];
            entry_nxt.stop_on_fail = wdata[SCH_JC_STOP_BIT];
          end
          rdata[SCH_JC_KIND_LSB+:SCH_KIND_W]     = entry.kind;
          rdata[SCH_JC_TARGET_LSB+:SCH_TARGET_W] = entry.target;
          rdata[SCH_JC_CONTINUE_BIT]             = entry.lb_continue;
          rdata[SCH_JC_COMPARE_BIT]              = entry.lb_compare;
          rdata[SCH_JC_BARRIER_BIT]              = entry.barrier;
          rdata[SCH_JC_STOP_BIT]                 = entry.stop_on_fail;
        end
        SCH_JOB_MASK: begin
          if (write) begin
            err            = running || !sel_ok || i_job_held[sel];
            job_we         = !err;
            entry_nxt.mask = wdata;
          end else begin
            err = !sel_ok;
          end
          rdata = entry.mask;
        end
        SCH_JOB_WEIGHT: begin
          if (write) begin
            err    = running || !sel_ok || i_job_held[sel]
                     || (wdata[DATA_W-1:SCH_WEIGHT_W] != '0);
            job_we = !err;
            entry_nxt.weight = wdata[SCH_WEIGHT_W-1:0];
          end
          rdata[SCH_WEIGHT_W-1:0] = entry.weight;
        end
        SCH_JOB_TIMEOUT: begin
          if (write) begin
            err               = running || !sel_ok || i_job_held[sel];
            job_we            = !err;
            entry_nxt.timeout = wdata;
          end
          rdata = entry.timeout;
        end
        SCH_JOB_STATE: begin
          err   = write || !sel_ok;
          rdata[SCH_JS_STATE_LSB+:SCH_STATE_W]    = read_state[sel];
          rdata[SCH_JS_HELD_BIT]                  = i_job_held[sel];
          rdata[SCH_JS_BATCH_LSB+:SCH_BATCH_W]    = i_job_batch[sel];
        end
        SCH_JOB_START: begin
          err   = write || !sel_ok;
          rdata = i_job_start[sel];
        end
        SCH_JOB_END: begin
          err   = write || !sel_ok;
          rdata = i_job_end[sel];
        end
        SCH_STOP_TIMEOUT: begin
          if (write) begin
            err             = running || (wdata == '0);
            stop_timeout_we = !err;
          end
          rdata = stop_timeout_r;
        end
        default: err = 1'b1;
      endcase
    end

    // Entries beyond JOBS exist only in reduced builds
    if ((offset >= SCH_JOB_CTRL) && (offset <= SCH_JOB_END) && !sel_ok) begin
      err    = 1'b1;
      job_we = 1'b0;
    end

    if (err) begin
      rdata = '0;
    end
  end

  // ===========================================================================
  // Commands
  // ===========================================================================
  logic request;

  assign request   = i_reg_valid && i_rst_n;
  assign o_run     = request && run_nxt;
  assign o_abort   = request && abort_nxt;
  assign o_release = request && release_nxt;

  always_comb begin
    o_job_write = '0;
    if (request && job_we) begin
      o_job_write[sel] = 1'b1;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r        <= '0;
      budget_r       <= '0;
      stagger_r      <= '0;
      stop_timeout_r <= SCH_TIMEOUT_W'(SCH_STOP_TIMEOUT_RESET);
      sel_r          <= '0;
      rsp_valid_r    <= 1'b0;
      rsp_r          <= '0;
    end else begin
      rsp_valid_r <= i_reg_valid;
      if (i_reg_valid) begin
        rsp_r.rdata <= rdata;
        rsp_r.error <= err;
      end
      if (i_reg_valid && budget_we) begin
        budget_r <= wdata[SCH_WEIGHT_W-1:0];
      end
      if (i_reg_valid && stagger_we) begin
        stagger_r <= wdata[SCH_STAGGER_W-1:0];
      end
      if (i_reg_valid && stop_timeout_we) begin
        stop_timeout_r <= wdata;
      end
      if (i_reg_valid && sel_we) begin
        sel_r[i_reg_req.master] <= wdata[SCHED_JOB_W-1:0];
      end
      if (i_reg_valid && job_we) begin
        table_r[sel] <= entry_nxt;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;
  assign o_table         = table_r;
  assign o_budget        = budget_r;
  assign o_stagger       = stagger_r;
  assign o_stop_timeout  = stop_timeout_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Configuration is fixed during a batch, a charged entry is fixed while
  // it holds its charge, and a request answered with error changes nothing
  a_fixed_in_batch : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running |=> $stable(table_r) && $stable(budget_r) && $stable(stagger_r)
                && $stable(stop_timeout_r));
  for (genvar j = 0; j < JOBS; j++) begin : g_held_assert
    a_held_entry_fixed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_held[j] |=> $stable(table_r[j]));
  end
  a_error_changes_nothing : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_reg_valid && err) |-> !o_run && !o_abort && !o_release
      ##1 ($stable(table_r) && $stable(budget_r) && $stable(stagger_r)
           && $stable(stop_timeout_r) && $stable(sel_r)));
  a_stop_timeout_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop_timeout_r != '0);
`endif

endmodule
