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
    if (mdefer.size() != 0) begin
      errors++;
      $display("ERROR %s: %0d cycles of endpoint activity never got their start tag", test_name,
               mdefer.size());
    end
    $display("INFO sched-top-%s.%0d: %0d takes, peak load seen %0d, %0d activity cycles, %0d direct, %0d ambiguous starts",
             test_name, seed, mtakes.size(), mon_peak, mon_active_cycles, mon_direct_cycles,
             mon_ambiguous);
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
    .i_rst_n (1'b1),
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
  // relay that a test can hold to delay every answer. A test can also close
  // the ring output of one endpoint, which holds back its own answers and
  // those of every endpoint before it.
  logic [NUM_EPS-1:0] ring_gate = '0;
  logic               relay_ready;

  assign ep_rin_valid[0] = 1'b0;
  assign ep_rin_flit[0]  = '0;
  for (genvar e = 1; e < NUM_EPS; e++) begin : g_ring
    assign ep_rin_valid[e] = ring_valid[e-1] && !ring_gate[e-1];
    assign ep_rin_flit[e]  = ring_flit[e-1];
    assign ring_ready[e-1] = ep_rin_ready[e] && !ring_gate[e-1];
  end
  assign ring_ready[NUM_EPS-1] = relay_ready && !ring_gate[NUM_EPS-1];

  kd_link_throttle u_ring_hold (
    .i_clk   (clk),
    .i_rst_n (net_rst_n),
    .i_valid (ring_valid[NUM_EPS-1] && !ring_gate[NUM_EPS-1]),
    .o_ready (relay_ready),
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
  // Scheduler ports seen by the monitor
  // ===========================================================================
  logic [NUM_MBIST-1:0] sp_mb_take;
  logic [NUM_MBIST-1:0] sp_mb_abort;
  logic [NUM_MBIST-1:0] sp_mb_end;
  logic [31:0]          sp_mb_mem_sel;
  logic                 sp_ict_take;
  logic                 sp_ict_abort;
  logic                 sp_ict_end;
  logic                 sp_req_take;
  pkt_req_t             sp_req;
  logic                 sp_reg_valid;
  reg_req_t             sp_reg_req;
  logic                 sp_rsp_valid;
  reg_rsp_t             sp_rsp;

  assign sp_mb_take    = u_harness.u_dut.u_sched.o_mb_start_valid & u_harness.u_dut.u_sched.i_mb_start_ready;
  assign sp_mb_abort   = u_harness.u_dut.u_sched.o_mb_abort;
  assign sp_mb_end     = u_harness.u_dut.u_sched.i_mb_end;
  assign sp_mb_mem_sel = u_harness.u_dut.u_sched.o_mb_mem_sel;
  assign sp_ict_take   = u_harness.u_dut.u_sched.o_ict_start_valid & u_harness.u_dut.u_sched.i_ict_start_ready;
  assign sp_ict_abort  = u_harness.u_dut.u_sched.o_ict_abort;
  assign sp_ict_end    = u_harness.u_dut.u_sched.i_ict_end;
  assign sp_req_take   = u_harness.u_dut.u_sched.o_net_req_valid & u_harness.u_dut.u_sched.i_net_req_ready;
  assign sp_req        = u_harness.u_dut.u_sched.o_net_req;
  assign sp_reg_valid  = u_harness.u_dut.u_sched.i_reg_valid;
  assign sp_reg_req    = u_harness.u_dut.u_sched.i_reg_req;
  assign sp_rsp_valid  = u_harness.u_dut.u_sched.o_reg_rsp_valid;
  assign sp_rsp        = u_harness.u_dut.u_sched.o_reg_rsp;

  // ===========================================================================
  // Budget monitor from engine activity at the ports
  // ===========================================================================
  // An engine is active in a cycle when its op bus carries a WRITE or READ
  // (under the lock too), when o_d2d_test_en is high, or when an endpoint
  // drives its shift or capture enable. It is charged with the weight that
  // the test wrote for the job whose start the monitor saw at the engine's
  // own port: the March handshake with its memory select, the interconnect
  // handshake that raises the test drive, or the start CONFIG packet at the
  // root's output with the tag of the READ behind it. Activity seen before
  // that tag is checked once the tag arrives. A start with no scheduler READ
  // behind it, or a run begun with no handshake, is a direct run and carries
  // no weight.
  //
  // A job stays charged for MON_HOLD cycles after its engines were last
  // active, so capture and element gaps do not drop it. The hold cannot
  // reach a job admitted on the charge that an end released: such a job is
  // picked from the cycle after the end at the earliest, offered two cycles
  // later and active no sooner than three cycles after its take, and an
  // engine ends no earlier than its last active cycle.
  //
  // The monitor does not see which of several table entries of one kind,
  // target and mask a handshake started, so it charges the lightest. It
  // charges nothing for a lost job whose engine has gone quiet, for an
  // engine idle more than MON_HOLD cycles inside a run, or for direct runs.
  localparam int unsigned MON_HOLD   = 5;
  localparam int          MON_DIRECT = -2;

  // Bench copy of the job table as written
  typedef struct {
    int          kind;
    int          target;
    logic [31:0] mask;
    int unsigned weight;
    logic [31:0] timeout;
    bit          cont;
    bit          compare;
    bit          barrier;
    bit          stop_on_fail;
  } job_cfg_t;

  job_cfg_t tbl [SCHED_JOBS];

  // One start seen at an engine port; an endpoint start waits for its tag
  typedef struct {
    int          job;
    bit          resolved;
    int unsigned weight;
    logic [7:0]  batch;
    longint      last_act;
  } mon_start_t;

  // Packet parse of one root output link
  typedef struct {
    int          pos;
    pkt_type_e   ptype;
    logic [31:0] mask;
    logic [31:0] reg_word;
    bit          sched_form;
    int          await;
  } mon_link_t;

  // Activity checked once the tags of its endpoint starts arrive
  typedef struct {
    longint      at;
    int unsigned weight [SCHED_JOBS];
    int          pend [8];
    int          npend;
  } mon_defer_t;

  // A scheduler READ tag at the root's output, once per packet
  typedef struct {
    longint      at;
    logic [31:0] tag;
    logic [31:0] mask;
  } mon_read_t;

  // A take of the batch, from the handshakes
  typedef struct {
    longint      at;
    int          kind;
    int          target;
    bit          all_sel;
  } mon_take_t;

  // A CTRL write at the scheduler's register port
  typedef struct {
    longint      at;
    logic [31:0] data;
  } mon_ctrl_t;

  // An answer pulse at the scheduler's sink tap
  typedef struct {
    longint      at;
    int          ep;
    logic [31:0] tag;
  } mon_ans_t;

  bit              mon_on            = 1'b0;
  bit              mon_direct_ok     = 1'b0;
  int unsigned     mon_errors        = 0;
  int unsigned     mon_peak          = 0;
  int unsigned     mon_ambiguous     = 0;
  longint unsigned mon_active_cycles = 0;
  longint unsigned mon_direct_cycles = 0;

  mon_start_t  mstarts [$];
  bit          mhot [int];
  mon_link_t   mlinks [NUM_ROUTERS];
  mon_defer_t  mdefer [$];
  int          mb_owner [NUM_MBIST];
  int          ict_owner = -1;
  int          ep_owner [NUM_EPS];
  bit          mon_started [SCHED_JOBS];
  int unsigned mon_budget  = 0;
  int unsigned mon_stagger = 0;
  logic [15:0] ict_take_q  = '0;
  logic        test_en_q   = 1'b0;
  int          ring_pos    = 0;
  int          ring_ep     = 0;
  bit          reg_req_q   = 1'b0;
  reg_req_t    reg_req_r;

  // Takes, tags and answers seen at the ports, for the spacing checks and
  // the cases that place events in one cycle
  mon_take_t   mtakes [$];
  mon_take_t   take_checks [$];
  mon_read_t   sched_reads [$];
  longint      stop_takes [$];
  mon_ans_t    ans_events [$];
  longint      lock_rises [$];
  longint      done_pulses [$];
  logic        lock_q = 1'b0;
  longint      last_take    = -1;
  longint      run_at       = -1;
  int unsigned spacing_seen = 0;

  // RUN and other CTRL writes and March end reports at the scheduler's
  // ports, which place a write in the cycle of a late report
  longint      run_writes [$];
  bit          run_write_errors [$];
  mon_ctrl_t   ctrl_writes [$];
  longint      mb_ends [NUM_MBIST][$];

  function automatic void mon_error(input string msg);
    mon_errors++;
    if (mon_errors <= 20) $display("ERROR %s seed=%0d cycle=%0d monitor: %s", test_name, seed,
                                   cycle, msg);
  endfunction

  function automatic int mon_new(input int job, input int unsigned weight, input bit resolved);
    mon_start_t s;
    s.job      = job;
    s.resolved = resolved;
    s.weight   = weight;
    s.batch    = '0;
    s.last_act = -1;
    mstarts.push_back(s);
    return mstarts.size() - 1;
  endfunction

  function automatic void mon_active(input int id);
    mstarts[id].last_act = longint'(cycle);
    mhot[id]             = 1'b1;
  endfunction

  // The lightest armed entry that a March or interconnect handshake can
  // have started
  function automatic int mon_pick(input int kind, input int target, input logic [31:0] mask);
    int          best;
    int unsigned found;
    best  = -1;
    found = 0;
    foreach (tbl[j]) begin
      if (tbl[j].kind != kind || mon_started[j] || tbl[j].weight > mon_budget) continue;
      if (kind == KIND_MARCH && (tbl[j].target != target || tbl[j].mask != mask)) continue;
      if (best >= 0 && tbl[j].weight != tbl[best].weight) found++;
      if (best < 0 || tbl[j].weight < tbl[best].weight) best = j;
    end
    if (found != 0) mon_ambiguous++;
    if (best < 0) begin
      mon_error($sformatf("%s start on engine %0d with mask 0x%08h matches no armed entry of the table",
                          (kind == KIND_MARCH) ? "March" : "interconnect", target, mask));
    end else mon_started[best] = 1'b1;
    return best;
  endfunction

  function automatic void mon_check_load(input longint at, input int unsigned weight [SCHED_JOBS]);
    int unsigned load;
    load = 0;
    foreach (weight[j]) load += weight[j];
    if (load > mon_peak) mon_peak = load;
    if (load > mon_budget) mon_error($sformatf("activity load %0d in cycle %0d exceeds BUDGET %0d",
                                               load, at, mon_budget));
  endfunction

  // Deferred cycles whose endpoint starts all have their tags now
  function automatic void mon_settle();
    for (int i = 0; i < mdefer.size(); i++) begin
      bit          done;
      int unsigned w [SCHED_JOBS];
      done = 1'b1;
      w    = mdefer[i].weight;
      for (int p = 0; p < mdefer[i].npend; p++) begin
        mon_start_t s;
        s = mstarts[mdefer[i].pend[p]];
        if (!s.resolved) done = 1'b0;
        else if (s.job >= 0 && s.weight > w[s.job]) w[s.job] = s.weight;
      end
      if (!done) continue;
      mon_check_load(mdefer[i].at, w);
      mdefer.delete(i);
      i--;
    end
  endfunction

  function automatic void mon_resolve(input int id, input int job, input logic [7:0] batch);
    mstarts[id].resolved = 1'b1;
    mstarts[id].job      = job;
    mstarts[id].batch    = batch;
    mstarts[id].weight   = (job >= 0) ? tbl[job].weight : 0;
    if (job == MON_DIRECT && !mon_direct_ok) mon_error("logic BIST start with no scheduler READ behind it");
    mon_settle();
  endfunction

  function automatic void mon_reset();
    foreach (mb_owner[k]) mb_owner[k] = -1;
    foreach (ep_owner[e]) ep_owner[e] = -1;
    foreach (mlinks[r]) begin
      mlinks[r].pos   = 0;
      mlinks[r].await = -1;
    end
    if (mdefer.size() != 0) mon_error("activity of an endpoint start cut by a reset before its tag");
    mdefer.delete();
    mhot.delete();
    foreach (mon_started[j]) mon_started[j] = 1'b0;
    ict_owner   = -1;
    ring_pos    = 0;
    mon_budget  = 0;
    mon_stagger = 0;
    reg_req_q   = 1'b0;
    take_checks.delete();
  endfunction

  initial mon_reset();

  // One flit at the root's output towards router r
  function automatic void mon_root_flit(input int r, input flit_t f);
    if (mlinks[r].pos == 0) begin
      pkt_hdr_t h;
      h = pkt_hdr_t'(f.data);
      mlinks[r].ptype      = h.ptype;
      mlinks[r].sched_form = h.length == PKT_LEN_W'(START_LEN);
      if (mlinks[r].await >= 0 && h.ptype != PKT_READ) begin
        mon_resolve(mlinks[r].await, MON_DIRECT, '0);
        mlinks[r].await = -1;
      end
    end else if (mlinks[r].pos == 1) begin
      mlinks[r].mask = f.data;
    end else if (mlinks[r].ptype == PKT_CONFIG && !f.abort) begin
      // Only a clear pair and a control pair can come from the scheduler
      if ((mlinks[r].pos == 2 && f.data != 32'(EP_REG_CTRL)) || (mlinks[r].pos == 3 && f.data != 32'h1)
          || (mlinks[r].pos == 4 && f.data != 32'(EP_REG_LB_CTRL))) mlinks[r].sched_form = 1'b0;
      if (mlinks[r].pos % 2 == 0) mlinks[r].reg_word = f.data;
      else if (mlinks[r].reg_word == 32'(EP_REG_LB_CTRL)
               && (f.data[LB_CTRL_START_BIT] || f.data[LB_CTRL_CONTINUE_BIT])) begin
        int id;
        if (mlinks[r].await >= 0) mon_resolve(mlinks[r].await, MON_DIRECT, '0);
        id = mon_new(-1, 0, 1'b0);
        for (int e = 8 * r; e < 8 * r + 8; e++) if (mlinks[r].mask[e]) ep_owner[e] = id;
        if (mlinks[r].sched_form) mlinks[r].await = id;
        else begin
          mlinks[r].await = -1;
          mon_resolve(id, MON_DIRECT, '0);
        end
      end
    end else if (mlinks[r].ptype == PKT_READ && mlinks[r].pos == 2 && !f.abort) begin
      logic [31:0] tag;
      int          first;
      tag = f.data;
      if (mlinks[r].await >= 0) begin
        if (tag[SCHED_TAG_BIT] && !tag[TAG_STOP_BIT]) begin
          int j;
          j = int'(tag[3:0]);
          if (tbl[j].kind != KIND_LBIST || tbl[j].mask != mlinks[r].mask) begin
            mon_error($sformatf("start tag of job %0d with mask 0x%08h, table kind %0d mask 0x%08h",
                                j, mlinks[r].mask, tbl[j].kind, tbl[j].mask));
          end
          mon_resolve(mlinks[r].await, j, tag[15:8]);
        end else mon_resolve(mlinks[r].await, MON_DIRECT, '0);
        mlinks[r].await = -1;
      end
      first = 0;
      while (first < NUM_ROUTERS - 1 && mlinks[r].mask[8*first+:8] == 0) first++;
      if (tag[SCHED_TAG_BIT] && first == r) begin
        mon_read_t rd;
        rd.at   = longint'(cycle);
        rd.tag  = tag;
        rd.mask = mlinks[r].mask;
        sched_reads.push_back(rd);
      end
    end
    mlinks[r].pos = (f.last || f.abort) ? 0 : mlinks[r].pos + 1;
  endfunction

  // One flit at the hub's ring input: an answer ends its endpoint's share
  // of the job that its tag names
  function automatic void mon_ring_flit(input flit_t f);
    if (ring_pos == 0) begin
      resp_hdr_t h;
      h       = resp_hdr_t'(f.data);
      ring_ep = int'(h.ep_id);
    end else if (ring_pos == 1 && f.data[SCHED_TAG_BIT]) begin
      int id;
      id = ep_owner[ring_ep];
      if (id >= 0 && mstarts[id].resolved && mstarts[id].job == int'(f.data[3:0])
          && mstarts[id].batch == f.data[15:8]) ep_owner[ring_ep] = -1;
    end
    ring_pos = (f.last || f.abort) ? 0 : ring_pos + 1;
  endfunction

  // A take of the batch: spacing from the previous one
  function automatic void mon_take(input int kind, input int target, input bit all_sel);
    mon_take_t t;
    longint    gap;
    t.at      = longint'(cycle);
    t.kind    = kind;
    t.target  = target;
    t.all_sel = all_sel;
    mtakes.push_back(t);
    if (last_take > run_at) begin
      gap = (mon_stagger > 3) ? longint'(mon_stagger) : 3;
      spacing_seen++;
      if (t.at - last_take < gap) begin
        mon_error($sformatf("start taken %0d cycles after the last one, STAGGER %0d",
                            t.at - last_take, mon_stagger));
      end
    end
    last_take = t.at;
    if (kind != KIND_LBIST) take_checks.push_back(t);
  endfunction

  always @(negedge clk) begin
    int unsigned weight [SCHED_JOBS];
    int          pend [8];
    int          npend;
    int          cold [$];
    bit          any;
    sched_in_t   now_in;

    // Register port: BUDGET, STAGGER and commands that the scheduler took
    if (reg_req_q && sp_rsp_valid && !sp_rsp.error && reg_req_r.write) begin
      unique case (reg_req_r.addr[7:0])
        SR_BUDGET:  mon_budget  = int'(reg_req_r.wdata[15:0]);
        SR_STAGGER: mon_stagger = int'(reg_req_r.wdata[9:0]);
        SR_CTRL: begin
          if (reg_req_r.wdata[CMD_RUN]) begin
            run_at = longint'(cycle) - 1;
            foreach (mon_started[j]) mon_started[j] = 1'b0;
          end
        end
        default: ;
      endcase
    end
    reg_req_q = sp_reg_valid;
    reg_req_r = sp_reg_req;
    if (sp_reg_valid && sp_reg_req.write && sp_reg_req.addr[7:0] == SR_CTRL) begin
      mon_ctrl_t c;
      c.at   = longint'(cycle);
      c.data = sp_reg_req.wdata;
      ctrl_writes.push_back(c);
    end

    if (!(por_n && rst_n)) mon_reset();
    else if (mon_on) begin
      // No start request is offered in a locked cycle
      if (u_harness.u_dut.u_sched.i_lock
          && (u_harness.u_dut.u_sched.o_mb_start_valid != 0 || u_harness.u_dut.u_sched.o_ict_start_valid
              || u_harness.u_dut.u_sched.o_net_req_valid)) begin
        mon_error("start request offered while i_lock is high");
      end

      // Starts at the engine ports
      for (int k = 0; k < NUM_MBIST; k++) begin
        if (sp_mb_take[k]) begin
          int j;
          j           = mon_pick(KIND_MARCH, k, sp_mb_mem_sel);
          mb_owner[k] = mon_new(j, (j >= 0) ? tbl[j].weight : 0, 1'b1);
          mon_take(KIND_MARCH, k, sp_mb_mem_sel == '1);
        end else if (mop[k].cmd == MCMD_RUN_START
                     && (mb_owner[k] < 0 || mstarts[mb_owner[k]].job == MON_DIRECT)) begin
          if (!mon_direct_ok) mon_error($sformatf("March run on controller %0d with no handshake", k));
          mb_owner[k] = mon_new(MON_DIRECT, 0, 1'b1);
        end
      end
      ict_take_q = {ict_take_q[14:0], sp_ict_take};
      if (sp_ict_take) begin
        int j;
        j         = mon_pick(KIND_ICT, 0, '0);
        ict_owner = mon_new(j, (j >= 0) ? tbl[j].weight : 0, 1'b1);
        mon_take(KIND_ICT, 0, 1'b1);
      end
      if (sp_req_take && sp_req.spec.ptype_sel == PSEL_CONFIG) begin
        if (sp_req.length == 20'(START_LEN)) mon_take(KIND_LBIST, 0, 1'b0);
        else stop_takes.push_back(longint'(cycle));
      end
      if (d2d_test_en && !test_en_q && !ict_take_q[3]) begin
        if (!mon_direct_ok) mon_error("o_d2d_test_en rises other than three cycles after an interconnect take");
        ict_owner = mon_new(MON_DIRECT, 0, 1'b1);
      end
      test_en_q = d2d_test_en;
      for (int r = 0; r < NUM_ROUTERS; r++) if (net_valid[r] && net_ready[r]) mon_root_flit(r, net_flit[r]);

      // Activity of this cycle
      any = 1'b0;
      for (int k = 0; k < NUM_MBIST; k++) begin
        if (mop[k].cmd == MCMD_WRITE || mop[k].cmd == MCMD_READ) begin
          any = 1'b1;
          if (mb_owner[k] < 0) mon_error($sformatf("March ops on controller %0d with no start seen", k));
          else mon_active(mb_owner[k]);
        end
      end
      if (d2d_test_en) begin
        any = 1'b1;
        if (ict_owner < 0) mon_error("lane test drive with no start seen");
        else mon_active(ict_owner);
      end
      for (int e = 0; e < NUM_EPS; e++) begin
        if (ep_shift[e] || ep_cap[e]) begin
          any = 1'b1;
          if (ep_owner[e] < 0) mon_error($sformatf("endpoint %0d shifts with no start seen", e));
          else mon_active(ep_owner[e]);
        end
      end
      if (any) mon_active_cycles++;

      // Load of the jobs active within the hold
      foreach (weight[j]) weight[j] = 0;
      npend = 0;
      cold.delete();
      foreach (mhot[id]) begin
        mon_start_t s;
        s = mstarts[id];
        if (s.last_act + longint'(MON_HOLD) < longint'(cycle)) begin
          cold.push_back(id);
          continue;
        end
        if (!s.resolved) begin
          if (npend < 8) pend[npend] = id;
          npend++;
        end else if (s.job >= 0) begin
          if (s.weight > weight[s.job]) weight[s.job] = s.weight;
        end else if (s.last_act == longint'(cycle)) mon_direct_cycles++;
      end
      foreach (cold[i]) mhot.delete(cold[i]);
      if (npend == 0) mon_check_load(longint'(cycle), weight);
      else begin
        mon_defer_t d;
        if (npend > 8) mon_error("more than eight endpoint starts wait for their tags");
        d.at     = longint'(cycle);
        d.weight = weight;
        d.pend   = pend;
        d.npend  = (npend > 8) ? 8 : npend;
        mdefer.push_back(d);
      end

      // Ends at the engine ports, after this cycle's activity
      for (int k = 0; k < NUM_MBIST; k++) if (sp_mb_end[k]) mb_owner[k] = -1;
      if (sp_ict_end) ict_owner = -1;
      if (hub_ring_valid && hub_ring_ready) mon_ring_flit(hub_ring_flit);

      // First command or test drive of each take, unless an abort, the lock
      // or a reset came in its first cycles
      for (int i = 0; i < take_checks.size(); i++) begin
        bit march;
        march = take_checks[i].kind == KIND_MARCH;
        if (take_checks[i].at + (march ? 2 : 3) != longint'(cycle)) continue;
        if (!lock && march) begin
          mcmd_e want;
          want = take_checks[i].all_sel ? MCMD_RUN_START : MCMD_ABORT;
          if (mop[take_checks[i].target].cmd != want) begin
            mon_error($sformatf("op bus %0d carries %s two cycles after a take, expected %s",
                                take_checks[i].target, mop[take_checks[i].target].cmd.name(),
                                want.name()));
          end
        end else if (!lock && !d2d_test_en) begin
          mon_error("o_d2d_test_en low three cycles after an interconnect take");
        end
        take_checks.delete(i);
        i--;
      end
    end

    // An abort pulse in the take cycle or the next cancels the check
    for (int i = 0; i < take_checks.size(); i++) begin
      bit stopped;
      if (longint'(cycle) - take_checks[i].at > 1) continue;
      stopped = (take_checks[i].kind == KIND_MARCH) ? sp_mb_abort[take_checks[i].target] : sp_ict_abort;
      if (stopped) begin
        take_checks.delete(i);
        i--;
      end
    end

    // Model step, then the events that the cases place
    now_in       = sin;
    now_in.cycle = longint'(cycle);
    model.step(now_in);
    if (now_in.reg_valid && now_in.reg_req.write && (now_in.reg_req.addr[7:0] == SR_CTRL)
        && now_in.reg_req.wdata[CMD_RUN]) begin
      run_writes.push_back(longint'(cycle));
      run_write_errors.push_back(model.rsp_r.error);
    end
    for (int k = 0; k < NUM_MBIST; k++) if (now_in.mb_end[k]) mb_ends[k].push_back(longint'(cycle));
    if (now_in.lock && !lock_q) lock_rises.push_back(longint'(cycle));
    lock_q = now_in.lock;
    if (u_harness.u_dut.u_sched.o_irq_done) done_pulses.push_back(longint'(cycle));
    if (now_in.ans_valid) begin
      mon_ans_t a;
      a.at  = longint'(cycle);
      a.ep  = int'(now_in.ans_ep);
      a.tag = now_in.ans_tag;
      ans_events.push_back(a);
    end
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
