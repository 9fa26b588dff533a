// =============================================================================
// kd_cov_rsp.sv : response packet cover point
// =============================================================================

module kd_cov_rsp
  import kd_pkg::*;
(
  input  logic   i_clk,
  input  logic   i_rst_n,
  input  logic   i_valid,
  input  logic   i_ready,
  input  flit_t  i_flit
);

  logic       first_r;
  resp_hdr_t  hdr;

  assign hdr = resp_hdr_t'(i_flit.data);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
    end else if (i_valid && i_ready) begin
      first_r <= i_flit.last;
    end
  end

  c_resp_packet: cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && i_ready && first_r && !i_flit.abort && (hdr.ptype == PKT_RESP));

endmodule

bind kd_rsp_sink kd_cov_rsp u_cov_rsp (
  .i_clk   (i_clk),
  .i_rst_n (i_rst_n),
  .i_valid (i_ring_valid),
  .i_ready (o_ring_ready),
  .i_flit  (i_ring_flit)
);
