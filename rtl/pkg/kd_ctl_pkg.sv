// =============================================================================
// kd_ctl_pkg.sv : control path widths, states and helper functions
// =============================================================================

package kd_ctl_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Identification
  // ===========================================================================
  localparam int unsigned IDCODE_W     = 32;
  localparam int unsigned IDCODE_MFR_W = $bits(IDCODE_MFR_DEFAULT);

  function automatic logic [IDCODE_W-1:0] idcode_value(
      input logic [INSTANCE_W-1:0]   inst,
      input logic [IDCODE_MFR_W-1:0] mfr
  );
    return {IDCODE_VERSION, IDCODE_PART_HIGH, inst, mfr, 1'b1};
  endfunction

  // ===========================================================================
  // TAP
  // ===========================================================================
  localparam int unsigned REGACC_BUSY_BIT = REGACC_OVERRUN_BIT + 1;
  localparam int unsigned REGACC_STATUS_W = REGACC_DATA_LSB - REGACC_BUSY_BIT - 1;

  // IEEE 1149.1 state transition table
  function automatic tap_state_e tap_next(input tap_state_e state, input logic tms);
    tap_state_e nxt;
    nxt = TAP_TEST_LOGIC_RESET;
    case (state)
      TAP_TEST_LOGIC_RESET: nxt = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    nxt = tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   nxt = tms ? TAP_SELECT_IR_SCAN   : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       nxt = tms ? TAP_EXIT1_DR         : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         nxt = tms ? TAP_EXIT1_DR         : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         nxt = tms ? TAP_UPDATE_DR        : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         nxt = tms ? TAP_EXIT2_DR         : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         nxt = tms ? TAP_UPDATE_DR        : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        nxt = tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   nxt = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       nxt = tms ? TAP_EXIT1_IR         : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         nxt = tms ? TAP_EXIT1_IR         : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         nxt = tms ? TAP_UPDATE_IR        : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         nxt = tms ? TAP_EXIT2_IR         : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         nxt = tms ? TAP_UPDATE_IR        : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        nxt = tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
      default:              nxt = TAP_TEST_LOGIC_RESET;
    endcase
    return nxt;
  endfunction

  // Instruction in effect: undefined codes and locked codes become BYPASS
  function automatic ir_code_e ir_effective(input logic [IR_W-1:0] ir, input logic locked);
    ir_code_e eff;
    case (ir)
      IR_EXTEST, IR_SAMPLE, IR_CLAMP, IR_HIGHZ, IR_REGACC:
        eff = locked ? IR_BYPASS : ir_code_e'(ir);
      IR_IDCODE, IR_BIST_STATUS, IR_BYPASS:
        eff = ir_code_e'(ir);
      default:
        eff = IR_BYPASS;
    endcase
    return eff;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  localparam int unsigned NUM_BLOCKS = 11;
  localparam int unsigned BLOCK_W    = REG_ADDR_W - REG_OFFSET_W;
  localparam int unsigned ALIGN_W    = $clog2(STRB_W);

  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_DECODE,
    BUS_WAIT,
    BUS_RESP
  } bus_state_e;

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_REQ,
    APB_WAIT,
    APB_RESP
  } apb_state_e;

  typedef enum logic [1:0] {
    BRG_IDLE,
    BRG_REQ,
    BRG_WAIT
  } bridge_state_e;

  // Addresses reachable while locked
  function automatic logic lock_allows(input logic [REG_ADDR_W-1:0] addr);
    return (addr == {BLOCK_GLOBAL, GLB_ID}) ||
           (addr == {BLOCK_GLOBAL, GLB_LOCK}) ||
           (addr == {BLOCK_GLOBAL, GLB_BIST_PASS});
  endfunction

endpackage
