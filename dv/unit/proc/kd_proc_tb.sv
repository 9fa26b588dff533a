// =============================================================================
// kd_proc_tb.sv : unit testbench of the test processor
// =============================================================================

`timescale 1ns / 1ps

module kd_proc_tb;

  import kd_pkg::*;
  import kd_proc_pkg::*;
  import kd_proc_asm_pkg::*;

  localparam logic [15:0] PBASE   = 16'h0100;
  localparam int unsigned LONG_W  = 77;
  localparam int unsigned CHAIN_MAX = 1024;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  longint      cyc;
  longint      watchdog_limit;
  string       test_name;
  int unsigned seed;
  int          errors;

  initial clk = 1'b0;
  always #1.3 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog_limit) begin
      $display("FAIL %s (watchdog at cycle %0d)", test_name, cyc);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit cond, input string msg);
    if (!cond) begin
      errors++;
      $display("ERROR [%s] cycle %0d: %s", test_name, cyc, msg);
    end
  endtask

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                       lock;
  logic                       reg_valid;
  reg_req_t                   reg_req;
  logic                       reg_rsp_valid;
  reg_rsp_t                   reg_rsp;
  logic                       bus_valid;
  reg_req_t                   bus_req;
  logic                       bus_grant;
  logic                       bus_rsp_valid;
  reg_rsp_t                   bus_rsp;
  logic                       xtck;
  logic                       xtms;
  logic                       xtdi;
  logic                       xtrst_n;
  logic                       xtdo;
  logic [NUM_CHAIN_PORTS-1:0] chain_si;
  logic [NUM_CHAIN_PORTS-1:0] chain_se;
  logic [NUM_CHAIN_PORTS-1:0] chain_ce;
  logic [NUM_CHAIN_PORTS-1:0] chain_so;
  logic [NUM_SYNC-1:0]        sync_out;
  logic [NUM_SYNC-1:0]        sync_in;
  logic                       desc_valid;
  logic                       desc_ready;
  fetch_desc_t                desc;
  logic                       fetch_idle;
  logic                       fetch_error;
  logic                       inl_req_valid;
  logic                       inl_req_ready;
  pkt_req_t                   inl_req;
  logic                       inl_valid;
  logic                       inl_ready;
  logic [DATA_W-1:0]          inl_data;
  logic                       inl_last;
  logic [SYNC_TAG_W-1:0]      sync_tag;
  logic                       sync_tag_load;
  logic [NUM_EPS-1:0]         ans_match;
  logic [NUM_EPS-1:0]         ans_fail;
  logic                       irq_halt;
  logic                       irq_error;
  logic                       running;

  kd_proc_top u_dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_reg_valid     (reg_valid),
    .i_reg_req       (reg_req),
    .o_reg_rsp_valid (reg_rsp_valid),
    .o_reg_rsp       (reg_rsp),
    .o_bus_valid     (bus_valid),
    .o_bus_req       (bus_req),
    .i_bus_grant     (bus_grant),
    .i_bus_rsp_valid (bus_rsp_valid),
    .i_bus_rsp       (bus_rsp),
    .o_xtck          (xtck),
    .o_xtms          (xtms),
    .o_xtdi          (xtdi),
    .o_xtrst_n       (xtrst_n),
    .i_xtdo          (xtdo),
    .o_chain_si      (chain_si),
    .o_chain_se      (chain_se),
    .o_chain_ce      (chain_ce),
    .i_chain_so      (chain_so),
    .o_sync          (sync_out),
    .i_sync          (sync_in),
    .o_desc_valid    (desc_valid),
    .i_desc_ready    (desc_ready),
    .o_desc          (desc),
    .i_fetch_idle    (fetch_idle),
    .i_fetch_error   (fetch_error),
    .o_inl_req_valid (inl_req_valid),
    .i_inl_req_ready (inl_req_ready),
    .o_inl_req       (inl_req),
    .o_inl_valid     (inl_valid),
    .i_inl_ready     (inl_ready),
    .o_inl_data      (inl_data),
    .o_inl_last      (inl_last),
    .o_sync_tag      (sync_tag),
    .o_sync_tag_load (sync_tag_load),
    .i_ans_match     (ans_match),
    .i_ans_fail      (ans_fail),
    .o_irq_halt      (irq_halt),
    .o_irq_error     (irq_error),
    .o_running       (running)
  );

  // ===========================================================================
  // Board models
  // ===========================================================================
  kd_proc_tb_tapdev #(
    .LONG_W (LONG_W)
  ) u_dev (
    .i_clk    (clk),
    .i_tck    (xtck),
    .i_tms    (xtms),
    .i_tdi    (xtdi),
    .i_trst_n (xtrst_n),
    .o_tdo    (xtdo)
  );

  for (genvar p = 0; p < NUM_CHAIN_PORTS; p++) begin : g_chain
    kd_proc_tb_chain #(
      .MAX_LEN (CHAIN_MAX)
    ) u_chain (
      .i_clk (clk),
      .i_si  (chain_si[p]),
      .i_se  (chain_se[p]),
      .i_ce  (chain_ce[p]),
      .o_so  (chain_so[p])
    );
  end

  // ===========================================================================
  // Register-bus master model (drives the DUT target)
  // ===========================================================================
  task automatic bus_access(input int unsigned m, input bit w, input logic [15:0] a,
                            input logic [31:0] d, output logic [31:0] q, output bit e);
    int unsigned n;
    reg_valid      <= 1'b1;
    reg_req.master <= reg_master_e'(m);
    reg_req.write  <= w;
    reg_req.addr   <= a;
    reg_req.wdata  <= d;
    reg_req.wstrb  <= '1;
    @(posedge clk);
    reg_valid <= 1'b0;
    n = 0;
    forever begin
      @(posedge clk);
      if (reg_rsp_valid) break;
      n++;
      if (n > 10) begin
        check(0, $sformatf("no answer to %s 0x%04h", w ? "write" : "read", a));
        break;
      end
    end
    q = reg_rsp.rdata;
    e = reg_rsp.error;
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] q);
    bit e;
    bus_access(MASTER_APB, 1'b0, a, '0, q, e);
    check(!e, $sformatf("read 0x%04h answered error", a));
  endtask

  task automatic wr(input logic [15:0] a, input logic [31:0] d);
    logic [31:0] q;
    bit e;
    bus_access(MASTER_APB, 1'b1, a, d, q, e);
    check(!e, $sformatf("write 0x%04h answered error", a));
  endtask

  task automatic wr_expect_err(input int unsigned m, input logic [15:0] a, input logic [31:0] d);
    logic [31:0] q;
    bit e;
    bus_access(m, 1'b1, a, d, q, e);
    check(e, $sformatf("write 0x%04h by master %0d should answer error", a, m));
  endtask

  task automatic rd_expect_err(input int unsigned m, input logic [15:0] a);
    logic [31:0] q;
    bit e;
    bus_access(m, 1'b0, a, '0, q, e);
    check(e, $sformatf("read 0x%04h by master %0d should answer error", a, m));
  endtask

  function automatic logic [15:0] preg(logic [7:0] off);
    return PBASE | 16'(off);
  endfunction

  // ===========================================================================
  // Program builder
  // ===========================================================================
  word_t prog[$];

  function automatic int unsigned here();
    return prog.size();
  endfunction

  function automatic void emit(word_t w);
    prog.push_back(w);
  endfunction

  function automatic void org(int unsigned a);
    while (prog.size() < a) prog.push_back(a_nop());
  endfunction

  function automatic void li32(int unsigned r, logic [31:0] v);
    emit(a_ldi(r, v[15:0]));
    emit(a_lui(r, v[31:16]));
  endfunction

  task automatic load_prog(input int unsigned base);
    wr(preg(PROC_PROG_ADDR), base);
    for (int unsigned i = base; i < prog.size(); i++) begin
      wr(preg(PROC_PROG_DATA), prog[i]);
    end
  endtask

  task automatic start(input int unsigned pc);
    wr(preg(PROC_CTRL), (pc << CTRL_PC_LSB) | (1 << CTRL_START_BIT));
  endtask

  task automatic wait_stop(input longint max_cycles);
    longint t0;
    t0 = cyc;
    while (running && (cyc - t0 < max_cycles)) @(posedge clk);
    check(!running, "program did not stop in time");
    @(posedge clk);
  endtask

  task automatic expect_status(input proc_status_e st, input proc_error_e code,
                               input int unsigned halt_code);
    logic [31:0] q;
    rd(preg(PROC_STATUS), q);
    check(q[2:0] == st, $sformatf("STATUS state %0d, expected %0d", q[2:0], st));
    check(q[7:4] == code, $sformatf("STATUS error code 0x%0h, expected 0x%0h", q[7:4], code));
    if (st == PROC_HALTED) begin
      check(q[31:16] == halt_code[15:0],
            $sformatf("halt code 0x%04h, expected 0x%04h", q[31:16], halt_code[15:0]));
    end
  endtask

  task automatic expect_reg(input logic [7:0] off, input logic [31:0] v, input string name);
    logic [31:0] q;
    rd(preg(off), q);
    check(q == v, $sformatf("%s = 0x%08h, expected 0x%08h", name, q, v));
  endtask

  task automatic expect_gpr(input int unsigned r, input logic [31:0] v);
    expect_reg(PROC_GPR0 + 8'(4 * r), v, $sformatf("R%0d", r));
  endtask

  task automatic run_prog(input int unsigned pc, input longint max_cycles);
    load_prog(0);
    start(pc);
    wait_stop(max_cycles);
  endtask

  // ===========================================================================
  // Event monitors
  // ===========================================================================
  int unsigned irq_halt_count;
  int unsigned irq_error_count;
  longint      sync_change_cyc[$];
  logic [3:0]  sync_prev;

  always @(posedge clk) begin
    if (rst_n) begin
      if (irq_halt) irq_halt_count++;
      if (irq_error) irq_error_count++;
      if (sync_out != sync_prev) sync_change_cyc.push_back(cyc);
    end
    sync_prev <= sync_out;
  end

  // TCK shape: high phase is exactly D/2, low phase at least D/2
  int unsigned tck_div_expect;
  longint      tck_rise_cyc;
  longint      tck_fall_cyc;
  int unsigned tck_rises;
  longint      tck_rise_log[$];
  logic        tck_prev;
  bit          tck_check_en;

  always @(posedge clk) begin
    tck_prev <= xtck;
    if (rst_n && tck_check_en) begin
      if (xtck && !tck_prev) begin
        tck_rises++;
        tck_rise_log.push_back(cyc);
        check(cyc - tck_fall_cyc >= longint'(tck_div_expect / 2),
              $sformatf("TCK low for %0d cycles", cyc - tck_fall_cyc));
        tck_rise_cyc <= cyc;
      end
      if (!xtck && tck_prev) begin
        check(cyc - tck_rise_cyc == longint'(tck_div_expect / 2),
              $sformatf("TCK high for %0d cycles, expected %0d", cyc - tck_rise_cyc,
                        tck_div_expect / 2));
        tck_fall_cyc <= cyc;
      end
    end
  end

  // Chain port runs of shift cycles and capture cycles
  int unsigned chain_run[NUM_CHAIN_PORTS];
  int unsigned chain_runs[NUM_CHAIN_PORTS][$];
  int unsigned chain_cap_cycles[NUM_CHAIN_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      if (chain_ce[p] && chain_se[p]) begin
        chain_run[p]++;
      end else begin
        if (chain_run[p] != 0) chain_runs[p].push_back(chain_run[p]);
        chain_run[p] = 0;
      end
      if (chain_ce[p] && !chain_se[p]) chain_cap_cycles[p]++;
      if (rst_n && !chain_ce[p]) check(!chain_se[p] && !chain_si[p], "chain se or si without ce");
    end
  end

  // TRST low time
  longint trst_fall_cyc;
  longint trst_low_cycles;
  always @(posedge clk) begin
    if (rst_n && !xtrst_n && (trst_fall_cyc < 0)) trst_fall_cyc = cyc;
    if (xtrst_n && (trst_fall_cyc >= 0)) begin
      trst_low_cycles = cyc - trst_fall_cyc;
      trst_fall_cyc   = -1;
    end
    if (rst_n && !xtrst_n) check(xtms && !xtck, "TMS low or TCK high during TRST");
  end

  // ===========================================================================
  // Register-bus target model (answers the processor's master port)
  // ===========================================================================
  logic [31:0] slave_mem [64];
  int unsigned poll_counter;
  int unsigned slave_max_delay;
  reg_req_t    slave_log[$];

  initial begin
    bus_grant     = 1'b0;
    bus_rsp_valid = 1'b0;
    bus_rsp       = '0;
    forever begin
      @(posedge clk);
      if (rst_n && bus_valid) begin
        reg_req_t r;
        repeat ($urandom_range(slave_max_delay, 0)) begin
          @(posedge clk);
          check(bus_valid, "o_bus_valid dropped before grant");
        end
        r = bus_req;
        bus_grant <= 1'b1;
        @(posedge clk);
        bus_grant <= 1'b0;
        slave_log.push_back(r);
        repeat ($urandom_range(slave_max_delay, 0)) @(posedge clk);
        bus_rsp_valid <= 1'b1;
        bus_rsp.error <= 1'b0;
        bus_rsp.rdata <= '0;
        if (r.addr[15:8] == 8'h0A) begin
          if (r.write) slave_mem[r.addr[7:2]] = r.wdata;
          else bus_rsp.rdata <= slave_mem[r.addr[7:2]];
        end else if (r.addr == 16'h0C00) begin
          poll_counter++;
          bus_rsp.rdata <= poll_counter;
        end else begin
          bus_rsp.error <= 1'b1;
        end
        @(posedge clk);
        bus_rsp_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Network models
  // ===========================================================================
  int unsigned   ready_pct;
  fetch_desc_t   desc_log[$];
  pkt_req_t      req_log[$];
  logic [31:0]   data_log[$];
  bit            last_log[$];
  int unsigned   tag_loads;
  logic [31:0]   ans_respond_mask;
  logic [31:0]   ans_fail_mask;
  int unsigned   ans_delay;
  bit            nsync_req_seen;

  always @(posedge clk) begin
    desc_ready    <= ($urandom_range(99, 0) < ready_pct);
    inl_req_ready <= ($urandom_range(99, 0) < ready_pct);
    inl_ready     <= ($urandom_range(99, 0) < ready_pct);
    if (rst_n) begin
      if (desc_valid && desc_ready) desc_log.push_back(desc);
      if (inl_req_valid && inl_req_ready) begin
        req_log.push_back(inl_req);
        nsync_req_seen = (inl_req.spec.ptype_sel == PSEL_READ);
      end
      if (inl_valid && inl_ready) begin
        data_log.push_back(inl_data);
        last_log.push_back(inl_last);
        if (nsync_req_seen && (inl_data == 32'(sync_tag))) begin
          fork
            begin
              repeat (ans_delay) @(posedge clk);
              ans_match <= ans_match | ans_respond_mask;
              ans_fail  <= ans_fail | ans_fail_mask;
            end
          join_none
        end
      end
      if (sync_tag_load) begin
        tag_loads++;
        ans_match <= '0;
        ans_fail  <= '0;
      end
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "kd_proc_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "flow";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors           = 0;
    cyc              = 0;
    watchdog_limit   = 2_000_000;
    lock             = 1'b0;
    reg_valid        = 1'b0;
    reg_req          = '0;
    sync_in          = '0;
    fetch_idle       = 1'b1;
    fetch_error      = 1'b0;
    ans_match        = '0;
    ans_fail         = '0;
    ready_pct        = 100;
    ans_respond_mask = '0;
    ans_fail_mask    = '0;
    ans_delay        = 10;
    slave_max_delay  = 3;
    poll_counter     = 0;
    tag_loads        = 0;
    irq_halt_count   = 0;
    irq_error_count  = 0;
    tck_check_en     = 1'b0;
    tck_div_expect   = 8;
    tck_rise_cyc     = 0;
    tck_fall_cyc     = 0;
    tck_rises        = 0;
    trst_fall_cyc    = -1;
    trst_low_cycles  = 0;
    nsync_req_seen   = 0;
    for (int i = 0; i < 64; i++) slave_mem[i] = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // The chain pins hold random values up to the first reset edge, so the
    // chain counts start here
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      chain_run[p]        = 0;
      chain_cap_cycles[p] = 0;
      chain_runs[p].delete();
    end
    g_chain[0].u_chain.shifts   = 0;
    g_chain[1].u_chain.shifts   = 0;
    g_chain[2].u_chain.shifts   = 0;
    g_chain[3].u_chain.shifts   = 0;
    g_chain[0].u_chain.captures = 0;
    g_chain[1].u_chain.captures = 0;
    g_chain[2].u_chain.captures = 0;
    g_chain[3].u_chain.captures = 0;

    case (test_name)
      "flow":         t_flow();
      "loops":        t_loops();
      "calls":        t_calls();
      "illegal":      t_illegal();
      "pc_overflow":  t_pc_overflow();
      "regbus":       t_regbus();
      "sync_wait":    t_sync_wait();
      "ext_div8":     t_ext(8, 5, 0);
      "ext_div256":   t_ext(256, 250, 0);
      "ext_div10":    t_ext(10, 7, 0);
      "ext_early":    t_ext_early();
      "ext_ops":      t_ext_ops();
      "ext_default":  t_ext_default();
      "chain":        t_chain();
      "chain_rate":   t_chain_rate();
      "net":          t_net();
      "nsync":        t_nsync();
      "abort":        t_abort();
      "lock":         t_lock();
      "regs":         t_regs();
      "reset":        t_reset();
      "random_flow":  t_random_flow();
      "abort_more":   t_abort_more();
      "abort_send":   t_abort_send();
      "abort_chunk":  t_abort_chunk();
      default: begin
        $display("FAIL %s (unknown test)", test_name);
        $fatal(1, "unknown test");
      end
    endcase

    repeat (5) @(posedge clk);
    if (errors == 0) begin
      $display("PASS %s (seed %0d, %0d cycles)", test_name, seed, cyc);
    end else begin
      $display("FAIL %s (seed %0d, %0d errors)", test_name, seed, errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
