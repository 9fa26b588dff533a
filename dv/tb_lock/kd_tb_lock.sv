// =============================================================================
// kd_tb_lock.sv : lifecycle-lock tests of one quadrant at the top level
// =============================================================================

`timescale 1ns / 1ps

module kd_tb_lock;

  import kd_pkg::*;
  import kd_ref_pkg::*;
  import kd_asm_pkg::*;
  import kd_fuse_ref_pkg::*;

  localparam int unsigned NUM_EP     = ROUTER_FANOUT;
  localparam int unsigned NUM_COLLAR = 6;
  localparam int unsigned BSR_LEN    = 12;
  localparam realtime     CLK_HALF   = 1.302;

  // Collar places and geometries: collars 0 to 3 of controller 0, collar 7
  // of controller 1 and collar 9 of controller 2
  localparam int unsigned C_CTRL  [NUM_COLLAR] = '{0, 0, 0, 0, 1, 2};
  localparam int unsigned C_SLOT  [NUM_COLLAR] = '{0, 1, 2, 3, 7, 9};
  localparam int unsigned C_DEPTH [NUM_COLLAR] = '{64, 128, 256, 64, 64, 128};
  localparam int unsigned C_WIDTH [NUM_COLLAR] = '{8, 16, 32, 72, 16, 8};
  localparam int unsigned C_LAT   [NUM_COLLAR] = '{1, 2, 3, 1, 2, 1};
  localparam int unsigned C_SROWS [NUM_COLLAR] = '{1, 2, 1, 4, 2, 1};
  localparam int unsigned C_SCOLS [NUM_COLLAR] = '{0, 1, 0, 2, 1, 1};

  function automatic int collar_at(input int unsigned c, input int unsigned k);
    for (int i = 0; i < int'(NUM_COLLAR); i++)
      if (C_CTRL[i] == c && C_SLOT[i] == k) return i;
    return -1;
  endfunction

  // ===========================================================================
  // Clock, resets and cycle count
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
  logic                        tck;
  logic                        trst_n;
  logic                        tms;
  logic                        tdi;
  logic                        tdo;
  logic                        tdo_en;
  logic                        bsr_capture;
  logic                        bsr_shift;
  logic                        bsr_update;
  logic                        bsr_mode;
  logic                        bsr_highz;
  logic                        bsr_tdi;
  logic                        bsr_tdo;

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

  logic [NUM_CHAIN_PORTS-1:0]  chain_si;
  logic [NUM_SYNC-1:0]         sync_out;

  logic [NUM_ROUTERS-1:0]      net_valid;
  logic [NUM_ROUTERS-1:0]      net_ready;
  flit_t [NUM_ROUTERS-1:0]     net_flit;
  logic                        ring_valid;
  logic                        ring_ready;
  flit_t                       ring_flit;

  mop_t [NUM_MBIST-1:0]        mop;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]           mfail;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]           mrb_valid;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0][RB_W-1:0] mrb_data;

  logic [FUSE_AW-1:0]          fuse_addr;
  logic [FUSE_BIT_W-1:0]       fuse_bit;
  logic                        fuse_read;
  logic                        fuse_prog;
  logic [DATA_W-1:0]           fuse_rdata;

  logic [D2D_LANES-1:0]        d2d_tx;
  logic                        d2d_test_en;
  logic [D2D_LANES-1:0]        d2d_rx;
  logic                        lock;

  // Router outputs to the endpoints
  logic [NUM_EP-1:0]           rt_valid;
  logic [NUM_EP-1:0]           rt_ready;
  flit_t [NUM_EP-1:0]          rt_flit;
  // Ring: index e is the output of endpoint e
  logic [NUM_EP-1:0]           ep_ring_valid;
  logic [NUM_EP-1:0]           ep_ring_ready;
  flit_t [NUM_EP-1:0]          ep_ring_flit;
  logic [NUM_EP-1:0]           ep_scan_en;
  logic [NUM_EP-1:0]           ep_shift_en;
  logic [NUM_EP-1:0]           ep_cap_en;
  logic [NUM_EP-1:0][MAX_CHAINS-1:0] ep_scan_in;
  logic [NUM_EP-1:0][MAX_CHAINS-1:0] ep_scan_out;

  logic [NUM_COLLAR-1:0]       sram_wr;
  // Checker self-test: one forced event per monitored signal group
  logic [3:0]                  inject = '0;

  // o_func_rst_n is low whenever i_por_n is; the AND gives the far tops a
  // reset edge at time zero, before kd_top's own output is defined
  logic                        far_rst_n;
  logic                        far_start = 1'b1;
  initial #0.05 far_start = 1'b0;
  assign far_rst_n = far_start | (func_rst_n & por_n);

  // ===========================================================================
  // Device under test
  // ===========================================================================
  kd_quad_harness u_harness (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_por_n       (por_n),
    .o_func_rst_n  (func_rst_n),
    .i_instance    (2'd0),
    .i_tck         (tck),
    .i_trst_n      (trst_n),
    .i_tms         (tms),
    .i_tdi         (tdi),
    .o_tdo         (tdo),
    .o_tdo_en      (tdo_en),
    .o_bsr_capture (bsr_capture),
    .o_bsr_shift   (bsr_shift),
    .o_bsr_update  (bsr_update),
    .o_bsr_mode    (bsr_mode),
    .o_bsr_highz   (bsr_highz),
    .o_bsr_tdi     (bsr_tdi),
    .i_bsr_tdo     (bsr_tdo),
    .i_psel        (psel),
    .i_penable     (penable),
    .i_pwrite      (pwrite),
    .i_paddr       (paddr),
    .i_pwdata      (pwdata),
    .i_pstrb       (pstrb),
    .i_pprot       (pprot),
    .o_pready      (pready),
    .o_prdata      (prdata),
    .o_pslverr     (pslverr),
    .o_irq         (irq),
    .o_chain_si    (chain_si),
    .i_chain_so    (chain_si),
    .o_sync        (sync_out),
    .i_sync        (sync_out),
    .o_net_valid   (net_valid),
    .i_net_ready   (net_ready),
    .o_net_flit    (net_flit),
    .i_ring_valid  (ring_valid),
    .o_ring_ready  (ring_ready),
    .i_ring_flit   (ring_flit),
    .o_mop         (mop),
    .i_mfail       (mfail),
    .i_mrb_valid   (mrb_valid),
    .i_mrb_data    (mrb_data),
    .o_fuse_addr   (fuse_addr),
    .o_fuse_bit    (fuse_bit),
    .o_fuse_read   (fuse_read),
    .o_fuse_prog   (fuse_prog),
    .i_fuse_rdata  (fuse_rdata),
    .o_d2d_tx      (d2d_tx),
    .o_d2d_test_en (d2d_test_en),
    .i_d2d_rx      (d2d_rx),
    .o_lock        (lock)
  );

  // Fault-free package
  assign d2d_rx = d2d_tx;

  // ===========================================================================
  // eFuse macro
  // ===========================================================================
  // The macro sees no strobe during power-on reset, where random initial
  // flop values are not yet reset in simulation
  kd_efuse_model u_fuse (
    .i_clk   (clk),
    .i_rst_n (1'b1),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read & por_n),
    .i_prog  (fuse_prog & por_n),
    .o_rdata (fuse_rdata)
  );

  // ===========================================================================
  // Network: router 0 with eight endpoints; routers 1 to 3 are sinks
  // ===========================================================================
  assign net_ready[NUM_ROUTERS-1:1] = '1;

  kd_net_router u_router (
    .i_clk       (clk),
    .i_rst_n     (far_rst_n),
    .i_router_id (2'd0),
    .i_valid     (net_valid[0]),
    .o_ready     (net_ready[0]),
    .i_flit      (net_flit[0]),
    .o_valid     (rt_valid),
    .i_ready     (rt_ready),
    .o_flit      (rt_flit)
  );

  for (genvar e = 0; e < NUM_EP; e++) begin : g_ep
    logic  ring_in_valid;
    flit_t ring_in_flit;
    logic  ring_out_ready;
    if (e == 0) begin : g_first
      assign ring_in_valid = 1'b0;
      assign ring_in_flit  = '0;
    end else begin : g_next
      assign ring_in_valid = ep_ring_valid[e-1];
      assign ring_in_flit  = ep_ring_flit[e-1];
    end
    if (e == NUM_EP - 1) begin : g_last
      assign ring_out_ready = ring_ready;
    end else begin : g_mid
      assign ring_out_ready = ep_ring_ready[e+1];
    end

    kd_scan_ep u_ep (
      .i_clk        (clk),
      .i_rst_n      (far_rst_n),
      .i_lock       (lock),
      .i_ep_id      (EP_ID_W'(e)),
      .i_valid      (rt_valid[e]),
      .o_ready      (rt_ready[e]),
      .i_flit       (rt_flit[e]),
      .i_ring_valid (ring_in_valid),
      .o_ring_ready (ep_ring_ready[e]),
      .i_ring_flit  (ring_in_flit),
      .o_ring_valid (ep_ring_valid[e]),
      .i_ring_ready (ring_out_ready),
      .o_ring_flit  (ep_ring_flit[e]),
      .o_scan_en    (ep_scan_en[e]),
      .o_shift_en   (ep_shift_en[e]),
      .o_cap_en     (ep_cap_en[e]),
      .o_scan_in    (ep_scan_in[e]),
      .i_scan_out   (ep_scan_out[e])
    );

    kd_lock_core u_core (
      .i_clk      (clk),
      .i_scan_en  (ep_scan_en[e]),
      .i_shift_en (ep_shift_en[e]),
      .i_cap_en   (ep_cap_en[e]),
      .i_scan_in  (ep_scan_in[e]),
      .o_scan_out (ep_scan_out[e])
    );
  end

  assign ring_valid = ep_ring_valid[NUM_EP-1];
  assign ring_flit  = ep_ring_flit[NUM_EP-1];

  // ===========================================================================
  // March collars; the returns of empty places are tied to zero
  // ===========================================================================
  // A test can reset one collar alone, or put its own command on one
  // collar's op bus for a cycle in place of the controller's
  logic [NUM_COLLAR-1:0] collar_rst_force = '0;
  logic [NUM_COLLAR-1:0] mop_force        = '0;
  mop_t                  mop_forced       = '0;

  for (genvar c = 0; c < NUM_MBIST; c++) begin : g_mret
    for (genvar k = 0; k < COLLARS_PER_MBIST; k++) begin : g_slot
      if (collar_at(c, k) < 0) begin : g_tie
        assign mfail[c][k]     = 1'b0;
        assign mrb_valid[c][k] = 1'b0;
        assign mrb_data[c][k]  = '0;
      end
    end
  end

  for (genvar k = 0; k < NUM_COLLAR; k++) begin : g_collar
    localparam int unsigned DEPTH = C_DEPTH[k];
    localparam int unsigned WIDTH = C_WIDTH[k];
    localparam int unsigned AW    = $clog2(DEPTH);

    logic             sram_en;
    logic             sram_we;
    logic [AW-1:0]    sram_addr;
    logic [WIDTH-1:0] sram_wdata;
    logic [WIDTH-1:0] sram_rdata;
    logic [WIDTH-1:0] func_rdata;
    logic [MAX_SPARE_ROWS-1:0]           srow_en;
    logic [MAX_SPARE_ROWS-1:0][AW-1:0]   srow_addr;
    logic [MAX_SPARE_COLS-1:0]           scol_en;
    logic [MAX_SPARE_COLS-1:0][7:0]      scol_bit;
    logic             collar_rst_n;
    mop_t             collar_mop;

    // The collars take the functional reset of kd_top's input, not
    // o_func_rst_n, so that they hold the repair the boot broadcasts
    assign collar_rst_n = rst_n & por_n & ~collar_rst_force[k];
    assign collar_mop   = mop_force[k] ? mop_forced : mop[C_CTRL[k]];

    kd_mem_collar #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .RD_LAT     (C_LAT[k]),
      .SPARE_ROWS (C_SROWS[k]),
      .SPARE_COLS (C_SCOLS[k])
    ) u_collar (
      .i_clk        (clk),
      .i_rst_n      (collar_rst_n),
      .i_lock       (lock),
      .i_collar_id  (COLLAR_ID_W'(C_SLOT[k])),
      .i_mop        (collar_mop),
      .o_fail       (mfail[C_CTRL[k]][C_SLOT[k]]),
      .o_rb_valid   (mrb_valid[C_CTRL[k]][C_SLOT[k]]),
      .o_rb_data    (mrb_data[C_CTRL[k]][C_SLOT[k]]),
      .i_func_en    (1'b0),
      .i_func_we    (1'b0),
      .i_func_addr  ('0),
      .i_func_wdata ('0),
      .o_func_rdata (func_rdata),
      .o_sram_en    (sram_en),
      .o_sram_we    (sram_we),
      .o_sram_addr  (sram_addr),
      .o_sram_wdata (sram_wdata),
      .i_sram_rdata (sram_rdata),
      .o_srow_en    (srow_en),
      .o_srow_addr  (srow_addr),
      .o_scol_en    (scol_en),
      .o_scol_bit   (scol_bit)
    );

    kd_lock_sram #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .RD_LAT     (C_LAT[k]),
      .SPARE_ROWS (C_SROWS[k]),
      .SPARE_COLS (C_SCOLS[k])
    ) u_sram (
      .i_clk       (clk),
      .i_en        (sram_en),
      .i_we        (sram_we),
      .i_addr      (sram_addr),
      .i_wdata     (sram_wdata),
      .o_rdata     (sram_rdata),
      .i_srow_en   (srow_en),
      .i_srow_addr (srow_addr),
      .i_scol_en   (scol_en),
      .i_scol_bit  (scol_bit)
    );

    assign sram_wr[k] = sram_en && sram_we;
  end

  // ===========================================================================
  // Control-path models
  // ===========================================================================
  kd_bsr_model #(
    .LEN (BSR_LEN)
  ) u_bsr (
    .i_tck     (tck),
    .i_capture (bsr_capture),
    .i_shift   (bsr_shift),
    .i_update  (bsr_update),
    .i_tdi     (bsr_tdi),
    .o_tdo     (bsr_tdo)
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

  logic jtag_tck;
  logic jtag_trst_n;
  logic trst_force_n = 1'b1;
  logic tck_en       = 1'b1;
  kd_jtag_bfm #(
    .NUM_DEV  (1),
    .MAX_BITS (128)
  ) u_jtag (
    .o_tck    (jtag_tck),
    .o_trst_n (jtag_trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo)
  );
  assign trst_n = jtag_trst_n & trst_force_n;
  // TCK is gated off from a forced TRST until the BFM's operation has ended,
  // so the TAP never follows TMS meant for another state
  assign tck    = jtag_tck & tck_en;

  // ===========================================================================
  // Lock checker
  // ===========================================================================
  kd_lock_checker #(
    .NUM_EP     (NUM_EP),
    .NUM_COLLAR (NUM_COLLAR)
  ) u_chk (
    .i_clk         (clk),
    .i_por_n       (por_n),
    .i_lock        (lock),
    .i_irq         (irq),
    .i_scan_en     (ep_scan_en),
    .i_shift_en    (ep_shift_en | NUM_EP'(inject[0])),
    .i_cap_en      (ep_cap_en),
    .i_sram_wr     (sram_wr | NUM_COLLAR'(inject[1])),
    .i_d2d_test_en (d2d_test_en | inject[2]),
    .i_bsr_mode    (bsr_mode | inject[3]),
    .i_bsr_highz   (bsr_highz),
    .i_bsr_update  (bsr_update),
    .i_bsr_capture (bsr_capture),
    .i_bsr_shift   (bsr_shift),
    .i_fuse_read   (fuse_read),
    .i_fuse_addr   (fuse_addr)
  );

  // ===========================================================================
  // Activity monitors
  // ===========================================================================
  longint unsigned tck_edges      = 0;
  longint unsigned net_flits      = 0;
  longint unsigned net_abort_flits = 0;
  longint unsigned net_last_cycle = 0;
  longint unsigned net_abort_cycle = 0;
  longint unsigned shift_cycles   = 0;
  longint unsigned mop_rw         = 0;
  longint unsigned mop_rw_cycle   = 0;
  longint unsigned mop_abort_cycle = 0;
  longint unsigned sync_changes   = 0;
  longint unsigned sync_cycle     = 0;
  longint unsigned d2d_cycles     = 0;
  longint unsigned bsr_updates    = 0;
  longint unsigned lock_rise_cycle = 0;
  logic [NUM_SYNC-1:0] sync_q = '0;
  logic                lock_mq = 1'b1;

  always @(posedge tck) tck_edges++;
  always @(posedge tck) if (bsr_update && por_n) bsr_updates++;

  always @(posedge clk) begin
    if (net_valid[0] && net_ready[0]) begin
      net_flits++;
      net_last_cycle = cycle;
      if (net_flit[0].abort) begin
        net_abort_flits++;
        net_abort_cycle = cycle;
      end
    end
    if (|ep_shift_en) shift_cycles++;
    if (mop[0].cmd inside {MCMD_WRITE, MCMD_READ}) begin
      mop_rw++;
      mop_rw_cycle = cycle;
    end
    if (mop[0].cmd == MCMD_ABORT) mop_abort_cycle = cycle;
    if (sync_out !== sync_q) begin
      sync_changes++;
      sync_cycle = cycle;
    end
    sync_q = sync_out;
    if (d2d_test_en) d2d_cycles++;
    if (lock === 1'b1 && lock_mq !== 1'b1) lock_rise_cycle = cycle;
    lock_mq = lock;
  end

  // ===========================================================================
  // Run control
  // ===========================================================================
  string           test_name;
  int unsigned     seed;
  longint unsigned watchdog_limit = 2_000_000;
  int unsigned     errors = 0;
  int unsigned     checks = 0;
  int unsigned     rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(input int unsigned lo, input int unsigned hi);
    return lo + (rnd() % (hi - lo + 1));
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  task automatic check_eq(input logic [63:0] seen, input logic [63:0] expected,
                          input string what);
    checks++;
    if (seen !== expected)
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endtask

  task automatic finish_test();
    checks++;
    if (u_chk.violations != 0) begin
      errors++;
      foreach (u_chk.first_msgs[i])
        $display("ERROR %s seed=%0d lock checker: %s", test_name, seed, u_chk.first_msgs[i]);
    end
    if (u_fuse.violations != 0) begin
      errors++;
      $display("ERROR %s seed=%0d eFuse model: %0d access violations", test_name, seed,
               u_fuse.violations);
    end
    if (errors == 0)
      $display("PASS %s seed=%0d cycles=%0d checks=%0d", test_name, seed, cycle, checks);
    else
      $display("FAIL %s seed=%0d cycles=%0d errors=%0d checks=%0d", test_name, seed, cycle,
               errors, checks);
    $finish;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        $display("FAIL %s seed=%0d watchdog: %0d cycles", test_name, seed, cycle);
        $finish;
      end
    end
  end

  // ===========================================================================
  // Power-on and fuse image
  // ===========================================================================
  // Repair region image for the next power-on
  logic [DATA_W-1:0] region [$];

  // Lifecycle copies for the next power-on when lc_custom is set
  logic [DATA_W-1:0] lc_words [LIFECYCLE_COPIES];
  bit                lc_custom = 1'b0;

  function automatic void fuse_image(input bit lc_locked);
    for (int w = 0; w < FUSE_WORDS; w++) u_fuse.preload(w, '0);
    for (int w = 0; w < LIFECYCLE_COPIES; w++)
      u_fuse.preload(w, lc_custom ? lc_words[w] :
                        lc_locked ? kd_fuse_pkg::LC_LOCKED : kd_fuse_pkg::LC_BLANK);
    foreach (region[i]) u_fuse.preload(kd_fuse_pkg::REPAIR_BASE + i, region[i]);
  endfunction

  // One good repair block: spare row 0 of collar 1 on controller 0
  function automatic void region_block(input bit corrupt);
    ref_entry_t  entries [$];
    ref_entry_t  e;
    logic [31:0] blk [$];
    e.mem_id  = 1;
    e.is_col  = 1'b0;
    e.index   = 0;
    e.retired = 1'b0;
    e.target  = 5;
    entries.push_back(e);
    build_block(entries, blk);
    if (corrupt) blk[1] ^= 32'h0000_0010;
    foreach (blk[i]) region.push_back(blk[i]);
  endfunction

  // Power-on reset with both resets released together at a falling edge
  task automatic power_on(input bit lc_locked);
    u_chk.enabled = 1'b0;
    @(negedge clk);
    por_n = 1'b0;
    rst_n = 1'b0;
    fuse_image(lc_locked);
    // The simulator applies an asynchronous reset only on an edge; a reset
    // synchronizer output that starts low never gives one, so TCK edges during
    // power-on reset put the TCK domain in its reset state
    u_jtag.clock_n(1'b1, 3);
    repeat (8) @(negedge clk);
    u_chk.enabled = 1'b1;
    por_n = 1'b1;
    rst_n = 1'b1;
    bsr_updates  = 0;
    net_flits    = 0;
    shift_cycles = 0;
    mop_rw       = 0;
    d2d_cycles   = 0;
    sync_changes = 0;
  endtask

  // Waits for the fuse boot through BIST_PASS, which answers while locked
  task automatic wait_boot();
    logic [DATA_W-1:0] d;
    logic              err;
    bist_status_t      bs;
    for (int i = 0; i < 400; i++) begin
      u_apb.read(glb_addr(GLB_BIST_PASS), d, err);
      bs = bist_status_t'(d[BIST_STATUS_W-1:0]);
      if (!err && bs.fuse_boot_done) return;
      repeat (20) @(posedge clk);
    end
    fail("fuse boot never finished (BIST_PASS fuse_boot_done)");
  endtask

  // ===========================================================================
  // APB helpers
  // ===========================================================================
  task automatic apb_rd(input logic [REG_ADDR_W-1:0] addr, output logic [DATA_W-1:0] data,
                        output logic err);
    u_apb.read(addr, data, err);
  endtask

  task automatic apb_wr(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                        output logic err);
    u_apb.write(addr, data, err);
  endtask

  task automatic apb_expect_rd(input logic [REG_ADDR_W-1:0] addr,
                               input logic [DATA_W-1:0] expected, input string what);
    logic [DATA_W-1:0] d;
    logic              err;
    u_apb.read(addr, d, err);
    check_eq(err, 1'b0, $sformatf("%s: PSLVERR of read 0x%04h", what, addr));
    check_eq(d, expected, $sformatf("%s: read 0x%04h", what, addr));
  endtask

  task automatic apb_expect_wr_ok(input logic [REG_ADDR_W-1:0] addr,
                                  input logic [DATA_W-1:0] data, input string what);
    logic err;
    u_apb.write(addr, data, err);
    check_eq(err, 1'b0, $sformatf("%s: PSLVERR of write 0x%04h", what, addr));
  endtask

  task automatic apb_expect_refused(input logic write, input logic [REG_ADDR_W-1:0] addr,
                                    input string what);
    logic [DATA_W-1:0] d;
    logic              err;
    if (write) u_apb.write(addr, 32'hFFFF_FFFF, err);
    else u_apb.read(addr, d, err);
    check_eq(err, 1'b1, $sformatf("%s: PSLVERR of %s 0x%04h", what, write ? "write" : "read",
                                  addr));
    if (!write) check_eq(d, '0, $sformatf("%s: PRDATA of refused read 0x%04h", what, addr));
  endtask

  function automatic logic [REG_ADDR_W-1:0] blk_addr(input reg_block_e b,
                                                     input logic [REG_OFFSET_W-1:0] off);
    return {b, off};
  endfunction

  // ===========================================================================
  // JTAG helpers
  // ===========================================================================
  task automatic tap_ir(input logic [IR_W-1:0] code);
    logic [7:0] cap;
    u_jtag.ir_scan(0, 8'(code), cap);
    check_eq(cap[IR_W-1:0], IR_CAPTURE_VALUE, $sformatf("IR capture loading 0x%02h", code));
  endtask

  task automatic tap_dr(input int unsigned len, input logic [127:0] din,
                        output logic [127:0] dout);
    u_jtag.dr_scan(0, len, din, dout);
  endtask

  // A DR scan through a 1-bit BYPASS register returns 0 then the first bits in
  task automatic tap_expect_bypass(input string what);
    logic [127:0] din;
    logic [127:0] dout;
    din = {rnd(), rnd(), rnd(), rnd()};
    tap_dr(64, din, dout);
    check_eq(dout[63:0], {din[62:0], 1'b0}, $sformatf("%s: BYPASS scan", what));
  endtask

  task automatic tap_idcode(output logic [31:0] id);
    logic [127:0] dout;
    tap_ir(IR_IDCODE);
    tap_dr(32, '0, dout);
    id = dout[31:0];
  endtask

  task automatic tap_bist(output bist_status_t bs);
    logic [127:0] dout;
    tap_ir(IR_BIST_STATUS);
    u_jtag.idle(4);
    tap_dr(BIST_STATUS_W, '0, dout);
    bs = bist_status_t'(dout[BIST_STATUS_W-1:0]);
  endtask

  // ---------------------------------------------------------------------------
  // REGACC
  // ---------------------------------------------------------------------------
  // One REGACC scan: offers cmd, returns the capture of the previous access
  task automatic tap_cmd(input logic [REGACC_W-1:0] cmd, output regacc_capture_t cap);
    logic [127:0] dout;
    tap_dr(REGACC_W, 128'(cmd), dout);
    cap = regacc_unpack(dout[REGACC_W-1:0]);
  endtask

  // Full access following control.rst 4.4: offer the command, then offer
  // reads of GLOBAL ID until a capture shows the command's answer. A command
  // dropped for overrun is offered again.
  task automatic regacc(input logic write, input logic [REG_ADDR_W-1:0] addr,
                        input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata,
                        output logic err);
    regacc_capture_t cap;
    logic [REGACC_W-1:0] cmd;
    logic [REGACC_W-1:0] poll;
    bit taken;
    cmd  = regacc_pack(write, addr, wdata);
    poll = regacc_pack(1'b0, glb_addr(GLB_ID), '0);
    rdata = '0;
    err   = 1'b1;
    for (int attempt = 0; attempt < 8; attempt++) begin
      tap_cmd(cmd, cap);
      u_jtag.idle(10);
      tap_cmd(poll, cap);
      if (cap.overrun) begin
        // This command was dropped; let every access drain and offer it again
        u_jtag.idle(30);
        continue;
      end
      for (int p = 0; p < 16 && !cap.done; p++) begin
        u_jtag.idle(10);
        tap_cmd(poll, cap);
      end
      if (!cap.done) begin
        fail($sformatf("REGACC 0x%04h: no done after 16 polls", addr));
        return;
      end
      rdata = cap.rdata;
      err   = cap.error;
      // Let the poll read finish so the next command is taken
      u_jtag.idle(12);
      return;
    end
    fail($sformatf("REGACC 0x%04h: dropped 8 times", addr));
  endtask

  task automatic regacc_expect_rd(input logic [REG_ADDR_W-1:0] addr,
                                  input logic [DATA_W-1:0] expected, input string what);
    logic [DATA_W-1:0] d;
    logic              err;
    regacc(1'b0, addr, '0, d, err);
    check_eq(err, 1'b0, $sformatf("%s: REGACC error of read 0x%04h", what, addr));
    check_eq(d, expected, $sformatf("%s: REGACC read 0x%04h", what, addr));
  endtask

  task automatic regacc_expect_wr(input logic [REG_ADDR_W-1:0] addr,
                                  input logic [DATA_W-1:0] data, input string what);
    logic [DATA_W-1:0] d;
    logic              err;
    regacc(1'b1, addr, data, d, err);
    check_eq(err, 1'b0, $sformatf("%s: REGACC error of write 0x%04h", what, addr));
  endtask

  // ===========================================================================
  // Processor program load through the APB program window
  // ===========================================================================
  task automatic load_program_apb();
    apb_expect_wr_ok(blk_addr(BLOCK_PROC, kd_proc_pkg::PROC_PROG_ADDR), '0, "program load");
    for (int unsigned i = 0; i < kd_asm_pkg::size; i++)
      apb_expect_wr_ok(blk_addr(BLOCK_PROC, kd_proc_pkg::PROC_PROG_DATA),
                       kd_asm_pkg::image[i], "program load");
  endtask

  function automatic logic [15:0] spec_bcast(input pkt_type_sel_e psel, input bit kind_s);
    pkt_spec_t s;
    s           = '0;
    s.dest_mode = DEST_BROADCAST;
    s.ptype_sel = psel;
    s.kind_s    = kind_s;
    return 16'(s);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "kd_lock_tests.svh"
  `include "kd_lock_fuse_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "locked_reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = seed * 32'h9E37_79B9 + 32'h1234_5678;
    if (rng_state == 0) rng_state = 1;
    void'($urandom(seed));
    $display("TEST %s seed=%0d", test_name, seed);
    run_test();
  end

endmodule
