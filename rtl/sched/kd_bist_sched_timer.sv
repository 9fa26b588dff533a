// =============================================================================
// kd_bist_sched_timer.sv : per-job timeout counters
// =============================================================================

module kd_bist_sched_timer
  import kd_pkg::*;
  import kd_sched_pkg::*;
#(
  parameter int unsigned JOBS = SCHED_JOBS
) (
  input  logic                                  i_clk,
  input  logic                                  i_rst_n,
  input  sched_job_t [JOBS-1:0]                 i_table,
  input  logic [SCH_TIMEOUT_W-1:0]              i_stop_timeout,
  input  logic [JOBS-1:0]                       i_load,
  input  logic [JOBS-1:0]                       i_stop,
  input  logic [JOBS-1:0]                       i_count_en,
  output logic [JOBS-1:0]                       o_expire
);

  // A counter holds its load value after the load and expires in the cycle
  // it reads 1. armed_r keeps the compare with zero off the expire path. The
  // count is read only while counting, which its load always precedes, so it
  // carries no reset.
  logic [JOBS-1:0][SCH_TIMEOUT_W-1:0] count_r;
  logic [JOBS-1:0][SCH_TIMEOUT_W-1:0] load_value;
  logic [JOBS-1:0]                    armed_r;

  // A stop of a job without its own timeout counts STOP_TIMEOUT
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      load_value[j] = (i_stop[j] && (i_table[j].timeout == '0)) ? i_stop_timeout
                                                                 : i_table[j].timeout;
      o_expire[j]   = i_rst_n && i_count_en[j] && armed_r[j]
                      && (count_r[j] == SCH_TIMEOUT_W'(1));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < JOBS; j++) begin
      if (i_load[j]) begin
        count_r[j] <= load_value[j];
      end else if (i_count_en[j]) begin
        count_r[j] <= count_r[j] - SCH_TIMEOUT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      for (int j = 0; j < JOBS; j++) begin
        if (i_load[j]) begin
          armed_r[j] <= (load_value[j] != '0);
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar j = 0; j < JOBS; j++) begin : g_assert
    a_no_count_past_zero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_count_en[j] && armed_r[j] && !i_load[j]) |-> (count_r[j] != '0));
    a_stop_always_armed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stop[j] |-> i_load[j] && (load_value[j] != '0));
  end
`endif

endmodule
