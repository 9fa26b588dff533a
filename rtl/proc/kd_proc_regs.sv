// =============================================================================
// kd_proc_regs.sv : test processor register block and memory windows
// =============================================================================

module kd_proc_regs
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_lock,

  // Register-bus target
  input  logic                            i_reg_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte strobes are ignored, every write is whole
  input  reg_req_t                        i_reg_req,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            o_reg_rsp_valid,
  output reg_rsp_t                        o_reg_rsp,

  // Processor state
  input  logic                            i_running,
  input  proc_status_e                    i_status,
  input  proc_error_e                     i_err_code,
  input  logic [INSN_IMM_W-1:0]           i_halt_code,
  input  logic [PC_W-1:0]                 i_err_pc,
  input  logic [PC_W-1:0]                 i_pc,
  input  logic [NUM_FLAGS-1:0]            i_flags,
  input  logic [FLAG_IDX_W-1:0]           i_fsel,
  input  logic [LOOP_PTR_W-1:0]           i_loop_depth,
  input  logic [CALL_PTR_W-1:0]           i_call_depth,
  input  logic [NUM_GPR-1:0][DATA_W-1:0]  i_gpr,
  input  logic [XTCK_DIV_W-1:0]           i_div,
  input  logic [XTCK_DIV_W-1:0]           i_sample,
  input  logic [CAPBUF_AW-1:0]            i_cap_wptr,
  input  logic [SYNC_TAG_W-1:0]           i_sync_tag,
  input  logic [NUM_SYNC-1:0]             i_sync_out,
  input  logic [NUM_SYNC-1:0]             i_sync_in,

  // Control and writes
  output logic                            o_start,
  output logic [PROG_AW-1:0]              o_start_pc,
  output logic                            o_abort,
  output logic                            o_flags_wr,
  output logic                            o_fsel_wr,
  output logic                            o_gpr_wr,
  output logic [GPR_IDX_W-1:0]            o_gpr_idx,
  output logic                            o_xcfg_wr,
  output logic                            o_wptr_wr,
  output logic [DATA_W-1:0]               o_wdata,

  // Program SRAM, used only while stopped
  output logic                            o_ram_en,
  output logic                            o_ram_we,
  output logic [PROG_AW-1:0]              o_ram_addr,
  output logic [DATA_W-1:0]               o_ram_wdata,
  input  logic [DATA_W-1:0]               i_ram_rdata,

  // Capture buffer read port
  output logic                            o_cap_ren,
  output logic [CAPBUF_AW-1:0]            o_cap_raddr,
  input  logic [DATA_W-1:0]               i_cap_rdata
);

  localparam int unsigned NUM_WIN = 1 << MASTER_W;
  localparam int unsigned GPR_SPAN_LSB = 2;

  typedef enum logic [1:0] {
    RD_NONE,
    RD_REG,
    RD_PROG,
    RD_CAP
  } rd_kind_e;

  logic [PROG_AW-1:0]              start_pc_r;
  logic [NUM_WIN-1:0][PROG_AW-1:0] prog_addr_r;
  logic [NUM_WIN-1:0][CAPBUF_AW-1:0] cap_addr_r;

  logic [REG_OFFSET_W-1:0]         offset;
  logic [MASTER_W-1:0]             master;
  logic                            wr;
  logic                            win_ok;
  logic                            is_gpr;
  logic                            err;
  logic [DATA_W-1:0]               rdata;
  logic                            prog_access;
  logic                            prog_bump;
  logic                            cap_bump;
  logic                            ctrl_wr;
  logic                            prog_addr_wr;
  logic                            cap_addr_wr;
  logic                            start_ok;

  rd_kind_e                        rd_kind_r;
  logic [DATA_W-1:0]               rdata_r;
  logic                            err_r;
  logic                            rsp_valid_r;
  reg_rsp_t                        rsp_r;

  assign offset  = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign master  = i_reg_req.master;
  assign wr      = i_reg_req.write;
  assign win_ok  = (master < MASTER_W'(NUM_MASTERS));
  assign is_gpr  = (offset[REG_OFFSET_W-1:GPR_SPAN_LSB+GPR_IDX_W] ==
                    PROC_GPR0[REG_OFFSET_W-1:GPR_SPAN_LSB+GPR_IDX_W]) &&
                   (offset[GPR_SPAN_LSB-1:0] == '0);

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  always_comb begin
    err          = 1'b0;
    rdata        = '0;
    prog_access  = 1'b0;
    prog_bump    = 1'b0;
    cap_bump     = 1'b0;
    ctrl_wr      = 1'b0;
    prog_addr_wr = 1'b0;
    cap_addr_wr  = 1'b0;
    start_ok     = 1'b0;
    o_start      = 1'b0;
    o_abort      = 1'b0;
    o_flags_wr   = 1'b0;
    o_fsel_wr    = 1'b0;
    o_gpr_wr     = 1'b0;
    o_xcfg_wr    = 1'b0;
    o_wptr_wr    = 1'b0;
    o_cap_ren    = 1'b0;

    if (is_gpr) begin
      rdata = i_gpr[offset[GPR_SPAN_LSB+:GPR_IDX_W]];
      err   = wr && i_running;
      o_gpr_wr = wr && !i_running;
    end else begin
      case (offset)
        PROC_CTRL: begin
          rdata = DATA_W'(start_pc_r) << CTRL_PC_LSB;
          if (wr) begin
            if (i_reg_req.wdata[CTRL_START_BIT] &&
                (i_reg_req.wdata[CTRL_ABORT_BIT] || i_running || i_lock)) begin
              err = 1'b1;
            end else begin
              ctrl_wr  = 1'b1;
              start_ok = i_reg_req.wdata[CTRL_START_BIT];
              o_abort  = i_reg_req.wdata[CTRL_ABORT_BIT] && i_running;
            end
          end
        end
        PROC_STATUS: begin
          rdata[STATUS_STATE_LSB+:STATE_W]    = i_status;
          rdata[STATUS_ERROR_LSB+:ERROR_W]    = i_err_code;
          rdata[STATUS_HALT_LSB+:INSN_IMM_W]  = i_halt_code;
          err = wr;
        end
        PROC_ERR_PC: begin
          rdata = DATA_W'(i_err_pc);
          err   = wr;
        end
        PROC_PC: begin
          rdata = DATA_W'(i_pc);
          err   = wr;
        end
        PROC_FLAGS: begin
          rdata      = DATA_W'(i_flags);
          err        = wr && i_running;
          o_flags_wr = wr && !i_running;
        end
        PROC_FSEL: begin
          rdata     = DATA_W'(i_fsel);
          err       = wr && i_running;
          o_fsel_wr = wr && !i_running;
        end
        PROC_DEPTH: begin
          rdata[DEPTH_LOOP_LSB+:LOOP_PTR_W] = i_loop_depth;
          rdata[DEPTH_CALL_LSB+:CALL_PTR_W] = i_call_depth;
          err = wr;
        end
        PROC_XCFG: begin
          rdata[XCFG_DIV_LSB+:XTCK_DIV_W]    = i_div;
          rdata[XCFG_SAMPLE_LSB+:XTCK_DIV_W] = i_sample;
          err       = wr && i_running;
          o_xcfg_wr = wr && !i_running;
        end
        PROC_PROG_ADDR: begin
          rdata        = DATA_W'(prog_addr_r[master]);
          err          = !win_ok;
          prog_addr_wr = wr && win_ok;
        end
        PROC_PROG_DATA: begin
          err         = i_running || !win_ok;
          prog_access = !err;
          prog_bump   = !err;
        end
        PROC_CAP_ADDR: begin
          rdata       = DATA_W'(cap_addr_r[master]);
          err         = !win_ok;
          cap_addr_wr = wr && win_ok;
        end
        PROC_CAP_DATA: begin
          err       = wr || !win_ok;
          o_cap_ren = !err;
          cap_bump  = !err;
        end
        PROC_CAP_WPTR: begin
          rdata     = DATA_W'(i_cap_wptr);
          err       = wr && i_running;
          o_wptr_wr = wr && !i_running;
        end
        PROC_SYNC_TAG: begin
          rdata = DATA_W'(i_sync_tag);
          err   = wr;
        end
        PROC_SYNC: begin
          rdata[SYNC_OUT_LSB+:NUM_SYNC] = i_sync_out;
          rdata[SYNC_IN_LSB+:NUM_SYNC]  = i_sync_in;
          err = wr;
        end
        default: begin
          err = 1'b1;
        end
      endcase
    end

    // Only an accepted request has effects
    if (!i_reg_valid) begin
      prog_access  = 1'b0;
      prog_bump    = 1'b0;
      cap_bump     = 1'b0;
      ctrl_wr      = 1'b0;
      prog_addr_wr = 1'b0;
      cap_addr_wr  = 1'b0;
      start_ok     = 1'b0;
      o_abort      = 1'b0;
      o_flags_wr   = 1'b0;
      o_fsel_wr    = 1'b0;
      o_gpr_wr     = 1'b0;
      o_xcfg_wr    = 1'b0;
      o_wptr_wr    = 1'b0;
      o_cap_ren    = 1'b0;
    end
    o_start = start_ok;
  end

  assign o_start_pc  = ctrl_wr ? i_reg_req.wdata[CTRL_PC_LSB+:PROG_AW] : start_pc_r;
  assign o_gpr_idx   = offset[GPR_SPAN_LSB+:GPR_IDX_W];
  assign o_wdata     = i_reg_req.wdata;
  assign o_ram_en    = prog_access;
  assign o_ram_we    = prog_access && wr;
  assign o_ram_addr  = prog_addr_r[master];
  assign o_ram_wdata = i_reg_req.wdata;
  assign o_cap_raddr = cap_addr_r[master];

  // ---------------------------------------------------------------------------
  // Window addresses and START_PC
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_pc_r  <= '0;
      prog_addr_r <= '0;
      cap_addr_r  <= '0;
    end else begin
      if (ctrl_wr) begin
        start_pc_r <= i_reg_req.wdata[CTRL_PC_LSB+:PROG_AW];
      end
      if (prog_addr_wr) begin
        prog_addr_r[master] <= i_reg_req.wdata[PROG_AW-1:0];
      end else if (prog_bump) begin
        prog_addr_r[master] <= prog_addr_r[master] + PROG_AW'(1);
      end
      if (cap_addr_wr) begin
        cap_addr_r[master] <= i_reg_req.wdata[CAPBUF_AW-1:0];
      end else if (cap_bump) begin
        cap_addr_r[master] <= cap_addr_r[master] + CAPBUF_AW'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answer
  // ---------------------------------------------------------------------------
  // Plain registers answer next cycle; window reads wait one more for the RAM
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_kind_r   <= RD_NONE;
      rdata_r     <= '0;
      err_r       <= 1'b0;
      rsp_valid_r <= 1'b0;
      rsp_r       <= '0;
    end else begin
      rd_kind_r <= RD_NONE;
      if (i_reg_valid) begin
        if (prog_access && !wr) begin
          rd_kind_r <= RD_PROG;
        end else if (o_cap_ren) begin
          rd_kind_r <= RD_CAP;
        end else begin
          rd_kind_r <= RD_REG;
        end
      end
      rdata_r     <= wr ? '0 : rdata;
      err_r       <= err;
      rsp_valid_r <= (rd_kind_r == RD_PROG) || (rd_kind_r == RD_CAP);
      rsp_r.rdata <= (rd_kind_r == RD_PROG) ? i_ram_rdata : i_cap_rdata;
      rsp_r.error <= 1'b0;
    end
  end

  assign o_reg_rsp_valid   = (rd_kind_r == RD_REG) || rsp_valid_r;
  assign o_reg_rsp.rdata   = rsp_valid_r ? rsp_r.rdata : rdata_r;
  assign o_reg_rsp.error   = rsp_valid_r ? rsp_r.error : err_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_outstanding : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rd_kind_r == RD_PROG) || (rd_kind_r == RD_CAP)) |-> !i_reg_valid);
  a_prog_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ram_en |-> !i_running);
`endif

endmodule
