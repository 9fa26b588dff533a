// =============================================================================
// kd_proc_asm_pkg.sv : test processor assembler functions for unit tests
// =============================================================================

package kd_proc_asm_pkg;

  import kd_pkg::*;

  typedef logic [31:0] word_t;

  function automatic word_t enc(opcode_e op, int unsigned ra, int unsigned rb,
                                int unsigned rc, int unsigned imm16);
    word_t w;
    w = '0;
    w[31:26] = op;
    w[25:23] = ra[2:0];
    w[22:20] = rb[2:0];
    w[19:17] = rc[2:0];
    w[15:0]  = imm16[15:0];
    return w;
  endfunction

  function automatic word_t enc20(opcode_e op, int unsigned imm20);
    word_t w;
    w = '0;
    w[31:26] = op;
    w[19:0]  = imm20[19:0];
    return w;
  endfunction

  // Flow
  function automatic word_t a_nop();
    return enc(OP_NOP, 0, 0, 0, 0);
  endfunction
  function automatic word_t a_halt(int unsigned c);
    return enc(OP_HALT, 0, 0, 0, c);
  endfunction
  function automatic word_t a_jmp(int unsigned t);
    return enc(OP_JMP, 0, 0, 0, t);
  endfunction
  function automatic word_t a_call(int unsigned t);
    return enc(OP_CALL, 0, 0, 0, t);
  endfunction
  function automatic word_t a_ret();
    return enc(OP_RET, 0, 0, 0, 0);
  endfunction
  function automatic word_t a_jfs(int unsigned f, int unsigned t);
    return enc20(OP_JFS, (f << 16) | (t & 16'hFFFF));
  endfunction
  function automatic word_t a_jfc(int unsigned f, int unsigned t);
    return enc20(OP_JFC, (f << 16) | (t & 16'hFFFF));
  endfunction
  function automatic word_t a_loopi(int unsigned n);
    return enc20(OP_LOOPI, n);
  endfunction
  function automatic word_t a_loopr(int unsigned ra);
    return enc(OP_LOOPR, ra, 0, 0, 0);
  endfunction
  function automatic word_t a_endl();
    return enc(OP_ENDL, 0, 0, 0, 0);
  endfunction

  // Flags
  function automatic word_t a_fsel(int unsigned f);
    return enc(OP_FSEL, 0, 0, 0, f);
  endfunction
  function automatic word_t a_fset(int unsigned m);
    return enc(OP_FSET, 0, 0, 0, m);
  endfunction
  function automatic word_t a_fclr(int unsigned m);
    return enc(OP_FCLR, 0, 0, 0, m);
  endfunction

  // Registers
  function automatic word_t a_ldi(int unsigned ra, int unsigned v);
    return enc(OP_LDI, ra, 0, 0, v);
  endfunction
  function automatic word_t a_lui(int unsigned ra, int unsigned v);
    return enc(OP_LUI, ra, 0, 0, v);
  endfunction
  function automatic word_t a_addi(int unsigned ra, int v);
    return enc(OP_ADDI, ra, 0, 0, v);
  endfunction
  function automatic word_t a_mov(int unsigned ra, int unsigned rb);
    return enc(OP_MOV, ra, rb, 0, 0);
  endfunction
  function automatic word_t a_jrz(int unsigned ra, int unsigned t);
    return enc(OP_JRZ, ra, 0, 0, t);
  endfunction
  function automatic word_t a_jrnz(int unsigned ra, int unsigned t);
    return enc(OP_JRNZ, ra, 0, 0, t);
  endfunction

  // Register bus
  function automatic word_t a_rwr(int unsigned rb, int unsigned addr);
    return enc(OP_RWR, 0, rb, 0, addr);
  endfunction
  function automatic word_t a_rrd(int unsigned ra, int unsigned addr);
    return enc(OP_RRD, ra, 0, 0, addr);
  endfunction
  function automatic word_t a_rwait(int unsigned ra, int unsigned rb, int unsigned rc,
                                    int unsigned addr);
    return enc(OP_RWAIT, ra, rb, rc, addr);
  endfunction

  // Sync and time
  function automatic word_t a_synco(int unsigned sel, int unsigned val);
    return enc(OP_SYNCO, 0, 0, 0, ((sel & 4'hF) << 4) | (val & 4'hF));
  endfunction
  function automatic word_t a_syncw(int unsigned idx, int unsigned level, int unsigned rc);
    return enc(OP_SYNCW, 0, 0, rc, ((level & 1) << 4) | (idx & 3));
  endfunction
  function automatic word_t a_waiti(int unsigned n);
    return enc20(OP_WAITI, n);
  endfunction
  function automatic word_t a_waitr(int unsigned ra);
    return enc(OP_WAITR, ra, 0, 0, 0);
  endfunction
  function automatic word_t a_runclk(int unsigned ra, int unsigned target);
    return enc(OP_RUNCLK, ra, 0, 0, (target & 7) << 4);
  endfunction

  // External master and shifts
  function automatic word_t a_xcfg(int unsigned ra);
    return enc(OP_XCFG, ra, 0, 0, 0);
  endfunction
  function automatic word_t a_xtrst(int unsigned n);
    return enc(OP_XTRST, 0, 0, 0, n);
  endfunction
  function automatic word_t a_xtms(int unsigned nbits);
    return enc(OP_XTMS, 0, 0, 0, (nbits - 1) & 5'h1F);
  endfunction
  function automatic word_t a_shift(int unsigned ra, int unsigned target, bit cmp, bit cap,
                                    bit ext_exit);
    return enc(OP_SHIFT, ra, 0, 0, ((target & 7) << 4) | (int'(ext_exit) << 2) |
               (int'(cap) << 1) | int'(cmp));
  endfunction

  // Network
  function automatic word_t a_enq(int unsigned ra, int unsigned rb, int unsigned rc,
                                  int unsigned spec);
    return enc(OP_ENQ, ra, rb, rc, spec);
  endfunction
  function automatic word_t a_send(int unsigned ra, int unsigned rb, int unsigned spec);
    return enc(OP_SEND, ra, rb, 0, spec);
  endfunction
  function automatic word_t a_nsync(int unsigned ra, int unsigned rc);
    return enc(OP_NSYNC, ra, 0, rc, 0);
  endfunction

  function automatic word_t a_raw(int unsigned opcode);
    word_t w;
    w = '0;
    w[31:26] = opcode[5:0];
    return w;
  endfunction

endpackage
