// =============================================================================
// kd_pfetch_formal.sv : burst and buffer credit bound harness
// =============================================================================

module kd_pfetch_formal
  import kd_pkg::*;
  import kd_net_pkg::*;
#(
  parameter int unsigned MAX_OUTSTANDING = AXI_MAX_OUTSTANDING,
  parameter int unsigned BUFFER_DEPTH    = PBUF_DEPTH,
  parameter bit          COVER_FULL_DATA = 1'b0
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_lock,
  input  logic                   i_reg_valid,
  input  reg_req_t               i_reg_req,
  input  logic                   i_desc_valid,
  input  fetch_desc_t            i_desc,
  input  logic                   i_arready,
  input  logic                   i_rvalid,
  input  logic [AXI_DATA_W-1:0]  i_rdata,
  input  logic [1:0]             i_rresp,
  input  logic                   i_rlast,
  input  logic                   i_req_ready,
  input  logic                   i_ready
);

  localparam int unsigned CNT_W  = $clog2(MAX_OUTSTANDING + 1) + 1;
  localparam int unsigned BUF_W  = $clog2(BUFFER_DEPTH) + 1;
  localparam int unsigned OWED_W = CNT_W + BUF_W;

  logic                     desc_ready;
  logic                     idle;
  logic                     error;
  logic                     irq_error;
  logic                     reg_rsp_valid;
  reg_rsp_t                 reg_rsp;
  logic                     arvalid;
  logic [AXI_ID_W-1:0]      arid;
  logic [AXI_ADDR_W-1:0]    araddr;
  logic [7:0]               arlen;
  logic [2:0]               arsize;
  logic [1:0]               arburst;
  logic [3:0]               arcache;
  logic [2:0]               arprot;
  logic                     rready;
  logic                     req_valid;
  pkt_req_t                 req;
  logic                     valid;
  flit_t                    flit;

  kd_pfetch #(
    .MAX_OUTSTANDING (MAX_OUTSTANDING),
    .BUFFER_DEPTH    (BUFFER_DEPTH)
  ) u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (reg_rsp_valid),
    .o_reg_rsp       (reg_rsp),
    .i_desc_valid    (i_desc_valid),
    .o_desc_ready    (desc_ready),
    .i_desc          (i_desc),
    .o_idle          (idle),
    .o_error         (error),
    .o_irq_error     (irq_error),
    .o_arvalid       (arvalid),
    .i_arready       (i_arready),
    .o_arid          (arid),
    .o_araddr        (araddr),
    .o_arlen         (arlen),
    .o_arsize        (arsize),
    .o_arburst       (arburst),
    .o_arcache       (arcache),
    .o_arprot        (arprot),
    .i_rvalid        (i_rvalid),
    .o_rready        (rready),
    .i_rid           (AXI_ID_W'(0)),
    .i_rdata         (i_rdata),
    .i_rresp         (i_rresp),
    .i_rlast         (i_rlast),
    .o_req_valid     (req_valid),
    .i_req_ready     (i_req_ready),
    .o_req           (req),
    .o_valid         (valid),
    .i_ready         (i_ready),
    .o_flit          (flit)
  );

  // ===========================================================================
  // AXI slave model
  // ===========================================================================
  // The slave keeps count of the bursts it has taken and of the beats it still
  // owes them. Any split of those beats over the open bursts is allowed, as
  // long as every open burst gets at least one, so a slave that keeps to each
  // burst length is one case of the model.
  logic [CNT_W-1:0]  open_r;
  logic [OWED_W-1:0] beats_owed_r;
  logic              ar_take;
  logic              r_take;
  logic              r_end;

  assign ar_take = arvalid && i_arready;
  assign r_take  = i_rvalid && rready;
  assign r_end   = r_take && i_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= '0;
      beats_owed_r <= '0;
    end else begin
      open_r       <= open_r + CNT_W'(ar_take) - CNT_W'(r_end);
      beats_owed_r <= beats_owed_r
                    + (ar_take ? OWED_W'(arlen) + 1'b1 : '0)
                    - OWED_W'(r_take);
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  // RLAST closes the last open burst with the last owed beat, and never
  // leaves an open burst without a beat
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (open_r == '0) begin
      assume (!i_rvalid);
    end
    if (i_rvalid && i_rlast) begin
      assume (beats_owed_r >= OWED_W'(open_r));
      if (open_r == CNT_W'(1)) begin
        assume (beats_owed_r == OWED_W'(1));
      end
    end
    if (i_rvalid && !i_rlast) begin
      assume (beats_owed_r > OWED_W'(open_r));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [BUF_W-1:0]  reserved;
  logic [OWED_W-1:0] offered_beats;

  assign reserved      = BUF_W'(BUFFER_DEPTH) - u_dut.free_r - u_dut.avail_r;
  assign offered_beats = arvalid ? OWED_W'(arlen) + 1'b1 : '0;

  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      // Burst limit
      assert ({1'b0, open_r} + (CNT_W + 1)'(arvalid) <= (CNT_W + 1)'(MAX_OUTSTANDING));
      assert (arlen < 8'(AXI_MAX_BEATS));

      // Buffer credits
      assert (u_dut.free_r <= BUF_W'(BUFFER_DEPTH));
      assert ({1'b0, u_dut.free_r} + {1'b0, u_dut.avail_r} <= (BUF_W + 1)'(BUFFER_DEPTH));
      if (u_dut.run) begin
        assert (beats_owed_r + offered_beats <= OWED_W'(reserved));
      end
      if (u_dut.ar_issue) begin
        assert (u_dut.free_r >= BUF_W'(u_dut.burst_len));
      end
      if (u_dut.pb_wen) begin
        assert (reserved != '0);
      end
      if (u_dut.live_r) begin
        assert (rready);
      end

      // Model and fetch agree
      assert (u_dut.bf_count == (CNT_W - 1)'(open_r + CNT_W'(arvalid)));
      assert (beats_owed_r >= OWED_W'(open_r));
      assert (beats_owed_r <= OWED_W'(BUFFER_DEPTH));
      assert (beats_owed_r + offered_beats <= OWED_W'(BUFFER_DEPTH));
      if (open_r == '0) begin
        assert (beats_owed_r == '0);
      end
      if (u_dut.ag_active_r) begin
        assert (u_dut.ag_beats_r != '0);
      end
      assert ((u_dut.state_r == FETCH_RUN) || (u_dut.state_r == FETCH_DRAIN) ||
              (u_dut.state_r == FETCH_HALT));
      if (u_dut.state_r == FETCH_HALT) begin
        assert (u_dut.bf_count == '0);
      end
      if (u_dut.pb_ren) begin
        assert (u_dut.avail_r != '0);
      end
    end
  end

  // ===========================================================================
  // Limits reached
  // ===========================================================================
  // A burst held back by the burst limit alone, then by credits alone
  logic limit_wait;
  logic credit_wait;

  assign limit_wait  = u_dut.run && u_dut.ag_active_r && u_dut.ar_slot_free && !u_dut.bf_ready
                    && (u_dut.free_r >= BUF_W'(u_dut.burst_len));
  assign credit_wait = u_dut.run && u_dut.ag_active_r && u_dut.ar_slot_free && u_dut.bf_ready
                    && (u_dut.free_r < BUF_W'(u_dut.burst_len));

  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      cover (u_dut.bf_count == (CNT_W - 1)'(MAX_OUTSTANDING));
      cover (limit_wait);
      cover (credit_wait);
      cover (u_dut.free_r == '0);
      cover (u_dut.pb_wen && (u_dut.free_r == '0));
      if (COVER_FULL_DATA) begin
        cover (u_dut.avail_r == BUF_W'(BUFFER_DEPTH));
      end
    end
  end
`endif

endmodule
