// =============================================================================
// kd_tb_ict_top.sv : interconnect test engine tests at kd_top
// =============================================================================
// kd_top alone with the eFuse model, the APB master and the die-to-die
// package model. Every other port is tied inactive. Results are read through
// the register window and kd_top's remap, interrupt and lane ports, and are
// compared with kd_a2_ref_pkg. Run: +test=<name> +seed=<n> [+watchdog=<n>].

`timescale 1ns / 1ps

module kd_tb_ict_top;

  import kd_pkg::*;
  import kd_ict_pkg::*;
  import kd_a2_ref_pkg::*;

  localparam realtime     CLK_HALF     = 1.302;
  localparam int unsigned ERR_PRINT    = 30;
  localparam longint unsigned WATCHDOG_DEFAULT = 600_000;

  // ===========================================================================
  // Clock, resets, cycle count
  // ===========================================================================
  logic            clk   = 1'b0;
  logic            por_n = 1'b1;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #(CLK_HALF) clk = ~clk;

  // Resets assert with an edge so every asynchronous reset sees it
  initial begin
    #0.1;
    por_n = 1'b0;
    rst_n = 1'b0;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                        func_rst_n;

  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [REG_ADDR_W-1:0]       paddr;
  logic [DATA_W-1:0]           pwdata;
  logic [STRB_W-1:0]           pstrb;
  logic [2:0]                  pprot;
  logic                        pready;
  logic [DATA_W-1:0]           prdata;
  logic                        pslverr;
  logic                        irq;

  logic [FUSE_AW-1:0]          fuse_addr;
  logic [FUSE_BIT_W-1:0]       fuse_bit;
  logic                        fuse_read;
  logic                        fuse_prog;
  logic [DATA_W-1:0]           fuse_rdata;

  logic [D2D_LANES-1:0]        d2d_tx;
  logic                        d2d_test_en;
  logic [D2D_LANES-1:0]        d2d_rx;
  logic [D2D_SPARE_LANES-1:0]  d2d_remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0] d2d_remap_lane;
  logic                        lock;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  kd_quad_harness u_harness (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_por_n           (por_n),
    .o_func_rst_n      (func_rst_n),
    .i_instance        (2'd0),
    .i_trst_n          (por_n),
    .i_psel            (psel),
    .i_penable         (penable),
    .i_pwrite          (pwrite),
    .i_paddr           (paddr),
    .i_pwdata          (pwdata),
    .i_pstrb           (pstrb),
    .i_pprot           (pprot),
    .o_pready          (pready),
    .o_prdata          (prdata),
    .o_pslverr         (pslverr),
    .o_irq             (irq),
    .o_fuse_addr       (fuse_addr),
    .o_fuse_bit        (fuse_bit),
    .o_fuse_read       (fuse_read),
    .o_fuse_prog       (fuse_prog),
    .i_fuse_rdata      (fuse_rdata),
    .o_d2d_tx          (d2d_tx),
    .o_d2d_test_en     (d2d_test_en),
    .i_d2d_rx          (d2d_rx),
    .o_d2d_remap_valid (d2d_remap_valid),
    .o_d2d_remap_lane  (d2d_remap_lane),
    .o_lock            (lock)
  );

  // ===========================================================================
  // Models
  // ===========================================================================
  // The macro sees no strobe during power-on reset, where flops are not yet
  // reset in simulation
  kd_efuse_model u_fuse (
    .i_clk   (clk),
    .i_rst_n (1'b1),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read & por_n),
    .i_prog  (fuse_prog & por_n),
    .o_rdata (fuse_rdata)
  );

  kd_apb_bfm u_apb (
    .i_clk     (clk),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  kd_d2d_pkg_model u_pkg (
    .i_clk     (clk),
    .i_tx      (d2d_tx),
    .i_test_en (d2d_test_en),
    .o_rx      (d2d_rx)
  );

  // ===========================================================================
  // Checking
  // ===========================================================================
  string           test_name = "none";
  int unsigned     seed      = 1;
  int unsigned     errors    = 0;
  int unsigned     checks    = 0;
  longint unsigned watchdog  = WATCHDOG_DEFAULT;

  function automatic void chk(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= ERR_PRINT) begin
        $display("ERROR test=%s seed=%0d cycle=%0d: %s", test_name, seed, cycle, what);
      end
    end
  endfunction

  task automatic finish_test();
    errors += u_pkg.violations + mon_errors;
    if (errors == 0) begin
      $display("PASS ict_top_%s seed=%0d cycles=%0d checks=%0d", test_name, seed, cycle, checks);
    end else begin
      $display("FAIL ict_top_%s seed=%0d cycles=%0d checks=%0d errors=%0d", test_name, seed, cycle,
               checks, errors);
    end
    $finish;
  endtask

  always @(posedge clk) begin
    if (cycle >= watchdog) begin
      $display("FAIL ict_top_%s seed=%0d cycles=%0d watchdog expired", test_name, seed, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Port monitor, sampled at the falling edge
  // ---------------------------------------------------------------------------
  // Lock forces test drive off in its own cycle (ict.rst 4.4); untested lanes
  // hold the non-dominant level (ict.rst 1.1)
  bit              mon_en          = 1'b0;
  a2_cfg_t         mon_cfg;
  int unsigned     mon_errors      = 0;
  logic            lock_q          = 1'b0;
  logic            test_en_q       = 1'b0;
  longint unsigned lock_rise_cycle = 0;
  bit              lock_rise_en_before = 1'b0;
  bit              lock_rise_en_at     = 1'b0;
  int unsigned     test_en_rises   = 0;
  longint unsigned test_en_rise_cycle = 0;
  longint unsigned test_en_fall_cycle = 0;

  always @(negedge clk) begin
    if (mon_en) begin
      if (lock && !lock_q) begin
        lock_rise_cycle     = cycle;
        lock_rise_en_before = test_en_q;
        lock_rise_en_at     = d2d_test_en;
      end
      if (d2d_test_en && !test_en_q) begin
        test_en_rises++;
        test_en_rise_cycle = cycle;
      end
      if (!d2d_test_en && test_en_q) begin
        test_en_fall_cycle = cycle;
      end
      if ((lock === 1'b1) && (d2d_test_en !== 1'b0)) begin
        mon_errors++;
        if (mon_errors <= 5) begin
          $display("ERROR test=%s seed=%0d cycle=%0d: o_d2d_test_en high while o_lock high",
                   test_name, seed, cycle);
        end
      end
      if (d2d_test_en === 1'b1) begin
        // Static block: no declaration initializers
        int unsigned bad_n;
        int          bad_lo;
        int          bad_hi;
        bit          tested;
        string       bad_list;
        bad_list = "";
        bad_n  = 0;
        bad_lo = -1;
        bad_hi = -1;
        for (int l = 0; l < D2D_LANES; l++) begin
          tested = (l < int'(mon_cfg.n)) ||
                   ((l >= D2D_FUNC_LANES) && (l < D2D_FUNC_LANES + int'(mon_cfg.s)));
          if (!tested && (d2d_tx[l] !== mon_cfg.wired_and)) begin
            bad_n++;
            if (bad_n <= 12) bad_list = {bad_list, $sformatf(" %0d", l)};
            if (bad_lo < 0) bad_lo = l;
            bad_hi = l;
          end
        end
        if (bad_n != 0) begin
          mon_errors++;
          if (mon_errors <= 8) begin
            $display("ERROR test=%s seed=%0d cycle=%0d: %0d untested lanes (%0d..%0d:%s) not at non-dominant %b, %0d cycles after o_d2d_test_en rose",
                     test_name, seed, cycle, bad_n, bad_lo, bad_hi, bad_list, mon_cfg.wired_and,
                     cycle - test_en_rise_cycle);
          end
        end
      end
    end
    lock_q    = lock;
    test_en_q = d2d_test_en;
  end

  // ---------------------------------------------------------------------------
  // APB setup cycles and interrupt rises, sampled at the rising edge
  // ---------------------------------------------------------------------------
  // A cycle number here is the cycle in which the pin holds the value, as in
  // the port monitor above
  longint unsigned apb_setup_cycle = 0;
  longint unsigned irq_rise_cycle  = 0;
  logic            irq_q           = 1'b0;

  always @(posedge clk) begin
    if (psel && !penable) apb_setup_cycle = cycle;
    if (irq && !irq_q) irq_rise_cycle = cycle;
    irq_q <= irq;
  end

  // ===========================================================================
  // Register access
  // ===========================================================================
  function automatic logic [REG_ADDR_W-1:0] ict_addr(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_ICT, off};
  endfunction

  function automatic logic [REG_ADDR_W-1:0] glb_addr(input logic [REG_OFFSET_W-1:0] off);
    return {BLOCK_GLOBAL, off};
  endfunction

  task automatic rd(input logic [REG_ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    logic err;
    u_apb.read(addr, data, err);
    chk(err === 1'b0, $sformatf("read 0x%04h answered error", addr));
  endtask

  task automatic wr(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    logic err;
    u_apb.write(addr, data, err);
    chk(err === 1'b0, $sformatf("write 0x%04h = 0x%08h answered error", addr, data));
  endtask

  task automatic rd_expect(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] mask,
                           input logic [DATA_W-1:0] exp, input string what);
    logic [DATA_W-1:0] data;
    rd(addr, data);
    chk((data & mask) === (exp & mask),
        $sformatf("%s: 0x%04h read 0x%08h, expected 0x%08h (mask 0x%08h)",
                  what, addr, data, exp, mask));
  endtask

  task automatic rd_error(input logic [REG_ADDR_W-1:0] addr, input string what);
    logic [DATA_W-1:0] data;
    logic              err;
    u_apb.read(addr, data, err);
    chk(err === 1'b1, $sformatf("%s: read 0x%04h answered without error", what, addr));
  endtask

  task automatic wr_error(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] wdata,
                          input string what);
    logic err;
    u_apb.write(addr, wdata, err);
    chk(err === 1'b1, $sformatf("%s: write 0x%04h answered without error", what, addr));
  endtask

  // ===========================================================================
  // Sequences
  // ===========================================================================
  task automatic boot();
    logic [DATA_W-1:0] data;
    repeat (10) @(posedge clk);
    @(negedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    wait (func_rst_n === 1'b1);
    // Blank fuses read as unlocked; the fuse lock clears after the boot read
    data = '1;
    while (data[LOCK_EFFECTIVE_BIT] !== 1'b0) begin
      rd(glb_addr(GLB_LOCK), data);
      repeat (20) @(posedge clk);
    end
    u_pkg.check_en = 1'b1;
    mon_en         = 1'b1;
  endtask

  function automatic logic [DATA_W-1:0] config_word(input a2_cfg_t c);
    logic [DATA_W-1:0] w;
    w = '0;
    w[ICT_CFG_N_LSB +: 10]  = c.n[9:0];
    w[ICT_CFG_S_LSB +: 5]   = c.s[4:0];
    w[ICT_CFG_DOM_BIT]      = c.wired_and;
    w[ICT_CFG_OPEN_BIT]     = c.open_value;
    return w;
  endfunction

  // Configure engine and package, then start
  task automatic start_run(input a2_cfg_t c, input a2_faults_t f, input int unsigned settle,
                           input int unsigned pkg_delay);
    wr(ict_addr(ICT_CONFIG), config_word(c));
    rd_expect(ict_addr(ICT_CONFIG), 32'h031F_03FF, config_word(c), "CONFIG readback");
    wr(ict_addr(ICT_SETTLE), settle);
    rd_expect(ict_addr(ICT_SETTLE), 32'h0000_FFFF, settle, "SETTLE readback");
    f.wired_and  = c.wired_and;
    f.open_value = c.open_value;
    u_pkg.set_faults(f);
    u_pkg.set_delay(pkg_delay);
    mon_cfg = c;
    wr(ict_addr(ICT_CTRL), 32'h1);
  endtask

  task automatic wait_idle(input longint unsigned max_cycles);
    logic [DATA_W-1:0] st;
    longint unsigned   t0 = cycle;
    st = '1;
    while (st[ICT_ST_BUSY_BIT] !== 1'b0) begin
      rd(ict_addr(ICT_STATUS), st);
      if (cycle - t0 > max_cycles) begin
        chk(1'b0, $sformatf("engine still busy after %0d cycles", max_cycles));
        finish_test();
      end
    end
  endtask

  // Every result register, the windows and the remap ports against the model.
  // Without lanes the lane window, 528 reads, is left out.
  task automatic check_run(input a2_cfg_t c, input a2_result_t r, input string tag,
                           input bit lanes = 1'b1);
    logic [DATA_W-1:0] exp;
    logic [DATA_W-1:0] mask;
    logic [DATA_W-1:0] data;

    exp = '0;
    exp[ICT_ST_DONE_BIT]     = 1'b1;
    exp[ICT_ST_FAIL_BIT]     = r.fail;
    exp[ICT_ST_TOO_MANY_BIT] = r.too_many;
    exp[ICT_ST_UNREP_BIT]    = r.unrep;
    rd_expect(ict_addr(ICT_STATUS), 32'h3F, exp, {tag, " STATUS"});
    rd_expect(ict_addr(ICT_VECTORS), 32'h7F, r.vectors, {tag, " VECTORS"});
    rd_expect(ict_addr(ICT_P), 32'hF, r.p, {tag, " P"});
    rd_expect(ict_addr(ICT_GROUPS), 32'h7F, r.g, {tag, " GROUPS"});
    rd_expect(ict_addr(ICT_KMAX), 32'h7F, r.k, {tag, " KMAX"});
    exp = '0;
    exp[ICT_CNT_FAULTY_LSB +: 7] = r.faulty[6:0];
    exp[ICT_CNT_SHORTS_LSB +: 7] = r.shorts[6:0];
    exp[ICT_CNT_OPENS_LSB +: 7]  = r.opens[6:0];
    exp[ICT_CNT_UNCL_LSB +: 7]   = r.uncl[6:0];
    rd_expect(ict_addr(ICT_COUNTS), 32'h7F7F_7F7F, exp, {tag, " COUNTS"});

    // Result window: AUX does not advance, DATA does
    wr(ict_addr(ICT_RES_ADDR), 0);
    for (int unsigned e = 0; e < A2_TABLE; e++) begin
      if (e < r.faulty) begin
        exp  = '0;
        mask = '0;
        exp[ICT_AUX_RESP_LSB +: 12]  = r.resp[r.lane[e]][11:0];
        mask[ICT_AUX_RESP_LSB +: 12] = '1;
        if (!r.too_many) begin
          exp[ICT_AUX_GROUP_LSB +: 6]   = r.group[e][5:0];
          exp[ICT_AUX_MEMBER_LSB +: 6]  = r.member[e][5:0];
          mask[ICT_AUX_GROUP_LSB +: 6]  = '1;
          mask[ICT_AUX_MEMBER_LSB +: 6] = '1;
        end
      end else begin
        exp  = '0;
        mask = '1;
      end
      rd_expect(ict_addr(ICT_RES_AUX), mask, exp, $sformatf("%s RES_AUX entry %0d", tag, e));
      exp  = '0;
      mask = '1;
      if (e < r.faulty) begin
        mask = '0;
        exp[ICT_RES_VALID_BIT]        = 1'b1;
        mask[ICT_RES_VALID_BIT]       = 1'b1;
        exp[ICT_RES_LANE_LSB +: 10]   = r.lane[e][9:0];
        mask[ICT_RES_LANE_LSB +: 10]  = '1;
        exp[ICT_RES_KIND_LSB +: 2]    = r.kind[e][1:0];
        mask[ICT_RES_KIND_LSB +: 2]   = '1;
        if (r.kind[e] == KIND_SHORT) begin
          exp[ICT_RES_SHORT_LSB +: 6]  = r.short_no[e][5:0];
          mask[ICT_RES_SHORT_LSB +: 6] = '1;
        end
        if (r.kind[e] == KIND_OPEN) begin
          exp[ICT_RES_LEVEL_BIT]  = r.level[e];
          exp[ICT_RES_STUCK_BIT]  = r.stuck[e];
          mask[ICT_RES_LEVEL_BIT] = 1'b1;
          mask[ICT_RES_STUCK_BIT] = 1'b1;
        end
      end
      rd_expect(ict_addr(ICT_RES_DATA), mask, exp, $sformatf("%s RES_DATA entry %0d", tag, e));
    end
    rd_expect(ict_addr(ICT_RES_ADDR), 32'h3F, 0, {tag, " RES_ADDR wrap after 64 reads"});

    // Lane window: code and first-set response of every lane
    if (lanes) begin
      wr(ict_addr(ICT_LANE_ADDR), 0);
      for (int unsigned l = 0; l < D2D_LANES; l++) begin
        exp = '0;
        exp[ICT_LD_CODE_LSB +: 12] = r.code[l][11:0];
        exp[ICT_LD_RESP_LSB +: 12] = r.resp[l][11:0];
        rd_expect(ict_addr(ICT_LANE_DATA), 32'h0FFF_0FFF, exp,
                  $sformatf("%s LANE_DATA lane %0d", tag, l));
      end
      rd_expect(ict_addr(ICT_LANE_ADDR), 32'h3FF, 0, {tag, " LANE_ADDR wrap after 528 reads"});
    end

    // Remap registers and ports
    for (int unsigned i = 0; i < D2D_SPARE_LANES; i++) begin
      exp  = '0;
      mask = '0;
      exp[ICT_REMAP_VALID_BIT]  = r.remap_valid[i];
      mask[ICT_REMAP_VALID_BIT] = 1'b1;
      if (r.remap_valid[i]) begin
        exp[9:0]  = r.remap_lane[i][9:0];
        mask[9:0] = '1;
      end
      rd_expect(ict_addr(ICT_REMAP0 + 8'(4 * i)), mask, exp, $sformatf("%s REMAP%0d", tag, i));
      chk(d2d_remap_valid[i] === r.remap_valid[i],
          $sformatf("%s o_d2d_remap_valid[%0d] = %b, expected %b", tag, i, d2d_remap_valid[i],
                    r.remap_valid[i]));
      if (r.remap_valid[i]) begin
        chk(d2d_remap_lane[i] === r.remap_lane[i][9:0],
            $sformatf("%s o_d2d_remap_lane[%0d] = %0d, expected %0d", tag, i, d2d_remap_lane[i],
                      r.remap_lane[i]));
      end
    end
    chk(d2d_test_en === 1'b0, {tag, " o_d2d_test_en high after the run"});
  endtask

  // Window, counts and remap as after a start (ict.rst 4.2 aborted)
  task automatic check_cleared(input string tag);
    rd_expect(ict_addr(ICT_VECTORS), 32'h7F, 0, {tag, " VECTORS"});
    rd_expect(ict_addr(ICT_P), 32'hF, 0, {tag, " P"});
    rd_expect(ict_addr(ICT_GROUPS), 32'h7F, 0, {tag, " GROUPS"});
    rd_expect(ict_addr(ICT_KMAX), 32'h7F, 0, {tag, " KMAX"});
    rd_expect(ict_addr(ICT_COUNTS), 32'h7F7F_7F7F, 0, {tag, " COUNTS"});
    wr(ict_addr(ICT_RES_ADDR), 0);
    for (int unsigned e = 0; e < A2_TABLE; e++) begin
      rd_expect(ict_addr(ICT_RES_AUX), '1, 0, $sformatf("%s RES_AUX entry %0d", tag, e));
      rd_expect(ict_addr(ICT_RES_DATA), '1, 0, $sformatf("%s RES_DATA entry %0d", tag, e));
    end
    for (int unsigned i = 0; i < D2D_SPARE_LANES; i++) begin
      rd_expect(ict_addr(ICT_REMAP0 + 8'(4 * i)), 32'h8000_0000, 0,
                $sformatf("%s REMAP%0d", tag, i));
    end
    chk(d2d_remap_valid === '0, $sformatf("%s o_d2d_remap_valid = 0x%04h, expected 0", tag,
                                          d2d_remap_valid));
  endtask

  // ===========================================================================
  // Fault sets
  // ===========================================================================
  // Random distinct lanes below `limit`, none already used
  function automatic int unsigned pick_lane(ref bit used [A2_LANES], input int unsigned limit);
    int unsigned l;
    do begin
      l = $urandom_range(limit - 1, 0);
    end while (used[l]);
    used[l] = 1'b1;
    return l;
  endfunction

  function automatic string faults_str(input a2_faults_t f);
    string s = "";
    for (int id = 0; id < A2_SHORT_IDS; id++) begin
      string m = "";
      for (int l = 0; l < A2_LANES; l++) begin
        if (f.short_id[l] == id) m = {m, (m == "") ? "" : ",", $sformatf("%0d", l)};
      end
      if (m != "") s = {s, " short{", m, "}"};
    end
    for (int l = 0; l < A2_LANES; l++) begin
      if (f.open[l]) s = {s, $sformatf(" open %0d", l)};
    end
    return (s == "") ? " none" : s;
  endfunction

  `include "kd_ict_top_tests.svh"

  // ===========================================================================
  // Main
  // ===========================================================================
  // Each test has an initial process of its own. Verilator inlines the test
  // tasks into the process that calls them, and one process holding every
  // test compiled to a single C++ coroutine of 14 MB.
  bit test_go      = 1'b0;
  bit test_running = 1'b0;

`define KD_ICT_TOP_TEST(NAME, CALL) \
  initial begin \
    wait (test_go); \
    if (test_name == NAME) begin \
      test_running = 1'b1; \
      CALL; \
      finish_test(); \
    end \
  end

  `KD_ICT_TOP_TEST("example11",         t_example11())
  `KD_ICT_TOP_TEST("random",            t_random())
  `KD_ICT_TOP_TEST("remap",             t_remap())
  `KD_ICT_TOP_TEST("irq_bist",          t_irq_bist())
  `KD_ICT_TOP_TEST("lock_abort",        t_lock_abort())
  `KD_ICT_TOP_TEST("ctrl_abort",        t_ctrl_abort())
  `KD_ICT_TOP_TEST("too_many",          t_too_many())
  `KD_ICT_TOP_TEST("dr1",               t_dr1())
  `KD_ICT_TOP_TEST("func_reset",        t_func_reset())
  `KD_ICT_TOP_TEST("abort_compare_end", t_abort_compare_end())

  initial begin
    longint unsigned wd;
    if (!$value$plusargs("test=%s", test_name)) test_name = "example11";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($value$plusargs("watchdog=%d", wd)) watchdog = wd;
    void'($urandom(seed));
    boot();
    test_go = 1'b1;
    repeat (2) @(posedge clk);
    if (!test_running) begin
      chk(1'b0, {"unknown test ", test_name});
      finish_test();
    end
  end

`undef KD_ICT_TOP_TEST

endmodule
