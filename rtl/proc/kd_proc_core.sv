// =============================================================================
// kd_proc_core.sv : test processor sequencer, registers, flags and stacks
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
  input  logic                              i_flags_wr,
  input  logic                              i_fsel_wr,
  input  logic                              i_gpr_wr,
  input  logic [GPR_IDX_W-1:0]              i_gpr_idx,
  input  logic [DATA_W-1:0]                 i_wdata,

  // Status
  output proc_status_e                      o_status,
  output proc_error_e                       o_err_code,
  output logic [INSN_IMM_W-1:0]             o_halt_code,
  output logic [PC_W-1:0]                   o_err_pc,
  output logic [PC_W-1:0]                   o_pc,
  output logic [NUM_FLAGS-1:0]              o_flags,
  output logic [FLAG_IDX_W-1:0]             o_fsel,
  output logic [LOOP_PTR_W-1:0]             o_loop_depth,
  output logic [CALL_PTR_W-1:0]             o_call_depth,
  output logic [NUM_GPR-1:0][DATA_W-1:0]    o_gpr,
  output logic                              o_running,
  output logic                              o_irq_halt,
  output logic                              o_irq_error,

  // Instruction fetch
  output logic                              o_ram_en,
  output logic [PROG_AW-1:0]                o_ram_addr,
  input  logic [DATA_W-1:0]                 i_ram_rdata,

  // Program word stream
  output logic                              o_st_start,
  output stream_mode_e                      o_st_mode,
  output logic [PC_W-1:0]                   o_st_addr,
  output logic [DATA_W-1:0]                 o_st_count,
  output logic                              o_st_flush,
  input  logic                              i_st_busy,
  input  logic                              i_chunk_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload chunks carry no expected or mask words
  input  chunk_t                            i_chunk,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              o_chunk_ready,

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
  input  logic                              i_mismatch,
  output logic                              o_xcfg_wr,
  output logic [DATA_W-1:0]                 o_xcfg_data,
  output logic                              o_trst_start,
  output logic [INSN_IMM_W-1:0]             o_trst_periods,

  // Register-bus master
  output logic                              o_bus_valid,
  output reg_req_t                          o_bus_req,
  input  logic                              i_bus_grant,
  input  logic                              i_bus_rsp_valid,
  input  reg_rsp_t                          i_bus_rsp,

  // Sync pins, inputs already synchronized
  output logic [NUM_SYNC-1:0]               o_sync,
  input  logic [NUM_SYNC-1:0]               i_sync_s,

  // Network
  output logic                              o_desc_valid,
  input  logic                              i_desc_ready,
  output fetch_desc_t                       o_desc,
  output logic                              o_inl_req_valid,
  input  logic                              i_inl_req_ready,
  output pkt_req_t                          o_inl_req,
  output logic                              o_inl_valid,
  input  logic                              i_inl_ready,
  output logic [DATA_W-1:0]                 o_inl_data,
  output logic                              o_inl_last,
  output logic [SYNC_TAG_W-1:0]             o_sync_tag,
  output logic                              o_sync_tag_load,
  input  logic [NUM_EPS-1:0]                i_ans_match,
  input  logic [NUM_EPS-1:0]                i_ans_fail
);

  typedef enum logic [4:0] {
    CS_IDLE,
    CS_FETCH,
    CS_DECODE,
    CS_EXEC,
    CS_WAIT,
    CS_SYNCW,
    CS_BUS_REQ,
    CS_BUS_RSP,
    CS_PREP_WORDS,
    CS_PREP_CHECK,
    CS_XFER,
    CS_ENQ,
    CS_SEND_REQ,
    CS_SEND_DATA,
    CS_NSYNC_TAG,
    CS_NSYNC_REQ,
    CS_NSYNC_DATA,
    CS_NSYNC_WAIT,
    CS_DRAIN
  } core_state_e;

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
  /* verilator lint_off UNUSEDSIGNAL */
  // Register fields are decoded from the SRAM word at decode
  logic [DATA_W-1:0]                ir_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_W-1:0]                opa_r;
  logic [DATA_W-1:0]                opb_r;
  logic [DATA_W-1:0]                opc_r;
  logic [DATA_W-1:0]                cnt_r;
  logic [DATA_W-1:0]                cnt_nxt;
  logic [DATA_W-1:0]                words_r;
  logic [DATA_W-1:0]                words_nxt;

  logic [NUM_GPR-1:0][DATA_W-1:0]   gpr_r;
  logic                             gpr_we;
  logic [GPR_IDX_W-1:0]             gpr_widx;
  logic [DATA_W-1:0]                gpr_wdata;
  logic [NUM_FLAGS-1:0]             flags_r;
  logic [NUM_FLAGS-1:0]             flags_nxt;
  logic [FLAG_IDX_W-1:0]            fsel_r;
  logic [FLAG_IDX_W-1:0]            fsel_nxt;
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
  logic [SYNC_TAG_W-1:0]            tag_r;
  logic                             tag_load_r;
  logic                             tag_load_nxt;

  logic                             bus_valid_r;
  logic                             bus_valid_nxt;
  reg_req_t                         bus_req_r;
  reg_req_t                         bus_req_nxt;
  logic [DATA_W-1:0]                poll_cnt_r;

  logic                             desc_valid_r;
  logic                             desc_valid_nxt;
  fetch_desc_t                      desc_r;
  fetch_desc_t                      desc_nxt;
  logic                             req_valid_r;
  logic                             req_valid_nxt;
  pkt_req_t                         req_r;
  pkt_req_t                         req_nxt;
  logic                             ndata_valid_r;
  logic                             ndata_valid_nxt;
  logic [NUM_EPS-1:0]               nmask_r;

  // ---------------------------------------------------------------------------
  // Instruction fields
  // ---------------------------------------------------------------------------
  opcode_e                          op;
  logic [GPR_IDX_W-1:0]             ra;
  logic [INSN_IMM_W-1:0]            imm16;
  logic [INSN_IMM20_W-1:0]          imm20;
  logic [PC_W-1:0]                  jump_pc;
  logic [PC_W-1:0]                  pc_plus1;
  shift_target_e                    target;
  logic                             target_ok;
  logic                             opt_compare;
  logic [PC_W:0]                    end_addr;
  logic [DATA_W-1:0]                addi_sum;

  assign op          = opcode_e'(ir_r[INSN_OP_LSB+:OPCODE_W]);
  assign ra          = ir_r[INSN_RA_LSB+:GPR_IDX_W];
  assign imm16       = ir_r[INSN_IMM_W-1:0];
  assign imm20       = ir_r[INSN_IMM20_W-1:0];
  assign jump_pc     = PC_W'(imm16[PROG_AW-1:0]);
  assign pc_plus1    = pc_r + PC_W'(1);
  assign target      = shift_target_e'(imm16[SHIFT_TARGET_LSB+:TARGET_W]);
  assign target_ok   = (imm16[SHIFT_TARGET_LSB+:TARGET_W] <= TARGET_W'(TARGET_CHAIN3));
  assign opt_compare = imm16[SHIFT_COMPARE_BIT];
  assign end_addr    = (PC_W + 1)'(pc_r) + (PC_W + 1)'(1) + (PC_W + 1)'(words_r);
  assign addi_sum    = opa_r + {{(DATA_W - INSN_IMM_W){imm16[INSN_IMM_W-1]}}, imm16};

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
    fsel_nxt        = fsel_r;
    flags_nxt       = flags_r;
    set_sel_flag    = 1'b0;
    gpr_we          = 1'b0;
    gpr_widx        = ra;
    gpr_wdata       = '0;
    stack_clear     = 1'b0;
    loop_push       = 1'b0;
    loop_push_cnt   = '0;
    loop_dec        = 1'b0;
    loop_pop        = 1'b0;
    call_push       = 1'b0;
    call_pop        = 1'b0;
    sync_nxt        = sync_r;
    tag_load_nxt    = 1'b0;
    bus_valid_nxt   = bus_valid_r;
    bus_req_nxt     = bus_req_r;
    desc_valid_nxt  = desc_valid_r;
    desc_nxt        = desc_r;
    req_valid_nxt   = req_valid_r;
    req_nxt         = req_r;
    ndata_valid_nxt = ndata_valid_r;

    o_ram_en        = 1'b0;
    o_ram_addr      = pc_r[PROG_AW-1:0];
    o_st_start      = 1'b0;
    o_st_mode       = STREAM_PLAIN;
    o_st_addr       = pc_plus1;
    o_st_count      = cnt_r;
    o_st_flush      = 1'b0;
    o_chunk_ready   = 1'b0;
    o_inl_valid     = ndata_valid_r;
    o_inl_data      = DATA_W'(tag_r);
    o_inl_last      = 1'b1;
    o_sh_start      = 1'b0;
    o_sh_mode       = SMODE_SHIFT;
    o_sh_target     = target;
    o_sh_nbits      = opa_r;
    o_sh_compare    = opt_compare;
    o_sh_capture    = imm16[SHIFT_CAPTURE_BIT];
    o_sh_exit       = imm16[SHIFT_EXIT_BIT];
    o_sh_abort      = 1'b0;
    o_xcfg_wr       = 1'b0;
    o_xcfg_data     = opa_r;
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
            OP_NOP: begin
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
            OP_JFS: begin
              if (flags_r[imm20[JF_FLAG_LSB+:FLAG_IDX_W]]) begin
                pc_nxt = jump_pc;
              end
            end
            OP_JFC: begin
              if (!flags_r[imm20[JF_FLAG_LSB+:FLAG_IDX_W]]) begin
                pc_nxt = jump_pc;
              end
            end
            OP_LOOPI, OP_LOOPR: begin
              cnt_nxt = (op == OP_LOOPI) ? DATA_W'(imm20) : opa_r;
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
            OP_FSEL: begin
              fsel_nxt = imm16[FLAG_IDX_W-1:0];
            end
            OP_FSET: begin
              flags_nxt = flags_r | imm16;
            end
            OP_FCLR: begin
              flags_nxt = flags_r & ~imm16;
            end
            OP_LDI: begin
              gpr_we    = 1'b1;
              gpr_wdata = DATA_W'(imm16);
            end
            OP_LUI: begin
              gpr_we    = 1'b1;
              gpr_wdata = {imm16, opa_r[INSN_IMM_W-1:0]};
            end
            OP_ADDI: begin
              gpr_we    = 1'b1;
              gpr_wdata = addi_sum;
            end
            OP_MOV: begin
              gpr_we    = 1'b1;
              gpr_wdata = opb_r;
            end
            OP_JRZ: begin
              if (opa_r == '0) begin
                pc_nxt = jump_pc;
              end
            end
            OP_JRNZ: begin
              if (opa_r != '0) begin
                pc_nxt = jump_pc;
              end
            end
            OP_RWR, OP_RRD, OP_RWAIT: begin
              pc_nxt              = pc_r;
              state_nxt           = CS_BUS_REQ;
              bus_valid_nxt       = 1'b1;
              bus_req_nxt.master  = MASTER_PROC;
              bus_req_nxt.write   = (op == OP_RWR);
              bus_req_nxt.addr    = imm16;
              bus_req_nxt.wdata   = opb_r;
              bus_req_nxt.wstrb   = '1;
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
              cnt_nxt   = opc_r;
              state_nxt = CS_SYNCW;
            end
            OP_WAITI, OP_WAITR: begin
              cnt_nxt = (op == OP_WAITI) ? DATA_W'(imm20) : opa_r;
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
                cnt_nxt = DATA_W'(opa_r[DATA_W-1:BIT_IDX_W]) + DATA_W'(|opa_r[BIT_IDX_W-1:0]);
              end else begin
                cnt_nxt = DATA_W'(opa_r[PKT_LEN_W-1:0]);
              end
              if ((op == OP_SHIFT) && !target_ok) begin
                pc_nxt       = pc_r;
                state_nxt    = CS_FETCH;
                err_code_nxt = PERR_ILLEGAL;
              end
            end
            OP_ENQ: begin
              pc_nxt              = pc_r;
              state_nxt           = CS_ENQ;
              desc_valid_nxt      = 1'b1;
              desc_nxt.addr       = {opb_r[AXI_ADDR_W-DATA_W-1:0], opa_r};
              desc_nxt.length     = opc_r[PKT_LEN_W-1:0];
              desc_nxt.spec       = pkt_spec_t'(imm16);
            end
            OP_NSYNC: begin
              pc_nxt       = pc_r;
              tag_load_nxt = 1'b1;
              cnt_nxt      = opc_r;
              state_nxt    = CS_NSYNC_TAG;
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

      CS_BUS_REQ: begin
        if (i_bus_grant) begin
          bus_valid_nxt = 1'b0;
          state_nxt     = CS_BUS_RSP;
        end
      end

      CS_BUS_RSP: begin
        if (i_bus_rsp_valid) begin
          state_nxt = CS_FETCH;
          pc_nxt    = next_pc_r;
          if (abort_pend_r) begin
            state_nxt = CS_IDLE;
            pc_nxt    = pc_r;
          end else if (i_bus_rsp.error) begin
            state_nxt    = CS_IDLE;
            pc_nxt       = pc_r;
            err_code_nxt = PERR_REGBUS;
          end else if (op == OP_RRD) begin
            gpr_we    = 1'b1;
            gpr_wdata = i_bus_rsp.rdata;
          end else if ((op == OP_RWAIT) && ((i_bus_rsp.rdata & opb_r) != opa_r)) begin
            if (poll_cnt_r > opc_r) begin
              set_sel_flag = 1'b1;
            end else begin
              state_nxt     = CS_BUS_REQ;
              pc_nxt        = pc_r;
              bus_valid_nxt = 1'b1;
            end
          end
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
        if (abort_pend_r) begin
          state_nxt = CS_IDLE;
        end else if ((end_addr > PROG_END) || (words_r[DATA_W-1:PC_W] != '0)) begin
          state_nxt    = CS_IDLE;
          err_code_nxt = PERR_PC_OVERFLOW;
        end else if (op == OP_SEND) begin
          o_st_start       = 1'b1;
          req_valid_nxt    = 1'b1;
          req_nxt.spec     = pkt_spec_t'(imm16);
          req_nxt.length   = opa_r[PKT_LEN_W-1:0];
          req_nxt.mask     = opb_r;
          state_nxt        = CS_SEND_REQ;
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

      CS_ENQ: begin
        if (i_desc_ready || abort_pend_r) begin
          desc_valid_nxt = 1'b0;
          state_nxt      = abort_pend_r ? CS_IDLE : CS_FETCH;
          pc_nxt         = abort_pend_r ? pc_r : next_pc_r;
        end
      end

      CS_SEND_REQ: begin
        if (i_inl_req_ready) begin
          req_valid_nxt = 1'b0;
          state_nxt     = (cnt_r == '0) ? CS_DRAIN : CS_SEND_DATA;
        end
        if (i_lock) begin
          req_valid_nxt = 1'b0;
          state_nxt     = CS_DRAIN;
        end
      end

      CS_SEND_DATA: begin
        o_inl_valid   = i_chunk_valid;
        o_inl_data    = i_chunk.stim;
        o_inl_last    = i_chunk.last;
        o_chunk_ready = i_inl_ready;
        if (i_lock) begin
          state_nxt = CS_DRAIN;
        end else if (i_chunk_valid && i_inl_ready && i_chunk.last) begin
          state_nxt = CS_DRAIN;
        end
      end

      CS_NSYNC_TAG: begin
        req_valid_nxt          = !i_lock;
        req_nxt                = '0;
        req_nxt.spec.dest_mode = DEST_MASK;
        req_nxt.spec.ptype_sel = PSEL_READ;
        req_nxt.length         = PKT_LEN_W'(1);
        req_nxt.mask           = opa_r;
        state_nxt              = i_lock ? CS_DRAIN : CS_NSYNC_REQ;
      end

      CS_NSYNC_REQ: begin
        if (i_inl_req_ready) begin
          req_valid_nxt   = 1'b0;
          ndata_valid_nxt = 1'b1;
          state_nxt       = CS_NSYNC_DATA;
        end
        if (i_lock) begin
          req_valid_nxt   = 1'b0;
          ndata_valid_nxt = 1'b0;
          state_nxt       = CS_DRAIN;
        end
      end

      CS_NSYNC_DATA: begin
        if (i_inl_ready || i_lock) begin
          ndata_valid_nxt = 1'b0;
          state_nxt       = (abort_pend_r || i_lock) ? CS_DRAIN : CS_NSYNC_WAIT;
        end
      end

      CS_NSYNC_WAIT: begin
        cnt_nxt = cnt_r - DATA_W'(1);
        if (abort_pend_r) begin
          state_nxt = CS_IDLE;
        end else if ((i_ans_match & nmask_r) == nmask_r) begin
          set_sel_flag = |(i_ans_fail & nmask_r);
          state_nxt    = CS_FETCH;
          pc_nxt       = next_pc_r;
        end else if (cnt_r == '0) begin
          set_sel_flag = 1'b1;
          state_nxt    = CS_FETCH;
          pc_nxt       = next_pc_r;
        end
      end

      // Common end of SEND and NSYNC, and of any lock withdrawal
      CS_DRAIN: begin
        o_st_flush = abort_pend_r || i_lock;
        if (!i_st_busy && !i_chunk_valid) begin
          state_nxt = abort_pend_r ? CS_IDLE : CS_FETCH;
          pc_nxt    = abort_pend_r ? pc_r : next_pc_r;
        end else if (o_st_flush) begin
          state_nxt = CS_IDLE;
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

    // Flag writes
    if (i_mismatch) begin
      set_sel_flag = 1'b1;
    end
    if (set_sel_flag) begin
      flags_nxt[fsel_r] = 1'b1;
    end
    if (i_flags_wr) begin
      flags_nxt = i_wdata[NUM_FLAGS-1:0];
    end
    if (i_fsel_wr) begin
      fsel_nxt = i_wdata[FLAG_IDX_W-1:0];
    end
    if (i_gpr_wr) begin
      gpr_we    = 1'b1;
      gpr_widx  = i_gpr_idx;
      gpr_wdata = i_wdata;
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
      ir_r          <= '0;
      opa_r         <= '0;
      opb_r         <= '0;
      opc_r         <= '0;
      gpr_r         <= '0;
      flags_r       <= '0;
      fsel_r        <= '0;
      abort_pend_r  <= 1'b0;
      abort_code_r  <= PERR_NONE;
      sync_r        <= '0;
      tag_r         <= '0;
      tag_load_r    <= 1'b0;
      bus_valid_r   <= 1'b0;
      bus_req_r     <= '0;
      poll_cnt_r    <= '0;
      desc_valid_r  <= 1'b0;
      desc_r        <= '0;
      req_valid_r   <= 1'b0;
      req_r         <= '0;
      ndata_valid_r <= 1'b0;
      nmask_r       <= '0;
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
      flags_r       <= flags_nxt;
      fsel_r        <= fsel_nxt;
      sync_r        <= sync_nxt;
      tag_load_r    <= tag_load_nxt;
      bus_valid_r   <= bus_valid_nxt;
      bus_req_r     <= bus_req_nxt;
      desc_valid_r  <= desc_valid_nxt;
      desc_r        <= desc_nxt;
      req_valid_r   <= req_valid_nxt;
      req_r         <= req_nxt;
      ndata_valid_r <= ndata_valid_nxt;

      // Decode reads the operands straight from the SRAM word
      if (state_r == CS_DECODE) begin
        ir_r  <= i_ram_rdata;
        opa_r <= gpr_r[i_ram_rdata[INSN_RA_LSB+:GPR_IDX_W]];
        opb_r <= gpr_r[i_ram_rdata[INSN_RB_LSB+:GPR_IDX_W]];
        opc_r <= gpr_r[i_ram_rdata[INSN_RC_LSB+:GPR_IDX_W]];
      end

      if (gpr_we) begin
        gpr_r[gpr_widx] <= gpr_wdata;
      end

      if (state_r == CS_IDLE) begin
        abort_pend_r <= 1'b0;
        abort_code_r <= PERR_NONE;
      end else if (abort_new) begin
        abort_pend_r <= 1'b1;
        abort_code_r <= abort_new_code;
      end

      if (tag_load_nxt) begin
        tag_r   <= tag_r + SYNC_TAG_W'(1);
        nmask_r <= opa_r;
      end

      // RWAIT counts from its execute cycle
      if (state_r == CS_EXEC) begin
        poll_cnt_r <= DATA_W'(1);
      end else if (poll_cnt_r != '1) begin
        poll_cnt_r <= poll_cnt_r + DATA_W'(1);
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
  assign o_flags         = flags_r;
  assign o_fsel          = fsel_r;
  assign o_loop_depth    = loop_depth;
  assign o_call_depth    = call_depth;
  assign o_gpr           = gpr_r;
  assign o_running       = (status_r == PROC_RUNNING);
  assign o_irq_halt      = irq_halt_r;
  assign o_irq_error     = irq_error_r;
  assign o_bus_valid     = bus_valid_r;
  assign o_bus_req       = bus_req_r;
  assign o_sync          = sync_r;
  assign o_desc_valid    = desc_valid_r;
  assign o_desc          = desc_r;
  assign o_inl_req_valid = req_valid_r;
  assign o_inl_req       = req_r;
  assign o_sync_tag      = tag_r;
  assign o_sync_tag_load = tag_load_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_bus_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bus_valid && !i_bus_grant) |=> (o_bus_valid && $stable(o_bus_req)));
  a_desc_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_desc_valid && !i_desc_ready && !abort_pend_r) |=> (o_desc_valid && $stable(o_desc)));
  a_req_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_inl_req_valid && !i_inl_req_ready && !i_lock) |=> (o_inl_req_valid && $stable(o_inl_req)));
  a_inl_hold : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_inl_valid && !i_inl_ready && !i_lock) |=>
      (o_inl_valid && $stable(o_inl_data) && $stable(o_inl_last)));
  a_running_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == CS_IDLE) == (status_r != PROC_RUNNING));
  a_regs_write_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flags_wr || i_fsel_wr || i_gpr_wr) |-> (state_r == CS_IDLE));
`endif

endmodule
