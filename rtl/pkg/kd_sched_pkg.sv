// =============================================================================
// kd_sched_pkg.sv : BIST scheduler job, register and packet codes
// =============================================================================

package kd_sched_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int unsigned SCH_KIND_W      = 3;
  localparam int unsigned SCH_TARGET_W    = 2;
  localparam int unsigned SCH_WEIGHT_W    = 16;
  localparam int unsigned SCH_LOAD_W      = SCH_WEIGHT_W + 1;
  localparam int unsigned SCH_TIMEOUT_W   = 32;
  localparam int unsigned SCH_CYCLE_W     = 32;
  localparam int unsigned SCH_STAGGER_W   = 10;
  localparam int unsigned SCH_STAGGER_MAX = 1023;
  localparam int unsigned SCH_BATCH_W     = 8;
  localparam int unsigned SCH_COUNT_W     = 5;
  localparam int unsigned SCH_STATE_W     = 4;

  // Admission: eligibility stage, then pick stage, then the offered request
  localparam int unsigned SCH_PICK_DELAY  = 2;
  localparam int unsigned SCH_MIN_SPACING = 3;

  // ===========================================================================
  // Jobs
  // ===========================================================================
  typedef enum logic [SCH_KIND_W-1:0] {
    KIND_NONE  = 3'd0,
    KIND_MARCH = 3'd1,
    KIND_ICT   = 3'd2,
    KIND_LBIST = 3'd3
  } sched_kind_e;

  typedef enum logic [SCH_STATE_W-1:0] {
    JOB_EMPTY     = 4'd0,
    JOB_IDLE      = 4'd1,
    JOB_PENDING   = 4'd2,
    JOB_RUNNING   = 4'd3,
    JOB_STOPPING  = 4'd4,
    JOB_PASSED    = 4'd8,
    JOB_FAILED    = 4'd9,
    JOB_ABORTED   = 4'd10,
    JOB_ERROR     = 4'd11,
    JOB_TIMED_OUT = 4'd12,
    JOB_LOST      = 4'd13,
    JOB_SKIPPED   = 4'd14,
    JOB_REFUSED   = 4'd15
  } sched_job_state_e;

  typedef enum logic [1:0] {
    BATCH_IDLE    = 2'd0,
    BATCH_RUNNING = 2'd1,
    BATCH_DONE    = 2'd2,
    BATCH_ABORTED = 2'd3
  } sched_batch_e;

  // One job table entry, as written through the window
  typedef struct packed {
    logic [SCH_KIND_W-1:0]     kind;
    logic [SCH_TARGET_W-1:0]   target;
    logic                      lb_continue;
    logic                      lb_compare;
    logic                      barrier;
    logic                      stop_on_fail;
    logic [NUM_EPS-1:0]        mask;
    logic [SCH_WEIGHT_W-1:0]   weight;
    logic [SCH_TIMEOUT_W-1:0]  timeout;
  } sched_job_t;

  // ===========================================================================
  // Register offsets within BLOCK_SCHED
  // ===========================================================================
  localparam logic [REG_OFFSET_W-1:0] SCH_CTRL        = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] SCH_STATUS      = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] SCH_COUNT_A     = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] SCH_COUNT_B     = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] SCH_BUDGET      = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] SCH_STAGGER     = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] SCH_LOAD        = 8'h18;
  localparam logic [REG_OFFSET_W-1:0] SCH_PEAK        = 8'h1C;
  localparam logic [REG_OFFSET_W-1:0] SCH_CYCLE       = 8'h20;
  localparam logic [REG_OFFSET_W-1:0] SCH_STATES_LO   = 8'h24;
  localparam logic [REG_OFFSET_W-1:0] SCH_STATES_HI   = 8'h28;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_SEL     = 8'h30;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_CTRL    = 8'h34;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_MASK    = 8'h38;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_WEIGHT  = 8'h3C;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_TIMEOUT = 8'h40;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_STATE   = 8'h44;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_START   = 8'h48;
  localparam logic [REG_OFFSET_W-1:0] SCH_JOB_END     = 8'h4C;
  localparam logic [REG_OFFSET_W-1:0] SCH_STOP_TIMEOUT = 8'h50;

  // Covers the longest logic BIST stop time, 1,620 cycles
  localparam int unsigned SCH_STOP_TIMEOUT_RESET = 4096;

  // CTRL commands
  localparam int unsigned SCH_CTRL_RUN_BIT     = 0;
  localparam int unsigned SCH_CTRL_ABORT_BIT   = 1;
  localparam int unsigned SCH_CTRL_RELEASE_BIT = 2;
  localparam int unsigned SCH_CTRL_W           = 3;

  // STATUS fields
  localparam int unsigned SCH_ST_BATCH_LSB     = 0;
  localparam int unsigned SCH_ST_BATCH_W       = 2;
  localparam int unsigned SCH_ST_FAIL_STOP_BIT = 2;
  localparam int unsigned SCH_ST_ERROR_BIT     = 3;
  localparam int unsigned SCH_ST_HELD_BIT      = 4;
  localparam int unsigned SCH_ST_BATCH_NUM_LSB = 8;

  // COUNT_A and COUNT_B: one count per byte
  localparam int unsigned SCH_COUNT_STRIDE     = 8;

  // STATES_LO and STATES_HI
  localparam int unsigned SCH_STATES_PER_WORD  = DATA_W / SCH_STATE_W;

  // JOB_CTRL fields
  localparam int unsigned SCH_JC_KIND_LSB      = 0;
  localparam int unsigned SCH_JC_TARGET_LSB    = 4;
  localparam int unsigned SCH_JC_CONTINUE_BIT  = 8;
  localparam int unsigned SCH_JC_COMPARE_BIT   = 9;
  localparam int unsigned SCH_JC_BARRIER_BIT   = 12;
  localparam int unsigned SCH_JC_STOP_BIT      = 13;
  localparam logic [DATA_W-1:0] SCH_JC_FIELDS  = 32'h0000_3337;

  // JOB_STATE fields
  localparam int unsigned SCH_JS_STATE_LSB     = 0;
  localparam int unsigned SCH_JS_HELD_BIT      = 4;
  localparam int unsigned SCH_JS_BATCH_LSB     = 8;

  // ===========================================================================
  // Logic BIST packets
  // ===========================================================================
  localparam int unsigned SCH_START_LEN = 4;
  localparam int unsigned SCH_STOP_LEN  = 2;
  localparam int unsigned SCH_READ_LEN  = 1;

  // READ tag word: mark in SCHED_TAG_BIT, batch, stop READ, job index
  localparam int unsigned SCH_TAG_JOB_LSB   = 0;
  localparam int unsigned SCH_TAG_STOP_BIT  = 4;
  localparam int unsigned SCH_TAG_BATCH_LSB = 8;

  typedef enum logic [2:0] {
    PB_IDLE,
    PB_CFG_REQ,
    PB_CFG_DATA,
    PB_READ_REQ,
    PB_READ_DATA
  } sched_pb_state_e;

  // Outcome of one endpoint's answer, and of a logic BIST job
  typedef struct packed {
    logic error;
    logic aborted;
    logic failed;
  } sched_lb_flags_t;

endpackage
