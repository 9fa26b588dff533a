// =============================================================================
// kd_mbist_ctrl_log.sv : March controller sticky fail mask and fail log
// =============================================================================

module kd_mbist_ctrl_log (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,

  // Fail return aligned with its tag
  /* verilator lint_off UNUSEDSIGNAL */
  // The run start and end flags of the tag serve the verdict block
  input  kd_mbist_pkg::mtag_t                                               i_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mfail,
  input  logic                                                              i_abort,
  output logic                                                              o_push,

  // Register side
  input  logic                                                              i_start,
  input  logic                                                              i_flush,
  input  logic                                                              i_pop,
  output logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              o_fail_mask,
  output logic                                                              o_valid,
  output kd_mbist_pkg::mlog_t                                               o_head,
  output logic [kd_mbist_pkg::MLOG_CNT_W-1:0]                               o_count,
  output logic [kd_pkg::DATA_W-1:0]                                         o_overflow
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  logic [COLLARS_PER_MBIST-1:0]         fail_mask_r;
  logic [DATA_W-1:0]                    log_ovf_r;
  logic                                 log_push;
  logic                                 log_ready;
  mlog_t                                log_in;

  // Reads of an aborted run are neither logged nor counted in the mask
  assign log_push = i_tag.read && (i_mfail != '0) && !i_abort;

  assign log_in.pass = i_tag.pass;
  assign log_in.elem = i_tag.elem;
  assign log_in.op   = i_tag.op;
  assign log_in.addr = i_tag.addr;
  assign log_in.mask = i_mfail;

  // ===========================================================================
  // Sticky mask and overflow count
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_mask_r <= '0;
      log_ovf_r   <= '0;
    end else begin
      if (i_start) begin
        fail_mask_r <= '0;
      end else if (i_tag.read && !i_abort) begin
        fail_mask_r <= fail_mask_r | i_mfail;
      end
      if (i_flush) begin
        log_ovf_r <= '0;
      end else if (log_push && !log_ready && (log_ovf_r != '1)) begin
        log_ovf_r <= log_ovf_r + DATA_W'(1);
      end
    end
  end

  // ===========================================================================
  // Log FIFO
  // ===========================================================================
  kd_fifo #(
    .WIDTH (MLOG_W),
    .DEPTH (MLOG_DEPTH)
  ) u_log (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (i_flush),
    .i_valid (log_push),
    .o_ready (log_ready),
    .i_data  (log_in),
    .o_valid (o_valid),
    .i_ready (i_pop),
    .o_data  (o_head),
    .o_count (o_count),
    /* verilator lint_off PINCONNECTEMPTY */
    // Lossy log needs only the ready
    .o_free  ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_push      = log_push;
  assign o_fail_mask = fail_mask_r;
  assign o_overflow  = log_ovf_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_log_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_count <= MLOG_CNT_W'(MLOG_DEPTH));
  a_pop_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pop |-> o_valid);
`endif

endmodule
