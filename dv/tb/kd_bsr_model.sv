// =============================================================================
// kd_bsr_model.sv : pad-ring boundary register driven by kd_top's controls
// =============================================================================

module kd_bsr_model #(
  parameter int unsigned LEN = 24
) (
  input  logic i_tck,
  input  logic i_capture,
  input  logic i_shift,
  input  logic i_update,
  input  logic i_tdi,
  output logic o_tdo
);

  // Pin values seen by capture, set by the test
  logic [LEN-1:0]  pins     = '0;
  logic [LEN-1:0]  shift_r  = '0;
  logic [LEN-1:0]  update_r = '0;
  longint unsigned captures = 0;
  longint unsigned shifts   = 0;
  longint unsigned updates  = 0;

  always @(posedge i_tck) begin
    if (i_capture) begin
      shift_r  <= pins;
      captures <= captures + 1;
    end else if (i_shift) begin
      shift_r <= {i_tdi, shift_r[LEN-1:1]};
      shifts  <= shifts + 1;
    end
  end

  // Update cells load on the falling edge in Update-DR
  always @(negedge i_tck) begin
    if (i_update) begin
      update_r <= shift_r;
      updates  <= updates + 1;
    end
  end

  assign o_tdo = shift_r[0];

endmodule
