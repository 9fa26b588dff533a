// =============================================================================
// kd_cov_net.sv : packet type, source and destination mode cover points
// =============================================================================

module kd_cov_net
  import kd_pkg::*;
(
  input  logic      i_clk,
  input  logic      i_rst_n,
  input  logic      i_take_fetch,
  input  logic      i_take_inline,
  input  pkt_req_t  i_req
);

  logic  fetched;

  covergroup cg_net_req;
    cp_source: coverpoint fetched {
      bins inline_send = {1'b0};
      bins fetched     = {1'b1};
    }
    cp_dest: coverpoint i_req.spec.dest_mode {
      bins unicast   = {DEST_UNICAST};
      bins group     = {DEST_GROUP};
      bins broadcast = {DEST_BROADCAST};
      bins mask      = {DEST_MASK};
    }
    cp_type: coverpoint i_req.spec.ptype_sel {
      bins config_pkt  = {PSEL_CONFIG};
      bins shift_pkt   = {PSEL_SHIFT};
      bins capture_pkt = {PSEL_CAPTURE};
      bins read_pkt    = {PSEL_READ};
    }
    x_dest_source: cross cp_dest, cp_source;
    x_type_source: cross cp_type, cp_source;
  endgroup

  cg_net_req cg_net_req_inst = new();

  assign fetched = i_take_fetch;

  always @(posedge i_clk) begin
    if (i_rst_n && (i_take_fetch || i_take_inline)) begin
      cg_net_req_inst.sample();
    end
  end

endmodule

bind kd_net_root kd_cov_net u_cov_net (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_take_fetch  (take_fetch_req),
  .i_take_inline (take_inl_req),
  .i_req         (req)
);
