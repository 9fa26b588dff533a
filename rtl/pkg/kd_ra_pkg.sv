// =============================================================================
// kd_ra_pkg.sv : redundancy analyser widths, codes and states
// =============================================================================

package kd_ra_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Failing-bit list of one read
  // ===========================================================================
  localparam int unsigned RA_LIST_K     = 4;
  localparam int unsigned RA_LIST_IDX_W = $clog2(RA_LIST_K);
  localparam int unsigned RA_CNT_W      = 3;
  localparam int unsigned RA_CNT_MANY   = RA_LIST_K + 1;
  localparam int unsigned RA_LEAF_W     = 4;

  // ===========================================================================
  // Fail table
  // ===========================================================================
  localparam int unsigned RA_SLOT_W     = $clog2(RA_TABLE_DEPTH);
  localparam int unsigned RA_SLOT_CNT_W = $clog2(RA_TABLE_DEPTH + 1);
  localparam int unsigned RA_ROW_CNT_W  = $clog2(MAX_SPARE_ROWS + 1);
  localparam int unsigned RA_COL_CNT_W  = $clog2(MAX_SPARE_COLS + 1);
  localparam int unsigned RA_ROW_IDX_W  = $clog2(MAX_SPARE_ROWS);
  localparam int unsigned RA_COL_IDX_W  = (MAX_SPARE_COLS > 1) ? $clog2(MAX_SPARE_COLS) : 1;

  // ===========================================================================
  // Final allocation
  // ===========================================================================
  // Candidate lanes per evaluation cycle: choice 0 plus one per slot b
  localparam int unsigned RA_LANES      = RA_TABLE_DEPTH + 1;
  localparam int unsigned RA_GROUP      = 4;
  localparam int unsigned RA_GROUPS     = (RA_LANES + RA_GROUP - 1) / RA_GROUP;
  localparam int unsigned RA_COST_W     = $clog2(RA_TABLE_DEPTH + MAX_SPARE_COLS + 1);
  localparam int unsigned RA_LANE_W     = $clog2(RA_LANES);

  // Cycles from the i_finish cycle to o_done
  localparam int unsigned RA_LATENCY    = 28;

  typedef logic [RA_TABLE_DEPTH-1:0] ra_slot_vec_t;

  // Population count of a slot vector as a balanced adder tree
  function automatic logic [RA_SLOT_CNT_W-1:0] ra_count_slots(input ra_slot_vec_t vec);
    /* verilator no_inline_task */
    logic [RA_TABLE_DEPTH-1:0][RA_SLOT_CNT_W-1:0] level;
    int unsigned                                  width;
    for (int unsigned s = 0; s < RA_TABLE_DEPTH; s++) begin
      level[s] = RA_SLOT_CNT_W'(vec[s]);
    end
    width = RA_TABLE_DEPTH;
    while (width > 1) begin
      for (int unsigned s = 0; s < width / 2; s++) begin
        level[s] = level[2*s] + level[2*s+1];
      end
      if ((width % 2) != 0) begin
        level[width/2] = level[width-1];
      end
      width = (width + 1) / 2;
    end
    return level[0];
  endfunction

  // Lowest set slot, zero when none
  function automatic logic [RA_SLOT_W-1:0] ra_lowest_slot(input ra_slot_vec_t vec);
    /* verilator no_inline_task */
    logic [RA_SLOT_W-1:0] result;
    result = '0;
    for (int s = RA_TABLE_DEPTH - 1; s >= 0; s--) begin
      if (vec[s]) begin
        result = RA_SLOT_W'(s);
      end
    end
    return result;
  endfunction

  typedef enum logic [2:0] {
    RA_ST_RUN    = 3'd0,
    RA_ST_PREP   = 3'd1,
    RA_ST_LEAD   = 3'd2,
    RA_ST_EVAL   = 3'd3,
    RA_ST_REDUCE = 3'd4,
    RA_ST_RECORD = 3'd5,
    RA_ST_DONE   = 3'd6
  } ra_state_e;

  // Best choice of the final allocation
  typedef struct packed {
    logic                    ok;
    logic [RA_COST_W-1:0]    cost;
    logic [1:0]              ncols;
    logic [RA_SLOT_W-1:0]    slot_a;
    logic [RA_SLOT_W-1:0]    slot_b;
  } ra_choice_t;

endpackage
