// =============================================================================
// kd_gls_xcheck.sv : kd_top netlist leaves reset with known controls
// =============================================================================

`timescale 1ns / 1ps

module kd_gls_xcheck;
  import kd_pkg::*;

  localparam real CLK_HALF_NS   = 1.302;
  localparam real TCK_HALF_NS   = 10.4165;
  localparam int  CHECK_CYCLES  = 8000;
  localparam int  WATCHDOG      = 30000;
  localparam int  MOP_W         = $bits(mop_t);
  localparam int  FLIT_BITS     = $bits(flit_t);

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  logic i_clk = 1'b0;
  logic i_tck = 1'b0;
  logic i_rst_n;
  logic i_por_n;
  logic i_trst_n;
  logic [INSTANCE_W-1:0] i_instance;

  always #(CLK_HALF_NS) i_clk = ~i_clk;
  always #(TCK_HALF_NS) i_tck = ~i_tck;

  // Outputs
  logic                                      o_func_rst_n;
  logic                                      o_tdo;
  logic                                      o_tdo_en;
  logic                                      o_bsr_capture;
  logic                                      o_bsr_shift;
  logic                                      o_bsr_update;
  logic                                      o_bsr_mode;
  logic                                      o_bsr_highz;
  logic                                      o_bsr_tdi;
  logic                                      o_pready;
  logic [DATA_W-1:0]                         o_prdata;
  logic                                      o_pslverr;
  logic                                      o_irq;
  logic                                      o_xtck;
  logic                                      o_xtms;
  logic                                      o_xtdi;
  logic                                      o_xtrst_n;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_si;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_se;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_ce;
  logic [NUM_SYNC-1:0]                       o_sync;
  logic                                      o_arvalid;
  logic [AXI_ID_W-1:0]                       o_arid;
  logic [AXI_ADDR_W-1:0]                     o_araddr;
  logic [7:0]                                o_arlen;
  logic [2:0]                                o_arsize;
  logic [1:0]                                o_arburst;
  logic [3:0]                                o_arcache;
  logic [2:0]                                o_arprot;
  logic                                      o_rready;
  logic [NUM_ROUTERS-1:0]                    o_net_valid;
  logic [NUM_ROUTERS*FLIT_BITS-1:0]          o_net_flit;
  logic                                      o_ring_ready;
  logic [NUM_MBIST*MOP_W-1:0]                o_mop;
  logic [FUSE_AW-1:0]                        o_fuse_addr;
  logic [FUSE_BIT_W-1:0]                     o_fuse_bit;
  logic                                      o_fuse_read;
  logic                                      o_fuse_prog;
  logic [D2D_LANES-1:0]                      o_d2d_tx;
  logic                                      o_d2d_test_en;
  logic [D2D_SPARE_LANES-1:0]                o_d2d_remap_valid;
  logic [D2D_SPARE_LANES*D2D_LANE_W-1:0]     o_d2d_remap_lane;
  logic                                      o_lock;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  // Every data input idles at a known value; the network sinks are ready.
  kd_top u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_por_n           (i_por_n),
    .o_func_rst_n      (o_func_rst_n),
    .i_instance        (i_instance),
    .i_tck             (i_tck),
    .i_trst_n          (i_trst_n),
    .i_tms             (1'b1),
    .i_tdi             (1'b0),
    .o_tdo             (o_tdo),
    .o_tdo_en          (o_tdo_en),
    .o_bsr_capture     (o_bsr_capture),
    .o_bsr_shift       (o_bsr_shift),
    .o_bsr_update      (o_bsr_update),
    .o_bsr_mode        (o_bsr_mode),
    .o_bsr_highz       (o_bsr_highz),
    .o_bsr_tdi         (o_bsr_tdi),
    .i_bsr_tdo         (1'b0),
    .i_psel            (1'b0),
    .i_penable         (1'b0),
    .i_pwrite          (1'b0),
    .i_paddr           ({REG_ADDR_W{1'b0}}),
    .i_pwdata          ({DATA_W{1'b0}}),
    .i_pstrb           ({STRB_W{1'b0}}),
    .i_pprot           (3'b000),
    .o_pready          (o_pready),
    .o_prdata          (o_prdata),
    .o_pslverr         (o_pslverr),
    .o_irq             (o_irq),
    .o_xtck            (o_xtck),
    .o_xtms            (o_xtms),
    .o_xtdi            (o_xtdi),
    .o_xtrst_n         (o_xtrst_n),
    .i_xtdo            (1'b0),
    .o_chain_si        (o_chain_si),
    .o_chain_se        (o_chain_se),
    .o_chain_ce        (o_chain_ce),
    .i_chain_so        ({NUM_CHAIN_PORTS{1'b0}}),
    .o_sync            (o_sync),
    .i_sync            ({NUM_SYNC{1'b0}}),
    .o_arvalid         (o_arvalid),
    .i_arready         (1'b1),
    .o_arid            (o_arid),
    .o_araddr          (o_araddr),
    .o_arlen           (o_arlen),
    .o_arsize          (o_arsize),
    .o_arburst         (o_arburst),
    .o_arcache         (o_arcache),
    .o_arprot          (o_arprot),
    .i_rvalid          (1'b0),
    .o_rready          (o_rready),
    .i_rid             ({AXI_ID_W{1'b0}}),
    .i_rdata           ({AXI_DATA_W{1'b0}}),
    .i_rresp           (2'b00),
    .i_rlast           (1'b0),
    .o_net_valid       (o_net_valid),
    .i_net_ready       ({NUM_ROUTERS{1'b1}}),
    .o_net_flit        (o_net_flit),
    .i_ring_valid      (1'b0),
    .o_ring_ready      (o_ring_ready),
    .i_ring_flit       ({FLIT_BITS{1'b0}}),
    .o_mop             (o_mop),
    .i_mfail           ({NUM_MBIST*COLLARS_PER_MBIST{1'b0}}),
    .i_mrb_valid       ({NUM_MBIST*COLLARS_PER_MBIST{1'b0}}),
    .i_mrb_data        ({NUM_MBIST*COLLARS_PER_MBIST*RB_W{1'b0}}),
    .o_fuse_addr       (o_fuse_addr),
    .o_fuse_bit        (o_fuse_bit),
    .o_fuse_read       (o_fuse_read),
    .o_fuse_prog       (o_fuse_prog),
    .i_fuse_rdata      ({DATA_W{1'b0}}),
    .o_d2d_tx          (o_d2d_tx),
    .o_d2d_test_en     (o_d2d_test_en),
    .i_d2d_rx          ({D2D_LANES{1'b0}}),
    .o_d2d_remap_valid (o_d2d_remap_valid),
    .o_d2d_remap_lane  (o_d2d_remap_lane),
    .o_lock            (o_lock)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  logic [NUM_MBIST*4-1:0] mop_cmd;
  always_comb begin
    for (int m = 0; m < NUM_MBIST; m++) begin
      mop_cmd[m*4 +: 4] = o_mop[m*MOP_W + MOP_W-1 -: 4];
    end
  end

  function automatic string unknown_controls();
    string names = "";
    if ($isunknown(o_func_rst_n))      names = {names, " o_func_rst_n"};
    if ($isunknown(o_tdo_en))          names = {names, " o_tdo_en"};
    if ($isunknown(o_bsr_capture))     names = {names, " o_bsr_capture"};
    if ($isunknown(o_bsr_shift))       names = {names, " o_bsr_shift"};
    if ($isunknown(o_bsr_update))      names = {names, " o_bsr_update"};
    if ($isunknown(o_bsr_mode))        names = {names, " o_bsr_mode"};
    if ($isunknown(o_bsr_highz))       names = {names, " o_bsr_highz"};
    if ($isunknown(o_pready))          names = {names, " o_pready"};
    if ($isunknown(o_pslverr))         names = {names, " o_pslverr"};
    if ($isunknown(o_irq))             names = {names, " o_irq"};
    if ($isunknown(o_xtck))            names = {names, " o_xtck"};
    if ($isunknown(o_xtms))            names = {names, " o_xtms"};
    if ($isunknown(o_xtrst_n))         names = {names, " o_xtrst_n"};
    if ($isunknown(o_chain_se))        names = {names, " o_chain_se"};
    if ($isunknown(o_chain_ce))        names = {names, " o_chain_ce"};
    if ($isunknown(o_sync))            names = {names, " o_sync"};
    if ($isunknown(o_arvalid))         names = {names, " o_arvalid"};
    if ($isunknown(o_rready))          names = {names, " o_rready"};
    if ($isunknown(o_net_valid))       names = {names, " o_net_valid"};
    if ($isunknown(o_ring_ready))      names = {names, " o_ring_ready"};
    if ($isunknown(mop_cmd))           names = {names, " o_mop.cmd"};
    if ($isunknown(o_fuse_read))       names = {names, " o_fuse_read"};
    if ($isunknown(o_fuse_prog))       names = {names, " o_fuse_prog"};
    if ($isunknown(o_d2d_test_en))     names = {names, " o_d2d_test_en"};
    if ($isunknown(o_d2d_remap_valid)) names = {names, " o_d2d_remap_valid"};
    if ($isunknown(o_lock))            names = {names, " o_lock"};
    return names;
  endfunction

  // ===========================================================================
  // Sequence
  // ===========================================================================
  int    seed;
  int    rng;
  int    reset_cycles;
  int    errors;
  string bad;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng          = seed;
    reset_cycles = 40 + ($unsigned($random(rng)) % 40);
    i_instance   = INSTANCE_W'($random(rng));
    errors       = 0;
    i_rst_n      = 1'b0;
    i_por_n      = 1'b0;
    i_trst_n     = 1'b0;

    repeat (reset_cycles) @(posedge i_clk);
    @(posedge i_tck);
    @(negedge i_clk);
    i_por_n  = 1'b1;
    i_rst_n  = 1'b1;
    i_trst_n = 1'b1;

    // Checked at every falling edge from the first cycle out of reset
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge i_clk);
      bad = unknown_controls();
      if (bad != "") begin
        errors++;
        if (errors <= 10) $display("ERROR cycle %0d after reset: unknown%s", cycle, bad);
      end
    end

    if (errors == 0 && o_func_rst_n === 1'b1) begin
      $display("PASS gls_xcheck seed=%0d", seed);
    end else if (errors == 0) begin
      $display("FAIL gls_xcheck seed=%0d: functional reset still asserted", seed);
    end else begin
      $display("FAIL gls_xcheck seed=%0d: %0d cycles with unknown controls", seed, errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge i_clk);
    $display("FAIL gls_xcheck seed=%0d: watchdog", seed);
    $finish;
  end

endmodule
