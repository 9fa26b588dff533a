// =============================================================================
// kd_xtap_dev.sv : board-level 1149.1 device with a user register
// =============================================================================

module kd_xtap_dev #(
  parameter int unsigned  IR_LEN    = 4,
  parameter logic [31:0]  IDCODE    = 32'h1000_0001,
  parameter int unsigned  USER_LEN  = 37,
  parameter logic [7:0]   USER_CODE = 8'h5,
  parameter logic [63:0]  USER_XOR  = 64'h5A5A_0F0F_3C3C_9669
) (
  input  logic i_tck,
  input  logic i_trst_n,
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo
);

  import kd_pkg::*;
  import kd_ref_pkg::*;

  localparam logic [IR_LEN-1:0] IR_BYPASS_ALL = '1;
  localparam logic [IR_LEN-1:0] IR_IDCODE_DEV = IR_LEN'(2);
  localparam logic [IR_LEN-1:0] IR_USER_DEV   = IR_LEN'(USER_CODE);

  tap_state_e          state;
  logic [IR_LEN-1:0]   ir_shift;
  logic [IR_LEN-1:0]   ir;
  logic [63:0]         dr_shift;
  logic [63:0]         user_r;
  logic                tdo_next;

  // Observation counters for the tests
  longint unsigned     tck_count     = 0;
  longint unsigned     idle_tcks     = 0;
  longint unsigned     update_dr_cnt = 0;
  longint unsigned     trst_count    = 0;

  function automatic int unsigned dr_len();
    if (ir == IR_IDCODE_DEV) return 32;
    if (ir == IR_USER_DEV)   return USER_LEN;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Rising edge: state, capture and shift
  // ---------------------------------------------------------------------------
  always @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state    <= TAP_TEST_LOGIC_RESET;
      ir       <= IR_IDCODE_DEV;
      ir_shift <= '0;
      dr_shift <= '0;
      user_r   <= '0;
      trst_count <= trst_count + 1;
    end else begin
      tck_count <= tck_count + 1;
      if (state == TAP_RUN_TEST_IDLE) idle_tcks <= idle_tcks + 1;
      case (state)
        TAP_TEST_LOGIC_RESET: ir <= IR_IDCODE_DEV;
        TAP_CAPTURE_IR:       ir_shift <= IR_LEN'(1);
        TAP_SHIFT_IR:         ir_shift <= {i_tdi, ir_shift[IR_LEN-1:1]};
        TAP_UPDATE_IR:        ir <= ir_shift;
        TAP_CAPTURE_DR: begin
          if (ir == IR_IDCODE_DEV)    dr_shift <= 64'(IDCODE);
          else if (ir == IR_USER_DEV) dr_shift <= xdev_user_capture(user_r, USER_XOR, USER_LEN);
          else                        dr_shift <= '0;
        end
        TAP_SHIFT_DR: begin
          dr_shift <= dr_shift >> 1;
          dr_shift[dr_len()-1] <= i_tdi;
        end
        TAP_UPDATE_DR: begin
          update_dr_cnt <= update_dr_cnt + 1;
          if (ir == IR_USER_DEV) user_r <= dr_shift & xdev_mask(USER_LEN);
        end
        default: ;
      endcase
      state <= tap_next(state, i_tms);
    end
  end

  // ---------------------------------------------------------------------------
  // Falling edge: TDO launch
  // ---------------------------------------------------------------------------
  always_comb begin
    tdo_next = 1'b1;
    if (state == TAP_SHIFT_IR) tdo_next = ir_shift[0];
    if (state == TAP_SHIFT_DR) tdo_next = dr_shift[0];
  end

  always @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) o_tdo <= 1'b1;
    else           o_tdo <= tdo_next;
  end

  initial o_tdo = 1'b1;

endmodule
