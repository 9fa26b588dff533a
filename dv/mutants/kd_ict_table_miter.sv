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

  // ===========================================================================
  // The table and its copy
  // ===========================================================================
  // Both copies connect by .*, so a port added to the table stops the
  // elaboration until it is declared here. Add it to the compare as well.
  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    logic [ICT_CNT_W-1:0]                          o_count;
    logic                                          o_cmd_ready;
    logic                                          o_cmd_done;
    logic                                          o_set_valid;
    logic [D2D_LANE_W-1:0]                         o_set_lane;
    logic [D2D_LANE_W-1:0]                         o_pick_lane;
    logic [ICT_CNT_W-1:0]                          o_groups;
    logic [ICT_CNT_W-1:0]                          o_kmax;
    logic [ICT_CNT_W-1:0]                          o_shorts;
    logic [ICT_CNT_W-1:0]                          o_opens;
    logic [ICT_CNT_W-1:0]                          o_uncl;
    logic                                          o_unrepairable;
    logic [D2D_SPARE_LANES-1:0]                    o_remap_valid;
    logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]    o_remap_lane;
    logic                                          o_rd_valid;
    ict_entry_t                                    o_rd_entry;

    if (copy == 0) begin : g_gold
      kd_ict_table u_table (.*);
    end else begin : g_gate
      kd_ict_table_gate u_table (.*);
    end
  end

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
                 (g_copy[0].o_count != g_copy[1].o_count) ||
                 (g_copy[0].o_cmd_ready != g_copy[1].o_cmd_ready) ||
                 (g_copy[0].o_cmd_done != g_copy[1].o_cmd_done) ||
                 (g_copy[0].o_set_valid != g_copy[1].o_set_valid) ||
                 (g_copy[0].o_set_lane != g_copy[1].o_set_lane) ||
                 (g_copy[0].o_pick_lane != g_copy[1].o_pick_lane) ||
                 (g_copy[0].o_groups != g_copy[1].o_groups) ||
                 (g_copy[0].o_kmax != g_copy[1].o_kmax) ||
                 (g_copy[0].o_shorts != g_copy[1].o_shorts) ||
                 (g_copy[0].o_opens != g_copy[1].o_opens) ||
                 (g_copy[0].o_uncl != g_copy[1].o_uncl) ||
                 (g_copy[0].o_unrepairable != g_copy[1].o_unrepairable) ||
                 (g_copy[0].o_remap_valid != g_copy[1].o_remap_valid) ||
                 (g_copy[0].o_remap_lane != g_copy[1].o_remap_lane) ||
                 (g_copy[0].o_rd_valid != g_copy[1].o_rd_valid) ||
                 (g_copy[0].o_rd_entry != g_copy[1].o_rd_entry));

  assign o_bad = differ && !broken;

endmodule
