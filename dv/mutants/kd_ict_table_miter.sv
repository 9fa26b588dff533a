// =============================================================================
// kd_ict_table_miter.sv : table against its mutant, clear before first entry
// =============================================================================

module kd_ict_table_miter
  import kd_pkg::*;
  import kd_ict_pkg::*;
(
  input  logic                                          i_clk,
  input  logic                                          i_rst_n,
  input  logic                                          i_clear,
  input  logic                                          i_inv,
  input  logic [ICT_S_W-1:0]                            i_s,
  input  logic                                          i_add_valid,
  input  logic [D2D_LANE_W-1:0]                         i_add_lane,
  input  logic [ICT_CODE_W-1:0]                         i_add_resp,
  input  logic                                          i_add_seen0,
  input  logic                                          i_add_seen1,
  input  logic                                          i_cmd_valid,
  input  ict_pass_e                                     i_cmd,
  input  logic                                          i_drive,
  input  logic                                          i_store,
  input  logic [ICT_VEC_W-1:0]                          i_vec,
  input  logic                                          i_pick_bit,
  input  logic [ICT_ENTRY_W-1:0]                        i_rd_idx,
  output logic                                          o_bad
);

  logic [ICT_CNT_W-1:0]                          gold_count;
  logic                                          gold_cmd_ready;
  logic                                          gold_cmd_done;
  logic                                          gold_set_valid;
  logic [D2D_LANE_W-1:0]                         gold_set_lane;
  logic [D2D_LANE_W-1:0]                         gold_pick_lane;
  logic [ICT_CNT_W-1:0]                          gold_groups;
  logic [ICT_CNT_W-1:0]                          gold_kmax;
  logic [ICT_CNT_W-1:0]                          gold_shorts;
  logic [ICT_CNT_W-1:0]                          gold_opens;
  logic [ICT_CNT_W-1:0]                          gold_uncl;
  logic                                          gold_unrepairable;
  logic [D2D_SPARE_LANES-1:0]                    gold_remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]    gold_remap_lane;
  logic                                          gold_rd_valid;
  ict_entry_t                                    gold_rd_entry;

  logic [ICT_CNT_W-1:0]                          gate_count;
  logic                                          gate_cmd_ready;
  logic                                          gate_cmd_done;
  logic                                          gate_set_valid;
  logic [D2D_LANE_W-1:0]                         gate_set_lane;
  logic [D2D_LANE_W-1:0]                         gate_pick_lane;
  logic [ICT_CNT_W-1:0]                          gate_groups;
  logic [ICT_CNT_W-1:0]                          gate_kmax;
  logic [ICT_CNT_W-1:0]                          gate_shorts;
  logic [ICT_CNT_W-1:0]                          gate_opens;
  logic [ICT_CNT_W-1:0]                          gate_uncl;
  logic                                          gate_unrepairable;
  logic [D2D_SPARE_LANES-1:0]                    gate_remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]    gate_remap_lane;
  logic                                          gate_rd_valid;
  ict_entry_t                                    gate_rd_entry;

  kd_ict_table u_gold (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_inv          (i_inv),
    .i_s            (i_s),
    .i_add_valid    (i_add_valid),
    .i_add_lane     (i_add_lane),
    .i_add_resp     (i_add_resp),
    .i_add_seen0    (i_add_seen0),
    .i_add_seen1    (i_add_seen1),
    .i_cmd_valid    (i_cmd_valid),
    .i_cmd          (i_cmd),
    .i_drive        (i_drive),
    .i_store        (i_store),
    .i_vec          (i_vec),
    .i_pick_bit     (i_pick_bit),
    .i_rd_idx       (i_rd_idx),
    .o_count        (gold_count),
    .o_cmd_ready    (gold_cmd_ready),
    .o_cmd_done     (gold_cmd_done),
    .o_set_valid    (gold_set_valid),
    .o_set_lane     (gold_set_lane),
    .o_pick_lane    (gold_pick_lane),
    .o_groups       (gold_groups),
    .o_kmax         (gold_kmax),
    .o_shorts       (gold_shorts),
    .o_opens        (gold_opens),
    .o_uncl         (gold_uncl),
    .o_unrepairable (gold_unrepairable),
    .o_remap_valid  (gold_remap_valid),
    .o_remap_lane   (gold_remap_lane),
    .o_rd_valid     (gold_rd_valid),
    .o_rd_entry     (gold_rd_entry)
  );

  kd_ict_table_gate u_gate (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        (i_clear),
    .i_inv          (i_inv),
    .i_s            (i_s),
    .i_add_valid    (i_add_valid),
    .i_add_lane     (i_add_lane),
    .i_add_resp     (i_add_resp),
    .i_add_seen0    (i_add_seen0),
    .i_add_seen1    (i_add_seen1),
    .i_cmd_valid    (i_cmd_valid),
    .i_cmd          (i_cmd),
    .i_drive        (i_drive),
    .i_store        (i_store),
    .i_vec          (i_vec),
    .i_pick_bit     (i_pick_bit),
    .i_rd_idx       (i_rd_idx),
    .o_count        (gate_count),
    .o_cmd_ready    (gate_cmd_ready),
    .o_cmd_done     (gate_cmd_done),
    .o_set_valid    (gate_set_valid),
    .o_set_lane     (gate_set_lane),
    .o_pick_lane    (gate_pick_lane),
    .o_groups       (gate_groups),
    .o_kmax         (gate_kmax),
    .o_shorts       (gate_shorts),
    .o_opens        (gate_opens),
    .o_uncl         (gate_uncl),
    .o_unrepairable (gate_unrepairable),
    .o_remap_valid  (gate_remap_valid),
    .o_remap_lane   (gate_remap_lane),
    .o_rd_valid     (gate_rd_valid),
    .o_rd_entry     (gate_rd_entry)
  );

  // ===========================================================================
  // Environment: a clear between every reset and the next entry
  // ===========================================================================
  // Both copies start from the same state, so the environment is free until
  // the first reset. After a reset an entry before a clear breaks the
  // assumption, and the miter is silent from then on.
  logic pending_r;
  logic broken_r;
  logic broken;

  assign broken = broken_r || (i_rst_n && pending_r && !i_clear && i_add_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b1;
    end else if (i_clear) begin
      pending_r <= 1'b0;
    end
    broken_r <= broken;
  end

  // ===========================================================================
  // Outputs compared
  // ===========================================================================
  logic differ;

  assign differ = (
                 (gold_count != gate_count) ||
                 (gold_cmd_ready != gate_cmd_ready) ||
                 (gold_cmd_done != gate_cmd_done) ||
                 (gold_set_valid != gate_set_valid) ||
                 (gold_set_lane != gate_set_lane) ||
                 (gold_pick_lane != gate_pick_lane) ||
                 (gold_groups != gate_groups) ||
                 (gold_kmax != gate_kmax) ||
                 (gold_shorts != gate_shorts) ||
                 (gold_opens != gate_opens) ||
                 (gold_uncl != gate_uncl) ||
                 (gold_unrepairable != gate_unrepairable) ||
                 (gold_remap_valid != gate_remap_valid) ||
                 (gold_remap_lane != gate_remap_lane) ||
                 (gold_rd_valid != gate_rd_valid) ||
                 (gold_rd_entry != gate_rd_entry));

  assign o_bad = differ && !broken;

endmodule
