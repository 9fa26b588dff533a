// =============================================================================
// kd_tap_bridge.sv : REGACC crossing, i_clk side, register-bus master
// =============================================================================

module kd_tap_bridge
  import kd_pkg::*;
  import kd_ctl_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,

  // From kd_tap (TCK domain)
  input  logic                 i_req_tgl,
  input  logic [REGACC_W-1:0]  i_req_word,
  output logic                 o_ack_tgl,
  output reg_rsp_t             o_ack_rsp,

  // Register-bus master
  output logic                 o_m_valid,
  output reg_req_t             o_m_req,
  input  logic                 i_m_grant,
  input  logic                 i_m_rsp_valid,
  input  reg_rsp_t             i_m_rsp
);

  // ===========================================================================
  // Request toggle synchronizer
  // ===========================================================================
  logic req_sync;

  kd_sync #(
    .WIDTH       (1),
    .STAGES      (2),
    .RESET_VALUE (1'b0)
  ) u_req_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_d     (i_req_tgl),
    .o_q     (req_sync)
  );

  // ===========================================================================
  // Access sequencer
  // ===========================================================================
  bridge_state_e state_r;
  logic          req_seen_r;
  logic          ack_tgl_r;
  reg_rsp_t      ack_rsp_r;
  reg_req_t      req_r;
  logic          new_req;

  // Acts only on a toggle edge, so no reset of TCK alone can replay (DR-4)
  assign new_req = (state_r == BRG_IDLE) && (req_sync != req_seen_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= BRG_IDLE;
      req_seen_r <= 1'b0;
      ack_tgl_r  <= 1'b0;
      req_r      <= '0;
    end else begin
      case (state_r)
        BRG_IDLE: begin
          if (new_req) begin
            // The word has been stable since before the toggle was sampled
            req_seen_r    <= req_sync;
            req_r.master  <= MASTER_TAP;
            req_r.write   <= i_req_word[REGACC_WRITE_BIT];
            req_r.addr    <= i_req_word[REGACC_ADDR_LSB +: REG_ADDR_W];
            req_r.wdata   <= i_req_word[REGACC_DATA_LSB +: DATA_W];
            req_r.wstrb   <= '1;
            state_r       <= BRG_REQ;
          end
        end
        BRG_REQ: begin
          if (i_m_grant) begin
            state_r <= BRG_WAIT;
          end
        end
        BRG_WAIT: begin
          if (i_m_rsp_valid) begin
            ack_tgl_r <= !ack_tgl_r;
            state_r   <= BRG_IDLE;
          end
        end
        default: begin
          state_r <= BRG_IDLE;
        end
      endcase
    end
  end

  // The answer has no reset. The TCK side may be loading it when a
  // functional reset flips the acknowledge toggle back, so it changes only
  // with an answer.
  always_ff @(posedge i_clk) begin
    if (i_rst_n && (state_r == BRG_WAIT) && i_m_rsp_valid) begin
      ack_rsp_r.error <= i_m_rsp.error;
      ack_rsp_r.rdata <= (i_m_rsp.error || req_r.write) ? '0 : i_m_rsp.rdata;
    end
  end

  assign o_m_valid = (state_r == BRG_REQ);
  assign o_m_req   = req_r;
  assign o_ack_tgl = ack_tgl_r;
  assign o_ack_rsp = ack_rsp_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_grant_only_when_valid : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_grant |-> o_m_valid);

  a_rsp_only_when_waiting : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_m_rsp_valid |-> (state_r == BRG_WAIT));

  a_valid_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_valid && !i_m_grant |=> o_m_valid && $stable(o_m_req));

  // No replay: an access starts only on a request toggle edge, and the
  // acknowledge toggles once per access
  a_start_on_edge : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == BRG_IDLE) && (req_sync == req_seen_r)) |=> (state_r == BRG_IDLE));
  a_ack_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((state_r == BRG_WAIT) && i_m_rsp_valid) |=> $stable(ack_tgl_r));
`endif

endmodule
