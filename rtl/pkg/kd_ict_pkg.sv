// =============================================================================
// kd_ict_pkg.sv : interconnect test engine widths, offsets and codes
// =============================================================================

package kd_ict_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ICT_P_MIN       = 2;
  localparam int unsigned ICT_P_MAX       = 12;
  localparam int unsigned ICT_P_W         = 4;
  localparam int unsigned ICT_CODE_W      = ICT_P_MAX;
  localparam int unsigned ICT_BEAT_LANES  = 8;
  localparam int unsigned ICT_BEAT_W      = $clog2(ICT_BEAT_LANES);
  localparam int unsigned ICT_WORDS       = D2D_LANES / ICT_BEAT_LANES;
  localparam int unsigned ICT_WORD_AW     = $clog2(ICT_WORDS);
  localparam int unsigned ICT_WORD_W      = ICT_BEAT_LANES * ICT_CODE_W;
  localparam int unsigned ICT_ENTRY_W     = $clog2(ICT_GROUP_LANES);
  localparam int unsigned ICT_CNT_W       = ICT_ENTRY_W + 1;
  localparam int unsigned ICT_VEC_MAX     = ICT_P_MAX + ICT_GROUP_LANES + 1;
  localparam int unsigned ICT_VEC_W       = $clog2(ICT_VEC_MAX + 1);
  localparam int unsigned ICT_N_W         = $clog2(D2D_FUNC_LANES + 1);
  localparam int unsigned ICT_S_W         = $clog2(D2D_SPARE_LANES + 1);
  localparam int unsigned ICT_SPARE_IDX_W = $clog2(D2D_SPARE_LANES);
  localparam int unsigned ICT_SETTLE_W    = 16;
  localparam int unsigned ICT_SETTLE_MIN  = 3;
  localparam int unsigned ICT_SETTLE_RST  = 8;
  localparam int unsigned ICT_N_RST       = D2D_FUNC_LANES;
  localparam int unsigned ICT_N_MIN       = 2;
  localparam int unsigned ICT_CHUNK_W     = 32;
  localparam int unsigned ICT_CHUNKS      = (D2D_LANES + ICT_CHUNK_W - 1) / ICT_CHUNK_W;
  localparam int unsigned ICT_CHUNK_AW    = $clog2(ICT_CHUNKS);
  localparam int unsigned ICT_CHUNK_BW    = $clog2(ICT_CHUNK_W);

  // Refinement key: class and captured bit
  localparam int unsigned ICT_KEY_W       = ICT_ENTRY_W + 1;
  localparam int unsigned ICT_KEYS        = 2 * ICT_GROUP_LANES;

  // Largest T reached by p bits, C(p, floor(p/2)), for p = 0 .. ICT_P_MAX
  localparam int unsigned ICT_BINOM [ICT_P_MAX+1] = '{
    1, 1, 2, 3, 6, 10, 20, 35, 70, 126, 252, 462, 924
  };

  // ===========================================================================
  // Register offsets (BLOCK_ICT)
  // ===========================================================================
  localparam logic [REG_OFFSET_W-1:0] ICT_CTRL      = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] ICT_STATUS    = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] ICT_CONFIG    = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] ICT_SETTLE    = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] ICT_VECTORS   = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] ICT_P         = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] ICT_GROUPS    = 8'h18;
  localparam logic [REG_OFFSET_W-1:0] ICT_KMAX      = 8'h1C;
  localparam logic [REG_OFFSET_W-1:0] ICT_COUNTS    = 8'h20;
  localparam logic [REG_OFFSET_W-1:0] ICT_RES_ADDR  = 8'h24;
  localparam logic [REG_OFFSET_W-1:0] ICT_RES_DATA  = 8'h28;
  localparam logic [REG_OFFSET_W-1:0] ICT_RES_AUX   = 8'h2C;
  localparam logic [REG_OFFSET_W-1:0] ICT_LANE_ADDR = 8'h30;
  localparam logic [REG_OFFSET_W-1:0] ICT_LANE_DATA = 8'h34;
  localparam logic [REG_OFFSET_W-1:0] ICT_REMAP0    = 8'h40;
  localparam logic [REG_OFFSET_W-1:0] ICT_REMAP_END = 8'h7C;

  // CTRL
  localparam int unsigned ICT_CTRL_START_BIT = 0;
  localparam int unsigned ICT_CTRL_ABORT_BIT = 1;

  // STATUS
  localparam int unsigned ICT_ST_BUSY_BIT     = 0;
  localparam int unsigned ICT_ST_DONE_BIT     = 1;
  localparam int unsigned ICT_ST_FAIL_BIT     = 2;
  localparam int unsigned ICT_ST_TOO_MANY_BIT = 3;
  localparam int unsigned ICT_ST_UNREP_BIT    = 4;
  localparam int unsigned ICT_ST_ABORTED_BIT  = 5;

  // CONFIG
  localparam int unsigned ICT_CFG_N_LSB    = 0;
  localparam int unsigned ICT_CFG_S_LSB    = 16;
  localparam int unsigned ICT_CFG_DOM_BIT  = 24;
  localparam int unsigned ICT_CFG_OPEN_BIT = 25;

  // COUNTS
  localparam int unsigned ICT_CNT_FAULTY_LSB = 0;
  localparam int unsigned ICT_CNT_SHORTS_LSB = 8;
  localparam int unsigned ICT_CNT_OPENS_LSB  = 16;
  localparam int unsigned ICT_CNT_UNCL_LSB   = 24;

  // RES_DATA
  localparam int unsigned ICT_RES_LANE_LSB  = 0;
  localparam int unsigned ICT_RES_KIND_LSB  = 12;
  localparam int unsigned ICT_RES_SHORT_LSB = 16;
  localparam int unsigned ICT_RES_LEVEL_BIT = 24;
  localparam int unsigned ICT_RES_STUCK_BIT = 25;
  localparam int unsigned ICT_RES_VALID_BIT = 31;

  // RES_AUX
  localparam int unsigned ICT_AUX_RESP_LSB   = 0;
  localparam int unsigned ICT_AUX_GROUP_LSB  = 16;
  localparam int unsigned ICT_AUX_MEMBER_LSB = 24;

  // LANE_DATA
  localparam int unsigned ICT_LD_CODE_LSB = 0;
  localparam int unsigned ICT_LD_RESP_LSB = 16;

  // REMAPi
  localparam int unsigned ICT_REMAP_VALID_BIT = 31;

  // ===========================================================================
  // Codes
  // ===========================================================================
  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_SHORT = 2'd1,
    KIND_OPEN  = 2'd2,
    KIND_UNCL  = 2'd3
  } ict_kind_e;

  // Table passes started by the sequencer
  typedef enum logic [2:0] {
    PASS_GROUP = 3'd0,
    PASS_SWEEP = 3'd1,
    PASS_COUNT = 3'd2,
    PASS_KIND  = 3'd3,
    PASS_REMAP = 3'd4
  } ict_pass_e;

  typedef enum logic {
    DOM_WIRED_OR  = 1'b0,
    DOM_WIRED_AND = 1'b1
  } ict_dom_e;

  // Run configuration, held stable while busy
  typedef struct packed {
    logic [ICT_N_W-1:0]      n;
    logic [ICT_S_W-1:0]      s;
    ict_dom_e                dom;
    logic                    open_value;
    logic [ICT_SETTLE_W-1:0] settle;
  } ict_cfg_t;

  // One classified table entry as the register window sees it
  typedef struct packed {
    logic [D2D_LANE_W-1:0]  lane;
    ict_kind_e              kind;
    logic [ICT_ENTRY_W-1:0] short_id;
    logic                   level;
    logic [ICT_CODE_W-1:0]  resp;
    logic [ICT_ENTRY_W-1:0] group;
    logic [ICT_ENTRY_W-1:0] member;
  } ict_entry_t;

  // Run results as the register window sees them
  typedef struct packed {
    logic                   busy;
    logic                   done;
    logic                   fail;
    logic                   too_many;
    logic                   unrepairable;
    logic                   aborted;
    logic [ICT_VEC_W-1:0]   vectors;
    logic [ICT_P_W-1:0]     p;
    logic [ICT_CNT_W-1:0]   groups;
    logic [ICT_CNT_W-1:0]   kmax;
    logic [ICT_CNT_W-1:0]   faulty;
    logic [ICT_CNT_W-1:0]   shorts;
    logic [ICT_CNT_W-1:0]   opens;
    logic [ICT_CNT_W-1:0]   uncl;
  } ict_result_t;

endpackage
