// =============================================================================
// kd_pfetch_formal.sv : burst and buffer credit bound harness
// =============================================================================

module kd_pfetch_formal
  import kd_pkg::*;
  import kd_net_pkg::*;
(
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
  input  logic                   i_req_ready,
  input  logic                   i_ready
);

  localparam int unsigned CNT_W = OUTSTANDING_W + 1;
  localparam int unsigned LEN_W = 4;

  // Descriptors are kept short and low in memory to keep the bounded proof
  // small; 16 full bursts still fit, and bursts still split at 4 KB
  localparam int unsigned LEN_LIMIT  = 4096;
  localparam longint     ADDR_LIMIT = 64'h10000;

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
  logic                     rlast;
  logic                     req_valid;
  pkt_req_t                 req;
  logic                     valid;
  flit_t                    flit;

  kd_pfetch u_dut (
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
    .i_rlast         (rlast),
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
  // Accepted bursts queue their lengths; the head burst's beat count drives
  // RLAST, so the slave keeps to the lengths it was given
  logic [AXI_MAX_OUTSTANDING-1:0][LEN_W-1:0] len_q_r;
  logic [CNT_W-1:0]                          open_r;
  logic [LEN_W-1:0]                          beat_r;
  logic [LEN_W-1:0]                          head_len;
  logic [CNT_W+PBUF_CNT_W-1:0]               beats_owed_r;
  logic                                      ar_take;
  logic                                      r_take;
  logic                                      r_end;

  assign ar_take  = arvalid && i_arready;
  assign r_take   = i_rvalid && rready;
  assign head_len = len_q_r[0];
  assign rlast    = (beat_r == head_len);
  assign r_end    = r_take && rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_q_r      <= '0;
      open_r       <= '0;
      beat_r       <= '0;
      beats_owed_r <= '0;
    end else begin
      if (r_end) begin
        for (int k = 0; k < AXI_MAX_OUTSTANDING - 1; k++) begin
          len_q_r[k] <= len_q_r[k+1];
        end
        len_q_r[AXI_MAX_OUTSTANDING-1] <= '0;
      end
      if (ar_take) begin
        len_q_r[open_r - CNT_W'(r_end)] <= arlen[LEN_W-1:0];
      end
      open_r <= open_r + CNT_W'(ar_take) - CNT_W'(r_end);
      if (r_take) begin
        beat_r <= rlast ? '0 : beat_r + LEN_W'(1);
      end
      beats_owed_r <= beats_owed_r
                    + (ar_take ? (CNT_W + PBUF_CNT_W)'(arlen) + 1'b1 : '0)
                    - (CNT_W + PBUF_CNT_W)'(r_take);
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

`ifdef FORMAL
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (open_r == '0) begin
      assume (!i_rvalid);
    end
    assume (i_desc.length < PKT_LEN_W'(LEN_LIMIT));
    assume (i_desc.addr < AXI_ADDR_W'(ADDR_LIMIT));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [PBUF_CNT_W-1:0]       reserved;
  logic [CNT_W+PBUF_CNT_W-1:0] queued_beats;
  logic [CNT_W+PBUF_CNT_W-1:0] offered_beats;

  assign reserved      = PBUF_CNT_W'(PBUF_DEPTH) - u_dut.free_r - u_dut.avail_r;
  assign offered_beats = arvalid ? (CNT_W + PBUF_CNT_W)'(arlen) + 1'b1 : '0;

  // Beats still owed by the slave, from the queued lengths
  always_comb begin
    queued_beats = '0;
    for (int k = 0; k < AXI_MAX_OUTSTANDING; k++) begin
      if (CNT_W'(k) < open_r) begin
        queued_beats = queued_beats + (CNT_W + PBUF_CNT_W)'(len_q_r[k]) + 1'b1;
      end
    end
  end

  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      assert (arlen < 8'(AXI_MAX_BEATS));
      assert ({1'b0, open_r} + (CNT_W + 1)'(arvalid) <= (CNT_W + 1)'(AXI_MAX_OUTSTANDING));
      assert (u_dut.free_r <= PBUF_CNT_W'(PBUF_DEPTH));
      assert ({1'b0, u_dut.free_r} + {1'b0, u_dut.avail_r} <= (PBUF_CNT_W + 1)'(PBUF_DEPTH));
      if (u_dut.run) begin
        assert (beats_owed_r + offered_beats <= (CNT_W + PBUF_CNT_W)'(reserved));
      end

      // Model consistency
      assert (u_dut.bf_count == OUTSTANDING_W'(open_r + CNT_W'(arvalid)));
      assert (beats_owed_r == queued_beats - (CNT_W + PBUF_CNT_W)'(beat_r));
      if (open_r == '0) begin
        assert (beat_r == '0);
      end else begin
        assert (beat_r <= head_len);
      end
      for (int k = 0; k < AXI_MAX_OUTSTANDING; k++) begin
        if (CNT_W'(k) >= open_r) begin
          assert (len_q_r[k] == '0);
        end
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
`endif

endmodule
