// =============================================================================
// kd_mbist_tb.sv : March controller with five collars, self-checking
// =============================================================================

module kd_mbist_tb;

  import kd_pkg::*;
  import kd_mbist_pkg::*;
  import kd_mbist_tb_pkg::*;

  // The deep build adds collar 5, the largest geometry, and collar 6, whose
  // depth is not a power of two. The other tests run on five collars, so their
  // seeds keep their cases. The layout build, for the collar netlists, has the
  // seven collars and every test, and collar 1 takes the read latency of the
  // 4,096x72 layout.
`ifdef KD_MBIST_LAYOUT
  `define KD_MBIST_DEEP
`endif
`ifdef KD_MBIST_DEEP
  localparam int NCOL = 7;
`else
  localparam int NCOL = 5;
`endif
  localparam logic [15:0] BASE = {BLOCK_MBIST0, 8'h00};

  // Geometry of the collars on the bus
  localparam int C_DEPTH [7] = '{64,    4096,  1024,  512,   16384, 16384, 3000};
  localparam int C_WIDTH [7] = '{8,     72,    144,   16,    32,    144,   40};
`ifdef KD_MBIST_LAYOUT
  localparam int C_LAT   [7] = '{1,     2,     2,     2,     1,     3,     2};
`else
  localparam int C_LAT   [7] = '{1,     3,     2,     2,     1,     3,     2};
`endif
  localparam int C_SROWS [7] = '{2,     4,     4,     0,     1,     4,     2};
  localparam int C_SCOLS [7] = '{1,     2,     2,     0,     1,     2,     1};
  localparam int C_SEED  [7] = '{11,    12,    13,    14,    15,    16,    17};

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic        rst_ctrl_n;
  logic        rst_col_n;
  logic        lock;
  longint      cycle;
  longint      watchdog_limit;
  int          errors;
  string       test_name;
  int          seed;

  // The clock starts after the first reset edge, so the asynchronous reset
  // synchronizers are reset whatever their random initial value
  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                       reg_valid;
  reg_req_t                                   reg_req;
  logic                                       rsp_valid;
  reg_rsp_t                                   rsp;
  mop_t                                       mop;
  logic [COLLARS_PER_MBIST-1:0]               mfail;
  logic [COLLARS_PER_MBIST-1:0]               mrb_valid;
  logic [COLLARS_PER_MBIST-1:0][RB_W-1:0]     mrb_data;
  logic                                       ext_valid;
  logic                                       ext_ready;
  mop_t                                       ext_mop;
  logic                                       ext_rb_valid;
  logic [DATA_W-1:0]                          ext_rb_data;
  logic                                       done;
  logic                                       fail;
  logic                                       irq_done;
  logic                                       irq_fail;

  logic [NCOL-1:0]                            func_en;
  logic [NCOL-1:0]                            func_we;
  logic [MEM_ADDR_W-1:0]                      func_addr;
  logic [MEM_WIDTH_MAX-1:0]                   func_wdata;
  logic [NCOL-1:0][MEM_WIDTH_MAX-1:0]         func_rdata;
  int unsigned                                lock_viol [NCOL];
  int unsigned                                req_errors [NCOL];
  logic [NCOL-1:0]                            gate_slots;

  // Scheduler port and fuse hold
  logic                                       sched_valid;
  logic                                       sched_ready;
  logic [COLLARS_PER_MBIST-1:0]               sched_mask;
  logic                                       sched_abort;
  logic                                       sched_end;
  eng_end_e                                   sched_result;
  logic                                       sched_own;
  logic                                       hold;

  kd_mbist_ctrl u_ctrl (
    .i_clk           (clk),
    .i_rst_n         (rst_n && rst_ctrl_n),
    .i_lock          (lock),
    .i_reg_valid     (reg_valid),
    .i_reg_req       (reg_req),
    .o_reg_rsp_valid (rsp_valid),
    .o_reg_rsp       (rsp),
    .o_mop           (mop),
    .i_mfail         (mfail),
    .i_mrb_valid     (mrb_valid),
    .i_mrb_data      (mrb_data),
    .i_ext_mop_valid (ext_valid),
    .o_ext_mop_ready (ext_ready),
    .i_ext_mop       (ext_mop),
    .o_ext_rb_valid  (ext_rb_valid),
    .o_ext_rb_data   (ext_rb_data),
    .i_hold          (hold),
    .o_done          (done),
    .o_fail          (fail),
    .o_irq_done      (irq_done),
    .o_irq_fail      (irq_fail),
    .i_sched_start_valid (sched_valid),
    .o_sched_start_ready (sched_ready),
    .i_sched_mem_sel     (sched_mask),
    .i_sched_abort       (sched_abort),
    .o_sched_end         (sched_end),
    .o_sched_end_result  (sched_result),
    .i_sched_own         (sched_own)
  );

  assign mfail[COLLARS_PER_MBIST-1:NCOL]     = '0;
  assign mrb_valid[COLLARS_PER_MBIST-1:NCOL] = '0;
  for (genvar g = NCOL; g < COLLARS_PER_MBIST; g++) begin : g_empty
    assign mrb_data[g] = '0;
  end

  for (genvar g = 0; g < NCOL; g++) begin : g_slot
    kd_collar_slot #(
      .DEPTH      (C_DEPTH[g]),
      .WIDTH      (C_WIDTH[g]),
      .RD_LAT     (C_LAT[g]),
      .SPARE_ROWS (C_SROWS[g]),
      .SPARE_COLS (C_SCOLS[g]),
      .SEED       (C_SEED[g])
    ) u_slot (
      .i_clk             (clk),
      .i_rst_n           (rst_n && rst_col_n),
      .i_lock            (lock),
      .i_collar_id       (COLLAR_ID_W'(g)),
      .i_mop             (mop),
      .o_fail            (mfail[g]),
      .o_rb_valid        (mrb_valid[g]),
      .o_rb_data         (mrb_data[g]),
      .i_func_en         (func_en[g]),
      .i_func_we         (func_we[g]),
      .i_func_addr       (func_addr),
      .i_func_wdata      (func_wdata),
      .o_func_rdata      (func_rdata[g]),
      .o_lock_violations (lock_viol[g])
    );
    assign req_errors[g] = u_slot.o_req_errors;
    assign gate_slots[g] = u_slot.is_gate;
  end

  // Handles of the SRAM models, for fault insertion
  function automatic fault_mem sram(int k);
    case (k)
      0:       return g_slot[0].u_slot.u_sram.mem;
      1:       return g_slot[1].u_slot.u_sram.mem;
      2:       return g_slot[2].u_slot.u_sram.mem;
      3:       return g_slot[3].u_slot.u_sram.mem;
`ifdef KD_MBIST_DEEP
      5:       return g_slot[5].u_slot.u_sram.mem;
      6:       return g_slot[6].u_slot.u_sram.mem;
`endif
      default: return g_slot[4].u_slot.u_sram.mem;
    endcase
  endfunction

  // ===========================================================================
  // Event monitors
  // ===========================================================================
  int   irq_done_count;
  int   irq_fail_count;
  logic fail_q;

  always @(posedge clk) begin
    fail_q <= fail;
    if (rst_n && rst_ctrl_n && irq_done) irq_done_count++;
    if (rst_n && rst_ctrl_n && irq_fail) irq_fail_count++;
    if (rst_n && rst_ctrl_n && irq_fail && !irq_done) begin
      $error("fail event without done event");
      errors++;
    end
    if (rst_n && done && !$past(done) && (fail != fail_q)) begin
      $error("o_fail changed in the cycle o_done rose");
      errors++;
    end
  end

  // Scheduler port monitor. Per-cycle history is kept while hist_on is set,
  // keyed by the cycle count that the posedge samples.
  bit       hist_on;
  bit       ready_hist [longint];
  bit       ext_ready_hist [longint];
  mop_t     mop_hist [longint];
  longint   take_cycles [$];
  longint   end_cycles [$];
  eng_end_e end_results [$];
  longint   done_rises [$];
  longint   ext_accepts [$];
  longint   ext_answers [$];
  logic     done_prev;
  logic     take_prev;
  logic     live_m = 1'b1;

  always @(posedge clk) begin
    bit live;
    live = rst_n && rst_ctrl_n;
    if (hist_on) begin
      ready_hist[cycle]     = sched_ready;
      ext_ready_hist[cycle] = ext_ready;
      mop_hist[cycle]       = mop;
    end
    if (live && sched_valid && sched_ready) take_cycles.push_back(cycle);
    if (live && done && !done_prev) done_rises.push_back(cycle);
    if (live && sched_end) begin
      end_cycles.push_back(cycle);
      end_results.push_back(sched_result);
      if (!done || done_prev || !irq_done) begin
        $display("ERROR [%0d] end report outside the cycle in which done rises", cycle);
        errors++;
      end
    end
    // The ready register is reset synchronously, so it is checked from the
    // second cycle of a reset on
    if (sched_ready && (lock || hold || (!live && !live_m))) begin
      $display("ERROR [%0d] start ready high while locked, held or in reset", cycle);
      errors++;
    end
    if (live && take_prev && sched_ready) begin
      $display("ERROR [%0d] start ready high in the cycle after a take", cycle);
      errors++;
    end
    if (live && ext_valid && ext_ready) ext_accepts.push_back(cycle);
    if (live && ext_rb_valid) ext_answers.push_back(cycle);
    take_prev <= live && sched_valid && sched_ready;
    done_prev <= live && done;
    live_m    <= live;
  end

  // SRAM accesses of one collar since time zero
  function automatic longint sram_ops(int k);
    case (k)
      0:       return g_slot[0].u_slot.u_sram.writes + g_slot[0].u_slot.u_sram.reads;
      1:       return g_slot[1].u_slot.u_sram.writes + g_slot[1].u_slot.u_sram.reads;
      2:       return g_slot[2].u_slot.u_sram.writes + g_slot[2].u_slot.u_sram.reads;
      3:       return g_slot[3].u_slot.u_sram.writes + g_slot[3].u_slot.u_sram.reads;
`ifdef KD_MBIST_DEEP
      5:       return g_slot[5].u_slot.u_sram.writes + g_slot[5].u_slot.u_sram.reads;
      6:       return g_slot[6].u_slot.u_sram.writes + g_slot[6].u_slot.u_sram.reads;
`endif
      default: return g_slot[4].u_slot.u_sram.writes + g_slot[4].u_slot.u_sram.reads;
    endcase
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================
  longint last_req_cycle;
  longint last_rsp_cycle;

  task automatic fail_check(string what);
    errors++;
    $display("ERROR [%0d] %s", cycle, what);
  endtask

  task automatic expect_eq(string what, longint got, longint exp);
    if (got !== exp) fail_check($sformatf("%s: got 0x%0h expected 0x%0h", what, got, exp));
  endtask

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Register bus master: one transaction at a time
  task automatic reg_xfer(bit write, logic [7:0] off, logic [31:0] wdata, output logic [31:0] rdata,
                          output bit err, input reg_master_e master = MASTER_APB);
    int t;
    @(negedge clk);
    reg_valid      = 1'b1;
    reg_req.master = master;
    reg_req.write  = write;
    reg_req.addr   = BASE | 16'(off);
    reg_req.wdata  = wdata;
    reg_req.wstrb  = '1;
    last_req_cycle = cycle;
    @(negedge clk);
    reg_valid = 1'b0;
    t = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      t++;
      if (t > 100) begin
        $display("FAIL %s: register answer missing at 0x%0h", test_name, off);
        $fatal(1, "register timeout");
      end
    end
    last_rsp_cycle = cycle;
    rdata = rsp.rdata;
    err   = rsp.error;
  endtask

  task automatic wr(logic [7:0] off, logic [31:0] data, reg_master_e master = MASTER_APB);
    logic [31:0] r;
    bit e;
    reg_xfer(1'b1, off, data, r, e, master);
    if (e) fail_check($sformatf("write 0x%0h answered error", off));
  endtask

  task automatic wr_err(logic [7:0] off, logic [31:0] data);
    logic [31:0] r;
    bit e;
    reg_xfer(1'b1, off, data, r, e);
    if (!e) fail_check($sformatf("write 0x%0h = 0x%0h did not answer error", off, data));
  endtask

  task automatic rd(logic [7:0] off, output logic [31:0] data,
                    input reg_master_e master = MASTER_APB);
    bit e;
    reg_xfer(1'b0, off, '0, data, e, master);
    if (e) fail_check($sformatf("read 0x%0h answered error", off));
  endtask

  task automatic rd_err(logic [7:0] off);
    logic [31:0] r;
    bit e;
    reg_xfer(1'b0, off, '0, r, e);
    if (!e) fail_check($sformatf("read 0x%0h did not answer error", off));
  endtask

  // Injection port
  task automatic ext_send(mop_t m);
    int t;
    @(negedge clk);
    ext_valid = 1'b1;
    ext_mop   = m;
    t = 0;
    @(posedge clk);
    while (!ext_ready) begin
      @(posedge clk);
      t++;
      if (t > 1000) $fatal(1, "injection port never ready");
    end
    @(negedge clk);
    ext_valid = 1'b0;
  endtask

  task automatic ext_readback(int collar, rb_index_e idx, output logic [31:0] word);
    mop_t m;
    int t;
    m        = '0;
    m.cmd    = MCMD_READBACK;
    m.collar = COLLAR_ID_W'(collar);
    m.arg    = 16'(idx);
    ext_send(m);
    t = 0;
    while (!ext_rb_valid) begin
      @(posedge clk);
      t++;
      if (t > 40) $fatal(1, "injected read-back never answered");
    end
    word = ext_rb_data;
  endtask

  task automatic set_spare(int collar, bit is_col, int index, spare_state_e st, spare_origin_e org,
                           int target);
    mop_t m;
    set_spare_arg_t a;
    a        = '0;
    a.is_col = is_col;
    a.index  = 3'(index);
    a.state  = st;
    a.origin = org;
    m        = '0;
    m.cmd    = MCMD_SET_SPARE;
    m.collar = COLLAR_ID_W'(collar);
    m.addr   = MEM_ADDR_W'(target);
    m.arg    = 16'(a);
    ext_send(m);
  endtask

  task automatic readback(int collar, rb_index_e idx, output logic [31:0] word,
                          input reg_master_e master = MASTER_APB);
    logic [31:0] sel;
    wr(MB_RB_SEL, (32'(collar) << RBSEL_COLLAR_LSB) | 32'(idx), master);
    rd(MB_RB_SEL, sel, master);
    if (sel[RBSEL_TIMEOUT_BIT]) fail_check($sformatf("read-back of collar %0d timed out", collar));
    rd(MB_RB_DATA, word, master);
  endtask

  // Algorithms
  function automatic void alg_march_c(ref elem_t el[$]);
    el = {};
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_W0));
    el.push_back(mk_elem(ORDER_UP, 2, MOP_R0, MOP_W1));
    el.push_back(mk_elem(ORDER_UP, 2, MOP_R1, MOP_W0));
    el.push_back(mk_elem(ORDER_DOWN, 2, MOP_R0, MOP_W1));
    el.push_back(mk_elem(ORDER_DOWN, 2, MOP_R1, MOP_W0));
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_R0));
  endfunction

  function automatic void alg_march_a(ref elem_t el[$]);
    el = {};
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_W0));
    el.push_back(mk_elem(ORDER_UP, 4, MOP_R0, MOP_W1, MOP_W0, MOP_W1));
    el.push_back(mk_elem(ORDER_UP, 3, MOP_R1, MOP_W0, MOP_W1));
    el.push_back(mk_elem(ORDER_DOWN, 4, MOP_R1, MOP_W0, MOP_W1, MOP_W0));
    el.push_back(mk_elem(ORDER_DOWN, 3, MOP_R0, MOP_W1, MOP_W0));
  endfunction

  function automatic void alg_march_y(ref elem_t el[$]);
    el = {};
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_W0));
    el.push_back(mk_elem(ORDER_UP, 3, MOP_R0, MOP_W1, MOP_R1));
    el.push_back(mk_elem(ORDER_DOWN, 3, MOP_R1, MOP_W0, MOP_R0));
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_R0));
  endfunction

  task automatic load_alg(elem_t el[$]);
    foreach (el[e]) wr(MB_UCODE0 + 8'(4 * e), ucode_word(el[e]));
    wr(MB_NELEM, 32'(el.size()));
  endtask

  // Start a run and wait for done; returns start-write-to-done cycles
  task automatic run(mbist_mode_e mode, int depth, background_e bg, int passes,
                     output longint cycles);
    longint t0;
    wr(MB_MODE, 32'(mode));
    wr(MB_DEPTH, 32'(depth));
    wr(MB_BG, 32'(bg));
    wr(MB_PASSES, 32'(passes));
    @(negedge clk);
    t0 = cycle;
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    while (!done) @(posedge clk);
    cycles = cycle - t0;
  endtask

  // Reference state
  fault_mem ref_mem [$];
  repair_t  ref_rep [$];

  task automatic ref_reset();
    ref_mem = {};
    ref_rep = {};
    for (int k = 0; k < NCOL; k++) begin
      fault_mem m;
      m = new(C_DEPTH[k], C_WIDTH[k], C_SEED[k]);
      ref_mem.push_back(m);
      ref_rep.push_back(no_repair());
    end
  endtask

  // The same fault goes into the SRAM model and the reference
  task automatic add_fault(int k, fault_t f);
    fault_mem s;
    s = sram(k);
    s.add(f);
    ref_mem[k].add(f);
  endtask

  function automatic fault_t cell_fault(fault_kind_e kind, cell_t c);
    fault_t f;
    f        = '0;
    f.kind   = kind;
    f.site   = c;
    f.victim = c;
    f.row    = -1;
    f.other  = -1;
    return f;
  endfunction

  function automatic fault_t coupling(fault_kind_e kind, cell_t agg, cell_t vic, bit rise, bit val);
    fault_t f;
    f        = cell_fault(kind, agg);
    f.victim = vic;
    f.rise   = rise;
    f.val    = val;
    return f;
  endfunction

  function automatic fault_t addr_fault(fault_kind_e kind, int row, int other);
    fault_t f;
    f       = cell_fault(kind, mk_cell(CELL_MAIN, -1, -1));
    f.row   = row;
    f.other = other;
    return f;
  endfunction

  // Compare the log, FAIL_MASK and first fails against the reference
  task automatic check_log(log_t exp[$], int first_addr[$], input bit [31:0] sel = '1);
    logic [31:0] tag;
    logic [31:0] mask;
    logic [31:0] ovf;
    logic [31:0] sticky;
    logic [31:0] exp_sticky;
    int n;
    exp_sticky = '0;
    foreach (exp[i]) exp_sticky |= exp[i].mask;
    rd(MB_FAIL_MASK, sticky);
    expect_eq("FAIL_MASK", sticky, exp_sticky);
    n = (exp.size() > MLOG_DEPTH) ? MLOG_DEPTH : exp.size();
    for (int i = 0; i < n; i++) begin
      rd(MB_LOG_TAG, tag);
      rd(MB_LOG_MASK, mask);
      if (!tag[LOG_VALID_BIT]) begin
        fail_check($sformatf("log entry %0d missing", i));
        break;
      end
      expect_eq($sformatf("log %0d address", i), tag[LOG_ADDR_LSB+:MEM_ADDR_W], exp[i].addr);
      expect_eq($sformatf("log %0d operation", i), tag[LOG_OP_LSB+:OP_IDX_W], exp[i].op);
      expect_eq($sformatf("log %0d element", i), tag[LOG_ELEM_LSB+:ELEM_IDX_W], exp[i].elem);
      expect_eq($sformatf("log %0d pass", i), tag[LOG_PASS_LSB+:PASS_W], exp[i].pass);
      expect_eq($sformatf("log %0d mask", i), mask, exp[i].mask);
      wr(MB_LOG_POP, 32'd1);
    end
    rd(MB_LOG_TAG, tag);
    if (tag[LOG_VALID_BIT]) fail_check("log holds more entries than the reference");
    rd(MB_LOG_OVF, ovf);
    expect_eq("LOG_OVF", ovf, (exp.size() > MLOG_DEPTH) ? exp.size() - MLOG_DEPTH : 0);
    // An empty first-fail list leaves the first fails unchecked
    for (int k = 0; k < first_addr.size(); k++) begin
      logic [31:0] w;
      if (!sel[k]) continue;
      readback(k, RB_FIRST_ADDR, w);
      expect_eq($sformatf("collar %0d first-fail valid", k), w[FIRST_VALID_BIT], first_addr[k] >= 0);
      if (first_addr[k] >= 0) begin
        int lo;
        int hi;
        expect_eq($sformatf("collar %0d first-fail address", k), w[MEM_ADDR_W-1:0], first_addr[k]);
        lo = -1;
        hi = -1;
        for (int b = 0; b < C_WIDTH[k]; b++) begin
          if (ref_first_bits[k][b]) begin
            if (lo < 0) lo = b;
            hi = b;
          end
        end
        readback(k, RB_FIRST_BITS, w);
        expect_eq($sformatf("collar %0d first-fail bits valid", k), w[FIRST_VALID_BIT], 1);
        expect_eq($sformatf("collar %0d lowest failing bit", k), w[FIRST_LO_LSB+:8], lo);
        expect_eq($sformatf("collar %0d highest failing bit", k), w[FIRST_HI_LSB+:8], hi);
      end
    end
    $display("INFO %s: %0d log entries, sticky mask 0x%0h", test_name, exp.size(), exp_sticky);
  endtask

  task automatic check_done(bit exp_fail, string what);
    logic [31:0] st;
    rd(MB_STATUS, st);
    expect_eq({what, " done"}, st[ST_DONE_BIT], 1);
    expect_eq({what, " running"}, st[ST_RUNNING_BIT], 0);
    expect_eq({what, " fail"}, st[ST_FAIL_BIT], exp_fail);
    expect_eq({what, " o_fail"}, fail, exp_fail);
  endtask

  // Reference run of one pass on every collar
  logic [MAXW-1:0] ref_first_bits [$];

  task automatic ref_pass(elem_t el[$], int depth, int bg, int pass, ref log_t exp[$],
                          ref int first_addr[$], input bit [31:0] sel = '1);
    first_addr     = {};
    ref_first_bits = {};
    for (int k = 0; k < NCOL; k++) begin
      first_addr.push_back(-1);
      ref_first_bits.push_back('0);
    end
    ref_march(ref_mem, ref_rep, el, depth, bg, pass, exp, first_addr, ref_first_bits, sel);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_marchc();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    longint cycles;
    logic [31:0] w;

    // Faults of every kind across the collars
    add_fault(0, cell_fault(F_SA0, mk_cell(CELL_MAIN, 5, 3)));
    for (int r = 1; r <= 3; r++) begin
      add_fault(0, cell_fault(F_SA0, mk_cell(CELL_MAIN, 20 + r, 0)));
      add_fault(0, cell_fault(F_SA1, mk_cell(CELL_MAIN, 20 + r, 1)));
    end
    add_fault(1, cell_fault(F_TF_UP, mk_cell(CELL_MAIN, 100, 7)));
    add_fault(1, coupling(F_CF_INV, mk_cell(CELL_MAIN, 200, 1), mk_cell(CELL_MAIN, 201, 60), 1, 0));
    add_fault(2, coupling(F_CF_ID, mk_cell(CELL_MAIN, 300, 143), mk_cell(CELL_MAIN, 5, 0), 0, 1));
    add_fault(2, addr_fault(F_AF_NONE, 777, 0));
    add_fault(2, cell_fault(F_SA1, mk_cell(CELL_MAIN, 1023, 143)));
    add_fault(3, addr_fault(F_AF_MULTI, 3, 400));
    add_fault(4, addr_fault(F_AF_WRONG, 4000, 17));

    alg_march_c(el);
    load_alg(el);
    run(MMODE_ANALYSE, 4096, BG_SOLID, 1, cycles);
    ref_pass(el, 4096, BG_SOLID, 0, exp, first);
    check_done(exp.size() != 0, "March C-");
    check_log(exp, first);
    $display("MARCHC_CYCLES %0d (target 41060)", cycles);
    if (cycles > 41060) fail_check("March C- cycle target missed");

    // Verdicts: collar 0 cannot cover three double-bit rows
    for (int k = 0; k < NCOL; k++) begin
      readback(k, RB_STATUS, w);
      expect_eq($sformatf("collar %0d analyser done", k), w[CST_RA_DONE_BIT], 1);
    end
    readback(0, RB_STATUS, w);
    expect_eq("collar 0 analyser done", w[CST_RA_DONE_BIT], 1);
    expect_eq("collar 0 unrepairable", w[CST_UNREP_BIT], 1);
    expect_eq("collar 0 fail", w[CST_FAIL_BIT], 1);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 analyser done", w[CST_RA_DONE_BIT], 1);
    expect_eq("collar 1 unrepairable", w[CST_UNREP_BIT], 0);
    readback(3, RB_STATUS, w);
    expect_eq("collar 3 fail", w[CST_FAIL_BIT], first[3] >= 0);
    expect_eq("collar 3 in test", w[CST_TEST_BIT], 0);
  endtask

  task automatic test_march_a();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    longint cycles;
    logic [31:0] w;
    rb_spare_t sp;

    // Fused spares, some with faults inside
    set_spare(2, 1'b0, 1, SPARE_USED, ORIGIN_FUSE, 50);
    set_spare(2, 1'b1, 0, SPARE_USED, ORIGIN_FUSE, 9);
    set_spare(1, 1'b0, 0, SPARE_USED, ORIGIN_FUSE, 7);
    set_spare(1, 1'b0, 2, SPARE_RETIRED, ORIGIN_FUSE, 9);
    ref_rep[2].srow_en[1]   = 1'b1;
    ref_rep[2].srow_addr[1] = 50;
    ref_rep[2].scol_en[0]   = 1'b1;
    ref_rep[2].scol_bit[0]  = 9;
    ref_rep[1].srow_en[0]   = 1'b1;
    ref_rep[1].srow_addr[0] = 7;
    add_fault(2, cell_fault(F_SA0, mk_cell(CELL_MAIN, 50, 3)));
    add_fault(2, cell_fault(F_SA1, mk_cell(CELL_SCOL, 0, 20)));
    add_fault(2, cell_fault(F_TF_DOWN, mk_cell(CELL_SROW, 1, 100)));
    add_fault(1, cell_fault(F_SA0, mk_cell(CELL_SROW, 0, 3)));
    add_fault(1, cell_fault(F_SA1, mk_cell(CELL_MAIN, 9, 9)));
    add_fault(0, coupling(F_CF_INV, mk_cell(CELL_MAIN, 63, 7), mk_cell(CELL_MAIN, 0, 0), 0, 0));
    add_fault(3, addr_fault(F_AF_WRONG, 100, 101));

    // Spare words over the injection port and the register window
    ext_readback(2, RB_SPARE_ROW1, w);
    sp = rb_spare_t'(w);
    expect_eq("spare row 1 state", sp.state, SPARE_USED);
    expect_eq("spare row 1 origin", sp.origin, ORIGIN_FUSE);
    expect_eq("spare row 1 dirty", sp.dirty, 0);
    expect_eq("spare row 1 target", sp.target, 50);
    readback(1, RB_SPARE_ROW2, w);
    sp = rb_spare_t'(w);
    expect_eq("retired spare state", sp.state, SPARE_RETIRED);
    for (int k = 0; k < NCOL; k++) begin
      readback(k, RB_GEOMETRY, w);
      expect_eq($sformatf("collar %0d depth", k), w[GEO_DEPTH_LSB+:16], C_DEPTH[k]);
      expect_eq($sformatf("collar %0d width", k), w[GEO_WIDTH_LSB+:8], C_WIDTH[k]);
      expect_eq($sformatf("collar %0d latency", k), w[GEO_LAT_LSB+:2], C_LAT[k]);
      expect_eq($sformatf("collar %0d rows", k), w[GEO_SROW_LSB+:3], C_SROWS[k]);
      expect_eq($sformatf("collar %0d cols", k), w[GEO_SCOL_LSB+:2], C_SCOLS[k]);
    end

    alg_march_a(el);
    load_alg(el);
    run(MMODE_MARCH, 1024, BG_CHECKERBOARD, 1, cycles);
    ref_pass(el, 1024, BG_CHECKERBOARD, 0, exp, first);
    check_done(exp.size() != 0, "March A");
    check_log(exp, first);
    expect_eq("March A cycles bound", cycles < 15 * 1024 + 40, 1);
  endtask

  task automatic test_march_y();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    longint cycles;

    add_fault(4, cell_fault(F_SA0, mk_cell(CELL_MAIN, 16383, 31)));
    add_fault(4, coupling(F_CF_ID, mk_cell(CELL_MAIN, 9000, 4), mk_cell(CELL_MAIN, 12000, 4), 1, 0));
    add_fault(4, addr_fault(F_AF_MULTI, 5000, 15000));
    add_fault(1, cell_fault(F_TF_DOWN, mk_cell(CELL_MAIN, 4095, 71)));
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_MAIN, 0, 0)));

    alg_march_y(el);
    load_alg(el);
    run(MMODE_ANALYSE, 16384, BG_ROW_STRIPE, 1, cycles);
    ref_pass(el, 16384, BG_ROW_STRIPE, 0, exp, first);
    check_done(exp.size() != 0, "March Y");
    check_log(exp, first);
  endtask

  // Inverted March C- with any-order elements that write and read ones, on
  // count backgrounds from the first one, in one process
  task automatic march_col(input int first_bg, input int count);
    elem_t el[$];
    log_t exp[$];
    int first[$];
    longint cycles;

    add_fault(0, cell_fault(F_SA0, mk_cell(CELL_MAIN, 5, 0)));
    add_fault(1, cell_fault(F_TF_UP, mk_cell(CELL_MAIN, 1000, 70)));
    add_fault(2, coupling(F_CF_INV, mk_cell(CELL_MAIN, 300, 9), mk_cell(CELL_MAIN, 700, 9), 1, 0));
    add_fault(3, addr_fault(F_AF_NONE, 77, 0));

    el = {};
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_W1));
    el.push_back(mk_elem(ORDER_UP, 2, MOP_R1, MOP_W0));
    el.push_back(mk_elem(ORDER_UP, 2, MOP_R0, MOP_W1));
    el.push_back(mk_elem(ORDER_DOWN, 2, MOP_R1, MOP_W0));
    el.push_back(mk_elem(ORDER_DOWN, 2, MOP_R0, MOP_W1));
    el.push_back(mk_elem(ORDER_EITHER, 2, MOP_R1, MOP_W0));
    el.push_back(mk_elem(ORDER_EITHER, 1, MOP_R0));
    load_alg(el);
    for (int b = first_bg; b < first_bg + count; b++) begin
      run(MMODE_MARCH, 1024, background_e'(b), 1, cycles);
      exp = {};
      ref_pass(el, 1024, b, 0, exp, first);
      check_done(exp.size() != 0, $sformatf("inverted March C- on background %0d", b));
      check_log(exp, first);
    end
  endtask

  // One background chosen by the seed
  task automatic test_march_col();
    march_col(seed % 4, 1);
  endtask

  // The four backgrounds one after another
  task automatic test_march_col_runs();
    march_col(0, 4);
  endtask

  task automatic test_random();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    longint cycles;
    int alg;
    int depth;
    background_e bg;
    int nf;

    alg   = $urandom_range(0, 2);
    depth = 64 << $urandom_range(0, 4);
    bg    = background_e'($urandom_range(0, 3));
    if (alg == 0) alg_march_c(el);
    else if (alg == 1) alg_march_a(el);
    else alg_march_y(el);

    // Fused spares on the collars that have them
    for (int k = 0; k < NCOL; k++) begin
      if (C_SROWS[k] > 0 && $urandom_range(0, 1)) begin
        int i;
        int r;
        i = $urandom_range(0, C_SROWS[k] - 1);
        r = $urandom_range(0, C_DEPTH[k] - 1);
        set_spare(k, 1'b0, i, SPARE_USED, ORIGIN_FUSE, r);
        ref_rep[k].srow_en[i]   = 1'b1;
        ref_rep[k].srow_addr[i] = r;
      end
      if (C_SCOLS[k] > 0 && $urandom_range(0, 1)) begin
        int j;
        int b;
        j = $urandom_range(0, C_SCOLS[k] - 1);
        b = $urandom_range(0, C_WIDTH[k] - 1);
        set_spare(k, 1'b1, j, SPARE_USED, ORIGIN_FUSE, b);
        ref_rep[k].scol_en[j]  = 1'b1;
        ref_rep[k].scol_bit[j] = b;
      end
    end

    nf = $urandom_range(1, 12);
    for (int n = 0; n < nf; n++) begin
      int k;
      int kind;
      cell_t c;
      cell_t v;
      k = $urandom_range(0, NCOL - 1);
      c = mk_cell(CELL_MAIN, $urandom_range(0, C_DEPTH[k] - 1), $urandom_range(0, C_WIDTH[k] - 1));
      if ($urandom_range(0, 3) == 0 && C_SROWS[k] > 0) begin
        c = mk_cell(CELL_SROW, $urandom_range(0, C_SROWS[k] - 1), $urandom_range(0, C_WIDTH[k] - 1));
      end else if ($urandom_range(0, 3) == 0 && C_SCOLS[k] > 0) begin
        c = mk_cell(CELL_SCOL, $urandom_range(0, C_SCOLS[k] - 1), $urandom_range(0, C_DEPTH[k] - 1));
      end
      v = mk_cell(CELL_MAIN, $urandom_range(0, C_DEPTH[k] - 1), $urandom_range(0, C_WIDTH[k] - 1));
      kind = $urandom_range(0, 8);
      case (kind)
        0: add_fault(k, cell_fault(F_SA0, c));
        1: add_fault(k, cell_fault(F_SA1, c));
        2: add_fault(k, cell_fault(F_TF_UP, c));
        3: add_fault(k, cell_fault(F_TF_DOWN, c));
        4: add_fault(k, coupling(F_CF_INV, c, v, 1'($urandom_range(0, 1)), 0));
        5: add_fault(k, coupling(F_CF_ID, c, v, 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1))));
        6: add_fault(k, addr_fault(F_AF_NONE, v.a, 0));
        7: add_fault(k, addr_fault(F_AF_WRONG, v.a, $urandom_range(0, C_DEPTH[k] - 1)));
        default: add_fault(k, addr_fault(F_AF_MULTI, v.a, $urandom_range(0, C_DEPTH[k] - 1)));
      endcase
    end
    $display("INFO %s: algorithm %0d depth %0d background %0d faults %0d", test_name, alg, depth,
             bg, nf);

    load_alg(el);
    run(MMODE_MARCH, depth, bg, 1, cycles);
    ref_pass(el, depth, bg, 0, exp, first);
    check_done(exp.size() != 0, "random");
    check_log(exp, first);
  endtask

  task automatic find_row_spare(int k, int target, output int index, output rb_spare_t sp);
    logic [31:0] w;
    rb_spare_t x;
    index = -1;
    for (int i = 0; i < C_SROWS[k]; i++) begin
      readback(k, rb_index_e'(int'(RB_SPARE_ROW0) + i), w);
      x = rb_spare_t'(w);
      if (x.state == SPARE_USED && x.target == MEM_ADDR_W'(target)) begin
        index = i;
        sp = x;
      end
    end
  endtask

  // Two rows repaired by soft spare rows, each used and dirty; a spare index
  // below zero means the row has none, which fails the check
  task automatic expect_row_spares(int k, int row_a, int row_b, string what_a, string what_b,
                                   output int spare_a, output int spare_b);
    rb_spare_t sp;
    find_row_spare(k, row_a, spare_a, sp);
    find_row_spare(k, row_b, spare_b, sp);
    if (spare_a < 0 || spare_b < 0) begin
      fail_check($sformatf("rows %0d and %0d have spare rows %0d and %0d", row_a, row_b,
                           spare_a, spare_b));
      return;
    end
    expect_spare(what_a, k, 1'b0, spare_a, SPARE_USED, ORIGIN_SOFT, 1'b1, row_a);
    expect_spare(what_b, k, 1'b0, spare_b, SPARE_USED, ORIGIN_SOFT, 1'b1, row_b);
  endtask

  task automatic find_col_spare(int k, int target, output int index, output rb_spare_t sp);
    logic [31:0] w;
    rb_spare_t x;
    index = -1;
    for (int j = 0; j < C_SCOLS[k]; j++) begin
      readback(k, rb_index_e'(int'(RB_SPARE_COL0) + j), w);
      x = rb_spare_t'(w);
      if (x.state == SPARE_USED && x.target == MEM_ADDR_W'(target)) begin
        index = j;
        sp = x;
      end
    end
  endtask

  task automatic read_spare(int k, bit is_col, int index, output rb_spare_t sp);
    logic [31:0] w;
    readback(k, rb_index_e'(int'(is_col ? RB_SPARE_COL0 : RB_SPARE_ROW0) + index), w);
    sp = rb_spare_t'(w);
  endtask

  task automatic expect_spare(string what, int k, bit is_col, int index, spare_state_e st,
                              spare_origin_e org, bit dirty, int target = -1);
    rb_spare_t sp;
    read_spare(k, is_col, index, sp);
    expect_eq({what, " state"}, sp.state, st);
    expect_eq({what, " origin"}, sp.origin, org);
    expect_eq({what, " dirty"}, sp.dirty, dirty);
    if (target >= 0) expect_eq({what, " target"}, sp.target, target);
  endtask

  // Every log entry must match one of the allowed (pass, address, mask)
  // triples, and each allowed triple must appear
  task automatic expect_log_set(int pass_of [$], int addr_of [$], int mask_of [$]);
    logic [31:0] tag;
    logic [31:0] mask;
    bit seen [$];
    foreach (pass_of[i]) seen.push_back(1'b0);
    rd(MB_LOG_TAG, tag);
    while (tag[LOG_VALID_BIT]) begin
      bit hit;
      rd(MB_LOG_MASK, mask);
      hit = 1'b0;
      foreach (pass_of[i]) begin
        if (tag[LOG_PASS_LSB+:PASS_W] == pass_of[i] && tag[LOG_ADDR_LSB+:MEM_ADDR_W] == addr_of[i] &&
            mask == mask_of[i]) begin
          hit     = 1'b1;
          seen[i] = 1'b1;
        end
      end
      if (!hit) fail_check($sformatf("unexpected log entry 0x%0h mask 0x%0h", tag, mask));
      wr(MB_LOG_POP, 1);
      rd(MB_LOG_TAG, tag);
    end
    foreach (seen[i]) begin
      if (!seen[i]) begin
        fail_check($sformatf("no log entry for pass %0d address %0d mask 0x%0h", pass_of[i],
                             addr_of[i], mask_of[i]));
      end
    end
  endtask

  task automatic test_repair();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;
    rb_spare_t sp;
    int chosen;
    int moved;
    int chosen_col;
    int moved_col;
    int pass_of [$];
    int addr_of [$];
    int mask_of [$];
    fault_mem s;

    // Row 100 of collar 1 has more failing bits than spare columns
    for (int b = 1; b <= 3; b++) add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 100, b)));
    // Bit 77 of collar 2 fails in more rows than spare rows
    for (int r = 0; r < 6; r++) add_fault(2, cell_fault(F_SA1, mk_cell(CELL_MAIN, 333 + 17 * r, 77)));
    alg_march_c(el);
    load_alg(el);

    // Analysis, APPLY, then a clean retest checks the soft repair
    run(MMODE_REPAIR, 4096, BG_SOLID, 2, cycles);
    check_done(1'b0, "repair and retest");
    rd(MB_STATUS, w);
    expect_eq("passes of the first run", w[ST_PASS_LSB+:PASS_W], 1);
    find_row_spare(1, 100, chosen, sp);
    if (chosen < 0) begin
      fail_check("no spare row repairs row 100");
      return;
    end
    expect_eq("chosen spare origin", sp.origin, ORIGIN_SOFT);
    expect_eq("chosen spare checked", sp.dirty, 1);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 nothing unchecked", w[CST_UNCHECKED_BIT], 0);
    $display("INFO %s: analyser chose spare row %0d for row 100", test_name, chosen);
    find_col_spare(2, 77, chosen_col, sp);
    if (chosen_col < 0) begin
      fail_check("no spare column repairs bit 77");
      return;
    end
    $display("INFO %s: analyser chose spare column %0d for bit 77", test_name, chosen_col);

    // A fault inside the chosen spare row and inside the chosen spare column
    s = sram(1);
    s.add(cell_fault(F_SA1, mk_cell(CELL_SROW, chosen, 10)));
    s = sram(2);
    s.add(cell_fault(F_SA1, mk_cell(CELL_SCOL, chosen_col, 600)));

    // Blame and retire, analyse again with the good spares, then a clean pass
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    run(MMODE_REPAIR, 4096, BG_SOLID, 4, cycles);
    check_done(1'b0, "retire and joint retest");
    rd(MB_STATUS, w);
    expect_eq("passes of the second run", w[ST_PASS_LSB+:PASS_W], 2);
    expect_spare("blamed spare row", 1, 1'b0, chosen, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 100);
    find_row_spare(1, 100, moved, sp);
    if (moved < 0 || moved == chosen) fail_check("row 100 has no fresh spare row");
    else begin
      expect_eq("fresh spare origin", sp.origin, ORIGIN_SOFT);
      expect_eq("fresh spare checked", sp.dirty, 1);
    end
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 retired rows", w[CST_ROWS_RET_LSB+:3], 1);
    expect_eq("collar 1 clean", w[CST_FAIL_BIT], 0);
    expect_eq("collar 1 repairable", w[CST_UNREP_BIT], 0);
    expect_eq("collar 1 nothing unchecked", w[CST_UNCHECKED_BIT], 0);
    expect_spare("blamed spare column", 2, 1'b1, chosen_col, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 77);
    find_col_spare(2, 77, moved_col, sp);
    if (moved_col < 0 || moved_col == chosen_col) fail_check("bit 77 has no fresh spare column");
    readback(2, RB_STATUS, w);
    expect_eq("collar 2 retired columns", w[CST_COLS_RET_LSB+:2], 1);
    expect_eq("collar 2 clean", w[CST_FAIL_BIT], 0);

    // Pass 0 sees the spares fail, pass 1 the rows and bit they had replaced
    pass_of = {0, 0, 1};
    addr_of = {100, 600, 100};
    mask_of = {32'h2, 32'h4, 32'h2};
    for (int r = 0; r < 6; r++) begin
      pass_of.push_back(1);
      addr_of.push_back(333 + 17 * r);
      mask_of.push_back(32'h4);
    end
    expect_log_set(pass_of, addr_of, mask_of);

    // CLEAR_SOFT frees soft repair and keeps the retirements
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
    tick(4);
    readback(1, RB_STATUS, w);
    expect_eq("free rows after clear", w[CST_ROWS_FREE_LSB+:3], 3);
    expect_eq("retired rows after clear", w[CST_ROWS_RET_LSB+:3], 1);
    readback(2, RB_STATUS, w);
    expect_eq("free columns after clear", w[CST_COLS_FREE_LSB+:2], 1);
    expect_eq("retired columns after clear", w[CST_COLS_RET_LSB+:2], 1);
  endtask

  // A failing final pass applies nothing and leaves its memory failed; a
  // register apply stays unchecked until a clean pass
  task automatic test_final_pass();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;

    for (int b = 1; b <= 3; b++) add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 100, b)));
    alg_march_c(el);
    load_alg(el);

    // One pass: it fails and is the final one
    run(MMODE_REPAIR, 1024, BG_SOLID, 1, cycles);
    check_done(1'b1, "single failing pass");
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 fail", w[CST_FAIL_BIT], 1);
    expect_eq("collar 1 analyser done", w[CST_RA_DONE_BIT], 1);
    expect_eq("collar 1 free rows", w[CST_ROWS_FREE_LSB+:3], 4);
    expect_eq("collar 1 used rows", w[CST_ROWS_USED_LSB+:3], 0);
    expect_eq("collar 1 nothing unchecked", w[CST_UNCHECKED_BIT], 0);

    // A register apply merges the verdict unchecked; a clean March checks it
    wr(MB_CTRL, 32'(1) << CTRL_APPLY_BIT);
    tick(4);
    expect_spare("applied spare", 1, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, 1'b0, 100);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 unchecked after apply", w[CST_UNCHECKED_BIT], 1);
    run(MMODE_MARCH, 1024, BG_SOLID, 1, cycles);
    check_done(1'b0, "checking March");
    expect_spare("checked spare", 1, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, 1'b1, 100);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 checked", w[CST_UNCHECKED_BIT], 0);

    // Two passes with a faulty spare: the final pass blames it and applies nothing
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
    add_fault(1, cell_fault(F_SA1, mk_cell(CELL_SROW, 0, 20)));
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    run(MMODE_REPAIR, 1024, BG_SOLID, 2, cycles);
    check_done(1'b1, "failing final pass");
    rd(MB_STATUS, w);
    expect_eq("passes run", w[ST_PASS_LSB+:PASS_W], 1);
    expect_spare("spare of the final pass", 1, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, 1'b0, 100);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 final fail", w[CST_FAIL_BIT], 1);
    expect_eq("collar 1 blamed", w[CST_BLAME_BIT], 1);
    expect_eq("collar 1 unchecked", w[CST_UNCHECKED_BIT], 1);
    expect_eq("collar 1 nothing retired", w[CST_ROWS_RET_LSB+:3], 0);
  endtask

  // Spare row chosen for a single cell fails with no spare row left: the
  // joint analysis covers the cell with the spare column
  task automatic test_spare_joint();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;

    set_spare(0, 1'b0, 0, SPARE_USED, ORIGIN_FUSE, 30);
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_MAIN, 10, 3)));
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_SROW, 1, 5)));
    alg_march_c(el);
    load_alg(el);
    run(MMODE_REPAIR, 64, BG_SOLID, 4, cycles);
    check_done(1'b0, "joint repair");
    rd(MB_STATUS, w);
    expect_eq("passes run", w[ST_PASS_LSB+:PASS_W], 3);
    expect_spare("fused spare row", 0, 1'b0, 0, SPARE_USED, ORIGIN_FUSE, 1'b0, 30);
    expect_spare("faulty spare row", 0, 1'b0, 1, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 10);
    expect_spare("spare column", 0, 1'b1, 0, SPARE_USED, ORIGIN_SOFT, 1'b1, 3);
    readback(0, RB_STATUS, w);
    expect_eq("collar 0 repairable", w[CST_UNREP_BIT], 0);
    expect_eq("collar 0 clean", w[CST_FAIL_BIT], 0);
    expect_eq("collar 0 nothing unchecked", w[CST_UNCHECKED_BIT], 0);
    expect_log_set('{0, 1, 2}, '{10, 10, 10}, '{1, 1, 1});
  endtask

  // The same with a second cell in another row and column: no allocation of
  // the one good spare column covers both
  task automatic test_unrep_joint();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;

    set_spare(0, 1'b0, 0, SPARE_USED, ORIGIN_FUSE, 30);
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_MAIN, 10, 3)));
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_MAIN, 12, 6)));
    add_fault(0, cell_fault(F_SA1, mk_cell(CELL_SROW, 1, 5)));
    alg_march_c(el);
    load_alg(el);
    run(MMODE_REPAIR, 64, BG_SOLID, 4, cycles);
    check_done(1'b1, "joint unrepairable");
    rd(MB_STATUS, w);
    expect_eq("passes run", w[ST_PASS_LSB+:PASS_W], 3);
    expect_spare("faulty spare row", 0, 1'b0, 1, SPARE_RETIRED, ORIGIN_SOFT, 1'b1);
    expect_spare("released spare column", 0, 1'b1, 0, SPARE_FREE, ORIGIN_FUSE, 1'b0);
    readback(0, RB_STATUS, w);
    expect_eq("collar 0 unrepairable", w[CST_UNREP_BIT], 1);
    expect_eq("collar 0 fail", w[CST_FAIL_BIT], 1);
  endtask

  // A fused spare that fails is retired; CLEAR_SOFT leaves it retired
  task automatic test_clear_soft_retire();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;

    set_spare(1, 1'b0, 2, SPARE_USED, ORIGIN_FUSE, 40);
    add_fault(1, cell_fault(F_SA1, mk_cell(CELL_SROW, 2, 5)));
    alg_march_c(el);
    load_alg(el);
    run(MMODE_REPAIR, 1024, BG_SOLID, 3, cycles);
    check_done(1'b0, "fused spare retired");
    expect_spare("retired fused spare", 1, 1'b0, 2, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 40);

    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
    tick(4);
    expect_spare("after CLEAR_SOFT", 1, 1'b0, 2, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, 40);
    expect_eq("spare row 2 disabled", g_slot[1].u_slot.srow_en[2], 0);
    readback(1, RB_STATUS, w);
    expect_eq("retired rows", w[CST_ROWS_RET_LSB+:3], 1);
    expect_eq("free rows", w[CST_ROWS_FREE_LSB+:3], 3);

    // The faulty spare stays out of the memory
    run(MMODE_MARCH, 1024, BG_SOLID, 1, cycles);
    check_done(1'b0, "March after CLEAR_SOFT");

    // Only SET_SPARE, as at boot, ends the retirement
    set_spare(1, 1'b0, 2, SPARE_USED, ORIGIN_FUSE, 40);
    expect_spare("rewritten by SET_SPARE", 1, 1'b0, 2, SPARE_USED, ORIGIN_FUSE, 1'b0, 40);
  endtask

  // Collar events on the fail line, and a report delayed by a force on the
  // return line of collar 2
  int unsigned ev_first [NCOL];
  logic        late_line;

  task automatic wait_mop(mcmd_e cmd);
    int t;
    t = 0;
    @(negedge clk);
    while (mop.cmd != cmd) begin
      @(negedge clk);
      t++;
      if (t > 200000) $fatal(1, "op-bus command never issued");
    end
  endtask

  // First cycle after the command in which each collar's line is high
  task automatic watch_events(int span);
    for (int k = 0; k < NCOL; k++) ev_first[k] = 0;
    for (int d = 1; d <= span; d++) begin
      @(negedge clk);
      for (int k = 0; k < NCOL; k++) begin
        if (mfail[k] && ev_first[k] == 0) ev_first[k] = d;
      end
    end
  endtask

  // Start an analysing run; collar 2's report is held low after RUN_END and
  // raised for one cycle at RUN_END + at (0: never)
  task automatic late_run(mbist_mode_e mode, int passes, int at, output longint end_to_done);
    longint t_end;
    wr(MB_MODE, 32'(mode));
    wr(MB_DEPTH, 64);
    wr(MB_BG, 32'(BG_SOLID));
    wr(MB_PASSES, 32'(passes));
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    wait_mop(MCMD_RUN_END);
    t_end       = cycle;
    end_to_done = -1;
    late_line   = 1'b0;
    force mfail[2] = late_line;
    for (int d = 1; d <= 70; d++) begin
      @(negedge clk);
      late_line = (d == at);
      if (done && end_to_done < 0) end_to_done = cycle - t_end;
    end
    release mfail[2];
    while (!done) @(posedge clk);
    if (end_to_done < 0) end_to_done = cycle - t_end;
  endtask

  task automatic test_verdict_late();
    elem_t el[$];
    longint cycles;
    logic [31:0] w;
    int done_before;
    int fail_before;

    alg_march_c(el);
    load_alg(el);

    // Acknowledge and report cycles of every collar
    wr(MB_MODE, 32'(MMODE_ANALYSE));
    wr(MB_DEPTH, 64);
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    wait_mop(MCMD_RUN_START);
    watch_events(12);
    for (int k = 0; k < NCOL; k++) expect_eq($sformatf("collar %0d acknowledge", k), ev_first[k], 8);
    wait_mop(MCMD_RUN_END);
    watch_events(60);
    for (int k = 0; k < NCOL; k++) expect_eq($sformatf("collar %0d report", k), ev_first[k], 37);
    while (!done) @(posedge clk);
    check_done(1'b0, "analyse run");
    wr(MB_MODE, 32'(MMODE_MARCH));
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    wait_mop(MCMD_RUN_END);
    watch_events(20);
    for (int k = 0; k < NCOL; k++) expect_eq($sformatf("collar %0d March report", k), ev_first[k], 8);
    while (!done) @(posedge clk);
    check_done(1'b0, "March run");

    // Report delayed to the last cycle of the bound: accepted
    late_run(MMODE_ANALYSE, 1, VERDICT_TIMEOUT, cycles);
    check_done(1'b0, "report at the bound");
    rd(MB_STATUS, w);
    expect_eq("late at the bound", w[ST_LATE_BIT], 0);

    // One cycle later, and never: the run ends late with a fail
    for (int at = VERDICT_TIMEOUT + 1; at <= VERDICT_TIMEOUT + 2; at++) begin
      done_before = irq_done_count;
      fail_before = irq_fail_count;
      late_run(MMODE_ANALYSE, 1, (at == VERDICT_TIMEOUT + 1) ? at : 0, cycles);
      check_done(1'b1, "late report");
      rd(MB_STATUS, w);
      expect_eq("late status", w[ST_LATE_BIT], 1);
      rd(MB_LATE_MASK, w);
      expect_eq("late mask", w, 32'h4);
      expect_eq("late done event", irq_done_count, done_before + 1);
      expect_eq("late fail event", irq_fail_count, fail_before + 1);
      if (cycles > VERDICT_TIMEOUT + 8) fail_check($sformatf("late run ended %0d cycles after RUN_END",
                                                             cycles));
    end

    // A late repair pass applies nothing
    add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 5, 1)));
    late_run(MMODE_REPAIR, 3, 0, cycles);
    check_done(1'b1, "late repair pass");
    rd(MB_STATUS, w);
    expect_eq("late repair status", w[ST_LATE_BIT], 1);
    expect_eq("late repair pass count", w[ST_PASS_LSB+:PASS_W], 0);
    readback(1, RB_STATUS, w);
    expect_eq("no spare applied", w[CST_ROWS_USED_LSB+:3] + w[CST_COLS_USED_LSB+:2], 0);

    // The next run without a force is on time again
    run(MMODE_ANALYSE, 64, BG_SOLID, 1, cycles);
    rd(MB_STATUS, w);
    expect_eq("late cleared by start", w[ST_LATE_BIT], 0);
    rd(MB_LATE_MASK, w);
    expect_eq("late mask cleared by start", w, 0);
  endtask

  // ===========================================================================
  // Full-depth March and repair of the 16,384x144 collar
  // ===========================================================================
`ifdef KD_MBIST_DEEP
  localparam int DEEP     = 5;
  localparam int TOP_ROW  = 16383;
  localparam int LOW_ROW  = 16380;
  localparam int DEEP_LEN = 16384;

  // Reference of one pass with the given repair of the deep collar
  task automatic deep_pass(elem_t el[$], int pass, repair_t r, ref log_t exp[$]);
    int first[$];
    ref_rep[DEEP] = r;
    ref_pass(el, DEEP_LEN, BG_SOLID, pass, exp, first);
  endtask

  function automatic repair_t rows_of(int spare[$], int target[$]);
    repair_t r;
    r = no_repair();
    foreach (spare[i]) begin
      r.srow_en[spare[i]]   = 1'b1;
      r.srow_addr[spare[i]] = target[i];
    end
    return r;
  endfunction

  task automatic test_full_depth();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    int none[$];
    longint cycles;
    logic [31:0] w;
    rb_spare_t sp;
    int top_spare;
    int low_spare;
    int fresh;
    int bits[3] = '{1, 70, 143};

    // Two rows near the top, each failing in more bits than there are spare columns
    foreach (bits[i]) begin
      add_fault(DEEP, cell_fault(F_SA1, mk_cell(CELL_MAIN, TOP_ROW, bits[i])));
      add_fault(DEEP, cell_fault(F_SA0, mk_cell(CELL_MAIN, LOW_ROW, bits[i] - 1)));
    end
    alg_march_c(el);
    load_alg(el);

    // Analysis over every address
    run(MMODE_ANALYSE, DEEP_LEN, BG_SOLID, 1, cycles);
    ref_pass(el, DEEP_LEN, BG_SOLID, 0, exp, first);
    check_done(1'b1, "full-depth analysis");
    check_log(exp, first);
    readback(DEEP, RB_STATUS, w);
    expect_eq("deep collar analyser done", w[CST_RA_DONE_BIT], 1);
    expect_eq("deep collar repairable", w[CST_UNREP_BIT], 0);
    expect_eq("deep collar fail", w[CST_FAIL_BIT], 1);
    $display("INFO %s: analysis took %0d cycles", test_name, cycles);

    // Repair: both rows take spare rows, and the second pass is clean
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    run(MMODE_REPAIR, DEEP_LEN, BG_SOLID, 2, cycles);
    check_done(1'b0, "full-depth repair");
    rd(MB_STATUS, w);
    expect_eq("passes of the repair run", w[ST_PASS_LSB+:PASS_W], 1);
    expect_row_spares(DEEP, TOP_ROW, LOW_ROW, "top row spare", "low row spare", top_spare,
                      low_spare);
    if (top_spare < 0 || low_spare < 0) return;
    readback(DEEP, RB_STATUS, w);
    expect_eq("deep collar rows used", w[CST_ROWS_USED_LSB+:3], 2);
    expect_eq("deep collar clean", w[CST_FAIL_BIT], 0);
    expect_eq("deep collar nothing unchecked", w[CST_UNCHECKED_BIT], 0);
    exp = {};
    deep_pass(el, 0, no_repair(), exp);
    deep_pass(el, 1, rows_of('{top_spare, low_spare}, '{TOP_ROW, LOW_ROW}), exp);
    check_log(exp, none);
    $display("INFO %s: spare rows %0d and %0d repair rows %0d and %0d", test_name, top_spare,
             low_spare, TOP_ROW, LOW_ROW);

    // A fault in the spare that took the top row: blamed, retired and replaced
    add_fault(DEEP, cell_fault(F_SA0, mk_cell(CELL_SROW, top_spare, 100)));
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    run(MMODE_REPAIR, DEEP_LEN, BG_SOLID, 4, cycles);
    check_done(1'b0, "full-depth retire and repair");
    rd(MB_STATUS, w);
    expect_eq("passes of the retire run", w[ST_PASS_LSB+:PASS_W], 2);
    expect_spare("blamed spare row", DEEP, 1'b0, top_spare, SPARE_RETIRED, ORIGIN_SOFT, 1'b1, TOP_ROW);
    expect_spare("low row spare kept", DEEP, 1'b0, low_spare, SPARE_USED, ORIGIN_SOFT, 1'b1, LOW_ROW);
    find_row_spare(DEEP, TOP_ROW, fresh, sp);
    if (fresh < 0 || fresh == top_spare) begin
      fail_check($sformatf("row %0d has no fresh spare row", TOP_ROW));
      return;
    end
    expect_spare("fresh spare row", DEEP, 1'b0, fresh, SPARE_USED, ORIGIN_SOFT, 1'b1, TOP_ROW);
    readback(DEEP, RB_STATUS, w);
    expect_eq("deep collar retired rows", w[CST_ROWS_RET_LSB+:3], 1);
    expect_eq("deep collar rows in use", w[CST_ROWS_USED_LSB+:3], 2);
    expect_eq("deep collar clean after retire", w[CST_FAIL_BIT], 0);
    expect_eq("deep collar repairable after retire", w[CST_UNREP_BIT], 0);
    expect_eq("deep collar nothing unchecked after retire", w[CST_UNCHECKED_BIT], 0);
    exp = {};
    deep_pass(el, 0, rows_of('{top_spare, low_spare}, '{TOP_ROW, LOW_ROW}), exp);
    deep_pass(el, 1, rows_of('{low_spare}, '{LOW_ROW}), exp);
    deep_pass(el, 2, rows_of('{fresh, low_spare}, '{TOP_ROW, LOW_ROW}), exp);
    check_log(exp, none);
    $display("INFO %s: spare row %0d retired, spare row %0d repairs row %0d", test_name, top_spare,
             fresh, TOP_ROW);
  endtask

  // ===========================================================================
  // March and repair of the 3,000x40 collar, swept to 4,096
  // ===========================================================================
  localparam int ODD       = 6;
  localparam int ODD_DEPTH = C_DEPTH[ODD];
  localparam int ODD_SWEEP = 4096;
  localparam int ODD_LAST  = ODD_DEPTH - 1;
  localparam int ODD_NEXT  = ODD_DEPTH - 3;

  // SRAM requests of the odd collar at an address past its depth
  int unsigned odd_beyond;
  initial odd_beyond = 0;
  always @(posedge clk) begin
    if (g_slot[ODD].u_slot.sram_en && int'(g_slot[ODD].u_slot.sram_addr) >= ODD_DEPTH) begin
      odd_beyond <= odd_beyond + 1;
      $error("collar %0d: SRAM request at address %0d", ODD, g_slot[ODD].u_slot.sram_addr);
    end
  end

  // Writes and reads of one pass of the algorithm over the collar's own depth
  function automatic void ops_per_pass(elem_t el[$], output int writes, output int reads);
    writes = 0;
    reads  = 0;
    foreach (el[e]) begin
      for (int k = 0; k < el[e].nops; k++) begin
        if (elem_op(el[e], k) inside {MOP_W0, MOP_W1}) writes += ODD_DEPTH;
        else reads += ODD_DEPTH;
      end
    end
  endfunction

  task automatic expect_odd_ops(string what, int writes, int reads, int unsigned writes0,
                                int unsigned reads0, int passes);
    expect_eq({what, " SRAM writes"}, g_slot[ODD].u_slot.u_sram.writes - writes0, passes * writes);
    expect_eq({what, " SRAM reads"}, g_slot[ODD].u_slot.u_sram.reads - reads0, passes * reads);
  endtask

  task automatic odd_pass(elem_t el[$], int pass, repair_t r, ref log_t exp[$]);
    int first[$];
    ref_rep[ODD] = r;
    ref_pass(el, ODD_SWEEP, BG_CHECKERBOARD, pass, exp, first);
  endtask

  task automatic test_odd_depth();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    int none[$];
    longint cycles;
    logic [31:0] w;
    rb_spare_t sp;
    int writes;
    int reads;
    int unsigned writes0;
    int unsigned reads0;
    int last_spare;
    int next_spare;

    readback(ODD, RB_GEOMETRY, w);
    expect_eq("odd collar depth", w[GEO_DEPTH_LSB+:16], ODD_DEPTH);
    expect_eq("odd collar width", w[GEO_WIDTH_LSB+:8], C_WIDTH[ODD]);

    // The last word and a word near it fail in two bits in the same reads,
    // more than the one spare column covers
    add_fault(ODD, cell_fault(F_SA1, mk_cell(CELL_MAIN, ODD_LAST, 0)));
    add_fault(ODD, cell_fault(F_TF_UP, mk_cell(CELL_MAIN, ODD_LAST, 39)));
    add_fault(ODD, cell_fault(F_SA0, mk_cell(CELL_MAIN, ODD_NEXT, 17)));
    add_fault(ODD, cell_fault(F_SA1, mk_cell(CELL_MAIN, ODD_NEXT, 18)));
    alg_march_c(el);
    load_alg(el);
    ops_per_pass(el, writes, reads);

    // Analysis over 4,096 addresses
    writes0 = g_slot[ODD].u_slot.u_sram.writes;
    reads0  = g_slot[ODD].u_slot.u_sram.reads;
    run(MMODE_ANALYSE, ODD_SWEEP, BG_CHECKERBOARD, 1, cycles);
    ref_pass(el, ODD_SWEEP, BG_CHECKERBOARD, 0, exp, first);
    check_done(1'b1, "odd-depth analysis");
    check_log(exp, first);
    expect_odd_ops("odd-depth analysis", writes, reads, writes0, reads0, 1);
    expect_eq("odd collar first fail near the top", first[ODD] >= ODD_NEXT, 1);
    readback(ODD, RB_STATUS, w);
    expect_eq("odd collar analyser done", w[CST_RA_DONE_BIT], 1);
    expect_eq("odd collar repairable", w[CST_UNREP_BIT], 0);
    expect_eq("odd collar fail", w[CST_FAIL_BIT], 1);

    // Repair: both words take spare rows, and the second pass is clean
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    writes0 = g_slot[ODD].u_slot.u_sram.writes;
    reads0  = g_slot[ODD].u_slot.u_sram.reads;
    run(MMODE_REPAIR, ODD_SWEEP, BG_CHECKERBOARD, 2, cycles);
    rd(MB_STATUS, w);
    expect_eq("passes of the odd-depth repair run", w[ST_PASS_LSB+:PASS_W], 1);
    expect_odd_ops("odd-depth repair", writes, reads, writes0, reads0, 2);
    expect_row_spares(ODD, ODD_LAST, ODD_NEXT, "last row spare", "next row spare", last_spare,
                      next_spare);
    if (last_spare < 0 || next_spare < 0) return;
    read_spare(ODD, 1'b1, 0, sp);
    expect_eq("odd collar spare column state", sp.state, SPARE_FREE);
    readback(ODD, RB_STATUS, w);
    expect_eq("odd collar rows used", w[CST_ROWS_USED_LSB+:3], 2);
    expect_eq("odd collar clean", w[CST_FAIL_BIT], 0);
    expect_eq("odd collar nothing unchecked", w[CST_UNCHECKED_BIT], 0);

    exp = {};
    odd_pass(el, 0, no_repair(), exp);
    odd_pass(el, 1, rows_of('{last_spare, next_spare}, '{ODD_LAST, ODD_NEXT}), exp);
    check_done(1'b0, "odd-depth repair");
    check_log(exp, none);
    $display("INFO %s: spare rows %0d and %0d repair rows %0d and %0d", test_name, last_spare,
             next_spare, ODD_LAST, ODD_NEXT);
  endtask
`endif

  task automatic test_lock();
    elem_t el[$];
    logic [31:0] w;
    logic [31:0] st;
    longint cycles;
    logic [MEM_WIDTH_MAX-1:0] got;

    alg_march_c(el);
    load_alg(el);
    wr(MB_MODE, 32'(MMODE_ANALYSE));
    wr(MB_DEPTH, 4096);
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    tick(5000 + $urandom_range(0, 7));

    // Lock mid-March
    @(negedge clk);
    lock = 1'b1;
    while (!done) @(posedge clk);
    rd(MB_STATUS, st);
    expect_eq("locked run aborted", st[ST_ABORTED_BIT], 1);
    expect_eq("locked run fail", st[ST_FAIL_BIT], 1);
    wr_err(MB_CTRL, 32'(1) << CTRL_START_BIT);
    readback(1, RB_STATUS, w);
    expect_eq("collar 1 functional", w[CST_TEST_BIT], 0);

    // Functional traffic reaches the SRAM while locked
    @(negedge clk);
    func_en[0]  = 1'b1;
    func_we[0]  = 1'b1;
    func_addr   = 14'd9;
    func_wdata  = MEM_WIDTH_MAX'(8'hA5);
    @(negedge clk);
    func_we[0]  = 1'b0;
    @(negedge clk);
    func_en[0]  = 1'b0;
    got = func_rdata[0];
    expect_eq("functional read while locked", got[7:0], 8'hA5);

    // Unlocked, the next run completes and passes
    @(negedge clk);
    lock = 1'b0;
    run(MMODE_ANALYSE, 4096, BG_SOLID, 1, cycles);
    check_done(1'b0, "after unlock");
  endtask

  task automatic test_regs();
    logic [31:0] w;
    logic [31:0] a;
    logic [31:0] b;
    elem_t el[$];
    longint cycles;

    expect_eq("reset DEPTH", 0, 0);
    rd(MB_DEPTH, w);
    expect_eq("reset DEPTH", w, 64);
    rd(MB_PASSES, w);
    expect_eq("reset PASSES", w, 1);
    wr_err(MB_MODE, 3);
    wr_err(MB_PASSES, 0);
    wr_err(MB_DEPTH, 63);
    wr_err(MB_DEPTH, 16385);
    wr_err(MB_NELEM, 0);
    wr_err(MB_NELEM, 17);
    wr_err(MB_STATUS, 1);
    wr_err(MB_FAIL_MASK, 1);
    wr_err(MB_LATE_MASK, 0);
    rd(MB_LATE_MASK, w);
    expect_eq("reset LATE_MASK", w, 0);
    wr_err(8'h3C, 0);
    rd_err(8'h3C);
    rd_err(MB_CTRL);
    rd_err(MB_LOG_POP);
    wr_err(MB_CTRL, 32'h5);

    // Busy rules and abort
    alg_march_c(el);
    load_alg(el);
    wr(MB_DEPTH, 16384);
    wr(MB_CTRL, 1);
    wr_err(MB_DEPTH, 64);
    wr_err(MB_UCODE0, 0);
    wr_err(MB_CTRL, 1);
    wr_err(MB_RB_SEL, 0);
    wr_err(MB_CTRL, 32'(1) << CTRL_APPLY_BIT);
    rd(MB_STATUS, w);
    expect_eq("running", w[ST_RUNNING_BIT], 1);
    wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    while (!done) @(posedge clk);
    rd(MB_STATUS, w);
    expect_eq("aborted", w[ST_ABORTED_BIT], 1);
    expect_eq("abort fail", w[ST_FAIL_BIT], 1);
    expect_eq("abort events", irq_done_count, 1);
    expect_eq("abort fail events", irq_fail_count, 1);

    // Read-back timeout and per-master words
    wr(MB_RB_SEL, (32'd20 << RBSEL_COLLAR_LSB) | 32'(RB_STATUS));
    rd(MB_RB_SEL, w);
    expect_eq("absent collar times out", w[RBSEL_TIMEOUT_BIT], 1);
    readback(2, RB_GEOMETRY, a, MASTER_TAP);
    readback(0, RB_GEOMETRY, b, MASTER_APB);
    rd(MB_RB_DATA, w, MASTER_TAP);
    expect_eq("TAP read-back word kept", w, a);
    expect_eq("TAP word is collar 2", w[GEO_WIDTH_LSB+:8], 144);
    rd(MB_RB_DATA, w, MASTER_APB);
    expect_eq("APB word is collar 0", w[GEO_WIDTH_LSB+:8], 8);

    // Log overflow with a fault on every read of collar 3
    add_fault(3, addr_fault(F_AF_NONE, 0, 0));
    for (int r = 1; r < 40; r++) add_fault(3, cell_fault(F_SA1, mk_cell(CELL_MAIN, r, 0)));
    run(MMODE_MARCH, 64, BG_SOLID, 1, cycles);
    rd(MB_STATUS, w);
    expect_eq("log full", w[ST_LOG_COUNT_LSB+:6], MLOG_DEPTH);
    rd(MB_LOG_OVF, w);
    if (w == 0) fail_check("no overflow counted");
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    rd(MB_LOG_OVF, w);
    expect_eq("overflow cleared", w, 0);
    rd(MB_STATUS, w);
    expect_eq("log cleared", w[ST_LOG_COUNT_LSB+:6], 0);
  endtask

  // Reset of the controller alone, then of the collars alone, in mid-run
  task automatic test_reset();
    elem_t el[$];
    logic [31:0] w;
    logic [31:0] r;
    bit e;
    longint cycles;
    rb_spare_t sp;

    alg_march_c(el);
    load_alg(el);
    wr(MB_MODE, 32'(MMODE_ANALYSE));
    wr(MB_DEPTH, 1024);
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    tick(3000);
    @(negedge clk);
    rst_ctrl_n = 1'b0;
    tick(3);
    @(negedge clk);
    rst_ctrl_n = 1'b1;

    // An access in the first cycle after reset
    reg_xfer(1'b0, MB_DEPTH, '0, r, e);
    expect_eq("DEPTH after controller reset", r, 64);
    expect_eq("no error after controller reset", e, 0);
    expect_eq("done after controller reset", done, 0);
    readback(1, RB_STATUS, w);
    expect_eq("collar left test after controller reset", w[CST_TEST_BIT], 0);

    // Content is unknown after the cut run, so the next one starts with writes
    alg_march_c(el);
    load_alg(el);
    run(MMODE_ANALYSE, 1024, BG_CHECKERBOARD, 1, cycles);
    check_done(1'b0, "after controller reset");

    // Collars alone: repair is lost and the rest of the run reports nothing
    set_spare(2, 1'b0, 0, SPARE_USED, ORIGIN_FUSE, 12);
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    tick(2000);
    @(negedge clk);
    rst_col_n = 1'b0;
    tick(2);
    @(negedge clk);
    rst_col_n = 1'b1;
    while (!done) @(posedge clk);
    check_done(1'b1, "collar reset");
    rd(MB_STATUS, w);
    expect_eq("collar reset makes the pass late", w[ST_LATE_BIT], 1);
    rd(MB_LATE_MASK, w);
    expect_eq("every reset collar late", w, 32'((1 << NCOL) - 1));
    readback(2, RB_SPARE_ROW0, w);
    sp = rb_spare_t'(w);
    expect_eq("spare freed by collar reset", sp.state, SPARE_FREE);
    readback(2, RB_STATUS, w);
    expect_eq("collar out of test after reset", w[CST_TEST_BIT], 0);
    run(MMODE_ANALYSE, 1024, BG_CHECKERBOARD, 1, cycles);
    check_done(1'b0, "after collar reset");
  endtask

  // ===========================================================================
  // Memory select and scheduler port
  // ===========================================================================
  localparam int RB_WORDS = 9;  // RB_STATUS to RB_FIRST_BITS

  logic [31:0] kept_rb [NCOL][RB_WORDS];
  fault_mem    kept_mem [NCOL];
  longint      kept_ops [NCOL];

  function automatic int ops_per_addr(elem_t el[$]);
    int n;
    n = 0;
    foreach (el[e]) n += el[e].nops;
    return n;
  endfunction

  function automatic int swept(int k, int depth);
    return (depth < C_DEPTH[k]) ? depth : C_DEPTH[k];
  endfunction

  task automatic hist_clear();
    ready_hist.delete();
    ext_ready_hist.delete();
    mop_hist.delete();
  endtask

  // Read-back words, SRAM content and SRAM access counts of every collar
  task automatic keep_state();
    for (int k = 0; k < NCOL; k++) begin
      fault_mem s;
      for (int i = 0; i < RB_WORDS; i++) readback(k, rb_index_e'(i), kept_rb[k][i]);
      s           = sram(k);
      kept_mem[k] = new(1, 1, 0);
      kept_mem[k].main = s.main;
      kept_mem[k].srow = s.srow;
      kept_mem[k].scol = s.scol;
      kept_ops[k] = sram_ops(k);
    end
  endtask

  // Every unselected collar reads back, holds and counts exactly as kept
  task automatic expect_kept(logic [31:0] sel, string what);
    for (int k = 0; k < NCOL; k++) begin
      fault_mem s;
      logic [31:0] w;
      int diffs;
      if (sel[k]) continue;
      expect_eq($sformatf("%s: unselected collar %0d SRAM accesses", what, k),
                sram_ops(k) - kept_ops[k], 0);
      for (int i = 0; i < RB_WORDS; i++) begin
        readback(k, rb_index_e'(i), w);
        expect_eq($sformatf("%s: unselected collar %0d read-back word %0d", what, k, i), w,
                  kept_rb[k][i]);
      end
      s     = sram(k);
      diffs = 0;
      for (int a = 0; a < C_DEPTH[k]; a++) if (s.main[a] !== kept_mem[k].main[a]) diffs++;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) if (s.srow[i] !== kept_mem[k].srow[i]) diffs++;
      for (int j = 0; j < MAX_SPARE_COLS; j++) if (s.scol[j] !== kept_mem[k].scol[j]) diffs++;
      expect_eq($sformatf("%s: unselected collar %0d words changed", what, k), diffs, 0);
    end
  endtask

  // Every selected collar sees each operation of every pass at its own depth
  task automatic expect_swept(logic [31:0] sel, int per_addr, int depth, int passes, string what);
    for (int k = 0; k < NCOL; k++) begin
      if (!sel[k]) continue;
      expect_eq($sformatf("%s: selected collar %0d SRAM accesses", what, k),
                sram_ops(k) - kept_ops[k], passes * per_addr * swept(k, depth));
    end
  endtask

  // Repair of the reference taken from the collar's spare words
  task automatic sync_repair(int k);
    rb_spare_t sp;
    ref_rep[k] = no_repair();
    for (int i = 0; i < C_SROWS[k]; i++) begin
      read_spare(k, 1'b0, i, sp);
      ref_rep[k].srow_en[i]   = (sp.state == SPARE_USED);
      ref_rep[k].srow_addr[i] = int'(sp.target);
    end
    for (int j = 0; j < C_SCOLS[k]; j++) begin
      read_spare(k, 1'b1, j, sp);
      ref_rep[k].scol_en[j]  = (sp.state == SPARE_USED);
      ref_rep[k].scol_bit[j] = int'(sp.target);
    end
  endtask

  // A fault that any of the bench's algorithms finds within the swept depth
  task automatic plant_fault(int k, int depth);
    cell_t c;
    c = mk_cell(CELL_MAIN, $urandom_range(0, swept(k, depth) - 1), $urandom_range(0, C_WIDTH[k] - 1));
    case ($urandom_range(0, 3))
      0:       add_fault(k, cell_fault(F_SA0, c));
      1:       add_fault(k, cell_fault(F_SA1, c));
      2:       add_fault(k, cell_fault(F_TF_UP, c));
      default: add_fault(k, cell_fault(F_TF_DOWN, c));
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Starts, ends and the op-bus record
  // ---------------------------------------------------------------------------
  // Take at the first cycle with ready high; t is the take cycle
  task automatic sched_start(logic [31:0] mask, output longint t, input bit with_abort = 1'b0);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!sched_ready) begin
      @(negedge clk);
      waited++;
      if (waited > 200000) begin
        $display("FAIL %s: start ready never rose", test_name);
        $fatal(1, "start ready");
      end
    end
    t           = cycle;
    sched_valid = 1'b1;
    sched_mask  = mask;
    sched_abort = with_abort;
    @(negedge clk);
    sched_valid = 1'b0;
    sched_abort = 1'b0;
    sched_mask  = $urandom;
    if (take_cycles.size() == 0 || take_cycles[$] != t) begin
      fail_check($sformatf("start with valid and ready in cycle %0d not taken", t));
    end
  endtask

  task automatic direct_start(output longint v);
    wr(MB_CTRL, 32'(1) << CTRL_START_BIT);
    v = last_req_cycle;
  endtask

  // Done cycle of the first run that ends after cycle after
  task automatic wait_end(longint after, output longint e);
    int waited;
    waited = 0;
    while (done_rises.size() == 0 || done_rises[$] <= after) begin
      @(negedge clk);
      waited++;
      if (waited > 1000000) begin
        $display("FAIL %s: run never ended", test_name);
        $fatal(1, "run end");
      end
    end
    e = done_rises[$];
  endtask

  // Exactly one end report since ends_before, in the done cycle e
  task automatic expect_end(int ends_before, longint e, eng_end_e result, string what);
    tick(8);
    expect_eq({what, ": end reports"}, end_cycles.size() - ends_before, 1);
    if (end_cycles.size() > ends_before) begin
      expect_eq({what, ": end report cycle"}, end_cycles[ends_before], e);
      expect_eq({what, ": end result"}, end_results[ends_before], result);
    end
  endtask

  task automatic expect_no_end(int ends_before, string what);
    tick(8);
    expect_eq({what, ": end reports"}, end_cycles.size() - ends_before, 0);
  endtask

  // Waits until the monitor has sampled cycle to, because a posedge wait can
  // resume ahead of the monitor in the same time step
  task automatic expect_ready(longint from, longint to, bit value, string what);
    @(negedge clk);
    while (cycle <= to) @(negedge clk);
    for (longint c = from; c <= to; c++) begin
      if (!ready_hist.exists(c) || ready_hist[c] != value) begin
        fail_check($sformatf("%s: start ready not %0b in cycle %0d", what, value, c));
        return;
      end
    end
  endtask

  function automatic bit cmd_is(longint c, mcmd_e cmd, bit bcast, int collar);
    mop_t m;
    if (!mop_hist.exists(c)) return 1'b0;
    m = mop_hist[c];
    if (m.cmd != cmd) return 1'b0;
    if (cmd == MCMD_NOP) return 1'b1;
    return (m.bcast == bcast) && (bcast || (int'(m.collar) == collar));
  endfunction

  function automatic int count_cmd(longint from, longint to, mcmd_e cmd);
    int n;
    n = 0;
    for (longint c = from; c <= to; c++) if (mop_hist.exists(c) && mop_hist[c].cmd == cmd) n++;
    return n;
  endfunction

  task automatic expect_cmd(longint c, mcmd_e cmd, bit bcast, int collar, string what,
                            ref bit ok);
    mop_t m;
    if (!ok) return;
    if (!cmd_is(c, cmd, bcast, collar)) begin
      m  = mop_hist.exists(c) ? mop_hist[c] : '0;
      ok = 1'b0;
      fail_check($sformatf("%s: cycle %0d carries command %0d bcast %0d collar %0d, expected %0d bcast %0d collar %0d",
                           what, c, m.cmd, m.bcast, m.collar, cmd, bcast, collar));
    end
  endtask

  // Commands of one run from its start in cycle t to its done cycle e: the
  // opening that the selection gives, the sweeps of every pass, one APPLY
  // per selected collar before each later pass, and nothing after the last
  // RUN_END
  task automatic check_commands(longint t, longint e, logic [31:0] mask, mbist_mode_e mode,
                                int per_addr, int depth, int passes, string what);
    longint c;
    bit ok;
    ok = 1'b1;
    for (c = t; c < t + 2; c++) expect_cmd(c, MCMD_NOP, 1'b0, 0, {what, " before the run"}, ok);
    c = t + 2;
    if (mask != '1) begin
      expect_cmd(c, MCMD_ABORT, 1'b1, 0, {what, " opening ABORT"}, ok);
      c++;
    end
    for (int p = 0; p < passes && ok; p++) begin
      if (p > 0) begin
        while (c < e && cmd_is(c, MCMD_NOP, 1'b0, 0)) c++;
        if (mask == '1) begin
          expect_cmd(c, MCMD_APPLY, 1'b1, 0, {what, " APPLY"}, ok);
          c++;
        end else begin
          for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
            if (!mask[k]) continue;
            expect_cmd(c, MCMD_APPLY, 1'b0, k, $sformatf("%s APPLY to collar %0d", what, k), ok);
            c++;
          end
        end
        while (c < e && cmd_is(c, MCMD_NOP, 1'b0, 0)) c++;
      end
      if (mask == '1) begin
        expect_cmd(c, MCMD_RUN_START, 1'b1, 0, {what, " RUN_START"}, ok);
        if (ok && (mop_hist[c].arg[1:0] != 2'(mode) || mop_hist[c].arg[RUN_ARG_RETEST_BIT] != (p > 0))) begin
          fail_check($sformatf("%s: RUN_START argument 0x%0h in pass %0d", what, mop_hist[c].arg, p));
        end
        c++;
      end else if (mask == '0) begin
        expect_cmd(c, MCMD_NOP, 1'b0, 0, {what, " NOP in place of RUN_START"}, ok);
        c++;
      end else begin
        for (int k = 0; k < COLLARS_PER_MBIST; k++) begin
          if (!mask[k]) continue;
          expect_cmd(c, MCMD_RUN_START, 1'b0, k, $sformatf("%s RUN_START to collar %0d", what, k), ok);
          if (ok && (mop_hist[c].arg[1:0] != 2'(mode) || mop_hist[c].arg[RUN_ARG_RETEST_BIT] != (p > 0))) begin
            fail_check($sformatf("%s: RUN_START argument 0x%0h in pass %0d", what, mop_hist[c].arg, p));
          end
          c++;
        end
      end
      for (int i = 0; i < per_addr * depth && ok; i++) begin
        if (!cmd_is(c, MCMD_WRITE, 1'b1, 0) && !cmd_is(c, MCMD_READ, 1'b1, 0)) begin
          ok = 1'b0;
          fail_check($sformatf("%s: operation %0d of pass %0d not a broadcast WRITE or READ in cycle %0d",
                               what, i, p, c));
        end
        c++;
      end
      expect_cmd(c, MCMD_RUN_END, 1'b1, 0, {what, " RUN_END"}, ok);
      c++;
    end
    for (; c <= e && ok; c++) expect_cmd(c, MCMD_NOP, 1'b0, 0, {what, " after the last RUN_END"}, ok);
  endtask

  task automatic setup_run(mbist_mode_e mode, int depth, background_e bg, int passes);
    wr(MB_MODE, 32'(mode));
    wr(MB_DEPTH, 32'(depth));
    wr(MB_BG, 32'(bg));
    wr(MB_PASSES, 32'(passes));
  endtask

  // A mask with selected and unselected collars on the bench, never all ones
  function automatic logic [31:0] random_mask();
    logic [31:0] m;
    do begin
      m = $urandom;
    end while (m[NCOL-1:0] == '0 || m[NCOL-1:0] == '1);
    return m;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory select: one analysis on every collar, then one on a random mask
  // ---------------------------------------------------------------------------
  task automatic test_memsel(bit scheduled);
    elem_t el[$];
    log_t exp[$];
    int first[$];
    logic [31:0] mask;
    logic [31:0] w;
    int alg;
    int depth;
    int per_addr;
    int sel_count;
    int ends;
    background_e bg;
    longint v0;
    longint e0;
    longint v1;
    longint e1;
    string what;

    mask      = random_mask();
    sel_count = $countones(mask);
    alg       = $urandom_range(0, 2);
    depth     = 64 << $urandom_range(0, 4);
    bg        = background_e'($urandom_range(0, 3));
    if (alg == 0) alg_march_c(el);
    else if (alg == 1) alg_march_a(el);
    else alg_march_y(el);
    per_addr = ops_per_addr(el);
    what     = scheduled ? "scheduled partial run" : "direct partial run";
    $display("INFO %s: mask 0x%08h (%0d selected) algorithm %0d depth %0d background %0d", test_name,
             mask, sel_count, alg, depth, bg);

    // Every collar selected, with faults in each
    for (int k = 0; k < NCOL; k++) repeat ($urandom_range(1, 3)) plant_fault(k, depth);
    load_alg(el);
    setup_run(MMODE_ANALYSE, depth, bg, 1);
    rd(MB_MEM_SEL, w);
    expect_eq("MEM_SEL reset value", w, 32'hFFFF_FFFF);
    keep_state();
    hist_on = 1'b1;
    ends    = end_cycles.size();
    direct_start(v0);
    wait_end(v0, e0);
    ref_pass(el, depth, bg, 0, exp, first);
    check_done(exp.size() != 0, "full selection");
    check_log(exp, first);
    check_commands(v0, e0, '1, MMODE_ANALYSE, per_addr, depth, 1, "full selection");
    expect_swept('1, per_addr, depth, 1, "full selection");
    expect_no_end(ends, "direct run");

    // Soft repair from the analysers, then fresh faults everywhere so that a
    // run reaching an unselected collar would change it
    wr(MB_CTRL, 32'(1) << CTRL_APPLY_BIT);
    tick(4);
    for (int k = 0; k < NCOL; k++) sync_repair(k);
    for (int k = 0; k < NCOL; k++) repeat (2) plant_fault(k, depth);
    keep_state();
    hist_clear();

    // The same analysis on the mask
    ends = end_cycles.size();
    if (scheduled) begin
      sched_start(mask, v1);
    end else begin
      wr(MB_MEM_SEL, mask);
      direct_start(v1);
    end
    wait_end(v1, e1);
    exp = {};
    ref_pass(el, depth, bg, 0, exp, first, mask);
    check_done(exp.size() != 0, what);
    if (scheduled) expect_end(ends, e1, (exp.size() != 0) ? ENG_FAIL : ENG_PASS, what);
    else expect_no_end(ends, what);
    rd(MB_MEM_SEL, w);
    expect_eq({what, ": MEM_SEL"}, w, mask);
    check_log(exp, first, mask);
    rd(MB_LATE_MASK, w);
    expect_eq({what, ": LATE_MASK"}, w, 0);
    check_commands(v1, e1, mask, MMODE_ANALYSE, per_addr, depth, 1, what);
    expect_swept(mask, per_addr, depth, 1, what);
    expect_kept(mask, what);
    expect_eq({what, ": cycles beyond the full selection"}, (e1 - v1) - (e0 - v0), sel_count);
    $display("INFO %s: full selection %0d cycles, partial %0d cycles", test_name, e0 - v0, e1 - v1);
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Memory select in a repair run: APPLY reaches the selected collars only
  // ---------------------------------------------------------------------------
  task automatic test_memsel_repair(bit scheduled);
    elem_t el[$];
    log_t exp[$];
    int first[$];
    int none[$];
    logic [31:0] mask;
    logic [31:0] w;
    int per_addr;
    int sel_count;
    int ends;
    longint v0;
    longint e0;
    longint v1;
    longint e1;
    longint v2;
    longint e2;
    string what;
    localparam int DEPTH = 512;

    // Collars 1 and 2 selected, with absent collars above the bench
    mask      = {$urandom} & ~32'(2 ** NCOL - 1);
    mask[1]   = 1'b1;
    mask[2]   = 1'b1;
    sel_count = $countones(mask);
    what      = scheduled ? "scheduled repair on the mask" : "direct repair on the mask";
    $display("INFO %s: mask 0x%08h (%0d selected)", test_name, mask, sel_count);
    alg_march_c(el);
    load_alg(el);
    per_addr = ops_per_addr(el);
    hist_on  = 1'b1;

    // Every collar selected: pass 0 fails on collar 1, APPLY, clean pass 1
    add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 40, 5)));
    setup_run(MMODE_REPAIR, DEPTH, BG_SOLID, 2);
    keep_state();
    direct_start(v0);
    wait_end(v0, e0);
    check_done(1'b0, "full-selection repair");
    rd(MB_STATUS, w);
    expect_eq("full-selection repair passes", w[ST_PASS_LSB+:PASS_W], 1);
    ref_pass(el, DEPTH, BG_SOLID, 0, exp, first);
    sync_repair(1);
    ref_pass(el, DEPTH, BG_SOLID, 1, exp, first);
    check_log(exp, none);
    check_commands(v0, e0, '1, MMODE_REPAIR, per_addr, DEPTH, 2, "full-selection repair");
    expect_swept('1, per_addr, DEPTH, 2, "full-selection repair");

    // Every collar analysed with one new fault, the verdicts left unmerged
    for (int k = 0; k < NCOL; k++) begin
      add_fault(k, cell_fault(F_SA1, mk_cell(CELL_MAIN, 3 + 7 * k, k + 1)));
    end
    setup_run(MMODE_ANALYSE, DEPTH, BG_SOLID, 1);
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    direct_start(v1);
    wait_end(v1, e1);
    exp = {};
    ref_pass(el, DEPTH, BG_SOLID, 0, exp, first);
    check_done(1'b1, "analysis before the masked repair");
    check_log(exp, first);

    // Repair on the mask: APPLY only to collars 1 and 2, the others keep
    // their unmerged verdicts and repair registers
    for (int k = 0; k < NCOL; k++) if (!mask[k]) plant_fault(k, DEPTH);
    setup_run(MMODE_REPAIR, DEPTH, BG_SOLID, 2);
    keep_state();
    hist_clear();
    ends = end_cycles.size();
    if (scheduled) begin
      sched_start(mask, v2);
    end else begin
      wr(MB_MEM_SEL, mask);
      direct_start(v2);
    end
    wait_end(v2, e2);
    check_done(1'b0, what);
    if (scheduled) expect_end(ends, e2, ENG_PASS, what);
    else expect_no_end(ends, what);
    rd(MB_STATUS, w);
    expect_eq({what, ": passes"}, w[ST_PASS_LSB+:PASS_W], 1);
    exp = {};
    ref_pass(el, DEPTH, BG_SOLID, 0, exp, first, mask);
    sync_repair(1);
    sync_repair(2);
    ref_pass(el, DEPTH, BG_SOLID, 1, exp, first, mask);
    check_log(exp, none, mask);
    for (int k = 1; k <= 2; k++) begin
      readback(k, RB_STATUS, w);
      expect_eq($sformatf("%s: collar %0d clean", what, k), w[CST_FAIL_BIT], 0);
      expect_eq($sformatf("%s: collar %0d repair checked", what, k), w[CST_UNCHECKED_BIT], 0);
    end
    check_commands(v2, e2, mask, MMODE_REPAIR, per_addr, DEPTH, 2, what);
    expect_swept(mask, per_addr, DEPTH, 2, what);
    expect_kept(mask, what);
    expect_eq({what, ": cycles beyond the full selection"}, (e2 - v2) - (e0 - v0),
              1 + 3 * (sel_count - 1));
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // MEM_SEL register and an empty mask
  // ---------------------------------------------------------------------------
  task automatic test_memsel_zero();
    elem_t el[$];
    logic [31:0] w;
    logic [31:0] st;
    logic [31:0] st_after;
    longint t;
    longint e;
    longint n_full;
    int ends;
    int takes;
    mbist_mode_e modes[2] = '{MMODE_MARCH, MMODE_ANALYSE};

    rd(MB_MEM_SEL, w);
    expect_eq("MEM_SEL reset value", w, 32'hFFFF_FFFF);
    repeat (4) begin
      logic [31:0] v;
      v = $urandom;
      wr(MB_MEM_SEL, v);
      rd(MB_MEM_SEL, w);
      expect_eq("MEM_SEL read back", w, v);
    end
    alg_march_c(el);
    load_alg(el);
    setup_run(MMODE_MARCH, 64, BG_SOLID, 1);

    // CTRL start with MEM_SEL zero: refused, nothing issued
    wr(MB_MEM_SEL, 0);
    rd(MB_MEM_SEL, w);
    expect_eq("MEM_SEL zero accepted", w, 0);
    rd(MB_STATUS, st);
    hist_on = 1'b1;
    hist_clear();
    takes = take_cycles.size();
    wr_err(MB_CTRL, 32'(1) << CTRL_START_BIT);
    t = last_req_cycle;
    tick(30);
    expect_eq("commands after a start with MEM_SEL zero", 30 - count_cmd(t, t + 29, MCMD_NOP), 0);
    rd(MB_STATUS, st_after);
    expect_eq("STATUS after a start with MEM_SEL zero", st_after, st);

    // MEM_SEL is an idle register
    wr(MB_MEM_SEL, '1);
    wr(MB_DEPTH, 4096);
    direct_start(t);
    wr_err(MB_MEM_SEL, 32'h0000_0003);
    rd(MB_MEM_SEL, w);
    expect_eq("MEM_SEL unchanged by a write in a run", w, 32'hFFFF_FFFF);
    wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    wait_end(t, e);
    wr(MB_DEPTH, 64);

    // A scheduled start with an empty mask, in both single-pass modes
    foreach (modes[i]) begin
      longint n_zero;
      string what;
      what = $sformatf("empty mask in mode %0d", modes[i]);
      wr(MB_MODE, 32'(modes[i]));
      ends = end_cycles.size();
      sched_start('1, t);
      wait_end(t, e);
      expect_end(ends, e, fail ? ENG_FAIL : ENG_PASS, "full mask");
      n_full = e - t;
      for (int k = 0; k < NCOL; k++) plant_fault(k, 64);
      keep_state();
      hist_clear();
      ends = end_cycles.size();
      sched_start('0, t);
      wait_end(t, e);
      n_zero = e - t;
      expect_end(ends, e, ENG_PASS, what);
      check_done(1'b0, what);
      rd(MB_MEM_SEL, w);
      expect_eq({what, ": MEM_SEL"}, w, 0);
      check_commands(t, e, '0, modes[i], ops_per_addr(el), 64, 1, what);
      expect_kept('0, what);
      // One cycle for the ABORT. Without collars the wait ends as after a
      // report at MOP_FAIL_DELAY, where analysing collars report at 37.
      expect_eq({what, ": cycles beyond the full mask"}, n_zero - n_full,
                (modes[i] == MMODE_MARCH) ? 1 : 1 - (37 - int'(MOP_FAIL_DELAY)));
      $display("INFO %s: %s ends %0d cycles after the take, full mask %0d", test_name, what,
               n_zero, n_full);
    end

    // A controller reset returns MEM_SEL to all ones
    @(negedge clk);
    rst_ctrl_n = 1'b0;
    tick(3);
    @(negedge clk);
    rst_ctrl_n = 1'b1;
    tick(3);
    rd(MB_MEM_SEL, w);
    expect_eq("MEM_SEL after a controller reset", w, 32'hFFFF_FFFF);
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Start ready
  // ---------------------------------------------------------------------------
  task automatic inject(mop_t m, output longint x);
    int n;
    int waited;
    n      = ext_accepts.size();
    waited = 0;
    @(negedge clk);
    ext_valid = 1'b1;
    ext_mop   = m;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 200000) $fatal(1, "injection port never ready");
    end while (ext_accepts.size() == n);
    ext_valid = 1'b0;
    x = ext_accepts[$];
  endtask

  // Raise start valid at the next negedge and hold it until taken
  task automatic hold_valid_until_taken(logic [31:0] mask, output longint t);
    int n;
    int waited;
    n      = take_cycles.size();
    waited = 0;
    @(negedge clk);
    sched_valid = 1'b1;
    sched_mask  = mask;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 200000) begin
        $display("FAIL %s: start never taken", test_name);
        $fatal(1, "take");
      end
    end while (take_cycles.size() == n);
    sched_valid = 1'b0;
    sched_mask  = $urandom;
    t = take_cycles[$];
  endtask

  task automatic test_sched_ready();
    elem_t el[$];
    mop_t m;
    longint v;
    longint t;
    longint e;
    longint r;
    longint a;
    longint x;
    logic [31:0] w;
    int ends;

    alg_march_c(el);
    load_alg(el);
    setup_run(MMODE_MARCH, 64, BG_SOLID, 1);
    hist_on = 1'b1;

    // After a controller reset: low, then high in the second cycle
    @(negedge clk);
    rst_ctrl_n = 1'b0;
    tick(3);
    @(negedge clk);
    rst_ctrl_n = 1'b1;
    v = cycle;
    tick(40);
    expect_ready(v, v + 1, 1'b0, "after reset");
    expect_ready(v + 2, v + 38, 1'b1, "idle after reset");
    expect_eq("takes with valid low", take_cycles.size(), 0);
    expect_eq("sweeps with valid low", count_cmd(v, v + 38, MCMD_WRITE) + count_cmd(v, v + 38, MCMD_RUN_START), 0);
    setup_run(MMODE_MARCH, 64, BG_SOLID, 1);

    // Fuse hold: ready follows it in the same cycle
    @(negedge clk);
    hold = 1'b1;
    v = cycle;
    tick(3);
    @(negedge clk);
    sched_valid = 1'b1;
    sched_mask  = '1;
    tick(10);
    @(negedge clk);
    hold = 1'b0;
    r = cycle;
    @(negedge clk);
    sched_valid = 1'b0;
    expect_ready(v, r - 1, 1'b0, "fuse hold");
    expect_eq("take as the hold falls", take_cycles[$], r);
    ends = end_cycles.size();
    t = take_cycles[$];
    wait_end(t, e);
    expect_end(ends, e, ENG_PASS, "run after the hold");
    tick(3);
    expect_ready(t + 1, e, 1'b0, "scheduled run");
    expect_ready(e + 1, e + 3, 1'b1, "after the scheduled run");

    // Lock: the same
    @(negedge clk);
    lock = 1'b1;
    v = cycle;
    tick(3);
    @(negedge clk);
    sched_valid = 1'b1;
    sched_mask  = '1;
    tick(10);
    @(negedge clk);
    lock = 1'b0;
    r = cycle;
    @(negedge clk);
    sched_valid = 1'b0;
    expect_ready(v, r - 1, 1'b0, "lock");
    expect_eq("take as the lock falls", take_cycles[$], r);
    t = take_cycles[$];
    wait_end(t, e);
    tick(3);

    // A direct run holds ready low to its end and reports nothing
    ends = end_cycles.size();
    direct_start(v);
    hold_valid_until_taken('1, t);
    wait_end(v, e);
    expect_ready(v + 1, e, 1'b0, "direct run");
    expect_eq("take after the direct run", t, e + 1);
    wait_end(t, e);
    expect_end(ends, e, ENG_PASS, "run queued behind a direct run");
    tick(3);

    // A register read-back holds ready low until it is answered
    wr(MB_RB_SEL, (32'd1 << RBSEL_COLLAR_LSB) | 32'(RB_GEOMETRY));
    r = last_req_cycle;
    a = last_rsp_cycle;
    tick(4);
    expect_ready(r + 1, a, 1'b0, "RB_SEL read-back");
    expect_ready(a + 2, a + 3, 1'b1, "after the RB_SEL read-back");
    $display("INFO %s: RB_SEL in cycle %0d, answer %0d, ready %0b %0b after it", test_name, r, a,
             ready_hist[a + 1], ready_hist[a + 2]);
    fork
      wr(MB_RB_SEL, (32'd2 << RBSEL_COLLAR_LSB) | 32'(RB_GEOMETRY));
      begin
        @(negedge clk);
        hold_valid_until_taken('1, t);
      end
    join
    if (t <= last_rsp_cycle) fail_check($sformatf("start taken in cycle %0d during the read-back answered in %0d",
                                                  t, last_rsp_cycle));
    wait_end(t, e);
    tick(3);

    // An injected READBACK holds it low until its word is delivered
    m        = '0;
    m.cmd    = MCMD_READBACK;
    m.collar = 5'd3;
    m.arg    = 16'(RB_GEOMETRY);
    inject(m, x);
    while (ext_answers.size() == 0 || ext_answers[$] <= x) @(negedge clk);
    a = ext_answers[$];
    tick(4);
    expect_ready(x + 1, a, 1'b0, "injected READBACK");
    expect_ready(a + 2, a + 3, 1'b1, "after the injected READBACK");
    fork
      inject(m, x);
      hold_valid_until_taken('1, t);
    join
    while (ext_answers.size() == 0 || ext_answers[$] <= x) @(negedge clk);
    if (t > x && t <= ext_answers[$]) begin
      fail_check($sformatf("start taken in cycle %0d during the injected read-back", t));
    end
    wait_end(t, e);
    tick(3);

    // CTRL apply and clear soft repair lower it in the next cycle
    wr(MB_CTRL, 32'(1) << CTRL_APPLY_BIT);
    r = last_req_cycle;
    tick(6);
    expect_ready(r + 1, r + 1, 1'b0, "CTRL apply");
    expect_ready(r + 4, r + 5, 1'b1, "after CTRL apply");
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
    r = last_req_cycle;
    tick(6);
    expect_ready(r + 1, r + 1, 1'b0, "CTRL clear soft repair");
    expect_ready(r + 4, r + 5, 1'b1, "after CTRL clear soft repair");

    // Valid held while ready is low is taken the cycle ready rises
    rd(MB_STATUS, w);
    expect_eq("no run left over", w[ST_RUNNING_BIT], 0);
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // End reports: results, aborts and their cycles
  // ---------------------------------------------------------------------------
  task automatic abort_at(longint c);
    @(negedge clk);
    while (cycle < c) @(negedge clk);
    if (cycle != c) fail_check($sformatf("abort pulse meant for cycle %0d came in %0d", c, cycle));
    sched_abort = 1'b1;
    @(negedge clk);
    sched_abort = 1'b0;
  endtask

  task automatic test_sched_end();
    elem_t el[$];
    logic [31:0] w;
    longint t;
    longint e;
    longint v;
    longint c;
    longint n_pass;
    longint n_direct;
    int ends;
    int ops0;

    alg_march_c(el);
    load_alg(el);
    setup_run(MMODE_MARCH, 64, BG_SOLID, 1);
    hist_on = 1'b1;

    // Pass, and the same run started directly: same length, no report
    ends = end_cycles.size();
    sched_start('1, t);
    wait_end(t, e);
    expect_end(ends, e, ENG_PASS, "clean run");
    check_done(1'b0, "clean run");
    check_commands(t, e, '1, MMODE_MARCH, ops_per_addr(el), 64, 1, "scheduled full mask");
    n_pass = e - t;
    ends = end_cycles.size();
    direct_start(v);
    wait_end(v, e);
    expect_no_end(ends, "direct run");
    n_direct = e - v;
    expect_eq("scheduled and direct run lengths", n_pass, n_direct);

    // Fail in a selected collar; a fault in an unselected one changes nothing
    add_fault(3, cell_fault(F_SA1, mk_cell(CELL_MAIN, 9, 2)));
    ends = end_cycles.size();
    sched_start(32'hFFFF_FFF7, t);
    wait_end(t, e);
    expect_end(ends, e, ENG_PASS, "fault in an unselected collar");
    ends = end_cycles.size();
    sched_start('1, t);
    wait_end(t, e);
    expect_end(ends, e, ENG_FAIL, "failing run");
    check_done(1'b1, "failing run");
    expect_eq("failing run length", e - t, n_pass);

    // A late pass fails
    wr(MB_MODE, 32'(MMODE_ANALYSE));
    ends = end_cycles.size();
    sched_start('1, t);
    wait_mop(MCMD_RUN_END);
    force mfail[2] = 1'b0;
    tick(70);
    release mfail[2];
    wait_end(t, e);
    expect_end(ends, e, ENG_FAIL, "late pass");
    rd(MB_STATUS, w);
    expect_eq("late pass status", w[ST_LATE_BIT], 1);
    wr(MB_MODE, 32'(MMODE_MARCH));

    // Scheduler abort in mid-run
    ends = end_cycles.size();
    sched_start('1, t);
    c = t + $urandom_range(5, n_pass - 10);
    abort_at(c);
    wait_end(t, e);
    expect_end(ends, e, ENG_ABORTED, "abort in mid-run");
    expect_eq("abort in mid-run: done cycle", e, c + 3);
    expect_eq("abort in mid-run: ABORT cycle", cmd_is(c + 2, MCMD_ABORT, 1'b1, 0), 1);
    rd(MB_STATUS, w);
    expect_eq("abort in mid-run: aborted", w[ST_ABORTED_BIT], 1);
    expect_eq("abort in mid-run: fail", w[ST_FAIL_BIT], 1);

    // Abort in the take cycle: only the ABORT reaches the collars
    keep_state();
    hist_clear();
    ends = end_cycles.size();
    sched_start('1, t, 1'b1);
    wait_end(t, e);
    expect_end(ends, e, ENG_ABORTED, "abort in the take cycle");
    expect_eq("abort in the take cycle: done cycle", e, t + 3);
    expect_eq("abort in the take cycle: ABORT cycle", cmd_is(t + 2, MCMD_ABORT, 1'b1, 0), 1);
    expect_eq("abort in the take cycle: RUN_START", count_cmd(t, e + 5, MCMD_RUN_START), 0);
    expect_kept('0, "abort in the take cycle");

    // Aborts around the natural end: cycle E-k of a failing run of known length
    for (int k = 5; k >= -1; k--) begin
      string what;
      what = $sformatf("abort %0d cycles before the natural end", k);
      ends = end_cycles.size();
      sched_start('1, t);
      c = t + n_pass - k;
      abort_at(c);
      wait_end(t, e);
      if (k >= 3) begin
        expect_end(ends, e, ENG_ABORTED, what);
        expect_eq({what, ": done cycle"}, e, c + 3);
      end else begin
        expect_end(ends, e, ENG_FAIL, what);
        expect_eq({what, ": done cycle"}, e, t + n_pass);
        rd(MB_STATUS, w);
        expect_eq({what, ": not aborted"}, w[ST_ABORTED_BIT], 0);
      end
    end

    // CTRL abort of a scheduled run
    ends = end_cycles.size();
    sched_start('1, t);
    tick($urandom_range(5, 200));
    wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    c = last_req_cycle;
    wait_end(t, e);
    expect_end(ends, e, ENG_ABORTED, "CTRL abort");
    expect_eq("CTRL abort: done cycle", e, c + 3);

    // Lock in a scheduled run
    ends = end_cycles.size();
    sched_start('1, t);
    tick($urandom_range(5, 200));
    @(negedge clk);
    lock = 1'b1;
    wait_end(t, e);
    @(negedge clk);
    lock = 1'b0;
    expect_end(ends, e, ENG_ABORTED, "lock");

    // Scheduler abort in a direct run is ignored
    ends = end_cycles.size();
    direct_start(v);
    abort_at(v + 20);
    abort_at(v + 300);
    wait_end(v, e);
    expect_no_end(ends, "scheduler abort in a direct run");
    expect_eq("direct run with scheduler aborts: length", e - v, n_direct);
    rd(MB_STATUS, w);
    expect_eq("direct run with scheduler aborts: aborted", w[ST_ABORTED_BIT], 0);

    // Scheduler abort while idle does nothing
    hist_clear();
    rd(MB_STATUS, w);
    abort_at(cycle + 3);
    tick(10);
    expect_eq("idle scheduler abort: commands", count_cmd(cycle - 12, cycle - 1, MCMD_ABORT), 0);
    begin
      logic [31:0] w2;
      rd(MB_STATUS, w2);
      expect_eq("idle scheduler abort: STATUS", w2, w);
    end

    // Controller reset in a scheduled run: no done and no report
    ends = end_cycles.size();
    sched_start('1, t);
    tick(100);
    @(negedge clk);
    rst_ctrl_n = 1'b0;
    tick(3);
    @(negedge clk);
    rst_ctrl_n = 1'b1;
    tick(200);
    expect_eq("controller reset: end reports", end_cycles.size() - ends, 0);
    expect_eq("controller reset: done", done, 0);
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Ownership: refused writes while owned, accepted when not
  // ---------------------------------------------------------------------------
  task automatic reg_try(bit write, logic [7:0] off, logic [31:0] wdata, output bit err,
                         output logic [31:0] rdata);
    reg_xfer(write, off, wdata, rdata, err);
  endtask

  task automatic test_sched_own();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    logic [31:0] w;
    logic [31:0] st0;
    logic [31:0] sel0;
    logic [31:0] data0;
    logic [31:0] spare_row [4];
    logic [31:0] spare_after;
    logic [31:0] refused [6];
    bit err;
    longint t;
    longint e;
    longint v;
    longint c;
    int ends;
    int takes;
    rb_spare_t sp;

    // A verdict waiting on collar 1, a soft spare on collar 2 and a full log
    alg_march_c(el);
    load_alg(el);
    add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 17, 4)));
    add_fault(3, cell_fault(F_SA1, mk_cell(CELL_MAIN, 2, 0)));
    setup_run(MMODE_ANALYSE, 64, BG_SOLID, 1);
    direct_start(v);
    wait_end(v, e);
    set_spare(2, 1'b0, 0, SPARE_USED, ORIGIN_SOFT, 33);
    readback(0, RB_GEOMETRY, w);
    rd(MB_STATUS, st0);
    rd(MB_RB_SEL, sel0);
    rd(MB_RB_DATA, data0);
    for (int i = 0; i < 4; i++) ext_readback(1, rb_index_e'(int'(RB_SPARE_ROW0) + i), spare_row[i]);

    // Owned: every refused write answers error and changes nothing
    hist_on = 1'b1;
    hist_clear();
    @(negedge clk);
    sched_own = 1'b1;
    v = cycle;
    takes = take_cycles.size();
    refused = '{32'(1) << CTRL_START_BIT, 32'(1) << CTRL_ABORT_BIT, 32'(1) << CTRL_APPLY_BIT,
                32'(1) << CTRL_CLEAR_SOFT_BIT,
                (32'(1) << CTRL_ABORT_BIT) | (32'(1) << CTRL_CLEAR_LOG_BIT),
                (32'(1) << CTRL_START_BIT) | (32'(1) << CTRL_CLEAR_LOG_BIT)};
    foreach (refused[i]) wr_err(MB_CTRL, refused[i]);
    wr_err(MB_RB_SEL, (32'd1 << RBSEL_COLLAR_LSB) | 32'(RB_STATUS));
    tick(20);
    expect_eq("owned: commands issued", count_cmd(v, cycle - 1, MCMD_NOP), cycle - v);
    expect_eq("owned: takes", take_cycles.size(), takes);
    rd(MB_STATUS, w);
    expect_eq("owned: STATUS", w, st0);
    rd(MB_RB_SEL, w);
    expect_eq("owned: RB_SEL", w, sel0);
    rd(MB_RB_DATA, w);
    expect_eq("owned: RB_DATA", w, data0);
    for (int i = 0; i < 4; i++) begin
      ext_readback(1, rb_index_e'(int'(RB_SPARE_ROW0) + i), spare_after);
      expect_eq($sformatf("owned: collar 1 spare row %0d", i), spare_after, spare_row[i]);
    end
    ext_readback(2, RB_SPARE_ROW0, spare_after);
    sp = rb_spare_t'(spare_after);
    expect_eq("owned: soft spare kept", sp.state, SPARE_USED);

    // Other registers and clear log alone keep their rules
    wr(MB_MODE, 32'(MMODE_MARCH));
    wr(MB_MEM_SEL, '1);
    wr(MB_LOG_POP, 1);
    rd(MB_STATUS, w);
    expect_eq("owned: LOG_POP", w[ST_LOG_COUNT_LSB+:6], st0[ST_LOG_COUNT_LSB+:6] - 1);
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT);
    rd(MB_STATUS, w);
    expect_eq("owned: clear log alone", w[ST_LOG_COUNT_LSB+:6], 0);

    // CTRL abort of a run of the batch is refused
    ends = end_cycles.size();
    sched_start('1, t);
    tick(50);
    wr_err(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    wait_end(t, e);
    expect_end(ends, e, ENG_FAIL, "owned run with a refused abort");

    // Ownership falling in a run: the run still reports, and CTRL abort works
    ends = end_cycles.size();
    sched_start('1, t);
    tick(50);
    @(negedge clk);
    sched_own = 1'b0;
    wait_end(t, e);
    expect_end(ends, e, ENG_FAIL, "run after the ownership fell");
    @(negedge clk);
    sched_own = 1'b1;
    ends = end_cycles.size();
    sched_start('1, t);
    tick(50);
    @(negedge clk);
    sched_own = 1'b0;
    wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    c = last_req_cycle;
    wait_end(t, e);
    expect_end(ends, e, ENG_ABORTED, "CTRL abort after the ownership fell");
    expect_eq("CTRL abort after the ownership fell: done cycle", e, c + 3);

    // Not owned: the same writes take effect
    hist_clear();
    wr(MB_CTRL, 32'(1) << CTRL_APPLY_BIT);
    v = last_req_cycle;
    tick(4);
    expect_eq("not owned: APPLY issued", count_cmd(v, v + 3, MCMD_APPLY), 1);
    wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
    v = last_req_cycle;
    tick(4);
    expect_eq("not owned: CLEAR_SOFT issued", count_cmd(v, v + 3, MCMD_CLEAR_SOFT), 1);
    readback(2, RB_SPARE_ROW0, w);
    sp = rb_spare_t'(w);
    expect_eq("not owned: soft spare freed", sp.state, SPARE_FREE);
    expect_eq("not owned: READBACK issued", count_cmd(v, cycle, MCMD_READBACK), 1);
    ends = end_cycles.size();
    direct_start(v);
    wait_end(v, e);
    expect_no_end(ends, "not owned: direct run");
    direct_start(v);
    wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
    wait_end(v, e);
    rd(MB_STATUS, w);
    expect_eq("not owned: CTRL abort", w[ST_ABORTED_BIT], 1);
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Requests in the cycle of a take
  // ---------------------------------------------------------------------------
  typedef struct {
    string       name;
    bit          write;
    logic [7:0]  off;
    logic [31:0] data;
    bit          own;
    bit          exp_err;
  } req_case_t;

  // Take in cycle t together with a register request in the same cycle
  task automatic reg_at_take(bit write, logic [7:0] off, logic [31:0] wdata, logic [31:0] mask,
                             output bit err, output logic [31:0] rdata, output longint t);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!sched_ready) begin
      @(negedge clk);
      if (++waited > 200000) $fatal(1, "start ready never rose");
    end
    t              = cycle;
    sched_valid    = 1'b1;
    sched_mask     = mask;
    reg_valid      = 1'b1;
    reg_req.master = MASTER_APB;
    reg_req.write  = write;
    reg_req.addr   = BASE | 16'(off);
    reg_req.wdata  = wdata;
    reg_req.wstrb  = '1;
    @(negedge clk);
    sched_valid = 1'b0;
    sched_mask  = $urandom;
    reg_valid   = 1'b0;
    waited      = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      if (++waited > 100) $fatal(1, "register answer missing");
    end
    err   = rsp.error;
    rdata = rsp.rdata;
    if (take_cycles.size() == 0 || take_cycles[$] != t) fail_check($sformatf("no take in cycle %0d", t));
  endtask

  task automatic test_sched_collide();
    elem_t el[$];
    logic [31:0] w;
    logic [31:0] status0;
    logic [31:0] mask;
    logic [31:0] rdata;
    bit err;
    longint t;
    longint e;
    longint n_run;
    longint x;
    int ends;
    int per_addr;
    mop_t m;
    rb_spare_t sp;
    req_case_t cases [$];

    alg_march_c(el);
    load_alg(el);
    per_addr = ops_per_addr(el);
    setup_run(MMODE_MARCH, 64, BG_SOLID, 1);
    add_fault(3, cell_fault(F_SA1, mk_cell(CELL_MAIN, 5, 1)));
    mask = 32'h0000_0017;
    hist_on = 1'b1;
    sched_start(mask, t);
    wait_end(t, e);
    n_run = e - t;

    cases.push_back('{"CTRL start", 1'b1, MB_CTRL, 32'(1) << CTRL_START_BIT, 1'b0, 1'b1});
    cases.push_back('{"owned CTRL start", 1'b1, MB_CTRL, 32'(1) << CTRL_START_BIT, 1'b1, 1'b1});
    cases.push_back('{"CTRL apply", 1'b1, MB_CTRL, 32'(1) << CTRL_APPLY_BIT, 1'b0, 1'b1});
    cases.push_back('{"CTRL clear soft repair", 1'b1, MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT, 1'b0, 1'b1});
    cases.push_back('{"RB_SEL", 1'b1, MB_RB_SEL, (32'd1 << RBSEL_COLLAR_LSB) | 32'(RB_STATUS), 1'b0, 1'b1});
    cases.push_back('{"owned CTRL abort", 1'b1, MB_CTRL, 32'(1) << CTRL_ABORT_BIT, 1'b1, 1'b1});
    cases.push_back('{"MODE", 1'b1, MB_MODE, 32'(MMODE_ANALYSE), 1'b0, 1'b1});
    cases.push_back('{"MEM_SEL", 1'b1, MB_MEM_SEL, 32'h0000_0001, 1'b0, 1'b1});
    cases.push_back('{"UCODE0", 1'b1, MB_UCODE0, 32'h0, 1'b0, 1'b1});
    cases.push_back('{"DEPTH", 1'b1, MB_DEPTH, 32'd128, 1'b0, 1'b1});
    cases.push_back('{"LOG_POP", 1'b1, MB_LOG_POP, 32'd1, 1'b0, 1'b0});
    cases.push_back('{"CTRL clear log", 1'b1, MB_CTRL, 32'(1) << CTRL_CLEAR_LOG_BIT, 1'b0, 1'b0});
    cases.push_back('{"STATUS read", 1'b0, MB_STATUS, 32'h0, 1'b0, 1'b0});
    cases.push_back('{"MEM_SEL read", 1'b0, MB_MEM_SEL, 32'h0, 1'b0, 1'b0});

    foreach (cases[i]) begin
      string what;
      logic [31:0] mode0;
      logic [31:0] depth0;
      logic [31:0] ucode0;
      what = {cases[i].name, " in the take cycle"};

      // A failing full run fills the log and leaves done and fail set
      wr(MB_MEM_SEL, '1);
      direct_start(t);
      wait_end(t, e);
      rd(MB_STATUS, status0);
      rd(MB_RB_SEL, w);
      rd(MB_MODE, mode0);
      rd(MB_DEPTH, depth0);
      rd(MB_UCODE0, ucode0);
      hist_clear();
      @(negedge clk);
      sched_own = cases[i].own;
      ends = end_cycles.size();
      reg_at_take(cases[i].write, cases[i].off, cases[i].data, mask, err, rdata, t);
      expect_eq({what, ": error"}, err, cases[i].exp_err);
      wait_end(t, e);
      @(negedge clk);
      sched_own = 1'b0;
      expect_end(ends, e, ENG_PASS, what);
      expect_eq({what, ": run length"}, e - t, n_run);
      check_commands(t, e, mask, MMODE_MARCH, per_addr, 64, 1, what);
      tick(20);
      expect_eq({what, ": commands after the run"}, 20 - count_cmd(e + 1, e + 20, MCMD_NOP), 0);
      case (cases[i].name)
        "RB_SEL": begin
          logic [31:0] w2;
          rd(MB_RB_SEL, w2);
          expect_eq({what, ": RB_SEL kept"}, w2, w);
        end
        "MODE": begin
          rd(MB_MODE, w);
          expect_eq({what, ": MODE kept"}, w, mode0);
        end
        "DEPTH": begin
          rd(MB_DEPTH, w);
          expect_eq({what, ": DEPTH kept"}, w, depth0);
        end
        "UCODE0": begin
          rd(MB_UCODE0, w);
          expect_eq({what, ": UCODE0 kept"}, w, ucode0);
        end
        "MEM_SEL": begin
          rd(MB_MEM_SEL, w);
          expect_eq({what, ": MEM_SEL from the start"}, w, mask);
        end
        "CTRL clear log", "LOG_POP": begin
          rd(MB_STATUS, w);
          expect_eq({what, ": log emptied by the start"}, w[ST_LOG_COUNT_LSB+:6], 0);
        end
        "STATUS read": expect_eq({what, ": value before the start"}, rdata, status0);
        "MEM_SEL read": expect_eq({what, ": value before the start"}, rdata, 32'hFFFF_FFFF);
        default: ;
      endcase
    end

    // CTRL abort, not owned, and the scheduler abort in the take cycle
    for (int i = 0; i < 2; i++) begin
      string what;
      what = i ? "scheduler abort in the take cycle" : "CTRL abort in the take cycle";
      keep_state();
      hist_clear();
      ends = end_cycles.size();
      if (i) begin
        sched_start(mask, t, 1'b1);
      end else begin
        reg_at_take(1'b1, MB_CTRL, 32'(1) << CTRL_ABORT_BIT, mask, err, rdata, t);
        expect_eq({what, ": error"}, err, 0);
      end
      wait_end(t, e);
      expect_end(ends, e, ENG_ABORTED, what);
      expect_eq({what, ": done cycle"}, e, t + 3);
      expect_eq({what, ": ABORT"}, cmd_is(t + 2, MCMD_ABORT, 1'b1, 0), 1);
      expect_eq({what, ": RUN_START"}, count_cmd(t, e + 5, MCMD_RUN_START), 0);
      expect_kept('0, what);
    end

    // An injection waiting in the take cycle goes after the run
    m        = '0;
    m.cmd    = MCMD_SET_SPARE;
    m.collar = 5'd0;
    m.addr   = 14'd12;
    m.arg    = 16'(set_spare_arg_t'{reserved: '0, origin: ORIGIN_FUSE, state: SPARE_USED, index: 3'd1,
                                    is_col: 1'b0});
    hist_clear();
    ends = end_cycles.size();
    @(negedge clk);
    while (!sched_ready) @(negedge clk);
    t           = cycle;
    sched_valid = 1'b1;
    sched_mask  = mask;
    ext_valid   = 1'b1;
    ext_mop     = m;
    @(negedge clk);
    sched_valid = 1'b0;
    while (ext_accepts.size() == 0 || ext_accepts[$] < t) @(negedge clk);
    ext_valid = 1'b0;
    x = ext_accepts[$];
    wait_end(t, e);
    expect_eq("injection in the take cycle: take", take_cycles[$], t);
    expect_eq("injection in the take cycle: injection ready", ext_ready_hist[t], 0);
    if (x < e) fail_check($sformatf("injection accepted in cycle %0d, inside the run ending %0d", x, e));
    expect_end(ends, e, ENG_PASS, "injection in the take cycle");
    readback(0, RB_SPARE_ROW1, w);
    sp = rb_spare_t'(w);
    expect_eq("injection in the take cycle: SET_SPARE done", sp.target, 12);

    // Fuse busy from the cycle after the take: the run goes first and a
    // READBACK of the fuse controller waits for it
    m        = '0;
    m.cmd    = MCMD_READBACK;
    m.collar = 5'd1;
    m.arg    = 16'(RB_GEOMETRY);
    ends = end_cycles.size();
    @(negedge clk);
    while (!sched_ready) @(negedge clk);
    t           = cycle;
    sched_valid = 1'b1;
    sched_mask  = mask;
    @(negedge clk);
    sched_valid = 1'b0;
    hold        = 1'b1;
    ext_valid   = 1'b1;
    ext_mop     = m;
    while (ext_accepts.size() == 0 || ext_accepts[$] < t) @(negedge clk);
    ext_valid = 1'b0;
    x = ext_accepts[$];
    wait_end(t, e);
    hold = 1'b0;
    expect_end(ends, e, ENG_PASS, "fuse busy after the take");
    expect_eq("fuse busy after the take: run length", e - t, n_run);
    if (x < e) fail_check($sformatf("fuse READBACK accepted in cycle %0d, inside the run ending %0d", x, e));
    hist_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Aborts while a partial selection's RUN_START commands are issued
  // ---------------------------------------------------------------------------
  // The aborted run selects collars 0 to 15: the bench's collars get the
  // first RUN_START commands and acknowledge while the commands to the absent
  // collars are still being issued. The run after it selects absent collars
  // and some of collars 2 to NCOL-1, never collars 0 and 1, so acknowledges
  // kept from the aborted run would name collars that it never started.
  // Rules: 1.4, a run waits only for the collars that acknowledge its own
  // RUN_START, and its start clears LATE_MASK and late; 1.6, an abort in
  // cycle c ends the run aborted with done in c + 3, and fails and reports of
  // earlier commands are ignored; 1.10, the commands of a partial selection.
  localparam logic [31:0] ABORT_ACK_MASK = 32'h0000_FFFF;

  task automatic abort_partial_start(bit scheduled, int d, string what, output longint c);
    logic [31:0] w;
    longint v;
    longint e;
    int ends;
    ends = end_cycles.size();
    if (scheduled) begin
      sched_start(ABORT_ACK_MASK, v);
      c = v + d;
      abort_at(c);
    end else begin
      wr(MB_MEM_SEL, ABORT_ACK_MASK);
      direct_start(v);
      @(negedge clk);
      while (cycle < v + d - 1) @(negedge clk);
      wr(MB_CTRL, 32'(1) << CTRL_ABORT_BIT);
      c = last_req_cycle;
      if (c != v + d) fail_check($sformatf("%s: abort request in cycle %0d, meant for %0d", what, c, v + d));
    end
    wait_end(v, e);
    expect_eq({what, ": done cycle of the aborted run"}, e, c + 3);
    if (scheduled) expect_end(ends, e, ENG_ABORTED, {what, ": aborted run"});
    else expect_no_end(ends, {what, ": aborted run"});
    rd(MB_STATUS, w);
    expect_eq({what, ": aborted run STATUS done, fail, aborted, late"},
              {w[ST_DONE_BIT], w[ST_FAIL_BIT], w[ST_ABORTED_BIT], w[ST_LATE_BIT]}, 4'b1110);
  endtask

  task automatic test_abort_ack();
    elem_t el[$];
    log_t exp[$];
    int first[$];
    int none[$];
    logic [31:0] mask;
    logic [31:0] w;
    int per_addr;
    int ends;
    longint v;
    longint c;
    longint e;
    string what;
    localparam int DEPTH = 64;

    alg_march_c(el);
    load_alg(el);
    per_addr = ops_per_addr(el);
    hist_on  = 1'b1;
    for (int k = 2; k < NCOL; k++) add_fault(k, cell_fault(F_SA1, mk_cell(CELL_MAIN, 5 * k, k)));

    // Aborts from the cycle after the opening ABORT to the first operations
    for (int d = 3; d <= 20; d++) begin
      for (int scheduled = 0; scheduled < 2; scheduled++) begin
        what = $sformatf("%s abort %0d cycles after the start", scheduled ? "scheduler" : "CTRL", d);
        setup_run(MMODE_MARCH, DEPTH, BG_SOLID, 1);
        abort_partial_start(scheduled, d, what, c);

        // The next run, on other collars, against the reference
        mask = 32'hFFFF_0000 | ($urandom & 32'(2 ** NCOL - 4));
        what = $sformatf("%s (cycle %0d), next run on 0x%08h", what, c, mask);
        hist_clear();
        ends = end_cycles.size();
        if (scheduled) begin
          sched_start(mask, v);
        end else begin
          wr(MB_MEM_SEL, mask);
          direct_start(v);
        end
        wait_end(v, e);
        exp = {};
        ref_pass(el, DEPTH, BG_SOLID, 0, exp, first, mask);
        check_done(exp.size() != 0, what);
        rd(MB_STATUS, w);
        expect_eq({what, ": late"}, w[ST_LATE_BIT], 0);
        expect_eq({what, ": aborted"}, w[ST_ABORTED_BIT], 0);
        rd(MB_LATE_MASK, w);
        expect_eq({what, ": LATE_MASK"}, w, 0);
        if (scheduled) expect_end(ends, e, (exp.size() != 0) ? ENG_FAIL : ENG_PASS, what);
        else expect_no_end(ends, what);
        check_log(exp, none, mask);
        check_commands(v, e, mask, MMODE_MARCH, per_addr, DEPTH, 1, what);
      end
    end

    // A repair run in the same position: APPLY to its collar, a clean retest.
    // Each starts from collar 1 without soft repair.
    add_fault(1, cell_fault(F_SA0, mk_cell(CELL_MAIN, 40, 5)));
    for (int scheduled = 0; scheduled < 2; scheduled++) begin
      what = $sformatf("%s abort 12 cycles after the start, next run a repair", scheduled ? "scheduler" : "CTRL");
      wr(MB_CTRL, 32'(1) << CTRL_CLEAR_SOFT_BIT);
      tick(4);
      ref_rep[1] = no_repair();
      setup_run(MMODE_REPAIR, DEPTH, BG_SOLID, 2);
      abort_partial_start(scheduled, 12, what, c);
      what = $sformatf("%s (abort in cycle %0d)", what, c);
      mask = 32'hFFFF_0002;
      hist_clear();
      ends = end_cycles.size();
      if (scheduled) begin
        sched_start(mask, v);
      end else begin
        wr(MB_MEM_SEL, mask);
        direct_start(v);
      end
      wait_end(v, e);
      exp = {};
      ref_pass(el, DEPTH, BG_SOLID, 0, exp, first, mask);
      expect_eq({what, ": reference pass 0 fails"}, exp.size() != 0, 1);
      sync_repair(1);
      ref_pass(el, DEPTH, BG_SOLID, 1, exp, first, mask);
      check_done(1'b0, what);
      rd(MB_STATUS, w);
      expect_eq({what, ": late"}, w[ST_LATE_BIT], 0);
      expect_eq({what, ": passes"}, w[ST_PASS_LSB+:PASS_W], 1);
      rd(MB_LATE_MASK, w);
      expect_eq({what, ": LATE_MASK"}, w, 0);
      if (scheduled) expect_end(ends, e, ENG_PASS, what);
      else expect_no_end(ends, what);
      check_log(exp, none, mask);
      check_commands(v, e, mask, MMODE_REPAIR, per_addr, DEPTH, 2, what);
      readback(1, RB_STATUS, w);
      expect_eq({what, ": collar 1 clean"}, w[CST_FAIL_BIT], 0);
      expect_eq({what, ": collar 1 repair checked"}, w[CST_UNCHECKED_BIT], 0);
    end
    hist_on = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  // Each test has an initial process of its own. Verilator inlines the test
  // tasks into the process that calls them, and one process holding every
  // test compiled to a single C++ coroutine that gcc optimizes slowly. The
  // deep build holds only the two cases that need its collars, and the layout
  // build holds every case.
  bit test_go      = 1'b0;
  bit test_running = 1'b0;
  bit test_done    = 1'b0;

`define KD_MBIST_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_running = 1'b1; \
      CALL; \
      test_done = 1'b1; \
    end \
  end

`ifdef KD_MBIST_DEEP
  `KD_MBIST_TEST("full_depth",        test_full_depth())
  `KD_MBIST_TEST("odd_depth",         test_odd_depth())
`endif
`ifndef KD_MBIST_DEEP
  `define KD_MBIST_ALL_TESTS
`endif
`ifdef KD_MBIST_LAYOUT
  `define KD_MBIST_ALL_TESTS
`endif
`ifdef KD_MBIST_ALL_TESTS
  `KD_MBIST_TEST("marchc",            test_marchc())
  `KD_MBIST_TEST("march_a",           test_march_a())
  `KD_MBIST_TEST("march_y",           test_march_y())
  `KD_MBIST_TEST("march_col",         test_march_col())
  `KD_MBIST_TEST("march_col_runs",    test_march_col_runs())
  `KD_MBIST_TEST("random",            test_random())
  `KD_MBIST_TEST("repair",            test_repair())
  `KD_MBIST_TEST("final_pass",        test_final_pass())
  `KD_MBIST_TEST("spare_joint",       test_spare_joint())
  `KD_MBIST_TEST("unrep_joint",       test_unrep_joint())
  `KD_MBIST_TEST("clear_soft_retire", test_clear_soft_retire())
  `KD_MBIST_TEST("verdict_late",      test_verdict_late())
  `KD_MBIST_TEST("lock",              test_lock())
  `KD_MBIST_TEST("regs",              test_regs())
  `KD_MBIST_TEST("reset",             test_reset())
  `KD_MBIST_TEST("memsel",            test_memsel(1'b0))
  `KD_MBIST_TEST("memsel_sched",      test_memsel(1'b1))
  `KD_MBIST_TEST("memsel_repair",     test_memsel_repair(seed[0]))
  `KD_MBIST_TEST("memsel_zero",       test_memsel_zero())
  `KD_MBIST_TEST("sched_ready",       test_sched_ready())
  `KD_MBIST_TEST("sched_end",         test_sched_end())
  `KD_MBIST_TEST("sched_own",         test_sched_own())
  `KD_MBIST_TEST("sched_collide",     test_sched_collide())
  `KD_MBIST_TEST("abort_ack",         test_abort_ack())
`endif

`undef KD_MBIST_TEST
`undef KD_MBIST_ALL_TESTS

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    longint wd;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "marchc";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", wd)) wd = 2000000;
    watchdog_limit = wd;
    void'($urandom(seed));
    $display("INFO %s: seed %0d", test_name, seed);
    cycle          = 0;
    errors         = 0;
    irq_done_count = 0;
    irq_fail_count = 0;
    rst_n          = 1'b1;
    rst_ctrl_n     = 1'b1;
    rst_col_n      = 1'b1;
    lock           = 1'b0;
    reg_valid      = 1'b0;
    reg_req        = '0;
    ext_valid      = 1'b0;
    ext_mop        = '0;
    sched_valid    = 1'b0;
    sched_mask     = '0;
    sched_abort    = 1'b0;
    sched_own      = 1'b0;
    hold           = 1'b0;
    hist_on        = 1'b0;
    func_en        = '0;
    func_we        = '0;
    func_addr      = '0;
    func_wdata     = '0;
    #2;
    rst_n          = 1'b0;
    tick(5);
    @(negedge clk);
    rst_n = 1'b1;
    tick(3);
    ref_reset();
`ifdef KD_GLS_COLLAR
    if (gate_slots == '0) fail_check("no collar has the geometry of the netlist");
    for (int k = 0; k < NCOL; k++) if (gate_slots[k]) $display("INFO collar %0d is the netlist", k);
`endif

    test_go = 1'b1;
    tick(2);
    if (!test_running) begin
      fail_check({"unknown test ", test_name});
      test_done = 1'b1;
    end
    wait (test_done);

    for (int k = 0; k < NCOL; k++) begin
      if (lock_viol[k] != 0) fail_check($sformatf("collar %0d lock violations", k));
    end
    for (int k = 0; k < NCOL; k++) begin
      if (req_errors[k] != 0) fail_check($sformatf("collar %0d SRAM requests differ from the op bus", k));
    end
`ifdef KD_MBIST_DEEP
    if (odd_beyond != 0) fail_check($sformatf("collar %0d SRAM requests past its depth", ODD));
`endif
    tick(5);
`ifdef KD_MBIST_LAYOUT
    $display("INFO %s: %0d cycles", test_name, cycle);
`endif
    if (errors == 0) $display("PASS %s seed %0d", test_name, seed);
    else $display("FAIL %s seed %0d: %0d errors", test_name, seed, errors);
    $finish;
  end

endmodule
