// =============================================================================
// kd_mbist_pkg.sv : March controller registers, fields and collar codes
// =============================================================================

package kd_mbist_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Controller registers (byte offsets within BLOCK_MBIST0+c)
  // ===========================================================================
  localparam logic [REG_OFFSET_W-1:0] MB_CTRL      = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] MB_STATUS    = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] MB_MODE      = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] MB_PASSES    = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] MB_DEPTH     = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] MB_BG        = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] MB_NELEM     = 8'h18;
  localparam logic [REG_OFFSET_W-1:0] MB_FAIL_MASK = 8'h1C;
  localparam logic [REG_OFFSET_W-1:0] MB_LOG_TAG   = 8'h20;
  localparam logic [REG_OFFSET_W-1:0] MB_LOG_MASK  = 8'h24;
  localparam logic [REG_OFFSET_W-1:0] MB_LOG_POP   = 8'h28;
  localparam logic [REG_OFFSET_W-1:0] MB_LOG_OVF   = 8'h2C;
  localparam logic [REG_OFFSET_W-1:0] MB_RB_SEL    = 8'h30;
  localparam logic [REG_OFFSET_W-1:0] MB_RB_DATA   = 8'h34;
  localparam logic [REG_OFFSET_W-1:0] MB_LATE_MASK = 8'h38;
  localparam logic [REG_OFFSET_W-1:0] MB_UCODE0    = 8'h40;
  localparam logic [REG_OFFSET_W-1:0] MB_UCODE15   = 8'h7C;
  localparam logic [REG_OFFSET_W-1:0] MB_MEM_SEL   = 8'h80;

  // CTRL bits (write one to act)
  localparam int unsigned CTRL_START_BIT      = 0;
  localparam int unsigned CTRL_ABORT_BIT      = 1;
  localparam int unsigned CTRL_APPLY_BIT      = 2;
  localparam int unsigned CTRL_CLEAR_SOFT_BIT = 3;
  localparam int unsigned CTRL_CLEAR_LOG_BIT  = 4;

  // STATUS bits
  localparam int unsigned ST_RUNNING_BIT  = 0;
  localparam int unsigned ST_DONE_BIT     = 1;
  localparam int unsigned ST_FAIL_BIT     = 2;
  localparam int unsigned ST_ABORTED_BIT  = 3;
  localparam int unsigned ST_LOG_VALID_BIT = 4;
  localparam int unsigned ST_RB_BUSY_BIT  = 5;
  localparam int unsigned ST_LATE_BIT     = 6;
  localparam int unsigned ST_PASS_LSB     = 8;
  localparam int unsigned ST_LOG_COUNT_LSB = 16;

  // Field widths
  localparam int unsigned PASS_W      = 4;
  localparam int unsigned ELEM_IDX_W  = $clog2(MARCH_ELEMENTS);
  localparam int unsigned OP_IDX_W    = $clog2(MARCH_OPS);
  localparam int unsigned DEPTH_W     = MEM_ADDR_W + 1;
  localparam int unsigned NELEM_W     = ELEM_IDX_W + 1;
  localparam int unsigned MODE_W      = 2;
  localparam int unsigned BG_W        = 2;

  // Microcode element, the low bits of MB_UCODEn
  typedef struct packed {
    march_op_e [MARCH_OPS-1:0] ops;
    logic [OP_IDX_W-1:0]       last_op;
    march_order_e              order;
  } ucode_t;
  localparam int unsigned UCODE_W = $bits(ucode_t);

  // Tag carried beside each issued operation to the fail return
  typedef struct packed {
    logic                  read;
    logic                  run_start;
    logic                  run_end;
    logic [PASS_W-1:0]     pass;
    logic [ELEM_IDX_W-1:0] elem;
    logic [OP_IDX_W-1:0]   op;
    logic [MEM_ADDR_W-1:0] addr;
  } mtag_t;

  // Log entry
  typedef struct packed {
    logic [PASS_W-1:0]            pass;
    logic [ELEM_IDX_W-1:0]        elem;
    logic [OP_IDX_W-1:0]          op;
    logic [MEM_ADDR_W-1:0]        addr;
    logic [COLLARS_PER_MBIST-1:0] mask;
  } mlog_t;
  localparam int unsigned MLOG_W     = $bits(mlog_t);
  localparam int unsigned MLOG_CNT_W = $clog2(MLOG_DEPTH + 1);

  // LOG_TAG fields
  localparam int unsigned LOG_ADDR_LSB  = 0;
  localparam int unsigned LOG_OP_LSB    = 16;
  localparam int unsigned LOG_ELEM_LSB  = 20;
  localparam int unsigned LOG_PASS_LSB  = 24;
  localparam int unsigned LOG_VALID_BIT = 31;

  // RB_SEL fields
  localparam int unsigned RBSEL_INDEX_LSB   = 0;
  localparam int unsigned RBSEL_COLLAR_LSB  = 8;
  localparam int unsigned RBSEL_TIMEOUT_BIT = 16;

  // ===========================================================================
  // Timing
  // ===========================================================================
  // Verdict bound of the analyser after its finish pulse
  localparam int unsigned RA_VERDICT_CYCLES = 40;
  // Last cycle after RUN_END on the op bus in which a collar report counts
  localparam int unsigned VERDICT_TIMEOUT = MOP_FAIL_DELAY + RA_VERDICT_CYCLES + 4;
  // Gap after APPLY before the next RUN_START
  localparam int unsigned WAIT_APPLY   = 4;
  localparam int unsigned WAIT_W       = $clog2(VERDICT_TIMEOUT + 1);

  // RUN_START argument: bits 1:0 mode, bit 2 set on every pass after the first
  localparam int unsigned RUN_ARG_RETEST_BIT = 2;
  // Read-back: the last byte reaches the controller input register by then
  localparam int unsigned RB_TIMEOUT   = MOP_RB_DELAY_MAX + RB_BYTES + 4;
  localparam int unsigned RB_TIMER_W   = $clog2(RB_TIMEOUT + 1);

  // ===========================================================================
  // Collar
  // ===========================================================================
  // Cycles from i_mop to the SRAM request, and compare stages after alignment
  localparam int unsigned COLLAR_REQ_STAGES = 2;

  // RB_STATUS fields
  localparam int unsigned CST_FAIL_BIT       = 0;
  localparam int unsigned CST_RA_DONE_BIT    = 1;
  localparam int unsigned CST_UNREP_BIT      = 2;
  localparam int unsigned CST_TEST_BIT       = 3;
  localparam int unsigned CST_BLAME_BIT      = 4;
  localparam int unsigned CST_UNCHECKED_BIT  = 5;
  localparam int unsigned CST_ROWS_FREE_LSB  = 8;
  localparam int unsigned CST_ROWS_USED_LSB  = 12;
  localparam int unsigned CST_ROWS_RET_LSB   = 16;
  localparam int unsigned CST_COLS_FREE_LSB  = 20;
  localparam int unsigned CST_COLS_USED_LSB  = 24;
  localparam int unsigned CST_COLS_RET_LSB   = 28;
  localparam int unsigned SPARE_CNT_W        = 3;
  localparam int unsigned SPARE_COL_CNT_W    = 2;

  // RB_FIRST_ADDR and RB_FIRST_BITS fields
  localparam int unsigned FIRST_VALID_BIT = 31;
  localparam int unsigned FIRST_LO_LSB    = 0;
  localparam int unsigned FIRST_HI_LSB    = 8;

  // RB_GEOMETRY fields
  localparam int unsigned GEO_DEPTH_LSB = 0;
  localparam int unsigned GEO_WIDTH_LSB = 16;
  localparam int unsigned GEO_LAT_LSB   = 24;
  localparam int unsigned GEO_SROW_LSB  = 26;
  localparam int unsigned GEO_SCOL_LSB  = 29;

  // One spare of the repair register
  typedef struct packed {
    spare_state_e          state;
    spare_origin_e         origin;
    logic                  dirty;
    logic [MEM_ADDR_W-1:0] target;
  } spare_t;

endpackage
