// =============================================================================
// kd_net_hub.sv : pattern fetch, network root and response sink
// =============================================================================

module kd_net_hub
  import kd_pkg::*;
  import kd_net_pkg::*;
(
  input  logic                          i_clk,
  input  logic                          i_rst_n,
  input  logic                          i_lock,

  // Register bus, FETCH and NET blocks
  input  reg_req_t                      i_reg_req,
  input  logic                          i_fetch_reg_valid,
  output logic                          o_fetch_reg_rsp_valid,
  output reg_rsp_t                      o_fetch_reg_rsp,
  input  logic                          i_net_reg_valid,
  output logic                          o_net_reg_rsp_valid,
  output reg_rsp_t                      o_net_reg_rsp,

  // Descriptors
  input  logic                          i_desc_valid,
  output logic                          o_desc_ready,
  input  fetch_desc_t                   i_desc,
  output logic                          o_fetch_idle,
  output logic                          o_fetch_error,

  // Inline sends
  input  logic                          i_inl_req_valid,
  output logic                          o_inl_req_ready,
  input  pkt_req_t                      i_inl_req,
  input  logic                          i_inl_valid,
  output logic                          o_inl_ready,
  input  logic [FLIT_W-1:0]             i_inl_data,
  input  logic                          i_inl_last,

  // BIST scheduler packets
  input  logic                          i_sch_run,
  input  logic                          i_sch_req_valid,
  output logic                          o_sch_req_ready,
  input  pkt_req_t                      i_sch_req,
  input  logic                          i_sch_valid,
  output logic                          o_sch_ready,
  input  logic [FLIT_W-1:0]             i_sch_data,
  input  logic                          i_sch_last,

  // AXI4 read master
  output logic                          o_arvalid,
  input  logic                          i_arready,
  output logic [AXI_ID_W-1:0]           o_arid,
  output logic [AXI_ADDR_W-1:0]         o_araddr,
  output logic [7:0]                    o_arlen,
  output logic [2:0]                    o_arsize,
  output logic [1:0]                    o_arburst,
  output logic [3:0]                    o_arcache,
  output logic [2:0]                    o_arprot,
  input  logic                          i_rvalid,
  output logic                          o_rready,
  input  logic [AXI_ID_W-1:0]           i_rid,
  input  logic [AXI_DATA_W-1:0]         i_rdata,
  input  logic [1:0]                    i_rresp,
  input  logic                          i_rlast,

  // Links to the routers
  output logic [NUM_ROUTERS-1:0]        o_net_valid,
  input  logic [NUM_ROUTERS-1:0]        i_net_ready,
  output flit_t [NUM_ROUTERS-1:0]       o_net_flit,

  // Response ring
  input  logic                          i_ring_valid,
  output logic                          o_ring_ready,
  input  flit_t                         i_ring_flit,

  // Sync support
  input  logic [SYNC_TAG_W-1:0]         i_sync_tag,
  input  logic                          i_sync_tag_load,
  output logic [NUM_EPS-1:0]            o_ans_match,
  output logic [NUM_EPS-1:0]            o_ans_fail,

  // BIST scheduler answers
  output logic                          o_sch_ans_valid,
  output logic [EP_ID_W-1:0]            o_sch_ans_ep,
  output logic [FLIT_W-1:0]             o_sch_ans_tag,
  output logic [FLIT_W-1:0]             o_sch_ans_status,
  output logic [LB_ST_W-1:0]            o_sch_ans_lb_status,

  // Interrupt events
  output logic                          o_irq_fetch_error,
  output logic                          o_irq_rsp_overflow
);

  // Handshake outputs, held low in reset
  logic                                desc_ready;
  logic                                arvalid;
  logic                                rready;
  logic                                inl_req_ready;
  logic                                inl_ready;
  logic                                sch_req_ready;
  logic                                sch_ready;
  logic [NUM_ROUTERS-1:0]              net_valid;
  logic                                ring_ready;

  // The reset flops act only at the next edge, so the handshakes are gated
  // to keep a neighbour from seeing a transfer in the first reset cycle.
  assign o_desc_ready    = desc_ready && i_rst_n;
  assign o_arvalid       = arvalid && i_rst_n;
  assign o_rready        = rready && i_rst_n;
  assign o_inl_req_ready = inl_req_ready && i_rst_n;
  assign o_inl_ready     = inl_ready && i_rst_n;
  assign o_sch_req_ready = sch_req_ready && i_rst_n;
  assign o_sch_ready     = sch_ready && i_rst_n;
  assign o_net_valid     = net_valid & {NUM_ROUTERS{i_rst_n}};
  assign o_ring_ready    = ring_ready && i_rst_n;

  logic                                fetch_req_valid;
  logic                                fetch_req_ready;
  pkt_req_t                            fetch_req;
  logic                                fetch_valid;
  logic                                fetch_ready;
  flit_t                               fetch_flit;
  logic                                fetch_idle;
  logic [NUM_GROUPS-1:0][NUM_EPS-1:0]  group;

  // ===========================================================================
  // Pattern fetch
  // ===========================================================================
  kd_pfetch u_pfetch (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_fetch_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (o_fetch_reg_rsp_valid),
    .o_reg_rsp       (o_fetch_reg_rsp),
    .i_desc_valid    (i_desc_valid),
    .o_desc_ready    (desc_ready),
    .i_desc          (i_desc),
    .o_idle          (fetch_idle),
    .o_error         (o_fetch_error),
    .o_irq_error     (o_irq_fetch_error),
    .o_arvalid       (arvalid),
    .i_arready       (i_arready),
    .o_arid          (o_arid),
    .o_araddr        (o_araddr),
    .o_arlen         (o_arlen),
    .o_arsize        (o_arsize),
    .o_arburst       (o_arburst),
    .o_arcache       (o_arcache),
    .o_arprot        (o_arprot),
    .i_rvalid        (i_rvalid),
    .o_rready        (rready),
    .i_rid           (i_rid),
    .i_rdata         (i_rdata),
    .i_rresp         (i_rresp),
    .i_rlast         (i_rlast),
    .o_req_valid     (fetch_req_valid),
    .i_req_ready     (fetch_req_ready),
    .o_req           (fetch_req),
    .o_valid         (fetch_valid),
    .i_ready         (fetch_ready),
    .o_flit          (fetch_flit)
  );

  assign o_fetch_idle = fetch_idle;

  // ===========================================================================
  // Network root
  // ===========================================================================
  kd_net_root u_root (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_group           (group),
    .i_fetch_req_valid (fetch_req_valid),
    .o_fetch_req_ready (fetch_req_ready),
    .i_fetch_req       (fetch_req),
    .i_fetch_valid     (fetch_valid),
    .o_fetch_ready     (fetch_ready),
    .i_fetch_flit      (fetch_flit),
    .i_fetch_idle      (fetch_idle),
    .i_inl_req_valid   (i_inl_req_valid),
    .o_inl_req_ready   (inl_req_ready),
    .i_inl_req         (i_inl_req),
    .i_inl_valid       (i_inl_valid),
    .o_inl_ready       (inl_ready),
    .i_inl_data        (i_inl_data),
    .i_inl_last        (i_inl_last),
    .i_sch_run         (i_sch_run),
    .i_sch_req_valid   (i_sch_req_valid),
    .o_sch_req_ready   (sch_req_ready),
    .i_sch_req         (i_sch_req),
    .i_sch_valid       (i_sch_valid),
    .o_sch_ready       (sch_ready),
    .i_sch_data        (i_sch_data),
    .i_sch_last        (i_sch_last),
    .o_net_valid       (net_valid),
    .i_net_ready       (i_net_ready),
    .o_net_flit        (o_net_flit)
  );

  // ===========================================================================
  // Response sink and NET registers
  // ===========================================================================
  kd_rsp_sink u_sink (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_reg_valid         (i_net_reg_valid),
    .i_reg_req           (i_reg_req),
    .o_reg_rsp_valid     (o_net_reg_rsp_valid),
    .o_reg_rsp           (o_net_reg_rsp),
    .o_group             (group),
    .i_ring_valid        (i_ring_valid),
    .o_ring_ready        (ring_ready),
    .i_ring_flit         (i_ring_flit),
    .i_sync_tag          (i_sync_tag),
    .i_sync_tag_load     (i_sync_tag_load),
    .o_ans_match         (o_ans_match),
    .o_ans_fail          (o_ans_fail),
    .o_sch_ans_valid     (o_sch_ans_valid),
    .o_sch_ans_ep        (o_sch_ans_ep),
    .o_sch_ans_tag       (o_sch_ans_tag),
    .o_sch_ans_status    (o_sch_ans_status),
    .o_sch_ans_lb_status (o_sch_ans_lb_status),
    .o_irq_overflow      (o_irq_rsp_overflow)
  );

endmodule
