// =============================================================================
// tb_kd_tap.sv : unit test of kd_tap and kd_tap_bridge
// =============================================================================

`timescale 1ps / 1ps

module tb_kd_tap;

  import kd_pkg::*;

  // ===========================================================================
  // Parameters and clocks
  // ===========================================================================
  localparam int unsigned CLK_PERIOD_PS = 2604;
  localparam int unsigned N_BSR         = 6;
  localparam longint     WATCHDOG      = 3_000_000;
  localparam logic [10:0] MFR           = 11'h123;
  localparam logic [1:0]  INST          = 2'd2;

  logic clk = 1'b0;
  always #(CLK_PERIOD_PS / 2) clk = !clk;

  int unsigned tck_half_ps = 10417;
  int unsigned errors      = 0;
  int unsigned seed        = 1;
  int unsigned rng_state;
  longint      cycles      = 0;
  string       test_name   = "setup";

  // Seeded generator, independent of the simulator's own
  function automatic int unsigned rnd(input int unsigned range);
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return (range == 0) ? 0 : rng_state % range;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $display("ERROR [%s] %s at %0t (cycle %0d)", test_name, msg, $time, cycles);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $display("FAIL tb_kd_tap: watchdog after %0d cycles in %s", cycles, test_name);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic               por_n;
  logic               rst_n_pin;
  logic               trst_n;
  logic               tck;
  logic               tms;
  logic               tdi;
  logic               tdo;
  logic               tdo_en;
  logic               bsr_capture;
  logic               bsr_shift;
  logic               bsr_update;
  logic               bsr_mode;
  logic               bsr_highz;
  logic               bsr_tdi;
  logic               bsr_tdo;
  logic               lock_r;
  bist_status_t       bist_r;
  logic               req_tgl;
  logic [REGACC_W-1:0] req_word;
  logic               ack_tgl;
  reg_rsp_t           ack_rsp;
  logic               rst_n;
  logic               m_valid;
  reg_req_t           m_req;
  logic               m_grant;
  logic               m_rsp_valid;
  reg_rsp_t           m_rsp;

  kd_rst_sync u_rst_sync (
    .i_clk   (clk),
    .i_rst_n (rst_n_pin & por_n),
    .o_rst_n (rst_n)
  );

  // The crossing build simulates a Yosys netlist of kd_tap elaborated with
  // MFR_ID = MFR, whose flops take D at a random time in their window
`ifdef KD_TAP_NETLIST
  kd_tap u_tap (
`else
  kd_tap #(
    .MFR_ID (MFR)
  ) u_tap (
`endif
    .i_tck         (tck),
    .i_trst_n      (trst_n),
    .i_por_n       (por_n),
    .i_rst_n       (rst_n_pin),
    .i_instance    (INST),
    .i_tms         (tms),
    .i_tdi         (tdi),
    .o_tdo         (tdo),
    .o_tdo_en      (tdo_en),
    .o_bsr_capture (bsr_capture),
    .o_bsr_shift   (bsr_shift),
    .o_bsr_update  (bsr_update),
    .o_bsr_mode    (bsr_mode),
    .o_bsr_highz   (bsr_highz),
    .o_bsr_tdi     (bsr_tdi),
    .i_bsr_tdo     (bsr_tdo),
    .i_lock        (lock_r),
    .i_bist_status (bist_r),
    .o_req_tgl     (req_tgl),
    .o_req_word    (req_word),
    .i_ack_tgl     (ack_tgl),
    .i_ack_rsp     (ack_rsp)
  );

  kd_tap_bridge u_bridge (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_req_tgl     (req_tgl),
    .i_req_word    (req_word),
    .o_ack_tgl     (ack_tgl),
    .o_ack_rsp     (ack_rsp),
    .o_m_valid     (m_valid),
    .o_m_req       (m_req),
    .i_m_grant     (m_grant),
    .i_m_rsp_valid (m_rsp_valid),
    .i_m_rsp       (m_rsp)
  );

  // ===========================================================================
  // Boundary register model (pad ring)
  // ===========================================================================
  logic [N_BSR-1:0] bsr_sr;
  logic [N_BSR-1:0] bsr_upd;
  logic [N_BSR-1:0] bsr_pins = 6'b101101;
  int unsigned      bsr_updates  = 0;
  int unsigned      bsr_captures = 0;

  always @(posedge tck) begin
    if (bsr_capture) begin
      bsr_sr <= bsr_pins;
      bsr_captures++;
    end else if (bsr_shift) begin
      bsr_sr <= {bsr_tdi, bsr_sr[N_BSR-1:1]};
    end
  end

  // Update stage loads at the falling edge in Update-DR
  always @(negedge tck) begin
    if (bsr_update) begin
      bsr_upd <= bsr_sr;
      bsr_updates++;
    end
  end
  assign bsr_tdo = bsr_sr[0];

  // ===========================================================================
  // Register-bus target model
  // ===========================================================================
  typedef struct {
    logic                  write;
    logic [REG_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]     wdata;
  } access_t;

  // Answers as the target gave them, with their time
  typedef struct {
    access_t           a;
    logic              error;
    logic [DATA_W-1:0] rdata;
    longint            t;
  } answer_t;

  logic [DATA_W-1:0] mem [256];
  access_t           seen [$];
  answer_t           answered [$];
  int unsigned       grant_max = 3;
  int unsigned       rsp_min   = 1;
  int unsigned       rsp_max   = 6;

  // Addresses in blocks 0xF0 and above answer error
  function automatic logic addr_err(input logic [REG_ADDR_W-1:0] a);
    return a[15:12] == 4'hF;
  endfunction

  initial begin
    reg_req_t    req;
    int unsigned d;
    logic        aborted;
    m_grant     = 1'b0;
    m_rsp_valid = 1'b0;
    m_rsp       = '0;
    foreach (mem[i]) mem[i] = 32'hA000_0000 + i;
    forever begin
      @(negedge clk);
      if (m_valid === 1'b1 && rst_n) begin
        d = rnd(grant_max + 1);
        repeat (d) @(negedge clk);
        // A functional reset may take the request back before the grant
        if (m_valid !== 1'b1 || !rst_n) continue;
        req     = m_req;
        m_grant = 1'b1;
        @(negedge clk);
        m_grant = 1'b0;
        if (req.master != MASTER_TAP) fail("bridge request not from MASTER_TAP");
        if (req.write && req.wstrb != 4'hF) fail("bridge wstrb not all ones");
        seen.push_back('{req.write, req.addr, req.wdata});
        d = rsp_min + rnd(rsp_max - rsp_min + 1);
        aborted = 1'b0;
        repeat (d - 1) begin
          @(negedge clk);
          if (!rst_n) aborted = 1'b1;
        end
        if (aborted || !rst_n) continue;
        m_rsp.error = addr_err(req.addr);
        m_rsp.rdata = 32'hDEAD_0000;
        if (!m_rsp.error) begin
          if (req.write) mem[req.addr[9:2]] = req.wdata;
          else m_rsp.rdata = mem[req.addr[9:2]];
        end
        answered.push_back('{'{req.write, req.addr, req.wdata}, m_rsp.error, m_rsp.rdata, $time});
        m_rsp_valid = 1'b1;
        @(negedge clk);
        m_rsp_valid = 1'b0;
      end
    end
  end

  // ===========================================================================
  // JTAG driver and reference state machine
  // ===========================================================================
  tap_state_e ref_state = TAP_TEST_LOGIC_RESET;
  tap_state_e dut_state;

  // Written from IEEE 1149.1, independent of the RTL package
  function automatic tap_state_e ref_next(input tap_state_e s, input logic m);
    case (s)
      TAP_TEST_LOGIC_RESET: return m ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    return m ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   return m ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return m ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return m ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return m ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return m ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return m ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return m ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   return m ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return m ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return m ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return m ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return m ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return m ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        return m ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  function automatic logic in_shift(input tap_state_e s);
    return (s == TAP_SHIFT_DR) || (s == TAP_SHIFT_IR);
  endfunction

  // ===========================================================================
  // Events placed just before a TCK edge
  // ===========================================================================
  // An armed event fires inj_ps before the rising or falling edge made by
  // call inj_call of clock(), counted by tck_calls
  typedef enum int unsigned {
    INJ_NONE,
    INJ_TRST,
    INJ_FUNC,
    INJ_BIST
  } inj_kind_e;

  inj_kind_e    inj_kind     = INJ_NONE;
  longint       inj_call     = 0;
  logic         inj_fall     = 1'b0;
  int unsigned  inj_ps       = 0;
  bist_status_t inj_bist     = '0;
  longint       tck_calls    = 0;
  longint       capture_time = 0;

  task automatic half_period(input logic falling, input int unsigned ps);
    if (inj_kind != INJ_NONE && inj_call == tck_calls && inj_fall == falling && inj_ps < ps) begin
      #(ps - inj_ps);
      case (inj_kind)
        INJ_TRST: begin
          trst_n    = 1'b0;
          ref_state = TAP_TEST_LOGIC_RESET;
        end
        INJ_FUNC: rst_n_pin = 1'b0;
        INJ_BIST: bist_r = inj_bist;
        default:  ;
      endcase
      inj_kind = INJ_NONE;
      #(inj_ps);
    end else begin
      #(ps);
    end
  endtask

  // TCK is low between cycles; TMS and TDI change while it is low
  task automatic clock(input logic m, input logic d, output logic q);
    tck_calls++;
    tms = m;
    tdi = d;
    half_period(1'b0, tck_half_ps);
    q = tdo;
    if (tdo_en !== in_shift(ref_state)) fail($sformatf("tdo_en %b in %s", tdo_en, ref_state.name()));
    if (!in_shift(ref_state) && tdo !== 1'b0) fail("tdo not 0 outside shift");
    tck = 1'b1;
    if (ref_state == TAP_CAPTURE_DR) capture_time = $time;
    // The TAP stays in Test-Logic-Reset while TRST is low
    ref_state = (trst_n === 1'b0) ? TAP_TEST_LOGIC_RESET : ref_next(ref_state, m);
    #1;
    dut_state = tap_state_e'(u_tap.state_r);
    if (dut_state !== ref_state) fail($sformatf("state %s expected %s", dut_state.name(),
                                                ref_state.name()));
    half_period(1'b1, tck_half_ps - 1);
    tck = 1'b0;
  endtask

  task automatic clocks(input logic m, input int unsigned n);
    logic q;
    repeat (n) clock(m, 1'b0, q);
  endtask

  task automatic tlr();
    clocks(1'b1, 5);
    if (ref_state != TAP_TEST_LOGIC_RESET) fail("TLR not reached");
  endtask

  task automatic to_idle();
    logic q;
    if (ref_state != TAP_RUN_TEST_IDLE) begin
      tlr();
      clock(1'b0, 1'b0, q);
    end
  endtask

  task automatic idle(input int unsigned n);
    to_idle();
    clocks(1'b0, n);
  endtask

  task automatic shift(input int unsigned n, input logic [127:0] din, output logic [127:0] dout);
    logic q;
    dout = '0;
    for (int unsigned i = 0; i < n; i++) begin
      clock(i == n - 1, din[i], q);
      dout[i] = q;
    end
  endtask

  task automatic ir_scan(input logic [IR_W-1:0] code, output logic [IR_W-1:0] cap);
    logic        q;
    logic [127:0] dout;
    to_idle();
    clock(1'b1, 1'b0, q);
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
    clock(1'b0, 1'b0, q);
    shift(IR_W, 128'(code), dout);
    cap = dout[IR_W-1:0];
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
  endtask

  task automatic ir_load(input logic [IR_W-1:0] code);
    logic [IR_W-1:0] cap;
    ir_scan(code, cap);
    if (cap !== IR_CAPTURE_VALUE) fail($sformatf("IR capture %b", cap));
  endtask

  task automatic dr_scan(input int unsigned n, input logic [127:0] din, output logic [127:0] dout);
    logic q;
    to_idle();
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
    clock(1'b0, 1'b0, q);
    shift(n, din, dout);
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
  endtask

  // DR length: shift a marker through and find it
  task automatic dr_length(output int unsigned len);
    logic [127:0] din;
    logic [127:0] dout;
    logic [15:0] marker = 16'hC3A5;
    din = 128'(marker);
    len = 999;
    dr_scan(120, din, dout);
    for (int unsigned k = 0; k < 100; k++) begin
      if (dout[k +: 16] == marker && (dout[119:0] >> (k + 16)) == '0) begin
        len = k;
        break;
      end
    end
  endtask

  // ===========================================================================
  // REGACC helpers and reference view
  // ===========================================================================
  function automatic logic [127:0] regacc_cmd(input logic w, input logic [15:0] a,
                                              input logic [31:0] d);
    logic [127:0] v = '0;
    v[REGACC_WRITE_BIT] = w;
    v[REGACC_ADDR_LSB +: 16] = a;
    v[REGACC_DATA_LSB +: 32] = d;
    return v;
  endfunction

  // Bit 3 is busy, bits 16:4 zero
  typedef struct {
    logic        done;
    logic        error;
    logic        overrun;
    logic        busy;
    logic [12:0] zero;
    logic [31:0] rdata;
  } cap_t;

  function automatic cap_t unpack(input logic [127:0] v);
    cap_t c;
    c.done    = v[REGACC_DONE_BIT];
    c.error   = v[REGACC_ERROR_BIT];
    c.overrun = v[REGACC_OVERRUN_BIT];
    c.busy    = v[3];
    c.zero    = v[16:4];
    c.rdata   = v[REGACC_DATA_LSB +: 32];
    return c;
  endfunction

  task automatic regacc(input logic w, input logic [15:0] a, input logic [31:0] d,
                        output cap_t c);
    logic [127:0] dout;
    dr_scan(REGACC_W, regacc_cmd(w, a, d), dout);
    c = unpack(dout);
    if (c.zero !== '0) fail("REGACC zero field not zero");
  endtask

  task automatic expect_cap(input cap_t c, input logic done, input logic err,
                            input logic ovr, input logic busy, input logic [31:0] rdata,
                            input string what);
    if (c.done !== done || c.error !== err || c.overrun !== ovr || c.busy !== busy ||
        (done && c.rdata !== rdata)) begin
      fail($sformatf("%s: capture done %b err %b ovr %b busy %b rdata %h, expected %b %b %b %b %h",
                     what, c.done, c.error, c.overrun, c.busy, c.rdata, done, err, ovr, busy,
                     rdata));
    end
  endtask

  task automatic wait_clk(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  function automatic logic [31:0] exp_idcode();
    return {IDCODE_VERSION, IDCODE_PART_HIGH, INST, MFR, 1'b1};
  endfunction

  task automatic t_reset_idcode();
    logic [127:0] dout;
    test_name = "reset_idcode";
    // IDCODE after power-on
    dr_scan(32, '0, dout);
    if (dout[31:0] !== exp_idcode()) fail($sformatf("IDCODE %h after POR", dout[31:0]));
    // IDCODE after TRST, TCK stopped
    ir_load(IR_BYPASS);
    trst_n = 1'b0;
    #(3 * tck_half_ps);
    if (u_tap.state_r !== TAP_TEST_LOGIC_RESET) fail("TRST did not reset state");
    trst_n = 1'b1;
    ref_state = TAP_TEST_LOGIC_RESET;
    #(tck_half_ps);
    clocks(1'b1, 2);
    dr_scan(32, '0, dout);
    if (dout[31:0] !== exp_idcode()) fail($sformatf("IDCODE %h after TRST", dout[31:0]));
    // IDCODE after TMS reset
    ir_load(IR_BYPASS);
    tlr();
    dr_scan(32, '0, dout);
    if (dout[31:0] !== exp_idcode()) fail($sformatf("IDCODE %h after TLR", dout[31:0]));
  endtask

  task automatic t_fsm_walk();
    logic        q;
    logic        walk [19] = '{0, 1, 0, 0, 1, 0, 1, 1, 1, 1, 0, 0, 1, 0, 1, 1, 1, 1, 1};
    bit          visited [16];
    int unsigned caps_before;
    int unsigned upds_before;
    test_name = "fsm_walk";
    tlr();
    visited[ref_state] = 1'b1;
    for (int i = 0; i < 19; i++) begin
      clock(walk[i], 1'b0, q);
      visited[ref_state] = 1'b1;
    end
    foreach (visited[s]) if (!visited[s]) fail($sformatf("state %0h not visited", s));
    // Boundary strobes follow the state under SAMPLE
    ir_load(IR_SAMPLE);
    caps_before = bsr_captures;
    upds_before = bsr_updates;
    for (int i = 0; i < 400; i++) begin
      logic m;
      m = rnd(3) == 0;
      // Stay on the DR side so SAMPLE remains the instruction
      if (ref_state == TAP_SELECT_DR_SCAN) m = 1'b0;
      clock(m, rnd(2) == 1, q);
      #1;
      if (bsr_capture !== (ref_state == TAP_CAPTURE_DR) ||
          bsr_shift !== (ref_state == TAP_SHIFT_DR) ||
          bsr_update !== (ref_state == TAP_UPDATE_DR)) begin
        fail($sformatf("boundary strobes wrong in %s", ref_state.name()));
      end
    end
    if (bsr_captures == caps_before) fail("no boundary capture seen in walk");
    // Random walk with state check in every cycle
    for (int i = 0; i < 2000; i++) clock(rnd(2) == 1, rnd(2) == 1, q);
    tlr();
  endtask

  task automatic t_ir_capture();
    logic        q;
    logic [127:0] dout;
    test_name = "ir_capture";
    to_idle();
    clock(1'b1, 1'b0, q);
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
    clock(1'b0, 1'b0, q);
    // 12 bits: five captured, then the first seven shifted in
    shift(12, 128'b1011_0011_1010, dout);
    clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
    if (dout[4:0] !== IR_CAPTURE_VALUE) fail($sformatf("IR capture %b", dout[4:0]));
    if (dout[11:5] !== 7'b0111010) fail($sformatf("IR shift path %b", dout[11:5]));
    if (u_tap.ir_r !== 5'b10110) fail($sformatf("IR holds %b", u_tap.ir_r));
  endtask

  task automatic t_bypass();
    logic [127:0] din;
    logic [127:0] dout;
    logic [IR_W-1:0] codes [3] = '{IR_BYPASS, 5'h15, 5'h0B};
    test_name = "bypass";
    foreach (codes[i]) begin
      ir_load(codes[i]);
      din = {32'(rnd(32'hFFFF_FFFF)), 32'(rnd(32'hFFFF_FFFF)), 32'(rnd(32'hFFFF_FFFF)),
             32'(rnd(32'hFFFF_FFFF))};
      dr_scan(40, din, dout);
      if (dout[0] !== 1'b0) fail("BYPASS capture not 0");
      if (dout[39:1] !== din[38:0]) fail($sformatf("BYPASS path wrong for code %h", codes[i]));
    end
  endtask

  task automatic t_decode(input logic locked);
    int unsigned len;
    int unsigned exp_len;
    logic        exp_mode;
    logic        exp_highz;
    int unsigned upd_before;
    logic [127:0] dout;
    logic [IR_W-1:0] codes [9] = '{IR_EXTEST, IR_SAMPLE, IR_IDCODE, IR_CLAMP, IR_HIGHZ,
                                   IR_REGACC, IR_BIST_STATUS, IR_BYPASS, 5'h11};
    int unsigned n_before;
    test_name = locked ? "locked_decode" : "decode";
    n_before  = seen.size();
    foreach (codes[i]) begin
      ir_load(codes[i]);
      case (codes[i])
        IR_EXTEST, IR_SAMPLE: exp_len = locked ? 1 : N_BSR;
        IR_IDCODE:            exp_len = 32;
        IR_REGACC:            exp_len = locked ? 1 : REGACC_W;
        IR_BIST_STATUS:       exp_len = BIST_STATUS_W;
        default:              exp_len = 1;
      endcase
      exp_mode  = !locked && (codes[i] == IR_EXTEST || codes[i] == IR_CLAMP);
      exp_highz = !locked && (codes[i] == IR_HIGHZ);
      if (bsr_mode !== exp_mode || bsr_highz !== exp_highz) begin
        fail($sformatf("code %h: mode %b highz %b", codes[i], bsr_mode, bsr_highz));
      end
      upd_before = bsr_updates;
      dr_length(len);
      if (len != exp_len) fail($sformatf("code %h: DR length %0d expected %0d", codes[i], len,
                                         exp_len));
      if ((codes[i] == IR_EXTEST || codes[i] == IR_SAMPLE) && !locked) begin
        if (bsr_updates != upd_before + 1) fail("boundary update missing");
      end else if (bsr_updates != upd_before) begin
        fail($sformatf("boundary update under code %h", codes[i]));
      end
    end
    // SAMPLE captures the pins
    if (!locked) begin
      ir_load(IR_SAMPLE);
      dr_scan(N_BSR, '0, dout);
      if (dout[N_BSR-1:0] !== bsr_pins) fail("SAMPLE capture wrong");
    end
    if (locked && seen.size() != n_before) fail("REGACC reached the bus while locked");
    tlr();
    if (bsr_mode !== 1'b0) fail("mode after TLR");
  endtask

  // Half-cycle steps: the rising edge leaves TCK high, the falling edge ends the cycle
  task automatic rise(input logic m);
    tms = m;
    #(tck_half_ps);
    tck = 1'b1;
    ref_state = ref_next(ref_state, m);
    #1;
  endtask

  task automatic fall();
    #(tck_half_ps - 1);
    tck = 1'b0;
    #1;
  endtask

  // IR or DR scan that stops in Exit1
  task automatic scan_to_exit1(input logic ir, input int unsigned n, input logic [127:0] din);
    logic        q;
    logic [127:0] dout;
    to_idle();
    clock(1'b1, 1'b0, q);
    if (ir) clock(1'b1, 1'b0, q);
    clock(1'b0, 1'b0, q);
    clock(1'b0, 1'b0, q);
    shift(n, din, dout);
  endtask

  task automatic t_update_ir_edge();
    logic [IR_W-1:0] codes [6] = '{IR_EXTEST, IR_HIGHZ, IR_SAMPLE, IR_CLAMP, IR_BYPASS, IR_EXTEST};
    logic            old_mode;
    logic            old_highz;
    logic            exp_mode;
    logic            exp_highz;
    logic [IR_W-1:0] old_ir;
    logic [N_BSR-1:0] pattern;
    logic            old_tgl;
    cap_t            c;
    test_name = "update_ir_edge";
    tlr();
    foreach (codes[i]) begin
      exp_mode  = (codes[i] == IR_EXTEST) || (codes[i] == IR_CLAMP);
      exp_highz = (codes[i] == IR_HIGHZ);
      old_mode  = bsr_mode;
      old_highz = bsr_highz;
      old_ir    = u_tap.ir_r;
      scan_to_exit1(1'b1, IR_W, 128'(codes[i]));
      rise(1'b1);
      if (ref_state != TAP_UPDATE_IR) fail("Update-IR not reached");
      if (bsr_mode !== old_mode || bsr_highz !== old_highz || u_tap.ir_r !== old_ir) begin
        fail($sformatf("code %h: instruction taken at the rising edge into Update-IR", codes[i]));
      end
      fall();
      if (bsr_mode !== exp_mode || bsr_highz !== exp_highz) begin
        fail($sformatf("code %h: mode %b highz %b after the falling edge in Update-IR",
                       codes[i], bsr_mode, bsr_highz));
      end
      rise(1'b0);
      if (bsr_mode !== exp_mode || bsr_highz !== exp_highz) fail("controls moved leaving Update-IR");
      fall();
    end

    // Boundary update stage loads at the falling edge in Update-DR
    pattern = N_BSR'(rnd(1 << N_BSR)) | N_BSR'(1);
    scan_to_exit1(1'b0, N_BSR, 128'(pattern));
    bsr_upd = ~pattern;
    rise(1'b1);
    if (bsr_update !== 1'b1) fail("o_bsr_update low in Update-DR");
    if (bsr_upd === pattern) fail("boundary update before the falling edge");
    fall();
    if (bsr_upd !== pattern) fail("boundary update missing at the falling edge in Update-DR");
    rise(1'b0);
    if (bsr_update !== 1'b0) fail("o_bsr_update high after Update-DR");
    fall();

    // Test-Logic-Reset clears mode at its falling edge
    if (bsr_mode !== 1'b1) fail("EXTEST mode missing before TLR");
    rise(1'b1);
    fall();
    rise(1'b1);
    fall();
    rise(1'b1);
    if (ref_state != TAP_TEST_LOGIC_RESET) fail("TLR not reached");
    if (bsr_mode !== 1'b1) fail("mode cleared at the rising edge into TLR");
    fall();
    if (bsr_mode !== 1'b0 || u_tap.ir_r !== IR_IDCODE) fail("TLR did not reset the instruction");

    // REGACC request leaves at the falling edge in Update-DR
    grant_max = 0;
    rsp_min   = 1;
    rsp_max   = 2;
    ir_load(IR_REGACC);
    idle(8);
    old_tgl = req_tgl;
    scan_to_exit1(1'b0, REGACC_W, regacc_cmd(1'b1, 16'h0044, 32'h0E0E_1234));
    rise(1'b1);
    if (req_tgl !== old_tgl) fail("REGACC toggle moved at the rising edge into Update-DR");
    fall();
    if (req_tgl === old_tgl) fail("REGACC toggle did not move at the falling edge in Update-DR");
    if (req_word !== regacc_cmd(1'b1, 16'h0044, 32'h0E0E_1234)) fail("REGACC request word wrong");
    rise(1'b0);
    fall();
    idle(8);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, 32'h0, "write started at the falling edge");
    idle(8);
    if (mem[8'h11] !== 32'h0E0E_1234) fail("REGACC write from the edge test lost");
    rsp_min = 1;
    rsp_max = 6;
    tlr();
  endtask

  task automatic t_regacc_traffic();
    cap_t        c;
    logic        w;
    logic [15:0] a;
    logic [31:0] d;
    logic        prev_w;
    logic [15:0] prev_a;
    logic [31:0] ref_mem [256];
    logic [31:0] exp_rdata;
    logic        exp_err;
    int unsigned n_before;
    test_name = "regacc_traffic";
    foreach (ref_mem[i]) ref_mem[i] = mem[i];
    grant_max = 3;
    rsp_min   = 1;
    rsp_max   = 6;
    ir_load(IR_REGACC);
    n_before = seen.size();
    prev_w = 1'b0;
    prev_a = 16'h0000;
    regacc(1'b0, 16'h0000, '0, c);
    for (int i = 0; i <= 60; i++) begin
      idle(8);
      w = rnd(2) == 1;
      a = (rnd(8) == 0) ? {4'hF, 12'(rnd(4096)) & 12'hFFC} : {6'b0, 8'(rnd(256)), 2'b00};
      d = rnd(32'hFFFF_FFFF);
      if (i == 60) begin
        w = 1'b0;
        a = 16'h0000;
      end
      regacc(w, a, d, c);
      // The capture reports the previous command
      exp_err   = addr_err(prev_a);
      exp_rdata = (prev_w || exp_err) ? 32'h0 : ref_mem[prev_a[9:2]];
      expect_cap(c, 1'b1, exp_err, 1'b0, 1'b0, exp_rdata, $sformatf("access %0d", i));
      prev_w = w;
      prev_a = a;
      if (w && !addr_err(a)) ref_mem[a[9:2]] = d;
    end
    idle(8);
    if (seen.size() != n_before + 62) fail($sformatf("%0d accesses seen, expected %0d",
                                                     seen.size() - n_before, 62));
  endtask

  task automatic t_regacc_latency();
    cap_t c;
    test_name = "regacc_latency";
    grant_max = 0;
    rsp_min   = 1;
    rsp_max   = 1;
    ir_load(IR_REGACC);
    for (int i = 0; i < 20; i++) begin
      regacc(1'b1, 16'h0040, 32'h5A5A_0000 + i, c);
      idle(8);
      regacc(1'b0, 16'h0040, '0, c);
      expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, 32'h0, "latency write");
      idle(8);
      regacc(1'b0, 16'h0000, '0, c);
      expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, 32'h5A5A_0000 + i, "latency read");
      // The read of ID must finish before the next command's capture
      idle(8);
      // Random TCK phase against i_clk
      #(rnd(CLK_PERIOD_PS));
    end
    idle(8);
  endtask

  task automatic t_overrun();
    cap_t        c;
    int unsigned n_before;
    test_name = "overrun";
    grant_max = 0;
    rsp_min   = 2000;
    rsp_max   = 2000;
    ir_load(IR_REGACC);
    n_before = seen.size();
    regacc(1'b1, 16'h0080, 32'h1111_2222, c);
    // In flight at the next two captures: both commands are dropped
    regacc(1'b1, 16'h0084, 32'h3333_4444, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b1, '0, "first capture while in flight");
    regacc(1'b1, 16'h0084, 32'h3333_4444, c);
    expect_cap(c, 1'b0, 1'b0, 1'b1, 1'b1, '0, "second capture while in flight");
    wait_clk(2500);
    idle(2);
    regacc(1'b0, 16'h0080, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b1, 1'b0, 32'h0, "capture after the write");
    wait_clk(2500);
    idle(2);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, 32'h1111_2222, "read after overrun");
    wait_clk(2500);
    if (seen.size() != n_before + 3) fail($sformatf("overrun: %0d accesses, expected 3",
                                                    seen.size() - n_before));
    if (mem[8'h21] === 32'h3333_4444) fail("dropped write reached the target");
    // Finished between the capture and the update of the next scan: still dropped
    rsp_min = 200;
    rsp_max = 200;
    // The last answer reaches the TAP only with TCK running
    idle(8);
    n_before = seen.size();
    regacc(1'b1, 16'h0088, 32'h5555_6666, c);
    regacc(1'b1, 16'h008C, 32'h7777_8888, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b1, '0, "capture before the answer");
    idle(2);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b1, 1'b0, 32'h0, "answer arrived before the dropping update");
    wait_clk(300);
    idle(2);
    if (seen.size() != n_before + 2) fail($sformatf("late answer: %0d accesses, expected 2",
                                                    seen.size() - n_before));
    if (mem[8'h23] === 32'h7777_8888) fail("write dropped at capture reached the target");
    rsp_min = 1;
    rsp_max = 6;
  endtask

  task automatic t_tlr_no_replay();
    cap_t        c;
    int unsigned n_before;
    test_name = "tlr_no_replay";
    grant_max = 2;
    rsp_min   = 1;
    rsp_max   = 4;
    ir_load(IR_REGACC);
    // Odd number of writes leaves both toggles at 1 or 0 against reset
    for (int i = 0; i < 3; i++) begin
      regacc(1'b1, 16'h00C0, 32'hC0DE_0000 + i, c);
      idle(8);
    end
    n_before = seen.size();
    tlr();
    idle(10);
    wait_clk(200);
    trst_n = 1'b0;
    #(2 * tck_half_ps);
    trst_n = 1'b1;
    ref_state = TAP_TEST_LOGIC_RESET;
    #(tck_half_ps);
    clocks(1'b1, 2);
    idle(10);
    wait_clk(200);
    if (seen.size() != n_before) fail("TLR or TRST replayed an access");
    // The host view is cleared
    ir_load(IR_REGACC);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b0, '0, "capture after TLR");
    idle(8);
    // TLR while an access is in flight: its answer is discarded
    n_before = seen.size();
    rsp_min   = 3000;
    rsp_max   = 3000;
    grant_max = 0;
    regacc(1'b0, 16'h00C0, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, mem[0], "read before mid-access TLR");
    idle(2);
    tlr();
    ir_load(IR_REGACC);
    regacc(1'b1, 16'h00C4, 32'hBAD0_BAD0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b1, '0, "capture after mid-access TLR");
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b1, 1'b1, '0, "update during dropped access");
    wait_clk(3500);
    idle(2);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b1, 1'b0, '0, "stale answer after TLR");
    wait_clk(3500);
    idle(2);
    rsp_min = 1;
    rsp_max = 4;
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, mem[0], "first answer after TLR");
    idle(8);
    if (seen.size() != n_before + 3) fail($sformatf("mid-access TLR: %0d accesses, expected 3",
                                                    seen.size() - n_before));
    if (mem[8'h31] === 32'hBAD0_BAD0) fail("dropped write reached the target");
  endtask

  // Counterexample of the REGACC model: after Test-Logic-Reset with an access
  // in flight, done 0 does not tell a dropped command from a taken one. The
  // host repeats its command while busy reads 1 and needs no other reads.
  task automatic busy_across_reset(input logic use_trst, input logic [15:0] a_addr,
                                   input logic [15:0] b_addr);
    cap_t        c;
    int unsigned n_before;
    int unsigned tries;
    int unsigned count_a;
    int unsigned count_b;
    logic [31:0] a_data;
    logic [31:0] b_data;
    a_data    = 32'hA000_0000 | 32'(rnd(65536));
    b_data    = 32'hB000_0000 | 32'(rnd(65536));
    grant_max = 0;
    rsp_min   = 1500;
    rsp_max   = 1500;
    ir_load(IR_REGACC);
    idle(8);
    n_before = seen.size();
    regacc(1'b1, a_addr, a_data, c);
    if (c.busy !== 1'b0) fail("busy before A");

    // Reset with A in flight
    if (use_trst) begin
      trst_n = 1'b0;
      #(2 * tck_half_ps);
      trst_n = 1'b1;
      ref_state = TAP_TEST_LOGIC_RESET;
      #(tck_half_ps);
      clocks(1'b1, 2);
    end else begin
      tlr();
    end
    ir_load(IR_REGACC);
    regacc(1'b1, b_addr, b_data, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b1, '0, "first capture after reset, A in flight");
    rsp_min = 1;
    rsp_max = 4;

    // Repeat B while busy
    tries = 1;
    while (c.busy === 1'b1 && tries < 50) begin
      wait_clk(300);
      idle(8);
      regacc(1'b1, b_addr, b_data, c);
      tries++;
    end
    expect_cap(c, 1'b0, 1'b0, 1'b1, 1'b0, '0, "capture that takes B");
    if (tries < 2) fail("B taken at the first capture after the reset");
    idle(8);
    regacc(1'b0, b_addr, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, 32'h0, "B done");
    idle(8);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, b_data, "read back B");
    idle(8);

    count_a = 0;
    count_b = 0;
    for (int unsigned i = n_before; i < seen.size(); i++) begin
      if (seen[i].write && seen[i].addr == a_addr) count_a++;
      if (seen[i].write && seen[i].addr == b_addr) count_b++;
    end
    if (count_a != 1) fail($sformatf("write A ran %0d times, expected once", count_a));
    if (count_b != 1) fail($sformatf("write B ran %0d times, expected once", count_b));
    if (mem[a_addr[9:2]] !== a_data) fail("write A lost");
  endtask

  task automatic t_regacc_busy_tlr();
    test_name = "regacc_busy_tlr";
    busy_across_reset(1'b0, 16'h00D0, 16'h00D4);
    test_name = "regacc_busy_trst";
    busy_across_reset(1'b1, 16'h00D8, 16'h00DC);
  endtask

  task automatic set_lock(input logic v);
    @(posedge clk);
    lock_r <= v;
    @(posedge clk);
  endtask

  task automatic t_lock_tck_stopped();
    test_name = "lock_tck_stopped";
    ir_load(IR_EXTEST);
    if (bsr_mode !== 1'b1) fail("EXTEST mode not set");
    // TCK is stopped from here
    set_lock(1'b1);
    #100;
    if (bsr_mode !== 1'b0) fail("mode not dropped with TCK stopped");
    wait_clk(50);
    if (bsr_mode !== 1'b0 || bsr_update !== 1'b0) fail("boundary active while locked");
    set_lock(1'b0);
    wait_clk(50);
    if (bsr_mode !== 1'b0) fail("lock released without TCK");
    idle(3);
    if (bsr_mode !== 1'b1) fail("EXTEST not back after unlock");
    ir_load(IR_HIGHZ);
    if (bsr_highz !== 1'b1) fail("HIGHZ not set");
    set_lock(1'b1);
    #100;
    if (bsr_highz !== 1'b0) fail("highz not dropped with TCK stopped");
    set_lock(1'b0);
    idle(3);
    tlr();
  endtask

  task automatic t_bist_status();
    logic [127:0] dout;
    bist_status_t v;
    test_name = "bist_status";
    ir_load(IR_BIST_STATUS);
    for (int i = 0; i < 20; i++) begin
      v = bist_status_t'(16'(rnd(65536)) & 16'h0FFF);
      @(posedge clk);
      bist_r <= v;
      wait_clk(20);
      // The synchronizers and the done delay move on TCK edges only
      idle(3);
      dr_scan(BIST_STATUS_W, '0, dout);
      if (dout[15:0] !== v) fail($sformatf("BIST_STATUS %h expected %h", dout[15:0], v));
    end
    // Done and pass rise together at a random phase: done never reads with a false fail
    for (int i = 0; i < 200; i++) begin
      @(posedge clk);
      bist_r <= '0;
      wait_clk(30);
      tck_half_ps = 10417 + rnd(20000);
      fork
        begin
          wait_clk(rnd(40));
          bist_r <= '{reserved: '0, fuse_boot_ok: 1'b1, fuse_boot_done: 1'b1,
                      ict_pass: 1'b1, ict_done: 1'b1, mbist_pass: 4'hF, mbist_done: 4'hF};
        end
        begin
          for (int k = 0; k < 4; k++) begin
            bist_status_t s;
            dr_scan(BIST_STATUS_W, '0, dout);
            s = dout[15:0];
            if ((s.mbist_done & ~s.mbist_pass) != 0 || (s.ict_done && !s.ict_pass) ||
                (s.fuse_boot_done && !s.fuse_boot_ok)) begin
              fail($sformatf("done without pass: %h", dout[15:0]));
            end
          end
        end
      join
      tck_half_ps = 10417;
    end
  endtask

  task automatic t_func_reset();
    cap_t        c;
    int unsigned n_before;
    test_name = "func_reset";
    grant_max = 0;
    rsp_min   = 300;
    rsp_max   = 300;
    ir_load(IR_REGACC);
    regacc(1'b1, 16'h0100, 32'h7777_0000, c);
    idle(2);
    // Functional reset mid-access; TAP keeps REGACC
    rst_n_pin = 1'b0;
    wait_clk(5);
    rst_n_pin = 1'b1;
    wait_clk(400);
    rsp_min = 1;
    rsp_max = 3;
    idle(4);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b0, '0, "capture after functional reset");
    idle(8);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, mem[0], "access after functional reset");
    idle(8);

    // A capture in functional reset reads busy 1, and its update is dropped
    // even when the reset ends before it. TCK was stopped when the reset
    // came, so the view clears only as this scan's edges synchronize it, and
    // the first capture defines busy alone.
    n_before = seen.size();
    rst_n_pin = 1'b0;
    wait_clk(5);
    regacc(1'b1, 16'h0104, 32'h7777_1111, c);
    if (c.busy !== 1'b1) fail("capture in functional reset shows busy 0");
    fork
      regacc(1'b1, 16'h0104, 32'h7777_1111, c);
      begin
        wait (ref_state == TAP_SHIFT_DR);
        rst_n_pin = 1'b1;
      end
    join
    expect_cap(c, 1'b0, 1'b0, 1'b0, 1'b1, '0, "capture before the reset ends");
    wait_clk(20);
    idle(8);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b0, 1'b0, 1'b1, 1'b0, '0, "update after the reset ends");
    idle(8);
    regacc(1'b0, 16'h0000, '0, c);
    expect_cap(c, 1'b1, 1'b0, 1'b0, 1'b0, mem[0], "first answer after the reset");
    idle(8);
    if (seen.size() != n_before + 2) fail($sformatf("reset capture: %0d accesses, expected 2",
                                                    seen.size() - n_before));
    if (mem[8'h41] === 32'h7777_1111) fail("write captured in reset reached the target");
    // Functional reset leaves EXTEST in place
    ir_load(IR_EXTEST);
    rst_n_pin = 1'b0;
    idle(4);
    wait_clk(5);
    rst_n_pin = 1'b1;
    idle(4);
    if (bsr_mode !== 1'b1) fail("functional reset dropped EXTEST");
    if (u_tap.ir_r !== IR_EXTEST) fail("functional reset changed the instruction");
    tlr();
  endtask

`ifdef KD_TAP_NETLIST
  // ===========================================================================
  // Crossing cases, on the netlist whose flops sample in a random window
  // ===========================================================================
  localparam int unsigned BIST_RUNS       = 120;
  localparam int unsigned RESET_RUNS      = 160;
  localparam int unsigned RESET_WINDOW_PS = 16;
  localparam int unsigned SETTLE_TRIES    = 30;

  // Done and pass of pair p: March controllers 0 to 3, interconnect, fuse boot
  function automatic logic [1:0] bist_pair(input bist_status_t v, input int unsigned p);
    case (p)
      4:       return {v.ict_done, v.ict_pass};
      5:       return {v.fuse_boot_done, v.fuse_boot_ok};
      default: return {v.mbist_done[p], v.mbist_pass[p]};
    endcase
  endfunction

  function automatic bist_status_t bist_with_pair(input bist_status_t v, input int unsigned p,
                                                  input logic [1:0] dp);
    bist_status_t r = v;
    case (p)
      4:       {r.ict_done, r.ict_pass} = dp;
      5:       {r.fuse_boot_done, r.fuse_boot_ok} = dp;
      default: {r.mbist_done[p], r.mbist_pass[p]} = dp;
    endcase
    return r;
  endfunction

  // Each pair changes once at a random time up to one i_clk period (the
  // bound on the first-stage paths) before a rising TCK edge near a capture.
  // A capture that shows a done bit must show a pair the inputs held.
  task automatic t_bist_cross();
    bist_status_t old_v;
    bist_status_t new_v;
    bist_status_t s;
    logic [1:0]   pair_old;
    logic [1:0]   pair_new;
    logic [1:0]   shown;
    logic [127:0] dout;
    int unsigned  pick;
    test_name = "bist_cross";
    kd_flop_window_pkg::window_ps = CLK_PERIOD_PS;
    ir_load(IR_BIST_STATUS);
    for (int i = 0; i < BIST_RUNS; i++) begin
      old_v = '0;
      new_v = '0;
      for (int p = 0; p < 6; p++) begin
        case (rnd(10))
          0, 1, 2, 3: {pair_old, pair_new} = {2'b11, 2'b00};
          4, 5:       {pair_old, pair_new} = {2'b00, 2'b11};
          6:          {pair_old, pair_new} = {2'b10, 2'b00};
          7:          {pair_old, pair_new} = {2'b00, 2'b10};
          8:          {pair_old, pair_new} = {2'b11, 2'b10};
          default: begin
            pair_old = (rnd(3) == 0) ? 2'b00 : {1'b1, rnd(2) == 1};
            pair_new  = pair_old;
          end
        endcase
        old_v = bist_with_pair(old_v, p, pair_old);
        new_v = bist_with_pair(new_v, p, pair_new);
      end
      @(posedge clk);
      bist_r <= old_v;
      wait_clk(2);
      idle(3);

      // The capture reads the first stage of the scan's first rising edge
      // and, for the done bits, of the edge pair_old it
      pick     = rnd(10);
      inj_kind = INJ_BIST;
      inj_bist = new_v;
      inj_ps   = 1 + rnd(CLK_PERIOD_PS);
      inj_call = tck_calls + ((pick < 6) ? 2 : 1);
      inj_fall = (pick == 9);
      idle(1);
      dr_scan(BIST_STATUS_W, '0, dout);
      if (inj_kind != INJ_NONE) fail("BIST_STATUS change not placed");
      s = dout[15:0];
      for (int p = 0; p < 6; p++) begin
        shown = bist_pair(s, p);
        if (shown[1] && shown != bist_pair(old_v, p) && shown != bist_pair(new_v, p)) begin
          fail($sformatf("pair %0d reads done %b pass %b, inputs went from %b to %b (%0d ps)",
                         p, shown[1], shown[0], bist_pair(old_v, p), bist_pair(new_v, p),
                         inj_ps));
        end
      end

      // Settled value
      idle(3);
      dr_scan(BIST_STATUS_W, '0, dout);
      if (dout[15:0] !== new_v) fail($sformatf("BIST_STATUS %h settled, expected %h", dout[15:0],
                                               new_v));
    end
    kd_flop_window_pkg::window_ps = 1;
  endtask

  function automatic logic same_access(input access_t x, input access_t y);
    return x.write == y.write && x.addr == y.addr && x.wdata == y.wdata;
  endfunction

  // A capture with busy 0 and done 1 holds the answer of the command last
  // taken, which must be the access the target answered last
  task automatic regacc_check(input cap_t c, input logic have_taken, input access_t taken,
                              input string what);
    logic [31:0] exp_rdata;
    int          k;
    if (c.busy || !c.done) return;
    if (!have_taken) begin
      fail($sformatf("%s: done 1 with no command taken since the reset", what));
      return;
    end
    k = answered.size() - 1;
    while (k >= 0 && answered[k].t >= capture_time) k--;
    if (k < 0 || !same_access(answered[k].a, taken)) begin
      fail($sformatf("%s: done 1 but the last command taken was not answered last", what));
      return;
    end
    exp_rdata = (answered[k].error || answered[k].a.write) ? '0 : answered[k].rdata;
    if (c.error !== answered[k].error || c.rdata !== exp_rdata) begin
      fail($sformatf("%s: answer error %b rdata %h, the target gave %b %h", what, c.error,
                     c.rdata, answered[k].error, exp_rdata));
    end
  endtask

  // Every access the bus saw is one offered command, whole, and none twice
  task automatic check_seen(ref access_t offered[$], ref bit used[$], ref int unsigned upto,
                            input string what);
    int found;
    for (int unsigned k = upto; k < seen.size(); k++) begin
      found = -1;
      foreach (offered[j]) if (same_access(seen[k], offered[j])) found = j;
      if (found < 0) begin
        fail($sformatf("%s: bus access write %b addr %h wdata %h is no command offered", what,
                       seen[k].write, seen[k].addr, seen[k].wdata));
      end else if (used[found]) begin
        fail($sformatf("%s: command addr %h wdata %h reached the bus twice", what,
                       seen[k].addr, seen[k].wdata));
      end else begin
        used[found] = 1'b1;
      end
    end
    upto = seen.size();
  endtask

  function automatic access_t new_command(input int unsigned n);
    access_t a;
    a.write = rnd(2) == 1;
    a.addr  = (rnd(8) == 0) ? {4'hF, 12'(rnd(4096)) & 12'hFFC} : {6'b0, 8'(rnd(256)), 2'b00};
    a.wdata = {16'(n), 16'(rnd(65536))};
    return a;
  endfunction

  // TRST or the functional reset asserted a few ps before a TCK edge of a
  // REGACC scan: the capture edge, the edges of Update-DR, or any edge
  task automatic t_reset_edge();
    access_t      offered [$];
    bit           used [$];
    access_t      cmd;
    access_t      taken;
    logic         have_taken;
    cap_t         c;
    logic [127:0] dout;
    int unsigned  point;
    int unsigned  idx;
    int unsigned  tries;
    int unsigned  seen_upto;
    int unsigned  n_cmd;
    logic         falling;
    inj_kind_e    kind;
    string        where;
    int unsigned  edge_sent;
    int unsigned  edge_dropped;
    test_name = "reset_edge";
    edge_sent    = 0;
    edge_dropped = 0;
    kd_flop_window_pkg::window_ps = RESET_WINDOW_PS;
    grant_max  = 2;
    rsp_min    = 1;
    rsp_max    = 4;
    seen_upto  = seen.size();
    have_taken = 1'b0;
    n_cmd      = 0;
    ir_load(IR_REGACC);
    for (int i = 0; i < RESET_RUNS; i++) begin
      // Scans until one is taken, then time for it to finish
      tries = 0;
      do begin
        idle(8);
        wait_clk(rnd(20));
        cmd = new_command(n_cmd++);
        offered.push_back(cmd);
        used.push_back(1'b0);
        dr_scan(REGACC_W, regacc_cmd(cmd.write, cmd.addr, cmd.wdata), dout);
        c = unpack(dout);
        regacc_check(c, have_taken, taken, $sformatf("run %0d, scan after the reset", i));
        tries++;
      end while (c.busy && tries < SETTLE_TRIES);
      if (c.busy) fail($sformatf("run %0d: busy for %0d captures", i, tries));
      have_taken = 1'b1;
      taken      = cmd;
      idle(8);

      // The scan with the reset
      cmd = new_command(n_cmd++);
      offered.push_back(cmd);
      used.push_back(1'b0);
      kind  = (rnd(2) == 1) ? INJ_TRST : INJ_FUNC;
      point = rnd(10);
      case (point)
        0, 1: {idx, falling} = {32'(3), 1'b0};
        2, 3: {idx, falling} = {32'(4 + REGACC_W), 1'b0};
        4, 5: {idx, falling} = {32'(4 + REGACC_W), 1'b1};
        6, 7: {idx, falling} = {32'(5 + REGACC_W), 1'b0};
        default: {idx, falling} = {32'(1 + rnd(5 + REGACC_W)), rnd(2) == 1};
      endcase
      inj_kind = kind;
      inj_call = tck_calls + idx;
      inj_fall = falling;
      inj_ps   = 1 + rnd(RESET_WINDOW_PS);
      where    = $sformatf("run %0d, %0d ps before clock %0d of the scan %s", i, inj_ps, idx,
                           falling ? "falls" : "rises");
      if (kind == INJ_TRST) where = {where, ", TRST"};
      else where = {where, ", functional reset"};
      dr_scan(REGACC_W, regacc_cmd(cmd.write, cmd.addr, cmd.wdata), dout);
      if (inj_kind != INJ_NONE) fail("reset not placed");
      // TRST before the end of the shift leaves no whole capture to read
      if (kind == INJ_FUNC || idx >= 4 + REGACC_W) begin
        c = unpack(dout);
        regacc_check(c, have_taken, taken, where);
      end

      // Release, then the host starts again
      if (kind == INJ_TRST) begin
        #(1 + rnd(2 * tck_half_ps));
        trst_n = 1'b1;
        clocks(1'b1, 2);
        ir_load(IR_REGACC);
      end else begin
        if (rnd(2) == 1) wait_clk(1 + rnd(40));
        rst_n_pin = 1'b1;
        wait_clk(4);
      end
      have_taken = 1'b0;
      check_seen(offered, used, seen_upto, where);

      // TRST at the request edge must have met the flops both ways
      if (kind == INJ_TRST && idx == 4 + REGACC_W && falling) begin
        if (used[used.size() - 1]) edge_sent++;
        else edge_dropped++;
      end
    end
    idle(8);
    wait_clk(20);
    check_seen(offered, used, seen_upto, "end");
    kd_flop_window_pkg::window_ps = 1;
    $display("reset_edge: %0d commands offered, TRST at the request edge sent %0d and dropped %0d",
             offered.size(), edge_sent, edge_dropped);
    if (edge_sent == 0 || edge_dropped == 0) fail("TRST at the request edge resolved one way only");
  endtask
`endif

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed * 32'h9E37_79B9 + 1;
    $display("tb_kd_tap: seed %0d", seed);
`ifdef KD_TAP_NETLIST
    kd_flop_window_pkg::seed = seed;
`endif
    tck       = 1'b0;
    tms       = 1'b1;
    tdi       = 1'b0;
    trst_n    = 1'b1;
    por_n     = 1'b0;
    rst_n_pin = 1'b0;
    lock_r    = 1'b0;
    bist_r    = '0;
    bsr_sr    = '0;
    bsr_upd   = '0;
    #(20 * CLK_PERIOD_PS);
    por_n     = 1'b1;
    rst_n_pin = 1'b1;
    #(tck_half_ps);
    clocks(1'b1, 2);
`ifdef KD_TAP_NETLIST
    t_bist_cross();
    t_reset_edge();
    if (errors == 0) $display("PASS tb_kd_tap_xing seed %0d", seed);
    else $display("FAIL tb_kd_tap_xing seed %0d: %0d errors", seed, errors);
    $finish;
`endif
    t_reset_idcode();
    t_fsm_walk();
    t_ir_capture();
    t_bypass();
    t_decode(1'b0);
    t_update_ir_edge();
    set_lock(1'b1);
    t_decode(1'b1);
    set_lock(1'b0);
    t_regacc_traffic();
    t_regacc_latency();
    t_overrun();
    t_tlr_no_replay();
    t_regacc_busy_tlr();
    t_lock_tck_stopped();
    t_bist_status();
    t_func_reset();
    if (errors == 0) $display("PASS tb_kd_tap seed %0d (%0d bus accesses)", seed, seen.size());
    else $display("FAIL tb_kd_tap seed %0d: %0d errors", seed, errors);
    $finish;
  end

endmodule
