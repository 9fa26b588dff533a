// =============================================================================
// kd_rsp_sink_formal.sv : FIFO entry, drop count and scheduler tap harness
// =============================================================================

module kd_rsp_sink_formal
  import kd_pkg::*;
  import kd_net_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_reg_valid,
  input  reg_req_t               i_reg_req,
  input  logic                   i_ring_valid,
  input  flit_t                  i_ring_flit,
  input  logic [SYNC_TAG_W-1:0]  i_sync_tag,
  input  logic                   i_sync_tag_load
);

  logic                               reg_rsp_valid;
  reg_rsp_t                           reg_rsp;
  logic [NUM_GROUPS-1:0][NUM_EPS-1:0] group;
  logic                               ring_ready;
  logic [NUM_EPS-1:0]                 ans_match;
  logic [NUM_EPS-1:0]                 ans_fail;
  logic                               irq_overflow;
  logic                               sch_ans_valid;
  logic [EP_ID_W-1:0]                 sch_ans_ep;
  logic [DATA_W-1:0]                  sch_ans_tag;
  logic [DATA_W-1:0]                  sch_ans_status;
  logic [LB_ST_W-1:0]                 sch_ans_lb_status;

  kd_rsp_sink u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_reg_valid     (i_reg_valid),
    .i_reg_req       (i_reg_req),
    .o_reg_rsp_valid (reg_rsp_valid),
    .o_reg_rsp       (reg_rsp),
    .o_group         (group),
    .i_ring_valid    (i_ring_valid),
    .o_ring_ready    (ring_ready),
    .i_ring_flit     (i_ring_flit),
    .i_sync_tag      (i_sync_tag),
    .i_sync_tag_load (i_sync_tag_load),
    .o_ans_match     (ans_match),
    .o_ans_fail          (ans_fail),
    .o_sch_ans_valid     (sch_ans_valid),
    .o_sch_ans_ep        (sch_ans_ep),
    .o_sch_ans_tag       (sch_ans_tag),
    .o_sch_ans_status    (sch_ans_status),
    .o_sch_ans_lb_status (sch_ans_lb_status),
    .o_irq_overflow      (irq_overflow)
  );

  // ===========================================================================
  // Reference packet parser
  // ===========================================================================
  // The sink registers the ring input, so the reference parses the same
  // registered copy. A packet is stored only if its header is a response of
  // at least two words that fits the free space, and it becomes visible
  // only when it ends with exactly its length and no abort.
  logic                    m_valid_r;
  flit_t                   m_flit_r;
  logic                    m_in_pkt_r;
  logic                    m_bad_r;
  logic                    m_fit_r;
  logic [PKT_LEN_W-1:0]    m_len_r;
  logic [PKT_LEN_W-1:0]    m_cnt_r;
  logic [RSP_PTR_W-1:0]    m_pend_r;
  logic [RSP_PTR_W-1:0]    m_level_r;
  logic [DATA_W-1:0]       m_drops_r;
  logic [EP_ID_W-1:0]      m_ep_r;
  logic [DATA_W-1:0]       m_tag_r;
  logic [DATA_W-1:0]       m_status_r;
  logic [LB_ST_W-1:0]      m_lb_r;
  logic                    m_sch_r;
  logic [EP_ID_W-1:0]      m_sch_ep_r;
  logic [DATA_W-1:0]       m_sch_tag_r;
  logic [DATA_W-1:0]       m_sch_status_r;
  logic [LB_ST_W-1:0]      m_sch_lb_r;
  logic                    m_sch_end;
  logic [DATA_W-1:0]       m_end_status;
  logic [LB_ST_W-1:0]      m_end_lb;
  resp_hdr_t               m_hdr;
  logic                    m_ends;
  logic                    m_hdr_bad;
  logic                    m_hdr_fit;
  logic                    m_over;
  logic                    m_good_end;
  logic                    m_pop;
  logic                    m_drop_clear;
  logic [REG_OFFSET_W-1:0] offset;

  assign m_hdr      = resp_hdr_t'(m_flit_r.data);
  assign m_ends     = m_flit_r.last || m_flit_r.abort;
  assign m_hdr_bad  = (m_hdr.ptype != PKT_RESP) || (m_hdr.length < PKT_LEN_W'(2));
  assign m_hdr_fit  = 32'(m_hdr.length) < (RSP_FIFO_DEPTH - 32'(m_level_r));
  assign m_over     = (m_cnt_r >= m_len_r);
  assign m_good_end = m_valid_r && m_in_pkt_r && m_ends && !m_flit_r.abort && !m_bad_r
                   && !m_over && (m_cnt_r + PKT_LEN_W'(1) == m_len_r);

  // A good end with bit 31 of its TAG word set goes to the scheduler. STATUS
  // (word 1) or LB_STATUS (word 8) may be the word that ends the packet.
  assign m_sch_end    = m_good_end && m_tag_r[SCHED_TAG_BIT];
  assign m_end_status = (m_cnt_r == PKT_LEN_W'(1)) ? m_flit_r.data : m_status_r;
  assign m_end_lb     = (m_cnt_r == PKT_LEN_W'(8)) ? m_flit_r.data[LB_ST_W-1:0] : m_lb_r;

  assign offset       = i_reg_req.addr[REG_OFFSET_W-1:0];
  assign m_pop        = i_reg_valid && !i_reg_req.write && (offset == NET_RSP_DATA)
                     && (m_level_r != '0);
  assign m_drop_clear = i_reg_valid && i_reg_req.write && (offset == NET_DROP_COUNT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m_valid_r  <= 1'b0;
      m_flit_r   <= '0;
      m_in_pkt_r <= 1'b0;
      m_bad_r    <= 1'b0;
      m_fit_r    <= 1'b0;
      m_len_r    <= '0;
      m_cnt_r    <= '0;
      m_pend_r   <= '0;
      m_level_r  <= '0;
      m_drops_r  <= '0;
      m_ep_r     <= '0;
      m_tag_r    <= '0;
      m_status_r <= '0;
      m_lb_r     <= '0;
      m_sch_r        <= 1'b0;
      m_sch_ep_r     <= '0;
      m_sch_tag_r    <= '0;
      m_sch_status_r <= '0;
      m_sch_lb_r     <= '0;
    end else begin
      m_valid_r <= i_ring_valid && ring_ready;
      m_flit_r  <= i_ring_flit;

      // Packet state
      if (m_valid_r && !m_in_pkt_r) begin
        m_in_pkt_r <= !m_ends;
        m_bad_r    <= m_hdr_bad;
        m_fit_r    <= m_hdr_fit && !m_hdr_bad;
        m_len_r    <= m_hdr.length;
        m_cnt_r    <= '0;
        m_pend_r   <= (!m_ends && m_hdr_fit && !m_hdr_bad) ? RSP_PTR_W'(1) : '0;
        m_ep_r     <= m_hdr.ep_id;
        m_status_r <= '0;
        m_lb_r     <= '0;
      end else if (m_valid_r) begin
        m_cnt_r <= m_cnt_r + PKT_LEN_W'(1);
        if (m_cnt_r == '0) begin
          m_tag_r <= m_flit_r.data;
        end
        if (m_cnt_r == PKT_LEN_W'(1)) begin
          m_status_r <= m_flit_r.data;
        end
        if (m_cnt_r == PKT_LEN_W'(8)) begin
          m_lb_r <= m_flit_r.data[LB_ST_W-1:0];
        end
        if (m_over) begin
          m_bad_r <= 1'b1;
        end
        if (m_fit_r && !m_bad_r && !m_over) begin
          m_pend_r <= m_pend_r + RSP_PTR_W'(1);
        end
        if (m_ends) begin
          m_in_pkt_r <= 1'b0;
        end
      end

      // Visible words and drops
      m_level_r <= m_level_r - RSP_PTR_W'(m_pop)
                 + ((m_good_end && m_fit_r) ? m_pend_r + RSP_PTR_W'(1) : '0);
      // Scheduler tap
      m_sch_r <= m_sch_end;
      if (m_sch_end) begin
        m_sch_ep_r     <= m_ep_r;
        m_sch_tag_r    <= m_tag_r;
        m_sch_status_r <= m_end_status;
        m_sch_lb_r     <= m_end_lb;
      end

      if (m_drop_clear) begin
        m_drops_r <= '0;
      end else if (m_good_end && !m_fit_r && (m_drops_r != '1)) begin
        m_drops_r <= m_drops_r + DATA_W'(1);
      end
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
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic [RSP_PTR_W-1:0] dut_level;
  logic [RSP_PTR_W-1:0] dut_open;

  assign dut_level = u_dut.commit_ptr_r - u_dut.rd_ptr_r;
  assign dut_open  = u_dut.wr_ptr_r - u_dut.commit_ptr_r;

  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      assert (dut_level == m_level_r);
      assert (u_dut.drop_count_r == m_drops_r);
      assert (m_level_r <= RSP_PTR_W'(RSP_FIFO_DEPTH));

      // One tap pulse per good answer marked for the scheduler, with its
      // endpoint, TAG, STATUS and LB_STATUS
      assert (sch_ans_valid == m_sch_r);
      assert (sch_ans_ep == m_sch_ep_r);
      assert (sch_ans_tag == m_sch_tag_r);
      assert (sch_ans_status == m_sch_status_r);
      assert (sch_ans_lb_status == m_sch_lb_r);

      // Inductive strengthening
      assert (u_dut.in_valid_r == m_valid_r);
      assert (u_dut.in_flit_r == m_flit_r);
      assert (u_dut.in_pkt_r == m_in_pkt_r);
      assert ({1'b0, m_level_r} + {1'b0, dut_open} <= (RSP_PTR_W + 1)'(RSP_FIFO_DEPTH));
      if (m_in_pkt_r) begin
        assert (u_dut.pk_bad_r == m_bad_r);
        assert (u_dut.pk_fit_r == m_fit_r);
        assert (u_dut.pk_len_r == m_len_r);
        assert (u_dut.pk_cnt_r == m_cnt_r);
        assert (dut_open == m_pend_r);
        assert (u_dut.pk_ep_r == m_ep_r);
        assert (u_dut.pk_status_r == m_status_r);
        assert (u_dut.pk_lb_status_r == m_lb_r);
        if (!m_bad_r) begin
          assert (m_len_r >= PKT_LEN_W'(2));
        end
        if (m_cnt_r != '0) begin
          assert (u_dut.pk_tag_r == m_tag_r);
        end
        if (m_fit_r) begin
          assert (32'(m_level_r) + 32'(m_len_r) + 1 <= RSP_FIFO_DEPTH);
          assert (32'(m_pend_r) <= 32'(m_len_r) + 1);
          if (!m_bad_r) begin
            assert (32'(m_pend_r) == 32'(m_cnt_r) + 1);
          end
        end else begin
          assert (m_pend_r == '0);
        end
      end else begin
        assert (dut_open == '0);
      end
    end
  end
`endif

endmodule
