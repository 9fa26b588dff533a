// =============================================================================
// kd_proc_pkg.sv : test processor registers, modes and internal types
// =============================================================================

package kd_proc_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Register offsets within BLOCK_PROC
  // ===========================================================================
  localparam logic [REG_OFFSET_W-1:0] PROC_CTRL      = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] PROC_STATUS    = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] PROC_ERR_PC    = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] PROC_PC        = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] PROC_FLAGS     = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] PROC_FSEL      = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] PROC_DEPTH     = 8'h18;
  localparam logic [REG_OFFSET_W-1:0] PROC_XCFG      = 8'h1C;
  localparam logic [REG_OFFSET_W-1:0] PROC_PROG_ADDR = 8'h20;
  localparam logic [REG_OFFSET_W-1:0] PROC_PROG_DATA = 8'h24;
  localparam logic [REG_OFFSET_W-1:0] PROC_CAP_ADDR  = 8'h28;
  localparam logic [REG_OFFSET_W-1:0] PROC_CAP_DATA  = 8'h2C;
  localparam logic [REG_OFFSET_W-1:0] PROC_CAP_WPTR  = 8'h30;
  localparam logic [REG_OFFSET_W-1:0] PROC_SYNC_TAG  = 8'h34;
  localparam logic [REG_OFFSET_W-1:0] PROC_SYNC      = 8'h38;
  localparam logic [REG_OFFSET_W-1:0] PROC_GPR0      = 8'h40;

  // CTRL fields
  localparam int unsigned CTRL_START_BIT = 0;
  localparam int unsigned CTRL_ABORT_BIT = 1;
  localparam int unsigned CTRL_PC_LSB    = 16;

  // STATUS fields
  localparam int unsigned STATUS_STATE_LSB = 0;
  localparam int unsigned STATUS_ERROR_LSB = 4;
  localparam int unsigned STATUS_HALT_LSB  = 16;

  // DEPTH fields
  localparam int unsigned DEPTH_LOOP_LSB = 0;
  localparam int unsigned DEPTH_CALL_LSB = 8;

  // XCFG fields, shared by the instruction operand and the register
  localparam int unsigned XCFG_DIV_LSB    = 0;
  localparam int unsigned XCFG_SAMPLE_LSB = 16;

  // SYNC register fields
  localparam int unsigned SYNC_OUT_LSB = 0;
  localparam int unsigned SYNC_IN_LSB  = 4;

  // ===========================================================================
  // Internal widths
  // ===========================================================================
  // One address bit beyond the SRAM so a run off the end is seen
  localparam int unsigned PC_W        = PROG_AW + 1;
  localparam int unsigned LOOP_PTR_W  = $clog2(LOOP_DEPTH + 1);
  localparam int unsigned CALL_PTR_W  = $clog2(CALL_DEPTH + 1);
  localparam int unsigned BIT_IDX_W   = $clog2(DATA_W);
  localparam int unsigned PERIOD_W    = XTCK_DIV_W;
  localparam int unsigned CHAIN_PORT_W = $clog2(NUM_CHAIN_PORTS);
  localparam int unsigned TARGET_W     = $bits(shift_target_e);
  localparam int unsigned STATE_W      = $bits(proc_status_e);
  localparam int unsigned ERROR_W      = $bits(proc_error_e);

  localparam logic [XTCK_DIV_W-1:0] XTCK_DIV_DEFAULT = XTCK_DIV_W'(XTCK_DIV_MIN);

  // SYNCO and SYNCW immediate fields
  localparam int unsigned SYNCO_VALUE_LSB  = 0;
  localparam int unsigned SYNCO_SELECT_LSB = 4;
  localparam int unsigned SYNCW_INDEX_LSB  = 0;
  localparam int unsigned SYNCW_LEVEL_BIT  = 4;
  localparam int unsigned SYNC_IDX_W       = $clog2(NUM_SYNC);

  // XTMS bit count field width
  localparam int unsigned XTMS_COUNT_W = 5;

  // JFS and JFC flag field in imm20
  localparam int unsigned JF_FLAG_LSB = 16;

  // ===========================================================================
  // Shift engine
  // ===========================================================================
  // What a burst of bits does on its target
  typedef enum logic [1:0] {
    SMODE_SHIFT = 2'd0,
    SMODE_TMS   = 2'd1,
    SMODE_CLOCK = 2'd2
  } shift_mode_e;

  // One chunk of program words; payload words use stim and last only
  typedef struct packed {
    logic              last;
    logic [DATA_W-1:0] stim;
    logic [DATA_W-1:0] expect_w;
    logic [DATA_W-1:0] mask;
  } chunk_t;

  localparam int unsigned CHUNK_W = $bits(chunk_t);
  localparam int unsigned CHUNK_FIFO_DEPTH = 4;

  // One bit handed to a target: data is TDI or scan in; tms is TMS on the
  // external target; sample asks for the unload bit
  typedef struct packed {
    logic data;
    logic tms;
    logic sample;
    logic scan;
  } tbit_t;

  // Stream modes of the program word reader
  typedef enum logic [1:0] {
    STREAM_PLAIN   = 2'd0,
    STREAM_COMPARE = 2'd1,
    STREAM_PAYLOAD = 2'd2
  } stream_mode_e;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Shared by the sequencer and the transfer block, which owns the bus and
  // network states
  typedef enum logic [4:0] {
    CS_IDLE,
    CS_FETCH,
    CS_DECODE,
    CS_EXEC,
    CS_WAIT,
    CS_SYNCW,
    CS_BUS_REQ,
    CS_BUS_RSP,
    CS_PREP_WORDS,
    CS_PREP_CHECK,
    CS_XFER,
    CS_ENQ,
    CS_SEND_REQ,
    CS_SEND_DATA,
    CS_NSYNC_TAG,
    CS_NSYNC_REQ,
    CS_NSYNC_DATA,
    CS_NSYNC_WAIT,
    CS_DRAIN
  } core_state_e;

endpackage
