// =============================================================================
// kd_apb_slave.sv : APB4 slave, register-bus master MASTER_APB
// =============================================================================

module kd_apb_slave
  import kd_pkg::*;
  import kd_ctl_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,

  // APB4
  input  logic                    i_psel,
  input  logic                    i_penable,
  input  logic                    i_pwrite,
  input  logic [REG_ADDR_W-1:0]   i_paddr,
  input  logic [DATA_W-1:0]       i_pwdata,
  input  logic [STRB_W-1:0]       i_pstrb,
  input  logic [2:0]              i_pprot,
  output logic                    o_pready,
  output logic [DATA_W-1:0]       o_prdata,
  output logic                    o_pslverr,

  // Register-bus master
  output logic                    o_m_valid,
  output reg_req_t                o_m_req,
  input  logic                    i_m_grant,
  input  logic                    i_m_rsp_valid,
  input  reg_rsp_t                i_m_rsp
);

  // PPROT[2] marks an instruction fetch, which registers never serve
  localparam int unsigned PPROT_INSN_BIT = 2;

  apb_state_e             state_r;
  reg_req_t               req_r;
  logic                   pready_r;
  logic [DATA_W-1:0]      prdata_r;
  logic                   pslverr_r;
  logic                   local_error;

  assign local_error = (i_paddr[ALIGN_W-1:0] != '0) || i_pprot[PPROT_INSN_BIT];

  // Idle takes PSEL in either phase, so a setup lost in reset still completes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= APB_IDLE;
      req_r     <= '0;
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r <= 1'b0;
      case (state_r)
        APB_IDLE: begin
          prdata_r  <= '0;
          pslverr_r <= 1'b0;
          if (i_psel) begin
            if (local_error) begin
              pready_r  <= 1'b1;
              pslverr_r <= 1'b1;
              state_r   <= APB_RESP;
            end else begin
              req_r.master <= MASTER_APB;
              req_r.write  <= i_pwrite;
              req_r.addr   <= i_paddr;
              req_r.wdata  <= i_pwrite ? i_pwdata : '0;
              req_r.wstrb  <= i_pwrite ? i_pstrb : '0;
              state_r      <= APB_REQ;
            end
          end
        end
        APB_REQ: begin
          if (i_m_grant) begin
            state_r <= APB_WAIT;
          end
        end
        APB_WAIT: begin
          if (i_m_rsp_valid) begin
            pready_r  <= 1'b1;
            pslverr_r <= i_m_rsp.error;
            prdata_r  <= (i_m_rsp.error || req_r.write) ? '0 : i_m_rsp.rdata;
            state_r   <= APB_RESP;
          end
        end
        APB_RESP: begin
          // PREADY is high in this cycle, so the transfer ends at this edge
          prdata_r  <= '0;
          pslverr_r <= 1'b0;
          state_r   <= APB_IDLE;
        end
        default: begin
          state_r <= APB_IDLE;
        end
      endcase
    end
  end

  // Gated, because the reset flops act only at the next edge
  assign o_pready  = pready_r && i_rst_n;
  assign o_prdata  = i_rst_n ? prdata_r : '0;
  assign o_pslverr = pslverr_r && i_rst_n;
  assign o_m_valid = (state_r == APB_REQ);
  assign o_m_req   = req_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ready_in_access : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pready |-> i_psel && i_penable);

  a_ready_pulse : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_pready |=> !o_pready);

  a_stable_request : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != APB_IDLE) && !o_pready |-> i_psel && $stable(i_paddr) && $stable(i_pwrite));

  a_valid_held : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_m_valid && !i_m_grant |=> o_m_valid && $stable(o_m_req));
`endif

endmodule
