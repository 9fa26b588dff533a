// =============================================================================
// kd_mbist_ctrl_verdict.sv : Collar start acknowledge and pass report
// =============================================================================

module kd_mbist_ctrl_verdict (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,

  // Run controller
  input  logic                                                              i_clear,
  input  logic                                                              i_waiting,
  input  logic [kd_mbist_pkg::WAIT_W-1:0]                                   i_wait_count,

  // Fail return aligned with its tag
  input  logic                                                              i_run_start,
  input  logic                                                              i_run_end,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mfail,

  // Verdict
  output logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              o_acked,
  output logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              o_awaiting,
  output logic                                                              o_all_reported,
  output logic                                                              o_late
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  logic [COLLARS_PER_MBIST-1:0]         acked_r;
  logic [COLLARS_PER_MBIST-1:0]         reported_r;
  logic                                 end_seen_r;
  logic                                 end_seen;

  // Reports count from the RUN_END slot of the fail return on
  assign end_seen       = end_seen_r || i_run_end;
  assign o_awaiting     = acked_r & ~reported_r & ~(end_seen ? i_mfail : '0);
  assign o_all_reported = end_seen && (o_awaiting == '0);
  assign o_late         = (i_wait_count == WAIT_W'(VERDICT_TIMEOUT + 1));
  assign o_acked        = acked_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_r    <= '0;
      reported_r <= '0;
      end_seen_r <= 1'b0;
    end else if (i_clear) begin
      acked_r    <= '0;
      reported_r <= '0;
      end_seen_r <= 1'b0;
    end else begin
      // A partial selection acknowledges over one slot per RUN_START
      if (i_run_start) begin
        acked_r <= acked_r | i_mfail;
      end
      if (i_waiting && end_seen) begin
        end_seen_r <= 1'b1;
        reported_r <= reported_r | i_mfail;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_verdict_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_waiting |-> (i_wait_count <= WAIT_W'(VERDICT_TIMEOUT + 1)));
`endif

endmodule
