// =============================================================================
// tb_hub_pkg.sv : reference model of the hub data path
// =============================================================================

package tb_hub_pkg;

  import kd_pkg::*;

  // Memory content: one word per 4-byte address, no storage needed
  function automatic logic [31:0] mem_word(input logic [AXI_ADDR_W-1:0] byte_addr);
    logic [37:0] w;
    w = byte_addr[AXI_ADDR_W-1:2];
    return (w[31:0] * 32'h9E37_79B1) ^ {26'h0, w[37:32]} ^ 32'h5A5A_0000;
  endfunction

  // Payload word i of a descriptor
  function automatic logic [31:0] desc_word(input fetch_desc_t d, input int i);
    logic [AXI_ADDR_W-1:0] a;
    a = {d.addr[AXI_ADDR_W-1:2], 2'b00} + AXI_ADDR_W'(4 * i);
    return mem_word(a);
  endfunction

  // First header flit
  function automatic logic [31:0] ref_hdr(input pkt_spec_t s, input logic [PKT_LEN_W-1:0] len);
    logic [3:0] t;
    case (s.ptype_sel)
      2'd0:    t = 4'h1;
      2'd1:    t = 4'h2;
      2'd2:    t = 4'h3;
      default: t = 4'h4;
    endcase
    return {t, s.kind_s, s.kind_e, s.kind_m, s.capture, 1'b0, s.flags, len};
  endfunction

  // Destination mask
  function automatic logic [31:0] ref_mask(input pkt_spec_t s, input logic [31:0] explicit_mask,
                                           input logic [15:0][31:0] groups);
    case (s.dest_mode)
      2'd0:    return 32'h1 << s.dest_id;
      2'd1:    return groups[s.dest_id[3:0]];
      2'd2:    return 32'hFFFF_FFFF;
      default: return explicit_mask;
    endcase
  endfunction

  function automatic logic [3:0] ref_sel(input logic [31:0] mask);
    logic [3:0] s;
    for (int r = 0; r < 4; r++) begin
      s[r] = |mask[8*r +: 8];
    end
    return s;
  endfunction

  // Beat addresses a descriptor reads: first and one past the last
  function automatic logic [AXI_ADDR_W-1:0] desc_first_beat(input fetch_desc_t d);
    return {d.addr[AXI_ADDR_W-1:4], 4'h0};
  endfunction

  function automatic int desc_beats(input fetch_desc_t d);
    if (d.length == 0) return 0;
    return (int'(d.addr[3:2]) + int'(d.length) + 3) / 4;
  endfunction

endpackage
