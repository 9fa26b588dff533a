// =============================================================================
// kd_mbist_ctrl_regs.sv : March controller register block
// =============================================================================

module kd_mbist_ctrl_regs (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,
  input  logic                                                              i_lock,
  input  logic                                                              i_hold,

  // Register slave
  input  logic                                                              i_reg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte strobes are ignored: every write writes the whole register
  input  kd_pkg::reg_req_t                                                  i_reg_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                                              o_reg_rsp_valid,
  output kd_pkg::reg_rsp_t                                                  o_reg_rsp,

  // Run configuration
  output kd_pkg::mbist_mode_e                                               o_mode,
  output logic [kd_mbist_pkg::PASS_W-1:0]                                   o_passes,
  output logic [kd_mbist_pkg::DEPTH_W-1:0]                                  o_depth,
  output kd_pkg::background_e                                               o_bg,
  output logic [kd_mbist_pkg::NELEM_W-1:0]                                  o_nelem,
  output kd_mbist_pkg::ucode_t [kd_pkg::MARCH_ELEMENTS-1:0]                 o_ucode,

  // Run requests and status
  output logic                                                              o_start,
  output logic                                                              o_abort,
  input  logic                                                              i_running,
  input  logic                                                              i_done,
  input  logic                                                              i_fail,
  input  logic                                                              i_aborted,
  input  logic                                                              i_late,
  input  logic [kd_mbist_pkg::PASS_W-1:0]                                   i_pass,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_fail_mask,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_late_mask,

  // Collar command, taken while the run controller is idle
  output logic                                                              o_cmd_valid,
  input  logic                                                              i_cmd_ready,
  output kd_pkg::mop_t                                                      o_cmd_mop,
  output logic                                                              o_cmd_load,

  // Memory select and scheduler
  output logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              o_mem_sel,
  input  logic                                                              i_sched_take,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_sched_mem_sel,
  input  logic                                                              i_sched_own,

  // Read-back
  output logic                                                              o_rb_start,
  output logic [kd_pkg::DATA_W-1:0]                                         o_rb_sel,
  input  logic                                                              i_rb_busy,
  input  logic                                                              i_rb_start_ext,
  input  logic                                                              i_rb_done,
  input  logic [kd_pkg::NUM_MASTERS-1:0][kd_pkg::DATA_W-1:0]                i_rb_sel,
  input  logic [kd_pkg::NUM_MASTERS-1:0][kd_pkg::DATA_W-1:0]                i_rb_data,

  // Fail log
  output logic                                                              o_log_pop,
  output logic                                                              o_log_flush,
  input  logic                                                              i_log_valid,
  input  kd_mbist_pkg::mlog_t                                               i_log_head,
  input  logic [kd_mbist_pkg::MLOG_CNT_W-1:0]                               i_log_count,
  input  logic [kd_pkg::DATA_W-1:0]                                         i_log_overflow
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  // ===========================================================================
  // Registers and decode
  // ===========================================================================
  mbist_mode_e                          mode_r;
  logic [PASS_W-1:0]                    passes_r;
  logic [DEPTH_W-1:0]                   depth_r;
  background_e                          bg_r;
  logic [NELEM_W-1:0]                   nelem_r;
  ucode_t [MARCH_ELEMENTS-1:0]          ucode_r;
  logic [COLLARS_PER_MBIST-1:0]         mem_sel_r;

  logic                                 rsp_valid_r;
  reg_rsp_t                             rsp_r;
  logic                                 rsp_wait_rb_r;
  logic                                 cmd_pend_r;
  mop_t                                 cmd_mop_r;

  logic [REG_OFFSET_W-1:0]              offset;
  logic                                 rd;
  logic                                 wr;
  logic [DATA_W-1:0]                    wdata;
  logic                                 ucode_hit;
  logic [ELEM_IDX_W-1:0]                ucode_idx;
  logic                                 ctrl_start;
  logic                                 ctrl_abort;
  logic                                 ctrl_apply;
  logic                                 ctrl_clear_soft;
  logic                                 ctrl_clear_log;
  logic                                 ctrl_owned;
  logic                                 busy;
  logic                                 cmd_load;
  logic                                 rb_busy_now;
  logic                                 start_req;
  logic                                 abort_req;
  logic                                 log_pop;
  logic                                 rb_start;
  logic [DATA_W-1:0]                    rsp_rdata_nxt;
  logic                                 rsp_error_nxt;

  assign offset    = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign rd        = i_reg_valid && !i_reg_req.write;
  assign wr        = i_reg_valid && i_reg_req.write;
  assign wdata     = i_reg_req.wdata;
  assign ucode_hit = (offset >= MB_UCODE0) && (offset <= MB_UCODE15) && (offset[1:0] == 2'b00);
  assign ucode_idx = ELEM_IDX_W'((offset - MB_UCODE0) >> 2);

  assign ctrl_start      = wdata[CTRL_START_BIT];
  assign ctrl_abort      = wdata[CTRL_ABORT_BIT];
  assign ctrl_apply      = wdata[CTRL_APPLY_BIT];
  assign ctrl_clear_soft = wdata[CTRL_CLEAR_SOFT_BIT];
  assign ctrl_clear_log  = wdata[CTRL_CLEAR_LOG_BIT];
  assign ctrl_owned      = i_sched_own &&
                           (ctrl_start || ctrl_abort || ctrl_apply || ctrl_clear_soft);

  // A scheduled start counts as a run already in the cycle it is taken
  assign busy = i_running || i_sched_take;

  // A READBACK accepted from the injection port this cycle counts as busy
  assign rb_busy_now = i_rb_busy || i_rb_start_ext;

  // ===========================================================================
  // Read and write decode
  // ===========================================================================
  always_comb begin
    logic error;
    logic [DATA_W-1:0] rdata;
    error     = 1'b0;
    rdata     = '0;
    start_req = 1'b0;
    abort_req = 1'b0;
    log_pop   = 1'b0;
    rb_start  = 1'b0;

    if (rd) begin
      case (offset)
        MB_STATUS: begin
          rdata[ST_RUNNING_BIT]   = i_running;
          rdata[ST_DONE_BIT]      = i_done;
          rdata[ST_FAIL_BIT]      = i_fail;
          rdata[ST_ABORTED_BIT]   = i_aborted;
          rdata[ST_LOG_VALID_BIT] = i_log_valid;
          rdata[ST_RB_BUSY_BIT]   = i_rb_busy;
          rdata[ST_LATE_BIT]      = i_late;
          rdata[ST_PASS_LSB+:PASS_W]          = i_pass;
          rdata[ST_LOG_COUNT_LSB+:MLOG_CNT_W] = i_log_count;
        end
        MB_MODE:      rdata = DATA_W'(mode_r);
        MB_PASSES:    rdata = DATA_W'(passes_r);
        MB_DEPTH:     rdata = DATA_W'(depth_r);
        MB_BG:        rdata = DATA_W'(bg_r);
        MB_NELEM:     rdata = DATA_W'(nelem_r);
        MB_FAIL_MASK: rdata = DATA_W'(i_fail_mask);
        MB_LATE_MASK: rdata = DATA_W'(i_late_mask);
        MB_MEM_SEL:   rdata = DATA_W'(mem_sel_r);
        MB_LOG_TAG: begin
          rdata[LOG_ADDR_LSB+:MEM_ADDR_W] = i_log_head.addr;
          rdata[LOG_OP_LSB+:OP_IDX_W]     = i_log_head.op;
          rdata[LOG_ELEM_LSB+:ELEM_IDX_W] = i_log_head.elem;
          rdata[LOG_PASS_LSB+:PASS_W]     = i_log_head.pass;
          rdata[LOG_VALID_BIT]            = i_log_valid;
          if (!i_log_valid) begin
            rdata = '0;
          end
        end
        MB_LOG_MASK:  rdata = i_log_valid ? DATA_W'(i_log_head.mask) : '0;
        MB_LOG_OVF:   rdata = i_log_overflow;
        MB_RB_SEL:    rdata = i_rb_sel[i_reg_req.master];
        MB_RB_DATA:   rdata = i_rb_data[i_reg_req.master];
        default: begin
          if (ucode_hit) begin
            rdata = DATA_W'(ucode_r[ucode_idx]);
          end else begin
            error = 1'b1;
          end
        end
      endcase
    end

    if (wr) begin
      case (offset)
        MB_CTRL: begin
          if (ctrl_owned) begin
            error = 1'b1;
          end else if (ctrl_abort) begin
            abort_req = busy;
          end else if (32'(ctrl_start) + 32'(ctrl_apply) + 32'(ctrl_clear_soft) > 1) begin
            error = 1'b1;
          end else if (ctrl_start) begin
            // The fuse controller holds the repair registers while it programs
            error     = busy || rb_busy_now || i_lock || i_hold || (mem_sel_r == '0);
            start_req = !error;
          end else if (ctrl_apply || ctrl_clear_soft) begin
            error = busy || rb_busy_now || i_hold;
          end
        end
        MB_MODE:   error = busy || !(wdata[MODE_W-1:0] inside {MMODE_MARCH, MMODE_ANALYSE,
                                                                MMODE_REPAIR});
        MB_PASSES: error = busy || (wdata[PASS_W-1:0] == '0);
        MB_DEPTH:  error = busy || (wdata < DATA_W'(MEM_DEPTH_MIN)) ||
                           (wdata > DATA_W'(MEM_DEPTH_MAX));
        MB_BG:     error = busy;
        MB_NELEM:  error = busy || (wdata == '0) || (wdata > DATA_W'(MARCH_ELEMENTS));
        MB_MEM_SEL: error = busy;
        MB_LOG_POP: log_pop = wdata[0] && i_log_valid;
        MB_RB_SEL: begin
          error    = busy || rb_busy_now || i_sched_own;
          rb_start = !error;
        end
        default: begin
          error = !ucode_hit || busy;
        end
      endcase
    end

    rsp_rdata_nxt = rdata;
    rsp_error_nxt = error;
  end

  // ===========================================================================
  // Configuration
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= MMODE_MARCH;
      passes_r <= PASS_W'(1);
      depth_r  <= DEPTH_W'(MEM_DEPTH_MIN);
      bg_r     <= BG_SOLID;
      nelem_r  <= NELEM_W'(1);
      ucode_r  <= '0;
    end else if (wr && !rsp_error_nxt) begin
      case (offset)
        MB_MODE:   mode_r   <= mbist_mode_e'(wdata[MODE_W-1:0]);
        MB_PASSES: passes_r <= wdata[PASS_W-1:0];
        MB_DEPTH:  depth_r  <= wdata[DEPTH_W-1:0];
        MB_BG:     bg_r     <= background_e'(wdata[BG_W-1:0]);
        MB_NELEM:  nelem_r  <= wdata[NELEM_W-1:0];
        default: begin
          if (ucode_hit) begin
            ucode_r[ucode_idx] <= ucode_t'(wdata[UCODE_W-1:0]);
          end
        end
      endcase
    end
  end

  assign o_mode   = mode_r;
  assign o_passes = passes_r;
  assign o_depth  = depth_r;
  assign o_bg     = bg_r;
  assign o_nelem  = nelem_r;
  assign o_ucode  = ucode_r;

  // Memory select, loaded by a scheduled start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_sel_r <= '1;
    end else if (i_sched_take) begin
      mem_sel_r <= i_sched_mem_sel;
    end else if (wr && !rsp_error_nxt && (offset == MB_MEM_SEL)) begin
      mem_sel_r <= wdata[COLLARS_PER_MBIST-1:0];
    end
  end

  assign o_mem_sel = mem_sel_r;

  // ===========================================================================
  // Answers
  // ===========================================================================
  // An RB_SEL write is answered when its read-back completes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      rsp_r         <= '0;
      rsp_wait_rb_r <= 1'b0;
    end else begin
      rsp_valid_r <= 1'b0;
      if (i_reg_valid && !rb_start) begin
        rsp_valid_r <= 1'b1;
        rsp_r.rdata <= rsp_rdata_nxt;
        rsp_r.error <= rsp_error_nxt;
      end else if (rb_start) begin
        rsp_wait_rb_r <= 1'b1;
      end
      if (rsp_wait_rb_r && i_rb_done) begin
        rsp_wait_rb_r <= 1'b0;
        rsp_valid_r   <= 1'b1;
        rsp_r.rdata   <= '0;
        rsp_r.error   <= 1'b0;
      end
    end
  end

  assign o_reg_rsp_valid = rsp_valid_r;
  assign o_reg_rsp       = rsp_r;

  // ===========================================================================
  // Collar commands
  // ===========================================================================
  // APPLY, CLEAR_SOFT and READBACK wait here for an idle op bus
  assign cmd_load = wr && !rsp_error_nxt && (offset == MB_CTRL) && !ctrl_abort &&
                    (ctrl_apply || ctrl_clear_soft);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pend_r <= 1'b0;
      cmd_mop_r  <= '0;
    end else if (cmd_pend_r && i_cmd_ready) begin
      cmd_pend_r <= 1'b0;
    end else if (cmd_load) begin
      cmd_pend_r      <= 1'b1;
      cmd_mop_r       <= '0;
      cmd_mop_r.cmd   <= ctrl_apply ? MCMD_APPLY : MCMD_CLEAR_SOFT;
      cmd_mop_r.bcast <= 1'b1;
    end else if (rb_start) begin
      cmd_pend_r       <= 1'b1;
      cmd_mop_r        <= '0;
      cmd_mop_r.cmd    <= MCMD_READBACK;
      cmd_mop_r.collar <= wdata[RBSEL_COLLAR_LSB+:COLLAR_ID_W];
      cmd_mop_r.arg    <= 16'(wdata[RBSEL_INDEX_LSB+:4]);
    end
  end

  assign o_cmd_valid = cmd_pend_r;
  assign o_cmd_mop   = cmd_mop_r;
  assign o_cmd_load  = cmd_load;

  // ===========================================================================
  // Requests
  // ===========================================================================
  always_comb begin
    o_rb_sel = '0;
    o_rb_sel[RBSEL_INDEX_LSB+:4]            = wdata[RBSEL_INDEX_LSB+:4];
    o_rb_sel[RBSEL_COLLAR_LSB+:COLLAR_ID_W] = wdata[RBSEL_COLLAR_LSB+:COLLAR_ID_W];
  end

  assign o_start     = start_req;
  assign o_abort     = abort_req;
  assign o_rb_start  = rb_start;
  assign o_log_pop   = log_pop;
  assign o_log_flush = start_req || i_sched_take ||
                       (wr && (offset == MB_CTRL) && !ctrl_owned && !ctrl_abort && ctrl_clear_log);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid |-> !rsp_wait_rb_r);
  a_cmd_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_cmd_valid && !i_cmd_ready) |=> (o_cmd_valid && $stable(o_cmd_mop)));
  a_take_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_take |-> !start_req && !rb_start && !cmd_load && !i_running);
  a_owned_refused : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wr && i_sched_own) |-> !start_req && !rb_start && !cmd_load && !abort_req);
`endif

endmodule
