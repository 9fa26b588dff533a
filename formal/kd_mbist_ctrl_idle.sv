// =============================================================================
// kd_mbist_ctrl_idle.sv : March controller with the scheduler idle
// =============================================================================

module kd_mbist_ctrl_idle (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,
  input  logic                                                              i_lock,

  // Register slave
  input  logic                                                              i_reg_valid,
  input  kd_pkg::reg_req_t                                                  i_reg_req,
  output logic                                                              o_reg_rsp_valid,
  output kd_pkg::reg_rsp_t                                                  o_reg_rsp,

  // Op bus and collar returns
  output kd_pkg::mop_t                                                      o_mop,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mfail,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mrb_valid,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0][kd_pkg::RB_W-1:0]            i_mrb_data,

  // Injection port of the fuse controller
  input  logic                                                              i_ext_mop_valid,
  output logic                                                              o_ext_mop_ready,
  input  kd_pkg::mop_t                                                      i_ext_mop,
  output logic                                                              o_ext_rb_valid,
  output logic [kd_pkg::DATA_W-1:0]                                         o_ext_rb_data,
  input  logic                                                              i_hold,

  // Status and events
  output logic                                                              o_done,
  output logic                                                              o_fail,
  output logic                                                              o_irq_done,
  output logic                                                              o_irq_fail
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  kd_pkg::reg_req_t reg_req;

  /* verilator lint_off UNUSEDSIGNAL */
  logic             sched_start_ready;
  logic             sched_end;
  eng_end_e         sched_end_result;
  /* verilator lint_on UNUSEDSIGNAL */

  // A request for MEM_SEL goes to the next, unaligned offset instead. Both
  // forms answer an unaligned offset with error, so MEM_SEL keeps its reset
  // value and the old form sees the same answer as for its unmapped 0x80.
  always_comb begin
    reg_req = i_reg_req;
    if (i_reg_req.addr[REG_OFFSET_W-1:0] == MB_MEM_SEL) begin
      reg_req.addr[0] = 1'b1;
    end
  end

  kd_mbist_ctrl u_ctrl (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_lock              (i_lock),
    .i_reg_valid         (i_reg_valid),
    .i_reg_req           (reg_req),
    .o_reg_rsp_valid     (o_reg_rsp_valid),
    .o_reg_rsp           (o_reg_rsp),
    .o_mop               (o_mop),
    .i_mfail             (i_mfail),
    .i_mrb_valid         (i_mrb_valid),
    .i_mrb_data          (i_mrb_data),
    .i_ext_mop_valid     (i_ext_mop_valid),
    .o_ext_mop_ready     (o_ext_mop_ready),
    .i_ext_mop           (i_ext_mop),
    .o_ext_rb_valid      (o_ext_rb_valid),
    .o_ext_rb_data       (o_ext_rb_data),
    .i_hold              (i_hold),
    .o_done              (o_done),
    .o_fail              (o_fail),
    .o_irq_done          (o_irq_done),
    .o_irq_fail          (o_irq_fail),
    .i_sched_start_valid (1'b0),
    .o_sched_start_ready (sched_start_ready),
    .i_sched_mem_sel     ('1),
    .i_sched_abort       (1'b0),
    .o_sched_end         (sched_end),
    .o_sched_end_result  (sched_end_result),
    .i_sched_own         (1'b0)
  );

  // ===========================================================================
  // Acknowledge lemma
  // ===========================================================================
  // The verdict block ORs the acknowledge mask over the RUN_START slots, where
  // the old form loaded it. Both agree while the mask is clear at every
  // RUN_START slot. That holds from reset but is not inductive on the miter, so
  // it is proved on this wrapper alone and then assumed in the miter.
`ifdef KD_EQUIV_LEMMA_ASSERT
  always_comb begin
    if (u_ctrl.fail_tag.run_start) begin
      assert (u_ctrl.u_verdict.acked_r == '0);
    end
  end
`elsif KD_EQUIV_LEMMA_ASSUME
  always_comb begin
    if (u_ctrl.fail_tag.run_start) begin
      assume (u_ctrl.u_verdict.acked_r == '0);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_mem_sel : assert property (@(posedge i_clk)
    reg_req.addr[REG_OFFSET_W-1:0] != MB_MEM_SEL);
`endif

endmodule
