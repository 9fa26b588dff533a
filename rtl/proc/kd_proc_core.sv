// =============================================================================
// kd_proc_core.sv : test processor sequencer and loop and call stacks
// =============================================================================

module kd_proc_core
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_lock,
  input  logic                              i_fetch_error,

  // Control from the register block
  input  logic                              i_start,
  input  logic [PROG_AW-1:0]                i_start_pc,
  input  logic                              i_abort,

  // Status
  output proc_status_e                      o_status,
  output proc_error_e                       o_err_code,
  output logic [INSN_IMM_W-1:0]             o_halt_code,
  output logic [PC_W-1:0]                   o_err_pc,
  output logic [PC_W-1:0]                   o_pc,
  output logic [LOOP_PTR_W-1:0]             o_loop_depth,
  output logic [CALL_PTR_W-1:0]             o_call_depth,
  output logic                              o_running,
  output logic                              o_irq_halt,
  output logic                              o_irq_error,

  // Instruction fetch and datapath
  output logic                              o_ram_en,
  output logic [PROG_AW-1:0]                o_ram_addr,
  output logic                              o_decode,
  output logic                              o_exec,
  input  opcode_e                           i_op,
  input  logic [INSN_IMM_W-1:0]             i_imm16,
  input  logic [INSN_IMM20_W-1:0]           i_imm20,
  input  logic [DATA_W-1:0]                 i_opa,
  input  logic [DATA_W-1:0]                 i_opc,
  input  logic                              i_branch_take,
  output logic                              o_set_flag,

  // Transfer block
  output core_state_e                       o_state,
  output logic                              o_abort_pend,
  output logic                              o_send_start,
  output logic [DATA_W-1:0]                 o_cnt,
  input  core_state_e                       i_io_state_nxt,
  input  logic                              i_io_error,
  input  logic                              i_io_cnt_dec,
  input  logic                              i_io_flush,

  // Program word stream
  output logic                              o_st_start,
  output stream_mode_e                      o_st_mode,
  output logic [PC_W-1:0]                   o_st_addr,
  output logic [DATA_W-1:0]                 o_st_count,
  output logic                              o_st_flush,
  input  logic                              i_st_busy,

  // Shift engine and external master
  output logic                              o_sh_start,
  output shift_mode_e                       o_sh_mode,
  output shift_target_e                     o_sh_target,
  output logic [DATA_W-1:0]                 o_sh_nbits,
  output logic                              o_sh_compare,
  output logic                              o_sh_capture,
  output logic                              o_sh_exit,
  output logic                              o_sh_abort,
  input  logic                              i_sh_busy,
  output logic                              o_xcfg_wr,
  output logic [DATA_W-1:0]                 o_xcfg_data,
  output logic                              o_trst_start,
  output logic [INSN_IMM_W-1:0]             o_trst_periods,

  // Sync pins, inputs already synchronized
  output logic [NUM_SYNC-1:0]               o_sync,
  input  logic [NUM_SYNC-1:0]               i_sync_s
);

  localparam logic [PC_W:0] PROG_END = (PC_W + 1)'(PROG_DEPTH);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  core_state_e                      state_r;
  core_state_e                      state_nxt;
  proc_status_e                     status_r;
  proc_status_e                     status_nxt;
  proc_error_e                      err_code_r;
  proc_error_e                      err_code_nxt;
  logic [INSN_IMM_W-1:0]            halt_code_r;
  logic [INSN_IMM_W-1:0]            halt_code_nxt;
  logic [PC_W-1:0]                  err_pc_r;
  logic [PC_W-1:0]                  err_pc_nxt;
  logic                             irq_halt_nxt;
  logic                             irq_error_nxt;
  logic                             irq_halt_r;
  logic                             irq_error_r;

  logic [PC_W-1:0]                  pc_r;
  logic [PC_W-1:0]                  pc_nxt;
  logic [PC_W-1:0]                  next_pc_r;
  logic [PC_W-1:0]                  next_pc_nxt;
  logic [DATA_W-1:0]                cnt_r;
  logic [DATA_W-1:0]                cnt_nxt;
  logic [DATA_W-1:0]                words_r;
  logic [DATA_W-1:0]                words_nxt;

  logic                             set_sel_flag;

  logic                             stack_clear;
  logic                             loop_push;
  logic                             loop_dec;
  logic                             loop_pop;
  logic [DATA_W-1:0]                loop_push_cnt;
  logic [LOOP_PTR_W-1:0]            loop_depth;
  logic [PC_W-1:0]                  loop_start;
  logic                             loop_last;
  logic                             call_push;
  logic                             call_pop;
  logic [CALL_PTR_W-1:0]            call_depth;
  logic [PC_W-1:0]                  call_pc;

  logic                             abort_pend_r;
  proc_error_e                      abort_code_r;
  logic                             abort_new;
  proc_error_e                      abort_new_code;

  logic [NUM_SYNC-1:0]              sync_r;
  logic [NUM_SYNC-1:0]              sync_nxt;

  // ---------------------------------------------------------------------------
  // Instruction fields
  // ---------------------------------------------------------------------------
  opcode_e                          op;
  logic [INSN_IMM_W-1:0]            imm16;
  logic [INSN_IMM20_W-1:0]          imm20;
  logic [PC_W-1:0]                  jump_pc;
  logic [PC_W-1:0]                  pc_plus1;
  shift_target_e                    target;
  logic                             target_ok;
  logic                             opt_compare;
  logic [PC_W:0]                    end_addr;

  assign op          = i_op;
  assign imm16       = i_imm16;
  assign imm20       = i_imm20;
  assign jump_pc     = PC_W'(imm16[PROG_AW-1:0]);
  assign pc_plus1    = pc_r + PC_W'(1);
  assign target      = shift_target_e'(imm16[SHIFT_TARGET_LSB+:TARGET_W]);
  assign target_ok   = (imm16[SHIFT_TARGET_LSB+:TARGET_W] <= TARGET_W'(TARGET_CHAIN3));
  assign opt_compare = imm16[SHIFT_COMPARE_BIT];
  assign end_addr    = (PC_W + 1)'(pc_r) + (PC_W + 1)'(1) + (PC_W + 1)'(words_r);

  // ---------------------------------------------------------------------------
  // Abort causes
  // ---------------------------------------------------------------------------
  always_comb begin
    abort_new      = (status_r == PROC_RUNNING) && !abort_pend_r &&
                     (i_lock || i_fetch_error || i_abort);
    abort_new_code = PERR_ABORT;
    if (i_lock) begin
      abort_new_code = PERR_LOCK;
    end else if (i_fetch_error) begin
      abort_new_code = PERR_FETCH;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt       = state_r;
    status_nxt      = status_r;
    err_code_nxt    = err_code_r;
    halt_code_nxt   = halt_code_r;
    err_pc_nxt      = err_pc_r;
    irq_halt_nxt    = 1'b0;
    irq_error_nxt   = 1'b0;
    pc_nxt          = pc_r;
    next_pc_nxt     = next_pc_r;
    cnt_nxt         = cnt_r;
    words_nxt       = words_r;
    set_sel_flag    = 1'b0;
    stack_clear     = 1'b0;
    loop_push       = 1'b0;
    loop_push_cnt   = '0;
    loop_dec        = 1'b0;
    loop_pop        = 1'b0;
    call_push       = 1'b0;
    call_pop        = 1'b0;
    sync_nxt        = sync_r;

    o_ram_en        = 1'b0;
    o_ram_addr      = pc_r[PROG_AW-1:0];
    o_st_start      = 1'b0;
    o_st_mode       = STREAM_PLAIN;
    o_st_addr       = pc_plus1;
    o_st_count      = cnt_r;
    o_st_flush      = 1'b0;
    o_send_start    = 1'b0;
    o_sh_start      = 1'b0;
    o_sh_mode       = SMODE_SHIFT;
    o_sh_target     = target;
    o_sh_nbits      = i_opa;
    o_sh_compare    = opt_compare;
    o_sh_capture    = imm16[SHIFT_CAPTURE_BIT];
    o_sh_exit       = imm16[SHIFT_EXIT_BIT];
    o_sh_abort      = 1'b0;
    o_xcfg_wr       = 1'b0;
    o_xcfg_data     = i_opa;
    o_trst_start    = 1'b0;
    o_trst_periods  = imm16;

    case (state_r)
      CS_IDLE: begin
        if (i_start) begin
          state_nxt      = CS_FETCH;
          status_nxt     = PROC_RUNNING;
          err_code_nxt   = PERR_NONE;
          halt_code_nxt  = '0;
          pc_nxt         = PC_W'(i_start_pc);
          stack_clear    = 1'b1;
        end
      end

      CS_FETCH: begin
        if (abort_pend_r) begin
          state_nxt = CS_IDLE;
        end else if (pc_r[PC_W-1]) begin
          state_nxt    = CS_IDLE;
          err_code_nxt = PERR_PC_OVERFLOW;
        end else begin
          o_ram_en  = 1'b1;
          state_nxt = CS_DECODE;
        end
      end

      CS_DECODE: begin
        state_nxt = CS_EXEC;
      end

      CS_EXEC: begin
        next_pc_nxt = pc_plus1;
        pc_nxt      = pc_plus1;
        state_nxt   = CS_FETCH;
        if (abort_pend_r) begin
          pc_nxt    = pc_r;
          state_nxt = CS_IDLE;
        end else begin
          case (op)
            // Flag, register and transfer work happens in the datapath and
            // the transfer block
            OP_NOP, OP_FSEL, OP_FSET, OP_FCLR, OP_LDI, OP_LUI, OP_ADDI, OP_MOV: begin
            end
            OP_HALT: begin
              pc_nxt        = pc_r;
              state_nxt     = CS_IDLE;
              status_nxt    = PROC_HALTED;
              halt_code_nxt = imm16;
              irq_halt_nxt  = 1'b1;
            end
            OP_JMP: begin
              pc_nxt = jump_pc;
            end
            OP_CALL: begin
              if (call_depth == CALL_PTR_W'(CALL_DEPTH)) begin
                err_code_nxt = PERR_STACK_OVER;
              end else begin
                call_push = 1'b1;
                pc_nxt    = jump_pc;
              end
            end
            OP_RET: begin
              if (call_depth == '0) begin
                err_code_nxt = PERR_STACK_UNDER;
              end else begin
                call_pop = 1'b1;
                pc_nxt   = call_pc;
              end
            end
            OP_JFS, OP_JFC, OP_JRZ, OP_JRNZ: begin
              if (i_branch_take) begin
                pc_nxt = jump_pc;
              end
            end
            OP_LOOPI, OP_LOOPR: begin
              cnt_nxt = (op == OP_LOOPI) ? DATA_W'(imm20) : i_opa;
              if (loop_depth == LOOP_PTR_W'(LOOP_DEPTH)) begin
                err_code_nxt = PERR_LOOP_OVER;
              end else begin
                loop_push     = 1'b1;
                loop_push_cnt = (cnt_nxt == '0) ? '0 : (cnt_nxt - DATA_W'(1));
              end
            end
            OP_ENDL: begin
              if (loop_depth == '0) begin
                err_code_nxt = PERR_LOOP_UNDER;
              end else if (!loop_last) begin
                loop_dec = 1'b1;
                pc_nxt   = loop_start;
              end else begin
                loop_pop = 1'b1;
              end
            end
            OP_RWR, OP_RRD, OP_RWAIT: begin
              pc_nxt    = pc_r;
              state_nxt = CS_BUS_REQ;
            end
            OP_SYNCO: begin
              for (int unsigned s = 0; s < NUM_SYNC; s++) begin
                if (imm16[SYNCO_SELECT_LSB+s]) begin
                  sync_nxt[s] = imm16[SYNCO_VALUE_LSB+s];
                end
              end
            end
            OP_SYNCW: begin
              pc_nxt    = pc_r;
              cnt_nxt   = i_opc;
              state_nxt = CS_SYNCW;
            end
            OP_WAITI, OP_WAITR: begin
              cnt_nxt = (op == OP_WAITI) ? DATA_W'(imm20) : i_opa;
              if (cnt_nxt != '0) begin
                pc_nxt    = pc_r;
                state_nxt = CS_WAIT;
              end
            end
            OP_RUNCLK: begin
              if (!target_ok) begin
                err_code_nxt = PERR_ILLEGAL;
              end else begin
                pc_nxt     = pc_r;
                o_sh_start = 1'b1;
                o_sh_mode  = SMODE_CLOCK;
                state_nxt  = CS_XFER;
              end
            end
            OP_XCFG: begin
              o_xcfg_wr = 1'b1;
            end
            OP_XTRST: begin
              pc_nxt       = pc_r;
              o_trst_start = 1'b1;
              state_nxt    = CS_XFER;
            end
            OP_XTMS, OP_SHIFT, OP_SEND: begin
              pc_nxt    = pc_r;
              state_nxt = CS_PREP_WORDS;
              if (op == OP_XTMS) begin
                cnt_nxt = DATA_W'(1);
              end else if (op == OP_SHIFT) begin
                cnt_nxt = DATA_W'(i_opa[DATA_W-1:BIT_IDX_W]) + DATA_W'(|i_opa[BIT_IDX_W-1:0]);
              end else begin
                cnt_nxt = DATA_W'(i_opa[PKT_LEN_W-1:0]);
              end
              if ((op == OP_SHIFT) && !target_ok) begin
                pc_nxt       = pc_r;
                state_nxt    = CS_FETCH;
                err_code_nxt = PERR_ILLEGAL;
              end
            end
            OP_ENQ: begin
              pc_nxt    = pc_r;
              state_nxt = CS_ENQ;
            end
            OP_NSYNC: begin
              pc_nxt    = pc_r;
              cnt_nxt   = i_opc;
              state_nxt = CS_NSYNC_TAG;
            end
            default: begin
              err_code_nxt = PERR_ILLEGAL;
            end
          endcase
          if (err_code_nxt != err_code_r) begin
            pc_nxt    = pc_r;
            state_nxt = CS_IDLE;
          end
        end
      end

      CS_WAIT: begin
        cnt_nxt = cnt_r - DATA_W'(1);
        if (abort_pend_r || (cnt_r == DATA_W'(1))) begin
          state_nxt = abort_pend_r ? CS_IDLE : CS_FETCH;
          pc_nxt    = abort_pend_r ? pc_r : next_pc_r;
        end
      end

      CS_SYNCW: begin
        cnt_nxt = cnt_r - DATA_W'(1);
        if (abort_pend_r) begin
          state_nxt = CS_IDLE;
        end else if (i_sync_s[imm16[SYNCW_INDEX_LSB+:SYNC_IDX_W]] == imm16[SYNCW_LEVEL_BIT]) begin
          state_nxt = CS_FETCH;
          pc_nxt    = next_pc_r;
        end else if (cnt_r == '0) begin
          set_sel_flag = 1'b1;
          state_nxt    = CS_FETCH;
          pc_nxt       = next_pc_r;
        end
      end

      CS_PREP_WORDS: begin
        words_nxt = ((op == OP_SHIFT) && opt_compare) ? (cnt_r + {cnt_r[DATA_W-2:0], 1'b0}) : cnt_r;
        state_nxt = CS_PREP_CHECK;
      end

      CS_PREP_CHECK: begin
        next_pc_nxt = end_addr[PC_W-1:0];
        o_st_mode   = (op == OP_SEND) ? STREAM_PAYLOAD :
                      (((op == OP_SHIFT) && opt_compare) ? STREAM_COMPARE : STREAM_PLAIN);
        // SEND has executed, so only a lock withdraws it here
        if (abort_pend_r && ((op != OP_SEND) || (abort_code_r == PERR_LOCK))) begin
          state_nxt = CS_IDLE;
        end else if ((end_addr > PROG_END) || (words_r[DATA_W-1:PC_W] != '0)) begin
          state_nxt    = CS_IDLE;
          err_code_nxt = PERR_PC_OVERFLOW;
        end else if (op == OP_SEND) begin
          o_st_start   = 1'b1;
          o_send_start = 1'b1;
          state_nxt    = CS_SEND_REQ;
        end else begin
          o_st_start = 1'b1;
          o_sh_start = 1'b1;
          o_sh_mode  = (op == OP_XTMS) ? SMODE_TMS : SMODE_SHIFT;
          if (op == OP_XTMS) begin
            o_sh_target = TARGET_EXT;
            o_sh_nbits  = DATA_W'(imm16[XTMS_COUNT_W-1:0]) + DATA_W'(1);
          end
          state_nxt = CS_XFER;
        end
      end

      CS_XFER: begin
        o_sh_abort = abort_pend_r;
        o_st_flush = abort_pend_r;
        if (!i_sh_busy && !i_st_busy) begin
          state_nxt = abort_pend_r ? CS_IDLE : CS_FETCH;
          pc_nxt    = abort_pend_r ? pc_r : next_pc_r;
        end
      end

      CS_BUS_REQ, CS_BUS_RSP, CS_ENQ, CS_SEND_REQ, CS_SEND_DATA, CS_NSYNC_TAG, CS_NSYNC_REQ,
      CS_NSYNC_DATA, CS_NSYNC_WAIT, CS_DRAIN: begin
        state_nxt  = i_io_state_nxt;
        o_st_flush = i_io_flush;
        if (i_io_state_nxt == CS_FETCH) begin
          pc_nxt = next_pc_r;
        end
        if (i_io_error) begin
          err_code_nxt = PERR_REGBUS;
        end
        if (i_io_cnt_dec) begin
          cnt_nxt = cnt_r - DATA_W'(1);
        end
      end

      default: begin
        state_nxt = CS_IDLE;
      end
    endcase

    // Stop bookkeeping
    if ((state_r != CS_IDLE) && (state_nxt == CS_IDLE) && (status_nxt == PROC_RUNNING)) begin
      status_nxt    = PROC_ERROR;
      irq_error_nxt = 1'b1;
      err_pc_nxt    = pc_r;
      if (abort_pend_r) begin
        err_code_nxt = abort_code_r;
      end else if (err_code_nxt == PERR_NONE) begin
        err_code_nxt = PERR_LOCK;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= CS_IDLE;
      status_r      <= PROC_IDLE;
      err_code_r    <= PERR_NONE;
      halt_code_r   <= '0;
      err_pc_r      <= '0;
      irq_halt_r    <= 1'b0;
      irq_error_r   <= 1'b0;
      pc_r          <= '0;
      next_pc_r     <= '0;
      cnt_r         <= '0;
      words_r       <= '0;
      abort_pend_r  <= 1'b0;
      abort_code_r  <= PERR_NONE;
      sync_r        <= '0;
    end else begin
      state_r       <= state_nxt;
      status_r      <= status_nxt;
      err_code_r    <= err_code_nxt;
      halt_code_r   <= halt_code_nxt;
      err_pc_r      <= err_pc_nxt;
      irq_halt_r    <= irq_halt_nxt;
      irq_error_r   <= irq_error_nxt;
      pc_r          <= pc_nxt;
      next_pc_r     <= next_pc_nxt;
      cnt_r         <= cnt_nxt;
      words_r       <= words_nxt;
      sync_r        <= sync_nxt;

      if (state_r == CS_IDLE) begin
        abort_pend_r <= 1'b0;
        abort_code_r <= PERR_NONE;
      end else if (abort_new) begin
        abort_pend_r <= 1'b1;
        abort_code_r <= abort_new_code;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Loop and call stacks
  // ---------------------------------------------------------------------------
  kd_proc_stack u_stack (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (stack_clear),
    .i_loop_push  (loop_push),
    .i_loop_start (pc_plus1),
    .i_loop_count (loop_push_cnt),
    .i_loop_dec   (loop_dec),
    .i_loop_pop   (loop_pop),
    .o_loop_depth (loop_depth),
    .o_loop_start (loop_start),
    .o_loop_last  (loop_last),
    .i_call_push  (call_push),
    .i_call_pc    (pc_plus1),
    .i_call_pop   (call_pop),
    .o_call_depth (call_depth),
    .o_call_pc    (call_pc)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_status        = status_r;
  assign o_err_code      = err_code_r;
  assign o_halt_code     = halt_code_r;
  assign o_err_pc        = err_pc_r;
  assign o_pc            = pc_r;
  assign o_loop_depth    = loop_depth;
  assign o_call_depth    = call_depth;
  assign o_running       = (status_r == PROC_RUNNING);
  assign o_irq_halt      = irq_halt_r;
  assign o_irq_error     = irq_error_r;
  assign o_sync          = sync_r;
  assign o_decode        = (state_r == CS_DECODE);
  assign o_exec          = (state_r == CS_EXEC) && !abort_pend_r;
  assign o_set_flag      = set_sel_flag;
  assign o_state         = state_r;
  assign o_abort_pend    = abort_pend_r;
  assign o_cnt           = cnt_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_running_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CS_IDLE) == (status_r != PROC_RUNNING));
`endif

endmodule
