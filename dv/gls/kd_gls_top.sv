// =============================================================================
// kd_gls_top.sv : kd_top netlist under JTAG, APB and processor traffic
// =============================================================================

`timescale 1ns / 1ps

module kd_gls_top;
  import kd_pkg::*;
  import kd_proc_pkg::*;
  import kd_asm_pkg::*;

  localparam real CLK_HALF_NS  = 1.302;
  localparam int  WATCHDOG     = 40000;
  localparam int  LOCK_POLLS   = 200;
  localparam int  STOP_POLLS   = 200;
  localparam int  MOP_W        = $bits(mop_t);
  localparam int  FLIT_BITS    = $bits(flit_t);
  localparam int  REGACC_BUSY  = REGACC_OVERRUN_BIT + 1;

  // ===========================================================================
  // Clock, reset and run state
  // ===========================================================================
  logic i_clk = 1'b0;
  logic i_rst_n;
  logic i_por_n;
  logic [INSTANCE_W-1:0] i_instance;

  always #(CLK_HALF_NS) i_clk = ~i_clk;

  int unsigned cycle  = 0;
  int unsigned seed;
  int          rng;
  int unsigned errors = 0;
  int unsigned checks = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  // JTAG pins
  logic i_tck   = 1'b0;
  logic i_trst_n;
  logic tms     = 1'b1;
  logic tdi     = 1'b0;
  real  tck_half;

  // APB pins
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [REG_ADDR_W-1:0] paddr;
  logic [DATA_W-1:0]     pwdata;
  logic [STRB_W-1:0]     pstrb;
  logic [2:0]            pprot;

  // Outputs
  logic                                      o_func_rst_n;
  logic                                      o_tdo;
  logic                                      o_tdo_en;
  logic                                      o_bsr_capture;
  logic                                      o_bsr_shift;
  logic                                      o_bsr_update;
  logic                                      o_bsr_mode;
  logic                                      o_bsr_highz;
  logic                                      o_bsr_tdi;
  logic                                      o_pready;
  logic [DATA_W-1:0]                         o_prdata;
  logic                                      o_pslverr;
  logic                                      o_irq;
  logic                                      o_xtck;
  logic                                      o_xtms;
  logic                                      o_xtdi;
  logic                                      o_xtrst_n;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_si;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_se;
  logic [NUM_CHAIN_PORTS-1:0]                o_chain_ce;
  logic [NUM_SYNC-1:0]                       o_sync;
  logic                                      o_arvalid;
  logic [AXI_ID_W-1:0]                       o_arid;
  logic [AXI_ADDR_W-1:0]                     o_araddr;
  logic [7:0]                                o_arlen;
  logic [2:0]                                o_arsize;
  logic [1:0]                                o_arburst;
  logic [3:0]                                o_arcache;
  logic [2:0]                                o_arprot;
  logic                                      o_rready;
  logic [NUM_ROUTERS-1:0]                    o_net_valid;
  logic [NUM_ROUTERS*FLIT_BITS-1:0]          o_net_flit;
  logic                                      o_ring_ready;
  logic [NUM_MBIST*MOP_W-1:0]                o_mop;
  logic [FUSE_AW-1:0]                        o_fuse_addr;
  logic [FUSE_BIT_W-1:0]                     o_fuse_bit;
  logic                                      o_fuse_read;
  logic                                      o_fuse_prog;
  logic [D2D_LANES-1:0]                      o_d2d_tx;
  logic                                      o_d2d_test_en;
  logic [D2D_SPARE_LANES-1:0]                o_d2d_remap_valid;
  logic [D2D_SPARE_LANES*D2D_LANE_W-1:0]     o_d2d_remap_lane;
  logic                                      o_lock;

  // ===========================================================================
  // Netlist
  // ===========================================================================
  // Blank fuses, idle data inputs and ready network sinks
  kd_top u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_por_n           (i_por_n),
    .o_func_rst_n      (o_func_rst_n),
    .i_instance        (i_instance),
    .i_tck             (i_tck),
    .i_trst_n          (i_trst_n),
    .i_tms             (tms),
    .i_tdi             (tdi),
    .o_tdo             (o_tdo),
    .o_tdo_en          (o_tdo_en),
    .o_bsr_capture     (o_bsr_capture),
    .o_bsr_shift       (o_bsr_shift),
    .o_bsr_update      (o_bsr_update),
    .o_bsr_mode        (o_bsr_mode),
    .o_bsr_highz       (o_bsr_highz),
    .o_bsr_tdi         (o_bsr_tdi),
    .i_bsr_tdo         (1'b0),
    .i_psel            (psel),
    .i_penable         (penable),
    .i_pwrite          (pwrite),
    .i_paddr           (paddr),
    .i_pwdata          (pwdata),
    .i_pstrb           (pstrb),
    .i_pprot           (pprot),
    .o_pready          (o_pready),
    .o_prdata          (o_prdata),
    .o_pslverr         (o_pslverr),
    .o_irq             (o_irq),
    .o_xtck            (o_xtck),
    .o_xtms            (o_xtms),
    .o_xtdi            (o_xtdi),
    .o_xtrst_n         (o_xtrst_n),
    .i_xtdo            (1'b0),
    .o_chain_si        (o_chain_si),
    .o_chain_se        (o_chain_se),
    .o_chain_ce        (o_chain_ce),
    .i_chain_so        ({NUM_CHAIN_PORTS{1'b0}}),
    .o_sync            (o_sync),
    .i_sync            ({NUM_SYNC{1'b0}}),
    .o_arvalid         (o_arvalid),
    .i_arready         (1'b1),
    .o_arid            (o_arid),
    .o_araddr          (o_araddr),
    .o_arlen           (o_arlen),
    .o_arsize          (o_arsize),
    .o_arburst         (o_arburst),
    .o_arcache         (o_arcache),
    .o_arprot          (o_arprot),
    .i_rvalid          (1'b0),
    .o_rready          (o_rready),
    .i_rid             ({AXI_ID_W{1'b0}}),
    .i_rdata           ({AXI_DATA_W{1'b0}}),
    .i_rresp           (2'b00),
    .i_rlast           (1'b0),
    .o_net_valid       (o_net_valid),
    .i_net_ready       ({NUM_ROUTERS{1'b1}}),
    .o_net_flit        (o_net_flit),
    .i_ring_valid      (1'b0),
    .o_ring_ready      (o_ring_ready),
    .i_ring_flit       ({FLIT_BITS{1'b0}}),
    .o_mop             (o_mop),
    .i_mfail           ({NUM_MBIST*COLLARS_PER_MBIST{1'b0}}),
    .i_mrb_valid       ({NUM_MBIST*COLLARS_PER_MBIST{1'b0}}),
    .i_mrb_data        ({NUM_MBIST*COLLARS_PER_MBIST*RB_W{1'b0}}),
    .o_fuse_addr       (o_fuse_addr),
    .o_fuse_bit        (o_fuse_bit),
    .o_fuse_read       (o_fuse_read),
    .o_fuse_prog       (o_fuse_prog),
    .i_fuse_rdata      ({DATA_W{1'b0}}),
    .o_d2d_tx          (o_d2d_tx),
    .o_d2d_test_en     (o_d2d_test_en),
    .i_d2d_rx          ({D2D_LANES{1'b0}}),
    .o_d2d_remap_valid (o_d2d_remap_valid),
    .o_d2d_remap_lane  (o_d2d_remap_lane),
    .o_lock            (o_lock)
  );

  // APB master
  kd_apb_bfm u_apb (
    .i_clk     (i_clk),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (o_pready),
    .i_prdata  (o_prdata),
    .i_pslverr (o_pslverr)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  task automatic check_eq(input logic [DATA_W-1:0] seen, input logic [DATA_W-1:0] expected,
                          input string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("ERROR gls_top seed=%0d cycle=%0d %s: expected 0x%0h, seen 0x%0h", seed, cycle,
               what, expected, seen);
    end
  endtask

  task automatic finish_test();
    if (checks == 0) begin
      errors++;
      $display("ERROR gls_top: no check ran");
    end
    if (errors == 0) $display("PASS gls_top seed=%0d cycles=%0d checks=%0d", seed, cycle, checks);
    else $display("FAIL gls_top seed=%0d cycle=%0d errors=%0d checks=%0d", seed, cycle, errors,
                  checks);
    $finish;
  endtask

  initial begin
    wait (cycle >= WATCHDOG);
    $display("FAIL gls_top seed=%0d cycle=%0d watchdog: test still running", seed, cycle);
    $finish;
  end

  // ===========================================================================
  // APB access
  // ===========================================================================
  task automatic apb_wr(input logic [REG_ADDR_W-1:0] addr, input logic [DATA_W-1:0] data);
    logic err;
    // Strobes are passed explicitly because Icarus gives the BFM's '1 default
    // the value 4'b0001
    u_apb.write(addr, data, err, {STRB_W{1'b1}});
    check_eq(DATA_W'(err), '0, $sformatf("PSLVERR of the APB write to 0x%04h", addr));
  endtask

  task automatic apb_rd(input logic [REG_ADDR_W-1:0] addr, output logic [DATA_W-1:0] data);
    logic err;
    u_apb.read(addr, data, err);
    check_eq(DATA_W'(err), '0, $sformatf("PSLVERR of the APB read of 0x%04h", addr));
  endtask

  task automatic apb_expect(input logic [REG_ADDR_W-1:0] addr,
                            input logic [DATA_W-1:0] expected, input string what);
    logic [DATA_W-1:0] data;
    apb_rd(addr, data);
    check_eq(data, expected, what);
  endtask

  // ===========================================================================
  // JTAG access
  // ===========================================================================
  // TMS and TDI move with the falling edge of TCK and TDO is read just before
  // the rising edge, as in the quadrant benches
  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_half);
    tdo_value = o_tdo;
    i_tck = 1'b1;
    #(tck_half);
    i_tck = 1'b0;
  endtask

  task automatic tms_walk(input logic [7:0] path, input int unsigned len);
    logic unused;
    for (int i = 0; i < len; i++) tck_cycle(path[i], 1'b0, unused);
  endtask

  // Shift from Run-Test/Idle and return there through Update
  task automatic scan(input bit ir, input int unsigned len, input logic [63:0] tdi_bits,
                      output logic [63:0] tdo_bits);
    logic bit_out;
    if (ir) tms_walk(8'b0011, 4);
    else tms_walk(8'b001, 3);
    tdo_bits = '0;
    for (int i = 0; i < len; i++) begin
      tck_cycle(i == len - 1, tdi_bits[i], bit_out);
      tdo_bits[i] = bit_out;
    end
    tms_walk(8'b01, 2);
  endtask

  task automatic jtag_trst();
    i_trst_n = 1'b0;
    tms      = 1'b1;
    #(4 * tck_half);
    i_trst_n = 1'b1;
    #(2 * tck_half);
    tms_walk(8'b0111, 4);
  endtask

  // Register access by the host sequence: the command is scanned until its
  // own capture shows busy clear, then ID reads until one is taken, whose
  // capture carries the answer
  task automatic regacc_cmd(input logic write, input logic [REG_ADDR_W-1:0] addr,
                            input logic [DATA_W-1:0] wdata, output logic [63:0] capture);
    logic [63:0] command;
    int unsigned tries = 0;
    command = '0;
    command[REGACC_WRITE_BIT]              = write;
    command[REGACC_ADDR_LSB +: REG_ADDR_W] = addr;
    command[REGACC_DATA_LSB +: DATA_W]     = wdata;
    forever begin
      scan(1'b0, REGACC_W, command, capture);
      if (!capture[REGACC_BUSY]) break;
      tms_walk(8'h00, 8);
      if (++tries > 40) begin
        check_eq(1, 0, $sformatf("REGACC command 0x%04h taken", addr));
        break;
      end
    end
  endtask

  task automatic regacc(input logic write, input logic [REG_ADDR_W-1:0] addr,
                        input logic [DATA_W-1:0] wdata, output logic [DATA_W-1:0] rdata);
    logic [63:0] capture;
    regacc_cmd(write, addr, wdata, capture);
    tms_walk(8'h00, 8);
    regacc_cmd(1'b0, {BLOCK_GLOBAL, GLB_ID}, '0, capture);
    check_eq(DATA_W'(capture[REGACC_DONE_BIT]), 1,
             $sformatf("REGACC done for 0x%04h", addr));
    check_eq(DATA_W'(capture[REGACC_ERROR_BIT]), 0,
             $sformatf("REGACC error for 0x%04h", addr));
    rdata = capture[REGACC_DATA_LSB +: DATA_W];
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  logic [DATA_W-1:0] id_value;
  logic [DATA_W-1:0] data;
  logic [DATA_W-1:0] enable_apb;
  logic [DATA_W-1:0] enable_tap;
  logic [DATA_W-1:0] r1_expected;
  logic [DATA_W-1:0] r2_expected;
  logic [63:0]       tdo_bits;
  logic [15:0]       start_value;
  logic [15:0]       step;
  logic [15:0]       halt_code;
  int unsigned       trips;
  int unsigned       polls;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng        = seed;
    i_instance = INSTANCE_W'($random(rng));
    tck_half   = 10.42 + real'($unsigned($random(rng)) % 30) / 2.0;
    id_value   = {IDCODE_VERSION, IDCODE_PART_HIGH, i_instance, IDCODE_MFR_DEFAULT, 1'b1};
    i_rst_n    = 1'b0;
    i_por_n    = 1'b0;
    i_trst_n   = 1'b0;

    // Reset from X
    repeat (40 + ($unsigned($random(rng)) % 40)) @(posedge i_clk);
    @(negedge i_clk);
    i_por_n = 1'b1;
    i_rst_n = 1'b1;

    // IDCODE is the instruction after TRST
    jtag_trst();
    scan(1'b0, 32, '0, tdo_bits);
    check_eq(tdo_bits[31:0], id_value, "IDCODE after TRST");
    scan(1'b1, IR_W, 64'(IR_REGACC), tdo_bits);
    check_eq(DATA_W'(tdo_bits[IR_W-1:0]), DATA_W'(IR_CAPTURE_VALUE), "Capture-IR value");
    $display("INFO gls_top: IDCODE and Capture-IR checked at cycle %0d", cycle);

    // Lifecycle read of blank fuses leaves the quadrant unlocked
    polls = 0;
    do begin
      apb_rd({BLOCK_GLOBAL, GLB_LOCK}, data);
      polls++;
    end while (data[LOCK_EFFECTIVE_BIT] !== 1'b0 && polls < LOCK_POLLS);
    check_eq(data, '0, "LOCK after the lifecycle read");
    apb_expect({BLOCK_GLOBAL, GLB_ID}, id_value, "ID over APB");
    apb_expect({BLOCK_GLOBAL, GLB_INSTANCE}, DATA_W'(i_instance), "INSTANCE over APB");
    $display("INFO gls_top: unlocked after %0d LOCK reads, cycle %0d", polls, cycle);

    // Each port reads what the other wrote
    enable_apb = DATA_W'($random(rng)) & ((1 << IRQ_W) - 1);
    enable_tap = DATA_W'($random(rng)) & ((1 << IRQ_W) - 1);
    apb_wr({BLOCK_GLOBAL, GLB_IRQ_ENABLE}, enable_apb);
    regacc(1'b0, {BLOCK_GLOBAL, GLB_IRQ_ENABLE}, '0, data);
    check_eq(data, enable_apb, "IRQ_ENABLE over JTAG after the APB write");
    regacc(1'b1, {BLOCK_GLOBAL, GLB_IRQ_ENABLE}, enable_tap, data);
    check_eq(data, '0, "REGACC read data of a write");
    apb_expect({BLOCK_GLOBAL, GLB_IRQ_ENABLE}, enable_tap,
               "IRQ_ENABLE over APB after the JTAG write");
    regacc(1'b0, {BLOCK_GLOBAL, GLB_ID}, '0, data);
    check_eq(data, id_value, "ID over JTAG");
    $display("INFO gls_top: register accesses over JTAG and APB checked at cycle %0d", cycle);

    // Processor program
    start_value = 16'($random(rng));
    step        = 16'($random(rng));
    trips       = 2 + ($unsigned($random(rng)) % 6);
    halt_code   = 16'($random(rng));
    asm_start();
    void'(a_ldi(1, start_value));
    void'(a_addi(1, int'(step[14:0])));
    void'(a_ldi(2, 16'd0));
    void'(a_loopi(trips));
    void'(a_addi(2, 3));
    void'(a_endl());
    void'(a_mov(3, 1));
    void'(a_rrd(4, {BLOCK_GLOBAL, GLB_ID}));
    void'(a_rwr({BLOCK_GLOBAL, GLB_IRQ_ENABLE}, 2));
    void'(a_rrd(5, {BLOCK_GLOBAL, GLB_IRQ_ENABLE}));
    void'(a_halt(halt_code));
    r1_expected = DATA_W'(start_value) + DATA_W'(step[14:0]);
    r2_expected = DATA_W'(3 * trips);

    apb_wr({BLOCK_PROC, PROC_PROG_ADDR}, '0);
    for (int a = 0; a < size; a++) apb_wr({BLOCK_PROC, PROC_PROG_DATA}, image[a]);
    apb_wr({BLOCK_PROC, PROC_CTRL}, DATA_W'(1) << CTRL_START_BIT);
    polls = 0;
    do begin
      apb_rd({BLOCK_PROC, PROC_STATUS}, data);
      polls++;
    end while (data[2:0] === PROC_RUNNING && polls < STOP_POLLS);
    check_eq(data, {halt_code, 16'(PROC_HALTED)}, "processor STATUS");
    $display("INFO gls_top: processor stopped after %0d STATUS reads, cycle %0d", polls, cycle);
    apb_expect({BLOCK_PROC, PROC_GPR0 + 8'd4}, r1_expected, "R1");
    apb_expect({BLOCK_PROC, PROC_GPR0 + 8'd8}, r2_expected, "R2");
    apb_expect({BLOCK_PROC, PROC_GPR0 + 8'd12}, r1_expected, "R3");
    apb_expect({BLOCK_PROC, PROC_GPR0 + 8'd16}, id_value, "R4");
    apb_expect({BLOCK_PROC, PROC_GPR0 + 8'd20}, r2_expected, "R5");
    apb_expect({BLOCK_PROC, PROC_DEPTH}, '0, "DEPTH");
    apb_expect({BLOCK_GLOBAL, GLB_IRQ_ENABLE}, r2_expected,
               "IRQ_ENABLE after the processor write");

    finish_test();
  end

endmodule
