// =============================================================================
// kd_fuse_pkg.sv : fuse map, repair block format and fuse registers
// =============================================================================

package kd_fuse_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Fuse map
  // ===========================================================================
  localparam int unsigned LC_BASE      = 0;
  localparam int unsigned REPAIR_BASE  = LIFECYCLE_COPIES;
  localparam logic [DATA_W-1:0] LC_BLANK  = 32'h0000_0000;
  localparam logic [DATA_W-1:0] LC_LOCKED = 32'hFFFF_FFFF;

  // Block header: marker, record count, payload length in bits. A void block
  // is a block abandoned by a failed program command, its marker raised to
  // all ones.
  localparam logic [7:0] BLOCK_MARKER   = 8'hB5;
  localparam logic [7:0] VOID_MARKER    = 8'hFF;
  localparam int unsigned PAYLOAD_BITS_W = 16;
  typedef struct packed {
    logic [7:0]                 marker;
    logic [7:0]                 records;
    logic [PAYLOAD_BITS_W-1:0]  bits;
  } block_hdr_t;

  // Record fields, least significant bit first in the payload stream
  localparam int unsigned MEM_ID_W      = 7;
  localparam int unsigned ENTRY_COUNT_W = 3;
  localparam int unsigned ENTRY_INDEX_W = 2;
  localparam int unsigned ROW_TARGET_W  = MEM_ADDR_W;
  localparam int unsigned COL_TARGET_W  = MEM_BIT_W;
  localparam int unsigned SPARES_PER_MEM = MAX_SPARE_ROWS + MAX_SPARE_COLS;
  localparam int unsigned RECORD_HDR_BITS = MEM_ID_W + ENTRY_COUNT_W;
  localparam int unsigned ENTRY_HDR_BITS  = 1 + ENTRY_INDEX_W + 1;

  // ===========================================================================
  // CRC-32 (IEEE 802.3, reflected), fed one bit at a time, word LSB first
  // ===========================================================================
  localparam logic [DATA_W-1:0] CRC_POLY = 32'hEDB8_8320;
  localparam logic [DATA_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  function automatic logic [DATA_W-1:0] crc_bit(input logic [DATA_W-1:0] crc,
                                                input logic              bit_in);
    logic feedback;
    feedback = crc[0] ^ bit_in;
    return (crc >> 1) ^ (feedback ? CRC_POLY : '0);
  endfunction

  // ===========================================================================
  // Registers (byte offsets within BLOCK_FUSE)
  // ===========================================================================
  localparam logic [REG_OFFSET_W-1:0] FUSE_CTRL        = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] FUSE_STATUS      = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] FUSE_BOOT_CYCLES = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] FUSE_BLOCKS      = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] FUSE_NEXT_FREE   = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] FUSE_T_READ      = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] FUSE_T_PULSE     = 8'h18;
  localparam logic [REG_OFFSET_W-1:0] FUSE_T_RECOVER   = 8'h1C;
  localparam logic [REG_OFFSET_W-1:0] FUSE_ARRAY_ADDR  = 8'h20;
  localparam logic [REG_OFFSET_W-1:0] FUSE_ARRAY_DATA  = 8'h24;
  localparam logic [REG_OFFSET_W-1:0] FUSE_LIFECYCLE   = 8'h28;
  localparam logic [REG_OFFSET_W-1:0] FUSE_PROG_BITS   = 8'h2C;

  // FUSE_CTRL command bits (write 1)
  localparam int unsigned CTRL_PROGRAM_BIT    = 0;
  localparam int unsigned CTRL_LC_LOCK_BIT    = 1;
  localparam int unsigned CTRL_CLEAR_BIT      = 2;

  // FUSE_STATUS bits
  localparam int unsigned ST_BOOT_DONE_BIT    = 0;
  localparam int unsigned ST_BOOT_BUSY_BIT    = 1;
  localparam int unsigned ST_CRC_ERROR_BIT    = 2;
  localparam int unsigned ST_REGION_ERROR_BIT = 3;
  localparam int unsigned ST_PROG_BUSY_BIT    = 4;
  localparam int unsigned ST_PROG_DONE_BIT    = 5;
  localparam int unsigned ST_PROG_ERROR_BIT   = 6;
  localparam int unsigned ST_PROG_CODE_LSB    = 8;

  typedef enum logic [3:0] {
    PROG_OK          = 4'h0,
    PROG_ERR_LOCKED  = 4'h1,
    PROG_ERR_CRC     = 4'h2,
    PROG_ERR_FULL    = 4'h3,
    PROG_ERR_VERIFY  = 4'h4,
    PROG_ERR_BUSY    = 4'h5,
    PROG_NOTHING     = 4'h6,
    PROG_ERR_CHANGED = 4'h7,
    PROG_ERR_BLOCKED = 4'h8
  } prog_code_e;

  // Timing defaults in i_clk cycles
  localparam logic [7:0]  T_READ_DEFAULT    = 8'd4;
  localparam logic [15:0] T_PULSE_DEFAULT   = 16'd64;
  localparam logic [15:0] T_RECOVER_DEFAULT = 16'd8;

  // A collar that does not answer a read-back within this many cycles is absent
  localparam int unsigned RB_TIMEOUT = MOP_RB_DELAY_MAX + RB_BYTES + 8;

endpackage
