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
  logic view_rst_n;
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

  assign view_rst_n = tap_rst_n & xing_rst_n;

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
  localparam bist_status_t DONE_MASK = '{
    reserved:       '0,
    fuse_boot_ok:   1'b0,
    fuse_boot_done: 1'b1,
    ict_pass:       1'b0,
    ict_done:       1'b1,
    mbist_pass:     '0,
    mbist_done:     '1
  };

  bist_status_t bist_sync;
  bist_status_t bist_dly_r;
  bist_status_t bist_cap;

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

  // A rising done lags its pass bit by one edge (DR-12)
  always_ff @(posedge i_tck or negedge tap_rst_n) begin
    if (!tap_rst_n) begin
      bist_dly_r <= '0;
    end else begin
      bist_dly_r <= bist_sync;
    end
  end

  assign bist_cap = bist_sync & (bist_dly_r | ~DONE_MASK);

  // ===========================================================================
  // REGACC crossing, TCK side
  // ===========================================================================
  logic                 req_tgl_r;
  logic [REGACC_W-1:0]  req_word_r;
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
  logic [REGACC_W-1:0]  regacc_sr_r;
  logic [REGACC_W-1:0]  regacc_cap;

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0),
    .ASYNC_RESET (1'b1)
  ) u_ack_sync (
    .i_clk   (i_tck),
    .i_rst_n (xing_rst_n),
    .i_d     (i_ack_tgl),
    .o_q     (ack_sync)
  );

  assign in_flight      = req_tgl_r ^ ack_sync;
  assign ack_edge       = ack_sync ^ ack_seen_r;
  assign busy           = in_flight || pend_r || !xing_rst_n;
  assign regacc_cap     = {rdata_r, REGACC_STATUS_W'(0), busy, overrun_r, error_r, done_r};
  assign regacc_sel     = (ir_eff == IR_REGACC);
  assign regacc_capture = regacc_sel && (state_r == TAP_CAPTURE_DR);
  assign regacc_update  = regacc_sel && (state_r == TAP_UPDATE_DR);
  assign regacc_start   = regacc_update && !cap_busy_r;

  // Acknowledge edge detect
  always_ff @(posedge i_tck or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      ack_seen_r <= 1'b0;
    end else begin
      ack_seen_r <= ack_sync;
    end
  end

  // The request leaves at the falling edge in Update-DR. Reset is
  // asynchronous, so an i_clk reset clears the toggle while TCK is stopped.
  always_ff @(negedge i_tck or negedge xing_rst_n) begin
    if (!xing_rst_n) begin
      req_tgl_r  <= 1'b0;
      req_word_r <= '0;
    end else if (regacc_start) begin
      req_tgl_r  <= !req_tgl_r;
      req_word_r <= regacc_sr_r;
    end
  end

  assign o_req_tgl  = req_tgl_r;
  assign o_req_word = req_word_r;

  // Host view: TLR clears it but never touches the toggles. The capture-busy
  // flag resets to 1 so that a scan whose capture fell in a reset is dropped.
  always_ff @(posedge i_tck or negedge view_rst_n) begin
    if (!view_rst_n) begin
      pend_r     <= 1'b0;
      done_r     <= 1'b0;
      error_r    <= 1'b0;
      overrun_r  <= 1'b0;
      rdata_r    <= '0;
      cap_busy_r <= 1'b1;
    end else if (enter_tlr) begin
      pend_r     <= 1'b0;
      done_r     <= 1'b0;
      error_r    <= 1'b0;
      overrun_r  <= 1'b0;
      rdata_r    <= '0;
      cap_busy_r <= 1'b0;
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
  // No second access while one is in flight
  a_one_in_flight : assert property (@(negedge i_tck) disable iff (!xing_rst_n)
    regacc_start |-> !in_flight);

  // Test-Logic-Reset never replays or drops an access: the toggle and the
  // word move only when an access starts
  a_toggle_on_start : assert property (@(negedge i_tck) disable iff (!xing_rst_n)
    !regacc_start |=> $stable(req_tgl_r) && $stable(req_word_r));

  // Boundary test controls never active while locked
  a_lock_gates_bsr : assert property (@(posedge i_tck)
    tck_lock |-> !(o_bsr_mode || o_bsr_highz || o_bsr_update || o_bsr_capture || o_bsr_shift));
`endif

endmodule
