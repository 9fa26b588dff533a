// =============================================================================
// kd_asm_pkg.sv : test processor assembler, one function per instruction
// =============================================================================

package kd_asm_pkg;

  import kd_pkg::*;

  localparam int unsigned SHIFT_MAX = 1024;

  // ===========================================================================
  // Program image
  // ===========================================================================
  logic [DATA_W-1:0] image [PROG_DEPTH];
  int unsigned       pc   = 0;
  int unsigned       size = 0;

  function automatic void asm_start();
    for (int i = 0; i < PROG_DEPTH; i++) image[i] = '0;
    pc   = 0;
    size = 0;
  endfunction

  function automatic void org(input int unsigned address);
    pc = address;
  endfunction

  function automatic int unsigned here();
    return pc;
  endfunction

  function automatic int unsigned emit(input logic [DATA_W-1:0] word);
    int unsigned at = pc;
    if (pc >= PROG_DEPTH) $fatal(1, "assembler: program past the end of the SRAM");
    image[pc] = word;
    pc++;
    if (pc > size) size = pc;
    return at;
  endfunction

  // Rewrites the 16-bit immediate of an emitted word, for forward labels
  function automatic void patch(input int unsigned at, input int unsigned target);
    image[at][15:0] = 16'(target);
  endfunction

  // ===========================================================================
  // Encodings
  // ===========================================================================
  function automatic logic [DATA_W-1:0] enc(input opcode_e op, input int unsigned ra = 0,
                                            input int unsigned rb = 0,
                                            input int unsigned rc = 0,
                                            input logic [15:0] imm16 = '0);
    logic [DATA_W-1:0] w = '0;
    w[INSN_OP_LSB +: OPCODE_W]  = op;
    w[INSN_RA_LSB +: GPR_IDX_W] = GPR_IDX_W'(ra);
    w[INSN_RB_LSB +: GPR_IDX_W] = GPR_IDX_W'(rb);
    w[INSN_RC_LSB +: GPR_IDX_W] = GPR_IDX_W'(rc);
    w[15:0]                     = imm16;
    return w;
  endfunction

  function automatic logic [DATA_W-1:0] enc20(input opcode_e op, input int unsigned ra,
                                              input logic [19:0] imm20);
    logic [DATA_W-1:0] w = '0;
    w[INSN_OP_LSB +: OPCODE_W]  = op;
    w[INSN_RA_LSB +: GPR_IDX_W] = GPR_IDX_W'(ra);
    w[19:0]                     = imm20;
    return w;
  endfunction

  // ===========================================================================
  // Flow
  // ===========================================================================
  function automatic int unsigned a_nop();
    return emit(enc(OP_NOP));
  endfunction

  function automatic int unsigned a_halt(input logic [15:0] code);
    return emit(enc(OP_HALT, 0, 0, 0, code));
  endfunction

  function automatic int unsigned a_jmp(input int unsigned target);
    return emit(enc(OP_JMP, 0, 0, 0, 16'(target)));
  endfunction

  function automatic int unsigned a_call(input int unsigned target);
    return emit(enc(OP_CALL, 0, 0, 0, 16'(target)));
  endfunction

  function automatic int unsigned a_ret();
    return emit(enc(OP_RET));
  endfunction

  function automatic int unsigned a_jfs(input int unsigned flag, input int unsigned target);
    return emit(enc20(OP_JFS, 0, {4'(flag), 16'(target)}));
  endfunction

  function automatic int unsigned a_jfc(input int unsigned flag, input int unsigned target);
    return emit(enc20(OP_JFC, 0, {4'(flag), 16'(target)}));
  endfunction

  function automatic int unsigned a_loopi(input int unsigned count);
    return emit(enc20(OP_LOOPI, 0, 20'(count)));
  endfunction

  function automatic int unsigned a_loopr(input int unsigned ra);
    return emit(enc(OP_LOOPR, ra));
  endfunction

  function automatic int unsigned a_endl();
    return emit(enc(OP_ENDL));
  endfunction

  // ===========================================================================
  // Flags
  // ===========================================================================
  function automatic int unsigned a_fsel(input int unsigned flag);
    return emit(enc(OP_FSEL, 0, 0, 0, 16'(flag)));
  endfunction

  function automatic int unsigned a_fset(input logic [15:0] mask);
    return emit(enc(OP_FSET, 0, 0, 0, mask));
  endfunction

  function automatic int unsigned a_fclr(input logic [15:0] mask);
    return emit(enc(OP_FCLR, 0, 0, 0, mask));
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================
  function automatic int unsigned a_ldi(input int unsigned ra, input logic [15:0] value);
    return emit(enc(OP_LDI, ra, 0, 0, value));
  endfunction

  function automatic int unsigned a_lui(input int unsigned ra, input logic [15:0] value);
    return emit(enc(OP_LUI, ra, 0, 0, value));
  endfunction

  function automatic int unsigned a_addi(input int unsigned ra, input int value);
    return emit(enc(OP_ADDI, ra, 0, 0, 16'(value)));
  endfunction

  function automatic int unsigned a_mov(input int unsigned ra, input int unsigned rb);
    return emit(enc(OP_MOV, ra, rb));
  endfunction

  function automatic int unsigned a_jrz(input int unsigned ra, input int unsigned target);
    return emit(enc(OP_JRZ, ra, 0, 0, 16'(target)));
  endfunction

  function automatic int unsigned a_jrnz(input int unsigned ra, input int unsigned target);
    return emit(enc(OP_JRNZ, ra, 0, 0, 16'(target)));
  endfunction

  // Full 32-bit constant: LDI then LUI
  function automatic int unsigned a_li32(input int unsigned ra, input logic [31:0] value);
    int unsigned at = a_ldi(ra, value[15:0]);
    void'(a_lui(ra, value[31:16]));
    return at;
  endfunction

  // ===========================================================================
  // Register bus
  // ===========================================================================
  function automatic int unsigned a_rwr(input logic [15:0] addr, input int unsigned rb);
    return emit(enc(OP_RWR, 0, rb, 0, addr));
  endfunction

  function automatic int unsigned a_rrd(input int unsigned ra, input logic [15:0] addr);
    return emit(enc(OP_RRD, ra, 0, 0, addr));
  endfunction

  function automatic int unsigned a_rwait(input logic [15:0] addr, input int unsigned ra,
                                          input int unsigned rb, input int unsigned rc);
    return emit(enc(OP_RWAIT, ra, rb, rc, addr));
  endfunction

  // ===========================================================================
  // Sync and time
  // ===========================================================================
  function automatic int unsigned a_synco(input logic [3:0] select, input logic [3:0] values);
    return emit(enc(OP_SYNCO, 0, 0, 0, {8'h00, select, values}));
  endfunction

  function automatic int unsigned a_syncw(input int unsigned pin, input logic level,
                                          input int unsigned rc);
    return emit(enc(OP_SYNCW, 0, 0, rc, {11'h000, level, 2'b00, 2'(pin)}));
  endfunction

  function automatic int unsigned a_waiti(input int unsigned cycles);
    return emit(enc20(OP_WAITI, 0, 20'(cycles)));
  endfunction

  function automatic int unsigned a_waitr(input int unsigned ra);
    return emit(enc(OP_WAITR, ra));
  endfunction

  function automatic int unsigned a_runclk(input int unsigned ra, input shift_target_e target);
    return emit(enc(OP_RUNCLK, ra, 0, 0, {9'h000, target, 4'h0}));
  endfunction

  // ===========================================================================
  // External TAP master
  // ===========================================================================
  // Register value for XCFG
  function automatic logic [31:0] xcfg_value(input int unsigned divide,
                                             input int unsigned sample_delay);
    logic [31:0] v = '0;
    v[8:0]   = 9'(divide);
    v[24:16] = 9'(sample_delay);
    return v;
  endfunction

  function automatic int unsigned a_xcfg(input int unsigned ra);
    return emit(enc(OP_XCFG, ra));
  endfunction

  function automatic int unsigned a_xtrst(input int unsigned periods);
    return emit(enc(OP_XTRST, 0, 0, 0, 16'(periods)));
  endfunction

  // nbits TMS values (1 to 32) taken from tms, least significant first
  function automatic int unsigned a_xtms(input int unsigned nbits, input logic [31:0] tms);
    int unsigned at = emit(enc(OP_XTMS, 0, 0, 0, 16'(nbits - 1)));
    void'(emit(tms));
    return at;
  endfunction

  // ===========================================================================
  // Shift
  // ===========================================================================
  function automatic int unsigned a_shift(input int unsigned ra, input shift_target_e target,
                                          input bit compare, input bit capture,
                                          input bit exit_last);
    logic [15:0] imm = '0;
    imm[SHIFT_COMPARE_BIT]            = compare;
    imm[SHIFT_CAPTURE_BIT]            = capture;
    imm[SHIFT_EXIT_BIT]               = exit_last;
    imm[SHIFT_TARGET_LSB +: 3]        = target;
    return emit(enc(OP_SHIFT, ra, 0, 0, imm));
  endfunction

  // Data words of an n-bit SHIFT: stimulus only, or stimulus, expected and
  // mask per 32-bit chunk
  function automatic void a_shift_data(input int unsigned nbits, input bit compare,
                                       input logic [SHIFT_MAX-1:0] stim,
                                       input logic [SHIFT_MAX-1:0] expect_bits,
                                       input logic [SHIFT_MAX-1:0] mask);
    int unsigned chunks = (nbits + 31) / 32;
    for (int unsigned j = 0; j < chunks; j++) begin
      void'(emit(stim[32*j +: 32]));
      if (compare) begin
        void'(emit(expect_bits[32*j +: 32]));
        void'(emit(mask[32*j +: 32]));
      end
    end
  endfunction

  // ===========================================================================
  // Network
  // ===========================================================================
  function automatic int unsigned a_enq(input int unsigned ra, input int unsigned rb,
                                        input int unsigned rc, input pkt_spec_t spec);
    return emit(enc(OP_ENQ, ra, rb, rc, spec));
  endfunction

  function automatic int unsigned a_send(input int unsigned ra, input pkt_spec_t spec);
    return emit(enc(OP_SEND, ra, 0, 0, spec));
  endfunction

  function automatic int unsigned a_nsync(input int unsigned ra, input int unsigned rc);
    return emit(enc(OP_NSYNC, ra, 0, rc));
  endfunction

  // Any word, for data and deliberately illegal encodings
  function automatic int unsigned a_word(input logic [DATA_W-1:0] word);
    return emit(word);
  endfunction

endpackage
