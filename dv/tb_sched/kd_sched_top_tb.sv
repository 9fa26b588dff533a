// =============================================================================
// kd_sched_top_tb.sv : whole-quadrant bench of the BIST scheduler
// =============================================================================

`timescale 1ns / 1ps

module kd_sched_top_tb;

  import kd_pkg::*;
  import kd_net_pkg::*;
  import kd_proc_pkg::*;
  import kd_mbist_pkg::*;
  import kd_ict_pkg::*;
  import kd_fuse_pkg::*;
  import kd_asm_pkg::*;
  import kd_sched_ref_pkg::*;

  localparam int unsigned NUM_MEMS = NUM_MBIST * COLLARS_PER_MBIST;

  // ===========================================================================
  // Memory geometry
  // ===========================================================================
  // Two small shapes keep the build and every March run short
  localparam int unsigned G_DEPTH = 0;
  localparam int unsigned G_WIDTH = 1;
  localparam int unsigned G_LAT   = 2;
  localparam int unsigned G_SROWS = 3;
  localparam int unsigned G_SCOLS = 4;

  function automatic int unsigned geo(input int unsigned id, input int unsigned field);
    int unsigned g[5];
    if (id % 2 == 0) g = '{64, 8, 1, 2, 1};
    else g = '{128, 16, 2, 4, 2};
    return g[field];
  endfunction

  // ===========================================================================
  // Clock, resets, watchdog
  // ===========================================================================
  logic            clk   = 1'b0;
  logic            por_n = 1'b1;
  logic            rst_n = 1'b1;
  logic            func_rst_n;
  logic            net_rst_n;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 400_000;

  always #1.3 clk = ~clk;
  always @(posedge clk) cycle++;

  // Routers and endpoints take the functional reset combined with power-on
  // reset, as kd_top does
  assign net_rst_n = rst_n && por_n;

  string       test_name = "none";
  int unsigned seed      = 1;
  int unsigned errors    = 0;
  int unsigned checks    = 0;
  string       sub_fail [string];
  int unsigned sub_checks [string];

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, msg);
    end
  endfunction

  // A named side check prints its own result line, so a known difference
  // does not hide the rest of the case
  function automatic void check_sub(input string name, input bit ok, input string msg);
    if (!sub_checks.exists(name)) sub_checks[name] = 0;
    sub_checks[name]++;
    if (!ok) begin
      if (!sub_fail.exists(name)) sub_fail[name] = msg;
      $display("ERROR %s-%s seed=%0d cycle=%0d: %s", test_name, name, seed, cycle, msg);
    end
  endfunction

  function automatic void check_eq(input logic [63:0] seen, input logic [63:0] expected,
                                   input string what);
    check(seen === expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  task automatic finish_test();
    errors += mon_errors;
    if (mon_errors != 0) $display("ERROR %s: %0d monitor errors", test_name, mon_errors);
    if (u_pkg.violations != 0 || u_efuse.violations != 0) begin
      errors++;
      $display("ERROR %s: package %0d, eFuse %0d violations", test_name, u_pkg.violations,
               u_efuse.violations);
    end
    if (checks == 0) begin
      errors++;
      $display("ERROR %s: no check ran", test_name);
    end
    foreach (sub_checks[name]) begin
      if (sub_fail.exists(name)) $display("FAIL sched-top-%s.%0d-%s %s", test_name, seed, name,
                                          sub_fail[name]);
      else $display("PASS sched-top-%s.%0d-%s checks=%0d", test_name, seed, name,
                    sub_checks[name]);
    end
    $display("INFO sched-top-%s.%0d: %0d batches, %0d takes, peak load seen %0d, %0d activity cycles",
             test_name, seed, model.batches, model.takes.size(), mon_peak, mon_active_cycles);
    if (errors == 0) begin
      $display("PASS sched-top-%s.%0d cycles=%0d checks=%0d", test_name, seed, cycle, checks);
      $finish;
    end else begin
      $display("FAIL sched-top-%s.%0d cycle=%0d errors=%0d checks=%0d", test_name, seed, cycle,
               errors, checks);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("FAIL sched-top-%s.%0d cycle=%0d watchdog: test still running", test_name, seed,
               cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                    tck;
  logic                    trst_n;
  logic                    tms;
  logic                    tdi;
  logic                    tdo;
  logic                    bsr_tdi;
  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [REG_ADDR_W-1:0]   paddr;
  logic [DATA_W-1:0]       pwdata;
  logic [STRB_W-1:0]       pstrb;
  logic [2:0]              pprot;
  logic                    pready;
  logic [DATA_W-1:0]       prdata;
  logic                    pslverr;
  logic                    irq;
  logic                    arvalid;
  logic                    arready;
  logic [AXI_ID_W-1:0]     arid;
  logic [AXI_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic [3:0]              arcache;
  logic [2:0]              arprot;
  logic                    rvalid;
  logic                    rready;
  logic [AXI_ID_W-1:0]     rid;
  logic [AXI_DATA_W-1:0]   rdata;
  logic [1:0]              rresp;
  logic                    rlast;
  logic [NUM_ROUTERS-1:0]  net_valid;
  logic [NUM_ROUTERS-1:0]  net_ready;
  flit_t [NUM_ROUTERS-1:0] net_flit;
  logic                    hub_ring_valid;
  logic                    hub_ring_ready;
  flit_t                   hub_ring_flit;
  logic [FUSE_AW-1:0]      fuse_addr;
  logic [FUSE_BIT_W-1:0]   fuse_bit;
  logic                    fuse_read;
  logic                    fuse_prog;
  logic [DATA_W-1:0]       fuse_rdata;
  logic                    lock;
  logic [D2D_LANES-1:0]    d2d_tx;
  logic                    d2d_test_en;
  logic [D2D_LANES-1:0]    d2d_rx;

  mop_t [NUM_MBIST-1:0]                                  mop;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]           mfail;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]           mrb_valid;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0][RB_W-1:0] mrb_data;

  logic [NUM_EPS-1:0]      ro_valid;
  logic [NUM_EPS-1:0]      ro_ready;
  flit_t [NUM_EPS-1:0]     ro_flit;
  logic [NUM_EPS-1:0]      ring_valid;
  logic [NUM_EPS-1:0]      ring_ready;
  flit_t [NUM_EPS-1:0]     ring_flit;
  logic [NUM_EPS-1:0]      ep_rin_valid;
  logic [NUM_EPS-1:0]      ep_rin_ready;
  flit_t [NUM_EPS-1:0]     ep_rin_flit;
  logic [NUM_EPS-1:0]      ep_shift;
  logic [NUM_EPS-1:0]      ep_cap;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  kd_quad_harness u_harness (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_por_n        (por_n),
    .o_func_rst_n   (func_rst_n),
    .i_instance     (2'd2),
    .i_tck          (tck),
    .i_trst_n       (trst_n),
    .i_tms          (tms),
    .i_tdi          (tdi),
    .o_tdo          (tdo),
    .o_bsr_tdi      (bsr_tdi),
    .i_bsr_tdo      (bsr_tdi),
    .i_psel         (psel),
    .i_penable      (penable),
    .i_pwrite       (pwrite),
    .i_paddr        (paddr),
    .i_pwdata       (pwdata),
    .i_pstrb        (pstrb),
    .i_pprot        (pprot),
    .o_pready       (pready),
    .o_prdata       (prdata),
    .o_pslverr      (pslverr),
    .o_irq          (irq),
    .o_arvalid      (arvalid),
    .i_arready      (arready),
    .o_arid         (arid),
    .o_araddr       (araddr),
    .o_arlen        (arlen),
    .o_arsize       (arsize),
    .o_arburst      (arburst),
    .o_arcache      (arcache),
    .o_arprot       (arprot),
    .i_rvalid       (rvalid),
    .o_rready       (rready),
    .i_rid          (rid),
    .i_rdata        (rdata),
    .i_rresp        (rresp),
    .i_rlast        (rlast),
    .o_net_valid    (net_valid),
    .i_net_ready    (net_ready),
    .o_net_flit     (net_flit),
    .i_ring_valid   (hub_ring_valid),
    .o_ring_ready   (hub_ring_ready),
    .i_ring_flit    (hub_ring_flit),
    .o_mop          (mop),
    .i_mfail        (mfail),
    .i_mrb_valid    (mrb_valid),
    .i_mrb_data     (mrb_data),
    .o_fuse_addr    (fuse_addr),
    .o_fuse_bit     (fuse_bit),
    .o_fuse_read    (fuse_read),
    .o_fuse_prog    (fuse_prog),
    .i_fuse_rdata   (fuse_rdata),
    .o_d2d_tx       (d2d_tx),
    .o_d2d_test_en  (d2d_test_en),
    .i_d2d_rx       (d2d_rx),
    .o_lock         (lock)
  );

  // ===========================================================================
  // Hub-side models
  // ===========================================================================
  kd_efuse_model u_efuse (
    .i_clk   (clk),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read),
    .i_prog  (fuse_prog),
    .o_rdata (fuse_rdata)
  );

  kd_d2d_pkg_model u_pkg (
    .i_clk     (clk),
    .i_tx      (d2d_tx),
    .i_test_en (d2d_test_en),
    .o_rx      (d2d_rx)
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

  kd_jtag_bfm #(
    .NUM_DEV  (1),
    .MAX_BITS (64)
  ) u_jtag (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo)
  );

  kd_axi_mem_bfm u_axi (
    .i_clk     (clk),
    .i_rst_n   (func_rst_n),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .i_arcache (arcache),
    .i_arprot  (arprot),
    .o_rvalid  (rvalid),
    .i_rready  (rready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast)
  );

  // ===========================================================================
  // Collars and SRAM models
  // ===========================================================================
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned C = m / COLLARS_PER_MBIST;
    localparam int unsigned K = m % COLLARS_PER_MBIST;
    kd_mem_slot #(
      .DEPTH      (geo(m, G_DEPTH)),
      .WIDTH      (geo(m, G_WIDTH)),
      .RD_LAT     (geo(m, G_LAT)),
      .SPARE_ROWS (geo(m, G_SROWS)),
      .SPARE_COLS (geo(m, G_SCOLS))
    ) u_slot (
      .i_clk        (clk),
      .i_id         (7'(m)),
      .i_rst_n      (net_rst_n),
      .i_func_rst_n (func_rst_n),
      .i_lock       (lock),
      .i_traffic    (1'b0),
      .i_mop        (mop[C]),
      .o_fail       (mfail[C][K]),
      .o_rb_valid   (mrb_valid[C][K]),
      .o_rb_data    (mrb_data[C][K])
    );
  end

  // ===========================================================================
  // Network: routers, endpoints, cores, ring
  // ===========================================================================
  for (genvar r = 0; r < NUM_ROUTERS; r++) begin : g_rt
    kd_net_router u_router (
      .i_clk       (clk),
      .i_rst_n     (net_rst_n),
      .i_router_id (2'(r)),
      .i_valid     (net_valid[r]),
      .o_ready     (net_ready[r]),
      .i_flit      (net_flit[r]),
      .o_valid     (ro_valid[8*r+:8]),
      .i_ready     (ro_ready[8*r+:8]),
      .o_flit      (ro_flit[8*r+:8])
    );
  end

  for (genvar e = 0; e < NUM_EPS; e++) begin : g_ep
    logic                  scan_en;
    logic                  shift_en;
    logic                  cap_en;
    logic [MAX_CHAINS-1:0] scan_in;
    logic [MAX_CHAINS-1:0] scan_out;

    kd_scan_ep u_ep (
      .i_clk        (clk),
      .i_rst_n      (net_rst_n),
      .i_lock       (lock),
      .i_ep_id      (5'(e)),
      .i_valid      (ro_valid[e]),
      .o_ready      (ro_ready[e]),
      .i_flit       (ro_flit[e]),
      .i_ring_valid (ep_rin_valid[e]),
      .o_ring_ready (ep_rin_ready[e]),
      .i_ring_flit  (ep_rin_flit[e]),
      .o_ring_valid (ring_valid[e]),
      .i_ring_ready (ring_ready[e]),
      .o_ring_flit  (ring_flit[e]),
      .o_scan_en    (scan_en),
      .o_shift_en   (shift_en),
      .o_cap_en     (cap_en),
      .o_scan_in    (scan_in),
      .i_scan_out   (scan_out)
    );

    kd_scan_core_model u_core (
      .i_clk      (clk),
      .i_scan_en  (scan_en),
      .i_shift_en (shift_en),
      .i_cap_en   (cap_en),
      .i_scan_in  (scan_in),
      .o_scan_out (scan_out)
    );

    assign ep_shift[e] = shift_en;
    assign ep_cap[e]   = cap_en;

    // Core length set by the tests, applied at a falling edge
    always @(negedge clk) begin
      if (core_setup) u_core.set_length(core_len[e]);
    end
  end

  // Endpoint 0 has no ring input; the last endpoint feeds the hub through a
  // relay that a test can hold to delay every answer
  assign ep_rin_valid[0] = 1'b0;
  assign ep_rin_flit[0]  = '0;
  for (genvar e = 1; e < NUM_EPS; e++) begin : g_ring
    assign ep_rin_valid[e] = ring_valid[e-1];
    assign ep_rin_flit[e]  = ring_flit[e-1];
    assign ring_ready[e-1] = ep_rin_ready[e];
  end

  kd_link_throttle u_ring_hold (
    .i_clk   (clk),
    .i_rst_n (net_rst_n),
    .i_valid (ring_valid[NUM_EPS-1]),
    .o_ready (ring_ready[NUM_EPS-1]),
    .i_flit  (ring_flit[NUM_EPS-1]),
    .o_valid (hub_ring_valid),
    .i_ready (hub_ring_ready),
    .o_flit  (hub_ring_flit)
  );

  bit          core_setup = 1'b0;
  int unsigned core_len [NUM_EPS];

  // ===========================================================================
  // Scheduler reference model, fed from the scheduler's own ports
  // ===========================================================================
  // At quadrant level the handshakes between the scheduler and its engines
  // are inside kd_top, so the model is stepped from them. Every check
  // compares the model with the pins and registers, never with these nets.
  kd_sched_ref model = new();

  sched_in_t sin;
  always_comb begin
    sin.rst_n         = u_harness.u_dut.u_sched.i_rst_n;
    sin.lock          = u_harness.u_dut.u_sched.i_lock;
    sin.reg_valid     = u_harness.u_dut.u_sched.i_reg_valid;
    sin.reg_req       = u_harness.u_dut.u_sched.i_reg_req;
    sin.mb_ready      = u_harness.u_dut.u_sched.i_mb_start_ready;
    sin.mb_end        = u_harness.u_dut.u_sched.i_mb_end;
    for (int k = 0; k < NUM_MBIST; k++) sin.mb_result[k] = u_harness.u_dut.u_sched.i_mb_end_result[k];
    sin.ict_ready     = u_harness.u_dut.u_sched.i_ict_start_ready;
    sin.ict_end       = u_harness.u_dut.u_sched.i_ict_end;
    sin.ict_result    = u_harness.u_dut.u_sched.i_ict_end_result;
    sin.fuse_busy     = u_harness.u_dut.u_sched.i_fuse_busy;
    sin.net_req_ready = u_harness.u_dut.u_sched.i_net_req_ready;
    sin.net_ready     = u_harness.u_dut.u_sched.i_net_ready;
    sin.ans_valid     = u_harness.u_dut.u_sched.i_ans_valid;
    sin.ans_ep        = u_harness.u_dut.u_sched.i_ans_ep;
    sin.ans_tag       = u_harness.u_dut.u_sched.i_ans_tag;
    sin.ans_lb        = u_harness.u_dut.u_sched.i_ans_lb_status;
  end

  // ===========================================================================
  // Budget monitor from engine activity at the pins
  // ===========================================================================
  // Activity in a cycle: a WRITE or READ on a March op bus (it reaches the
  // collars in test, which are the selected ones, and none while locked,
  // when the op bus still carries one command before its ABORT), test drive
  // on the lanes,
  // and a shift or capture enable at a core. Each is charged with the weight
  // of the job that holds the engine, and the sum must fit the budget.
  bit              mon_on            = 1'b0;
  bit              mon_direct_ok     = 1'b0;
  int unsigned     mon_errors        = 0;
  int unsigned     mon_peak          = 0;
  longint unsigned mon_active_cycles = 0;
  longint unsigned take_cycles [$];

  // Engine activity intervals of each job of the running batch, for the
  // duration figures of the concurrency target
  longint unsigned act_first [SCHED_JOBS];
  longint unsigned act_last [SCHED_JOBS];
  bit              act_seen [SCHED_JOBS];

  function automatic void mon_error(input string msg);
    mon_errors++;
    if (mon_errors <= 20) $display("ERROR %s seed=%0d cycle=%0d monitor: %s", test_name, seed,
                                   cycle, msg);
  endfunction

  function automatic void act_note(input int j);
    if (j < 0) return;
    if (!act_seen[j]) act_first[j] = cycle;
    act_seen[j] = 1'b1;
    act_last[j] = cycle;
  endfunction

  function automatic void act_clear();
    foreach (act_seen[j]) begin
      act_seen[j]  = 1'b0;
      act_first[j] = 0;
      act_last[j]  = 0;
    end
  endfunction

  // Sampled at the falling edge, so every value belongs to the cycle that
  // the model steps next
  typedef struct {
    longint unsigned at;
    int              kind;
    int              target;
    bit              all_sel;
    int              job;
  } take_check_t;

  take_check_t take_checks [$];
  bit          take_port_on = 1'b1;
  int unsigned takes_seen   = 0;
  longint      last_take    = -1;
  int unsigned spacing_seen = 0;
  logic        test_en_q    = 1'b0;

  // Cycles of RUN writes and March end reports at the scheduler's ports,
  // which place a RUN in the cycle of a late report
  longint      run_writes [$];
  bit          run_write_errors [$];
  longint      mb_ends [NUM_MBIST][$];

  always @(negedge clk) begin
    bit          charged [SCHED_JOBS];
    int          h;
    int unsigned load;
    bit          any;
    sched_in_t   now_in;
    load = 0;
    any  = 1'b0;
    foreach (charged[j]) charged[j] = 1'b0;
    if (mon_on && por_n && rst_n) begin
      for (int c = 0; c < NUM_MBIST; c++) begin
        if ((mop[c].cmd == MCMD_WRITE || mop[c].cmd == MCMD_READ) && !lock) begin
          any = 1'b1;
          h   = model.holder(KIND_MARCH, c);
          if (h >= 0) charged[h] = 1'b1;
          else if (!mon_direct_ok) mon_error($sformatf("March ops on controller %0d with no charged job", c));
          act_note(h);
        end
      end
      if (d2d_test_en) begin
        any = 1'b1;
        h   = model.holder(KIND_ICT, 0);
        if (h >= 0) charged[h] = 1'b1;
        else if (!mon_direct_ok) mon_error("lane test drive with no charged job");
        act_note(h);
      end
      for (int e = 0; e < NUM_EPS; e++) begin
        if (ep_shift[e] || ep_cap[e]) begin
          any = 1'b1;
          h   = -1;
          foreach (model.jobs[j]) begin
            if (model.kind_of(j) == KIND_LBIST && model.charged(j) && model.jobs[j].mask[e]) h = j;
          end
          if (h >= 0) charged[h] = 1'b1;
          else if (!mon_direct_ok) mon_error($sformatf("endpoint %0d shifts with no charged job", e));
          act_note(h);
        end
      end
      foreach (charged[j]) if (charged[j]) load += int'(model.jobs[j].weight);
      if (any) mon_active_cycles++;
      if (load > mon_peak) mon_peak = load;
      if (load > int'(model.budget)) begin
        mon_error($sformatf("activity load %0d exceeds BUDGET %0d", load, model.budget));
      end
    end

    // First command or test drive of each take
    for (int i = 0; i < take_checks.size(); i++) begin
      if (take_checks[i].at != cycle) continue;
      // A stop, lock or reset in the first cycles of a run changes its start
      if (take_port_on && por_n && rst_n && !lock
          && model.jobs[take_checks[i].job].state == JS_RUNNING) begin
        if (take_checks[i].kind == KIND_MARCH) begin
          mcmd_e want;
          want = take_checks[i].all_sel ? MCMD_RUN_START : MCMD_ABORT;
          if (mop[take_checks[i].target].cmd != want) begin
            mon_error($sformatf("job %0d: op bus %0d carries %s two cycles after its take, expected %s",
                                take_checks[i].job, take_checks[i].target,
                                mop[take_checks[i].target].cmd.name(), want.name()));
          end
        end else if (!d2d_test_en) begin
          mon_error($sformatf("job %0d: o_d2d_test_en low three cycles after its take",
                              take_checks[i].job));
        end
      end
      take_checks.delete(i);
      i--;
    end

    // Every rise of the lane test drive belongs to an interconnect take
    // three cycles before it
    if (mon_on && por_n && rst_n && d2d_test_en && !test_en_q && !mon_direct_ok) begin
      bit found;
      found = 1'b0;
      foreach (model.takes[i]) begin
        if (model.takes[i].kind == KIND_ICT && longint'(model.takes[i].cycle) + 3 == longint'(cycle)) begin
          found = 1'b1;
        end
      end
      if (!found) mon_error("o_d2d_test_en rises with no interconnect take three cycles before");
    end
    test_en_q = d2d_test_en;

    // Model step, then the takes it saw
    now_in       = sin;
    now_in.cycle = longint'(cycle);
    model.step(now_in);
    if (now_in.reg_valid && now_in.reg_req.write && (now_in.reg_req.addr[7:0] == SR_CTRL)
        && now_in.reg_req.wdata[CMD_RUN]) begin
      run_writes.push_back(longint'(cycle));
      run_write_errors.push_back(model.rsp_r.error);
    end
    for (int k = 0; k < NUM_MBIST; k++) if (now_in.mb_end[k]) mb_ends[k].push_back(longint'(cycle));
    while (takes_seen < model.takes.size()) begin
      take_ev_t    ev;
      take_check_t tc;
      ev = model.takes[takes_seen];
      takes_seen++;
      take_cycles.push_back(longint'(ev.cycle));

      // Start spacing within the batch
      if (last_take > model.run_cycle) begin
        longint gap;
        gap = (model.stagger > 3) ? longint'(model.stagger) : 3;
        spacing_seen++;
        if (longint'(ev.cycle) - last_take < gap) begin
          mon_error($sformatf("job %0d taken %0d cycles after the last start, STAGGER %0d",
                              ev.job, longint'(ev.cycle) - last_take, model.stagger));
        end
      end
      last_take = longint'(ev.cycle);
      tc.kind    = ev.kind;
      tc.target  = ev.target;
      tc.job     = ev.job;
      tc.all_sel = model.jobs[ev.job].mask == '1;
      if (ev.kind == KIND_MARCH) tc.at = longint'(ev.cycle) + 2;
      else if (ev.kind == KIND_ICT) tc.at = longint'(ev.cycle) + 3;
      else continue;
      take_checks.push_back(tc);
    end
    if (!(por_n && rst_n)) act_clear();
  end

  // ===========================================================================
  // Register helpers
  // ===========================================================================
  function automatic logic [15:0] ra(input reg_block_e blk, input logic [7:0] off);
    return {blk, off};
  endfunction

  function automatic logic [15:0] sr(input logic [7:0] off);
    return {BLOCK_SCHED, off};
  endfunction

  function automatic logic [15:0] mb(input int unsigned c, input logic [7:0] off);
    return {8'(BLOCK_MBIST0 + c), off};
  endfunction

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    u_apb.write(addr, data, err);
    check(err === exp_err, $sformatf("APB write 0x%04h = 0x%08h answered error %b, expected %b",
                                     addr, data, err, exp_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    logic err;
    u_apb.read(addr, data, err);
    check(err === exp_err, $sformatf("APB read 0x%04h answered error %b, expected %b", addr, err,
                                     exp_err));
  endtask

  `include "kd_sched_top_tests.svh"

endmodule
