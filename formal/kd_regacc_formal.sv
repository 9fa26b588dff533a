// =============================================================================
// kd_regacc_formal.sv : REGACC crossing harness, TAP and bridge, two clocks
// =============================================================================

module kd_regacc_formal
  import kd_pkg::*;
  import kd_ctl_pkg::*;
(
  input  logic          i_tck,
  input  logic          i_clk,
  input  logic          i_trst_n,
  input  logic          i_rst_n,
  input  logic          i_tms,
  input  logic          i_tdi,
  input  logic          i_lock,
  input  logic          i_m_grant,
  input  logic          i_m_rsp_valid,
  input  reg_rsp_t      i_m_rsp
);

  localparam int unsigned CNT_W = 3;

  logic                 tdo;
  logic                 tdo_en;
  logic                 bsr_capture;
  logic                 bsr_shift;
  logic                 bsr_update;
  logic                 bsr_mode;
  logic                 bsr_highz;
  logic                 bsr_tdi;
  logic                 req_tgl;
  logic [REGACC_W-1:0]  req_word;
  logic                 ack_tgl;
  reg_rsp_t             ack_rsp;
  logic                 m_valid;
  reg_req_t             m_req;

  kd_tap u_tap (
    .i_tck         (i_tck),
    .i_trst_n      (i_trst_n),
    .i_por_n       (i_rst_n),
    .i_rst_n       (i_rst_n),
    .i_instance    (INSTANCE_W'(0)),
    .i_tms         (i_tms),
    .i_tdi         (i_tdi),
    .o_tdo         (tdo),
    .o_tdo_en      (tdo_en),
    .o_bsr_capture (bsr_capture),
    .o_bsr_shift   (bsr_shift),
    .o_bsr_update  (bsr_update),
    .o_bsr_mode    (bsr_mode),
    .o_bsr_highz   (bsr_highz),
    .o_bsr_tdi     (bsr_tdi),
    .i_bsr_tdo     (1'b0),
    .i_lock        (i_lock),
    .i_bist_status ('0),
    .o_req_tgl     (req_tgl),
    .o_req_word    (req_word),
    .i_ack_tgl     (ack_tgl),
    .i_ack_rsp     (ack_rsp)
  );

  kd_tap_bridge u_bridge (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_req_tgl     (req_tgl),
    .i_req_word    (req_word),
    .o_ack_tgl     (ack_tgl),
    .o_ack_rsp     (ack_rsp),
    .o_m_valid     (m_valid),
    .o_m_req       (m_req),
    .i_m_grant     (i_m_grant),
    .i_m_rsp_valid (i_m_rsp_valid),
    .i_m_rsp       (i_m_rsp)
  );

  // ===========================================================================
  // Event counters
  // ===========================================================================
  // Starts are request toggle edges, issues are grants to the bridge and
  // answers are acknowledge toggle edges, all seen at the ports, so the
  // proof does not depend on the capture word. A toggle edge counts from
  // the edge that makes it, through the comparison with its delayed copy.
  logic [1:0]       clk_edges_r = '0;
  logic             clk_seen;
  logic             req_tgl_d_r = 1'b0;
  logic             ack_tgl_d_r = 1'b0;
  logic             waiting_r   = 1'b0;
  logic [CNT_W-1:0] starts_r    = '0;
  logic [CNT_W-1:0] issues_r    = '0;
  logic [CNT_W-1:0] answers_r   = '0;
  logic [CNT_W-1:0] starts;
  logic [CNT_W-1:0] answers;

  assign clk_seen = (clk_edges_r == 2'd2);
  assign starts   = starts_r + CNT_W'(req_tgl != req_tgl_d_r);
  assign answers  = answers_r + CNT_W'(ack_tgl != ack_tgl_d_r);

  always_ff @(posedge i_tck or negedge i_rst_n) begin
    if (!i_rst_n) begin
      req_tgl_d_r <= 1'b0;
      starts_r    <= '0;
    end else begin
      req_tgl_d_r <= req_tgl;
      starts_r    <= starts;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!clk_seen) begin
      clk_edges_r <= clk_edges_r + 2'd1;
    end
    if (!i_rst_n) begin
      ack_tgl_d_r <= 1'b0;
      answers_r   <= '0;
      issues_r    <= '0;
      waiting_r   <= 1'b0;
    end else begin
      ack_tgl_d_r <= ack_tgl;
      answers_r   <= answers;
      if (m_valid && i_m_grant) begin
        issues_r  <= issues_r + CNT_W'(1);
        waiting_r <= 1'b1;
      end
      if (i_m_rsp_valid) begin
        waiting_r <= 1'b0;
      end
    end
  end

  // Lock history, clocked by the lock itself
  logic lock_fell_r = 1'b0;
  logic relocked_r  = 1'b0;

  always_ff @(negedge i_lock) begin
    lock_fell_r <= 1'b1;
  end

  always_ff @(posedge i_lock) begin
    relocked_r <= lock_fell_r;
  end

`ifdef FORMAL
  // ===========================================================================
  // Environment
  // ===========================================================================
  // Both sides leave reset together after two i_clk edges; TRST, TMS and
  // the two clocks stay free, so Test-Logic-Reset can fall anywhere. The
  // lock resets high, may clear once and never clears after it sets again,
  // as the lock sources allow. kd_tap relies on this: a lock that set
  // during Capture-DR and cleared before Update-DR would start a second
  // access with one in flight.
  always @* begin
    if (!clk_seen) begin
      assume (!i_rst_n);
      assume (i_lock);
    end else begin
      assume (i_rst_n);
    end
    if (relocked_r) begin
      assume (i_lock);
    end
    if (!m_valid) begin
      assume (!i_m_grant);
    end
    if (!waiting_r) begin
      assume (!i_m_rsp_valid);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @* begin
    if (clk_seen && i_rst_n) begin
      // No replay, no loss, one access at a time
      assert (CNT_W'(starts - issues_r) <= CNT_W'(1));
      assert (CNT_W'(issues_r - answers) <= CNT_W'(1));
      assert (CNT_W'(starts - answers) <= CNT_W'(1));
      if (m_valid) begin
        assert (starts == issues_r + CNT_W'(1));
        assert (m_req.master == MASTER_TAP);
        assert (m_req.write == req_word[REGACC_WRITE_BIT]);
        assert (m_req.addr == req_word[REGACC_ADDR_LSB +: REG_ADDR_W]);
        assert (m_req.wdata == req_word[REGACC_DATA_LSB +: DATA_W]);
      end
    end
  end
`endif

endmodule
