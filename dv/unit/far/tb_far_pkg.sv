// =============================================================================
// tb_far_pkg.sv : capture function and packet helpers for far unit tests
// =============================================================================

package tb_far_pkg;

  import kd_pkg::*;

  localparam int MAXL = 65535;

  typedef bit [MAX_CHAINS-1:0] slice_t;

  // ===========================================================================
  // Fixed capture function of the core model
  // ===========================================================================
  // Position p takes its own value XOR its neighbour towards the far end XOR a
  // per-position constant, so every stimulus bit reaches the response.
  function automatic slice_t cap_const(int p);
    bit [63:0] h;
    h = 64'h9E37_79B9_7F4A_7C15 * 64'(p + 1);
    return h ^ (h >> 29);
  endfunction

  // ===========================================================================
  // Link flits
  // ===========================================================================
  function automatic flit_t mk_flit(bit [31:0] data, bit last, bit abort = 1'b0);
    flit_t f;
    f.data  = data;
    f.last  = last;
    f.abort = abort;
    return f;
  endfunction

  function automatic bit [31:0] mk_hdr(pkt_type_e t, bit s, bit e, bit m, bit cap,
                                       int unsigned len);
    pkt_hdr_t h;
    h         = '0;
    h.ptype   = t;
    h.kind_s  = s;
    h.kind_e  = e;
    h.kind_m  = m;
    h.capture = cap;
    h.length  = PKT_LEN_W'(len);
    return h;
  endfunction

endpackage
