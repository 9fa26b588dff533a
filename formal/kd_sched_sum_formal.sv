// =============================================================================
// kd_sched_sum_formal.sv : load sum bound harness
// =============================================================================

module kd_sched_sum_formal
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic i_clk
);

  localparam int unsigned SUM_W   = SCH_WEIGHT_W + SCHED_JOB_W + 1;
  localparam int unsigned INDEX_W = SCHED_JOB_W + 1;

  // ===========================================================================
  // Operands
  // ===========================================================================
  // The operands keep their first value for the whole trace, and that value
  // is free, so what is proved holds for every operand.
  logic [JOBS-1:0]                    charged_nxt_r;
  logic [JOBS-1:0][SCH_WEIGHT_W-1:0]  weight_r;
  logic [JOBS-1:0][SUM_W-1:0]         term_r;
  logic                               take_r;
  logic [SCHED_JOB_W-1:0]             take_job_r;

  always_ff @(posedge i_clk) begin
    charged_nxt_r <= charged_nxt_r;
    weight_r      <= weight_r;
    term_r        <= term_r;
    take_r        <= take_r;
    take_job_r    <= take_job_r;
  end

  // Terms of the load sum, each within the term now plus the weight taken
  logic [JOBS-1:0][SUM_W-1:0] next_term;
  logic [JOBS-1:0][SUM_W-1:0] take_term;
  logic [SUM_W-1:0]           take_weight;
  logic                       term_bounded;

  always_comb begin
    term_bounded = 1'b1;
    for (int j = 0; j < JOBS; j++) begin
      next_term[j] = charged_nxt_r[j] ? SUM_W'(weight_r[j]) : '0;
      take_term[j] = (take_r && (32'(take_job_r) == j)) ? SUM_W'(weight_r[j]) : '0;
      if ((term_r[j] >= SUM_W'(1 << SCH_WEIGHT_W))
          || ({1'b0, next_term[j]} > ({1'b0, term_r[j]} + {1'b0, take_term[j]}))) begin
        term_bounded = 1'b0;
      end
    end
    take_weight = (take_r && (32'(take_job_r) < JOBS)) ? SUM_W'(weight_r[take_job_r]) : '0;
  end

  // ===========================================================================
  // Sums, one term a cycle
  // ===========================================================================
  // Stage k adds term k-1 to stage k-1 of the cycle before, in the order and
  // width of the load sum, so from cycle k on stage k holds the sum of the
  // first k terms. The last stage of load_sum_r is the load sum of these
  // operands, and that of term_sum_r is the sum of the charged terms.
  logic [JOBS-1:0][SUM_W-1:0] upper;
  logic [INDEX_W-1:0]         index_r = '0;
  logic [JOBS:0][SUM_W-1:0]   load_sum_r;
  logic [JOBS:0][SUM_W-1:0]   upper_sum_r;
  logic [JOBS:0][SUM_W-1:0]   term_sum_r;
  logic [JOBS:0][SUM_W-1:0]   take_sum_r;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      upper[j] = term_r[j] + take_term[j];
    end
  end

  assign load_sum_r[0]  = '0;
  assign upper_sum_r[0] = '0;
  assign term_sum_r[0]  = '0;
  assign take_sum_r[0]  = '0;

  always_ff @(posedge i_clk) begin
    if (32'(index_r) < JOBS) begin
      index_r <= index_r + INDEX_W'(1);
    end
    for (int k = 1; k <= JOBS; k++) begin
      load_sum_r[k]  <= load_sum_r[k-1] + next_term[k-1];
      upper_sum_r[k] <= upper_sum_r[k-1] + upper[k-1];
      term_sum_r[k]  <= term_sum_r[k-1] + term_r[k-1];
      take_sum_r[k]  <= take_sum_r[k-1] + take_term[k-1];
    end
  end

`ifdef FORMAL
  // Stage k is checked from cycle k on, so its step uses stage k-1 of the
  // cycle before and one more term. One query over the whole chain does not
  // finish at 16 jobs.
  always_comb begin
    assume (term_bounded);
    assert (32'(index_r) <= JOBS);
    for (int k = 0; k <= JOBS; k++) begin
      if (32'(index_r) >= k) begin
        assert (upper_sum_r[k] <= SUM_W'(k * 2 * ((1 << SCH_WEIGHT_W) - 1)));
        assert (load_sum_r[k] <= upper_sum_r[k]);
        assert (upper_sum_r[k] == term_sum_r[k] + take_sum_r[k]);
        assert (take_sum_r[k] == ((32'(take_job_r) < k) ? take_weight : '0));
      end
    end
    if (32'(index_r) == JOBS) begin
      assert (load_sum_r[JOBS] <= term_sum_r[JOBS] + take_weight);
    end
  end
`endif

endmodule
