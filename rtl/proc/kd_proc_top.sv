// =============================================================================
// kd_proc_top.sv : test processor with program SRAM and capture buffer
// =============================================================================

module kd_proc_top
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,
  input  logic                        i_lock,

  // Register-bus target
  input  logic                        i_reg_valid,
  input  reg_req_t                    i_reg_req,
  output logic                        o_reg_rsp_valid,
  output reg_rsp_t                    o_reg_rsp,

  // Register-bus master
  output logic                        o_bus_valid,
  output reg_req_t                    o_bus_req,
  input  logic                        i_bus_grant,
  input  logic                        i_bus_rsp_valid,
  input  reg_rsp_t                    i_bus_rsp,

  // External TAP master
  output logic                        o_xtck,
  output logic                        o_xtms,
  output logic                        o_xtdi,
  output logic                        o_xtrst_n,
  input  logic                        i_xtdo,

  // Internal chain ports
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_si,
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_se,
  output logic [NUM_CHAIN_PORTS-1:0]  o_chain_ce,
  input  logic [NUM_CHAIN_PORTS-1:0]  i_chain_so,

  // Sync pins
  output logic [NUM_SYNC-1:0]         o_sync,
  input  logic [NUM_SYNC-1:0]         i_sync,

  // Pattern fetch
  output logic                        o_desc_valid,
  input  logic                        i_desc_ready,
  output fetch_desc_t                 o_desc,
  input  logic                        i_fetch_idle,
  input  logic                        i_fetch_error,

  // Inline packets
  output logic                        o_inl_req_valid,
  input  logic                        i_inl_req_ready,
  output pkt_req_t                    o_inl_req,
  output logic                        o_inl_valid,
  input  logic                        i_inl_ready,
  output logic [DATA_W-1:0]           o_inl_data,
  output logic                        o_inl_last,

  // Endpoint sync
  output logic [SYNC_TAG_W-1:0]       o_sync_tag,
  output logic                        o_sync_tag_load,
  input  logic [NUM_EPS-1:0]          i_ans_match,
  input  logic [NUM_EPS-1:0]          i_ans_fail,

  // Events
  output logic                        o_irq_halt,
  output logic                        o_irq_error,
  output logic                        o_running
);

  // ---------------------------------------------------------------------------
  // Nets
  // ---------------------------------------------------------------------------
  proc_status_e                   status;
  proc_error_e                    err_code;
  logic [INSN_IMM_W-1:0]          halt_code;
  logic [PC_W-1:0]                err_pc;
  logic [PC_W-1:0]                pc;
  logic [NUM_FLAGS-1:0]           flags;
  logic [FLAG_IDX_W-1:0]          fsel;
  logic [LOOP_PTR_W-1:0]          loop_depth;
  logic [CALL_PTR_W-1:0]          call_depth;
  logic [NUM_GPR-1:0][DATA_W-1:0] gpr;
  logic                           running;

  logic                           reg_start;
  logic [PROG_AW-1:0]             reg_start_pc;
  logic                           reg_abort;
  logic                           reg_flags_wr;
  logic                           reg_fsel_wr;
  logic                           reg_gpr_wr;
  logic [GPR_IDX_W-1:0]           reg_gpr_idx;
  logic                           reg_xcfg_wr;
  logic                           reg_wptr_wr;
  logic [DATA_W-1:0]              reg_wdata;

  logic                           reg_ram_en;
  logic                           reg_ram_we;
  logic [PROG_AW-1:0]             reg_ram_addr;
  logic [DATA_W-1:0]              reg_ram_wdata;
  logic                           core_ram_en;
  logic [PROG_AW-1:0]             core_ram_addr;
  logic                           st_ram_en;
  logic [PROG_AW-1:0]             st_ram_addr;
  logic                           ram_en;
  logic [PROG_AW-1:0]             ram_addr;
  logic [DATA_W-1:0]              ram_rdata;

  logic                           core_decode;
  logic                           core_exec;
  logic                           core_set_flag;
  core_state_e                    core_state;
  logic                           core_abort_pend;
  logic                           core_send_start;
  logic [DATA_W-1:0]              core_cnt;
  opcode_e                        op;
  logic [INSN_IMM_W-1:0]          imm16;
  logic [INSN_IMM20_W-1:0]        imm20;
  logic [DATA_W-1:0]              opa;
  logic [DATA_W-1:0]              opb;
  logic [DATA_W-1:0]              opc;
  logic                           branch_take;
  core_state_e                    io_state_nxt;
  logic                           io_error;
  logic                           io_set_flag;
  logic                           io_cnt_dec;
  logic                           io_flush;
  logic                           io_load;
  logic [DATA_W-1:0]              io_load_data;

  logic                           cap_ren;
  logic [CAPBUF_AW-1:0]           cap_raddr;
  logic [DATA_W-1:0]              cap_rdata;
  logic                           cap_wen;
  logic [CAPBUF_AW-1:0]           cap_waddr;
  logic [DATA_W-1:0]              cap_wdata;
  logic [CAPBUF_AW-1:0]           cap_wptr;

  logic                           st_start;
  stream_mode_e                   st_mode;
  logic [PC_W-1:0]                st_addr;
  logic [DATA_W-1:0]              st_count;
  logic                           st_flush;
  logic                           st_busy;
  logic                           chunk_valid;
  chunk_t                         chunk;
  logic                           chunk_ready_core;
  logic                           chunk_ready_shift;

  logic                           sh_start;
  shift_mode_e                    sh_mode;
  shift_target_e                  sh_target;
  logic [DATA_W-1:0]              sh_nbits;
  logic                           sh_compare;
  logic                           sh_capture;
  logic                           sh_exit;
  logic                           sh_abort;
  logic                           sh_busy;
  logic                           sh_mismatch;

  logic                           core_xcfg_wr;
  logic [DATA_W-1:0]              core_xcfg_data;
  logic                           trst_start;
  logic [INSN_IMM_W-1:0]          trst_periods;
  logic [XTCK_DIV_W-1:0]          xdiv;
  logic [XTCK_DIV_W-1:0]          xsample;

  tbit_t                          tbit;
  logic                           xbit_valid;
  logic                           xbit_ready;
  logic                           xsmp_valid;
  logic                           xsmp_data;
  logic                           xidle;
  logic                           cbit_valid;
  logic                           cbit_ready;
  logic [CHAIN_PORT_W-1:0]        cport;
  logic                           csmp_valid;
  logic                           csmp_data;
  logic                           cidle;

  logic [NUM_SYNC-1:0]            sync_in_s;

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  kd_proc_regs u_regs (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (o_reg_rsp_valid),
    .o_reg_rsp       (o_reg_rsp),
    .i_running       (running),
    .i_status        (status),
    .i_err_code      (err_code),
    .i_halt_code     (halt_code),
    .i_err_pc        (err_pc),
    .i_pc            (pc),
    .i_flags         (flags),
    .i_fsel          (fsel),
    .i_loop_depth    (loop_depth),
    .i_call_depth    (call_depth),
    .i_gpr           (gpr),
    .i_div           (xdiv),
    .i_sample        (xsample),
    .i_cap_wptr      (cap_wptr),
    .i_sync_tag      (o_sync_tag),
    .i_sync_out      (o_sync),
    .i_sync_in       (sync_in_s),
    .o_start         (reg_start),
    .o_start_pc      (reg_start_pc),
    .o_abort         (reg_abort),
    .o_flags_wr      (reg_flags_wr),
    .o_fsel_wr       (reg_fsel_wr),
    .o_gpr_wr        (reg_gpr_wr),
    .o_gpr_idx       (reg_gpr_idx),
    .o_xcfg_wr       (reg_xcfg_wr),
    .o_wptr_wr       (reg_wptr_wr),
    .o_wdata         (reg_wdata),
    .o_ram_en        (reg_ram_en),
    .o_ram_we        (reg_ram_we),
    .o_ram_addr      (reg_ram_addr),
    .o_ram_wdata     (reg_ram_wdata),
    .i_ram_rdata     (ram_rdata),
    .o_cap_ren       (cap_ren),
    .o_cap_raddr     (cap_raddr),
    .i_cap_rdata     (cap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  kd_proc_core u_core (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_lock         (i_lock),
    .i_fetch_error  (i_fetch_error),
    .i_start        (reg_start),
    .i_start_pc     (reg_start_pc),
    .i_abort        (reg_abort),
    .o_status       (status),
    .o_err_code     (err_code),
    .o_halt_code    (halt_code),
    .o_err_pc       (err_pc),
    .o_pc           (pc),
    .o_loop_depth   (loop_depth),
    .o_call_depth   (call_depth),
    .o_running      (running),
    .o_irq_halt     (o_irq_halt),
    .o_irq_error    (o_irq_error),
    .o_ram_en       (core_ram_en),
    .o_ram_addr     (core_ram_addr),
    .o_decode       (core_decode),
    .o_exec         (core_exec),
    .i_op           (op),
    .i_imm16        (imm16),
    .i_imm20        (imm20),
    .i_opa          (opa),
    .i_opc          (opc),
    .i_branch_take  (branch_take),
    .o_set_flag     (core_set_flag),
    .o_state        (core_state),
    .o_abort_pend   (core_abort_pend),
    .o_send_start   (core_send_start),
    .o_cnt          (core_cnt),
    .i_io_state_nxt (io_state_nxt),
    .i_io_error     (io_error),
    .i_io_cnt_dec   (io_cnt_dec),
    .i_io_flush     (io_flush),
    .o_st_start     (st_start),
    .o_st_mode      (st_mode),
    .o_st_addr      (st_addr),
    .o_st_count     (st_count),
    .o_st_flush     (st_flush),
    .i_st_busy      (st_busy),
    .o_sh_start     (sh_start),
    .o_sh_mode      (sh_mode),
    .o_sh_target    (sh_target),
    .o_sh_nbits     (sh_nbits),
    .o_sh_compare   (sh_compare),
    .o_sh_capture   (sh_capture),
    .o_sh_exit      (sh_exit),
    .o_sh_abort     (sh_abort),
    .i_sh_busy      (sh_busy),
    .o_xcfg_wr      (core_xcfg_wr),
    .o_xcfg_data    (core_xcfg_data),
    .o_trst_start   (trst_start),
    .o_trst_periods (trst_periods),
    .o_sync         (o_sync),
    .i_sync_s       (sync_in_s)
  );

  // ---------------------------------------------------------------------------
  // Instruction, registers and flags
  // ---------------------------------------------------------------------------
  kd_proc_datapath u_datapath (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_running     (running),
    .i_decode      (core_decode),
    .i_ram_rdata   (ram_rdata),
    .i_exec        (core_exec),
    .o_op          (op),
    .o_imm16       (imm16),
    .o_imm20       (imm20),
    .o_opa         (opa),
    .o_opb         (opb),
    .o_opc         (opc),
    .o_branch_take (branch_take),
    .i_load        (io_load),
    .i_load_data   (io_load_data),
    .i_set_flag    (core_set_flag || io_set_flag),
    .i_mismatch    (sh_mismatch),
    .i_flags_wr    (reg_flags_wr),
    .i_fsel_wr     (reg_fsel_wr),
    .i_gpr_wr      (reg_gpr_wr),
    .i_gpr_idx     (reg_gpr_idx),
    .i_wdata       (reg_wdata),
    .o_gpr         (gpr),
    .o_flags       (flags),
    .o_fsel        (fsel)
  );

  // ---------------------------------------------------------------------------
  // Register-bus and network transfers
  // ---------------------------------------------------------------------------
  kd_proc_io u_io (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_state         (core_state),
    .i_exec          (core_exec),
    .i_send_start    (core_send_start),
    .i_abort_pend    (core_abort_pend),
    .i_cnt           (core_cnt),
    .o_state_nxt     (io_state_nxt),
    .o_error         (io_error),
    .o_set_flag      (io_set_flag),
    .o_cnt_dec       (io_cnt_dec),
    .o_flush         (io_flush),
    .i_op            (op),
    .i_imm16         (imm16),
    .i_opa           (opa),
    .i_opb           (opb),
    .i_opc           (opc),
    .o_load          (io_load),
    .o_load_data     (io_load_data),
    .i_st_busy       (st_busy),
    .i_chunk_valid   (chunk_valid),
    .i_chunk         (chunk),
    .o_chunk_ready   (chunk_ready_core),
    .o_bus_valid     (o_bus_valid),
    .o_bus_req       (o_bus_req),
    .i_bus_grant     (i_bus_grant),
    .i_bus_rsp_valid (i_bus_rsp_valid),
    .i_bus_rsp       (i_bus_rsp),
    .o_desc_valid    (o_desc_valid),
    .i_desc_ready    (i_desc_ready),
    .o_desc          (o_desc),
    .o_inl_req_valid (o_inl_req_valid),
    .i_inl_req_ready (i_inl_req_ready),
    .o_inl_req       (o_inl_req),
    .o_inl_valid     (o_inl_valid),
    .i_inl_ready     (i_inl_ready),
    .o_inl_data      (o_inl_data),
    .o_inl_last      (o_inl_last),
    .o_sync_tag      (o_sync_tag),
    .o_sync_tag_load (o_sync_tag_load),
    .i_ans_match     (i_ans_match),
    .i_ans_fail      (i_ans_fail)
  );

  assign o_running = running;

  // ---------------------------------------------------------------------------
  // Program SRAM
  // ---------------------------------------------------------------------------
  // The three users never overlap: the window only while stopped, fetch and
  // the stream only while running and never in the same cycle.
  always_comb begin
    ram_en   = reg_ram_en || core_ram_en || st_ram_en;
    ram_addr = st_ram_addr;
    if (reg_ram_en) begin
      ram_addr = reg_ram_addr;
    end else if (core_ram_en) begin
      ram_addr = core_ram_addr;
    end
  end

  kd_ram_1p #(
    .DEPTH (PROG_DEPTH),
    .WIDTH (DATA_W)
  ) u_prog_ram (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_en    (ram_en),
    .i_we    (reg_ram_we),
    .i_addr  (ram_addr),
    .i_wdata (reg_ram_wdata),
    .o_rdata (ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Program word stream
  // ---------------------------------------------------------------------------
  kd_proc_stream u_stream (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_start     (st_start),
    .i_mode      (st_mode),
    .i_addr      (st_addr),
    .i_count     (st_count),
    .i_flush     (st_flush),
    .o_busy      (st_busy),
    .o_ram_en    (st_ram_en),
    .o_ram_addr  (st_ram_addr),
    .i_ram_rdata (ram_rdata),
    .o_valid     (chunk_valid),
    .i_ready     (chunk_ready_core || chunk_ready_shift),
    .o_chunk     (chunk)
  );

  // ---------------------------------------------------------------------------
  // Shift engine and targets
  // ---------------------------------------------------------------------------
  kd_proc_shift u_shift (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (sh_start),
    .i_mode        (sh_mode),
    .i_target      (sh_target),
    .i_nbits       (sh_nbits),
    .i_compare     (sh_compare),
    .i_capture     (sh_capture),
    .i_exit        (sh_exit),
    .i_abort       (sh_abort),
    .o_busy        (sh_busy),
    .o_mismatch    (sh_mismatch),
    .i_chunk_valid (chunk_valid),
    .o_chunk_ready (chunk_ready_shift),
    .i_chunk       (chunk),
    .o_xbit_valid  (xbit_valid),
    .i_xbit_ready  (xbit_ready),
    .i_xsmp_valid  (xsmp_valid),
    .i_xsmp_data   (xsmp_data),
    .i_xidle       (xidle),
    .o_cbit_valid  (cbit_valid),
    .i_cbit_ready  (cbit_ready),
    .o_cport       (cport),
    .i_csmp_valid  (csmp_valid),
    .i_csmp_data   (csmp_data),
    .i_cidle       (cidle),
    .o_bit         (tbit),
    .o_cap_wen     (cap_wen),
    .o_cap_waddr   (cap_waddr),
    .o_cap_wdata   (cap_wdata),
    .i_wptr_wr     (reg_wptr_wr),
    .i_wptr_data   (reg_wdata[CAPBUF_AW-1:0]),
    .o_wptr        (cap_wptr)
  );

  kd_proc_xtap u_xtap (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg_wr       (core_xcfg_wr || reg_xcfg_wr),
    .i_cfg_data     (reg_xcfg_wr ? reg_wdata : core_xcfg_data),
    .o_div          (xdiv),
    .o_sample       (xsample),
    .i_bit_valid    (xbit_valid),
    .o_bit_ready    (xbit_ready),
    .i_bit          (tbit),
    .o_smp_valid    (xsmp_valid),
    .o_smp_data     (xsmp_data),
    .i_trst_start   (trst_start),
    .i_trst_periods (trst_periods),
    .i_abort        (sh_abort),
    .o_idle         (xidle),
    .o_xtck         (o_xtck),
    .o_xtms         (o_xtms),
    .o_xtdi         (o_xtdi),
    .o_xtrst_n      (o_xtrst_n),
    .i_xtdo         (i_xtdo)
  );

  kd_proc_chain u_chain (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_port      (cport),
    .i_bit_valid (cbit_valid),
    .o_bit_ready (cbit_ready),
    .i_bit       (tbit),
    .o_smp_valid (csmp_valid),
    .o_smp_data  (csmp_data),
    .o_idle      (cidle),
    .o_chain_si  (o_chain_si),
    .o_chain_se  (o_chain_se),
    .o_chain_ce  (o_chain_ce),
    .i_chain_so  (i_chain_so)
  );

  // ---------------------------------------------------------------------------
  // Capture buffer
  // ---------------------------------------------------------------------------
  kd_ram_1r1w #(
    .DEPTH (CAPBUF_DEPTH),
    .WIDTH (DATA_W)
  ) u_cap_ram (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_wen   (cap_wen),
    .i_waddr (cap_waddr),
    .i_wdata (cap_wdata),
    .i_ren   (cap_ren),
    .i_raddr (cap_raddr),
    .o_rdata (cap_rdata)
  );

  // ---------------------------------------------------------------------------
  // Sync inputs
  // ---------------------------------------------------------------------------
  kd_sync #(
    .WIDTH       (NUM_SYNC),
    .STAGES      (2),
    .RESET_VALUE ('0)
  ) u_sync_in (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_sync),
    .o_q     (sync_in_s)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ram_one_user : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({reg_ram_en, core_ram_en, st_ram_en}));
  a_chunk_one_user : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(chunk_ready_core && chunk_ready_shift));
  a_irq_exclusive : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_irq_halt && o_irq_error));
`endif

  // i_fetch_idle is ordered by the network root, not here
  logic unused_fetch_idle;
  assign unused_fetch_idle = i_fetch_idle;

endmodule
