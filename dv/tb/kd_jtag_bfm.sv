// =============================================================================
// kd_jtag_bfm.sv : IEEE 1149.1 master, chain aware
// =============================================================================

module kd_jtag_bfm #(
  parameter int unsigned NUM_DEV  = 1,
  parameter int unsigned MAX_BITS = 256
) (
  output logic o_tck,
  output logic o_trst_n,
  output logic o_tms,
  output logic o_tdi,
  input  logic i_tdo
);

  import kd_pkg::*;
  import kd_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Configuration and state
  // ---------------------------------------------------------------------------
  realtime    half_period = 20.0ns;
  tap_state_e state       = TAP_TEST_LOGIC_RESET;
  longint     tck_count   = 0;

  // Instruction register length of each device, index 0 next to TDI
  int unsigned ir_len [NUM_DEV];

  initial begin
    o_tck    = 1'b0;
    o_trst_n = 1'b1;
    o_tms    = 1'b1;
    o_tdi    = 1'b0;
    for (int d = 0; d < NUM_DEV; d++) ir_len[d] = IR_W;
  end

  task automatic set_period(input realtime period);
    half_period = period / 2.0;
  endtask

  // ---------------------------------------------------------------------------
  // Operation server
  // ---------------------------------------------------------------------------
  // Every operation runs in the one process below, so callers hold only a
  // request and a wait, which keeps the simulator's inlined code small.
  typedef enum int unsigned {
    OP_CLOCK,
    OP_TRST,
    OP_GOTO,
    OP_SHIFT,
    OP_IR_RAW,
    OP_DR_RAW,
    OP_RISE,
    OP_FALL
  } jtag_op_e;

  jtag_op_e            req_op;
  bit                  req_pending = 1'b0;
  logic                req_tms;
  logic                req_tdi;
  int unsigned         req_len;
  int unsigned         req_count;
  tap_state_e          req_state;
  logic [MAX_BITS-1:0] req_vec;
  logic [MAX_BITS-1:0] rsp_vec;
  logic                rsp_tdo;

  task automatic run(input jtag_op_e op);
    req_op      = op;
    req_pending = 1'b1;
    wait (!req_pending);
  endtask

  // TMS and TDI change with the falling edge; TDO is read just before the
  // rising edge, where the device has held it since its falling edge.
  task automatic do_clock(input logic tms, input logic tdi, output logic tdo);
    o_tms = tms;
    o_tdi = tdi;
    #(half_period);
    tdo   = i_tdo;
    o_tck = 1'b1;
    state = tap_next(state, tms);
    tck_count++;
    #(half_period);
    o_tck = 1'b0;
  endtask

  task automatic do_goto(input tap_state_e target);
    logic [15:0] path;
    int unsigned len;
    logic        tdo;
    tap_path(state, target, path, len);
    for (int i = 0; i < int'(len); i++) do_clock(path[i], 1'b0, tdo);
    if (state != target) $fatal(1, "JTAG BFM: failed to reach %s", target.name());
  endtask

  // Shifts len bits from a Shift state; the last bit leaves with TMS high
  task automatic do_shift(input int unsigned len, input logic [MAX_BITS-1:0] tdi,
                          output logic [MAX_BITS-1:0] tdo);
    logic bit_out;
    tdo = '0;
    for (int i = 0; i < int'(len); i++) begin
      do_clock(i == int'(len) - 1, tdi[i], bit_out);
      tdo[i] = bit_out;
    end
  endtask

  initial begin
    logic tdo;
    forever begin
      wait (req_pending);
      case (req_op)
        OP_CLOCK: begin
          for (int unsigned i = 0; i < req_count; i++) do_clock(req_tms, req_tdi, tdo);
          rsp_tdo = tdo;
        end
        OP_TRST: begin
          o_trst_n = 1'b0;
          o_tms    = 1'b1;
          #(4 * half_period);
          o_trst_n = 1'b1;
          #(2 * half_period);
          state = TAP_TEST_LOGIC_RESET;
          // The first two edges after release are held in Test-Logic-Reset
          for (int i = 0; i < 3; i++) do_clock(1'b1, 1'b0, tdo);
        end
        // Half cycles, for tests that look between the two edges
        OP_RISE: begin
          o_tms = req_tms;
          o_tdi = req_tdi;
          #(half_period);
          rsp_tdo = i_tdo;
          o_tck   = 1'b1;
          state   = tap_next(state, req_tms);
          tck_count++;
        end
        OP_FALL: begin
          #(half_period);
          o_tck = 1'b0;
        end
        OP_GOTO:  do_goto(req_state);
        OP_SHIFT: do_shift(req_len, req_vec, rsp_vec);
        OP_IR_RAW, OP_DR_RAW: begin
          do_goto((req_op == OP_IR_RAW) ? TAP_SHIFT_IR : TAP_SHIFT_DR);
          do_shift(req_len, req_vec, rsp_vec);
          do_goto((req_op == OP_IR_RAW) ? TAP_UPDATE_IR : TAP_UPDATE_DR);
          do_goto(req_state);
        end
        default: $fatal(1, "JTAG BFM: unknown operation");
      endcase
      req_pending = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Basic operations
  // ---------------------------------------------------------------------------
  task automatic clock(input logic tms, input logic tdi, output logic tdo);
    req_tms   = tms;
    req_tdi   = tdi;
    req_count = 1;
    run(OP_CLOCK);
    tdo = rsp_tdo;
  endtask

  task automatic clock_n(input logic tms, input int unsigned n);
    req_tms   = tms;
    req_tdi   = 1'b0;
    req_count = n;
    if (n > 0) run(OP_CLOCK);
  endtask

  // Rising edge after half a period with TMS and TDI set; TCK stays high
  task automatic rise(input logic tms, input logic tdi, output logic tdo);
    req_tms = tms;
    req_tdi = tdi;
    run(OP_RISE);
    tdo = rsp_tdo;
  endtask

  // Falling edge half a period later; ends a cycle begun by rise
  task automatic fall();
    run(OP_FALL);
  endtask

  task automatic trst_reset();
    run(OP_TRST);
  endtask

  // Puts the model back in step after a reset the BFM did not drive
  task automatic assume_reset();
    state = TAP_TEST_LOGIC_RESET;
    clock_n(1'b1, 3);
  endtask

  task automatic tlr_reset();
    clock_n(1'b1, 5);
    if (state != TAP_TEST_LOGIC_RESET) $fatal(1, "JTAG BFM: TLR model broken");
  endtask

  task automatic goto_state(input tap_state_e target);
    req_state = target;
    run(OP_GOTO);
  endtask

  task automatic shift_bits(input int unsigned len, input logic [MAX_BITS-1:0] tdi,
                            output logic [MAX_BITS-1:0] tdo);
    req_len = len;
    req_vec = tdi;
    run(OP_SHIFT);
    tdo = rsp_vec;
  endtask

  // Raw scans of the whole chain, ending in end_state
  task automatic ir_scan_raw(input int unsigned len, input logic [MAX_BITS-1:0] tdi,
                             output logic [MAX_BITS-1:0] tdo,
                             input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    req_len   = len;
    req_vec   = tdi;
    req_state = end_state;
    run(OP_IR_RAW);
    tdo = rsp_vec;
  endtask

  task automatic dr_scan_raw(input int unsigned len, input logic [MAX_BITS-1:0] tdi,
                             output logic [MAX_BITS-1:0] tdo,
                             input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    req_len   = len;
    req_vec   = tdi;
    req_state = end_state;
    run(OP_DR_RAW);
    tdo = rsp_vec;
  endtask

  // Stays in Run-Test/Idle for n TCKs
  task automatic idle(input int unsigned n);
    goto_state(TAP_RUN_TEST_IDLE);
    clock_n(1'b0, n);
  endtask

  // ---------------------------------------------------------------------------
  // Chain-aware scans
  // ---------------------------------------------------------------------------
  // Device 0 is next to TDI. Its bits are shifted last and leave TDO last.
  function automatic int unsigned ir_offset(input int unsigned dev);
    int unsigned off = 0;
    for (int d = NUM_DEV - 1; d > int'(dev); d--) off += ir_len[d];
    return off;
  endfunction

  function automatic int unsigned ir_total();
    int unsigned tot = 0;
    for (int d = 0; d < NUM_DEV; d++) tot += ir_len[d];
    return tot;
  endfunction

  // Loads ir[d] into every device d; returns the captured IR of each
  task automatic ir_scan_all(input logic [NUM_DEV-1:0][7:0] ir,
                             output logic [NUM_DEV-1:0][7:0] captured);
    logic [MAX_BITS-1:0] tdi = '0;
    logic [MAX_BITS-1:0] tdo;
    for (int d = 0; d < NUM_DEV; d++)
      for (int b = 0; b < int'(ir_len[d]); b++) tdi[ir_offset(d) + b] = ir[d][b];
    ir_scan_raw(ir_total(), tdi, tdo);
    for (int d = 0; d < NUM_DEV; d++) begin
      captured[d] = '0;
      for (int b = 0; b < int'(ir_len[d]); b++) captured[d][b] = tdo[ir_offset(d) + b];
    end
  endtask

  // Loads ir into device dev and BYPASS into the others
  task automatic ir_scan(input int unsigned dev, input logic [7:0] ir,
                         output logic [7:0] captured);
    logic [NUM_DEV-1:0][7:0] irs;
    logic [NUM_DEV-1:0][7:0] caps;
    for (int d = 0; d < NUM_DEV; d++) irs[d] = 8'hFF;
    irs[dev] = ir;
    ir_scan_all(irs, caps);
    captured = caps[dev];
  endtask

  // DR scan of len bits on device dev; every other device holds BYPASS
  task automatic dr_scan(input int unsigned dev, input int unsigned len,
                         input logic [MAX_BITS-1:0] tdi, output logic [MAX_BITS-1:0] tdo,
                         input tap_state_e end_state = TAP_RUN_TEST_IDLE);
    int unsigned pre = NUM_DEV - 1 - dev;
    logic [MAX_BITS-1:0] tdi_all;
    logic [MAX_BITS-1:0] tdo_all;
    if (len + NUM_DEV - 1 > MAX_BITS) $fatal(1, "JTAG BFM: scan of %0d bits too long", len);
    tdi_all = tdi << pre;
    dr_scan_raw(len + NUM_DEV - 1, tdi_all, tdo_all, end_state);
    tdo = (tdo_all >> pre) & ((MAX_BITS'(1) << len) - 1);
  endtask

endmodule
