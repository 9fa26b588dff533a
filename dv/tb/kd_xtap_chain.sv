// =============================================================================
// kd_xtap_chain.sv : two board devices behind a programmable TDO delay
// =============================================================================

module kd_xtap_chain (
  input  logic i_tck,
  input  logic i_trst_n,
  input  logic i_tms,
  input  logic i_tdi,
  output logic o_tdo
);

  import kd_ref_pkg::*;

  // Board round trip from the master's TCK pin to TDO at the master's pin
  realtime board_delay = 0.0ns;

  logic tdo_mid;
  logic tdo_raw;

  kd_xtap_dev #(
    .IR_LEN    (XDEV0_IR_LEN),
    .IDCODE    (XDEV0_IDCODE),
    .USER_LEN  (XDEV0_USER_LEN),
    .USER_CODE (XDEV0_USER_CODE),
    .USER_XOR  (XDEV0_USER_XOR)
  ) u_dev0 (
    .i_tck    (i_tck),
    .i_trst_n (i_trst_n),
    .i_tms    (i_tms),
    .i_tdi    (i_tdi),
    .o_tdo    (tdo_mid)
  );

  kd_xtap_dev #(
    .IR_LEN    (XDEV1_IR_LEN),
    .IDCODE    (XDEV1_IDCODE),
    .USER_LEN  (XDEV1_USER_LEN),
    .USER_CODE (XDEV1_USER_CODE),
    .USER_XOR  (XDEV1_USER_XOR)
  ) u_dev1 (
    .i_tck    (i_tck),
    .i_trst_n (i_trst_n),
    .i_tms    (i_tms),
    .i_tdi    (tdo_mid),
    .o_tdo    (tdo_raw)
  );

  // Transport delay, so every edge arrives however close they are
  initial o_tdo = 1'b1;
  always @(tdo_raw) o_tdo <= #(board_delay) tdo_raw;

endmodule
