// =============================================================================
// kd_pkg.sv : shared widths, types and codes of Kinabalu-DFT
// =============================================================================

package kd_pkg;

  // ===========================================================================
  // General
  // ===========================================================================
  localparam int unsigned DATA_W        = 32;
  localparam int unsigned STRB_W        = DATA_W / 8;
  localparam int unsigned INSTANCE_W    = 2;

  // ===========================================================================
  // Identification
  // ===========================================================================
  // IDCODE is {version, part number with the instance strap in its low bits,
  // manufacturer, 1}. The manufacturer field is a parameter of kd_top; the
  // value below is the default and must be replaced by the integrator's code.
  localparam logic [3:0]  IDCODE_VERSION     = 4'h1;
  localparam logic [13:0] IDCODE_PART_HIGH   = 14'h12D4;
  localparam logic [10:0] IDCODE_MFR_DEFAULT = 11'h0A5;

  // ===========================================================================
  // TAP
  // ===========================================================================
  localparam int unsigned IR_W = 5;

  typedef enum logic [IR_W-1:0] {
    IR_EXTEST      = 5'h00,
    IR_SAMPLE      = 5'h01,
    IR_IDCODE      = 5'h02,
    IR_CLAMP       = 5'h03,
    IR_HIGHZ       = 5'h04,
    IR_REGACC      = 5'h08,
    IR_BIST_STATUS = 5'h09,
    IR_BYPASS      = 5'h1F
  } ir_code_e;

  localparam logic [IR_W-1:0] IR_CAPTURE_VALUE = 5'b00001;

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'hF,
    TAP_RUN_TEST_IDLE    = 4'hC,
    TAP_SELECT_DR_SCAN   = 4'h7,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SHIFT_DR         = 4'h2,
    TAP_EXIT1_DR         = 4'h1,
    TAP_PAUSE_DR         = 4'h3,
    TAP_EXIT2_DR         = 4'h0,
    TAP_UPDATE_DR        = 4'h5,
    TAP_SELECT_IR_SCAN   = 4'h4,
    TAP_CAPTURE_IR       = 4'hE,
    TAP_SHIFT_IR         = 4'hA,
    TAP_EXIT1_IR         = 4'h9,
    TAP_PAUSE_IR         = 4'hB,
    TAP_EXIT2_IR         = 4'h8,
    TAP_UPDATE_IR        = 4'hD
  } tap_state_e;

  // REGACC data register, shifted least significant bit first.
  // Update-DR view: {wdata, addr, write}. Capture-DR view: {rdata, 0, overrun, error, done}.
  localparam int unsigned REGACC_W          = 49;
  localparam int unsigned REGACC_WRITE_BIT  = 0;
  localparam int unsigned REGACC_ADDR_LSB   = 1;
  localparam int unsigned REGACC_DATA_LSB   = 17;
  localparam int unsigned REGACC_DONE_BIT   = 0;
  localparam int unsigned REGACC_ERROR_BIT  = 1;
  localparam int unsigned REGACC_OVERRUN_BIT = 2;

  // BIST_STATUS data register and the BIST_PASS register share one layout.
  localparam int unsigned BIST_STATUS_W = 16;
  typedef struct packed {
    logic [3:0] reserved;
    logic       fuse_boot_ok;
    logic       fuse_boot_done;
    logic       ict_pass;
    logic       ict_done;
    logic [3:0] mbist_pass;
    logic [3:0] mbist_done;
  } bist_status_t;

  // ===========================================================================
  // Register bus
  // ===========================================================================
  localparam int unsigned REG_ADDR_W   = 16;
  localparam int unsigned REG_OFFSET_W = 8;
  localparam int unsigned MASTER_W     = 2;
  localparam int unsigned NUM_MASTERS  = 3;

  typedef enum logic [MASTER_W-1:0] {
    MASTER_APB  = 2'd0,
    MASTER_TAP  = 2'd1,
    MASTER_PROC = 2'd2
  } reg_master_e;

  typedef struct packed {
    reg_master_e             master;
    logic                    write;
    logic [REG_ADDR_W-1:0]   addr;
    logic [DATA_W-1:0]       wdata;
    logic [STRB_W-1:0]       wstrb;
  } reg_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] rdata;
    logic              error;
  } reg_rsp_t;

  // Block bases, decoded on address bits 15:8
  typedef enum logic [7:0] {
    BLOCK_GLOBAL = 8'h00,
    BLOCK_PROC   = 8'h01,
    BLOCK_FETCH  = 8'h02,
    BLOCK_NET    = 8'h03,
    BLOCK_MBIST0 = 8'h04,
    BLOCK_MBIST1 = 8'h05,
    BLOCK_MBIST2 = 8'h06,
    BLOCK_MBIST3 = 8'h07,
    BLOCK_FUSE   = 8'h08,
    BLOCK_ICT    = 8'h09,
    BLOCK_SCHED  = 8'h0A
  } reg_block_e;

  // Global registers (byte offsets within BLOCK_GLOBAL)
  localparam logic [REG_OFFSET_W-1:0] GLB_ID         = 8'h00;
  localparam logic [REG_OFFSET_W-1:0] GLB_INSTANCE   = 8'h04;
  localparam logic [REG_OFFSET_W-1:0] GLB_LOCK       = 8'h08;
  localparam logic [REG_OFFSET_W-1:0] GLB_BIST_PASS  = 8'h0C;
  localparam logic [REG_OFFSET_W-1:0] GLB_IRQ_STATUS = 8'h10;
  localparam logic [REG_OFFSET_W-1:0] GLB_IRQ_ENABLE = 8'h14;
  localparam logic [REG_OFFSET_W-1:0] GLB_IRQ_RAW    = 8'h18;

  // GLB_LOCK fields
  localparam int unsigned LOCK_EFFECTIVE_BIT = 0;
  localparam int unsigned LOCK_SOFTWARE_BIT  = 1;
  localparam int unsigned LOCK_FUSE_BIT      = 2;

  // Interrupt causes
  localparam int unsigned IRQ_W = 17;
  typedef enum int unsigned {
    IRQ_PROC_HALT     = 0,
    IRQ_PROC_ERROR    = 1,
    IRQ_FETCH_ERROR   = 2,
    IRQ_RSP_OVERFLOW  = 3,
    IRQ_MBIST_DONE0   = 4,
    IRQ_MBIST_FAIL0   = 8,
    IRQ_FUSE_CRC      = 12,
    IRQ_FUSE_PROGRAM  = 13,
    IRQ_ICT_DONE      = 14,
    IRQ_SCHED_DONE    = 15,
    IRQ_SCHED_ERROR   = 16
  } irq_cause_e;

  // ===========================================================================
  // Test processor
  // ===========================================================================
  localparam int unsigned PROG_DEPTH      = 8192;
  localparam int unsigned PROG_AW         = 13;
  localparam int unsigned NUM_GPR         = 8;
  localparam int unsigned GPR_IDX_W       = 3;
  localparam int unsigned NUM_FLAGS       = 16;
  localparam int unsigned FLAG_IDX_W      = 4;
  localparam int unsigned LOOP_DEPTH      = 4;
  localparam int unsigned CALL_DEPTH      = 8;
  localparam int unsigned NUM_SYNC        = 4;
  localparam int unsigned NUM_CHAIN_PORTS = 4;
  localparam int unsigned CAPBUF_DEPTH    = 256;
  localparam int unsigned CAPBUF_AW       = 8;
  localparam int unsigned XTCK_DIV_MIN    = 8;
  localparam int unsigned XTCK_DIV_MAX    = 256;
  localparam int unsigned XTCK_DIV_W      = 9;

  // Instruction word: opcode in 31:26, ra 25:23, rb 22:20, rc 19:17, imm16 15:0.
  localparam int unsigned OPCODE_W = 6;
  localparam int unsigned INSN_OP_LSB  = 26;
  localparam int unsigned INSN_RA_LSB  = 23;
  localparam int unsigned INSN_RB_LSB  = 20;
  localparam int unsigned INSN_RC_LSB  = 17;
  localparam int unsigned INSN_IMM_W   = 16;
  localparam int unsigned INSN_IMM20_W = 20;

  typedef enum logic [OPCODE_W-1:0] {
    OP_NOP    = 6'h00,
    OP_HALT   = 6'h01,
    OP_JMP    = 6'h02,
    OP_CALL   = 6'h03,
    OP_RET    = 6'h04,
    OP_JFS    = 6'h05,
    OP_JFC    = 6'h06,
    OP_LOOPI  = 6'h07,
    OP_LOOPR  = 6'h08,
    OP_ENDL   = 6'h09,
    OP_FSEL   = 6'h0A,
    OP_FSET   = 6'h0B,
    OP_FCLR   = 6'h0C,
    OP_LDI    = 6'h0D,
    OP_LUI    = 6'h0E,
    OP_ADDI   = 6'h0F,
    OP_MOV    = 6'h10,
    OP_JRZ    = 6'h11,
    OP_JRNZ   = 6'h12,
    OP_RWR    = 6'h13,
    OP_RRD    = 6'h14,
    OP_RWAIT  = 6'h15,
    OP_SYNCO  = 6'h16,
    OP_SYNCW  = 6'h17,
    OP_WAITI  = 6'h18,
    OP_WAITR  = 6'h19,
    OP_RUNCLK = 6'h1A,
    OP_XCFG   = 6'h1B,
    OP_XTRST  = 6'h1C,
    OP_XTMS   = 6'h1D,
    OP_SHIFT  = 6'h1E,
    OP_ENQ    = 6'h1F,
    OP_SEND   = 6'h20,
    OP_NSYNC  = 6'h21
  } opcode_e;

  // SHIFT and RUNCLK targets
  typedef enum logic [2:0] {
    TARGET_EXT    = 3'd0,
    TARGET_CHAIN0 = 3'd1,
    TARGET_CHAIN1 = 3'd2,
    TARGET_CHAIN2 = 3'd3,
    TARGET_CHAIN3 = 3'd4
  } shift_target_e;

  // SHIFT option bits in the immediate
  localparam int unsigned SHIFT_COMPARE_BIT = 0;
  localparam int unsigned SHIFT_CAPTURE_BIT = 1;
  localparam int unsigned SHIFT_EXIT_BIT    = 2;
  localparam int unsigned SHIFT_TARGET_LSB  = 4;

  typedef enum logic [2:0] {
    PROC_IDLE    = 3'd0,
    PROC_RUNNING = 3'd1,
    PROC_HALTED  = 3'd2,
    PROC_ERROR   = 3'd3
  } proc_status_e;

  typedef enum logic [3:0] {
    PERR_NONE          = 4'h0,
    PERR_ILLEGAL       = 4'h1,
    PERR_STACK_OVER    = 4'h2,
    PERR_STACK_UNDER   = 4'h3,
    PERR_LOOP_OVER     = 4'h4,
    PERR_LOOP_UNDER    = 4'h5,
    PERR_REGBUS        = 4'h6,
    PERR_FETCH         = 4'h7,
    PERR_LOCK          = 4'h8,
    PERR_PC_OVERFLOW   = 4'h9,
    PERR_ABORT         = 4'hA
  } proc_error_e;

  // ===========================================================================
  // Network packets
  // ===========================================================================
  localparam int unsigned FLIT_W        = 32;
  localparam int unsigned NUM_ROUTERS   = 4;
  localparam int unsigned ROUTER_FANOUT = 8;
  localparam int unsigned NUM_EPS       = 32;
  localparam int unsigned EP_ID_W       = 5;
  localparam int unsigned NUM_GROUPS    = 16;
  localparam int unsigned PKT_LEN_W     = 20;
  localparam int unsigned LINK_ROUND_TRIP = 4;
  localparam int unsigned SYNC_TAG_W    = 16;

  typedef struct packed {
    logic              last;
    logic              abort;
    logic [FLIT_W-1:0] data;
  } flit_t;

  typedef enum logic [3:0] {
    PKT_CONFIG  = 4'h1,
    PKT_SHIFT   = 4'h2,
    PKT_CAPTURE = 4'h3,
    PKT_READ    = 4'h4,
    PKT_RESP    = 4'h8
  } pkt_type_e;

  // First header flit
  typedef struct packed {
    pkt_type_e             ptype;
    logic                  kind_s;
    logic                  kind_e;
    logic                  kind_m;
    logic                  capture;
    logic [3:0]            flags;
    logic [PKT_LEN_W-1:0]  length;
  } pkt_hdr_t;

  // Response packet on the ring: one header flit, then RESP_WORDS words.
  typedef struct packed {
    pkt_type_e             ptype;
    logic [EP_ID_W-1:0]    ep_id;
    logic [2:0]            reserved;
    logic [PKT_LEN_W-1:0]  length;
  } resp_hdr_t;

  localparam int unsigned RESP_WORDS = 11;
  typedef enum logic [3:0] {
    RESP_TAG         = 4'd0,
    RESP_STATUS      = 4'd1,
    RESP_PATTERNS    = 4'd2,
    RESP_FIRST_PAT   = 4'd3,
    RESP_FIRST_LOC   = 4'd4,
    RESP_FAIL_COUNT  = 4'd5,
    RESP_CHAIN_LO    = 4'd6,
    RESP_CHAIN_HI    = 4'd7,
    RESP_LB_STATUS   = 4'd8,
    RESP_LB_PATTERNS = 4'd9,
    RESP_LB_MISR     = 4'd10
  } resp_word_e;

  // RESP_STATUS fields
  localparam int unsigned RESP_ST_FAIL_BIT   = 0;
  localparam int unsigned RESP_ST_FORMAT_BIT = 1;
  localparam int unsigned RESP_ST_ABORT_BIT  = 2;
  localparam int unsigned RESP_ST_MERGE_LSB  = 8;
  localparam int unsigned RESP_ST_MERGE_W    = 8;

  // Destination selection of a descriptor or inline send
  typedef enum logic [1:0] {
    DEST_UNICAST   = 2'd0,
    DEST_GROUP     = 2'd1,
    DEST_BROADCAST = 2'd2,
    DEST_MASK      = 2'd3
  } dest_mode_e;

  // Packet specification carried in the immediate of ENQ and SEND
  typedef struct packed {
    dest_mode_e  dest_mode;
    logic [4:0]  dest_id;
    logic [1:0]  ptype_sel;
    logic        kind_s;
    logic        kind_e;
    logic        kind_m;
    logic        capture;
    logic [2:0]  flags;
  } pkt_spec_t;

  // Header request from the processor to the root; mask is used by DEST_MASK only
  typedef struct packed {
    pkt_spec_t              spec;
    logic [PKT_LEN_W-1:0]   length;
    logic [NUM_EPS-1:0]     mask;
  } pkt_req_t;

  typedef enum logic [1:0] {
    PSEL_CONFIG  = 2'd0,
    PSEL_SHIFT   = 2'd1,
    PSEL_CAPTURE = 2'd2,
    PSEL_READ    = 2'd3
  } pkt_type_sel_e;

  // ===========================================================================
  // Pattern fetch and AXI4
  // ===========================================================================
  localparam int unsigned AXI_ADDR_W     = 40;
  localparam int unsigned AXI_DATA_W     = 128;
  localparam int unsigned AXI_ID_W       = 4;
  localparam int unsigned AXI_MAX_BEATS  = 16;
  localparam int unsigned AXI_MAX_OUTSTANDING = 16;
  localparam int unsigned DESC_QUEUE_DEPTH = 8;
  localparam int unsigned PBUF_DEPTH     = 256;
  localparam int unsigned PBUF_AW        = 8;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [PKT_LEN_W-1:0]  length;
    pkt_spec_t             spec;
  } fetch_desc_t;

  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR  = 2'b01;

  // ===========================================================================
  // Scan endpoint
  // ===========================================================================
  localparam int unsigned MAX_CHAINS      = 64;
  localparam int unsigned CHAIN_CNT_W     = 7;
  localparam int unsigned SCAN_LEN_W      = 16;
  localparam int unsigned EP_FIFO_DEPTH   = 32;

  // CONFIG register indices at the endpoint
  typedef enum logic [3:0] {
    EP_REG_CHAINS  = 4'h0,
    EP_REG_LENGTH  = 4'h1,
    EP_REG_CAPMODE = 4'h2,
    EP_REG_DEAD    = 4'h3,
    EP_REG_CTRL    = 4'h4,
    EP_REG_CONFIG  = 4'h5,
    // Logic BIST
    EP_REG_LB_SEED    = 4'h6,
    EP_REG_LB_COUNT   = 4'h7,
    EP_REG_LB_EXPECT  = 4'h8,
    EP_REG_LB_MASK_LO = 4'h9,
    EP_REG_LB_MASK_HI = 4'hA,
    EP_REG_LB_CTRL    = 4'hB
  } ep_reg_e;

  localparam int unsigned EP_CTRL_CLEAR_LOGS_BIT  = 0;
  localparam int unsigned EP_CTRL_CLEAR_COUNT_BIT = 1;

  // LB_CTRL bits, pulses
  localparam int unsigned LB_CTRL_START_BIT    = 0;
  localparam int unsigned LB_CTRL_CONTINUE_BIT = 1;
  localparam int unsigned LB_CTRL_COMPARE_BIT  = 2;
  localparam int unsigned LB_CTRL_STOP_BIT     = 3;

  // RESP_LB_STATUS bits
  localparam int unsigned LB_ST_DONE_BIT    = 0;
  localparam int unsigned LB_ST_ABORTED_BIT = 1;
  localparam int unsigned LB_ST_PASS_BIT    = 2;
  localparam int unsigned LB_ST_FAIL_BIT    = 3;
  localparam int unsigned LB_ST_REFUSED_BIT = 4;
  localparam int unsigned LB_ST_BUSY_BIT    = 5;
  localparam int unsigned LB_ST_CONT_BIT    = 6;
  localparam int unsigned LB_ST_W           = 7;

  typedef enum logic {
    CAPMODE_STUCK_AT = 1'b0,
    CAPMODE_LOC      = 1'b1
  } capture_mode_e;

  // ===========================================================================
  // March controllers, collars and repair
  // ===========================================================================
  localparam int unsigned NUM_MBIST       = 4;
  localparam int unsigned COLLARS_PER_MBIST = 32;
  localparam int unsigned COLLAR_ID_W     = 5;
  localparam int unsigned MEM_ADDR_W      = 14;
  localparam int unsigned MEM_DEPTH_MIN   = 64;
  localparam int unsigned MEM_DEPTH_MAX   = 16384;
  localparam int unsigned MEM_WIDTH_MIN   = 8;
  localparam int unsigned MEM_WIDTH_MAX   = 144;
  localparam int unsigned MEM_BIT_W       = 8;
  localparam int unsigned MEM_LAT_MAX     = 3;
  localparam int unsigned MAX_SPARE_ROWS  = 4;
  localparam int unsigned MAX_SPARE_COLS  = 2;
  localparam int unsigned MARCH_ELEMENTS  = 16;
  localparam int unsigned MARCH_OPS       = 4;
  localparam int unsigned RA_TABLE_DEPTH  = 16;
  localparam int unsigned MLOG_DEPTH      = 32;
  localparam int unsigned RB_W            = 8;
  localparam int unsigned RB_BYTES        = DATA_W / RB_W;
  localparam int unsigned MOP_FAIL_DELAY  = 8;
  localparam int unsigned MOP_RB_DELAY_MAX = 8;


  typedef enum logic [1:0] {
    MOP_W0 = 2'd0,
    MOP_W1 = 2'd1,
    MOP_R0 = 2'd2,
    MOP_R1 = 2'd3
  } march_op_e;

  typedef enum logic [1:0] {
    ORDER_UP     = 2'd0,
    ORDER_DOWN   = 2'd1,
    ORDER_EITHER = 2'd2
  } march_order_e;

  typedef enum logic [1:0] {
    BG_SOLID        = 2'd0,
    BG_CHECKERBOARD = 2'd1,
    BG_ROW_STRIPE   = 2'd2,
    BG_COL_STRIPE   = 2'd3
  } background_e;

  // Op-bus commands, broadcast by a March controller (or the fuse controller
  // through it) to its 32 collars.
  typedef enum logic [3:0] {
    MCMD_NOP        = 4'h0,
    MCMD_WRITE      = 4'h1,
    MCMD_READ       = 4'h2,
    MCMD_RUN_START  = 4'h3,
    MCMD_RUN_END    = 4'h4,
    MCMD_APPLY      = 4'h5,
    MCMD_SET_SPARE  = 4'h6,
    MCMD_READBACK   = 4'h7,
    MCMD_CLEAR_SOFT = 4'h8,
    MCMD_ABORT      = 4'h9
  } mcmd_e;

  typedef struct packed {
    mcmd_e                   cmd;
    logic                    bcast;
    logic [COLLAR_ID_W-1:0]  collar;
    logic [MEM_ADDR_W-1:0]   addr;
    background_e             bg;
    logic                    invert;
    logic [15:0]             arg;
  } mop_t;

  typedef enum logic [1:0] {
    SPARE_FREE    = 2'd0,
    SPARE_USED    = 2'd1,
    SPARE_RETIRED = 2'd2
  } spare_state_e;

  typedef enum logic {
    ORIGIN_FUSE = 1'b0,
    ORIGIN_SOFT = 1'b1
  } spare_origin_e;

  // MCMD_SET_SPARE argument: addr holds the repaired row or column index.
  typedef struct packed {
    logic [8:0]     reserved;
    spare_origin_e  origin;
    spare_state_e   state;
    logic [2:0]     index;
    logic           is_col;
  } set_spare_arg_t;

  // Collar read-back word indices (MCMD_READBACK argument)
  typedef enum logic [3:0] {
    RB_STATUS     = 4'h0,
    RB_SPARE_ROW0 = 4'h1,
    RB_SPARE_ROW1 = 4'h2,
    RB_SPARE_ROW2 = 4'h3,
    RB_SPARE_ROW3 = 4'h4,
    RB_SPARE_COL0 = 4'h5,
    RB_SPARE_COL1 = 4'h6,
    RB_FIRST_ADDR = 4'h7,
    RB_FIRST_BITS = 4'h8,
    RB_GEOMETRY   = 4'hF
  } rb_index_e;

  // Read-back word of one spare (RB_SPARE_ROWn, RB_SPARE_COLn)
  typedef struct packed {
    logic [11:0]            reserved;
    logic                   dirty;
    spare_origin_e          origin;
    spare_state_e           state;
    logic [1:0]             reserved_b;
    logic [MEM_ADDR_W-1:0]  target;
  } rb_spare_t;

  typedef enum logic [1:0] {
    MMODE_MARCH   = 2'd0,
    MMODE_ANALYSE = 2'd1,
    MMODE_REPAIR  = 2'd2
  } mbist_mode_e;

  // ===========================================================================
  // Fuse
  // ===========================================================================
  localparam int unsigned FUSE_WORDS   = 512;
  localparam int unsigned FUSE_AW      = 9;
  localparam int unsigned FUSE_BIT_W   = 5;
  localparam int unsigned LIFECYCLE_COPIES = 4;

  // ===========================================================================
  // Die-to-die interconnect
  // ===========================================================================
  localparam int unsigned D2D_FUNC_LANES  = 512;
  localparam int unsigned D2D_SPARE_LANES = 16;
  localparam int unsigned D2D_LANES       = D2D_FUNC_LANES + D2D_SPARE_LANES;
  localparam int unsigned D2D_LANE_W      = 10;
  localparam int unsigned ICT_GROUP_LANES = 64;

  // ===========================================================================
  // BIST scheduler and its engines
  // ===========================================================================
  localparam int unsigned SCHED_JOBS    = 16;
  localparam int unsigned SCHED_JOB_W   = 4;

  // A READ whose tag word has this bit set was sent by the scheduler. The
  // root clears it in READ tags from pattern fetch and inline sends.
  localparam int unsigned SCHED_TAG_BIT = 31;

  // End report of a run started by the scheduler
  typedef enum logic [1:0] {
    ENG_PASS    = 2'd0,
    ENG_FAIL    = 2'd1,
    ENG_ABORTED = 2'd2
  } eng_end_e;

endpackage
