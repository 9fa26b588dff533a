// =============================================================================
// tb_kd_regbus.sv : unit test of APB slave, register bus and globals
// =============================================================================

`timescale 1ps / 1ps

module tb_kd_regbus;

  import kd_pkg::*;

  // ===========================================================================
  // Parameters and clock
  // ===========================================================================
  localparam int unsigned CLK_PERIOD_PS = 2604;
  localparam int unsigned NBLK          = 11;
  localparam longint      WATCHDOG      = 2_000_000;
  localparam logic [10:0] MFR           = 11'h0A5;
  localparam logic [1:0]  INST          = 2'd1;
  localparam int unsigned BLK_ERR_OFF   = 8'hF0;

  logic clk = 1'b0;
  always #(CLK_PERIOD_PS / 2) clk = !clk;

  int unsigned errors    = 0;
  int unsigned seed      = 1;
  int unsigned rng_state;
  longint      cycles    = 0;
  string       test_name = "setup";

  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%s] %s at %0t", test_name, msg, $time);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("FAIL tb_kd_regbus: watchdog after %0d cycles in %s", cycles, test_name);
      $display("valid %b grant %b psel %b pen %b pready %b blk_valid %b", m_valid, m_grant, psel,
               penable, pready, blk_valid);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                       por_n;
  logic                       rst_n_pin;
  logic                       rst_n;
  logic                       por_rst_n;
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [REG_ADDR_W-1:0]      paddr;
  logic [DATA_W-1:0]          pwdata;
  logic [STRB_W-1:0]          pstrb;
  logic [2:0]                 pprot;
  logic                       pready;
  logic [DATA_W-1:0]          prdata;
  logic                       pslverr;
  logic [NUM_MASTERS-1:0]     m_valid;
  reg_req_t [NUM_MASTERS-1:0] m_req;
  logic [NUM_MASTERS-1:0]     m_grant;
  logic [NUM_MASTERS-1:0]     m_rsp_valid;
  reg_rsp_t                   m_rsp;
  logic [NBLK-1:0]            blk_valid;
  reg_req_t                   blk_req;
  logic [NBLK-1:0]            blk_rsp_valid;
  reg_rsp_t [NBLK-1:0]        blk_rsp;
  logic                       lock;
  logic [IRQ_W-1:0]           irq_event;
  logic                       irq;
  logic                       lc_valid;
  logic                       lc_unlocked;
  logic [NUM_MBIST-1:0]       mbist_done;
  logic [NUM_MBIST-1:0]       mbist_fail;
  logic                       ict_done;
  logic                       ict_fail;
  logic                       fuse_boot_done;
  logic                       fuse_boot_error;
  bist_status_t               bist_status;
  logic [NUM_MASTERS-1:0]     bfm_valid;
  reg_req_t [NUM_MASTERS-1:0] bfm_req;
  logic                       apb_m_valid;
  reg_req_t                   apb_m_req;

  kd_rst_sync u_rst_sync (
    .i_clk   (clk),
    .i_rst_n (rst_n_pin & por_n),
    .o_rst_n (rst_n)
  );

  kd_rst_sync u_por_sync (
    .i_clk   (clk),
    .i_rst_n (por_n),
    .o_rst_n (por_rst_n)
  );

  kd_apb_slave u_apb (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_psel        (psel),
    .i_penable     (penable),
    .i_pwrite      (pwrite),
    .i_paddr       (paddr),
    .i_pwdata      (pwdata),
    .i_pstrb       (pstrb),
    .i_pprot       (pprot),
    .o_pready      (pready),
    .o_prdata      (prdata),
    .o_pslverr     (pslverr),
    .o_m_valid     (apb_m_valid),
    .o_m_req       (apb_m_req),
    .i_m_grant     (m_grant[MASTER_APB]),
    .i_m_rsp_valid (m_rsp_valid[MASTER_APB]),
    .i_m_rsp       (m_rsp)
  );

  always_comb begin
    m_valid = bfm_valid;
    m_req   = bfm_req;
    m_valid[MASTER_APB] = apb_m_valid;
    m_req[MASTER_APB]   = apb_m_req;
  end

  kd_regbus u_bus (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_m_valid       (m_valid),
    .i_m_req         (m_req),
    .o_m_grant       (m_grant),
    .o_m_rsp_valid   (m_rsp_valid),
    .o_m_rsp         (m_rsp),
    .o_blk_valid     (blk_valid),
    .o_blk_req       (blk_req),
    .i_blk_rsp_valid (blk_rsp_valid),
    .i_blk_rsp       (blk_rsp)
  );

  // MFR is the default of MFR_ID and is not passed down, so the same
  // instance also takes the gate-level netlist, which has no parameter
  kd_glb_regs u_glb (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_por_rst_n       (por_rst_n),
    .i_instance        (INST),
    .i_reg_valid       (blk_valid[BLOCK_GLOBAL]),
    .i_reg_req         (blk_req),
    .o_reg_rsp_valid   (blk_rsp_valid[BLOCK_GLOBAL]),
    .o_reg_rsp         (blk_rsp[BLOCK_GLOBAL]),
    .i_irq_event       (irq_event),
    .o_irq             (irq),
    .i_lc_valid        (lc_valid),
    .i_lc_unlocked     (lc_unlocked),
    .o_lock            (lock),
    .i_mbist_done      (mbist_done),
    .i_mbist_fail      (mbist_fail),
    .i_ict_done        (ict_done),
    .i_ict_fail        (ict_fail),
    .i_fuse_boot_done  (fuse_boot_done),
    .i_fuse_boot_error (fuse_boot_error),
    .o_bist_status     (bist_status)
  );

  // ===========================================================================
  // Block models 1 to 9: 60 words, offsets 0xF0 and up answer error
  // ===========================================================================
  logic [DATA_W-1:0] blk_mem [NBLK][64];
  int unsigned       blk_lat_max = 8;

  for (genvar b = 1; b < NBLK; b++) begin : g_blk
    initial begin
      reg_req_t    req;
      int unsigned lat;
      logic        aborted;
      blk_rsp_valid[b] = 1'b0;
      blk_rsp[b]       = '0;
      forever begin
        @(negedge clk);
        if (blk_valid[b] === 1'b1) begin
          req = blk_req;
          if (req.master > MASTER_PROC) fail("block saw a bad master index");
          lat = 1 + rnd(blk_lat_max);
          aborted = 1'b0;
          // A functional reset ends the request at once
          for (int unsigned k = 1; k < lat; k++) begin
            @(negedge clk);
            if (!rst_n) begin
              aborted = 1'b1;
              break;
            end
          end
          if (!aborted) @(negedge clk);
          if (!aborted && rst_n) begin
            blk_rsp[b] = '0;
            if (req.addr[7:0] >= BLK_ERR_OFF) begin
              blk_rsp[b].error = 1'b1;
            end else if (req.write) begin
              for (int k = 0; k < STRB_W; k++) begin
                if (req.wstrb[k]) blk_mem[b][req.addr[7:2]][8*k +: 8] = req.wdata[8*k +: 8];
              end
            end else begin
              blk_rsp[b].rdata = blk_mem[b][req.addr[7:2]];
            end
            blk_rsp_valid[b] = 1'b1;
            @(negedge clk);
            blk_rsp_valid[b] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Reference model, written from the specification
  // ===========================================================================
  logic [DATA_W-1:0] ref_mem [NBLK][64];
  logic              ref_sw_lock;
  logic              ref_fuse_lock;
  logic [IRQ_W-1:0]  ref_irq_status;
  logic [IRQ_W-1:0]  ref_irq_enable;

  function automatic logic [31:0] exp_idcode();
    return {IDCODE_VERSION, IDCODE_PART_HIGH, INST, MFR, 1'b1};
  endfunction

  function automatic logic [15:0] exp_bist();
    logic [15:0] v = '0;
    v[3:0]   = mbist_done;
    v[7:4]   = mbist_done & ~mbist_fail & ~{4{fuse_boot_error}};
    v[8]     = ict_done;
    v[9]     = ict_done & ~ict_fail;
    v[10]    = fuse_boot_done;
    v[11]    = fuse_boot_done & ~fuse_boot_error;
    return v;
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] s);
    return {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
  endfunction

  function automatic reg_rsp_t ref_access(input reg_req_t r);
    reg_rsp_t    rsp;
    logic [7:0]  blk;
    logic [7:0]  off;
    logic        locked;
    logic [31:0] mask;
    rsp    = '{rdata: '0, error: 1'b0};
    blk    = r.addr[15:8];
    off    = r.addr[7:0];
    locked = ref_sw_lock || ref_fuse_lock;
    mask   = strobe_mask(r.wstrb);
    if (blk >= NBLK || r.addr[1:0] != 2'b00) begin
      rsp.error = 1'b1;
    end else if (locked && !(r.addr inside {16'h0000, 16'h0008, 16'h000C})) begin
      rsp.error = 1'b1;
    end else if (blk != 0) begin
      if (off >= BLK_ERR_OFF) rsp.error = 1'b1;
      else if (r.write) ref_mem[blk][off[7:2]] = (ref_mem[blk][off[7:2]] & ~mask) |
                                                  (r.wdata & mask);
      else rsp.rdata = ref_mem[blk][off[7:2]];
    end else begin
      case (off)
        8'h00: if (r.write) rsp.error = 1'b1; else rsp.rdata = exp_idcode();
        8'h04: if (r.write) rsp.error = 1'b1; else rsp.rdata = 32'(INST);
        8'h08: begin
          if (r.write) begin
            if (r.wdata[1] && r.wstrb[0]) ref_sw_lock = 1'b1;
          end else begin
            rsp.rdata = {29'b0, ref_fuse_lock, ref_sw_lock, ref_fuse_lock | ref_sw_lock};
          end
        end
        8'h0C: if (r.write) rsp.error = 1'b1; else rsp.rdata = 32'(exp_bist());
        8'h10: begin
          if (r.write) ref_irq_status &= ~(r.wdata[IRQ_W-1:0] & mask[IRQ_W-1:0]);
          else rsp.rdata = 32'(ref_irq_status);
        end
        8'h14: begin
          if (r.write) ref_irq_enable = (ref_irq_enable & ~mask[IRQ_W-1:0]) |
                                        (r.wdata[IRQ_W-1:0] & mask[IRQ_W-1:0]);
          else rsp.rdata = 32'(ref_irq_enable);
        end
        8'h18: if (r.write) rsp.error = 1'b1; else rsp.rdata = 32'(ref_irq_status);
        default: rsp.error = 1'b1;
      endcase
    end
    if (rsp.error || r.write) rsp.rdata = '0;
    return rsp;
  endfunction

  // ===========================================================================
  // Bus monitor: grants, round-robin order, answers
  // ===========================================================================
  reg_rsp_t    exp_q [NUM_MASTERS][$];
  reg_rsp_t    apb_exp_q [$];
  int unsigned last_grant = NUM_MASTERS - 1;
  int unsigned grants [NUM_MASTERS];
  int unsigned outstanding = 0;
  bit          model_on = 1'b1;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      for (int unsigned m = 0; m < NUM_MASTERS; m++) begin
        if (m_rsp_valid[m]) begin
          reg_rsp_t e;
          if (exp_q[m].size() == 0) begin
            fail($sformatf("answer to master %0d without request", m));
          end else begin
            e = exp_q[m].pop_front();
            if (m_rsp.error !== e.error || (!e.error && m_rsp.rdata !== e.rdata)) begin
              fail($sformatf("master %0d answer err %b rdata %h expected %b %h", m,
                             m_rsp.error, m_rsp.rdata, e.error, e.rdata));
            end
          end
          outstanding--;
        end
      end
      if (m_grant != '0) begin
        int unsigned g;
        int unsigned want;
        reg_req_t    r;
        reg_rsp_t    e;
        g = 0;
        for (int unsigned m = 0; m < NUM_MASTERS; m++) if (m_grant[m]) g = m;
        if (!$onehot(m_grant)) fail("grant not one-hot");
        if (outstanding != 0) fail("grant while a transaction is outstanding");
        want = NUM_MASTERS;
        for (int unsigned k = 1; k <= NUM_MASTERS; k++) begin
          if (want == NUM_MASTERS && m_valid[(last_grant + k) % NUM_MASTERS]) begin
            want = (last_grant + k) % NUM_MASTERS;
          end
        end
        if (g != want) fail($sformatf("round robin granted %0d, expected %0d", g, want));
        last_grant = g;
        grants[g]++;
        r        = m_req[g];
        r.master = reg_master_e'(g);
        e        = ref_access(r);
        exp_q[g].push_back(e);
        if (g == MASTER_APB) apb_exp_q.push_back(e);
        outstanding++;
      end
    end
  end


  // Outside a completing transfer PRDATA and PSLVERR are zero, and o_irq is
  // low in reset
  always @(posedge clk) begin
    if (por_n && !pready && (pslverr !== 1'b0 || prdata !== '0)) begin
      fail($sformatf("PSLVERR %b PRDATA %h while PREADY is low", pslverr, prdata));
    end
    if (por_n && !rst_n && irq !== 1'b0) fail("o_irq high in functional reset");
  end

  // Every block pulse carries the granted master index
  always @(posedge clk) begin
    if (rst_n && model_on && blk_valid != '0) begin
      if (!$onehot(blk_valid)) fail("block pulse not one-hot");
      if (blk_req.master != reg_master_e'(last_grant)) fail("block request master wrong");
    end
    if (!rst_n && pready) fail("PREADY high in reset");
  end

  // ===========================================================================
  // Bus-functional masters
  // ===========================================================================
  function automatic reg_req_t rand_req(input bit allow_lock_write);
    reg_req_t r;
    int unsigned kind;
    r       = '0;
    r.write = rnd(2) == 1;
    kind    = rnd(16);
    if (kind < 5) r.addr = {8'h00, 3'b000, 3'(rnd(8)), 2'b00};
    else if (kind < 14) r.addr = {8'(1 + rnd(9)), 6'(rnd(64)), 2'b00};
    else if (kind < 15) r.addr = {8'(10 + rnd(246)), 6'(rnd(64)), 2'b00};
    else r.addr = {8'(rnd(10)), 6'(rnd(64)), 2'(1 + rnd(3))};
    r.wdata = rnd(32'hFFFF_FFFF);
    r.wstrb = r.write ? 4'(rnd(16)) : 4'h0;
    if (!allow_lock_write && r.write && r.addr == 16'h0008) r.wdata[1] = 1'b0;
    return r;
  endfunction

  task automatic bus_master(input int unsigned m, input int unsigned n, input int unsigned gap);
    reg_req_t r;
    for (int unsigned i = 0; i < n; i++) begin
      // Requests start at a falling edge
      repeat (rnd(gap + 1) + 1) @(negedge clk);
      r = rand_req(1'b0);
      bfm_req[m]   = r;
      bfm_valid[m] = 1'b1;
      #1;
      while (!m_grant[m]) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      bfm_valid[m] = 1'b0;
      bfm_req[m]   = '0;
      while (!m_rsp_valid[m]) @(negedge clk);
      @(negedge clk);
    end
  endtask

  // APB4 transfer; inputs change at the falling edge
  task automatic apb(input logic w, input logic [15:0] a, input logic [31:0] d,
                     input logic [3:0] s, input logic [2:0] prot,
                     output logic [31:0] rdata, output logic err, output int unsigned waits);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = w;
    paddr   = a;
    pwdata  = d;
    pstrb   = w ? s : 4'h0;
    pprot   = prot;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      waits++;
      if (waits > 5000) begin
        $display("FAIL tb_kd_regbus: no PREADY at %h", a);
        $fatal(1, "apb timeout");
      end
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // APB transfer checked against the model
  task automatic apb_checked(input logic w, input logic [15:0] a, input logic [31:0] d,
                             input logic [3:0] s, input logic [2:0] prot,
                             output logic [31:0] rdata, output int unsigned waits);
    logic     err;
    logic     local_err;
    reg_rsp_t e;
    local_err = (a[1:0] != 2'b00) || prot[2];
    apb(w, a, d, s, prot, rdata, err, waits);
    if (local_err) begin
      if (err !== 1'b1 || rdata !== '0) fail($sformatf("APB local error missing at %h", a));
      if (waits != 0) fail($sformatf("local error with %0d wait states", waits));
    end else if (apb_exp_q.size() == 0) begin
      fail("APB transfer without bus grant");
    end else begin
      e = apb_exp_q.pop_front();
      if (err !== e.error || rdata !== (w ? 32'h0 : e.rdata)) begin
        fail($sformatf("APB %s %h: err %b rdata %h, expected %b %h", w ? "write" : "read", a,
                       err, rdata, e.error, e.rdata));
      end
    end
  endtask

  task automatic apb_master(input int unsigned n, input int unsigned gap);
    reg_req_t    r;
    logic [31:0] rdata;
    int unsigned waits;
    logic [2:0]  prot;
    for (int unsigned i = 0; i < n; i++) begin
      repeat (rnd(gap + 1)) @(negedge clk);
      r = rand_req(1'b0);
      if (rnd(16) == 0) r.addr[1:0] = 2'(1 + rnd(3));
      prot = (rnd(20) == 0) ? 3'b100 : 3'(rnd(4));
      apb_checked(r.write, r.addr, r.wdata, r.wstrb, prot, rdata, waits);
    end
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] v);
    int unsigned waits;
    apb_checked(1'b0, a, '0, 4'h0, 3'b000, v, waits);
  endtask

  task automatic wr(input logic [15:0] a, input logic [31:0] v, input logic [3:0] s = 4'hF);
    logic [31:0] unused;
    int unsigned waits;
    apb_checked(1'b1, a, v, s, 3'b000, unused, waits);
  endtask

  task automatic expect_rd(input logic [15:0] a, input logic [31:0] v, input string what);
    logic [31:0] got;
    rd(a, got);
    if (got !== v) fail($sformatf("%s: read %h at %h, expected %h", what, got, a, v));
  endtask

  task automatic wait_clk(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  logic lc_first;

  task automatic lc_result(input logic unlocked);
    @(negedge clk);
    lc_valid    = 1'b1;
    lc_unlocked = unlocked;
    @(negedge clk);
    lc_valid    = 1'b0;
    lc_unlocked = 1'b0;
    // The model follows the rule of section 8.1
    if (!unlocked) ref_fuse_lock = 1'b1;
    else if (lc_first) ref_fuse_lock = 1'b0;
    lc_first = 1'b0;
    wait_clk(2);
  endtask

  task automatic power_on();
    por_n     = 1'b0;
    rst_n_pin = 1'b0;
    wait_clk(5);
    for (int b = 0; b < NBLK; b++) foreach (ref_mem[b][i]) ref_mem[b][i] = blk_mem[b][i];
    ref_sw_lock    = 1'b0;
    ref_fuse_lock  = 1'b1;
    ref_irq_status = '0;
    ref_irq_enable = '0;
    lc_first       = 1'b1;
    foreach (exp_q[m]) exp_q[m].delete();
    apb_exp_q.delete();
    outstanding = 0;
    last_grant  = NUM_MASTERS - 1;
    por_n     = 1'b1;
    rst_n_pin = 1'b1;
    wait_clk(4);
  endtask

  task automatic func_reset();
    @(negedge clk);
    rst_n_pin = 1'b0;
    wait_clk(4);
    ref_irq_status = '0;
    ref_irq_enable = '0;
    foreach (exp_q[m]) exp_q[m].delete();
    apb_exp_q.delete();
    outstanding = 0;
    last_grant  = NUM_MASTERS - 1;
    @(negedge clk);
    rst_n_pin = 1'b1;
    wait_clk(4);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic t_power_on_lock();
    test_name = "power_on_lock";
    expect_rd(16'h0008, 32'h5, "LOCK after POR");
    expect_rd(16'h0000, exp_idcode(), "ID while locked");
    expect_rd(16'h000C, 32'(exp_bist()), "BIST_PASS while locked");
    expect_rd(16'h0004, 32'h0, "INSTANCE refused while locked");
    expect_rd(16'h0310, 32'h0, "NET refused while locked");
    wr(16'h0014, 32'h7FFF);
    lc_result(1'b1);
    expect_rd(16'h0008, 32'h0, "LOCK after unlocked lifecycle");
    expect_rd(16'h0004, 32'(INST), "INSTANCE");
    expect_rd(16'h0014, 32'h0, "IRQ_ENABLE write refused while locked");
  endtask

  task automatic t_wait_states();
    logic [31:0] v;
    int unsigned waits;
    test_name = "apb_wait_states";
    apb_checked(1'b0, 16'h0000, '0, 4'h0, 3'b000, v, waits);
    if (waits != 5) fail($sformatf("GLOBAL read with %0d wait states, expected 5", waits));
    apb_checked(1'b0, 16'h0C00, '0, 4'h0, 3'b000, v, waits);
    if (waits != 3) fail($sformatf("unmapped read with %0d wait states, expected 3", waits));
    apb_checked(1'b0, 16'h0002, '0, 4'h0, 3'b000, v, waits);
    if (waits != 0) fail($sformatf("misaligned read with %0d wait states, expected 0", waits));
    apb_checked(1'b0, 16'h0000, '0, 4'h0, 3'b100, v, waits);
    if (waits != 0) fail($sformatf("PPROT[2] read with %0d wait states, expected 0", waits));
    blk_lat_max = 1;
    apb_checked(1'b1, 16'h0104, 32'h1234_5678, 4'hF, 3'b000, v, waits);
    if (waits != 5) fail($sformatf("block write with %0d wait states, expected 5", waits));
    blk_lat_max = 8;
    $display("apb_wait_states: global 5, refused by bus 3, refused locally 0");
  endtask

  task automatic t_errors();
    test_name = "apb_errors";
    // Each answers PSLVERR through the model
    expect_rd(16'h0B00, 32'h0, "unmapped block");
    expect_rd(16'hFF00, 32'h0, "unmapped block FF");
    expect_rd(16'h0020, 32'h0, "unmapped global offset");
    expect_rd(16'h01F4, 32'h0, "block error offset");
    expect_rd(16'h0001, 32'h0, "misaligned");
    wr(16'h0000, 32'h1);
    wr(16'h0018, 32'h1);
    wr(16'h000C, 32'h1);
    begin
      logic [31:0] v;
      int unsigned waits;
      apb_checked(1'b0, 16'h0004, '0, 4'h0, 3'b101, v, waits);
      apb_checked(1'b0, 16'h0004, '0, 4'h0, 3'b011, v, waits);
    end
  endtask

  task automatic t_traffic();
    test_name = "contention";
    foreach (grants[m]) grants[m] = 0;
    fork
      apb_master(300, 3);
      bus_master(MASTER_TAP, 300, 2);
      bus_master(MASTER_PROC, 300, 2);
    join
    wait_clk(50);
    foreach (exp_q[m]) if (exp_q[m].size() != 0) fail($sformatf("master %0d unanswered", m));
    if (grants[MASTER_TAP] != 300 || grants[MASTER_PROC] != 300) fail("grant counts wrong");
    $display("contention: grants APB %0d TAP %0d PROC %0d", grants[0], grants[1], grants[2]);
  endtask

  task automatic t_round_robin();
    test_name = "round_robin";
    // Masters 1 and 2 request back to back; APB requests alongside
    fork
      bus_master(MASTER_TAP, 20, 0);
      bus_master(MASTER_PROC, 20, 0);
      begin
        logic [31:0] v;
        repeat (20) rd(16'h0104, v);
      end
    join
    wait_clk(20);
  endtask

  task automatic t_irq();
    test_name = "irq";
    wr(16'h0010, 32'h7FFF);
    wr(16'h0014, 32'h0);
    // An event sets its bit
    @(negedge clk);
    irq_event = 15'h0011;
    @(negedge clk);
    irq_event = '0;
    ref_irq_status |= 15'h0011;
    expect_rd(16'h0010, 32'h11, "IRQ_STATUS after events");
    expect_rd(16'h0018, 32'h11, "IRQ_RAW after events");
    if (irq !== 1'b0) fail("o_irq without enable");
    wr(16'h0014, 32'h0010);
    wait_clk(2);
    if (irq !== 1'b1) fail("o_irq not raised");
    // Clear of bit 4 and event on bit 4 in the same cycle: the event wins
    fork
      wr(16'h0010, 32'h0011);
      begin
        @(negedge clk);
        while (!(blk_valid[BLOCK_GLOBAL] && blk_req.write)) @(negedge clk);
        irq_event = 15'h0010;
        @(negedge clk);
        irq_event = '0;
      end
    join
    ref_irq_status = 15'h0010;
    expect_rd(16'h0010, 32'h10, "event wins over clear");
    wait_clk(2);
    if (irq !== 1'b1) fail("o_irq dropped by a lost clear");
    wr(16'h0010, 32'h0010, 4'h0);
    expect_rd(16'h0010, 32'h10, "clear with strobe 0 ignored");
    wr(16'h0010, 32'h0010);
    wait_clk(2);
    if (irq !== 1'b0) fail("o_irq after clear");
    // Strobed enable write
    wr(16'h0014, 32'hFFFF_FF00, 4'b0010);
    expect_rd(16'h0014, 32'hFF10 & ((32'h1 << IRQ_W) - 1), "IRQ_ENABLE byte 1");
    @(negedge clk);
    irq_event = 15'h4000;
    @(negedge clk);
    irq_event = '0;
    ref_irq_status |= 15'h4000;
    wait_clk(3);
    if (irq !== 1'b1) fail("o_irq for bit 14");
  endtask

  // TAP view of the BIST status: the TAP synchronizes each bit on its own
  // with less than one cycle of skew, so a done bit that reads 1 must have a
  // pass bit that holds in the cycle before and the cycle after
  logic [15:0] tap_view_q [3];
  int unsigned tap_view_n = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_view_n = 0;
    end else begin
      tap_view_q[2] = tap_view_q[1];
      tap_view_q[1] = tap_view_q[0];
      tap_view_q[0] = bist_status;
      if (tap_view_n < 3) tap_view_n++;
      if (tap_view_n == 3) begin
        for (int i = 0; i < NUM_MBIST + 2; i++) begin
          int unsigned d;
          int unsigned p;
          d = (i < NUM_MBIST) ? i : (i == NUM_MBIST) ? 8 : 10;
          p = (i < NUM_MBIST) ? i + 4 : d + 1;
          if (tap_view_q[1][d] && ((tap_view_q[2][p] !== tap_view_q[1][p])
                                   || (tap_view_q[0][p] !== tap_view_q[1][p]))) begin
            fail($sformatf("o_bist_status pair %0d: done 1 beside a pass bit that changes", i));
          end
        end
      end
    end
  end

  task automatic t_bist_pass();
    test_name = "bist_pass";
    for (int i = 0; i < 30; i++) begin
      @(negedge clk);
      {mbist_done, mbist_fail, ict_done, ict_fail, fuse_boot_done, fuse_boot_error} =
        12'(rnd(4096));
      wait_clk(4);
      if (bist_status !== exp_bist()) fail($sformatf("o_bist_status %h expected %h",
                                                     bist_status, exp_bist()));
      expect_rd(16'h000C, 32'(exp_bist()), "BIST_PASS");
    end

    // Runs that end and restart within a few cycles
    for (int i = 0; i < 200; i++) begin
      @(negedge clk);
      {mbist_done, mbist_fail, ict_done, ict_fail, fuse_boot_done, fuse_boot_error} =
        12'(rnd(4096));
      wait_clk(rnd(3));
    end
    wait_clk(4);
    if (bist_status !== exp_bist()) fail($sformatf("o_bist_status %h expected %h",
                                                   bist_status, exp_bist()));
  endtask

  task automatic t_lock_and_reset();
    test_name = "lock_reset";
    // A write to LOCK with strobe 0 does not lock
    wr(16'h0008, 32'h2, 4'b1110);
    expect_rd(16'h0008, 32'h0, "LOCK with strobe 0");
    wr(16'h0008, 32'h2);
    expect_rd(16'h0008, 32'h3, "software lock set");
    wait_clk(2);
    if (irq !== 1'b0) fail("o_irq not masked by lock");
    expect_rd(16'h0010, 32'h0, "IRQ_STATUS refused while locked");
    expect_rd(16'h0104, 32'h0, "PROC block refused while locked");
    expect_rd(16'h000C, 32'(exp_bist()), "BIST_PASS while locked");
    // Random traffic while locked
    fork
      apb_master(60, 2);
      bus_master(MASTER_TAP, 60, 2);
      bus_master(MASTER_PROC, 60, 2);
    join
    // Lock survives functional reset
    func_reset();
    expect_rd(16'h0008, 32'h3, "LOCK after functional reset");
    if (lock !== 1'b1) fail("o_lock dropped by functional reset");
    // Only POR clears it
    power_on();
    expect_rd(16'h0008, 32'h5, "LOCK after second POR");
    lc_result(1'b1);
    expect_rd(16'h0008, 32'h0, "unlocked again");
    // A lifecycle result after functional reset can set but never clear
    func_reset();
    expect_rd(16'h0008, 32'h0, "LOCK unlocked after functional reset");
    lc_result(1'b1);
    expect_rd(16'h0008, 32'h0, "unlocked result after reset");
    lc_result(1'b0);
    expect_rd(16'h0008, 32'h5, "locked result sets fuse lock");
    lc_result(1'b1);
    expect_rd(16'h0008, 32'h5, "later unlocked result does not clear");
    power_on();
    lc_result(1'b0);
    expect_rd(16'h0008, 32'h5, "first result locked");
    lc_result(1'b1);
    expect_rd(16'h0008, 32'h5, "second result cannot clear");
  endtask

  task automatic t_apb_reset();
    logic [31:0] v;
    logic        err;
    int unsigned waits;
    test_name = "apb_reset";
    power_on();
    lc_result(1'b1);
    // Functional reset during an access phase: PREADY stays low, the transfer completes after
    model_on = 1'b0;
    blk_lat_max = 40;
    fork
      apb(1'b0, 16'h0204, '0, 4'h0, 3'b000, v, err, waits);
      begin
        wait_clk(6);
        @(negedge clk);
        rst_n_pin = 1'b0;
        wait_clk(10);
        if (pready !== 1'b0) fail("PREADY during functional reset");
        @(negedge clk);
        rst_n_pin = 1'b1;
      end
    join
    if (err !== 1'b0 || v !== blk_mem[2][1]) fail("transfer across functional reset wrong");
    blk_lat_max = 8;
    foreach (exp_q[m]) exp_q[m].delete();
    apb_exp_q.delete();
    outstanding = 0;
    last_grant  = NUM_MASTERS - 1;
    wait_clk(2);
    model_on = 1'b1;
    // An access in the first cycle after reset ends
    @(negedge clk);
    rst_n_pin = 1'b0;
    ref_irq_status = '0;
    ref_irq_enable = '0;
    wait_clk(3);
    @(negedge clk);
    rst_n_pin = 1'b1;
    @(posedge u_rst_sync.o_rst_n);
    #1;
    expect_rd(16'h0000, exp_idcode(), "access right after reset");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed * 32'h9E37_79B9 + 1;
    $display("tb_kd_regbus: seed %0d", seed);
    psel            = 1'b0;
    penable         = 1'b0;
    pwrite          = 1'b0;
    paddr           = '0;
    pwdata          = '0;
    pstrb           = '0;
    pprot           = '0;
    bfm_valid       = '0;
    bfm_req         = '0;
    irq_event       = '0;
    lc_valid        = 1'b0;
    lc_unlocked     = 1'b0;
    mbist_done      = 4'b0101;
    mbist_fail      = 4'b0001;
    ict_done        = 1'b1;
    ict_fail        = 1'b0;
    fuse_boot_done  = 1'b1;
    fuse_boot_error = 1'b0;
    for (int b = 0; b < NBLK; b++) foreach (blk_mem[b][i]) blk_mem[b][i] = {8'(b), 24'(i * 3)};
    power_on();
    t_power_on_lock();
    t_wait_states();
    t_errors();
    t_traffic();
    t_round_robin();
    t_irq();
    t_bist_pass();
    t_lock_and_reset();
    t_apb_reset();
    if (errors == 0) begin
      $display("PASS tb_kd_regbus seed %0d", seed);
    end else begin
      $display("FAIL tb_kd_regbus seed %0d: %0d errors", seed, errors);
    end
    $finish;
  end

endmodule
