// =============================================================================
// kd_mem_tb.sv : quadrant bench for memory BIST and repair
// =============================================================================

`timescale 1ns / 1ps

module kd_mem_tb;

  import kd_pkg::*;
  import kd_mbist_pkg::*;
  import kd_fuse_pkg::*;
  import kd_mem_ref_pkg::*;

  // ===========================================================================
  // Geometry of the 128 memories
  // ===========================================================================
  // Controller 1 holds 32 memories of 4,096x72 for the March C- figure; the
  // others mix small shapes, and memory 127 is the 16,384x144 extreme.
  typedef enum int unsigned {
    G_DEPTH = 0,
    G_WIDTH = 1,
    G_LAT   = 2,
    G_SROWS = 3,
    G_SCOLS = 4
  } geo_field_e;

  function automatic int unsigned geo(input int unsigned id, input geo_field_e f);
    int unsigned c = id / COLLARS_PER_MBIST;
    int unsigned k = id % COLLARS_PER_MBIST;
    int unsigned t;
    int unsigned g[5];
    if (id == NUM_MEMS - 1) g = '{16384, 144, 3, 4, 2};
    else if (c == 1) g = '{4096, 72, 1 + k % 3, 4, 2};
    else begin
      t = (k + c * 3) % 8;
      case (t)
        0:       g = '{64, 8, 1, 2, 1};
        1:       g = '{128, 16, 2, 4, 2};
        2:       g = '{256, 39, 3, 3, 1};
        3:       g = '{128, 72, 1, 4, 2};
        4:       g = '{64, 144, 2, 1, 0};
        5:       g = '{256, 8, 3, 0, 0};
        6:       g = '{128, 32, 2, 4, 2};
        default: g = '{256, 72, 3, 4, 2};
      endcase
    end
    return g[f];
  endfunction

  // ===========================================================================
  // Clock, resets, cycle count
  // ===========================================================================
  logic clk = 1'b0;
  logic por_n = 1'b1;
  logic rst_n = 1'b1;
  logic func_rst_n;
  logic lock;
  logic traffic = 1'b0;
  longint cyc = 0;
  longint watchdog = 200000;

  always #1 clk = ~clk;

  // Resets fall before the first clock edge, so asynchronous resets act on
  // random initial state instead of waiting for a clock
  initial begin
    #0.2;
    por_n = 1'b0;
    rst_n = 1'b0;
  end
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog) begin
      $display("FAIL %s seed=%0d watchdog at cycle %0d", test_name, seed, cyc);
      $finish;
    end
  end

  // ===========================================================================
  // Hub
  // ===========================================================================
  logic                  tck;
  logic                  trst_n;
  logic                  tms;
  logic                  tdi;
  logic                  tdo;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [DATA_W-1:0]     pwdata;
  logic [STRB_W-1:0]     pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [DATA_W-1:0]     prdata;
  logic                  pslverr;
  logic                  irq;
  logic [FUSE_AW-1:0]    fuse_addr;
  logic [FUSE_BIT_W-1:0] fuse_bit;
  logic                  fuse_read;
  logic                  fuse_prog;
  logic [DATA_W-1:0]     fuse_rdata;

  mop_t [NUM_MBIST-1:0]                                mop;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]         mfail;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0]         mrb_valid;
  logic [NUM_MBIST-1:0][COLLARS_PER_MBIST-1:0][RB_W-1:0] mrb_data;

  logic                                 bsr_tdi;

  kd_quad_harness u_harness (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_por_n      (por_n),
    .o_func_rst_n (func_rst_n),
    .i_instance   (2'd1),
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .o_tdo        (tdo),
    .o_bsr_tdi    (bsr_tdi),
    .i_bsr_tdo    (bsr_tdi),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_prdata     (prdata),
    .o_pslverr    (pslverr),
    .o_irq        (irq),
    .i_arready    (1'b1),
    .o_mop        (mop),
    .i_mfail      (mfail),
    .i_mrb_valid  (mrb_valid),
    .i_mrb_data   (mrb_data),
    .o_fuse_addr  (fuse_addr),
    .o_fuse_bit   (fuse_bit),
    .o_fuse_read  (fuse_read),
    .o_fuse_prog  (fuse_prog),
    .i_fuse_rdata (fuse_rdata),
    .o_lock       (lock)
  );

  // ===========================================================================
  // Collars and SRAM models
  // ===========================================================================
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    localparam int unsigned C = m / COLLARS_PER_MBIST;
    localparam int unsigned K = m % COLLARS_PER_MBIST;
    kd_mem_slot #(
      .DEPTH      (geo(m, G_DEPTH)),
      .WIDTH      (geo(m, G_WIDTH)),
      .RD_LAT     (geo(m, G_LAT)),
      .SPARE_ROWS (geo(m, G_SROWS)),
      .SPARE_COLS (geo(m, G_SCOLS))
    ) u_slot (
      .i_clk        (clk),
      .i_id         (7'(m)),
      .i_rst_n      (rst_n),
      .i_func_rst_n (func_rst_n),
      .i_lock       (lock),
      .i_traffic    (traffic),
      .i_mop        (mop[C]),
      .o_fail       (mfail[C][K]),
      .o_rb_valid   (mrb_valid[C][K]),
      .o_rb_data    (mrb_data[C][K])
    );
  end

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  kd_efuse_model u_efuse (
    .i_clk   (clk),
    .i_rst_n (1'b1),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read),
    .i_prog  (fuse_prog),
    .o_rdata (fuse_rdata)
  );

  kd_apb_bfm u_apb (
    .i_clk     (clk),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  kd_jtag_bfm #(
    .NUM_DEV (1)
  ) u_jtag (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo)
  );

  // ===========================================================================
  // Start and done probes at the ports
  // ===========================================================================
  // The start write is the APB access phase that writes CTRL start; done is
  // seen as o_irq with only that controller's done cause enabled.
  longint start_cyc [NUM_MBIST];
  longint irq_cyc = -1;
  logic   irq_q = 1'b0;
  always @(posedge clk) begin
    if (psel && penable && pready && pwrite && paddr[7:0] == MB_CTRL && pwdata[CTRL_START_BIT] &&
        paddr[15:8] >= BLOCK_MBIST0 && paddr[15:8] <= BLOCK_MBIST3)
      start_cyc[paddr[15:8] - BLOCK_MBIST0] = cyc;
    if (irq && !irq_q) irq_cyc = cyc;
    irq_q <= irq;
  end

  // ===========================================================================
  // APB setup cycles and one controller's op bus
  // ===========================================================================
  // Sampled at the rising edge: a cycle number is the cycle in which the pin
  // holds the value. The monitor logs every command other than NOP of
  // controller mop_mon_ctrl, none while it is negative.
  typedef struct {
    longint cyc;
    mop_t   op;
  } mop_seen_t;

  longint    apb_setup_cyc = -1;
  int        mop_mon_ctrl  = -1;
  mop_seen_t mop_seen [$];

  always @(posedge clk) begin
    if (psel && !penable) apb_setup_cyc = cyc;
    if (mop_mon_ctrl >= 0 && mop[mop_mon_ctrl].cmd != MCMD_NOP)
      mop_seen.push_back('{cyc, mop[mop_mon_ctrl]});
  end

  // ===========================================================================
  // Checks and register access
  // ===========================================================================
  string       test_name = "none";
  int unsigned seed = 1;
  int unsigned errors = 0;

  function automatic void chk(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("CHECK FAILED cycle %0d: %s", cyc, what);
    end
  endfunction

  task automatic wr(input logic [15:0] a, input logic [31:0] d, input bit exp_err = 1'b0);
    logic err;
    u_apb.write(a, d, err);
    chk(err === exp_err, $sformatf("APB write 0x%04h=0x%08h error %b, expected %b", a, d, err, exp_err));
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] d, input bit exp_err = 1'b0);
    logic err;
    u_apb.read(a, d, err);
    chk(err === exp_err, $sformatf("APB read 0x%04h error %b, expected %b", a, d, err, exp_err));
  endtask

  function automatic logic [15:0] mb(input int unsigned c, input logic [7:0] off);
    return {8'(BLOCK_MBIST0 + c), off};
  endfunction

  function automatic logic [15:0] fz(input logic [7:0] off);
    return {BLOCK_FUSE, off};
  endfunction

  function automatic logic [15:0] gl(input logic [7:0] off);
    return {BLOCK_GLOBAL, off};
  endfunction

  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  `include "kd_mem_tests.svh"

endmodule
