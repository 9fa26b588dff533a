// =============================================================================
// kd_tb_quad.sv : one kd_top with its bus-functional models
// =============================================================================

module kd_tb_quad #(
  parameter int unsigned BSR_LEN = 24
) (
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_por_n,
  input  logic [kd_pkg::INSTANCE_W-1:0] i_instance,
  input  logic                          i_tck,
  input  logic                          i_trst_n,
  input  logic                          i_tms,
  input  logic                          i_tdi,
  output logic                          o_tdo,
  output logic                          o_tdo_en
);

  import kd_pkg::*;

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                        func_rst_n;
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

  logic                        xtck;
  logic                        xtms;
  logic                        xtdi;
  logic                        xtrst_n;
  logic                        xtdo;

  logic [NUM_CHAIN_PORTS-1:0]  chain_si;
  logic [NUM_CHAIN_PORTS-1:0]  chain_se;
  logic [NUM_CHAIN_PORTS-1:0]  chain_ce;
  logic [NUM_CHAIN_PORTS-1:0]  chain_so;

  logic [NUM_SYNC-1:0]         sync_out;
  logic [NUM_SYNC-1:0]         sync_in;

  logic                        arvalid;
  logic                        arready;
  logic [AXI_ID_W-1:0]         arid;
  logic [AXI_ADDR_W-1:0]       araddr;
  logic [7:0]                  arlen;
  logic [2:0]                  arsize;
  logic [1:0]                  arburst;
  logic [3:0]                  arcache;
  logic [2:0]                  arprot;
  logic                        rvalid;
  logic                        rready;
  logic [AXI_ID_W-1:0]         rid;
  logic [AXI_DATA_W-1:0]       rdata;
  logic [1:0]                  rresp;
  logic                        rlast;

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
  logic [D2D_SPARE_LANES-1:0]  d2d_remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0] d2d_remap_lane;

  logic                        lock;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  kd_top u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_por_n           (i_por_n),
    .o_func_rst_n      (func_rst_n),
    .i_instance        (i_instance),
    .i_tck             (i_tck),
    .i_trst_n          (i_trst_n),
    .i_tms             (i_tms),
    .i_tdi             (i_tdi),
    .o_tdo             (o_tdo),
    .o_tdo_en          (o_tdo_en),
    .o_bsr_capture     (bsr_capture),
    .o_bsr_shift       (bsr_shift),
    .o_bsr_update      (bsr_update),
    .o_bsr_mode        (bsr_mode),
    .o_bsr_highz       (bsr_highz),
    .o_bsr_tdi         (bsr_tdi),
    .i_bsr_tdo         (bsr_tdo),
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
    .o_xtck            (xtck),
    .o_xtms            (xtms),
    .o_xtdi            (xtdi),
    .o_xtrst_n         (xtrst_n),
    .i_xtdo            (xtdo),
    .o_chain_si        (chain_si),
    .o_chain_se        (chain_se),
    .o_chain_ce        (chain_ce),
    .i_chain_so        (chain_so),
    .o_sync            (sync_out),
    .i_sync            (sync_in),
    .o_arvalid         (arvalid),
    .i_arready         (arready),
    .o_arid            (arid),
    .o_araddr          (araddr),
    .o_arlen           (arlen),
    .o_arsize          (arsize),
    .o_arburst         (arburst),
    .o_arcache         (arcache),
    .o_arprot          (arprot),
    .i_rvalid          (rvalid),
    .o_rready          (rready),
    .i_rid             (rid),
    .i_rdata           (rdata),
    .i_rresp           (rresp),
    .i_rlast           (rlast),
    .o_net_valid       (net_valid),
    .i_net_ready       (net_ready),
    .o_net_flit        (net_flit),
    .i_ring_valid      (ring_valid),
    .o_ring_ready      (ring_ready),
    .i_ring_flit       (ring_flit),
    .o_mop             (mop),
    .i_mfail           (mfail),
    .i_mrb_valid       (mrb_valid),
    .i_mrb_data        (mrb_data),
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
  // Control-path models
  // ===========================================================================
  kd_bsr_model #(
    .LEN (BSR_LEN)
  ) u_bsr (
    .i_tck     (i_tck),
    .i_capture (bsr_capture),
    .i_shift   (bsr_shift),
    .i_update  (bsr_update),
    .i_tdi     (bsr_tdi),
    .o_tdo     (bsr_tdo)
  );

  kd_apb_bfm u_apb (
    .i_clk     (i_clk),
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

  kd_xtap_chain u_xtap (
    .i_tck    (xtck),
    .i_trst_n (xtrst_n),
    .i_tms    (xtms),
    .i_tdi    (xtdi),
    .o_tdo    (xtdo)
  );

  // The chains hold while the hub's reset pins are low. A simulated
  // asynchronous reset acts only on an edge, so with a random initial state
  // the hub's flops may clear only at the first clock edge, too late for a
  // chain sampling at that same edge.
  logic in_reset;

  assign in_reset = !i_rst_n || !i_por_n;

  for (genvar p = 0; p < NUM_CHAIN_PORTS; p++) begin : g_chain
    kd_chain_model #(
      .PORT (p)
    ) u_chain (
      .i_clk (i_clk),
      .i_si  (chain_si[p]),
      .i_se  (chain_se[p] && !in_reset),
      .i_ce  (chain_ce[p] && !in_reset),
      .o_so  (chain_so[p])
    );
  end

  kd_sync_responder u_sync (
    .i_clk      (i_clk),
    .i_sync_out (sync_out),
    .o_sync_in  (sync_in)
  );

  kd_fuse_array_model u_fuse (
    .i_clk   (i_clk),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read),
    .i_prog  (fuse_prog),
    .o_rdata (fuse_rdata)
  );

  // ===========================================================================
  // Pattern fetch memory
  // ===========================================================================
`ifdef KD_TB_AXI
  // The AXI4 memory model attaches here.
`else
  assign arready = 1'b0;
  assign rvalid  = 1'b0;
  assign rid     = '0;
  assign rdata   = '0;
  assign rresp   = AXI_RESP_OKAY;
  assign rlast   = 1'b0;
`endif

  // ===========================================================================
  // Network and response ring
  // ===========================================================================
`ifdef KD_TB_SCAN
  // Routers, endpoints and core models attach here.
`else
  // Sink every flit and count it, so stray traffic is visible to the tests
  longint unsigned net_flits [NUM_ROUTERS];
  initial for (int r = 0; r < NUM_ROUTERS; r++) net_flits[r] = 0;
  always @(posedge i_clk) begin
    for (int r = 0; r < NUM_ROUTERS; r++) if (net_valid[r] && net_ready[r]) net_flits[r]++;
  end
  assign net_ready  = '1;
  assign ring_valid = 1'b0;
  assign ring_flit  = '0;
`endif

  // ===========================================================================
  // March collars
  // ===========================================================================
`ifdef KD_TB_MBIST
  // Collars and SRAM models attach here.
`else
  assign mfail     = '0;
  assign mrb_valid = '0;
  assign mrb_data  = '0;
`endif

  // ===========================================================================
  // Die-to-die package
  // ===========================================================================
`ifdef KD_TB_D2D
  // The package model attaches here.
`else
  // Fault-free package: every lane reads what it drives
  assign d2d_rx = d2d_tx;
`endif

endmodule
