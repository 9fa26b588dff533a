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

  logic        fetched;
  logic [2:0]  dest_source;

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
    // Fetch stops at a DEST_MASK descriptor, so a fetched packet never has it
    cp_dest_source: coverpoint dest_source {
      bins unicast_inline    = {3'b0_00};
      bins group_inline      = {3'b0_01};
      bins broadcast_inline  = {3'b0_10};
      bins mask_inline       = {3'b0_11};
      bins unicast_fetched   = {3'b1_00};
      bins group_fetched     = {3'b1_01};
      bins broadcast_fetched = {3'b1_10};
    }
    x_type_source: cross cp_type, cp_source;
  endgroup

  cg_net_req cg_net_req_inst = new();

  assign fetched     = i_take_fetch;
  assign dest_source = {fetched, i_req.spec.dest_mode};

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
