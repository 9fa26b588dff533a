// =============================================================================
// kd_proc_datapath.sv : test processor instruction, registers, flags and branches
// =============================================================================

module kd_proc_datapath
  import kd_pkg::*;
  import kd_proc_pkg::*;
(
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_running,

  // Decode and execute strobes from the sequencer
  input  logic                           i_decode,
  input  logic [DATA_W-1:0]              i_ram_rdata,
  input  logic                           i_exec,

  // Decoded instruction and operands
  output opcode_e                        o_op,
  output logic [INSN_IMM_W-1:0]          o_imm16,
  output logic [INSN_IMM20_W-1:0]        o_imm20,
  output logic [DATA_W-1:0]              o_opa,
  output logic [DATA_W-1:0]              o_opb,
  output logic [DATA_W-1:0]              o_opc,
  output logic                           o_branch_take,

  // Register-bus read result and flag events
  input  logic                           i_load,
  input  logic [DATA_W-1:0]              i_load_data,
  input  logic                           i_set_flag,
  input  logic                           i_mismatch,

  // Writes from the register block
  input  logic                           i_flags_wr,
  input  logic                           i_fsel_wr,
  input  logic                           i_gpr_wr,
  input  logic [GPR_IDX_W-1:0]           i_gpr_idx,
  input  logic [DATA_W-1:0]              i_wdata,

  // Architectural state
  output logic [NUM_GPR-1:0][DATA_W-1:0] o_gpr,
  output logic [NUM_FLAGS-1:0]           o_flags,
  output logic [FLAG_IDX_W-1:0]          o_fsel
);

  /* verilator lint_off UNUSEDSIGNAL */
  // Register fields are decoded from the SRAM word at decode
  logic [DATA_W-1:0]              ir_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DATA_W-1:0]              opa_r;
  logic [DATA_W-1:0]              opb_r;
  logic [DATA_W-1:0]              opc_r;
  logic [NUM_GPR-1:0][DATA_W-1:0] gpr_r;
  logic                           gpr_we;
  logic [GPR_IDX_W-1:0]           gpr_widx;
  logic [DATA_W-1:0]              gpr_wdata;
  logic [NUM_FLAGS-1:0]           flags_r;
  logic [NUM_FLAGS-1:0]           flags_nxt;
  logic [FLAG_IDX_W-1:0]          fsel_r;
  logic [FLAG_IDX_W-1:0]          fsel_nxt;

  opcode_e                        op;
  logic [GPR_IDX_W-1:0]           ra;
  logic [INSN_IMM_W-1:0]          imm16;
  logic [INSN_IMM20_W-1:0]        imm20;
  logic [DATA_W-1:0]              addi_sum;

  assign op       = opcode_e'(ir_r[INSN_OP_LSB+:OPCODE_W]);
  assign ra       = ir_r[INSN_RA_LSB+:GPR_IDX_W];
  assign imm16    = ir_r[INSN_IMM_W-1:0];
  assign imm20    = ir_r[INSN_IMM20_W-1:0];
  assign addi_sum = opa_r + {{(DATA_W - INSN_IMM_W){imm16[INSN_IMM_W-1]}}, imm16};

  // ---------------------------------------------------------------------------
  // Branch conditions
  // ---------------------------------------------------------------------------
  always_comb begin
    case (op)
      OP_JFS:  o_branch_take = flags_r[imm20[JF_FLAG_LSB+:FLAG_IDX_W]];
      OP_JFC:  o_branch_take = !flags_r[imm20[JF_FLAG_LSB+:FLAG_IDX_W]];
      OP_JRZ:  o_branch_take = (opa_r == '0);
      OP_JRNZ: o_branch_take = (opa_r != '0);
      default: o_branch_take = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Register and flag writes
  // ---------------------------------------------------------------------------
  always_comb begin
    flags_nxt = flags_r;
    fsel_nxt  = fsel_r;
    gpr_we    = 1'b0;
    gpr_widx  = ra;
    gpr_wdata = '0;

    if (i_exec) begin
      case (op)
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
        default: begin
        end
      endcase
    end

    if (i_load) begin
      gpr_we    = 1'b1;
      gpr_wdata = i_load_data;
    end

    if (i_set_flag || i_mismatch) begin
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
      ir_r    <= '0;
      opa_r   <= '0;
      opb_r   <= '0;
      opc_r   <= '0;
      gpr_r   <= '0;
      flags_r <= '0;
      fsel_r  <= '0;
    end else begin
      flags_r <= flags_nxt;
      fsel_r  <= fsel_nxt;

      // Decode reads the operands straight from the SRAM word
      if (i_decode) begin
        ir_r  <= i_ram_rdata;
        opa_r <= gpr_r[i_ram_rdata[INSN_RA_LSB+:GPR_IDX_W]];
        opb_r <= gpr_r[i_ram_rdata[INSN_RB_LSB+:GPR_IDX_W]];
        opc_r <= gpr_r[i_ram_rdata[INSN_RC_LSB+:GPR_IDX_W]];
      end

      if (gpr_we) begin
        gpr_r[gpr_widx] <= gpr_wdata;
      end
    end
  end

  assign o_op    = op;
  assign o_imm16 = imm16;
  assign o_imm20 = imm20;
  assign o_opa   = opa_r;
  assign o_opb   = opb_r;
  assign o_opc   = opc_r;
  assign o_gpr   = gpr_r;
  assign o_flags = flags_r;
  assign o_fsel  = fsel_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_regs_write_stopped : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flags_wr || i_fsel_wr || i_gpr_wr) |-> !i_running);
  a_load_not_exec : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_load && i_exec));
`endif

endmodule
