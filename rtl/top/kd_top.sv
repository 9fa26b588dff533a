// =============================================================================
// kd_top.sv : quadrant hub of the test and repair subsystem
// =============================================================================

module kd_top
  import kd_pkg::*;
#(
  parameter logic [$bits(IDCODE_MFR_DEFAULT)-1:0] MFR_ID = IDCODE_MFR_DEFAULT
) (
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
);

  // ===========================================================================
  // Resets
  // ===========================================================================
  // The lock state lives through functional reset, so it has its own
  // power-on reset; everything else in i_clk uses the combined reset.
  logic rst_n;
  logic por_rst_n;

  kd_rst_sync u_rst_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n && i_por_n),
    .o_rst_n (rst_n)
  );

  kd_rst_sync u_por_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_por_n),
    .o_rst_n (por_rst_n)
  );

  // ===========================================================================
  // Register bus
  // ===========================================================================
  localparam int unsigned NUM_BLOCKS = kd_ctl_pkg::NUM_BLOCKS;
  localparam int unsigned BLK_GLOBAL = int'(BLOCK_GLOBAL);
  localparam int unsigned BLK_PROC   = int'(BLOCK_PROC);
  localparam int unsigned BLK_FETCH  = int'(BLOCK_FETCH);
  localparam int unsigned BLK_NET    = int'(BLOCK_NET);
  localparam int unsigned BLK_MBIST0 = int'(BLOCK_MBIST0);
  localparam int unsigned BLK_FUSE   = int'(BLOCK_FUSE);
  localparam int unsigned BLK_ICT    = int'(BLOCK_ICT);
  localparam int unsigned BLK_SCHED  = int'(BLOCK_SCHED);

  logic     [NUM_MASTERS-1:0]  m_valid;
  reg_req_t [NUM_MASTERS-1:0]  m_req;
  logic     [NUM_MASTERS-1:0]  m_grant;
  logic     [NUM_MASTERS-1:0]  m_rsp_valid;
  reg_rsp_t                    m_rsp;
  logic     [NUM_BLOCKS-1:0]   blk_valid;
  reg_req_t                    blk_req;
  logic     [NUM_BLOCKS-1:0]   blk_rsp_valid;
  reg_rsp_t [NUM_BLOCKS-1:0]   blk_rsp;

  logic                        lock;
  logic [IRQ_W-1:0]            irq_event;
  bist_status_t                bist_status;

  kd_regbus u_regbus (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_m_valid       (m_valid),
    .i_m_req         (m_req),
    .o_m_grant       (m_grant),
    .o_m_rsp_valid   (m_rsp_valid),
    .o_m_rsp         (m_rsp),
    .o_blk_valid     (blk_valid),
    .o_blk_req       (blk_req),
    .i_blk_rsp_valid (blk_rsp_valid),
    .i_blk_rsp       (blk_rsp)
  );

  kd_apb_slave u_apb (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_psel        (i_psel),
    .i_penable     (i_penable),
    .i_pwrite      (i_pwrite),
    .i_paddr       (i_paddr),
    .i_pwdata      (i_pwdata),
    .i_pstrb       (i_pstrb),
    .i_pprot       (i_pprot),
    .o_pready      (o_pready),
    .o_prdata      (o_prdata),
    .o_pslverr     (o_pslverr),
    .o_m_valid     (m_valid[MASTER_APB]),
    .o_m_req       (m_req[MASTER_APB]),
    .i_m_grant     (m_grant[MASTER_APB]),
    .i_m_rsp_valid (m_rsp_valid[MASTER_APB]),
    .i_m_rsp       (m_rsp)
  );

  // ===========================================================================
  // TAP and its crossing
  // ===========================================================================
  logic                 tap_req_tgl;
  logic [REGACC_W-1:0]  tap_req_word;
  logic                 tap_ack_tgl;
  reg_rsp_t             tap_ack_rsp;

  kd_tap #(
    .MFR_ID (MFR_ID)
  ) u_tap (
    .i_tck         (i_tck),
    .i_trst_n      (i_trst_n),
    .i_por_n       (i_por_n),
    .i_rst_n       (i_rst_n),
    .i_instance    (i_instance),
    .i_tms         (i_tms),
    .i_tdi         (i_tdi),
    .o_tdo         (o_tdo),
    .o_tdo_en      (o_tdo_en),
    .o_bsr_capture (o_bsr_capture),
    .o_bsr_shift   (o_bsr_shift),
    .o_bsr_update  (o_bsr_update),
    .o_bsr_mode    (o_bsr_mode),
    .o_bsr_highz   (o_bsr_highz),
    .o_bsr_tdi     (o_bsr_tdi),
    .i_bsr_tdo     (i_bsr_tdo),
    .i_lock        (lock),
    .i_bist_status (bist_status),
    .o_req_tgl     (tap_req_tgl),
    .o_req_word    (tap_req_word),
    .i_ack_tgl     (tap_ack_tgl),
    .i_ack_rsp     (tap_ack_rsp)
  );

  kd_tap_bridge u_tap_bridge (
    .i_clk         (i_clk),
    .i_rst_n       (rst_n),
    .i_req_tgl     (tap_req_tgl),
    .i_req_word    (tap_req_word),
    .o_ack_tgl     (tap_ack_tgl),
    .o_ack_rsp     (tap_ack_rsp),
    .o_m_valid     (m_valid[MASTER_TAP]),
    .o_m_req       (m_req[MASTER_TAP]),
    .i_m_grant     (m_grant[MASTER_TAP]),
    .i_m_rsp_valid (m_rsp_valid[MASTER_TAP]),
    .i_m_rsp       (m_rsp)
  );

  // ===========================================================================
  // Global registers, interrupts and lock
  // ===========================================================================
  logic                  lc_valid;
  logic                  lc_unlocked;
  logic [NUM_MBIST-1:0]  mbist_done;
  logic [NUM_MBIST-1:0]  mbist_fail;
  logic [NUM_MBIST-1:0]  mbist_irq_done;
  logic [NUM_MBIST-1:0]  mbist_irq_fail;
  logic                  ict_done;
  logic                  ict_fail;
  logic                  ict_irq_done;
  logic                  fuse_boot_done;
  logic                  fuse_boot_error;
  logic                  fuse_irq_crc;
  logic                  fuse_irq_program;
  logic                  proc_irq_halt;
  logic                  proc_irq_error;
  logic                  fetch_irq_error;
  logic                  rsp_irq_overflow;
  logic                  sched_irq_done;
  logic                  sched_irq_error;

  kd_glb_regs #(
    .MFR_ID (MFR_ID)
  ) u_glb_regs (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_por_rst_n       (por_rst_n),
    .i_instance        (i_instance),
    .i_reg_valid       (blk_valid[BLK_GLOBAL]),
    .i_reg_req         (blk_req),
    .o_reg_rsp_valid   (blk_rsp_valid[BLK_GLOBAL]),
    .o_reg_rsp         (blk_rsp[BLK_GLOBAL]),
    .i_irq_event       (irq_event),
    .o_irq             (o_irq),
    .i_lc_valid        (lc_valid),
    .i_lc_unlocked     (lc_unlocked),
    .o_lock            (lock),
    .i_mbist_done      (mbist_done),
    .i_mbist_fail      (mbist_fail),
    .i_ict_done        (ict_done),
    .i_ict_fail        (ict_fail),
    .i_fuse_boot_done  (fuse_boot_done),
    .i_fuse_boot_error (fuse_boot_error),
    .o_bist_status     (bist_status)
  );

  always_comb begin
    irq_event                              = '0;
    irq_event[IRQ_PROC_HALT]               = proc_irq_halt;
    irq_event[IRQ_PROC_ERROR]              = proc_irq_error;
    irq_event[IRQ_FETCH_ERROR]             = fetch_irq_error;
    irq_event[IRQ_RSP_OVERFLOW]            = rsp_irq_overflow;
    irq_event[IRQ_MBIST_DONE0 +: NUM_MBIST] = mbist_irq_done;
    irq_event[IRQ_MBIST_FAIL0 +: NUM_MBIST] = mbist_irq_fail;
    irq_event[IRQ_FUSE_CRC]                = fuse_irq_crc;
    irq_event[IRQ_FUSE_PROGRAM]            = fuse_irq_program;
    irq_event[IRQ_ICT_DONE]                = ict_irq_done;
    irq_event[IRQ_SCHED_DONE]              = sched_irq_done;
    irq_event[IRQ_SCHED_ERROR]             = sched_irq_error;
  end

  assign o_lock = lock;

  // ===========================================================================
  // Test processor
  // ===========================================================================
  logic                 desc_valid;
  logic                 desc_ready;
  fetch_desc_t          desc;
  logic                 fetch_idle;
  logic                 fetch_error;
  logic                 inl_req_valid;
  logic                 inl_req_ready;
  pkt_req_t             inl_req;
  logic                 inl_valid;
  logic                 inl_ready;
  logic [DATA_W-1:0]    inl_data;
  logic                 inl_last;
  logic [SYNC_TAG_W-1:0] sync_tag;
  logic                 sync_tag_load;
  logic [NUM_EPS-1:0]   ans_match;
  logic [NUM_EPS-1:0]   ans_fail;
  // Running is exported by the processor for status only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                 proc_running;
  /* verilator lint_on UNUSEDSIGNAL */

  kd_proc_top u_proc (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_reg_valid     (blk_valid[BLK_PROC]),
    .i_reg_req       (blk_req),
    .o_reg_rsp_valid (blk_rsp_valid[BLK_PROC]),
    .o_reg_rsp       (blk_rsp[BLK_PROC]),
    .o_bus_valid     (m_valid[MASTER_PROC]),
    .o_bus_req       (m_req[MASTER_PROC]),
    .i_bus_grant     (m_grant[MASTER_PROC]),
    .i_bus_rsp_valid (m_rsp_valid[MASTER_PROC]),
    .i_bus_rsp       (m_rsp),
    .o_xtck          (o_xtck),
    .o_xtms          (o_xtms),
    .o_xtdi          (o_xtdi),
    .o_xtrst_n       (o_xtrst_n),
    .i_xtdo          (i_xtdo),
    .o_chain_si      (o_chain_si),
    .o_chain_se      (o_chain_se),
    .o_chain_ce      (o_chain_ce),
    .i_chain_so      (i_chain_so),
    .o_sync          (o_sync),
    .i_sync          (i_sync),
    .o_desc_valid    (desc_valid),
    .i_desc_ready    (desc_ready),
    .o_desc          (desc),
    .i_fetch_idle    (fetch_idle),
    .i_fetch_error   (fetch_error),
    .o_inl_req_valid (inl_req_valid),
    .i_inl_req_ready (inl_req_ready),
    .o_inl_req       (inl_req),
    .o_inl_valid     (inl_valid),
    .i_inl_ready     (inl_ready),
    .o_inl_data      (inl_data),
    .o_inl_last      (inl_last),
    .o_sync_tag      (sync_tag),
    .o_sync_tag_load (sync_tag_load),
    .i_ans_match     (ans_match),
    .i_ans_fail      (ans_fail),
    .o_irq_halt      (proc_irq_halt),
    .o_irq_error     (proc_irq_error),
    .o_running       (proc_running)
  );

  // ===========================================================================
  // Pattern fetch, network root and response sink
  // ===========================================================================
  logic                 sch_run;
  logic                 sch_req_valid;
  logic                 sch_req_ready;
  pkt_req_t             sch_req;
  logic                 sch_valid;
  logic                 sch_ready;
  logic [FLIT_W-1:0]    sch_data;
  logic                 sch_last;
  logic                 sch_ans_valid;
  logic [EP_ID_W-1:0]   sch_ans_ep;
  logic [FLIT_W-1:0]    sch_ans_tag;
  logic [FLIT_W-1:0]    sch_ans_status;
  logic [LB_ST_W-1:0]   sch_ans_lb_status;

  kd_net_hub u_net_hub (
    .i_clk                 (i_clk),
    .i_rst_n               (rst_n),
    .i_lock                (lock),
    .i_reg_req             (blk_req),
    .i_fetch_reg_valid     (blk_valid[BLK_FETCH]),
    .o_fetch_reg_rsp_valid (blk_rsp_valid[BLK_FETCH]),
    .o_fetch_reg_rsp       (blk_rsp[BLK_FETCH]),
    .i_net_reg_valid       (blk_valid[BLK_NET]),
    .o_net_reg_rsp_valid   (blk_rsp_valid[BLK_NET]),
    .o_net_reg_rsp         (blk_rsp[BLK_NET]),
    .i_desc_valid          (desc_valid),
    .o_desc_ready          (desc_ready),
    .i_desc                (desc),
    .o_fetch_idle          (fetch_idle),
    .o_fetch_error         (fetch_error),
    .i_inl_req_valid       (inl_req_valid),
    .o_inl_req_ready       (inl_req_ready),
    .i_inl_req             (inl_req),
    .i_inl_valid           (inl_valid),
    .o_inl_ready           (inl_ready),
    .i_inl_data            (inl_data),
    .i_inl_last            (inl_last),
    .i_sch_run             (sch_run),
    .i_sch_req_valid       (sch_req_valid),
    .o_sch_req_ready       (sch_req_ready),
    .i_sch_req             (sch_req),
    .i_sch_valid           (sch_valid),
    .o_sch_ready           (sch_ready),
    .i_sch_data            (sch_data),
    .i_sch_last            (sch_last),
    .o_arvalid             (o_arvalid),
    .i_arready             (i_arready),
    .o_arid                (o_arid),
    .o_araddr              (o_araddr),
    .o_arlen               (o_arlen),
    .o_arsize              (o_arsize),
    .o_arburst             (o_arburst),
    .o_arcache             (o_arcache),
    .o_arprot              (o_arprot),
    .i_rvalid              (i_rvalid),
    .o_rready              (o_rready),
    .i_rid                 (i_rid),
    .i_rdata               (i_rdata),
    .i_rresp               (i_rresp),
    .i_rlast               (i_rlast),
    .o_net_valid           (o_net_valid),
    .i_net_ready           (i_net_ready),
    .o_net_flit            (o_net_flit),
    .i_ring_valid          (i_ring_valid),
    .o_ring_ready          (o_ring_ready),
    .i_ring_flit           (i_ring_flit),
    .i_sync_tag            (sync_tag),
    .i_sync_tag_load       (sync_tag_load),
    .o_ans_match           (ans_match),
    .o_ans_fail            (ans_fail),
    .o_sch_ans_valid       (sch_ans_valid),
    .o_sch_ans_ep          (sch_ans_ep),
    .o_sch_ans_tag         (sch_ans_tag),
    .o_sch_ans_status      (sch_ans_status),
    .o_sch_ans_lb_status   (sch_ans_lb_status),
    .o_irq_fetch_error     (fetch_irq_error),
    .o_irq_rsp_overflow    (rsp_irq_overflow)
  );

  // ===========================================================================
  // March controllers
  // ===========================================================================
  logic [NUM_MBIST-1:0]              fuse_mop_valid;
  logic [NUM_MBIST-1:0]              fuse_mop_ready;
  mop_t                              fuse_mop;
  logic [NUM_MBIST-1:0]              fuse_rb_valid;
  logic [NUM_MBIST-1:0][DATA_W-1:0]  fuse_rb_data;
  logic                              fuse_busy;
  logic                              fuse_prog_block;

  logic [NUM_MBIST-1:0]              mb_start_valid;
  logic [NUM_MBIST-1:0]              mb_start_ready;
  logic [COLLARS_PER_MBIST-1:0]      mb_mem_sel;
  logic [NUM_MBIST-1:0]              mb_abort;
  logic [NUM_MBIST-1:0]              mb_end;
  eng_end_e [NUM_MBIST-1:0]          mb_end_result;
  logic [NUM_MBIST-1:0]              mb_own;

  for (genvar c = 0; c < NUM_MBIST; c++) begin : g_mbist
    kd_mbist_ctrl u_mbist (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_lock              (lock),
      .i_reg_valid         (blk_valid[BLK_MBIST0 + c]),
      .i_reg_req           (blk_req),
      .o_reg_rsp_valid     (blk_rsp_valid[BLK_MBIST0 + c]),
      .o_reg_rsp           (blk_rsp[BLK_MBIST0 + c]),
      .o_mop               (o_mop[c]),
      .i_mfail             (i_mfail[c]),
      .i_mrb_valid         (i_mrb_valid[c]),
      .i_mrb_data          (i_mrb_data[c]),
      .i_ext_mop_valid     (fuse_mop_valid[c]),
      .o_ext_mop_ready     (fuse_mop_ready[c]),
      .i_ext_mop           (fuse_mop),
      .o_ext_rb_valid      (fuse_rb_valid[c]),
      .o_ext_rb_data       (fuse_rb_data[c]),
      .i_hold              (fuse_busy),
      .i_sched_start_valid (mb_start_valid[c]),
      .o_sched_start_ready (mb_start_ready[c]),
      .i_sched_mem_sel     (mb_mem_sel),
      .i_sched_abort       (mb_abort[c]),
      .o_sched_end         (mb_end[c]),
      .o_sched_end_result  (mb_end_result[c]),
      .i_sched_own         (mb_own[c]),
      .o_done              (mbist_done[c]),
      .o_fail              (mbist_fail[c]),
      .o_irq_done          (mbist_irq_done[c]),
      .o_irq_fail          (mbist_irq_fail[c])
    );
  end

  // ===========================================================================
  // Fuse controller
  // ===========================================================================
  kd_fuse_ctrl u_fuse (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_reg_valid     (blk_valid[BLK_FUSE]),
    .i_reg_req       (blk_req),
    .o_reg_rsp_valid (blk_rsp_valid[BLK_FUSE]),
    .o_reg_rsp       (blk_rsp[BLK_FUSE]),
    .o_fuse_addr     (o_fuse_addr),
    .o_fuse_bit      (o_fuse_bit),
    .o_fuse_read     (o_fuse_read),
    .o_fuse_prog     (o_fuse_prog),
    .i_fuse_rdata    (i_fuse_rdata),
    .o_mop_valid     (fuse_mop_valid),
    .i_mop_ready     (fuse_mop_ready),
    .o_mop           (fuse_mop),
    .i_rb_valid      (fuse_rb_valid),
    .i_rb_data       (fuse_rb_data),
    .o_lc_valid      (lc_valid),
    .o_lc_unlocked   (lc_unlocked),
    .o_boot_done     (fuse_boot_done),
    .o_boot_error    (fuse_boot_error),
    .o_busy          (fuse_busy),
    .i_prog_block    (fuse_prog_block),
    .o_func_rst_n    (o_func_rst_n),
    .o_irq_crc       (fuse_irq_crc),
    .o_irq_program   (fuse_irq_program)
  );

  // ===========================================================================
  // Interconnect test engine
  // ===========================================================================
  logic [kd_pkg::D2D_LANES-1:0]       d2d_tx;
  logic                               d2d_test_en;
  logic [kd_pkg::D2D_SPARE_LANES-1:0] d2d_remap_valid;
  logic                               ict_start_valid;
  logic                               ict_start_ready;
  logic                               ict_abort;
  logic                               ict_end;
  eng_end_e                           ict_end_result;
  logic                               ict_own;

  // The lanes return to the mission path as soon as reset asserts, not at
  // the next edge
  assign o_d2d_tx          = d2d_tx & {kd_pkg::D2D_LANES{rst_n}};
  assign o_d2d_test_en     = d2d_test_en && rst_n;
  assign o_d2d_remap_valid = d2d_remap_valid & {kd_pkg::D2D_SPARE_LANES{rst_n}};

  kd_ict u_ict (
    .i_clk               (i_clk),
    .i_rst_n             (rst_n),
    .i_lock              (lock),
    .i_reg_valid         (blk_valid[BLK_ICT]),
    .i_reg_req           (blk_req),
    .o_reg_rsp_valid     (blk_rsp_valid[BLK_ICT]),
    .o_reg_rsp           (blk_rsp[BLK_ICT]),
    .o_d2d_tx            (d2d_tx),
    .o_d2d_test_en       (d2d_test_en),
    .i_d2d_rx            (i_d2d_rx),
    .o_d2d_remap_valid   (d2d_remap_valid),
    .o_d2d_remap_lane    (o_d2d_remap_lane),
    .i_sched_start_valid (ict_start_valid),
    .o_sched_start_ready (ict_start_ready),
    .i_sched_abort       (ict_abort),
    .o_sched_end         (ict_end),
    .o_sched_end_result  (ict_end_result),
    .i_sched_own         (ict_own),
    .o_done              (ict_done),
    .o_fail              (ict_fail),
    .o_irq_done          (ict_irq_done)
  );

  // ===========================================================================
  // BIST scheduler
  // ===========================================================================
  kd_bist_sched u_sched (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_lock            (lock),
    .i_reg_valid       (blk_valid[BLK_SCHED]),
    .i_reg_req         (blk_req),
    .o_reg_rsp_valid   (blk_rsp_valid[BLK_SCHED]),
    .o_reg_rsp         (blk_rsp[BLK_SCHED]),
    .o_mb_start_valid  (mb_start_valid),
    .i_mb_start_ready  (mb_start_ready),
    .o_mb_mem_sel      (mb_mem_sel),
    .o_mb_abort        (mb_abort),
    .i_mb_end          (mb_end),
    .i_mb_end_result   (mb_end_result),
    .o_mb_own          (mb_own),
    .o_ict_start_valid (ict_start_valid),
    .i_ict_start_ready (ict_start_ready),
    .o_ict_abort       (ict_abort),
    .i_ict_end         (ict_end),
    .i_ict_end_result  (ict_end_result),
    .o_ict_own         (ict_own),
    .i_fuse_busy       (fuse_busy),
    .o_fuse_prog_block (fuse_prog_block),
    .o_net_run         (sch_run),
    .o_net_req_valid   (sch_req_valid),
    .i_net_req_ready   (sch_req_ready),
    .o_net_req         (sch_req),
    .o_net_valid       (sch_valid),
    .i_net_ready       (sch_ready),
    .o_net_data        (sch_data),
    .o_net_last        (sch_last),
    .i_ans_valid       (sch_ans_valid),
    .i_ans_ep          (sch_ans_ep),
    .i_ans_tag         (sch_ans_tag),
    .i_ans_status      (sch_ans_status),
    .i_ans_lb_status   (sch_ans_lb_status),
    .o_irq_done        (sched_irq_done),
    .o_irq_error       (sched_irq_error)
  );

endmodule
