// =============================================================================
// kd_mbist_ctrl.sv : March controller for 32 memory collars
// =============================================================================

module kd_mbist_ctrl (
  input  logic                                                              i_clk,
  input  logic                                                              i_rst_n,
  input  logic                                                              i_lock,

  // Register slave
  input  logic                                                              i_reg_valid,
  input  kd_pkg::reg_req_t                                                  i_reg_req,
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
  output logic                                                              o_irq_fail,

  // BIST scheduler
  input  logic                                                              i_sched_start_valid,
  output logic                                                              o_sched_start_ready,
  input  logic [kd_pkg::COLLARS_PER_MBIST-1:0]                              i_sched_mem_sel,
  input  logic                                                              i_sched_abort,
  output logic                                                              o_sched_end,
  output kd_pkg::eng_end_e                                                  o_sched_end_result,
  input  logic                                                              i_sched_own
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  localparam int unsigned TAGQ_DEPTH = MOP_FAIL_DELAY + 2;

  typedef enum logic [3:0] {
    S_RESET_ABORT,
    S_IDLE,
    S_PRE_ABORT,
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
  // Configuration
  // ===========================================================================
  mbist_mode_e                          mode;
  logic [PASS_W-1:0]                    passes;
  logic [DEPTH_W-1:0]                   depth;
  background_e                          bg;
  logic [NELEM_W-1:0]                   nelem;
  ucode_t [MARCH_ELEMENTS-1:0]          ucode;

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
  logic [COLLARS_PER_MBIST-1:0]         late_mask_r;
  logic                                 running;
  logic                                 last_pass;
  logic                                 start_req;
  logic                                 abort_req;

  // Memory select
  logic [COLLARS_PER_MBIST-1:0]         mem_sel;
  logic [COLLARS_PER_MBIST-1:0]         run_sel;
  logic                                 sel_all;
  logic [COLLARS_PER_MBIST-1:0]         pending_r;
  logic [COLLARS_PER_MBIST-1:0]         pending_rest;
  logic [COLLAR_ID_W-1:0]               pending_collar;
  logic                                 pending_last;
  logic                                 start_more_r;

  // Scheduler handshake
  logic                                 sched_take;
  logic                                 sched_run_r;
  logic                                 sched_abort;
  logic                                 sched_ready_r;
  logic                                 sched_ready_nxt;
  logic                                 sched_end_r;
  eng_end_e                             sched_result_r;
  logic                                 start_now;
  logic                                 stop_req;

  // Start acknowledge and pass report
  logic [COLLARS_PER_MBIST-1:0]         acked;
  logic [COLLARS_PER_MBIST-1:0]         awaiting;
  logic                                 all_reported;
  logic                                 verdict_late;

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
  logic                                 cmd_valid;
  logic                                 cmd_ready;
  mop_t                                 cmd_mop;
  logic                                 cmd_load;
  logic                                 ext_accept;

  // Read-back
  logic                                 rb_start;
  logic                                 rb_start_ext;
  logic [DATA_W-1:0]                    rb_sel_value;
  logic                                 rb_busy;
  logic                                 rb_reg_done;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_sel;
  logic [NUM_MASTERS-1:0][DATA_W-1:0]   rb_data;

  // Fail return and log
  logic [COLLARS_PER_MBIST-1:0]         mfail_r;
  mtag_t                                fail_tag;
  logic [COLLARS_PER_MBIST-1:0]         fail_mask;
  logic                                 log_push;
  logic                                 log_valid;
  logic                                 log_pop;
  logic                                 log_flush;
  mlog_t                                log_head;
  logic [MLOG_CNT_W-1:0]                log_count;
  logic [DATA_W-1:0]                    log_overflow;

  assign running = (state_r != S_IDLE) && (state_r != S_RESET_ABORT);

  // ===========================================================================
  // Registers
  // ===========================================================================
  kd_mbist_ctrl_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_hold          (i_hold),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (o_reg_rsp_valid),
    .o_reg_rsp       (o_reg_rsp),
    .o_mode          (mode),
    .o_passes        (passes),
    .o_depth         (depth),
    .o_bg            (bg),
    .o_nelem         (nelem),
    .o_ucode         (ucode),
    .o_start         (start_req),
    .o_abort         (abort_req),
    .i_running       (running),
    .i_done          (done_r),
    .i_fail          (fail_r),
    .i_aborted       (aborted_r),
    .i_late          (late_r),
    .i_pass          (pass_r),
    .i_fail_mask     (fail_mask),
    .i_late_mask     (late_mask_r),
    .o_cmd_valid     (cmd_valid),
    .i_cmd_ready     (cmd_ready),
    .o_cmd_mop       (cmd_mop),
    .o_cmd_load      (cmd_load),
    .o_mem_sel       (mem_sel),
    .i_sched_take    (sched_take),
    .i_sched_mem_sel (i_sched_mem_sel),
    .i_sched_own     (i_sched_own),
    .o_rb_start      (rb_start),
    .o_rb_sel        (rb_sel_value),
    .i_rb_busy       (rb_busy),
    .i_rb_start_ext  (rb_start_ext),
    .i_rb_done       (rb_reg_done),
    .i_rb_sel        (rb_sel),
    .i_rb_data       (rb_data),
    .o_log_pop       (log_pop),
    .o_log_flush     (log_flush),
    .i_log_valid     (log_valid),
    .i_log_head      (log_head),
    .i_log_count     (log_count),
    .i_log_overflow  (log_overflow)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  kd_mbist_ctrl_seq u_seq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_ucode     (ucode),
    .i_last_elem (ELEM_IDX_W'(nelem - NELEM_W'(1))),
    .i_last_addr (MEM_ADDR_W'(depth - DEPTH_W'(1))),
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
  // Scheduler start and abort
  // ===========================================================================
  assign sched_take  = i_sched_start_valid && o_sched_start_ready;
  assign sched_abort = i_sched_abort && (sched_run_r || sched_take);
  assign start_now   = start_req || sched_take;
  assign stop_req    = abort_req || sched_abort || i_lock;

  // Ready is a flop, cut by the lock and the fuse hold in the same cycle so
  // that no start is taken while either is high
  assign sched_ready_nxt = (state_r == S_IDLE) && !start_now && !rb_busy && !rb_start &&
                           !rb_start_ext && !cmd_valid && !cmd_load;
  assign o_sched_start_ready = sched_ready_r && !i_lock && !i_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_ready_r  <= 1'b0;
      sched_run_r    <= 1'b0;
      sched_end_r    <= 1'b0;
      sched_result_r <= ENG_PASS;
    end else begin
      sched_ready_r <= sched_ready_nxt;
      sched_end_r   <= 1'b0;
      if (sched_take) begin
        sched_run_r <= 1'b1;
      end else if ((state_r == S_DONE) && sched_run_r) begin
        sched_run_r    <= 1'b0;
        sched_end_r    <= 1'b1;
        sched_result_r <= aborted_r ? ENG_ABORTED : (fail_r ? ENG_FAIL : ENG_PASS);
      end
    end
  end

  assign o_sched_end        = sched_end_r;
  assign o_sched_end_result = sched_result_r;

  // ===========================================================================
  // Memory select
  // ===========================================================================
  // A scheduled start loads its mask into MEM_SEL at the edge that takes it
  assign run_sel      = sched_take ? i_sched_mem_sel : mem_sel;
  assign sel_all      = (mem_sel == '1);
  assign pending_rest = pending_r & (pending_r - COLLARS_PER_MBIST'(1));
  assign pending_last = (pending_rest == '0);

  always_comb begin
    pending_collar = '0;
    for (int k = COLLARS_PER_MBIST - 1; k >= 0; k--) begin
      if (pending_r[k]) begin
        pending_collar = COLLAR_ID_W'(k);
      end
    end
  end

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

  function automatic mop_t collar_mop(input mcmd_e cmd, input logic [COLLAR_ID_W-1:0] collar);
    mop_t m;
    m        = '0;
    m.cmd    = cmd;
    m.collar = collar;
    return m;
  endfunction

  assign cmd_ready       = (state_r == S_IDLE);
  assign ext_accept      = i_ext_mop_valid && o_ext_mop_ready;
  assign o_ext_mop_ready = alive_r && (state_r == S_IDLE) && !rb_busy && !cmd_valid && !sched_take;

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

      // Takes out of test any collar left there by an injected RUN_START
      S_PRE_ABORT: mop_nxt = bcast_mop(MCMD_ABORT);

      S_START: begin
        if (sel_all) begin
          mop_nxt = bcast_mop(MCMD_RUN_START);
        end else if (pending_r != '0) begin
          mop_nxt = collar_mop(MCMD_RUN_START, pending_collar);
        end
        if (mop_nxt.cmd == MCMD_RUN_START) begin
          mop_nxt.arg                     = 16'(mode);
          mop_nxt.arg[RUN_ARG_RETEST_BIT] = (pass_r != '0);
          tag_nxt.run_start               = 1'b1;
        end
        seq_begin = sel_all || pending_last;
      end
      S_MARCH: begin
        mop_nxt        = bcast_mop(seq_read ? MCMD_READ : MCMD_WRITE);
        mop_nxt.addr   = seq_addr;
        mop_nxt.bg     = bg;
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
      S_APPLY: mop_nxt = sel_all ? bcast_mop(MCMD_APPLY) : collar_mop(MCMD_APPLY, pending_collar);
      S_IDLE: begin
        if (cmd_valid) begin
          mop_nxt = cmd_mop;
        end else if (ext_accept) begin
          mop_nxt = i_ext_mop;
        end
      end
      default: ;
    endcase
    if (abort_req || sched_abort || (running && i_lock)) begin
      seq_abort = 1'b1;
    end
  end

  // Tags travel beside each op and meet its fail return
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mop_r   <= '0;
      tagq_r  <= '0;
      mfail_r <= '0;
    end else begin
      mop_r     <= mop_nxt;
      mfail_r   <= i_mfail & mem_sel;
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

  assign o_mop    = mop_r;
  assign fail_tag = tagq_r[TAGQ_DEPTH-1];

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
      pending_r    <= '0;
      start_more_r <= 1'b0;
    end else begin
      alive_r    <= 1'b1;
      irq_done_r <= 1'b0;
      irq_fail_r <= 1'b0;
      // 1 only in the cycle after an S_START cycle that left collars to
      // start, so the first S_START cycle of every pass clears the
      // acknowledge set, also after an abort in a partial selection's starts
      start_more_r <= (state_r == S_START) && !sel_all && !pending_last;
      if (log_push) begin
        pass_fail_r <= 1'b1;
      end
      case (state_r)
        S_RESET_ABORT: state_r <= S_IDLE;
        S_IDLE: begin
          if (start_now) begin
            state_r     <= (run_sel == '1) ? S_START : S_PRE_ABORT;
            pending_r   <= run_sel;
            pass_r      <= '0;
            done_r      <= 1'b0;
            fail_r      <= 1'b0;
            aborted_r   <= 1'b0;
            late_r      <= 1'b0;
            late_mask_r <= '0;
          end
        end
        S_PRE_ABORT: state_r <= S_START;

        // One RUN_START per selected collar unless every collar is selected
        S_START: begin
          pass_fail_r  <= 1'b0;
          pending_r    <= pending_rest;
          if (sel_all || pending_last) begin
            state_r <= S_MARCH;
          end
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
            state_r <= ((mode == MMODE_REPAIR) && pass_fail_r && !last_pass) ? S_APPLY
                                                                              : S_RESULT;
            pending_r <= mem_sel;
          end else if (verdict_late) begin
            state_r     <= S_RESULT;
            late_r      <= 1'b1;
            late_mask_r <= awaiting;
          end
        end
        S_APPLY: begin
          pending_r <= pending_rest;
          if (sel_all || pending_last) begin
            state_r <= S_GAP;
            wait_r  <= WAIT_W'(WAIT_APPLY);
          end
        end
        S_GAP: begin
          if (wait_r != '0) begin
            wait_r <= wait_r - WAIT_W'(1);
          end else begin
            pass_r    <= pass_r + PASS_W'(1);
            state_r   <= S_START;
            pending_r <= mem_sel;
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

      // Abort wins over every run state, and over a start in the same cycle
      if (stop_req && (running || start_now) && (state_r != S_ABORT) &&
          (state_r != S_RESULT) && (state_r != S_DONE)) begin
        state_r <= S_ABORT;
      end
    end
  end

  assign last_pass = ((pass_r + PASS_W'(1)) >= passes);

  assign o_done     = done_r;
  assign o_fail     = fail_r;
  assign o_irq_done = irq_done_r;
  assign o_irq_fail = irq_fail_r;

  // ===========================================================================
  // Start acknowledge and pass report
  // ===========================================================================
  kd_mbist_ctrl_verdict u_verdict (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_clear        ((state_r == S_START) && !start_more_r),
    .i_waiting      (state_r == S_WAIT),
    .i_wait_count   (wait_r),
    .i_run_start    (fail_tag.run_start),
    .i_run_end      (fail_tag.run_end),
    .i_mfail        (mfail_r),
    .o_acked        (acked),
    .o_awaiting     (awaiting),
    .o_all_reported (all_reported),
    .o_late         (verdict_late)
  );

  // ===========================================================================
  // Sticky fail mask and log
  // ===========================================================================
  kd_mbist_ctrl_log u_log (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_tag       (fail_tag),
    .i_mfail     (mfail_r),
    .i_abort     (state_r == S_ABORT),
    .o_push      (log_push),
    .i_start     (start_now),
    .i_flush     (log_flush),
    .i_pop       (log_pop),
    .o_fail_mask (fail_mask),
    .o_valid     (log_valid),
    .o_head      (log_head),
    .o_count     (log_count),
    .o_overflow  (log_overflow)
  );

  // ===========================================================================
  // Read-back
  // ===========================================================================
  assign rb_start_ext = ext_accept && (i_ext_mop.cmd == MCMD_READBACK);

  kd_mbist_ctrl_rb u_rb (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_start        (rb_start),
    .i_start_ext    (rb_start_ext),
    .i_master       (i_reg_req.master),
    .i_sel          (rb_sel_value),
    .o_busy         (rb_busy),
    .o_reg_done     (rb_reg_done),
    .i_mrb_valid    (i_mrb_valid),
    .i_mrb_data     (i_mrb_data),
    .o_rb_sel       (rb_sel),
    .o_rb_data      (rb_data),
    .o_ext_rb_valid (o_ext_rb_valid),
    .o_ext_rb_data  (o_ext_rb_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_seq_in_march : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_MARCH) |-> seq_valid);
  a_fail_before_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_done) |-> $stable(o_fail));
  a_ext_only_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ext_accept |-> !running);
  a_fail_has_tag : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r inside {S_MARCH, S_END}) && (mfail_r != '0))
      |-> (fail_tag.read || fail_tag.run_start));
  a_verdict_ends : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == S_WAIT) && verdict_late) |=> (state_r != S_WAIT));
  a_late_only_awaiting : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (late_mask_r & ~acked) == '0);
  a_no_apply_last : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_APPLY) |-> !last_pass && !late_r);

  // Scheduler handshake
  a_sched_take_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> (state_r == S_IDLE) && !rb_busy && !cmd_valid && !i_hold);
  a_sched_take_unlocked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> !i_lock);
  a_sched_take_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_take |-> !start_req && !ext_accept && !sched_run_r);
  a_sched_end_owned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_end |-> $past(sched_run_r) && !sched_run_r);
  a_sched_end_done : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_end |-> o_irq_done && $rose(o_done));
  a_sched_one_end : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_end |=> !o_sched_end);
  a_sched_run_busy : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sched_run_r |-> running);

  // Unselected collars get no RUN_START or APPLY
  a_start_selected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r inside {S_START, S_APPLY}) && (mop_nxt.cmd != MCMD_NOP))
      |-> (mop_nxt.bcast ? sel_all : mem_sel[mop_nxt.collar]));
  a_apply_pending : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == S_APPLY) && !sel_all) |-> (pending_r != '0));
`endif

endmodule
