// =============================================================================
// kd_ep_pkg.sv : router and scan endpoint widths and fields
// =============================================================================

package kd_ep_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Buffers
  // ===========================================================================
  localparam int unsigned ROUTER_ID_W      = 2;
  localparam int unsigned ROUTER_IN_DEPTH  = LINK_ROUND_TRIP + 2;
  localparam int unsigned ROUTER_OUT_DEPTH = LINK_ROUND_TRIP + 1;
  localparam int unsigned RING_IN_DEPTH    = LINK_ROUND_TRIP + 2;
  localparam int unsigned FLIT_BITS        = $bits(flit_t);

  // Words held per kind in the endpoint bit buffer; a 64-bit slice at a
  // non-zero bit offset spans three of them.
  localparam int unsigned BITBUF_WORDS   = 4;
  localparam int unsigned BITBUF_CNT_W   = 3;
  localparam int unsigned BIT_PTR_W      = 5;
  localparam int unsigned WINDOW_W       = 3 * DATA_W;

  // ===========================================================================
  // CONFIG register fields
  // ===========================================================================
  localparam int unsigned CAPMODE_MODE_BIT = 0;
  localparam int unsigned CAPMODE_GAP_LSB  = 8;
  localparam int unsigned GAP_W            = 8;
  localparam int unsigned DEAD_W           = 8;
  localparam int unsigned EP_CTRL_W        = 2;
  localparam int unsigned NUM_EP_REGS      = 5;

  // Legal data bits of each register; any other bit set makes the write illegal
  localparam logic [DATA_W-1:0] CAPMODE_LEGAL = 32'h0000_FF01;
  localparam logic [DATA_W-1:0] DEAD_LEGAL    = 32'h0000_00FF;
  localparam logic [DATA_W-1:0] CTRL_LEGAL    = 32'h0000_0003;
  localparam logic [DATA_W-1:0] LENGTH_LEGAL  = 32'h0000_FFFF;

  // ===========================================================================
  // Logs and response
  // ===========================================================================
  localparam int unsigned CHAIN_IDX_W    = 6;
  localparam int unsigned POPCNT_W       = 7;
  localparam int unsigned MERGE_W        = RESP_ST_MERGE_W;
  localparam int unsigned LOC_VALID_BIT  = 31;
  localparam int unsigned LOC_CHAIN_LSB  = 16;
  localparam int unsigned LOC_SLICE_LSB  = 0;
  localparam int unsigned RESP_IDX_W     = 4;
  localparam int unsigned KIND_CNT_W     = 2;

  typedef logic [RESP_WORDS-1:0][DATA_W-1:0] resp_words_t;

  // Number of present kinds in a SHIFT header
  function automatic logic [KIND_CNT_W-1:0] kind_count(input logic s, input logic e,
                                                        input logic m);
    return KIND_CNT_W'(s) + KIND_CNT_W'(e) + KIND_CNT_W'(m);
  endfunction

endpackage
