// =============================================================================
// kd_top_ports.svh : port list of the quadrant hub kd_top
// =============================================================================
// Included by kd_top.sv only. Kept apart so the port contract can be read
// without the body.

  // Clocks and resets
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,
  input  logic                                   i_por_n,
  output logic                                   o_func_rst_n,
  input  logic [kd_pkg::INSTANCE_W-1:0]          i_instance,

  // JTAG
  input  logic                                   i_tck,
  input  logic                                   i_trst_n,
  input  logic                                   i_tms,
  input  logic                                   i_tdi,
  output logic                                   o_tdo,
  output logic                                   o_tdo_en,

  // Boundary register controls (TCK domain)
  output logic                                   o_bsr_capture,
  output logic                                   o_bsr_shift,
  output logic                                   o_bsr_update,
  output logic                                   o_bsr_mode,
  output logic                                   o_bsr_highz,
  output logic                                   o_bsr_tdi,
  input  logic                                   i_bsr_tdo,

  // APB4 slave
  input  logic                                   i_psel,
  input  logic                                   i_penable,
  input  logic                                   i_pwrite,
  input  logic [kd_pkg::REG_ADDR_W-1:0]          i_paddr,
  input  logic [kd_pkg::DATA_W-1:0]              i_pwdata,
  input  logic [kd_pkg::STRB_W-1:0]              i_pstrb,
  input  logic [2:0]                             i_pprot,
  output logic                                   o_pready,
  output logic [kd_pkg::DATA_W-1:0]              o_prdata,
  output logic                                   o_pslverr,
  output logic                                   o_irq,

  // External TAP master
  output logic                                   o_xtck,
  output logic                                   o_xtms,
  output logic                                   o_xtdi,
  output logic                                   o_xtrst_n,
  input  logic                                   i_xtdo,

  // Internal chain ports
  output logic [kd_pkg::NUM_CHAIN_PORTS-1:0]     o_chain_si,
  output logic [kd_pkg::NUM_CHAIN_PORTS-1:0]     o_chain_se,
  output logic [kd_pkg::NUM_CHAIN_PORTS-1:0]     o_chain_ce,
  input  logic [kd_pkg::NUM_CHAIN_PORTS-1:0]     i_chain_so,

  // Sync pins
  output logic [kd_pkg::NUM_SYNC-1:0]            o_sync,
  input  logic [kd_pkg::NUM_SYNC-1:0]            i_sync,

  // AXI4 read master
  output logic                                   o_arvalid,
  input  logic                                   i_arready,
  output logic [kd_pkg::AXI_ID_W-1:0]            o_arid,
  output logic [kd_pkg::AXI_ADDR_W-1:0]          o_araddr,
  output logic [7:0]                             o_arlen,
  output logic [2:0]                             o_arsize,
  output logic [1:0]                             o_arburst,
  output logic [3:0]                             o_arcache,
  output logic [2:0]                             o_arprot,
  input  logic                                   i_rvalid,
  output logic                                   o_rready,
  input  logic [kd_pkg::AXI_ID_W-1:0]            i_rid,
  input  logic [kd_pkg::AXI_DATA_W-1:0]          i_rdata,
  input  logic [1:0]                             i_rresp,
  input  logic                                   i_rlast,

  // Network: root to the four routers
  output logic [kd_pkg::NUM_ROUTERS-1:0]         o_net_valid,
  input  logic [kd_pkg::NUM_ROUTERS-1:0]         i_net_ready,
  output kd_pkg::flit_t [kd_pkg::NUM_ROUTERS-1:0] o_net_flit,

  // Response ring: last endpoint to the hub
  input  logic                                   i_ring_valid,
  output logic                                   o_ring_ready,
  input  kd_pkg::flit_t                          i_ring_flit,

  // March op buses and collar returns
  output kd_pkg::mop_t [kd_pkg::NUM_MBIST-1:0]   o_mop,
  input  logic [kd_pkg::NUM_MBIST-1:0][kd_pkg::COLLARS_PER_MBIST-1:0] i_mfail,
  input  logic [kd_pkg::NUM_MBIST-1:0][kd_pkg::COLLARS_PER_MBIST-1:0] i_mrb_valid,
  input  logic [kd_pkg::NUM_MBIST-1:0][kd_pkg::COLLARS_PER_MBIST-1:0][kd_pkg::RB_W-1:0] i_mrb_data,

  // eFuse macro
  output logic [kd_pkg::FUSE_AW-1:0]             o_fuse_addr,
  output logic [kd_pkg::FUSE_BIT_W-1:0]          o_fuse_bit,
  output logic                                   o_fuse_read,
  output logic                                   o_fuse_prog,
  input  logic [kd_pkg::DATA_W-1:0]              i_fuse_rdata,

  // Die-to-die lanes
  output logic [kd_pkg::D2D_LANES-1:0]           o_d2d_tx,
  output logic                                   o_d2d_test_en,
  input  logic [kd_pkg::D2D_LANES-1:0]           i_d2d_rx,
  output logic [kd_pkg::D2D_SPARE_LANES-1:0]     o_d2d_remap_valid,
  output logic [kd_pkg::D2D_SPARE_LANES-1:0][kd_pkg::D2D_LANE_W-1:0] o_d2d_remap_lane,

  // Lock wire to endpoints and collars
  output logic                                   o_lock
