// =============================================================================
// kd_mbist_ctrl.sv : March controller for 32 memory collars
// =============================================================================

module kd_mbist_ctrl (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,
  input  logic                                                              i_lock,

  // Register slave
  input  logic                                                              i_reg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte strobes are ignored: every write writes the whole register
  input  kd_pkg::reg_req_t                                                  i_reg_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                                              o_reg_rsp_valid,
  output kd_pkg::reg_rsp_t                                                  o_reg_rsp,

  // Op bus and collar returns
  output kd_pkg::mop_t                                                      o_mop,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mfail,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_mrb_valid,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0][kd_pkg::RB_W-1:0]            i_mrb_data,

  // Injection port of the fuse controller
  input  logic                                                              i_ext_mop_valid,
  output logic                                                              o_ext_mop_ready,
  input  kd_pkg::mop_t                                                      i_ext_mop,
  output logic                                                              o_ext_rb_valid,
  output logic [kd_pkg::DATA_W-1:0]                                         o_ext_rb_data,
  input  logic                                                              i_hold,

  // Status and events
  output logic                                                              o_done,
  output logic                                                              o_fail,
  output logic                                                              o_irq_done,
  output logic                                                              o_irq_fail
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  localparam int unsigned TAGQ_DEPTH  = MOP_FAIL_DELAY + 2;
  localparam int unsigned LOG_CNT_W   = $clog2(MLOG_DEPTH + 1);
  localparam int unsigned BYTE_IDX_W  = $clog2(RB_BYTES);

  typedef enum logic [3:0] {
    S_RESET_ABORT,
    S_IDLE,
    S_START,
    S_MARCH,
    S_END,
    S_WAIT,
    S_APPLY,
    S_GAP,
    S_ABORT,
    S_RESULT,
    S_DONE
  } state_e;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  mbist_mode_e                          mode_r;
  logic [PASS_W-1:0]                    passes_r;
  logic [DEPTH_W-1:0]                   depth_r;
  background_e                          bg_r;
  logic [NELEM_W-1:0]                   nelem_r;
  ucode_t [MARCH_ELEMENTS-1:0]          ucode_r;

  // ===========================================================================
  // Run state
  // ===========================================================================
  state_e                               state_r;
  logic                                 alive_r;
  logic [PASS_W-1:0]                    pass_r;
  logic [WAIT_W-1:0]                    wait_r;
  logic                                 pass_fail_r;
  logic                                 done_r;
  logic                                 fail_r;
  logic                                 aborted_r;
  logic                                 late_r;
  logic                                 irq_done_r;
  logic                                 irq_fail_r;
  logic [COLLARS_PER_MBIST-1:0]         fail_mask_r;
  logic                                 running;
  logic                                 last_pass;

  // Collar start acknowledge and pass report
  logic [COLLARS_PER_MBIST-1:0]         acked_r;
  logic [COLLARS_PER_MBIST-1:0]         reported_r;
  logic                                 end_seen_r;
  logic                                 end_seen;
  logic [COLLARS_PER_MBIST-1:0]         awaiting;
  logic                                 all_reported;
  logic                                 verdict_late;
  logic [COLLARS_PER_MBIST-1:0]         late_mask_r;
  logic                                 start_req;
  logic                                 abort_req;

  // Sequencer
  logic                                 seq_begin;
  logic                                 seq_abort;
  logic                                 seq_valid;
  logic                                 seq_last;
  logic                                 seq_read;
  logic                                 seq_invert;
  logic [MEM_ADDR_W-1:0]                seq_addr;
  logic [ELEM_IDX_W-1:0]                seq_elem;
  logic [OP_IDX_W-1:0]                  seq_op;

  // Op issue
  mop_t                                 mop_r;
  mop_t                                 mop_nxt;
  mtag_t [TAGQ_DEPTH-1:0]               tagq_r;
  mtag_t                                tag_nxt;
  logic                                 cmd_pend_r;
  mop_t                                 cmd_mop_r;
  logic                                 ext_accept;

  // Read-back
  logic                                 rb_start;
  logic                                 rb_start_ext;
  logic                                 rb_busy;
  logic                                 rb_reg_done;
  logic                                 rb_busy_r;
  logic                                 rb_ext_r;
  reg_master_e                          rb_master_r;
  logic [RB_TIMER_W-1:0]                rb_timer_r;
  logic [BYTE_IDX_W-1:0]                rb_byte_r;
  logic [DATA_W-1:0]                    rb_word_r;
  logic [DATA_W-1:0]                    rb_sel_wr_r;
  logic                                 rb_complete;
  logic                                 rb_timeout;
  logic [DATA_W-1:0]                    rb_word_full;
  logic                                 mrb_valid_r;
  logic [RB_W-1:0]                      mrb_data_r;
  logic [RB_W-1:0]                      mrb_or;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_data_r;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_sel_r;
  logic                                 ext_rb_valid_r;
  logic [DATA_W-1:0]                    ext_rb_data_r;

  // Fail return and log
  logic [COLLARS_PER_MBIST-1:0]         mfail_r;
  mtag_t                                fail_tag;
  logic                                 log_push;
  logic                                 log_ready;
  logic                                 log_valid;
  logic                                 log_pop;
  logic                                 log_flush;
  mlog_t                                log_in;
  mlog_t                                log_head;
  logic [LOG_CNT_W-1:0]                 log_count;
  logic [DATA_W-1:0]                    log_ovf_r;

  // Register interface
  logic                                 rsp_valid_r;
  reg_rsp_t                             rsp_r;
  logic                                 rsp_wait_rb_r;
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
  logic                                 rb_busy_now;
  logic [DATA_W-1:0]                    rsp_rdata_nxt;
  logic                                 rsp_error_nxt;
  logic [DATA_W-1:0]                    rb_sel_value;

  assign running = (state_r != S_IDLE) && (state_r != S_RESET_ABORT);

  // ===========================================================================
  // Register decode
  // ===========================================================================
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

  // A READBACK accepted from the injection port this cycle counts as busy
  assign rb_busy_now = rb_busy || (ext_accept && (i_ext_mop.cmd == MCMD_READBACK));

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
          rdata[ST_RUNNING_BIT]   = running;
          rdata[ST_DONE_BIT]      = done_r;
          rdata[ST_FAIL_BIT]      = fail_r;
          rdata[ST_ABORTED_BIT]   = aborted_r;
          rdata[ST_LOG_VALID_BIT] = log_valid;
          rdata[ST_RB_BUSY_BIT]   = rb_busy;
          rdata[ST_LATE_BIT]      = late_r;
          rdata[ST_PASS_LSB+:PASS_W]        = pass_r;
          rdata[ST_LOG_COUNT_LSB+:LOG_CNT_W] = log_count;
        end
        MB_MODE:      rdata = DATA_W'(mode_r);
        MB_PASSES:    rdata = DATA_W'(passes_r);
        MB_DEPTH:     rdata = DATA_W'(depth_r);
        MB_BG:        rdata = DATA_W'(bg_r);
        MB_NELEM:     rdata = DATA_W'(nelem_r);
        MB_FAIL_MASK: rdata = DATA_W'(fail_mask_r);
        MB_LATE_MASK: rdata = DATA_W'(late_mask_r);
        MB_LOG_TAG: begin
          rdata[LOG_ADDR_LSB+:MEM_ADDR_W] = log_head.addr;
          rdata[LOG_OP_LSB+:OP_IDX_W]     = log_head.op;
          rdata[LOG_ELEM_LSB+:ELEM_IDX_W] = log_head.elem;
          rdata[LOG_PASS_LSB+:PASS_W]     = log_head.pass;
          rdata[LOG_VALID_BIT]            = log_valid;
          if (!log_valid) begin
            rdata = '0;
          end
        end
        MB_LOG_MASK:  rdata = log_valid ? DATA_W'(log_head.mask) : '0;
        MB_LOG_OVF:   rdata = log_ovf_r;
        MB_RB_SEL:    rdata = rb_sel_r[i_reg_req.master];
        MB_RB_DATA:   rdata = rb_data_r[i_reg_req.master];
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
          if (ctrl_abort) begin
            abort_req = running;
          end else if (32'(ctrl_start) + 32'(ctrl_apply) + 32'(ctrl_clear_soft) > 1) begin
            error = 1'b1;
          end else if (ctrl_start) begin
            // The fuse controller holds the repair registers while it programs
            error     = running || rb_busy_now || i_lock || i_hold;
            start_req = !error;
          end else if (ctrl_apply || ctrl_clear_soft) begin
            error = running || rb_busy_now || i_hold;
          end
        end
        MB_MODE:   error = running || !(wdata[MODE_W-1:0] inside {MMODE_MARCH, MMODE_ANALYSE,
                                                                   MMODE_REPAIR});
        MB_PASSES: error = running || (wdata[PASS_W-1:0] == '0);
        MB_DEPTH:  error = running || (wdata < DATA_W'(MEM_DEPTH_MIN)) ||
                           (wdata > DATA_W'(MEM_DEPTH_MAX));
        MB_BG:     error = running;
        MB_NELEM:  error = running || (wdata == '0) || (wdata > DATA_W'(MARCH_ELEMENTS));
        MB_LOG_POP: log_pop = wdata[0] && log_valid;
        MB_RB_SEL: begin
          error    = running || rb_busy_now;
          rb_start = !error;
        end
        default: begin
          error = !ucode_hit || running;
        end
      endcase
    end

    rsp_rdata_nxt = rdata;
    rsp_error_nxt = error;
  end

  // Configuration writes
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

  // Answers; an RB_SEL write waits for its read-back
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
      if (rsp_wait_rb_r && rb_reg_done) begin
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
  // Sequencer
  // ===========================================================================
  kd_mbist_ctrl_seq u_seq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ucode     (ucode_r),
    .i_last_elem (ELEM_IDX_W'(nelem_r - NELEM_W'(1))),
    .i_last_addr (MEM_ADDR_W'(depth_r - DEPTH_W'(1))),
    .i_begin     (seq_begin),
    .i_abort     (seq_abort),
    .o_valid     (seq_valid),
    .o_last      (seq_last),
    .o_read      (seq_read),
    .o_invert    (seq_invert),
    .o_addr      (seq_addr),
    .o_elem      (seq_elem),
    .o_op        (seq_op)
  );

  // ===========================================================================
  // Run control and op issue
  // ===========================================================================
  function automatic mop_t bcast_mop(input mcmd_e cmd);
    mop_t m;
    m     = '0;
    m.cmd = cmd;
    m.bcast = 1'b1;
    return m;
  endfunction

  assign ext_accept      = i_ext_mop_valid && o_ext_mop_ready;
  assign o_ext_mop_ready = alive_r && (state_r == S_IDLE) && !rb_busy && !cmd_pend_r;

  always_comb begin
    mop_nxt   = '0;
    tag_nxt   = '0;
    seq_begin = 1'b0;
    seq_abort = 1'b0;
    case (state_r)
      S_RESET_ABORT, S_ABORT: begin
        mop_nxt   = bcast_mop(MCMD_ABORT);
        seq_abort = 1'b1;
      end
      S_START: begin
        mop_nxt                         = bcast_mop(MCMD_RUN_START);
        mop_nxt.arg                     = 16'(mode_r);
        mop_nxt.arg[RUN_ARG_RETEST_BIT] = (pass_r != '0);
        tag_nxt.run_start               = 1'b1;
        seq_begin                       = 1'b1;
      end
      S_MARCH: begin
        mop_nxt        = bcast_mop(seq_read ? MCMD_READ : MCMD_WRITE);
        mop_nxt.addr   = seq_addr;
        mop_nxt.bg     = bg_r;
        mop_nxt.invert = seq_invert;
        tag_nxt.read   = seq_read;
        tag_nxt.pass   = pass_r;
        tag_nxt.elem   = seq_elem;
        tag_nxt.op     = seq_op;
        tag_nxt.addr   = seq_addr;
      end
      S_END: begin
        mop_nxt         = bcast_mop(MCMD_RUN_END);
        tag_nxt.run_end = 1'b1;
      end
      S_APPLY: mop_nxt = bcast_mop(MCMD_APPLY);
      S_IDLE: begin
        if (cmd_pend_r) begin
          mop_nxt = cmd_mop_r;
        end else if (ext_accept) begin
          mop_nxt = i_ext_mop;
        end
      end
      default: ;
    endcase
    if (abort_req || (running && i_lock)) begin
      seq_abort = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mop_r  <= '0;
      tagq_r <= '0;
    end else begin
      mop_r     <= mop_nxt;
      tagq_r[0] <= tag_nxt;
      for (int k = 1; k < TAGQ_DEPTH; k++) begin
        tagq_r[k] <= tagq_r[k-1];
      end
      // Fails of an aborted run are not logged
      if (state_r == S_ABORT) begin
        for (int k = 0; k < TAGQ_DEPTH; k++) begin
          tagq_r[k].read      <= 1'b0;
          tagq_r[k].run_start <= 1'b0;
          tagq_r[k].run_end   <= 1'b0;
        end
      end
    end
  end

  assign o_mop = mop_r;

  // Pending register command (apply, clear soft repair, read-back)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pend_r <= 1'b0;
      cmd_mop_r  <= '0;
    end else if (cmd_pend_r && (state_r == S_IDLE)) begin
      cmd_pend_r <= 1'b0;
    end else if (wr && !rsp_error_nxt && (offset == MB_CTRL) && !ctrl_abort &&
                 (ctrl_apply || ctrl_clear_soft)) begin
      cmd_pend_r <= 1'b1;
      cmd_mop_r  <= bcast_mop(ctrl_apply ? MCMD_APPLY : MCMD_CLEAR_SOFT);
    end else if (rb_start) begin
      cmd_pend_r        <= 1'b1;
      cmd_mop_r         <= '0;
      cmd_mop_r.cmd     <= MCMD_READBACK;
      cmd_mop_r.collar  <= wdata[RBSEL_COLLAR_LSB+:COLLAR_ID_W];
      cmd_mop_r.arg     <= 16'(wdata[RBSEL_INDEX_LSB+:4]);
    end
  end

  // Run state machine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= S_RESET_ABORT;
      alive_r     <= 1'b0;
      pass_r      <= '0;
      wait_r      <= '0;
      pass_fail_r <= 1'b0;
      done_r      <= 1'b0;
      fail_r      <= 1'b0;
      aborted_r   <= 1'b0;
      late_r      <= 1'b0;
      late_mask_r <= '0;
      irq_done_r  <= 1'b0;
      irq_fail_r  <= 1'b0;
    end else begin
      alive_r    <= 1'b1;
      irq_done_r <= 1'b0;
      irq_fail_r <= 1'b0;
      if (log_push) begin
        pass_fail_r <= 1'b1;
      end
      case (state_r)
        S_RESET_ABORT: state_r <= S_IDLE;
        S_IDLE: begin
          if (start_req) begin
            state_r     <= S_START;
            pass_r      <= '0;
            done_r      <= 1'b0;
            fail_r      <= 1'b0;
            aborted_r   <= 1'b0;
            late_r      <= 1'b0;
            late_mask_r <= '0;
          end
        end
        S_START: begin
          state_r     <= S_MARCH;
          pass_fail_r <= 1'b0;
        end
        S_MARCH: begin
          if (seq_last) begin
            state_r <= S_END;
          end
        end
        S_END: begin
          state_r <= S_WAIT;
          wait_r  <= '0;
        end

        // Every acknowledging collar reports, or the pass is late
        S_WAIT: begin
          wait_r <= wait_r + WAIT_W'(1);
          if (all_reported) begin
            state_r <= ((mode_r == MMODE_REPAIR) && pass_fail_r && !last_pass) ? S_APPLY
                                                                                : S_RESULT;
          end else if (verdict_late) begin
            state_r     <= S_RESULT;
            late_r      <= 1'b1;
            late_mask_r <= awaiting;
          end
        end
        S_APPLY: begin
          state_r <= S_GAP;
          wait_r  <= WAIT_W'(WAIT_APPLY);
        end
        S_GAP: begin
          if (wait_r != '0) begin
            wait_r <= wait_r - WAIT_W'(1);
          end else begin
            pass_r  <= pass_r + PASS_W'(1);
            state_r <= S_START;
          end
        end
        S_ABORT: begin
          state_r   <= S_DONE;
          fail_r    <= 1'b1;
          aborted_r <= 1'b1;
        end
        S_RESULT: begin
          state_r <= S_DONE;
          fail_r  <= pass_fail_r || late_r;
        end
        S_DONE: begin
          state_r    <= S_IDLE;
          done_r     <= 1'b1;
          irq_done_r <= 1'b1;
          irq_fail_r <= fail_r;
        end
        default: state_r <= S_IDLE;
      endcase

      // Abort wins over every run state
      if ((abort_req || i_lock) && running && (state_r != S_ABORT) &&
          (state_r != S_RESULT) && (state_r != S_DONE)) begin
        state_r <= S_ABORT;
      end
    end
  end

  assign last_pass = ((pass_r + PASS_W'(1)) >= passes_r);

  // ===========================================================================
  // Start acknowledge and pass report
  // ===========================================================================
  // Reports count from the RUN_END slot of the fail return on
  assign end_seen     = end_seen_r || fail_tag.run_end;
  assign awaiting     = acked_r & ~reported_r & ~(end_seen ? mfail_r : '0);
  assign all_reported = end_seen && (awaiting == '0);
  assign verdict_late = (wait_r == WAIT_W'(VERDICT_TIMEOUT + 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acked_r    <= '0;
      reported_r <= '0;
      end_seen_r <= 1'b0;
    end else if (state_r == S_START) begin
      acked_r    <= '0;
      reported_r <= '0;
      end_seen_r <= 1'b0;
    end else begin
      if (fail_tag.run_start) begin
        acked_r <= mfail_r;
      end
      if ((state_r == S_WAIT) && end_seen) begin
        end_seen_r <= 1'b1;
        reported_r <= reported_r | mfail_r;
      end
    end
  end

  assign o_done     = done_r;
  assign o_fail     = fail_r;
  assign o_irq_done = irq_done_r;
  assign o_irq_fail = irq_fail_r;

  // ===========================================================================
  // Fail return, sticky mask and log
  // ===========================================================================
  assign fail_tag  = tagq_r[TAGQ_DEPTH-1];
  assign log_push  = fail_tag.read && (mfail_r != '0) && (state_r != S_ABORT);
  assign log_flush = start_req || (wr && (offset == MB_CTRL) && !ctrl_abort && ctrl_clear_log);

  assign log_in.pass = fail_tag.pass;
  assign log_in.elem = fail_tag.elem;
  assign log_in.op   = fail_tag.op;
  assign log_in.addr = fail_tag.addr;
  assign log_in.mask = mfail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mfail_r     <= '0;
      fail_mask_r <= '0;
      log_ovf_r   <= '0;
    end else begin
      mfail_r <= i_mfail;
      if (start_req) begin
        fail_mask_r <= '0;
      end else if (fail_tag.read && (state_r != S_ABORT)) begin
        fail_mask_r <= fail_mask_r | mfail_r;
      end
      if (log_flush) begin
        log_ovf_r <= '0;
      end else if (log_push && !log_ready && (log_ovf_r != '1)) begin
        log_ovf_r <= log_ovf_r + DATA_W'(1);
      end
    end
  end

  kd_fifo #(
    .WIDTH (MLOG_W),
    .DEPTH (MLOG_DEPTH)
  ) u_log (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_flush (log_flush),
    .i_valid (log_push),
    .o_ready (log_ready),
    .i_data  (log_in),
    .o_valid (log_valid),
    .i_ready (log_pop),
    .o_data  (log_head),
    .o_count (log_count),
    /* verilator lint_off PINCONNECTEMPTY */
    // Lossy log needs only the ready
    .o_free  ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ===========================================================================
  // Read-back
  // ===========================================================================
  always_comb begin
    rb_sel_value = '0;
    rb_sel_value[RBSEL_INDEX_LSB+:4]            = wdata[RBSEL_INDEX_LSB+:4];
    rb_sel_value[RBSEL_COLLAR_LSB+:COLLAR_ID_W] = wdata[RBSEL_COLLAR_LSB+:COLLAR_ID_W];
  end

  assign rb_start_ext = ext_accept && (i_ext_mop.cmd == MCMD_READBACK);

  // Collars not answering hold their bytes at zero
  always_comb begin
    mrb_or = '0;
    for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
      mrb_or = mrb_or | i_mrb_data[k];
    end
  end

  always_comb begin
    rb_word_full = rb_word_r;
    rb_word_full[RB_W*rb_byte_r+:RB_W] = mrb_data_r;
  end

  assign rb_timeout  = rb_busy_r && (rb_timer_r == RB_TIMER_W'(RB_TIMEOUT));
  assign rb_complete = rb_busy_r &&
                       ((mrb_valid_r && (rb_byte_r == BYTE_IDX_W'(RB_BYTES - 1))) || rb_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrb_valid_r    <= 1'b0;
      mrb_data_r     <= '0;
      rb_busy_r      <= 1'b0;
      rb_ext_r       <= 1'b0;
      rb_master_r    <= MASTER_APB;
      rb_timer_r     <= '0;
      rb_byte_r      <= '0;
      rb_word_r      <= '0;
      rb_sel_wr_r    <= '0;
      rb_data_r      <= '0;
      rb_sel_r       <= '0;
      ext_rb_valid_r <= 1'b0;
      ext_rb_data_r  <= '0;
    end else begin
      mrb_valid_r <= |i_mrb_valid;
      mrb_data_r  <= mrb_or;
      ext_rb_valid_r <= 1'b0;

      if (rb_start || rb_start_ext) begin
        rb_busy_r   <= 1'b1;
        rb_ext_r    <= !rb_start;
        rb_master_r <= i_reg_req.master;
        rb_timer_r  <= '0;
        rb_byte_r   <= '0;
        rb_word_r   <= '0;
        rb_sel_wr_r <= rb_sel_value;
      end else if (rb_busy_r) begin
        rb_timer_r <= rb_timer_r + RB_TIMER_W'(1);
        if (mrb_valid_r) begin
          rb_word_r <= rb_word_full;
          rb_byte_r <= rb_byte_r + BYTE_IDX_W'(1);
        end
        if (rb_complete) begin
          rb_busy_r <= 1'b0;
          if (rb_ext_r) begin
            ext_rb_valid_r <= 1'b1;
            ext_rb_data_r  <= rb_timeout ? '0 : rb_word_full;
          end else begin
            rb_data_r[rb_master_r] <= rb_timeout ? '0 : rb_word_full;
            rb_sel_r[rb_master_r]  <= rb_sel_wr_r | (DATA_W'(rb_timeout) << RBSEL_TIMEOUT_BIT);
          end
        end
      end
    end
  end

  assign o_ext_rb_valid = ext_rb_valid_r;
  assign o_ext_rb_data  = ext_rb_data_r;

  assign rb_busy     = rb_busy_r;
  assign rb_reg_done = rb_complete && !rb_ext_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rb_one_at_a_time : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rb_start || rb_start_ext) |-> !rb_busy_r && !(rb_start && rb_start_ext));
  a_rb_completes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rb_busy_r |-> (rb_timer_r <= RB_TIMER_W'(RB_TIMEOUT)));
  a_seq_in_march : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_MARCH) |-> seq_valid);
  a_one_answer : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_valid |-> !rsp_wait_rb_r);
  a_fail_before_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_done) |-> $stable(o_fail));
  a_ext_only_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ext_accept |-> !running);
  a_log_no_overflow : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    log_count <= LOG_CNT_W'(MLOG_DEPTH));
  a_fail_has_tag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r inside {S_MARCH, S_END}) && (mfail_r != '0))
      |-> (fail_tag.read || fail_tag.run_start));
  a_verdict_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_WAIT) |-> (wait_r <= WAIT_W'(VERDICT_TIMEOUT + 1)));
  a_verdict_ends : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == S_WAIT) && verdict_late) |=> (state_r != S_WAIT));
  a_late_only_awaiting : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (late_mask_r & ~acked_r) == '0);
  a_no_apply_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_APPLY) |-> !last_pass && !late_r);
`endif

endmodule
