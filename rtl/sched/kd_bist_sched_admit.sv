// =============================================================================
// kd_bist_sched_admit.sv : admission pipeline, start requests and load
// =============================================================================

module kd_bist_sched_admit
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  logic                                  i_lock,

  // Configuration
  input  sched_job_t [JOBS-1:0]                 i_table,
  input  logic [SCH_WEIGHT_W-1:0]               i_budget,
  input  logic [SCH_STAGGER_W-1:0]              i_stagger,
  input  logic                                  i_run,

  // Job and batch view
  input  logic [JOBS-1:0]                       i_pending,
  input  logic [JOBS-1:0]                       i_active,
  input  logic [JOBS-1:0]                       i_charged,
  input  logic [JOBS-1:0]                       i_charged_nxt,
  input  logic                                  i_batch_open,
  input  logic                                  i_running,
  input  logic                                  i_halt_now,
  input  logic                                  i_fuse_busy,

  // Packet builder
  input  logic                                  i_builder_idle,
  input  logic                                  i_stop_waiting,
  input  logic                                  i_lb_start_offered,
  input  logic                                  i_lb_take,
  output logic                                  o_lb_issue,
  output logic [SCHED_JOB_W-1:0]                o_lb_issue_job,
  output sched_job_t                            o_issue_entry,

  // March controllers and interconnect engine
  output logic [NUM_MBIST-1:0]                  o_mb_start_valid,
  input  logic [NUM_MBIST-1:0]                  i_mb_start_ready,
  output logic [COLLARS_PER_MBIST-1:0]          o_mb_mem_sel,
  output logic                                  o_ict_start_valid,
  input  logic                                  i_ict_start_ready,

  // Takes, batch end and load
  output logic                                  o_take,
  output logic [SCHED_JOB_W-1:0]                o_take_job,
  output logic                                  o_req_offered,
  output logic                                  o_startable_any,
  output logic [SCH_WEIGHT_W-1:0]               o_load,
  output logic [SCH_WEIGHT_W-1:0]               o_peak
);

  localparam int unsigned SUM_W = SCH_WEIGHT_W + SCHED_JOB_W + 1;

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic [JOBS-1:0]                elig_r;
  logic [NUM_MBIST-1:0]           mb_req_r;
  logic                           ict_req_r;
  logic [COLLARS_PER_MBIST-1:0]   mem_sel_r;
  logic [SCHED_JOB_W-1:0]         req_job_r;
  logic [SCH_STAGGER_W-1:0]       stagger_r;
  logic [SCH_WEIGHT_W-1:0]        load_r;
  logic [SCH_WEIGHT_W-1:0]        peak_r;

  logic                           req_offered;

  assign req_offered = (mb_req_r != '0) || ict_req_r || i_lb_start_offered;

  // ===========================================================================
  // Engines in use
  // ===========================================================================
  logic [NUM_MBIST-1:0]   mb_busy;
  logic                   ict_busy;
  logic [NUM_EPS-1:0]     ep_busy;

  always_comb begin
    mb_busy  = '0;
    ict_busy = 1'b0;
    ep_busy  = '0;
    for (int j = 0; j < JOBS; j++) begin
      if (i_charged[j]) begin
        unique case (i_table[j].kind)
          KIND_MARCH: mb_busy[i_table[j].target] = 1'b1;
          KIND_ICT:   ict_busy = 1'b1;
          KIND_LBIST: ep_busy = ep_busy | i_table[j].mask;
          default: ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Eligibility stage
  // ===========================================================================
  logic [JOBS-1:0]        fit;
  logic [JOBS-1:0]        free;
  logic [JOBS-1:0]        barrier_ok;
  logic [JOBS-1:0]        barrier_end_ok;
  logic [JOBS-1:0]        kind_ok;
  logic [JOBS-1:0]        elig;
  logic [JOBS-1:0]        startable;
  logic [JOBS-1:0]        active_above;
  logic [JOBS-1:0]        pending_above;

  always_comb begin
    logic active_seen;
    logic pending_seen;
    active_seen  = 1'b0;
    pending_seen = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      active_above[j]  = active_seen;
      pending_above[j] = pending_seen;
      active_seen      = active_seen || i_active[j];
      pending_seen     = pending_seen || i_pending[j];
    end
  end

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      fit[j] = (SCH_LOAD_W'(load_r) + SCH_LOAD_W'(i_table[j].weight)) <= SCH_LOAD_W'(i_budget);
      unique case (i_table[j].kind)
        KIND_MARCH: begin
          free[j]    = !mb_busy[i_table[j].target];
          kind_ok[j] = !i_fuse_busy;
        end
        KIND_ICT: begin
          free[j]    = !ict_busy;
          kind_ok[j] = 1'b1;
        end
        KIND_LBIST: begin
          free[j]    = ((i_table[j].mask & ep_busy) == '0);
          kind_ok[j] = i_builder_idle && !i_stop_waiting;
        end
        default: begin
          free[j]    = 1'b0;
          kind_ok[j] = 1'b0;
        end
      endcase
      barrier_ok[j]     = !i_table[j].barrier || !active_above[j];
      barrier_end_ok[j] = !i_table[j].barrier || !pending_above[j];
      startable[j]      = i_pending[j] && fit[j] && free[j] && barrier_end_ok[j];
      elig[j]           = i_batch_open && i_pending[j] && fit[j] && free[j] && kind_ok[j]
                          && barrier_ok[j] && !req_offered;
    end
  end

  // ===========================================================================
  // Pick stage
  // ===========================================================================
  logic [SCHED_JOB_W-1:0]   pick;
  sched_job_t               picked;
  logic                     stagger_ok;
  logic                     issue;
  sched_kind_e              picked_kind;
  logic [SCH_TARGET_W-1:0]  picked_target;

  always_comb begin
    pick = '0;
    for (int j = JOBS - 1; j >= 0; j--) begin
      if (elig_r[j]) begin
        pick = SCHED_JOB_W'(j);
      end
    end
  end

  // The stagger counter reads 2 or less from the cycle whose request, offered
  // in the next cycle, lies STAGGER cycles after the last take
  // The one entry multiplexer of the pick, shared with the packet builder
  assign picked        = i_table[pick];
  assign picked_kind   = sched_kind_e'(picked.kind);
  assign picked_target = picked.target;
  assign stagger_ok    = (stagger_r <= SCH_STAGGER_W'(SCH_PICK_DELAY));
  assign issue         = (elig_r != '0) && !req_offered && i_batch_open && !i_lock && !i_halt_now
                         && stagger_ok;

  assign o_lb_issue     = issue && (picked_kind == KIND_LBIST);
  assign o_lb_issue_job = pick;
  assign o_issue_entry  = picked;

  // ===========================================================================
  // Start requests and takes
  // ===========================================================================
  logic   mb_take;
  logic   ict_take;
  logic   withdraw;

  assign mb_take  = ((mb_req_r & i_mb_start_ready) != '0) && !i_lock;
  assign ict_take = ict_req_r && i_ict_start_ready && !i_lock;
  assign withdraw = i_lock || i_halt_now;

  assign o_take     = mb_take || ict_take || i_lb_take;
  assign o_take_job = req_job_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elig_r    <= '0;
      mb_req_r  <= '0;
      ict_req_r <= 1'b0;
      req_job_r <= '0;
      stagger_r <= '0;
    end else begin
      elig_r <= elig;

      if (mb_take || ict_take || withdraw) begin
        mb_req_r  <= '0;
        ict_req_r <= 1'b0;
      end else if (issue && (picked_kind == KIND_MARCH)) begin
        mb_req_r[picked_target] <= 1'b1;
      end else if (issue && (picked_kind == KIND_ICT)) begin
        ict_req_r <= 1'b1;
      end
      if (issue) begin
        req_job_r <= pick;
      end

      if (i_run) begin
        stagger_r <= '0;
      end else if (o_take) begin
        stagger_r <= i_stagger;
      end else if (stagger_r != '0) begin
        stagger_r <= stagger_r - SCH_STAGGER_W'(1);
      end
    end
  end

  // The mask is seen only with a request bit
  always_ff @(posedge i_clk) begin
    if (issue) begin
      mem_sel_r <= picked.mask;
    end
  end

  // ===========================================================================
  // Load and peak
  // ===========================================================================
  // The peak register follows LOAD one cycle late, and the read takes the
  // larger of the two, to keep the peak compare off the load sum path.
  logic [SUM_W-1:0]         load_sum;
  logic [SCH_WEIGHT_W-1:0]  load_nxt;

  always_comb begin
    load_sum = '0;
    for (int j = 0; j < JOBS; j++) begin
      load_sum = load_sum + (i_charged_nxt[j] ? SUM_W'(i_table[j].weight) : '0);
    end
  end

  assign load_nxt = load_sum[SCH_WEIGHT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
      peak_r <= '0;
    end else begin
      load_r <= load_nxt;
      if (i_run) begin
        peak_r <= '0;
      end else if (i_running && (load_r > peak_r)) begin
        peak_r <= load_r;
      end
    end
  end

  assign o_mb_start_valid  = i_lock ? '0 : mb_req_r;
  assign o_mb_mem_sel      = mem_sel_r;
  assign o_ict_start_valid = ict_req_r && !i_lock;
  assign o_req_offered     = req_offered;
  assign o_startable_any   = |startable;
  assign o_load            = load_r;
  assign o_peak            = (i_running && (load_r > peak_r)) ? load_r : peak_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_sum_fits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load_sum[SUM_W-1:SCH_WEIGHT_W] == '0);
  a_take_fits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_take |-> ((SCH_LOAD_W'(load_r) + SCH_LOAD_W'(i_table[o_take_job].weight))
                <= SCH_LOAD_W'(i_budget)));
  a_one_take : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({mb_take, ict_take, i_lb_take}));
`endif

endmodule
