// =============================================================================
// kd_net_pkg.sv : pattern fetch, network root and response sink codes
// =============================================================================

package kd_net_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Pattern fetch
  // ===========================================================================
  localparam int unsigned WORD_SHIFT      = $clog2(DATA_W / 8);
  localparam int unsigned AXI_BEAT_BYTES  = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEAT_SHIFT  = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_WORDS      = AXI_DATA_W / DATA_W;
  localparam int unsigned WORD_IDX_W      = $clog2(BEAT_WORDS);
  localparam int unsigned BEAT_ADDR_W     = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam int unsigned AXI_PAGE_BYTES  = 4096;
  localparam int unsigned PAGE_BEATS      = AXI_PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_BEAT_W     = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_LEN_W     = $clog2(AXI_MAX_BEATS + 1);
  // Beats of the longest descriptor: ceil((3 + 2^20 - 1) / 4)
  localparam int unsigned DESC_BEATS_W    = PKT_LEN_W - WORD_IDX_W + 1;
  localparam int unsigned PBUF_CNT_W      = PBUF_AW + 1;
  localparam int unsigned OUTSTANDING_W   = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int unsigned DESC_CNT_W      = $clog2(DESC_QUEUE_DEPTH + 1);
  // Descriptors started on AXI but not yet unpacked
  localparam int unsigned PKT_QUEUE_DEPTH = 4;
  localparam int unsigned BEAT_QUEUE_DEPTH = 2;

  localparam logic [2:0] AXI_SIZE_16B     = 3'b100;
  // Normal non-cacheable non-bufferable; unprivileged secure data access
  localparam logic [3:0] FETCH_ARCACHE    = 4'b0010;
  localparam logic [2:0] FETCH_ARPROT     = 3'b000;
  localparam logic [AXI_ID_W-1:0] FETCH_ARID = '0;

  typedef enum logic [1:0] {
    FETCH_RUN   = 2'd0,
    FETCH_DRAIN = 2'd1,
    FETCH_HALT  = 2'd2
  } fetch_state_e;

  // FETCH block register offsets
  localparam logic [REG_OFFSET_W-1:0] FETCH_STATUS      = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] FETCH_ERR_ADDR_LO = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] FETCH_ERR_ADDR_HI = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] FETCH_CTRL        = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] FETCH_LEVEL       = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] FETCH_ACCEPTED    = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] FETCH_COMPLETED   = 8'h18;

  // FETCH_STATUS fields
  localparam int unsigned FST_READ_ERROR_BIT   = 0;
  localparam int unsigned FST_LOCK_ABORT_BIT   = 1;
  localparam int unsigned FST_DRAINING_BIT     = 2;
  localparam int unsigned FST_IDLE_BIT         = 3;
  localparam int unsigned FST_RRESP_LSB        = 4;
  localparam int unsigned FST_FORMAT_ERROR_BIT = 6;

  // FETCH_CTRL fields
  localparam int unsigned FCTRL_CLEAR_ERROR_BIT  = 0;
  localparam int unsigned FCTRL_CLEAR_COUNTS_BIT = 1;

  // FETCH_LEVEL fields
  localparam int unsigned FLVL_QUEUE_LSB       = 0;
  localparam int unsigned FLVL_OUTSTANDING_LSB = 8;
  localparam int unsigned FLVL_BUFFER_LSB      = 16;

  // ===========================================================================
  // Network root
  // ===========================================================================
  localparam int unsigned ROOT_OBUF_DEPTH = LINK_ROUND_TRIP + 1;
  localparam int unsigned GROUP_IDX_W     = $clog2(NUM_GROUPS);

  typedef enum logic [1:0] {
    ROOT_IDLE = 2'd0,
    ROOT_MASK = 2'd1,
    ROOT_DATA = 2'd2
  } root_state_e;

  typedef enum logic [1:0] {
    SRC_FETCH  = 2'd0,
    SRC_INLINE = 2'd1,
    SRC_SCHED  = 2'd2
  } root_src_e;

  // ===========================================================================
  // Response sink
  // ===========================================================================
  // A broadcast READ brings NUM_EPS * (RESP_WORDS + 1) = 384 words
  localparam int unsigned RSP_FIFO_DEPTH  = 512;
  localparam int unsigned RSP_FIFO_AW     = $clog2(RSP_FIFO_DEPTH);
  localparam int unsigned RSP_PTR_W       = RSP_FIFO_AW + 1;
  // TAG and STATUS must be present for the summaries
  localparam int unsigned RSP_MIN_WORDS   = 2;

  // NET block register offsets; GROUP n sits at NET_GROUP0 + 4n
  localparam logic [REG_OFFSET_W-1:0] NET_GROUP0      = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] NET_ANSWERED    = 8'h40;
  localparam logic [REG_OFFSET_W-1:0] NET_FAIL        = 8'h44;
  localparam logic [REG_OFFSET_W-1:0] NET_SUM_CLEAR   = 8'h48;
  localparam logic [REG_OFFSET_W-1:0] NET_RSP_LEVEL   = 8'h4C;
  localparam logic [REG_OFFSET_W-1:0] NET_RSP_DATA    = 8'h50;
  localparam logic [REG_OFFSET_W-1:0] NET_DROP_COUNT  = 8'h54;
  localparam logic [REG_OFFSET_W-1:0] NET_BAD_COUNT   = 8'h58;
  localparam logic [REG_OFFSET_W-1:0] NET_SYNC_TAG    = 8'h5C;
  localparam logic [REG_OFFSET_W-1:0] NET_ANS_MATCH   = 8'h60;
  localparam logic [REG_OFFSET_W-1:0] NET_ANS_FAIL    = 8'h64;

endpackage
