// =============================================================================
// kd_tb_rbb.sv : four chained quadrants served to OpenOCD over remote_bitbang
// =============================================================================

`timescale 1ns / 1ps

module kd_tb_rbb;

  import kd_pkg::*;
  import kd_ref_pkg::*;

  localparam int unsigned NQ          = 4;
  localparam realtime     CLK_HALF    = 1.302;
  // One poll every POLL_CYCLES clocks keeps TCK below 48 MHz
  localparam int unsigned POLL_CYCLES = 6;

  import "DPI-C" function int kd_rbb_open(input int port, input string port_file);
  import "DPI-C" function int kd_rbb_poll(input int tdo, output int pins);
  import "DPI-C" function void kd_rbb_close();

  // ===========================================================================
  // Clock, resets, run control
  // ===========================================================================
  logic            clk   = 1'b0;
  logic            por_n = 1'b1;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 200_000_000;
  int unsigned     errors = 0;
  int unsigned     checks = 0;

  always #(CLK_HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check_eq(input logic [63:0] seen, input logic [63:0] expected,
                          input string what);
    checks++;
    if (seen !== expected) begin
      errors++;
      $display("ERROR openocd cycle=%0d: %s: expected 0x%0h, seen 0x%0h", cycle, what,
               expected, seen);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (cycle > watchdog_limit) begin
        $display("FAIL openocd-tb watchdog: %0d cycles", cycle);
        $finish;
      end
    end
  end

  // ===========================================================================
  // JTAG pins from the server; chain TDI -> quadrant 0 -> ... -> 3 -> TDO
  // ===========================================================================
  logic          tck     = 1'b0;
  logic          tms     = 1'b1;
  logic          tdi     = 1'b0;
  logic          trst_n  = 1'b1;
  logic [NQ:0]   chain;
  logic [NQ-1:0] lock;
  logic [NQ-1:0] func_rst_n;

  assign chain[0] = tdi;

  for (genvar q = 0; q < NQ; q++) begin : g_quad
    logic [FUSE_AW-1:0]    fuse_addr;
    logic [FUSE_BIT_W-1:0] fuse_bit;
    logic                  fuse_read;
    logic                  fuse_prog;
    logic [DATA_W-1:0]     fuse_rdata;
    logic [D2D_LANES-1:0]  d2d;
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
    logic                  bsr_shift;
    logic                  bsr_tdi;
    logic                  bsr_q = 1'b0;

    /* verilator lint_off PINCONNECTEMPTY */
    kd_top u_dut (
      .i_clk             (clk),
      .i_rst_n           (por_n),
      .i_por_n           (por_n),
      .o_func_rst_n      (func_rst_n[q]),
      .i_instance        (INSTANCE_W'(q)),
      .i_tck             (tck),
      .i_trst_n          (trst_n),
      .i_tms             (tms),
      .i_tdi             (chain[q]),
      .o_tdo             (chain[q+1]),
      .o_tdo_en          (),
      .o_bsr_capture     (),
      .o_bsr_shift       (bsr_shift),
      .o_bsr_update      (),
      .o_bsr_mode        (),
      .o_bsr_highz       (),
      .o_bsr_tdi         (bsr_tdi),
      .i_bsr_tdo         (bsr_q),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_irq             (),
      .o_xtck            (),
      .o_xtms            (),
      .o_xtdi            (),
      .o_xtrst_n         (),
      .i_xtdo            (1'b0),
      .o_chain_si        (),
      .o_chain_se        (),
      .o_chain_ce        (),
      .i_chain_so        ('0),
      .o_sync            (),
      .i_sync            ('0),
      .o_arvalid         (),
      .i_arready         (1'b0),
      .o_arid            (),
      .o_araddr          (),
      .o_arlen           (),
      .o_arsize          (),
      .o_arburst         (),
      .o_arcache         (),
      .o_arprot          (),
      .i_rvalid          (1'b0),
      .o_rready          (),
      .i_rid             ('0),
      .i_rdata           ('0),
      .i_rresp           (AXI_RESP_OKAY),
      .i_rlast           (1'b0),
      .o_net_valid       (),
      .i_net_ready       ('1),
      .o_net_flit        (),
      .i_ring_valid      (1'b0),
      .o_ring_ready      (),
      .i_ring_flit       ('0),
      .o_mop             (),
      .i_mfail           ('0),
      .i_mrb_valid       ('0),
      .i_mrb_data        ('0),
      .o_fuse_addr       (fuse_addr),
      .o_fuse_bit        (fuse_bit),
      .o_fuse_read       (fuse_read),
      .o_fuse_prog       (fuse_prog),
      .i_fuse_rdata      (fuse_rdata),
      .o_d2d_tx          (d2d),
      .o_d2d_test_en     (),
      .i_d2d_rx          (d2d),
      .o_d2d_remap_valid (),
      .o_d2d_remap_lane  (),
      .o_lock            (lock[q])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // One-cell boundary register
    always @(posedge tck) if (bsr_shift) bsr_q <= bsr_tdi;

    // Blank lifecycle: every quadrant unlocks at boot
    kd_efuse_model u_fuse (
      .i_clk   (clk),
      .i_rst_n (1'b1),
      .i_addr  (fuse_addr),
      .i_bit   (fuse_bit),
      .i_read  (fuse_read & por_n),
      .i_prog  (fuse_prog & por_n),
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
  end

  // APB reads by quadrant index, outside the generate scope
  task automatic apb_read(input int unsigned q, input logic [REG_ADDR_W-1:0] addr,
                          output logic [DATA_W-1:0] data, output logic err);
    case (q)
      0: g_quad[0].u_apb.read(addr, data, err);
      1: g_quad[1].u_apb.read(addr, data, err);
      2: g_quad[2].u_apb.read(addr, data, err);
      default: g_quad[3].u_apb.read(addr, data, err);
    endcase
  endtask

  // ===========================================================================
  // Session
  // ===========================================================================
  initial begin
    string           port_file;
    int unsigned     target;
    logic [31:0]     value;
    int              port;
    int              rc;
    int              p;
    logic [31:0]     d;
    logic            err;
    if (!$value$plusargs("port_file=%s", port_file)) port_file = "";
    if (!$value$plusargs("target=%d", target)) target = 2;
    if (!$value$plusargs("value=%h", value)) value = 32'h0000_2A5B;

    // Power-on reset with TCK edges, so the TCK domain is reset in simulation
    #0.1;
    por_n = 1'b0;
    for (int i = 0; i < 6; i++) begin
      #20 tck = 1'b1;
      #20 tck = 1'b0;
    end
    @(negedge clk);
    por_n = 1'b1;

    // Every quadrant unlocks before the client arrives
    for (int i = 0; i < 2000 && lock != '0; i++) @(posedge clk);
    check_eq(lock, '0, "o_lock of the four quadrants after boot");

    port = kd_rbb_open(0, port_file);
    if (port < 0) begin
      $display("FAIL openocd-tb: cannot open the remote_bitbang socket");
      $finish;
    end
    $display("INFO remote_bitbang listening on port %0d", port);

    forever begin
      repeat (POLL_CYCLES) @(posedge clk);
      rc = kd_rbb_poll(int'(chain[NQ]), p);
      {trst_n, tck, tms, tdi} = 4'(p);
      if (rc == 2) break;
      if (rc < 0) begin
        $display("FAIL openocd-tb: remote_bitbang server error");
        kd_rbb_close();
        $finish;
      end
    end
    kd_rbb_close();
    $display("INFO client finished at cycle %0d", cycle);

    // The REGACC write landed in the target quadrant only
    for (int q = 0; q < int'(NQ); q++) begin
      apb_read(q, glb_addr(GLB_IRQ_ENABLE), d, err);
      check_eq(err, 1'b0, $sformatf("quadrant %0d IRQ_ENABLE PSLVERR", q));
      check_eq(d, (q == int'(target)) ? value : 32'h0,
               $sformatf("quadrant %0d IRQ_ENABLE over APB", q));
      apb_read(q, glb_addr(GLB_ID), d, err);
      check_eq(d, idcode(2'(q)), $sformatf("quadrant %0d ID over APB", q));
    end
    if (errors == 0) $display("PASS openocd-tb target=%0d value=0x%08h checks=%0d", target, value, checks);
    else $display("FAIL openocd-tb errors=%0d checks=%0d", errors, checks);
    $finish;
  end

endmodule
