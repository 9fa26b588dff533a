// =============================================================================
// kd_ict.sv : die-to-die interconnect test engine, algorithm A2
// =============================================================================

module kd_ict
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                                         i_clk,
  input  logic                                         i_rst_n,
  input  logic                                         i_lock,

  // Register slave
  input  logic                                         i_reg_valid,
  input  reg_req_t                                     i_reg_req,
  output logic                                         o_reg_rsp_valid,
  output reg_rsp_t                                     o_reg_rsp,

  // Die-to-die lanes
  output logic [D2D_LANES-1:0]                         o_d2d_tx,
  output logic                                         o_d2d_test_en,
  input  logic [D2D_LANES-1:0]                         i_d2d_rx,
  output logic [D2D_SPARE_LANES-1:0]                   o_d2d_remap_valid,
  output logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]   o_d2d_remap_lane,

  // BIST status
  output logic                                         o_done,
  output logic                                         o_fail,
  output logic                                         o_irq_done,

  // BIST scheduler
  input  logic                                         i_sched_start_valid,
  output logic                                         o_sched_start_ready,
  input  logic                                         i_sched_abort,
  output logic                                         o_sched_end,
  output eng_end_e                                     o_sched_end_result,
  input  logic                                         i_sched_own
);

  ict_cfg_t                 cfg;
  logic                     start;
  logic                     abort;
  ict_result_t              result;
  logic                     lane_rd;
  logic [D2D_LANE_W-1:0]    lane_rd_lane;
  logic [ICT_CODE_W-1:0]    lane_rd_code;
  logic [ICT_CODE_W-1:0]    lane_rd_resp;
  logic [ICT_ENTRY_W-1:0]   res_rd_idx;
  logic                     res_rd_valid;
  ict_entry_t               res_rd_entry;
  logic                     run_end;
  logic                     sched_run;

  kd_ict_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (o_reg_rsp_valid),
    .o_reg_rsp       (o_reg_rsp),
    .o_cfg           (cfg),
    .o_start         (start),
    .o_abort         (abort),
    .o_sched_run     (sched_run),
    .i_result        (result),
    .o_lane_rd       (lane_rd),
    .o_lane_rd_lane  (lane_rd_lane),
    .i_lane_rd_code  (lane_rd_code),
    .i_lane_rd_resp  (lane_rd_resp),
    .o_res_rd_idx    (res_rd_idx),
    .i_res_rd_valid  (res_rd_valid),
    .i_res_rd_entry  (res_rd_entry),
    .i_remap_valid   (o_d2d_remap_valid),
    .i_remap_lane    (o_d2d_remap_lane),
    .i_run_end           (run_end),
    .i_sched_start_valid (i_sched_start_valid),
    .o_sched_start_ready (o_sched_start_ready),
    .i_sched_abort       (i_sched_abort),
    .o_sched_end         (o_sched_end),
    .o_sched_end_result  (o_sched_end_result),
    .i_sched_own         (i_sched_own)
  );

  kd_ict_seq u_seq (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_cfg             (cfg),
    .i_start           (start),
    .i_abort           (abort),
    .i_sched_run       (sched_run),
    .o_result          (result),
    .i_lane_rd         (lane_rd),
    .i_lane_rd_lane    (lane_rd_lane),
    .o_lane_rd_code    (lane_rd_code),
    .o_lane_rd_resp    (lane_rd_resp),
    .i_res_rd_idx      (res_rd_idx),
    .o_res_rd_valid    (res_rd_valid),
    .o_res_rd_entry    (res_rd_entry),
    .o_d2d_tx          (o_d2d_tx),
    .o_d2d_test_en     (o_d2d_test_en),
    .i_d2d_rx          (i_d2d_rx),
    .o_d2d_remap_valid (o_d2d_remap_valid),
    .o_d2d_remap_lane  (o_d2d_remap_lane),
    .o_done            (o_done),
    .o_fail            (o_fail),
    .o_irq_done        (o_irq_done),
    .o_run_end         (run_end)
  );

endmodule
