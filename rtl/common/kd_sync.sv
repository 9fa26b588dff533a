// =============================================================================
// kd_sync.sv : multi-flop synchronizer, the one clock-domain crossing cell
// =============================================================================

module kd_sync #(
  parameter int unsigned         WIDTH       = 1,
  parameter int unsigned         STAGES      = 2,
  parameter logic [WIDTH-1:0]    RESET_VALUE = '0,
  parameter bit                  ASYNC_RESET = 1'b0
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic [WIDTH-1:0] i_d,
  output logic [WIDTH-1:0] o_q
);

  // Each bit is synchronized on its own; a multi-bit value must be
  // quasi-static or Gray coded when it crosses.
  // A reset synchronizer's output is an asynchronous reset on the TCK side
  // and a synchronous one on i_clk. Verilator checks this per module, not
  // per instance, so the warning is waived here only.
  /* verilator lint_off SYNCASYNCNET */
  logic [STAGES-1:0][WIDTH-1:0] stage_r;
  /* verilator lint_on SYNCASYNCNET */

  if (ASYNC_RESET) begin : g_async
    // Reset synchronizers and the TCK side only: the reset must act while
    // the clock is stopped or before it runs.
    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        stage_r <= {STAGES{RESET_VALUE}};
      end else begin
        stage_r <= {stage_r[STAGES-2:0], i_d};
      end
    end
  end else begin : g_sync
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r <= {STAGES{RESET_VALUE}};
      end else begin
        stage_r <= {stage_r[STAGES-2:0], i_d};
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2) else $fatal(1, "kd_sync needs at least two stages");
  end
`endif

endmodule
