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
  logic [AXI_ID_W-1:0]         arid;
  logic [AXI_ADDR_W-1:0]       araddr;
  logic [7:0]                  arlen;
  logic [2:0]                  arsize;
  logic [1:0]                  arburst;
  logic [3:0]                  arcache;
  logic [2:0]                  arprot;
  logic                        rready;

  logic [NUM_ROUTERS-1:0]      net_valid;
  flit_t [NUM_ROUTERS-1:0]     net_flit;
  logic                        ring_ready;

  mop_t [NUM_MBIST-1:0]        mop;

  logic [FUSE_AW-1:0]          fuse_addr;
  logic [FUSE_BIT_W-1:0]       fuse_bit;
  logic                        fuse_read;
  logic                        fuse_prog;
  logic [DATA_W-1:0]           fuse_rdata;

  logic [D2D_LANES-1:0]        d2d_tx;
  logic                        d2d_test_en;
  logic [D2D_SPARE_LANES-1:0]  d2d_remap_valid;
  logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0] d2d_remap_lane;

  logic                        lock;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  kd_quad_harness u_harness (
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
    .o_arid            (arid),
    .o_araddr          (araddr),
    .o_arlen           (arlen),
    .o_arsize          (arsize),
    .o_arburst         (arburst),
    .o_arcache         (arcache),
    .o_arprot          (arprot),
    .o_rready          (rready),
    .o_net_valid       (net_valid),
    .o_net_flit        (net_flit),
    .o_ring_ready      (ring_ready),
    .o_mop             (mop),
    .o_fuse_addr       (fuse_addr),
    .o_fuse_bit        (fuse_bit),
    .o_fuse_read       (fuse_read),
    .o_fuse_prog       (fuse_prog),
    .i_fuse_rdata      (fuse_rdata),
    .o_d2d_tx          (d2d_tx),
    .o_d2d_test_en     (d2d_test_en),
    .i_d2d_rx          (d2d_tx),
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
  // Network sink
  // ===========================================================================
  // The root links stay ready and the ring stays empty. Every flit is counted,
  // so stray traffic is visible to the tests.
  longint unsigned net_flits [NUM_ROUTERS];
  initial for (int r = 0; r < NUM_ROUTERS; r++) net_flits[r] = 0;
  always @(posedge i_clk) begin
    for (int r = 0; r < NUM_ROUTERS; r++) if (net_valid[r]) net_flits[r]++;
  end

endmodule
