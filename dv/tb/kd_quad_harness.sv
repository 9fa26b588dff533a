// =============================================================================
// kd_quad_harness.sv : kd_top with idle tie-offs for quadrant benches
// =============================================================================
// Every input defaults to its idle value, so a bench connects only the ports
// its models drive and leaves the rest open.

module kd_quad_harness
  import kd_pkg::*;
(
  // Clocks and resets
  input  logic                                            i_clk,
  input  logic                                            i_rst_n,
  input  logic                                            i_por_n,
  output logic                                            o_func_rst_n,
  input  logic [INSTANCE_W-1:0]                           i_instance        = '0,

  // JTAG
  input  logic                                            i_tck             = 1'b0,
  input  logic                                            i_trst_n          = 1'b0,
  input  logic                                            i_tms             = 1'b1,
  input  logic                                            i_tdi             = 1'b0,
  output logic                                            o_tdo,
  output logic                                            o_tdo_en,

  // Boundary register controls
  output logic                                            o_bsr_capture,
  output logic                                            o_bsr_shift,
  output logic                                            o_bsr_update,
  output logic                                            o_bsr_mode,
  output logic                                            o_bsr_highz,
  output logic                                            o_bsr_tdi,
  input  logic                                            i_bsr_tdo         = 1'b0,

  // APB4 slave
  input  logic                                            i_psel            = 1'b0,
  input  logic                                            i_penable         = 1'b0,
  input  logic                                            i_pwrite          = 1'b0,
  input  logic [REG_ADDR_W-1:0]                           i_paddr           = '0,
  input  logic [DATA_W-1:0]                               i_pwdata          = '0,
  input  logic [STRB_W-1:0]                               i_pstrb           = '0,
  input  logic [2:0]                                      i_pprot           = '0,
  output logic                                            o_pready,
  output logic [DATA_W-1:0]                               o_prdata,
  output logic                                            o_pslverr,
  output logic                                            o_irq,

  // External TAP master
  output logic                                            o_xtck,
  output logic                                            o_xtms,
  output logic                                            o_xtdi,
  output logic                                            o_xtrst_n,
  input  logic                                            i_xtdo            = 1'b0,

  // Internal chain ports and sync pins
  output logic [NUM_CHAIN_PORTS-1:0]                      o_chain_si,
  output logic [NUM_CHAIN_PORTS-1:0]                      o_chain_se,
  output logic [NUM_CHAIN_PORTS-1:0]                      o_chain_ce,
  input  logic [NUM_CHAIN_PORTS-1:0]                      i_chain_so        = '0,
  output logic [NUM_SYNC-1:0]                             o_sync,
  input  logic [NUM_SYNC-1:0]                             i_sync            = '0,

  // AXI4 read master
  output logic                                            o_arvalid,
  input  logic                                            i_arready         = 1'b0,
  output logic [AXI_ID_W-1:0]                             o_arid,
  output logic [AXI_ADDR_W-1:0]                           o_araddr,
  output logic [7:0]                                      o_arlen,
  output logic [2:0]                                      o_arsize,
  output logic [1:0]                                      o_arburst,
  output logic [3:0]                                      o_arcache,
  output logic [2:0]                                      o_arprot,
  input  logic                                            i_rvalid          = 1'b0,
  output logic                                            o_rready,
  input  logic [AXI_ID_W-1:0]                             i_rid             = '0,
  input  logic [AXI_DATA_W-1:0]                           i_rdata           = '0,
  input  logic [1:0]                                      i_rresp           = AXI_RESP_OKAY,
  input  logic                                            i_rlast           = 1'b0,

  // Network root links and response ring
  output logic [NUM_ROUTERS-1:0]                          o_net_valid,
  input  logic [NUM_ROUTERS-1:0]                          i_net_ready       = '1,
  output flit_t [NUM_ROUTERS-1:0]                         o_net_flit,
  input  logic                                            i_ring_valid      = 1'b0,
  output logic                                            o_ring_ready,
  input  flit_t                                           i_ring_flit       = '0,

  // March op buses and collar returns
  output mop_t [NUM_MBIST-1:0]                            o_mop,
  input  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]     i_mfail           = '0,
  input  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]     i_mrb_valid       = '0,
  input  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0][RB_W-1:0] i_mrb_data  = '0,

  // eFuse macro
  output logic [FUSE_AW-1:0]                              o_fuse_addr,
  output logic [FUSE_BIT_W-1:0]                           o_fuse_bit,
  output logic                                            o_fuse_read,
  output logic                                            o_fuse_prog,
  input  logic [DATA_W-1:0]                               i_fuse_rdata      = '0,

  // Die-to-die lanes
  output logic [D2D_LANES-1:0]                            o_d2d_tx,
  output logic                                            o_d2d_test_en,
  input  logic [D2D_LANES-1:0]                            i_d2d_rx          = '0,
  output logic [D2D_SPARE_LANES-1:0]                      o_d2d_remap_valid,
  output logic [D2D_SPARE_LANES-1:0][D2D_LANE_W-1:0]      o_d2d_remap_lane,

  // Lock wire
  output logic                                            o_lock
);

  kd_top u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_por_n           (i_por_n),
    .o_func_rst_n      (o_func_rst_n),
    .i_instance        (i_instance),
    .i_tck             (i_tck),
    .i_trst_n          (i_trst_n),
    .i_tms             (i_tms),
    .i_tdi             (i_tdi),
    .o_tdo             (o_tdo),
    .o_tdo_en          (o_tdo_en),
    .o_bsr_capture     (o_bsr_capture),
    .o_bsr_shift       (o_bsr_shift),
    .o_bsr_update      (o_bsr_update),
    .o_bsr_mode        (o_bsr_mode),
    .o_bsr_highz       (o_bsr_highz),
    .o_bsr_tdi         (o_bsr_tdi),
    .i_bsr_tdo         (i_bsr_tdo),
    .i_psel            (i_psel),
    .i_penable         (i_penable),
    .i_pwrite          (i_pwrite),
    .i_paddr           (i_paddr),
    .i_pwdata          (i_pwdata),
    .i_pstrb           (i_pstrb),
    .i_pprot           (i_pprot),
    .o_pready          (o_pready),
    .o_prdata          (o_prdata),
    .o_pslverr         (o_pslverr),
    .o_irq             (o_irq),
    .o_xtck            (o_xtck),
    .o_xtms            (o_xtms),
    .o_xtdi            (o_xtdi),
    .o_xtrst_n         (o_xtrst_n),
    .i_xtdo            (i_xtdo),
    .o_chain_si        (o_chain_si),
    .o_chain_se        (o_chain_se),
    .o_chain_ce        (o_chain_ce),
    .i_chain_so        (i_chain_so),
    .o_sync            (o_sync),
    .i_sync            (i_sync),
    .o_arvalid         (o_arvalid),
    .i_arready         (i_arready),
    .o_arid            (o_arid),
    .o_araddr          (o_araddr),
    .o_arlen           (o_arlen),
    .o_arsize          (o_arsize),
    .o_arburst         (o_arburst),
    .o_arcache         (o_arcache),
    .o_arprot          (o_arprot),
    .i_rvalid          (i_rvalid),
    .o_rready          (o_rready),
    .i_rid             (i_rid),
    .i_rdata           (i_rdata),
    .i_rresp           (i_rresp),
    .i_rlast           (i_rlast),
    .o_net_valid       (o_net_valid),
    .i_net_ready       (i_net_ready),
    .o_net_flit        (o_net_flit),
    .i_ring_valid      (i_ring_valid),
    .o_ring_ready      (o_ring_ready),
    .i_ring_flit       (i_ring_flit),
    .o_mop             (o_mop),
    .i_mfail           (i_mfail),
    .i_mrb_valid       (i_mrb_valid),
    .i_mrb_data        (i_mrb_data),
    .o_fuse_addr       (o_fuse_addr),
    .o_fuse_bit        (o_fuse_bit),
    .o_fuse_read       (o_fuse_read),
    .o_fuse_prog       (o_fuse_prog),
    .i_fuse_rdata      (i_fuse_rdata),
    .o_d2d_tx          (o_d2d_tx),
    .o_d2d_test_en     (o_d2d_test_en),
    .i_d2d_rx          (i_d2d_rx),
    .o_d2d_remap_valid (o_d2d_remap_valid),
    .o_d2d_remap_lane  (o_d2d_remap_lane),
    .o_lock            (o_lock)
  );

endmodule
