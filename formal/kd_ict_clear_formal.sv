// =============================================================================
// kd_ict_clear_formal.sv : table clear before the first entry harness
// =============================================================================

module kd_ict_clear_formal
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_lock,
  input  logic                   i_reg_valid,
  input  reg_req_t               i_reg_req,
  input  logic [D2D_LANES-1:0]   i_d2d_rx
);

  logic                                        reg_rsp_valid;
  reg_rsp_t                                    reg_rsp;
  logic [D2D_LANES-1:0]                        d2d_tx;
  logic                                        d2d_test_en;
  logic [D2D_SPARE_LANES-1:0]                  remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]  remap_lane;
  logic                                        done;
  logic                                        fail;
  logic                                        irq_done;

  kd_ict u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_reg_valid       (i_reg_valid),
    .i_reg_req         (i_reg_req),
    .o_reg_rsp_valid   (reg_rsp_valid),
    .o_reg_rsp         (reg_rsp),
    .o_d2d_tx          (d2d_tx),
    .o_d2d_test_en     (d2d_test_en),
    .i_d2d_rx          (i_d2d_rx),
    .o_d2d_remap_valid (remap_valid),
    .o_d2d_remap_lane  (remap_lane),
    .o_done            (done),
    .o_fail            (fail),
    .o_irq_done        (irq_done),
    .i_sched_start_valid (1'b0),
    .o_sched_start_ready (),
    .i_sched_abort       (1'b0),
    .o_sched_end         (),
    .o_sched_end_result  (),
    .i_sched_own         (1'b0)
  );

  // ===========================================================================
  // Clear owed since reset
  // ===========================================================================
  logic table_clear;
  logic table_add;
  logic pending_r;

  assign table_clear = u_dut.u_seq.tb_clear;
  assign table_add   = u_dut.u_seq.add_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b1;
    end else if (table_clear) begin
      pending_r <= 1'b0;
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (!init_r && i_rst_n && pending_r && !table_clear) begin
      assert (!table_add);
    end
  end

  // Inductive strengthening. The sequencer's state names are local to it,
  // so its idle state is compared by code (S_IDLE is the first, 0).
  always_comb begin
    if (!init_r && pending_r) begin
      assert (u_dut.u_seq.state_r == 4'd0);
      assert (!u_dut.u_seq.cmp_b_v_r);
      assert (!u_dut.u_seq.cmp_c_v_r);
    end
  end
`endif

endmodule
