// =============================================================================
// kd_ref_pkg.sv : reference model of the hub's control path
// =============================================================================

package kd_ref_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // TAP state machine
  // ===========================================================================
  function automatic tap_state_e tap_next(input tap_state_e s, input logic tms);
    /* verilator no_inline_task */
    unique case (s)
      TAP_TEST_LOGIC_RESET: return tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return tms ? TAP_SELECT_IR_SCAN   : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms ? TAP_EXIT1_DR         : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms ? TAP_EXIT1_DR         : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms ? TAP_UPDATE_DR        : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms ? TAP_EXIT2_DR         : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms ? TAP_UPDATE_DR        : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms ? TAP_EXIT1_IR         : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms ? TAP_EXIT1_IR         : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms ? TAP_UPDATE_IR        : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms ? TAP_EXIT2_IR         : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms ? TAP_UPDATE_IR        : TAP_SHIFT_IR;
      default:              return tms ? TAP_SELECT_DR_SCAN   : TAP_RUN_TEST_IDLE;
    endcase
  endfunction

  // Shortest TMS path, least significant bit first; a path to the current
  // state of a stable state is empty
  function automatic void tap_path(input tap_state_e from, input tap_state_e to,
                                   output logic [15:0] path, output int unsigned len);
    /* verilator no_inline_task */
    logic [15:0] best_path [16];
    int          best_len  [16];
    tap_state_e  queue     [$];
    tap_state_e  cur;
    tap_state_e  nxt;
    for (int i = 0; i < 16; i++) best_len[i] = -1;
    best_len[from]  = 0;
    best_path[from] = '0;
    queue.push_back(from);
    while (queue.size() > 0) begin
      cur = queue.pop_front();
      for (int t = 0; t < 2; t++) begin
        nxt = tap_next(cur, logic'(t));
        if (best_len[nxt] < 0) begin
          best_len[nxt]  = best_len[cur] + 1;
          best_path[nxt] = best_path[cur];
          best_path[nxt][best_len[cur]] = logic'(t);
          queue.push_back(nxt);
        end
      end
    end
    path = best_path[to];
    len  = best_len[to];
  endfunction

  // ===========================================================================
  // Identification
  // ===========================================================================
  function automatic logic [31:0] idcode(input logic [1:0] inst,
                                         input logic [10:0] mfr = IDCODE_MFR_DEFAULT);
    /* verilator no_inline_task */
    return {IDCODE_VERSION, IDCODE_PART_HIGH, inst, mfr, 1'b1};
  endfunction

  // ===========================================================================
  // TAP instruction decode
  // ===========================================================================
  // Instruction in effect once locking has been applied
  function automatic logic [IR_W-1:0] tap_effective_ir(input logic [IR_W-1:0] ir,
                                                       input logic locked);
    /* verilator no_inline_task */
    logic known;
    known = ir inside {IR_EXTEST, IR_SAMPLE, IR_IDCODE, IR_CLAMP, IR_HIGHZ, IR_REGACC,
                       IR_BIST_STATUS, IR_BYPASS};
    if (!known) return IR_BYPASS;
    if (locked && !(ir inside {IR_IDCODE, IR_BYPASS, IR_BIST_STATUS})) return IR_BYPASS;
    return ir;
  endfunction

  function automatic int unsigned tap_dr_len(input logic [IR_W-1:0] eff_ir,
                                             input int unsigned bsr_len);

    /* verilator no_inline_task */
    case (eff_ir)
      IR_EXTEST, IR_SAMPLE: return bsr_len;
      IR_IDCODE:            return 32;
      IR_REGACC:            return REGACC_W;
      IR_BIST_STATUS:       return BIST_STATUS_W;
      default:              return 1;
    endcase
  endfunction

  function automatic logic tap_bsr_mode(input logic [IR_W-1:0] eff_ir);

    /* verilator no_inline_task */
    return eff_ir inside {IR_EXTEST, IR_CLAMP};
  endfunction

  function automatic logic tap_bsr_highz(input logic [IR_W-1:0] eff_ir);

    /* verilator no_inline_task */
    return eff_ir == IR_HIGHZ;
  endfunction

  function automatic logic tap_bsr_selected(input logic [IR_W-1:0] eff_ir);

    /* verilator no_inline_task */
    return eff_ir inside {IR_EXTEST, IR_SAMPLE};
  endfunction

  // ===========================================================================
  // REGACC data register
  // ===========================================================================
  function automatic logic [REGACC_W-1:0] regacc_pack(input logic write,
                                                      input logic [REG_ADDR_W-1:0] addr,
                                                      input logic [DATA_W-1:0] wdata);
    /* verilator no_inline_task */
    logic [REGACC_W-1:0] v = '0;
    v[REGACC_WRITE_BIT]                         = write;
    v[REGACC_ADDR_LSB +: REG_ADDR_W]            = addr;
    v[REGACC_DATA_LSB +: DATA_W]                = wdata;
    return v;
  endfunction

  // Capture view: busy at bit 3 says the Update-DR of the same scan is dropped
  localparam int unsigned REGACC_CAP_BUSY = 3;

  typedef struct packed {
    logic [DATA_W-1:0] rdata;
    logic              busy;
    logic              overrun;
    logic              error;
    logic              done;
    logic [12:0]       zero;
  } regacc_capture_t;

  function automatic regacc_capture_t regacc_unpack(input logic [REGACC_W-1:0] v);

    /* verilator no_inline_task */
    regacc_capture_t c;
    c.rdata   = v[REGACC_DATA_LSB +: DATA_W];
    c.overrun = v[REGACC_OVERRUN_BIT];
    c.error   = v[REGACC_ERROR_BIT];
    c.done    = v[REGACC_DONE_BIT];
    c.busy    = v[REGACC_CAP_BUSY];
    c.zero    = v[REGACC_DATA_LSB-1:REGACC_CAP_BUSY+1];
    return c;
  endfunction

  // ===========================================================================
  // Global registers
  // ===========================================================================
  function automatic logic [REG_ADDR_W-1:0] glb_addr(input logic [REG_OFFSET_W-1:0] offset);
    /* verilator no_inline_task */
    return {BLOCK_GLOBAL, offset};
  endfunction

  // Registers reachable while locked
  function automatic logic lock_allows(input logic [REG_ADDR_W-1:0] addr);
    /* verilator no_inline_task */
    return addr[15:8] == BLOCK_GLOBAL && addr[7:0] inside {GLB_ID, GLB_LOCK, GLB_BIST_PASS};
  endfunction

  // Register model of the global block, driven by the test's accesses
  typedef struct {
    logic [1:0]        inst;
    logic              sw_lock;
    logic              fuse_lock;
    logic [IRQ_W-1:0]  irq_status;
    logic [IRQ_W-1:0]  irq_enable;
  } glb_model_t;

  function automatic logic glb_locked(input glb_model_t m);

    /* verilator no_inline_task */
    return m.sw_lock | m.fuse_lock;
  endfunction

  function automatic logic [DATA_W-1:0] glb_lock_value(input glb_model_t m);

    /* verilator no_inline_task */
    logic [DATA_W-1:0] v = '0;
    v[LOCK_EFFECTIVE_BIT] = glb_locked(m);
    v[LOCK_SOFTWARE_BIT]  = m.sw_lock;
    v[LOCK_FUSE_BIT]      = m.fuse_lock;
    return v;
  endfunction

  // Predicts a global-block access: returns error and read data
  function automatic void glb_access(inout glb_model_t m, input logic write,
                                     input logic [REG_OFFSET_W-1:0] offset,
                                     input logic [DATA_W-1:0] wdata,
                                     output logic error, output logic [DATA_W-1:0] rdata);
    /* verilator no_inline_task */
    error = 1'b0;
    rdata = '0;
    if (glb_locked(m) && !lock_allows(glb_addr(offset))) begin
      error = 1'b1;
      return;
    end
    case (offset)
      GLB_ID: begin
        rdata = idcode(m.inst);
        error = write;
      end
      GLB_INSTANCE: begin
        rdata = 32'(m.inst);
        error = write;
      end
      GLB_LOCK: begin
        rdata = glb_lock_value(m);
        if (write && wdata[LOCK_SOFTWARE_BIT]) m.sw_lock = 1'b1;
      end
      GLB_BIST_PASS: begin
        rdata = 'x;
        error = write;
      end
      GLB_IRQ_STATUS: begin
        rdata = 32'(m.irq_status);
        if (write) m.irq_status &= ~wdata[IRQ_W-1:0];
      end
      GLB_IRQ_ENABLE: begin
        rdata = 32'(m.irq_enable);
        if (write) m.irq_enable = wdata[IRQ_W-1:0];
      end
      GLB_IRQ_RAW: begin
        rdata = 32'(m.irq_status);
        error = write;
      end
      default: error = 1'b1;
    endcase
  endfunction

  function automatic logic glb_irq(input glb_model_t m);

    /* verilator no_inline_task */
    return |(m.irq_status & m.irq_enable) && !glb_locked(m);
  endfunction

  // ===========================================================================
  // Board devices behind the external TAP master
  // ===========================================================================
  // Device 0 is next to the master's TDI, device 1 drives the master's TDO.
  localparam int unsigned XDEV_NUM        = 2;
  localparam int unsigned XDEV0_IR_LEN    = 4;
  localparam logic [31:0] XDEV0_IDCODE    = 32'h1A5C_3051;
  localparam int unsigned XDEV0_USER_LEN  = 37;
  localparam logic [7:0]  XDEV0_USER_CODE = 8'h5;
  localparam logic [63:0] XDEV0_USER_XOR  = 64'h0000_001B_C3A5_96E1;
  localparam int unsigned XDEV1_IR_LEN    = 6;
  localparam logic [31:0] XDEV1_IDCODE    = 32'h0B7E_1D3F;
  localparam int unsigned XDEV1_USER_LEN  = 20;
  localparam logic [7:0]  XDEV1_USER_CODE = 8'h21;
  localparam logic [63:0] XDEV1_USER_XOR  = 64'h0000_0000_000F_0A5C;
  localparam int unsigned XDEV_IR_TOTAL   = XDEV0_IR_LEN + XDEV1_IR_LEN;

  function automatic logic [63:0] xdev_mask(input int unsigned len);

    /* verilator no_inline_task */
    return (len >= 64) ? '1 : ((64'd1 << len) - 64'd1);
  endfunction

  // Capture-DR of the user register: the last updated value inverted under
  // a fixed pattern
  function automatic logic [63:0] xdev_user_capture(input logic [63:0] updated,
                                                    input logic [63:0] xor_pattern,
                                                    input int unsigned len);
    /* verilator no_inline_task */
    return (updated ^ xor_pattern) & xdev_mask(len);
  endfunction

  // ===========================================================================
  // Internal chain models
  // ===========================================================================
  // A capture inverts the cells chosen by a fixed per-port hash
  function automatic logic chain_capture_hash(input int unsigned port, input int unsigned pos);
    /* verilator no_inline_task */
    int unsigned h = (pos * 32'd2654435761) ^ (port * 40503) ^ (pos >> 3);
    return h[7] ^ h[13];
  endfunction

  function automatic logic chain_capture_bit(input int unsigned port, input int unsigned pos,
                                             input logic old_value);

    /* verilator no_inline_task */
    return old_value ^ chain_capture_hash(port, pos);
  endfunction

  // ===========================================================================
  // Board device chain, one TCK period at a time
  // ===========================================================================
  typedef struct packed {
    tap_state_e  state;
    logic [7:0]  ir_shift;
    logic [7:0]  ir;
    logic [63:0] dr_shift;
    logic [63:0] user_r;
  } xdev_t;

  typedef xdev_t [XDEV_NUM-1:0] xchain_t;

  function automatic int unsigned xdev_ir_len(input int unsigned d);

    /* verilator no_inline_task */
    return (d == 0) ? XDEV0_IR_LEN : XDEV1_IR_LEN;
  endfunction

  function automatic int unsigned xdev_user_len(input int unsigned d);

    /* verilator no_inline_task */
    return (d == 0) ? XDEV0_USER_LEN : XDEV1_USER_LEN;
  endfunction

  function automatic logic [7:0] xdev_user_code(input int unsigned d);

    /* verilator no_inline_task */
    return (d == 0) ? XDEV0_USER_CODE : XDEV1_USER_CODE;
  endfunction

  function automatic logic [63:0] xdev_user_xor(input int unsigned d);

    /* verilator no_inline_task */
    return (d == 0) ? XDEV0_USER_XOR : XDEV1_USER_XOR;
  endfunction

  function automatic logic [31:0] xdev_idcode(input int unsigned d);

    /* verilator no_inline_task */
    return (d == 0) ? XDEV0_IDCODE : XDEV1_IDCODE;
  endfunction

  function automatic int unsigned xdev_dr_len(input int unsigned d, input xdev_t x);

    /* verilator no_inline_task */
    if (x.ir == 8'd2)               return 32;
    if (x.ir == xdev_user_code(d))  return xdev_user_len(d);
    return 1;
  endfunction

  function automatic void xchain_trst(inout xchain_t c);

    /* verilator no_inline_task */
    for (int d = 0; d < XDEV_NUM; d++) begin
      c[d].state    = TAP_TEST_LOGIC_RESET;
      c[d].ir       = 8'd2;
      c[d].ir_shift = '0;
      c[d].dr_shift = '0;
      c[d].user_r   = '0;
    end
  endfunction

  function automatic logic xdev_tdo(input xdev_t x);

    /* verilator no_inline_task */
    if (x.state == TAP_SHIFT_IR) return x.ir_shift[0];
    if (x.state == TAP_SHIFT_DR) return x.dr_shift[0];
    return 1'b1;
  endfunction

  // One TCK period: returns the TDO the master samples in it
  function automatic logic xchain_period(inout xchain_t c, input logic tms, input logic tdi);
    /* verilator no_inline_task */
    logic [XDEV_NUM-1:0] outs;
    logic                din;
    int unsigned         irl;
    int unsigned         drl;
    for (int d = 0; d < XDEV_NUM; d++) outs[d] = xdev_tdo(c[d]);
    for (int d = 0; d < XDEV_NUM; d++) begin
      din = (d == 0) ? tdi : outs[d-1];
      irl = xdev_ir_len(d);
      drl = xdev_dr_len(d, c[d]);
      case (c[d].state)
        TAP_TEST_LOGIC_RESET: c[d].ir = 8'd2;
        TAP_CAPTURE_IR:       c[d].ir_shift = 8'd1;
        TAP_SHIFT_IR: begin
          c[d].ir_shift = c[d].ir_shift >> 1;
          c[d].ir_shift[irl-1] = din;
        end
        TAP_UPDATE_IR:        c[d].ir = c[d].ir_shift;
        TAP_CAPTURE_DR: begin
          if (c[d].ir == 8'd2)                   c[d].dr_shift = 64'(xdev_idcode(d));
          else if (c[d].ir == xdev_user_code(d))
            c[d].dr_shift = xdev_user_capture(c[d].user_r, xdev_user_xor(d), xdev_user_len(d));
          else                                   c[d].dr_shift = '0;
        end
        TAP_SHIFT_DR: begin
          c[d].dr_shift = c[d].dr_shift >> 1;
          c[d].dr_shift[drl-1] = din;
        end
        TAP_UPDATE_DR: begin
          if (c[d].ir == xdev_user_code(d))
            c[d].user_r = c[d].dr_shift & xdev_mask(xdev_user_len(d));
        end
        default: ;
      endcase
      c[d].state = tap_next(c[d].state, tms);
    end
    return outs[XDEV_NUM-1];
  endfunction

  // ===========================================================================
  // Test processor, instruction level
  // ===========================================================================
  localparam int unsigned ISS_CHAIN_MAX = 512;
  localparam int unsigned ISS_SHIFT_MAX = 1024;

  typedef struct {
    // Architectural state
    logic [DATA_W-1:0]   r [NUM_GPR];
    logic [15:0]         flags;
    logic [3:0]          fsel;
    int unsigned         pc;
    int unsigned         loop_start [LOOP_DEPTH];
    longint unsigned     loop_count [LOOP_DEPTH];
    int unsigned         loop_sp;
    int unsigned         call_stack [CALL_DEPTH];
    int unsigned         call_sp;
    proc_status_e        status;
    proc_error_e         error;
    int unsigned         err_pc;
    logic [15:0]         halt_code;
    logic [NUM_SYNC-1:0] sync_out;
    logic [SYNC_TAG_W-1:0] sync_tag;
    logic [8:0]          xdiv;
    logic [8:0]          xsample;
    logic [DATA_W-1:0]   cap [CAPBUF_DEPTH];
    int unsigned         cap_wptr;
    // Environment
    xchain_t             xchain;
    logic [ISS_CHAIN_MAX-1:0] chain [NUM_CHAIN_PORTS];
    int unsigned         chain_len [NUM_CHAIN_PORTS];
    bit                  sync_timeout [$];
    glb_model_t          glb;
    // Observation
    longint unsigned     steps;
    bit                  unsupported;
    int unsigned         ext_tcks;
    logic [ISS_SHIFT_MAX-1:0] last_unload;
  } iss_t;

  function automatic void iss_reset(inout iss_t s);

    /* verilator no_inline_task */
    for (int i = 0; i < NUM_GPR; i++) s.r[i] = '0;
    s.flags     = '0;
    s.fsel      = '0;
    s.pc        = 0;
    s.loop_sp   = 0;
    s.call_sp   = 0;
    s.status    = PROC_IDLE;
    s.error     = PERR_NONE;
    s.err_pc    = 0;
    s.halt_code = '0;
    s.sync_out  = '0;
    s.sync_tag  = '0;
    s.xdiv      = 9'd8;
    s.xsample   = 9'd7;
    s.cap_wptr  = 0;
    s.steps     = 0;
    s.unsupported = 1'b0;
    s.ext_tcks  = 0;
  endfunction

  // Effective divider and sample cycle of XCFG
  function automatic void xcfg_effective(input logic [31:0] v, output logic [8:0] d,
                                         output logic [8:0] smp);
    /* verilator no_inline_task */
    int unsigned dd = v[8:0] & 9'h1FE;
    int unsigned ss = v[24:16];
    if (dd < XTCK_DIV_MIN) dd = XTCK_DIV_MIN;
    if (dd > XTCK_DIV_MAX) dd = XTCK_DIV_MAX;
    d   = 9'(dd);
    smp = (ss == 0 || ss >= dd) ? 9'(dd - 1) : 9'(ss);
  endfunction

  function automatic logic [31:0] xcfg_read(input logic [8:0] d, input logic [8:0] smp);

    /* verilator no_inline_task */
    return {7'b0, smp, 7'b0, d};
  endfunction

  function automatic void iss_stop_error(inout iss_t s, input proc_error_e e,
                                         input int unsigned at);

    /* verilator no_inline_task */
    s.status = PROC_ERROR;
    s.error  = e;
    s.err_pc = at;
  endfunction

  function automatic void iss_start(inout iss_t s, input int unsigned start_pc);

    /* verilator no_inline_task */
    s.status    = PROC_RUNNING;
    s.error     = PERR_NONE;
    s.halt_code = '0;
    s.pc        = start_pc;
    s.loop_sp   = 0;
    s.call_sp   = 0;
  endfunction

  // Register bus as seen by the processor: the global block only
  function automatic logic iss_bus(inout iss_t s, input logic write, input logic [15:0] addr,
                                   input logic [31:0] wdata, output logic [31:0] rdata);
    /* verilator no_inline_task */
    logic error;
    rdata = '0;
    if (addr[15:8] > 8'd9 || addr[1:0] != 2'b00) return 1'b1;
    if (glb_locked(s.glb) && !lock_allows(addr)) return 1'b1;
    if (addr[15:8] != BLOCK_GLOBAL) begin
      s.unsupported = 1'b1;
      return 1'b1;
    end
    glb_access(s.glb, write, addr[7:0], wdata, error, rdata);
    if (write || error) rdata = '0;
    return error;
  endfunction

  // Bits of one SHIFT: unload bits, compare and capture
  function automatic void iss_shift(inout iss_t s, ref logic [DATA_W-1:0] prog [PROG_DEPTH],
                                    input int unsigned at, input int unsigned n,
                                    input shift_target_e target, input logic compare,
                                    input logic capture, input logic exit_last);
    /* verilator no_inline_task */
    int unsigned chunks = (n + 31) / 32;
    int unsigned words  = compare ? 3 * chunks : chunks;
    logic [31:0] stim;
    logic [31:0] expect_w;
    logic [31:0] mask;
    logic [31:0] unload;
    logic        bit_out;
    int unsigned k;
    int unsigned p;
    if (at + 1 + words > PROG_DEPTH) begin
      iss_stop_error(s, PERR_PC_OVERFLOW, at);
      return;
    end
    s.last_unload = '0;
    for (int unsigned j = 0; j < chunks; j++) begin
      stim     = prog[at + 1 + (compare ? 3 * j : j)];
      expect_w = compare ? prog[at + 2 + 3 * j] : '0;
      mask     = compare ? prog[at + 3 + 3 * j] : '0;
      unload   = '0;
      for (int unsigned i = 0; i < 32; i++) begin
        k = 32 * j + i;
        if (k >= n) break;
        if (target == TARGET_EXT) begin
          bit_out = xchain_period(s.xchain, exit_last && (k == n - 1), stim[i]);
          s.ext_tcks++;
        end else begin
          p = int'(target) - int'(TARGET_CHAIN0);
          bit_out = s.chain[p][0];
          s.chain[p] = s.chain[p] >> 1;
          s.chain[p][s.chain_len[p]-1] = stim[i];
        end
        unload[i] = bit_out;
        if (k < ISS_SHIFT_MAX) s.last_unload[k] = bit_out;
        if (compare && mask[i] && (bit_out !== expect_w[i])) s.flags[s.fsel] = 1'b1;
      end
      if (capture) begin
        s.cap[s.cap_wptr] = unload;
        s.cap_wptr = (s.cap_wptr + 1) % CAPBUF_DEPTH;
      end
    end
    s.pc = at + 1 + words;
  endfunction

  // Runs until the processor stops or max_steps instructions have run
  function automatic void iss_run(inout iss_t s, ref logic [DATA_W-1:0] prog [PROG_DEPTH],
                                  input longint unsigned max_steps);
    /* verilator no_inline_task */
    logic [31:0]   w;
    opcode_e       op;
    int unsigned   ra;
    int unsigned   rb;
    int unsigned   rc;
    logic [15:0]   imm;
    logic [19:0]   imm20;
    int unsigned   at;
    logic [31:0]   rdata;
    logic [31:0]   bits;
    int unsigned   target_raw;
    longint unsigned n;
    while (s.status == PROC_RUNNING && s.steps < max_steps) begin
      s.steps++;
      at = s.pc;
      if (at >= PROG_DEPTH) begin
        iss_stop_error(s, PERR_PC_OVERFLOW, PROG_DEPTH);
        break;
      end
      w     = prog[at];
      ra    = w[INSN_RA_LSB +: GPR_IDX_W];
      rb    = w[INSN_RB_LSB +: GPR_IDX_W];
      rc    = w[INSN_RC_LSB +: GPR_IDX_W];
      imm   = w[15:0];
      imm20 = w[19:0];
      if (w[31:26] > 6'h21) begin
        iss_stop_error(s, PERR_ILLEGAL, at);
        break;
      end
      op = opcode_e'(w[31:26]);
      s.pc = at + 1;
      case (op)
        OP_NOP: ;
        OP_HALT: begin
          s.status    = PROC_HALTED;
          s.halt_code = imm;
          s.pc        = at;
        end
        OP_JMP: s.pc = imm[12:0];
        OP_CALL: begin
          if (s.call_sp == CALL_DEPTH) iss_stop_error(s, PERR_STACK_OVER, at);
          else begin
            s.call_stack[s.call_sp] = at + 1;
            s.call_sp++;
            s.pc = imm[12:0];
          end
        end
        OP_RET: begin
          if (s.call_sp == 0) iss_stop_error(s, PERR_STACK_UNDER, at);
          else begin
            s.call_sp--;
            s.pc = s.call_stack[s.call_sp];
          end
        end
        OP_JFS: if (s.flags[imm20[19:16]])  s.pc = imm[12:0];
        OP_JFC: if (!s.flags[imm20[19:16]]) s.pc = imm[12:0];
        OP_LOOPI, OP_LOOPR: begin
          n = (op == OP_LOOPI) ? longint'(imm20) : longint'(s.r[ra]);
          if (s.loop_sp == LOOP_DEPTH) iss_stop_error(s, PERR_LOOP_OVER, at);
          else begin
            s.loop_start[s.loop_sp] = at + 1;
            s.loop_count[s.loop_sp] = (n == 0) ? 1 : n;
            s.loop_sp++;
          end
        end
        OP_ENDL: begin
          if (s.loop_sp == 0) iss_stop_error(s, PERR_LOOP_UNDER, at);
          else begin
            s.loop_count[s.loop_sp-1]--;
            if (s.loop_count[s.loop_sp-1] > 0) s.pc = s.loop_start[s.loop_sp-1];
            else s.loop_sp--;
          end
        end
        OP_FSEL: s.fsel  = imm[3:0];
        OP_FSET: s.flags = s.flags | imm;
        OP_FCLR: s.flags = s.flags & ~imm;
        OP_LDI:  s.r[ra] = {16'h0, imm};
        OP_LUI:  s.r[ra][31:16] = imm;
        OP_ADDI: s.r[ra] = s.r[ra] + {{16{imm[15]}}, imm};
        OP_MOV:  s.r[ra] = s.r[rb];
        OP_JRZ:  if (s.r[ra] == 0) s.pc = imm[12:0];
        OP_JRNZ: if (s.r[ra] != 0) s.pc = imm[12:0];
        OP_RWR: begin
          if (iss_bus(s, 1'b1, imm, s.r[rb], rdata)) iss_stop_error(s, PERR_REGBUS, at);
        end
        OP_RRD: begin
          if (iss_bus(s, 1'b0, imm, '0, rdata)) iss_stop_error(s, PERR_REGBUS, at);
          else s.r[ra] = rdata;
        end
        // The polled register is taken as static: one answer decides
        OP_RWAIT: begin
          if (iss_bus(s, 1'b0, imm, '0, rdata)) iss_stop_error(s, PERR_REGBUS, at);
          else if ((rdata & s.r[rb]) != s.r[ra]) s.flags[s.fsel] = 1'b1;
        end
        // Only the empty endpoint mask is modelled: one tag, no packet wait
        OP_NSYNC: begin
          if (s.r[ra] != 0) s.unsupported = 1'b1;
          else s.sync_tag = s.sync_tag + 1'b1;
        end
        OP_SYNCO: begin
          for (int i = 0; i < NUM_SYNC; i++) if (imm[4+i]) s.sync_out[i] = imm[i];
        end
        OP_SYNCW: begin
          if (s.sync_timeout.size() == 0) s.unsupported = 1'b1;
          else if (s.sync_timeout.pop_front()) s.flags[s.fsel] = 1'b1;
        end
        OP_WAITI, OP_WAITR: ;
        OP_XCFG: xcfg_effective(s.r[ra], s.xdiv, s.xsample);
        OP_RUNCLK: begin
          target_raw = imm[6:4];
          if (target_raw > TARGET_CHAIN3) iss_stop_error(s, PERR_ILLEGAL, at);
          else if (target_raw == TARGET_EXT) begin
            for (longint unsigned i = 0; i < longint'(s.r[ra]); i++) begin
              void'(xchain_period(s.xchain, 1'b0, 1'b0));
              s.ext_tcks++;
            end
          end else begin
            for (longint unsigned i = 0; i < longint'(s.r[ra]); i++) begin
              for (int unsigned k = 0; k < s.chain_len[target_raw-1]; k++)
                s.chain[target_raw-1][k] = chain_capture_bit(target_raw - 1, k,
                                                             s.chain[target_raw-1][k]);
            end
          end
        end
        OP_XTRST: xchain_trst(s.xchain);
        OP_XTMS: begin
          if (at + 2 > PROG_DEPTH) iss_stop_error(s, PERR_PC_OVERFLOW, at);
          else begin
            bits = prog[at + 1];
            for (int unsigned i = 0; i <= imm[4:0]; i++) begin
              void'(xchain_period(s.xchain, bits[i], 1'b0));
              s.ext_tcks++;
            end
            s.pc = at + 2;
          end
        end
        OP_SHIFT: begin
          target_raw = imm[6:4];
          if (target_raw > TARGET_CHAIN3) iss_stop_error(s, PERR_ILLEGAL, at);
          else if (s.r[ra] != 0) iss_shift(s, prog, at, s.r[ra], shift_target_e'(target_raw),
                                           imm[SHIFT_COMPARE_BIT], imm[SHIFT_CAPTURE_BIT],
                                           imm[SHIFT_EXIT_BIT]);
        end
        default: s.unsupported = 1'b1;
      endcase
    end
  endfunction

  // ===========================================================================
  // kd_top TAP, one rising TCK edge at a time
  // ===========================================================================
  typedef struct packed {
    tap_state_e       state;
    logic [IR_W-1:0]  ir_shift;
    logic [IR_W-1:0]  ir;
    logic [31:0]      dr;
    logic             bsr_mode;
    logic             bsr_highz;
    logic             bsr_capture;
    logic             bsr_shift;
    logic             bsr_update;
  } ktap_t;

  function automatic void ktap_reset(inout ktap_t t);

    /* verilator no_inline_task */
    t = '0;
    t.state = TAP_TEST_LOGIC_RESET;
    t.ir    = IR_IDCODE;
  endfunction

  // Data register modelled bit for bit; boundary, REGACC and BIST_STATUS are not
  function automatic logic ktap_dr_modelled(input ktap_t t, input logic locked);
    /* verilator no_inline_task */
    return tap_effective_ir(t.ir, locked) inside {IR_BYPASS, IR_IDCODE, IR_CLAMP, IR_HIGHZ};
  endfunction

  function automatic void ktap_rise(inout ktap_t t, input logic tms, input logic tdi,
                                    input logic locked, input logic [1:0] inst);

    /* verilator no_inline_task */
    tap_state_e      nxt = tap_next(t.state, tms);
    logic [IR_W-1:0] eff = tap_effective_ir(t.ir, locked);
    int unsigned     len = tap_dr_len(eff, 32);
    case (t.state)
      TAP_CAPTURE_IR: t.ir_shift = IR_CAPTURE_VALUE;
      TAP_SHIFT_IR:   t.ir_shift = {tdi, t.ir_shift[IR_W-1:1]};
      TAP_CAPTURE_DR: t.dr = (eff == IR_IDCODE) ? idcode(inst) : '0;
      TAP_SHIFT_DR: begin
        t.dr = t.dr >> 1;
        t.dr[len-1] = tdi;
      end
      default: ;
    endcase
    t.bsr_capture = (nxt == TAP_CAPTURE_DR) && tap_bsr_selected(eff);
    t.bsr_shift   = (nxt == TAP_SHIFT_DR)   && tap_bsr_selected(eff);
    t.bsr_update  = (nxt == TAP_UPDATE_DR)  && tap_bsr_selected(eff);
    t.state = nxt;
  endfunction

  // Falling edge: the instruction, boundary mode and high-Z load in
  // Update-IR and return to IDCODE and functional in Test-Logic-Reset
  function automatic void ktap_fall(inout ktap_t t, input logic locked);
    /* verilator no_inline_task */
    logic [IR_W-1:0] eff;
    if (t.state == TAP_UPDATE_IR) begin
      t.ir        = t.ir_shift;
      eff         = tap_effective_ir(t.ir, locked);
      t.bsr_mode  = tap_bsr_mode(eff);
      t.bsr_highz = tap_bsr_highz(eff);
    end else if (t.state == TAP_TEST_LOGIC_RESET) begin
      t.ir        = IR_IDCODE;
      t.bsr_mode  = 1'b0;
      t.bsr_highz = 1'b0;
    end
  endfunction

  // Values the falling edge after the last rising edge puts on the pins
  function automatic logic ktap_tdo(input ktap_t t);
    /* verilator no_inline_task */
    if (t.state == TAP_SHIFT_IR) return t.ir_shift[0];
    if (t.state == TAP_SHIFT_DR) return t.dr[0];
    return 1'b0;
  endfunction

  function automatic logic ktap_tdo_en(input ktap_t t);

    /* verilator no_inline_task */
    return t.state inside {TAP_SHIFT_IR, TAP_SHIFT_DR};
  endfunction

  // ===========================================================================
  // BIST pass summary (BIST_PASS register and BIST_STATUS data register)
  // ===========================================================================
  function automatic bist_status_t bist_expect(input logic [NUM_MBIST-1:0] mbist_done,
                                               input logic [NUM_MBIST-1:0] mbist_fail,
                                               input logic ict_done, input logic ict_fail,
                                               input logic fuse_boot_done,
                                               input logic fuse_boot_error);
    /* verilator no_inline_task */
    bist_status_t b;
    b.reserved       = '0;
    b.mbist_done     = mbist_done;
    b.mbist_pass     = mbist_done & ~mbist_fail & {NUM_MBIST{~fuse_boot_error}};
    b.ict_done       = ict_done;
    b.ict_pass       = ict_done & ~ict_fail;
    b.fuse_boot_done = fuse_boot_done;
    b.fuse_boot_ok   = fuse_boot_done & ~fuse_boot_error;
    return b;
  endfunction

endpackage
