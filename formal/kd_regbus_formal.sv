// =============================================================================
// kd_regbus_formal.sv : arbiter exclusion and answer bound harness
// =============================================================================

module kd_regbus_formal
  import kd_pkg::*;
  import kd_ctl_pkg::*;
#(
  parameter int unsigned BLK_LAT_MAX = 2
) (
  input  logic                         i_clk,
  input  logic                         i_rst_n,
  input  logic                         i_lock,
  input  logic     [NUM_MASTERS-1:0]   i_m_valid,
  input  reg_req_t [NUM_MASTERS-1:0]   i_m_req,
  input  logic     [NUM_BLOCKS-1:0]    i_blk_rsp_valid,
  input  reg_rsp_t [NUM_BLOCKS-1:0]    i_blk_rsp
);

  localparam int unsigned GRANT_BOUND  = 8 + 2 * BLK_LAT_MAX;
  localparam int unsigned ANSWER_BOUND = 11 + 3 * BLK_LAT_MAX;
  localparam int unsigned AGE_W        = 6;

  logic [NUM_MASTERS-1:0] o_m_grant;
  logic [NUM_MASTERS-1:0] o_m_rsp_valid;
  reg_rsp_t               o_m_rsp;
  logic [NUM_BLOCKS-1:0]  o_blk_valid;
  reg_req_t               o_blk_req;

  kd_regbus u_dut (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_lock          (i_lock),
    .i_m_valid       (i_m_valid),
    .i_m_req         (i_m_req),
    .o_m_grant       (o_m_grant),
    .o_m_rsp_valid   (o_m_rsp_valid),
    .o_m_rsp         (o_m_rsp),
    .o_blk_valid     (o_blk_valid),
    .o_blk_req       (o_blk_req),
    .i_blk_rsp_valid (i_blk_rsp_valid),
    .i_blk_rsp       (i_blk_rsp)
  );

  // ===========================================================================
  // Masters and blocks seen by the harness
  // ===========================================================================
  logic [NUM_MASTERS-1:0]            waiting_r;
  logic [NUM_MASTERS-1:0]            owed_r;
  logic [NUM_MASTERS-1:0][AGE_W-1:0] age_r;
  logic [NUM_MASTERS-1:0]            valid_r;
  reg_req_t [NUM_MASTERS-1:0]        req_r;
  logic [NUM_BLOCKS-1:0]             blk_owed_r;
  logic [AGE_W-1:0]                  blk_age_r;
  logic [1:0]                        open_r;

  // A master's age runs from the cycle it raises valid until its answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r  <= '0;
      owed_r     <= '0;
      age_r      <= '0;
      valid_r    <= '0;
      req_r      <= '0;
      blk_owed_r <= '0;
      blk_age_r  <= '0;
      open_r     <= '0;
    end else begin
      valid_r <= i_m_valid & ~o_m_grant;
      req_r   <= i_m_req;
      for (int m = 0; m < NUM_MASTERS; m++) begin
        if (o_m_rsp_valid[m]) begin
          owed_r[m] <= 1'b0;
          age_r[m]  <= '0;
        end else if (o_m_grant[m]) begin
          owed_r[m] <= 1'b1;
          age_r[m]  <= age_r[m] + AGE_W'(1);
        end else if (i_m_valid[m] || owed_r[m]) begin
          age_r[m]  <= age_r[m] + AGE_W'(1);
        end
      end
      open_r <= open_r + 2'(|o_m_grant) - 2'(|o_m_rsp_valid);
      if (o_blk_valid != '0) begin
        blk_owed_r <= o_blk_valid;
        blk_age_r  <= '0;
      end else if (i_blk_rsp_valid != '0) begin
        blk_owed_r <= '0;
      end else if (blk_owed_r != '0) begin
        blk_age_r <= blk_age_r + AGE_W'(1);
      end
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
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // Masters hold valid and the request until granted, and each waits for
  // its answer before the next request
  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      for (int m = 0; m < NUM_MASTERS; m++) begin
        if (valid_r[m]) begin
          assume (i_m_valid[m]);
          assume (i_m_req[m] == req_r[m]);
        end
        if (owed_r[m]) begin
          assume (!i_m_valid[m]);
        end
      end
    end
  end

  // A block answers its pulse once, 1 to BLK_LAT_MAX cycles later
  always_comb begin
    if (blk_owed_r == '0) begin
      assume (i_blk_rsp_valid == '0);
    end else begin
      assume ((i_blk_rsp_valid & ~blk_owed_r) == '0);
      if (blk_age_r == AGE_W'(BLK_LAT_MAX - 1)) begin
        assume (i_blk_rsp_valid != '0);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      assert (((o_m_grant & (o_m_grant - 1'b1)) == '0));
      assert ((o_m_grant & ~i_m_valid) == '0);
      assert (((o_m_rsp_valid & (o_m_rsp_valid - 1'b1)) == '0));
      assert ((o_m_rsp_valid & ~owed_r) == '0);
      assert (((o_blk_valid & (o_blk_valid - 1'b1)) == '0));
      assert (open_r <= 2'd1);
      if (open_r != '0) begin
        assert (o_m_grant == '0);
      end
      for (int m = 0; m < NUM_MASTERS; m++) begin
        if (i_m_valid[m] && !owed_r[m]) begin
          assert (age_r[m] <= AGE_W'(GRANT_BOUND));
        end
        if (owed_r[m]) begin
          assert (age_r[m] <= AGE_W'(ANSWER_BOUND));
        end
      end
    end
  end
`endif

endmodule
