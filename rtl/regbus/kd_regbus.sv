// =============================================================================
// kd_regbus.sv : register bus arbiter, block decoder and lock filter
// =============================================================================

module kd_regbus
  import kd_pkg::*;
  import kd_ctl_pkg::*;
(
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_lock,

  // Masters, indexed by reg_master_e
  input  logic     [NUM_MASTERS-1:0]       i_m_valid,
  input  reg_req_t [NUM_MASTERS-1:0]       i_m_req,
  output logic     [NUM_MASTERS-1:0]       o_m_grant,
  output logic     [NUM_MASTERS-1:0]       o_m_rsp_valid,
  output reg_rsp_t                         o_m_rsp,

  // Blocks, indexed by reg_block_e
  output logic     [NUM_BLOCKS-1:0]        o_blk_valid,
  output reg_req_t                         o_blk_req,
  input  logic     [NUM_BLOCKS-1:0]        i_blk_rsp_valid,
  input  reg_rsp_t [NUM_BLOCKS-1:0]        i_blk_rsp
);

  // ===========================================================================
  // Round-robin arbiter
  // ===========================================================================
  bus_state_e                state_r;
  logic [NUM_MASTERS-1:0]    last_r;
  logic [NUM_MASTERS-1:0]    grant;
  logic                      take;

  // The master after the last granted one has the highest priority
  always_comb begin
    grant = '0;
    for (int unsigned step = 1; step <= NUM_MASTERS; step++) begin
      for (int unsigned m = 0; m < NUM_MASTERS; m++) begin
        if (last_r[(m + NUM_MASTERS - step) % NUM_MASTERS] && i_m_valid[m] &&
            (grant == '0)) begin
          grant[m] = 1'b1;
        end
      end
    end
    if (state_r != BUS_IDLE) begin
      grant = '0;
    end
  end

  assign take      = |grant;
  assign o_m_grant = grant;

  // ===========================================================================
  // Request, decode and issue
  // ===========================================================================
  reg_req_t                  req_r;
  logic [NUM_MASTERS-1:0]    owner_r;
  logic [NUM_BLOCKS-1:0]     blk_sel_r;
  logic [NUM_BLOCKS-1:0]     blk_valid_r;
  logic [NUM_BLOCKS-1:0]     blk_hit;
  logic                      refuse;
  logic [NUM_MASTERS-1:0]    rsp_valid_r;
  reg_rsp_t                  rsp_r;
  reg_req_t                  req_mux;
  reg_rsp_t                  blk_rsp_mux;
  logic                      blk_answer;

  always_comb begin
    req_mux = '0;
    for (int unsigned m = 0; m < NUM_MASTERS; m++) begin
      if (grant[m]) begin
        req_mux        = i_m_req[m];
        req_mux.master = reg_master_e'(m);
      end
    end
  end

  always_comb begin
    blk_hit = '0;
    for (int unsigned b = 0; b < NUM_BLOCKS; b++) begin
      blk_hit[b] = (req_r.addr[REG_ADDR_W-1 -: BLOCK_W] == BLOCK_W'(b));
    end
  end

  assign refuse = (blk_hit == '0) ||
                  (req_r.addr[ALIGN_W-1:0] != '0) ||
                  (i_lock && !lock_allows(req_r.addr));

  // Only the selected block's answer is taken
  always_comb begin
    blk_rsp_mux = '0;
    for (int unsigned b = 0; b < NUM_BLOCKS; b++) begin
      if (blk_sel_r[b]) begin
        blk_rsp_mux = blk_rsp_mux | i_blk_rsp[b];
      end
    end
  end

  assign blk_answer = |(i_blk_rsp_valid & blk_sel_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= BUS_IDLE;
      last_r      <= NUM_MASTERS'(1) << (NUM_MASTERS - 1);
      req_r       <= '0;
      owner_r     <= '0;
      blk_sel_r   <= '0;
      blk_valid_r <= '0;
      rsp_valid_r <= '0;
      rsp_r       <= '0;
    end else begin
      blk_valid_r <= '0;
      rsp_valid_r <= '0;
      case (state_r)
        BUS_IDLE: begin
          if (take) begin
            req_r   <= req_mux;
            owner_r <= grant;
            last_r  <= grant;
            state_r <= BUS_DECODE;
          end
        end
        BUS_DECODE: begin
          if (refuse) begin
            rsp_r       <= '{rdata: '0, error: 1'b1};
            rsp_valid_r <= owner_r;
            state_r     <= BUS_RESP;
          end else begin
            blk_sel_r   <= blk_hit;
            blk_valid_r <= blk_hit;
            state_r     <= BUS_WAIT;
          end
        end
        BUS_WAIT: begin
          if (blk_answer) begin
            rsp_r       <= blk_rsp_mux;
            rsp_valid_r <= owner_r;
            blk_sel_r   <= '0;
            state_r     <= BUS_RESP;
          end
        end
        BUS_RESP: begin
          state_r <= BUS_IDLE;
        end
        default: begin
          state_r <= BUS_IDLE;
        end
      endcase
    end
  end

  assign o_blk_valid   = blk_valid_r;
  assign o_blk_req     = req_r;
  assign o_m_rsp_valid = rsp_valid_r;
  assign o_m_rsp       = rsp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // One transaction outstanding
  a_grant_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |-> (state_r == BUS_IDLE) && $onehot(grant));

  a_grant_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (grant & ~i_m_valid) == '0);

  // Every request answered once: one answer pulse per transaction
  a_rsp_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(rsp_valid_r) && ((rsp_valid_r != '0) == (state_r == BUS_RESP)));

  a_rsp_to_owner : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rsp_valid_r & ~owner_r) == '0);

  a_blk_pulse_onehot : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(blk_valid_r));

  // Blocks answer only the outstanding request, once, after the pulse
  a_blk_answer_expected : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_blk_rsp_valid != '0) |-> (state_r == BUS_WAIT) && (blk_valid_r == '0) &&
                                ((i_blk_rsp_valid & ~blk_sel_r) == '0));

  // No block selected while idle
  a_no_answer_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == BUS_IDLE) |-> (blk_sel_r == '0));

  // A waiting master sees at most two other grants before its own, which
  // gives the answer bound of the register bus timing
  logic [NUM_MASTERS-1:0][1:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int m = 0; m < NUM_MASTERS; m++) begin
        if (!i_m_valid[m] || grant[m]) begin
          passed_r[m] <= '0;
        end else if (take && (passed_r[m] != 2'd3)) begin
          passed_r[m] <= passed_r[m] + 2'd1;
        end
      end
    end
  end

  for (genvar m = 0; m < NUM_MASTERS; m++) begin : g_fair_assert
    a_round_robin_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      passed_r[m] <= 2'd2);
  end

  // While locked only GLOBAL is reached, and only through the three allowed
  // addresses
  a_locked_global_only : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == BUS_DECODE) && i_lock && !refuse) |->
      lock_allows(req_r.addr) && (blk_hit == (NUM_BLOCKS'(1) << int'(BLOCK_GLOBAL))));

  a_decode_follows_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take |=> (state_r == BUS_DECODE));
  a_resp_then_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == BUS_RESP) |=> (state_r == BUS_IDLE));
`endif

endmodule
