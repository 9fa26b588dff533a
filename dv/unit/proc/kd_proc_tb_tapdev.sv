// =============================================================================
// kd_proc_tb_tapdev.sv : 1149.1 device model with delayed TDO
// =============================================================================

module kd_proc_tb_tapdev
  import kd_pkg::*;
#(
  parameter int unsigned LONG_W = 77
) (
  input  logic i_clk,
  input  logic i_tck,
  input  logic i_tms,
  input  logic i_tdi,
  input  logic i_trst_n,
  output logic o_tdo
);

  localparam logic [3:0] IR_CAP    = 4'b0101;
  localparam logic [3:0] IR_BYPASS = 4'hF;
  localparam logic [3:0] IR_DR32   = 4'h1;
  localparam logic [3:0] IR_LONG   = 4'h2;

  // Test-visible state
  int unsigned       tdo_delay;
  logic [31:0]       dr32_capture;
  logic [31:0]       dr32_update;
  logic [LONG_W-1:0] long_capture;
  logic [LONG_W-1:0] long_update;
  int unsigned       rti_clocks;
  int unsigned       update_dr_count;
  int unsigned       trst_count;

  tap_state_e        state;
  logic [3:0]        ir;
  logic [3:0]        ir_sr;
  logic [LONG_W-1:0] dr_sr;
  logic              tdo_int;
  logic [511:0]      pipe;

  function automatic tap_state_e next_state(tap_state_e s, logic tms);
    case (s)
      TAP_TEST_LOGIC_RESET: return tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return tms ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        return tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  function automatic int unsigned dr_len();
    case (ir)
      IR_DR32: return 32;
      IR_LONG: return LONG_W;
      default: return 1;
    endcase
  endfunction

  initial begin
    tdo_delay       = 0;
    dr32_capture    = '0;
    long_capture    = '0;
    rti_clocks      = 0;
    update_dr_count = 0;
    trst_count      = 0;
  end

  // Rising edge: capture, shift, update, state change
  always @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state <= TAP_TEST_LOGIC_RESET;
      ir    <= IR_BYPASS;
      trst_count <= trst_count + 1;
    end else begin
      case (state)
        TAP_TEST_LOGIC_RESET: ir <= IR_BYPASS;
        TAP_RUN_TEST_IDLE:    rti_clocks <= rti_clocks + 1;
        TAP_CAPTURE_IR:       ir_sr <= IR_CAP;
        TAP_SHIFT_IR:         ir_sr <= {i_tdi, ir_sr[3:1]};
        TAP_UPDATE_IR:        ir <= ir_sr;
        TAP_CAPTURE_DR: begin
          case (ir)
            IR_DR32: dr_sr <= LONG_W'(dr32_capture);
            IR_LONG: dr_sr <= long_capture;
            default: dr_sr <= '0;
          endcase
        end
        TAP_SHIFT_DR: begin
          dr_sr <= dr_sr >> 1;
          dr_sr[dr_len()-1] <= i_tdi;
        end
        TAP_UPDATE_DR: begin
          update_dr_count <= update_dr_count + 1;
          if (ir == IR_DR32) dr32_update <= dr_sr[31:0];
          if (ir == IR_LONG) long_update <= dr_sr;
        end
        default: begin
        end
      endcase
      state <= next_state(state, i_tms);
    end
  end

  // Falling edge: TDO launch
  always @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_int <= 1'b1;
    end else if (state == TAP_SHIFT_DR) begin
      tdo_int <= dr_sr[0];
    end else if (state == TAP_SHIFT_IR) begin
      tdo_int <= ir_sr[0];
    end else begin
      tdo_int <= 1'b1;
    end
  end

  // Board round trip in i_clk cycles
  always @(posedge i_clk) begin
    pipe <= {pipe[510:0], tdo_int};
  end
  assign o_tdo = (tdo_delay == 0) ? tdo_int : pipe[tdo_delay-1];

endmodule
