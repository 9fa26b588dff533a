// =============================================================================
// kd_cov_tap.sv : TAP instruction cover points, locked and unlocked
// =============================================================================

module kd_cov_tap
  import kd_pkg::*;
(
  input  logic               i_tck,
  input  tap_state_e         i_state,
  input  logic [IR_W-1:0]    i_ir,
  input  logic               i_lock
);

  covergroup cg_tap_ir;
    cp_ir: coverpoint i_ir {
      bins extest      = {IR_EXTEST};
      bins sample      = {IR_SAMPLE};
      bins idcode      = {IR_IDCODE};
      bins clamp       = {IR_CLAMP};
      bins highz       = {IR_HIGHZ};
      bins regacc      = {IR_REGACC};
      bins bist_status = {IR_BIST_STATUS};
      bins bypass      = {IR_BYPASS};
      bins undefined   = {[5'h05:5'h07], [5'h0A:5'h1E]};
    }
    cp_lock: coverpoint i_lock {
      bins unlocked = {1'b0};
      bins locked   = {1'b1};
    }
    x_ir_lock: cross cp_ir, cp_lock;
  endgroup

  cg_tap_ir cg_tap_ir_inst = new();

  // One sample per data register scan
  always @(posedge i_tck) begin
    if (i_state == TAP_CAPTURE_DR) begin
      cg_tap_ir_inst.sample();
    end
  end

endmodule

bind kd_tap kd_cov_tap u_cov_tap (
  .i_tck   (i_tck),
  .i_state (state_r),
  .i_ir    (ir_r),
  .i_lock  (tck_lock)
);
