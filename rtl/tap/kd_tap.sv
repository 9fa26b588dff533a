// =============================================================================
// kd_tap.sv : IEEE 1149.1 TAP with REGACC crossing, TCK side
// =============================================================================

module kd_tap
  import kd_pkg::*;
  import kd_ctl_pkg::*;
#(
  parameter logic [IDCODE_MFR_W-1:0] MFR_ID = IDCODE_MFR_DEFAULT
) (
  input  logic                    i_tck,
  input  logic                    i_trst_n,
  input  logic                    i_por_n,
  input  logic                    i_rst_n,
  input  logic [INSTANCE_W-1:0]   i_instance,

  // JTAG pins
  input  logic                    i_tms,
  input  logic                    i_tdi,
  output logic                    o_tdo,
  output logic                    o_tdo_en,

  // Boundary register controls
  output logic                    o_bsr_capture,
  output logic                    o_bsr_shift,
  output logic                    o_bsr_update,
  output logic                    o_bsr_mode,
  output logic                    o_bsr_highz,
  output logic                    o_bsr_tdi,
  input  logic                    i_bsr_tdo,

  // From the i_clk domain
  input  logic                    i_lock,
  input  bist_status_t            i_bist_status,

  // REGACC crossing
  output logic                    o_req_tgl,
  output logic [REGACC_W-1:0]     o_req_word,
  input  logic                    i_ack_tgl,
  input  reg_rsp_t                i_ack_rsp
);

  // ===========================================================================
  // Resets and lock
  // ===========================================================================
  logic tap_rst_n;
  logic xing_rst_n;
  logic lock_rst_n;
  logic tck_lock;

  kd_rst_sync u_tap_rst_sync (
    .i_clk   (i_tck),
    .i_rst_n (i_trst_n & i_por_n),
    .o_rst_n (tap_rst_n)
  );

  // REGACC toggles are reset with the i_clk side, never by TRST (DR-4)
  kd_rst_sync u_xing_rst_sync (
    .i_clk   (i_tck),
    .i_rst_n (i_rst_n & i_por_n),
    .o_rst_n (xing_rst_n)
  );

  // Lock sets through the asynchronous reset, so no TCK edge is needed while
  // TCK is stopped
  assign lock_rst_n = !i_lock && tap_rst_n;

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b1),
    .ASYNC_RESET (1'b1)
  ) u_lock_sync (
    .i_clk   (i_tck),
    .i_rst_n (lock_rst_n),
    .i_d     (1'b0),
    .o_q     (tck_lock)
  );

  // ===========================================================================
  // State machine and instruction register
  // ===========================================================================
  tap_state_e       state_r;
  tap_state_e       state_nxt;
  logic [IR_W-1:0]  ir_sr_r;
  logic [IR_W-1:0]  ir_r;
  logic [IR_W-1:0]  ir_nxt;
  ir_code_e         ir_eff;
  ir_code_e         ir_open;
  ir_code_e         ir_open_nxt;
  logic             mode_r;
  logic             highz_r;
  logic             bsr_capture_r;
  logic             bsr_shift_r;
  logic             bsr_update_r;
  logic             bsr_sel;
  logic             enter_tlr;

  assign state_nxt  = tap_next(state_r, i_tms);
  assign enter_tlr  = (state_nxt == TAP_TEST_LOGIC_RESET);
  assign ir_eff     = ir_effective(ir_r, tck_lock);

  // Unlocked decode; the lock gates the outputs after the flops
  assign ir_open = ir_effective(ir_r, 1'b0);
  assign bsr_sel = (ir_open == IR_EXTEST) || (ir_open == IR_SAMPLE);

  // TRST is asynchronous in 1149.1 and TCK may be stopped, so every TAP
  // process resets asynchronously
  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      state_r       <= TAP_TEST_LOGIC_RESET;
      ir_sr_r       <= '0;
      bsr_capture_r <= 1'b0;
      bsr_shift_r   <= 1'b0;
      bsr_update_r  <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      bsr_capture_r <= bsr_sel && (state_nxt == TAP_CAPTURE_DR);
      bsr_shift_r   <= bsr_sel && (state_nxt == TAP_SHIFT_DR);
      bsr_update_r  <= bsr_sel && (state_nxt == TAP_UPDATE_DR);
      if (state_r == TAP_CAPTURE_IR) begin
        ir_sr_r <= IR_CAPTURE_VALUE;
      end else if (state_r == TAP_SHIFT_IR) begin
        ir_sr_r <= {i_tdi, ir_sr_r[IR_W-1:1]};
      end
    end
  end

  // Instruction, falling edge
  always_comb begin
    ir_nxt = ir_r;
    if (state_r == TAP_TEST_LOGIC_RESET) begin
      ir_nxt = IR_IDCODE;
    end else if (state_r == TAP_UPDATE_IR) begin
      ir_nxt = ir_sr_r;
    end
  end

  assign ir_open_nxt = ir_effective(ir_nxt, 1'b0);

  always_ff @(negedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ir_r    <= IR_IDCODE;
      mode_r  <= 1'b0;
      highz_r <= 1'b0;
    end else begin
      ir_r    <= ir_nxt;
      mode_r  <= (ir_open_nxt == IR_EXTEST) || (ir_open_nxt == IR_CLAMP);
      highz_r <= (ir_open_nxt == IR_HIGHZ);
    end
  end

  assign o_bsr_capture = bsr_capture_r && !tck_lock;
  assign o_bsr_shift   = bsr_shift_r && !tck_lock;
  assign o_bsr_update  = bsr_update_r && !tck_lock;
  assign o_bsr_mode    = mode_r && !tck_lock;
  assign o_bsr_highz   = highz_r && !tck_lock;
  assign o_bsr_tdi     = i_tdi;

  // ===========================================================================
  // BIST_STATUS synchronizers
  // ===========================================================================
  localparam int unsigned BIST_PAIRS = NUM_MBIST + 2;

  bist_status_t           bist_sync;
  bist_status_t           bist_cap;
  logic [BIST_PAIRS-1:0]  done_sync;
  logic [BIST_PAIRS-1:0]  pass_sync;
  logic [BIST_PAIRS-1:0]  done_dly_r;
  logic [BIST_PAIRS-1:0]  pass_dly_r;
  logic [BIST_PAIRS-1:0]  done_cap;

  kd_sync #(
    .WIDTH       (BIST_STATUS_W),
    .STAGES      (2),
    .RESET_VALUE ('0),
    .ASYNC_RESET (1'b1)
  ) u_bist_sync (
    .i_clk   (i_tck),
    .i_rst_n (tap_rst_n),
    .i_d     (i_bist_status),
    .o_q     (bist_sync)
  );

  // Done and pass pairs: March controllers, interconnect, fuse boot
  assign done_sync = {bist_sync.fuse_boot_done, bist_sync.ict_done, bist_sync.mbist_done};
  assign pass_sync = {bist_sync.fuse_boot_ok, bist_sync.ict_pass, bist_sync.mbist_pass};

  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      done_dly_r <= '0;
      pass_dly_r <= '0;
    end else begin
      done_dly_r <= done_sync;
      pass_dly_r <= pass_sync;
    end
  end

  // A done bit shows only when its pair read the same at two edges. The
  // first stages are bounded to one i_clk period of skew, so a pair that
  // resolved apart at one edge is whole at the next, rising or falling (DR-12).
  assign done_cap = done_sync & done_dly_r & ~(pass_sync ^ pass_dly_r);

  always_comb begin
    bist_cap = bist_sync;
    {bist_cap.fuse_boot_done, bist_cap.ict_done, bist_cap.mbist_done} = done_cap;
  end

  // ===========================================================================
  // REGACC crossing, TCK side
  // ===========================================================================
  logic                 arm_rst_n;
  logic                 xing_live;
  logic                 req_tgl_r;
  logic [REGACC_W-1:0]  req_word_r;
  logic                 arm_r;
  logic                 req_sent;
  logic                 ack_sync;
  logic                 ack_seen_r;
  logic                 in_flight;
  logic                 ack_edge;
  logic                 pend_r;
  logic                 done_r;
  logic                 error_r;
  logic                 overrun_r;
  logic [DATA_W-1:0]    rdata_r;
  logic                 cap_busy_r;
  logic                 busy;
  logic                 regacc_sel;
  logic                 regacc_capture;
  logic                 regacc_update;
  logic                 regacc_start;
  logic                 regacc_arm;
  logic [REGACC_W-1:0]  regacc_sr_r;
  logic [REGACC_W-1:0]  regacc_cap;

  assign arm_rst_n = tap_rst_n & xing_rst_n;

  // Capture-DR must never load a view that a reset is clearing. The view
  // sees the functional reset only through xing_live and the toggles only
  // through synchronizers, so it moves at rising TCK edges alone. TRST and
  // power-on reset clear it at once, but they also clear the data register.
  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0),
    .ASYNC_RESET (1'b1)
  ) u_live_sync (
    .i_clk   (i_tck),
    .i_rst_n (tap_rst_n),
    .i_d     (xing_rst_n),
    .o_q     (xing_live)
  );

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0),
    .ASYNC_RESET (1'b1)
  ) u_sent_sync (
    .i_clk   (i_tck),
    .i_rst_n (tap_rst_n),
    .i_d     (req_tgl_r),
    .o_q     (req_sent)
  );

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0),
    .ASYNC_RESET (1'b1)
  ) u_ack_sync (
    .i_clk   (i_tck),
    .i_rst_n (tap_rst_n),
    .i_d     (i_ack_tgl),
    .o_q     (ack_sync)
  );

  assign in_flight      = req_sent ^ ack_sync;
  assign ack_edge       = ack_sync ^ ack_seen_r;
  assign busy           = in_flight || pend_r || !xing_live;
  assign regacc_cap     = {rdata_r, REGACC_STATUS_W'(0), busy, overrun_r, error_r, done_r};
  assign regacc_sel     = (ir_eff == IR_REGACC);
  assign regacc_capture = regacc_sel && (state_r == TAP_CAPTURE_DR);
  assign regacc_update  = regacc_sel && (state_r == TAP_UPDATE_DR);
  assign regacc_start   = regacc_update && !cap_busy_r;
  assign regacc_arm     = regacc_sel && (state_nxt == TAP_UPDATE_DR) && !cap_busy_r;

  // Acknowledge edge detect
  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      ack_seen_r <= 1'b0;
    end else begin
      ack_seen_r <= ack_sync;
    end
  end

  // Request word and arm flag, at the rising edge that enters Update-DR.
  // The word and the toggles are reset with the i_clk side, never by TRST
  // (DR-4), and asynchronously, so an i_clk reset clears them while TCK is
  // stopped.
  always_ff @(posedge i_tck or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      req_word_r <= '0;
    end else if (regacc_arm) begin
      req_word_r <= regacc_sr_r;
    end
  end

  always_ff @(posedge i_tck or negedge arm_rst_n) begin
    if (!arm_rst_n) begin
      arm_r <= 1'b0;
    end else begin
      arm_r <= regacc_arm;
    end
  end

  // The request leaves at the falling edge in Update-DR. The toggle is the
  // one flop that decides, from the arm flag alone, and the word it sends
  // was loaded half a period before. TRST or a functional reset near this
  // edge leaves the toggle old or new, never a part of a word.
  always_ff @(negedge i_tck or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      req_tgl_r <= 1'b0;
    end else begin
      req_tgl_r <= req_tgl_r ^ arm_r;
    end
  end

  assign o_req_tgl  = req_tgl_r;
  assign o_req_word = req_word_r;

  // Host view: TLR clears it but never touches the toggles. The capture-busy
  // flag is held at 1 through a reset so that a scan whose capture fell in
  // the reset is dropped.
  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      pend_r     <= 1'b0;
      done_r     <= 1'b0;
      error_r    <= 1'b0;
      overrun_r  <= 1'b0;
      rdata_r    <= '0;
      cap_busy_r <= 1'b1;
    end else if (!xing_live || enter_tlr) begin
      pend_r     <= 1'b0;
      done_r     <= 1'b0;
      error_r    <= 1'b0;
      overrun_r  <= 1'b0;
      rdata_r    <= '0;
      cap_busy_r <= !xing_live;
    end else begin
      // Pending covers the edge where the acknowledge has arrived but done
      // is not yet set, so a capture showing done 0 always refuses the update
      if (regacc_capture) begin
        cap_busy_r <= busy;
      end
      if (regacc_update && cap_busy_r) begin
        overrun_r <= 1'b1;
      end
      if (regacc_start) begin
        pend_r    <= 1'b1;
        done_r    <= 1'b0;
        error_r   <= 1'b0;
        overrun_r <= 1'b0;
        rdata_r   <= '0;
      end else if (ack_edge && pend_r) begin
        pend_r  <= 1'b0;
        done_r  <= 1'b1;
        error_r <= i_ack_rsp.error;
        rdata_r <= i_ack_rsp.error ? '0 : i_ack_rsp.rdata;
      end
    end
  end

  // ===========================================================================
  // Data registers
  // ===========================================================================
  logic                 bypass_r;
  logic [IDCODE_W-1:0]  idcode_sr_r;
  logic [BIST_STATUS_W-1:0] bist_sr_r;
  logic                 dr_capture;
  logic                 dr_shift;

  assign dr_capture = (state_r == TAP_CAPTURE_DR);
  assign dr_shift   = (state_r == TAP_SHIFT_DR);

  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      bypass_r    <= 1'b0;
      idcode_sr_r <= '0;
      bist_sr_r   <= '0;
      regacc_sr_r <= '0;
    end else begin
      if (dr_capture) begin
        case (ir_eff)
          IR_IDCODE:      idcode_sr_r <= idcode_value(i_instance, MFR_ID);
          IR_BIST_STATUS: bist_sr_r <= bist_cap;
          IR_REGACC:      regacc_sr_r <= regacc_cap;
          default:        bypass_r <= 1'b0;
        endcase
      end else if (dr_shift) begin
        case (ir_eff)
          IR_IDCODE:      idcode_sr_r <= {i_tdi, idcode_sr_r[IDCODE_W-1:1]};
          IR_BIST_STATUS: bist_sr_r <= {i_tdi, bist_sr_r[BIST_STATUS_W-1:1]};
          IR_REGACC:      regacc_sr_r <= {i_tdi, regacc_sr_r[REGACC_W-1:1]};
          default:        bypass_r <= i_tdi;
        endcase
      end
    end
  end

  // ===========================================================================
  // TDO, falling edge
  // ===========================================================================
  logic tdo_r;
  logic tdo_en_r;
  logic dr_out;

  always_comb begin
    dr_out = bypass_r;
    case (ir_eff)
      IR_EXTEST,
      IR_SAMPLE:      dr_out = i_bsr_tdo;
      IR_IDCODE:      dr_out = idcode_sr_r[0];
      IR_REGACC:      dr_out = regacc_sr_r[0];
      IR_BIST_STATUS: dr_out = bist_sr_r[0];
      default:        dr_out = bypass_r;
    endcase
  end

  always_ff @(negedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
      if (state_r == TAP_SHIFT_IR) begin
        tdo_r    <= ir_sr_r[0];
        tdo_en_r <= 1'b1;
      end else if (state_r == TAP_SHIFT_DR) begin
        tdo_r    <= dr_out;
        tdo_en_r <= 1'b1;
      end
    end
  end

  assign o_tdo    = tdo_r;
  assign o_tdo_en = tdo_en_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // An access is armed only with none in flight. In the first three edges
  // after a functional reset the synchronized toggles may still disagree
  // while xing_live reads high, and the access is then sent whole anyway.
  a_arm_idle : assert property (@(posedge i_tck)
    disable iff (!tap_rst_n || !xing_rst_n || !xing_live)
    regacc_arm && $past(xing_rst_n, 1) && $past(xing_rst_n, 2) && $past(xing_rst_n, 3)
    |-> !in_flight && !pend_r);

  // The toggle moves only from the arm flag, and the word only when an
  // access is armed, so Test-Logic-Reset never replays or drops an access
  a_toggle_on_arm : assert property (@(negedge i_tck) disable iff (!xing_rst_n)
    !arm_r |=> $stable(req_tgl_r));
  a_word_on_arm : assert property (@(posedge i_tck) disable iff (!xing_rst_n)
    !regacc_arm |=> $stable(req_word_r));

  // Boundary test controls never active while locked
  a_lock_gates_bsr : assert property (@(posedge i_tck)
    tck_lock |-> !(o_bsr_mode || o_bsr_highz || o_bsr_update || o_bsr_capture || o_bsr_shift));
`endif

endmodule
