// =============================================================================
// kd_ctl_tests.svh : control-path test bodies, included by kd_ctl_tb
// =============================================================================

  // ===========================================================================
  // TAP
  // ===========================================================================
  // Random TMS walk covering every state and transition, with TDI held high so
  // only SAMPLE and BYPASS-decoded codes can reach the instruction register.
  // Quadrant 0 is unlocked; quadrants 1 to 3 stay locked with i_clk stopped.
  task automatic t_tap_walk();
    ktap_t        m [NQ];
    bit           seen [16][2];
    int unsigned  covered = 0;
    int unsigned  steps   = 0;
    logic         tms;
    logic         tdo;
    logic [NQ:0]  tdi_seen;
    logic [NQ-1:0][7:0] caps;
    logic [NQ-1:0][7:0] irs;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    jtag_trst();
    for (int q = 0; q < NQ; q++) ktap_reset(m[q]);
    for (int s = 0; s < 16; s++) begin
      seen[s][0] = 1'b0;
      seen[s][1] = 1'b0;
    end
    while ((covered < 32 || steps < 300) && steps < 5000) begin
      if (!seen[m[0].state][0] && !seen[m[0].state][1]) tms = logic'(rnd() & 1);
      else if (!seen[m[0].state][0]) tms = (rnd() % 4) != 0 ? 1'b0 : 1'b1;
      else if (!seen[m[0].state][1]) tms = (rnd() % 4) != 0 ? 1'b1 : 1'b0;
      else tms = logic'(rnd() & 1);
      if (!seen[m[0].state][tms]) covered++;
      seen[m[0].state][tms] = 1'b1;
      tdi_seen = tb.chain_tdi;
      tb.u_jtag.clock(tms, 1'b1, tdo);
      for (int q = 0; q < NQ; q++) begin
        ktap_rise(m[q], tms, (q == 0) ? 1'b1 : tdi_seen[q], q != 0, 2'(q));
        ktap_fall(m[q], q != 0);
      end
      #(1ns);
      steps++;
      for (int q = 0; q < NQ; q++) begin
        logic [6:0] pins;
        logic [6:0] expected;
        case (q)
          0: pins = {tb.g_quad[0].u_quad.o_tdo_en, tb.g_quad[0].u_quad.bsr_capture,
                     tb.g_quad[0].u_quad.bsr_shift, tb.g_quad[0].u_quad.bsr_update,
                     tb.g_quad[0].u_quad.bsr_mode, tb.g_quad[0].u_quad.bsr_highz,
                     tb.g_quad[0].u_quad.o_tdo};
          1: pins = {tb.g_quad[1].u_quad.o_tdo_en, tb.g_quad[1].u_quad.bsr_capture,
                     tb.g_quad[1].u_quad.bsr_shift, tb.g_quad[1].u_quad.bsr_update,
                     tb.g_quad[1].u_quad.bsr_mode, tb.g_quad[1].u_quad.bsr_highz,
                     tb.g_quad[1].u_quad.o_tdo};
          2: pins = {tb.g_quad[2].u_quad.o_tdo_en, tb.g_quad[2].u_quad.bsr_capture,
                     tb.g_quad[2].u_quad.bsr_shift, tb.g_quad[2].u_quad.bsr_update,
                     tb.g_quad[2].u_quad.bsr_mode, tb.g_quad[2].u_quad.bsr_highz,
                     tb.g_quad[2].u_quad.o_tdo};
          default: pins = {tb.g_quad[3].u_quad.o_tdo_en, tb.g_quad[3].u_quad.bsr_capture,
                     tb.g_quad[3].u_quad.bsr_shift, tb.g_quad[3].u_quad.bsr_update,
                     tb.g_quad[3].u_quad.bsr_mode, tb.g_quad[3].u_quad.bsr_highz,
                     tb.g_quad[3].u_quad.o_tdo};
        endcase
        expected = {ktap_tdo_en(m[q]), m[q].bsr_capture, m[q].bsr_shift, m[q].bsr_update,
                    m[q].bsr_mode, m[q].bsr_highz, ktap_tdo(m[q])};
        // Boundary data comes from the pad ring model, not from the TAP model
        if (q == 0 && m[q].state == TAP_SHIFT_DR && !ktap_dr_modelled(m[q], 1'b0))
          expected[0] = tb.g_quad[0].u_quad.bsr_tdo;
        if (q != 0 && m[q].state == TAP_SHIFT_DR && !ktap_dr_modelled(m[q], 1'b1))
          expected[0] = pins[0];
        if (pins !== expected) begin
          fail($sformatf("walk step %0d quadrant %0d state %s ir 0x%0h: pins {tdo_en,cap,shift,upd,mode,highz,tdo} %b, expected %b",
                         steps, q, m[q].state.name(), m[q].ir, pins, expected));
        end
        checks++;
      end
    end
    check(covered == 32, $sformatf("walk covered %0d of 32 transitions", covered));
    // Pins and BFM agree on the state: read the captured IR of every device
    tb.u_jtag.state = m[0].state;
    for (int q = 0; q < NQ; q++) irs[q] = 8'h1F;
    tb.u_jtag.ir_scan_all(irs, caps);
    for (int q = 0; q < NQ; q++)
      check_eq(caps[q], 8'(IR_CAPTURE_VALUE), $sformatf("Capture-IR of quadrant %0d", q));
    $display("INFO %s: %0d steps, %0d transitions", test_name, steps, covered);
  endtask

  // IDCODE after TRST and after five TMS highs from random states, four
  // instances on one chain
  task automatic t_tap_idcode();
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [NQ-1:0][7:0] caps;
    logic [NQ-1:0][7:0] irs;
    tap_state_e   from;
    boot(1'b1);
    for (int round = 0; round < 6; round++) begin
      if (round == 0) jtag_trst();
      else begin
        // Move to a random state with BYPASS loaded, then reset by TMS
        for (int q = 0; q < NQ; q++) irs[q] = 8'h1F;
        tb.u_jtag.ir_scan_all(irs, caps);
        from = tap_state_e'(rnd() % 16);
        tb.u_jtag.goto_state(from);
        jtag_tlr();
      end
      tdi = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
      tb.u_jtag.dr_scan_raw(32 * NQ + 16, tdi, tdo);
      for (int q = 0; q < NQ; q++)
        check_eq(tdo[32 * (NQ - 1 - q) +: 32], idcode(2'(q)),
                 $sformatf("round %0d IDCODE of quadrant %0d", round, q));
      check_eq(tdo[32 * NQ +: 16], tdi[15:0], "TDI after the four IDCODEs");
    end
    for (int a = 0; a < NQ; a++)
      for (int b = a + 1; b < NQ; b++) check(idcode(2'(a)) != idcode(2'(b)), "distinct IDCODEs");
    // The control-path section's worked values (0x12D4814B for instance 0)
    // disagree with its own field layout; the layout is what is checked
    if (idcode(2'd0) != 32'h12D4_814B)
      $display("INFO %s: spec example 0x12D4814B differs from the layout value 0x%08h",
               test_name, idcode(2'd0));
  endtask

  // BYPASS is one bit per device; undefined codes decode as BYPASS
  task automatic t_tap_bypass();
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [NQ-1:0][7:0] caps;
    logic [NQ-1:0][7:0] irs;
    int unsigned  n;
    int unsigned  dev;
    logic [4:0]   code;
    boot(1'b1);
    jtag_trst();
    for (int round = 0; round < 8; round++) begin
      // All BYPASS, or one device on an undefined code and the others on IDCODE
      dev = rnd() % NQ;
      do code = 5'(rnd()); while (code inside {IR_EXTEST, IR_SAMPLE, IR_IDCODE, IR_CLAMP,
                                               IR_HIGHZ, IR_REGACC, IR_BIST_STATUS});
      for (int q = 0; q < NQ; q++) irs[q] = (round < 2) ? 8'h1F : 8'(IR_IDCODE);
      irs[dev] = (round < 2) ? 8'h1F : 8'(code);
      tb.u_jtag.ir_scan_all(irs, caps);
      for (int q = 0; q < NQ; q++) check_eq(caps[q], 8'(IR_CAPTURE_VALUE), "Capture-IR value");
      n = rnd_range(8, 60);
      tdi = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
      if (round < 2) begin
        tb.u_jtag.dr_scan_raw(NQ + n, tdi, tdo);
        check_eq(tdo[NQ-1:0], '0, "BYPASS capture bits");
        for (int i = 0; i < int'(n); i++)
          check(tdo[NQ + i] === tdi[i], $sformatf("BYPASS delay: bit %0d", i));
      end else begin
        // Undefined code: 1 bit in position; the others return their IDCODE
        tb.u_jtag.dr_scan_raw(32 * (NQ - 1) + 1 + n, tdi, tdo);
        for (int q = NQ - 1, int pos = 0; q >= 0; q--) begin
          if (q == int'(dev)) begin
            check_eq(tdo[pos], 1'b0, $sformatf("code 0x%0h as BYPASS in quadrant %0d", code, q));
            pos += 1;
          end else begin
            check_eq(tdo[pos +: 32], idcode(2'(q)), $sformatf("IDCODE of quadrant %0d", q));
            pos += 32;
          end
        end
        check_eq(tdo[32 * (NQ - 1) + 1 +: 32] & ((64'd1 << n) - 1), tdi[31:0] & ((64'd1 << n) - 1),
                 "TDI after the chain");
      end
    end
  endtask

  // Boundary controls and the boundary register path in every instruction
  task automatic t_tap_boundary();
    localparam int unsigned BSR = 24;
    logic [4:0]   codes [9] = '{IR_EXTEST, IR_SAMPLE, IR_CLAMP, IR_HIGHZ, IR_BYPASS, IR_IDCODE,
                               IR_BIST_STATUS, 5'h0B, IR_EXTEST};
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [31:0]  bist;
    longint unsigned cap0;
    longint unsigned sh0;
    longint unsigned up0;
    logic [4:0]   eff;
    boot(1'b0);
    jtag_trst();
    check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, 2'b00, "boundary controls after TRST");
    foreach (codes[i]) begin
      jtag_ir_ok(0, codes[i]);
      eff = tap_effective_ir(codes[i], 1'b0);
      check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, {tap_bsr_mode(eff), tap_bsr_highz(eff)},
               $sformatf("mode and high-Z in 0x%0h", codes[i]));
      `KD_Q0.u_bsr.pins = 24'(rnd());
      cap0 = `KD_Q0.u_bsr.captures;
      sh0  = `KD_Q0.u_bsr.shifts;
      up0  = `KD_Q0.u_bsr.updates;
      tdi  = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
      if (tap_bsr_selected(eff)) begin
        jtag_dr(0, BSR + 8, tdi, tdo);
        check_eq(tdo[BSR-1:0], `KD_Q0.u_bsr.pins, $sformatf("boundary capture in 0x%0h", codes[i]));
        check_eq(tdo[BSR +: 8], 8'(tdi[7:0] << (NQ - 1)), "boundary register length");
        check_eq(`KD_Q0.u_bsr.update_r, tdi[8 +: BSR], "boundary update cells");
        check_eq(`KD_Q0.u_bsr.captures - cap0, 1, "one boundary capture");
        check_eq(`KD_Q0.u_bsr.shifts - sh0, BSR + 8 + NQ - 1, "boundary shifts");
        check_eq(`KD_Q0.u_bsr.updates - up0, 1, "one boundary update");
      end else begin
        jtag_dr(0, tap_dr_len(eff, BSR) + 8, tdi, tdo);
        if (eff == IR_IDCODE) check_eq(tdo[31:0], idcode(2'd0), "IDCODE register");
        if (eff == IR_BIST_STATUS) begin
          apb_rd_ok(glb_addr(GLB_BIST_PASS), bist);
          check_eq(bist, 32'(bist_expect('0, '0, 1'b0, 1'b0, 1'b1, 1'b0)),
                   "BIST_PASS after a clean boot with no BIST run");
          check_eq(tdo[15:0], bist[15:0], "BIST_STATUS capture equals BIST_PASS");
        end
        if (tap_dr_len(eff, BSR) == 1) check_eq(tdo[0], 1'b0, "BYPASS capture");
        check_eq(tdo[tap_dr_len(eff, BSR) +: 8], 8'(tdi[7:0] << (NQ - 1)),
                 $sformatf("data register length in 0x%0h", codes[i]));
        check_eq(`KD_Q0.u_bsr.captures - cap0, 0, "no boundary capture");
        check_eq(`KD_Q0.u_bsr.shifts - sh0, 0, "no boundary shift");
        check_eq(`KD_Q0.u_bsr.updates - up0, 0, "no boundary update");
      end
      check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, {tap_bsr_mode(eff), tap_bsr_highz(eff)},
               $sformatf("mode and high-Z held through the scan in 0x%0h", codes[i]));
    end
    // EXTEST is in effect: a functional reset leaves it there
    tb.assert_reset(0, 1'b0);
    wait_cycles(20);
    check_eq(`KD_Q0.bsr_mode, 1'b1, "EXTEST mode during functional reset");
    tb.release_reset(0, 1'b0);
    wait_cycles(20);
    check_eq(`KD_Q0.bsr_mode, 1'b1, "EXTEST mode after functional reset");
    tdi = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    `KD_Q0.u_bsr.pins = 24'(rnd());
    jtag_dr(0, BSR, tdi, tdo);
    check_eq(tdo[BSR-1:0], `KD_Q0.u_bsr.pins, "EXTEST capture after functional reset");
    // Test-Logic-Reset returns the controls to functional
    jtag_tlr();
    #(1ns);
    check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, 2'b00, "boundary controls after TLR");
    jtag_ir_ok(0, IR_HIGHZ);
    check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, 2'b01, "HIGHZ again");
    jtag_trst();
    check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, 2'b00, "boundary controls after TRST");
  endtask

  // ---------------------------------------------------------------------------
  // Hand-driven TCK around the update states
  // ---------------------------------------------------------------------------
  // Value on a pin just after an edge, and just before the next one
  localparam realtime EDGE_SETTLE = 0.5ns;

  function automatic logic [1:0] bsr_mode_highz();
    return {`KD_Q0.bsr_mode, `KD_Q0.bsr_highz};
  endfunction

  // Shifts an instruction into quadrant 0 (BYPASS into the others) and stops
  // in Exit1-IR
  task automatic ir_shift_only(input logic [4:0] ir);
    logic [255:0] tdi = '1;
    logic [255:0] tdo;
    for (int b = 0; b < IR_W; b++) tdi[tb.u_jtag.ir_offset(0) + b] = ir[b];
    tb.u_jtag.goto_state(TAP_SHIFT_IR);
    tb.u_jtag.shift_bits(tb.u_jtag.ir_total(), tdi, tdo);
    check_eq(tdo[tb.u_jtag.ir_offset(0) +: IR_W], IR_W'(IR_CAPTURE_VALUE), "Capture-IR value");
    for (int q = 0; q < NQ; q++) ir_cur[q] = IR_BYPASS;
    ir_cur[0] = 8'(ir);
  endtask

  // Shifts a data register of quadrant 0 and stops in Exit1-DR
  task automatic dr_shift_only(input int unsigned len, input logic [255:0] tdi,
                               output logic [255:0] tdo);
    logic [255:0] raw;
    tb.u_jtag.goto_state(TAP_SHIFT_DR);
    tb.u_jtag.shift_bits(len + NQ - 1, tdi << (NQ - 1), raw);
    tdo = raw >> (NQ - 1);
  endtask

  // Boundary mode and high-Z take the new instruction at the falling edge in
  // Update-IR and clear at the falling edge in Test-Logic-Reset; the boundary
  // update and a REGACC start happen at the falling edge in Update-DR
  task automatic t_tap_update_ir_edge();
    localparam int unsigned BSR = 24;
    logic [4:0]   codes [$];
    logic [4:0]   eff;
    logic [1:0]   held;
    logic [1:0]   loaded;
    logic         tdo_bit;
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [23:0]  upd0;
    longint unsigned updates0;
    logic [31:0]  enable0;
    logic [31:0]  enable1;
    logic [31:0]  v;
    regacc_capture_t cap;
    boot(1'b0);
    jtag_trst();
    check_eq(bsr_mode_highz(), 2'b00, "mode and high-Z after TRST");
    codes = '{IR_EXTEST, IR_HIGHZ, IR_CLAMP, IR_BYPASS, IR_HIGHZ, IR_EXTEST, IR_SAMPLE, IR_CLAMP,
              IR_IDCODE, IR_HIGHZ, IR_REGACC, IR_EXTEST};
    for (int i = 0; i < 6; i++) codes.push_back(5'(rnd()));

    // Update-IR, one instruction after another
    foreach (codes[i]) begin
      held   = bsr_mode_highz();
      eff    = tap_effective_ir(codes[i], 1'b0);
      loaded = {tap_bsr_mode(eff), tap_bsr_highz(eff)};
      ir_shift_only(codes[i]);
      check_eq(bsr_mode_highz(), held, $sformatf("0x%0h: mode and high-Z in Exit1-IR", codes[i]));
      tb.u_jtag.rise(1'b1, 1'b0, tdo_bit);
      #(EDGE_SETTLE);
      check_eq(bsr_mode_highz(), held,
               $sformatf("0x%0h: mode and high-Z after the rising edge into Update-IR", codes[i]));
      tb.u_jtag.fall();
      #(EDGE_SETTLE);
      check_eq(bsr_mode_highz(), loaded,
               $sformatf("0x%0h: mode and high-Z at the falling edge in Update-IR", codes[i]));
      tb.u_jtag.rise(1'b0, 1'b0, tdo_bit);
      #(EDGE_SETTLE);
      check_eq(bsr_mode_highz(), loaded,
               $sformatf("0x%0h: mode and high-Z after leaving Update-IR", codes[i]));
      tb.u_jtag.fall();
      tb.u_jtag.idle(1 + rnd() % 3);
      check_eq(bsr_mode_highz(), loaded, $sformatf("0x%0h: mode and high-Z held", codes[i]));
    end

    // Test-Logic-Reset by TMS from EXTEST: held at the rising edge that
    // enters the state, functional at its falling edge
    ir_shift_only(IR_EXTEST);
    tb.u_jtag.goto_state(TAP_RUN_TEST_IDLE);
    check_eq(bsr_mode_highz(), 2'b10, "EXTEST held Test-Logic-Reset");
    tb.u_jtag.goto_state(TAP_SELECT_IR_SCAN);
    tb.u_jtag.rise(1'b1, 1'b0, tdo_bit);
    #(EDGE_SETTLE);
    check_eq(bsr_mode_highz(), 2'b10, "mode after the rising edge into Test-Logic-Reset");
    tb.u_jtag.fall();
    #(EDGE_SETTLE);
    check_eq(bsr_mode_highz(), 2'b00, "mode at the falling edge in Test-Logic-Reset");
    for (int q = 0; q < NQ; q++) ir_cur[q] = IR_IDCODE;
    tb.u_jtag.idle(2);
    tdi = {rnd(), rnd(), rnd(), rnd(), rnd()};
    tb.u_jtag.dr_scan_raw(32 * NQ, tdi, tdo);
    check_eq(tdo[32 * (NQ - 1) +: 32], idcode(2'd0), "IDCODE in effect after Test-Logic-Reset");

    // TRST clears high-Z with no TCK edge
    ir_shift_only(IR_HIGHZ);
    tb.u_jtag.goto_state(TAP_RUN_TEST_IDLE);
    check_eq(bsr_mode_highz(), 2'b01, "HIGHZ held TRST");
    fork
      jtag_trst();
      begin
        #(2ns);
        check_eq(bsr_mode_highz(), 2'b00, "high-Z while TRST is low, TCK still");
      end
    join

    // Boundary update: o_bsr_update high through Update-DR, the update stage
    // loaded at its falling edge
    jtag_ir_ok(0, IR_EXTEST);
    for (int round = 0; round < 3; round++) begin
      tdi      = {rnd(), rnd()};
      upd0     = `KD_Q0.u_bsr.update_r;
      updates0 = `KD_Q0.u_bsr.updates;
      dr_shift_only(BSR, tdi, tdo);
      check_eq(`KD_Q0.bsr_update, 1'b0, "o_bsr_update in Exit1-DR");
      tb.u_jtag.rise(1'b1, 1'b0, tdo_bit);
      #(EDGE_SETTLE);
      check_eq(`KD_Q0.bsr_update, 1'b1, "o_bsr_update after the rising edge into Update-DR");
      check_eq(`KD_Q0.u_bsr.update_r, upd0, "update stage held the falling edge");
      tb.u_jtag.fall();
      #(EDGE_SETTLE);
      check_eq(`KD_Q0.bsr_update, 1'b1, "o_bsr_update at the falling edge in Update-DR");
      check_eq(`KD_Q0.u_bsr.update_r, tdi[BSR-1:0], "update stage at the falling edge");
      check_eq(`KD_Q0.u_bsr.updates - updates0, 1, "one boundary update");
      tb.u_jtag.rise(1'b0, 1'b0, tdo_bit);
      #(EDGE_SETTLE);
      check_eq(`KD_Q0.bsr_update, 1'b0, "o_bsr_update after leaving Update-DR");
      tb.u_jtag.fall();
      check_eq(`KD_Q0.u_bsr.updates - updates0, 1, "still one boundary update");
      tb.u_jtag.idle(2);
    end

    // REGACC: with TCK stopped high in Update-DR no access starts; the
    // falling edge starts it while TCK stays low in the same state
    jtag_ir_ok(0, IR_REGACC);
    tb.u_jtag.idle(2);
    for (int round = 0; round < 3; round++) begin
      apb_rd_ok(glb_addr(GLB_IRQ_ENABLE), enable0);
      do enable1 = rnd() & 32'h7FFF; while (enable1 == enable0);
      tb.u_jtag.idle(12);
      dr_shift_only(REGACC_W, 256'(regacc_pack(1'b1, glb_addr(GLB_IRQ_ENABLE), enable1)), tdo);
      cap = regacc_unpack(tdo[REGACC_W-1:0]);
      check_eq(cap.busy, 1'b0, "busy held the command");
      tb.u_jtag.rise(1'b1, 1'b0, tdo_bit);
      wait_cycles(300);
      apb_rd_ok(glb_addr(GLB_IRQ_ENABLE), v);
      check_eq(v, enable0, "no access with TCK stopped after the rising edge into Update-DR");
      tb.u_jtag.fall();
      wait_cycles(300);
      apb_rd_ok(glb_addr(GLB_IRQ_ENABLE), v);
      check_eq(v, enable1, "access done with TCK stopped after the falling edge in Update-DR");
      tb.u_jtag.rise(1'b0, 1'b0, tdo_bit);
      tb.u_jtag.fall();
      tb.u_jtag.idle(8);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.busy, cap.overrun, cap.error, cap.done}, 4'b0001,
               "{busy,overrun,error,done} of the hand-clocked write");
      check_eq(cap.rdata, 32'h0, "rdata of the hand-clocked write");
      tb.u_jtag.idle(8);
    end
  endtask

  // ===========================================================================
  // REGACC
  // ===========================================================================
  // Random REGACC reads and writes of global and processor registers against
  // the model, cross-checked through APB
  task automatic t_regacc_rw();
    glb_model_t   g;
    logic [31:0]  gpr [NUM_GPR];
    logic [31:0]  rdata;
    logic [31:0]  expected;
    logic         err;
    logic         exp_err;
    logic [15:0]  addr;
    logic         write;
    logic [31:0]  wdata;
    logic [31:0]  bist;
    int unsigned  kind;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    jtag_trst();
    g.inst = 2'd0;
    g.sw_lock = 1'b0;
    g.fuse_lock = 1'b0;
    apb_rd_ok(glb_addr(GLB_IRQ_STATUS), rdata);
    g.irq_status = rdata[IRQ_W-1:0];
    g.irq_enable = '0;
    for (int i = 0; i < NUM_GPR; i++) gpr[i] = '0;
    apb_rd_ok(glb_addr(GLB_BIST_PASS), bist);
    for (int n = 0; n < 40; n++) begin
      kind  = rnd() % 10;
      wdata = rnd();
      write = logic'(rnd() & 1);
      case (kind)
        0: addr = glb_addr(GLB_ID);
        1: addr = glb_addr(GLB_INSTANCE);
        2: begin
          addr = glb_addr(GLB_LOCK);
          wdata[LOCK_SOFTWARE_BIT] = 1'b0;
        end
        3: addr = glb_addr(GLB_IRQ_ENABLE);
        4: addr = glb_addr(GLB_IRQ_RAW);
        5: addr = glb_addr(8'h1C + 8'(4 * (rnd() % 56)));
        6: addr = glb_addr(GLB_BIST_PASS);
        7: addr = {8'(rnd_range(10, 255)), 8'(rnd())};
        8: addr = glb_addr(8'(rnd())) | 16'(rnd_range(1, 3));
        default: addr = proc_addr(PROC_GPR0 + 8'(4 * (rnd() % NUM_GPR)));
      endcase
      if (kind == 7 || kind == 8) begin
        exp_err  = 1'b1;
        expected = '0;
      end else if (kind == 9) begin
        exp_err  = 1'b0;
        expected = write ? '0 : gpr[(addr[7:0] - PROC_GPR0) / 4];
        if (write) gpr[(addr[7:0] - PROC_GPR0) / 4] = wdata;
      end else begin
        glb_access(g, write, addr[7:0], wdata, exp_err, expected);
        if (write || exp_err) expected = '0;
        if (kind == 6 && !write) expected = bist;
      end
      regacc(0, write, addr, wdata, rdata, err);
      check_eq(err, exp_err, $sformatf("REGACC %s 0x%04h error", write ? "write" : "read", addr));
      check_eq(rdata, expected, $sformatf("REGACC %s 0x%04h rdata", write ? "write" : "read",
                                          addr));
    end
    // Writes by the TAP are what APB reads
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'(g.irq_enable), "IRQ_ENABLE through APB");
    for (int i = 0; i < NUM_GPR; i++)
      apb_expect(proc_addr(PROC_GPR0 + 8'(4 * i)), gpr[i], $sformatf("R%0d through APB", i));
  endtask

  // Scans a REGACC command that stays in Pause-DR between capture and update
  task automatic regacc_scan_paused(input logic write, input logic [15:0] addr,
                                    input logic [31:0] wdata, input int unsigned pause,
                                    output regacc_capture_t cap);
    logic [255:0] tdi = '0;
    logic [255:0] tdo;
    tdi[NQ - 1 +: REGACC_W] = regacc_pack(write, addr, wdata);
    tb.u_jtag.goto_state(TAP_SHIFT_DR);
    tb.u_jtag.shift_bits(REGACC_W + NQ - 1, tdi, tdo);
    tb.u_jtag.goto_state(TAP_PAUSE_DR);
    tb.u_jtag.clock_n(1'b0, pause);
    tb.u_jtag.goto_state(TAP_UPDATE_DR);
    tb.u_jtag.goto_state(TAP_RUN_TEST_IDLE);
    cap = regacc_unpack(tdo[NQ - 1 +: REGACC_W]);
  endtask

  // An access started while the previous one is in flight is dropped with
  // overrun, also when the previous one finishes before the Update-DR
  task automatic t_regacc_overrun();
    regacc_capture_t cap;
    logic [31:0] x;
    logic [31:0] y;
    logic [31:0] rdata;
    logic        err;
    tb.u_jtag.set_period(20.84ns);
    boot(1'b0);
    jtag_trst();
    jtag_ir_ok(0, IR_REGACC);
    for (int round = 0; round < 2; round++) begin
      x = 32'(rnd()) & 32'h7FFF;
      y = ~x & 32'h7FFF;
      tb.u_jtag.idle(30);
      regacc_scan(0, 1'b1, glb_addr(GLB_IRQ_ENABLE), x, cap);
      check_eq(cap.busy, 1'b0, $sformatf("round %0d: busy with nothing in flight", round));
      if (round == 0) begin
        regacc_scan(0, 1'b1, glb_addr(GLB_IRQ_ENABLE), y, cap);
      end else begin
        regacc_scan_paused(1'b1, glb_addr(GLB_IRQ_ENABLE), y, 60, cap);
      end
      check_eq({cap.busy, cap.done}, 2'b10,
               $sformatf("round %0d: {busy,done} while the first access is in flight", round));
      tb.u_jtag.idle(30);
      regacc_scan(0, 1'b0, glb_addr(GLB_IRQ_ENABLE), '0, cap);
      check_eq({cap.busy, cap.overrun, cap.error, cap.done}, 4'b0101,
               $sformatf("round %0d: {busy,overrun,error,done} after the dropped access", round));
      check_eq(cap.rdata, 32'h0, "rdata of the first (write) access");
      tb.u_jtag.idle(30);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.overrun, cap.error, cap.done}, 3'b001, "read after overrun");
      check_eq(cap.rdata, x, "the dropped write never happened");
      apb_expect(glb_addr(GLB_IRQ_ENABLE), x, "IRQ_ENABLE through APB");
      tb.u_jtag.idle(30);
    end
    regacc(0, 1'b0, glb_addr(GLB_INSTANCE), '0, rdata, err);
    check_eq({err, rdata}, 33'h0, "normal access after overrun");
  endtask

  // Test-Logic-Reset and TRST amid REGACC traffic neither replay an access nor
  // show a stale done (DR-4). The TAP's program window address is the witness:
  // every PROG_DATA access advances it once.
  task automatic t_regacc_tlr();
    regacc_capture_t cap;
    logic [31:0] rdata;
    logic [31:0] words [4];
    logic [31:0] sentinel [4];
    logic        err;
    int unsigned taken = 0;
    localparam logic [15:0] BASE = 16'h0200;
    watchdog_limit = 2_000_000;
    boot(1'b0);
    jtag_trst();
    for (int i = 0; i < 4; i++) begin
      sentinel[i] = rnd();
      words[i]    = rnd();
    end
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 4; i++) apb_wr_ok(proc_addr(PROC_PROG_DATA), sentinel[i]);
    // Odd number of accesses, so both toggles sit at 1 before the reset
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'(BASE), rdata, err);
    regacc(0, 1'b1, proc_addr(PROC_PROG_DATA), words[0], rdata, err);
    check(!err, "program word write by REGACC");
    tb.u_jtag.idle(30);
    regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
    check_eq(cap.done, 1'b1, "poll access done");
    tb.u_jtag.idle(30);
    // Part 1: idle TLR
    jtag_tlr();
    tb.u_jtag.idle(30);
    jtag_ir_ok(0, IR_REGACC);
    regacc_scan(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, cap);
    check_eq({cap.rdata, cap.overrun, cap.error, cap.done}, 35'h0, "host view after TLR");
    tb.u_jtag.idle(30);
    regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
    check_eq({cap.overrun, cap.error, cap.done}, 3'b001, "first access after TLR done");
    check_eq(cap.rdata, 32'(BASE + 1), "TAP window after TLR: no replay");
    tb.u_jtag.idle(30);
    // Parts 2 and 3: TLR and TRST right after the Update-DR of a window write
    for (int part = 1; part <= 2; part++) begin
      regacc_scan(0, 1'b1, proc_addr(PROC_PROG_DATA), words[part], cap);
      check_eq(cap.done, 1'b1, "previous access done before the window write");
      if (part == 1) jtag_tlr();
      else           jtag_trst();
      tb.u_jtag.idle(40);
      jtag_ir_ok(0, IR_REGACC);
      regacc_scan(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, cap);
      check_eq({cap.rdata, cap.overrun, cap.error, cap.done}, 35'h0,
               $sformatf("part %0d: the dropped access never shows done", part));
      tb.u_jtag.idle(30);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.overrun, cap.error, cap.done}, 3'b001, "access after the reset done");
      check_eq(cap.rdata, 32'(BASE + 1 + part),
               $sformatf("part %0d: the write ran exactly once", part));
      tb.u_jtag.idle(30);
    end
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 4; i++)
      apb_expect(proc_addr(PROC_PROG_DATA), (i < 3) ? words[i] : sentinel[i],
                 $sformatf("program word %0d", i));
  endtask

  // Stops the i_clk of quadrant 0 so an access stays in flight; APB of
  // quadrant 0 must not be used until it runs again
  task automatic hold_i_clk(input bit hold);
    tb.set_clk_en(0, !hold);
  endtask

  // Busy bit read across Test-Logic-Reset, TRST and a functional reset with
  // an access in flight; the access runs exactly once and the bit clears
  task automatic t_regacc_inflight_tlr();
    regacc_capture_t cap;
    logic [31:0]  rdata;
    logic [31:0]  words [2];
    logic [31:0]  enable;
    logic [255:0] tdo;
    logic         err;
    localparam logic [15:0] BASE = 16'h0300;
    watchdog_limit = 2_000_000;
    boot(1'b0);
    jtag_trst();
    for (int i = 0; i < 2; i++) words[i] = rnd();
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 2; i++) apb_wr_ok(proc_addr(PROC_PROG_DATA), ~words[i]);
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'(BASE), rdata, err);
    check(!err, "TAP window address write");

    // Parts 0 and 1: Test-Logic-Reset by TMS and TRST
    for (int part = 0; part < 2; part++) begin
      tb.u_jtag.idle(30);
      hold_i_clk(1'b1);
      regacc_scan(0, 1'b1, proc_addr(PROC_PROG_DATA), words[part], cap);
      check_eq({cap.busy, cap.done}, 2'b01, $sformatf("part %0d: capture of the window write",
                                                      part));
      tb.u_jtag.idle(20);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.busy, cap.overrun, cap.done}, 3'b100,
               $sformatf("part %0d: {busy,overrun,done} with the write in flight", part));
      tb.u_jtag.idle(4);
      if (part == 0) jtag_tlr();
      else jtag_trst();
      tb.u_jtag.idle(4);
      jtag_ir_ok(0, IR_REGACC);
      tb.u_jtag.idle(2);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.rdata, cap.busy, cap.overrun, cap.error, cap.done}, {32'h0, 4'b1000},
               $sformatf("part %0d: host view after the reset, write in flight", part));
      tb.u_jtag.idle(8);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.rdata, cap.busy, cap.overrun, cap.error, cap.done}, {32'h0, 4'b1100},
               $sformatf("part %0d: dropped command after the reset", part));
      hold_i_clk(1'b0);
      tb.u_jtag.idle(8);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.rdata, cap.busy, cap.overrun, cap.error, cap.done}, {32'h0, 4'b0100},
               $sformatf("part %0d: busy clear, the lost answer never shows done", part));
      tb.u_jtag.idle(8);
      regacc_scan(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, cap);
      check_eq({cap.busy, cap.overrun, cap.error, cap.done}, 4'b0001,
               $sformatf("part %0d: ID read after the clear", part));
      check_eq(cap.rdata, idcode(2'd0), "ID read data");
      tb.u_jtag.idle(8);
      regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
      check_eq({cap.busy, cap.done}, 2'b01, "window address read done");
      check_eq(cap.rdata, 32'(BASE + part + 1),
               $sformatf("part %0d: the write in flight ran exactly once", part));
    end
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 2; i++)
      apb_expect(proc_addr(PROC_PROG_DATA), words[i], $sformatf("program word %0d", i));

    // Part 2: functional reset. A capture in reset shows busy; a command
    // whose capture fell in the reset is dropped after it with overrun
    tb.u_jtag.idle(30);
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0000_0011);
    tb.assert_reset(0, 1'b0);
    wait_cycles(20);
    tb.u_jtag.idle(4);
    regacc_scan(0, 1'b1, glb_addr(GLB_IRQ_ENABLE), 32'h0000_0022, cap);
    check_eq({cap.rdata, cap.busy, cap.overrun, cap.error, cap.done}, {32'h0, 4'b1000},
             "capture during functional reset");
    do enable = rnd() & 32'h7FFF; while (enable == 32'h0 || enable == 32'h22);
    tb.u_jtag.goto_state(TAP_SHIFT_DR);
    tb.u_jtag.shift_bits(REGACC_W + NQ - 1,
                         256'(regacc_pack(1'b1, glb_addr(GLB_IRQ_ENABLE), enable)) << (NQ - 1),
                         tdo);
    cap = regacc_unpack(tdo[NQ - 1 +: REGACC_W]);
    check_eq({cap.busy, cap.overrun, cap.done}, 3'b100,
             "capture in reset: the Update-DR in reset set nothing");
    tb.u_jtag.goto_state(TAP_PAUSE_DR);
    tb.release_reset(0, 1'b0);
    wait_cycles(40);
    tb.u_jtag.clock_n(1'b0, 6);
    tb.u_jtag.goto_state(TAP_RUN_TEST_IDLE);
    tb.u_jtag.idle(8);
    regacc_scan(0, 1'b0, glb_addr(GLB_IRQ_ENABLE), '0, cap);
    check_eq({cap.rdata, cap.busy, cap.overrun, cap.error, cap.done}, {32'h0, 4'b0100},
             "command whose capture fell in the reset dropped with overrun");
    tb.u_jtag.idle(8);
    regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
    check_eq({cap.busy, cap.overrun, cap.error, cap.done}, 4'b0001, "first access after the reset");
    check_eq(cap.rdata, 32'h0, "IRQ_ENABLE reset, no write from the reset window landed");
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'h0, "IRQ_ENABLE through APB");
  endtask

  // Host rule after Test-Logic-Reset: no resynchronizing reads, the next
  // command is repeated while its capture shows busy. Write A stays in
  // flight across the reset, B is repeated until taken, C follows; each runs
  // once and no dropped scan reaches the bus.
  task automatic t_tlr_resync();
    regacc_capture_t cap;
    logic [31:0] rdata;
    logic [31:0] words [3];
    logic        err;
    int unsigned tries;
    localparam logic [15:0] BASE = 16'h0380;
    watchdog_limit = 2_000_000;
    boot(1'b0);
    jtag_trst();
    for (int i = 0; i < 3; i++) words[i] = rnd();
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 4; i++) apb_wr_ok(proc_addr(PROC_PROG_DATA), 32'hA5A5_0000 | 32'(i));
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'(BASE), rdata, err);
    check(!err, "TAP window address write");
    tb.u_jtag.idle(30);

    // A, held in flight across Test-Logic-Reset
    hold_i_clk(1'b1);
    regacc_cmd(0, 1'b1, proc_addr(PROC_PROG_DATA), words[0], cap);
    tb.u_jtag.idle(8);
    jtag_tlr();

    // B by the host rule; the i_clk side restarts after a few dropped scans
    tries = 0;
    jtag_ir_ok(0, IR_REGACC);
    forever begin
      regacc_scan(0, 1'b1, proc_addr(PROC_PROG_DATA), words[1], cap);
      if (!cap.busy) break;
      check_eq(cap.done, 1'b0, "no done while busy after the reset");
      tries++;
      if (tries == 3) hold_i_clk(1'b0);
      if (tries > 40) begin
        fail("B never taken");
        break;
      end
      tb.u_jtag.idle(8);
    end
    check(tries >= 3, $sformatf("B was dropped %0d times while A was held", tries));
    check_eq({cap.overrun, cap.error, cap.done}, 3'b100,
             "capture that takes B: A's answer lost to the reset, B's retries overran");

    // C, then the witness
    tb.u_jtag.idle(8);
    regacc_cmd(0, 1'b1, proc_addr(PROC_PROG_DATA), words[2], cap);
    check_eq({cap.busy, cap.overrun, cap.error, cap.done}, 4'b0001, "capture that takes C");
    regacc(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, rdata, err);
    check_eq({err, rdata}, {1'b0, 32'(BASE + 3)}, "A, B and C each ran once");
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'(BASE));
    for (int i = 0; i < 3; i++)
      apb_expect(proc_addr(PROC_PROG_DATA), words[i], $sformatf("program word %0d", i));
    apb_expect(proc_addr(PROC_PROG_DATA), 32'hA5A5_0003, "word after C untouched");
  endtask

  // ===========================================================================
  // Program loading
  // ===========================================================================
  task automatic t_prog_load();
    iss_t        s;
    logic [31:0] rdata;
    logic [31:0] status;
    logic        err;
    int unsigned half;
    int unsigned wait_at;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    jtag_trst();
    iss_init(s);
    asm_start();
    void'(a_ldi(1, 16'(rnd())));
    void'(a_ldi(2, 16'd5));
    void'(a_loopr(2));
    void'(a_addi(1, 3));
    void'(a_addi(3, -1));
    void'(a_endl());
    void'(a_li32(4, rnd()));
    void'(a_mov(5, 4));
    void'(a_fset(16'h0100));
    for (int i = 0; i < 10; i++) void'(a_addi(6, int'(rnd() % 100)));
    void'(a_halt(16'h0A11));
    half = size / 2;
    // Interleave: APB loads the first half, the TAP the second
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'h0);
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'(half), rdata, err);
    for (int unsigned a = 0; a < half || half + a < size; a++) begin
      if (a < half) apb_wr_ok(proc_addr(PROC_PROG_DATA), image[a]);
      if (half + a < size) begin
        regacc(0, 1'b1, proc_addr(PROC_PROG_DATA), image[half + a], rdata, err);
        check(!err, "REGACC program write");
      end
    end
    apb_expect(proc_addr(PROC_PROG_ADDR), 32'(half), "APB window address");
    regacc(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, rdata, err);
    check_eq(rdata, 32'(size), "TAP window address");
    // Read back through the other master
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'h0);
    for (int unsigned a = 0; a < size; a++)
      apb_expect(proc_addr(PROC_PROG_DATA), image[a], $sformatf("program word %0d by APB", a));
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'h0, rdata, err);
    for (int unsigned a = 0; a < 4; a++) begin
      regacc(0, 1'b0, proc_addr(PROC_PROG_DATA), '0, rdata, err);
      check_eq(rdata, image[a], $sformatf("program word %0d by REGACC", a));
    end
    iss_start(s, 0);
    iss_run(s, image, 100_000);
    proc_start(0);
    proc_wait_stop(500, status);
    proc_expect(s, "loaded program");
    // Writes while running answer error and move nothing
    asm_start();
    org(16'h0400);
    void'(a_ldi(7, 16'h1234));
    wait_at = a_waiti(20'd60000);
    void'(a_halt(16'h0002));
    proc_load_apb(16'h0400, size);
    proc_start(16'h0400);
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'h0400);
    apb_wr(proc_addr(PROC_PROG_DATA), 32'hDEAD_BEEF, err);
    check_eq(err, 1'b1, "APB program write while running");
    apb_rd(proc_addr(PROC_PROG_DATA), rdata, err);
    check_eq(err, 1'b1, "APB program read while running");
    apb_expect(proc_addr(PROC_PROG_ADDR), 32'h0400, "window address unchanged");
    regacc(0, 1'b1, proc_addr(PROC_PROG_DATA), 32'hDEAD_BEEF, rdata, err);
    check_eq(err, 1'b1, "REGACC program write while running");
    apb_wr(proc_addr(PROC_GPR0), 32'h5, err);
    check_eq(err, 1'b1, "GPR write while running");
    apb_wr(proc_addr(PROC_FLAGS), 32'h5, err);
    check_eq(err, 1'b1, "FLAGS write while running");
    apb_wr(proc_addr(PROC_CTRL), 32'h1, err);
    check_eq(err, 1'b1, "START while running");
    apb_wr(proc_addr(PROC_CTRL), 32'h3, err);
    check_eq(err, 1'b1, "START with ABORT");
    apb_expect(proc_addr(PROC_STATUS), 32'(PROC_RUNNING), "still running");
    apb_wr_ok(proc_addr(PROC_CTRL), 32'h2 | (32'h0400 << CTRL_PC_LSB));
    proc_wait_stop(50, status);
    check_eq(status, {16'h0, 8'h0, PERR_ABORT, 1'b0, PROC_ERROR}, "STATUS after ABORT");
    apb_expect(proc_addr(PROC_ERR_PC), 32'(wait_at), "ERR_PC after ABORT");
    apb_wr_ok(proc_addr(PROC_PROG_ADDR), 32'h0400);
    for (int unsigned a = 16'h0400; a < size; a++)
      apb_expect(proc_addr(PROC_PROG_DATA), image[a], "program unchanged by refused writes");
  endtask

  // ===========================================================================
  // Processor instruction classes
  // ===========================================================================
  // Flow, registers, flags, nested loops to depth 4 and calls to depth 8
  task automatic t_proc_flow();
    iss_t        s;
    int unsigned fn [9];
    int unsigned at;
    int unsigned l_skip;
    int unsigned l_back;
    int unsigned l_jfs;
    int unsigned l_jfc;
    logic [31:0] v;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    iss_init(s);
    asm_start();
    // Arithmetic and moves
    void'(a_li32(0, rnd()));
    void'(a_li32(1, rnd()));
    void'(a_mov(2, 0));
    void'(a_addi(2, -int'(rnd() % 30000)));
    void'(a_lui(1, 16'(rnd())));
    void'(a_ldi(7, 16'd4));
    // Loops nested four deep; LOOPI 0 runs its body once
    void'(a_loopi(3));
    void'(a_loopi(2));
    void'(a_loopr(7));
    void'(a_loopi(0));
    void'(a_addi(3, 1));
    void'(a_endl());
    void'(a_addi(4, 3));
    void'(a_endl());
    void'(a_addi(5, -1));
    void'(a_endl());
    void'(a_addi(6, 1000));
    void'(a_endl());
    // Counting loop on JRNZ, then JRZ
    void'(a_ldi(7, 16'd5));
    l_back = a_addi(7, -1);
    void'(a_addi(0, 7));
    void'(a_jrnz(7, l_back));
    l_skip = a_jrz(7, 0);
    void'(a_addi(0, 1));
    patch(l_skip, here());
    // Flags and conditional jumps
    void'(a_fsel(16'd9));
    void'(a_fset(16'h00A0));
    void'(a_fclr(16'h0020));
    l_jfs = a_jfs(7, 0);
    void'(a_addi(1, 5));
    patch(l_jfs, here());
    l_jfc = a_jfc(5, 0);
    void'(a_addi(1, 11));
    patch(l_jfc, here());
    l_jfs = a_jfs(5, 0);
    void'(a_addi(1, 13));
    patch(l_jfs, here());
    // Waits
    void'(a_waiti(20'd25));
    void'(a_ldi(6, 16'd0));
    void'(a_waitr(6));
    void'(a_nop());
    // Bus reads and writes by the processor
    void'(a_rrd(4, glb_addr(GLB_ID)));
    void'(a_rrd(5, glb_addr(GLB_INSTANCE)));
    void'(a_ldi(6, 16'h0123));
    void'(a_rwr(glb_addr(GLB_IRQ_ENABLE), 6));
    void'(a_rrd(6, glb_addr(GLB_IRQ_ENABLE)));
    // Register wait: a match, then a timeout into the selected flag
    void'(a_ldi(1, 16'h0123));
    void'(a_ldi(2, 16'hFFFF));
    void'(a_ldi(7, 16'd40));
    void'(a_fsel(16'd12));
    void'(a_rwait(glb_addr(GLB_IRQ_ENABLE), 1, 2, 7));
    void'(a_ldi(1, 16'h0124));
    void'(a_fsel(16'd13));
    void'(a_rwait(glb_addr(GLB_IRQ_ENABLE), 1, 2, 7));
    // Endpoint sync with an empty mask ends at once without a flag
    void'(a_ldi(4, 16'd0));
    void'(a_nsync(4, 7));
    void'(a_nsync(4, 7));
    // Calls eight deep; the innermost takes a snapshot of the depth counter
    at = a_call(0);
    void'(a_halt(16'hBEEF));
    for (int d = 1; d <= 8; d++) begin
      fn[d] = here();
      patch((d == 1) ? at : fn[d-1], fn[d]);
      if (d < 8) void'(a_call(0));
      else       void'(a_addi(3, 100));
      void'(a_addi(3, 1));
      void'(a_ret());
    end
    proc_run_compare(s, 0, "flow program");
    apb_rd_ok(glb_addr(GLB_IRQ_STATUS), v);
    check_eq(v[IRQ_PROC_HALT], 1'b1, "halt interrupt cause");
    check_eq(v[IRQ_PROC_ERROR], 1'b0, "no error cause");
    apb_expect(proc_addr(PROC_PC), 32'(at + 1), "PC at the HALT");
  endtask

  // Every error stop, each in its own run
  task automatic t_proc_errors();
    iss_t        s;
    logic [31:0] v;
    logic [31:0] status;
    int unsigned cases = 11;
    watchdog_limit = 4_000_000;
    boot(1'b0);
    iss_init(s);
    for (int c = 0; c < int'(cases); c++) begin
      asm_start();
      case (c)
        0: begin
          for (int d = 0; d < 9; d++) void'(a_call(here() + 1));
          void'(a_halt(16'h1));
        end
        1: begin
          void'(a_nop());
          void'(a_ret());
        end
        2: begin
          for (int d = 0; d < 5; d++) void'(a_loopi(2));
          void'(a_halt(16'h2));
        end
        3: begin
          void'(a_loopi(2));
          void'(a_endl());
          void'(a_endl());
          void'(a_halt(16'h3));
        end
        4: begin
          void'(a_nop());
          void'(a_word({6'(rnd_range(8'h22, 8'h3F)), 26'(rnd())}));
        end
        5: begin
          void'(a_ldi(1, 16'd8));
          void'(a_word(enc(OP_SHIFT, 1, 0, 0, 16'h0050 | 16'(rnd_range(0, 2) << 5))));
          void'(a_word(32'h0));
        end
        6: begin
          void'(a_ldi(1, 16'd8));
          void'(a_word(enc(OP_RUNCLK, 1, 0, 0, 16'h0070)));
        end
        7: void'(a_rrd(2, {8'(rnd_range(10, 255)), 8'h00}));
        8: begin
          void'(a_ldi(3, 16'h55));
          void'(a_rwr(glb_addr(GLB_ID), 3));
        end
        9: begin
          org(PROG_DEPTH - 2);
          void'(a_nop());
          void'(a_nop());
        end
        default: begin
          org(PROG_DEPTH - 3);
          void'(a_ldi(1, 16'd64));
          void'(a_shift(1, TARGET_CHAIN0, 1'b0, 1'b0, 1'b0));
          void'(a_nop());
        end
      endcase
      if (c >= 9) begin
        proc_load_apb(PROG_DEPTH - 3, PROG_DEPTH);
        iss_start(s, PROG_DEPTH - 3);
        iss_run(s, image, 10_000);
        proc_start(PROG_DEPTH - 3);
        proc_wait_stop(200, status);
        proc_expect(s, $sformatf("error case %0d", c));
      end else begin
        proc_run_compare(s, 0, $sformatf("error case %0d", c));
      end
      check_eq(s.status, PROC_ERROR, $sformatf("error case %0d stops with an error", c));
      apb_rd_ok(glb_addr(GLB_IRQ_STATUS), v);
      check_eq(v[IRQ_PROC_ERROR], 1'b1, $sformatf("error case %0d raises the error cause", c));
      apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'h3);
    end
  endtask

  // SYNCO drives the pins; SYNCW matches an answer or times out into the flag
  task automatic t_proc_sync();
    iss_t        s;
    logic [31:0] v;
    int unsigned d0;
    watchdog_limit = 2_000_000;
    boot(1'b0);
    iss_init(s);
    d0 = rnd_range(5, 60);
    `KD_Q0.u_sync.configure(0, d0, 1'b0);
    `KD_Q0.u_sync.configure(1, 1, 1'b1);
    `KD_Q0.u_sync.configure(2, 3, 1'b0);
    `KD_Q0.u_sync.configure(3, 1, 1'b1);
    asm_start();
    void'(a_fsel(16'd4));
    void'(a_synco(4'b0101, 4'b0101));
    void'(a_ldi(1, 16'(d0 + 20)));
    void'(a_syncw(0, 1'b1, 1));
    void'(a_fsel(16'd6));
    void'(a_ldi(2, 16'd40));
    void'(a_synco(4'b0010, 4'b0010));
    void'(a_syncw(1, 1'b1, 2));
    void'(a_syncw(2, 1'b1, 2));
    void'(a_synco(4'b1111, 4'b1000));
    void'(a_fsel(16'd11));
    void'(a_ldi(3, 16'd0));
    void'(a_syncw(3, 1'b0, 3));
    void'(a_halt(16'h5));
    s.sync_timeout = '{1'b0, 1'b1, 1'b0, 1'b0};
    proc_run_compare(s, 0, "sync program");
    check_eq(tb.g_quad[0].u_quad.sync_out, 4'b1000, "sync pins after the program");
    apb_rd_ok(proc_addr(PROC_SYNC), v);
    check_eq(v[3:0], 4'b1000, "SYNC register outputs");
    wait_cycles(d0 + 10);
    apb_rd_ok(proc_addr(PROC_SYNC), v);
    check_eq(v[7:4], `KD_Q0.sync_in, "SYNC register inputs");
  endtask

  // ===========================================================================
  // External TAP master
  // ===========================================================================
  // TCK phase monitor of the external master
  int unsigned xtck_high_run = 0;
  int unsigned xtck_low_run  = 0;
  int unsigned xtck_high_min = '1;
  int unsigned xtck_high_max = 0;
  int unsigned xtck_low_min  = '1;
  longint unsigned xtck_rises = 0;

  always @(posedge tb.clk) begin
    if (tb.g_quad[0].u_quad.xtck) begin
      if (xtck_low_run != 0) begin
        if (xtck_low_run < xtck_low_min) xtck_low_min = xtck_low_run;
        xtck_rises++;
      end
      xtck_low_run = 0;
      xtck_high_run++;
    end else begin
      if (xtck_high_run != 0) begin
        if (xtck_high_run < xtck_high_min) xtck_high_min = xtck_high_run;
        if (xtck_high_run > xtck_high_max) xtck_high_max = xtck_high_run;
      end
      xtck_high_run = 0;
      xtck_low_run++;
    end
  end

  // Program helpers that also step a private copy of the board model, so the
  // expected words in the program come from the model
  function automatic logic [ISS_SHIFT_MAX-1:0] xsim_shift(inout xchain_t c,
                                                          input int unsigned n,
                                                          input logic [ISS_SHIFT_MAX-1:0] stim,
                                                          input bit exit_last);
    logic [ISS_SHIFT_MAX-1:0] unload = '0;
    for (int unsigned k = 0; k < n; k++)
      unload[k] = xchain_period(c, exit_last && (k == n - 1), stim[k]);
    return unload;
  endfunction

  function automatic void xsim_tms(inout xchain_t c, input int unsigned n,
                                   input logic [31:0] tms);
    for (int unsigned k = 0; k < n; k++) void'(xchain_period(c, tms[k], 1'b0));
  endfunction

  function automatic void x_tms(inout xchain_t c, input int unsigned n, input logic [31:0] tms);
    void'(a_xtms(n, tms));
    xsim_tms(c, n, tms);
  endfunction

  // SHIFT r_len bits on the external target; mismatch -1 none, else the bit
  // to corrupt; flips are corrupted bits outside the mask
  function automatic void x_shift(inout xchain_t c, input int unsigned ra, input int unsigned n,
                                  input logic [ISS_SHIFT_MAX-1:0] stim, input bit capture,
                                  input int mismatch, input int unsigned flips);
    logic [ISS_SHIFT_MAX-1:0] unload = xsim_shift(c, n, stim, 1'b1);
    logic [ISS_SHIFT_MAX-1:0] mask   = '0;
    logic [ISS_SHIFT_MAX-1:0] expect_bits;
    int unsigned              pos;
    for (int unsigned k = 0; k < n; k++) mask[k] = 1'b1;
    expect_bits = unload;
    for (int unsigned f = 0; f < flips; f++) begin
      pos = rnd() % n;
      if (int'(pos) == mismatch) continue;
      mask[pos]        = 1'b0;
      expect_bits[pos] = ~expect_bits[pos];
    end
    if (mismatch >= 0) begin
      mask[mismatch]        = 1'b1;
      expect_bits[mismatch] = ~expect_bits[mismatch];
    end
    void'(a_shift(ra, TARGET_EXT, 1'b1, capture, 1'b1));
    a_shift_data(n, 1'b1, stim, expect_bits, mask);
  endfunction

  function automatic logic [ISS_SHIFT_MAX-1:0] rnd_bits();
    logic [ISS_SHIFT_MAX-1:0] v;
    for (int i = 0; i < ISS_SHIFT_MAX / 32; i++) v[32*i +: 32] = rnd();
    return v;
  endfunction

  // Shift-compare through two board devices at divider div with a board delay
  // of most of a TCK period (DR-10); mismatches count only under the mask
  task automatic t_xtap(input int unsigned div, input realtime delay);
    iss_t        s;
    xchain_t     c;
    logic [ISS_SHIFT_MAX-1:0] stim;
    int unsigned drl = XDEV0_USER_LEN + XDEV1_USER_LEN;
    longint unsigned tck0;
    logic [31:0] v;
    watchdog_limit = (div > 64) ? 6_000_000 : 1_000_000;
    boot(1'b0);
    iss_init(s);
    `KD_Q0.u_xtap.board_delay = delay;
    $display("INFO %s: divider %0d, TCK %0.1f ns, board delay %0.1f ns", test_name, div,
             2.604 * div, delay);
    check_eq({`KD_Q0.xtck, `KD_Q0.xtms, `KD_Q0.xtdi, `KD_Q0.xtrst_n}, 4'b0111,
             "external master pins at reset");
    xchain_trst(c);
    asm_start();
    void'(a_li32(0, xcfg_value(div, 0)));
    void'(a_xcfg(0));
    void'(a_xtrst(2));
    xchain_trst(c);
    // Test-Logic-Reset to Shift-IR, then both user instructions
    x_tms(c, 5, 32'b00110);
    void'(a_ldi(1, 16'(XDEV_IR_TOTAL)));
    stim = '0;
    stim[5:0] = XDEV1_USER_CODE[5:0];
    stim[9:6] = XDEV0_USER_CODE[3:0];
    void'(a_fsel(16'd0));
    x_shift(c, 1, XDEV_IR_TOTAL, stim, 1'b1, -1, 0);
    x_tms(c, 4, 32'b0011);
    // User registers: plain compare, masked-out differences, one real miss
    void'(a_ldi(2, 16'(drl)));
    x_shift(c, 2, drl, rnd_bits(), 1'b1, -1, 0);
    x_tms(c, 4, 32'b0011);
    void'(a_fsel(16'd1));
    x_shift(c, 2, drl, rnd_bits(), 1'b0, -1, 6);
    x_tms(c, 4, 32'b0011);
    void'(a_fsel(16'd2));
    x_shift(c, 2, drl, rnd_bits(), 1'b1, int'(rnd() % drl), 3);
    x_tms(c, 2, 32'b01);
    // Clocks in Run-Test/Idle, then both IDCODEs after a TMS reset
    void'(a_ldi(3, 16'd13));
    void'(a_runclk(3, TARGET_EXT));
    for (int i = 0; i < 13; i++) void'(xchain_period(c, 1'b0, 1'b0));
    x_tms(c, 9, 32'b0_0101_1111);
    void'(a_fsel(16'd3));
    void'(a_ldi(4, 16'd64));
    x_shift(c, 4, 64, rnd_bits(), 1'b1, -1, 0);
    x_tms(c, 2, 32'b01);
    void'(a_halt(16'h0077));
    check_eq(s.xchain[0].state, TAP_TEST_LOGIC_RESET, "model start state");
    tck0 = `KD_Q0.u_xtap.u_dev0.tck_count;
    xtck_high_min = '1;
    xtck_high_max = 0;
    xtck_low_min  = '1;
    proc_run_compare(s, 0, "external master program", 20000);
    // The model agrees with the program's own expectations
    check_eq(s.flags, 16'h0004, "model flags");
    cap_expect(s, 0, s.cap_wptr, "external captures");
    check_eq(s.cap[s.cap_wptr - 2], xdev_idcode(1), "IDCODE of board device 1 captured");
    check_eq(s.cap[s.cap_wptr - 1], xdev_idcode(0), "IDCODE of board device 0 captured");
    // Board devices ended where the model says
    check_eq(`KD_Q0.u_xtap.u_dev0.state, s.xchain[0].state, "board device 0 state");
    check_eq(`KD_Q0.u_xtap.u_dev1.state, s.xchain[1].state, "board device 1 state");
    check_eq(`KD_Q0.u_xtap.u_dev0.user_r, s.xchain[0].user_r, "board device 0 user register");
    check_eq(`KD_Q0.u_xtap.u_dev1.user_r, s.xchain[1].user_r, "board device 1 user register");
    check_eq(`KD_Q0.u_xtap.u_dev0.tck_count - tck0, s.ext_tcks, "TCK periods");
    check_eq(`KD_Q0.u_xtap.u_dev0.trst_count > 0, 1'b1, "XTRST reached the board");
    check_eq(xtck_high_min, div / 2, "TCK high phase, shortest");
    check_eq(xtck_high_max, div / 2, "TCK high phase, longest");
    check(xtck_low_min >= div / 2, $sformatf("TCK low phase %0d below D/2", xtck_low_min));
    check_eq(`KD_Q0.xtck, 1'b0, "TCK low after the program");
    check_eq(`KD_Q0.xtrst_n, 1'b1, "TRST released after the program");
    apb_rd_ok(proc_addr(PROC_XCFG), v);
    check_eq(v, xcfg_read(9'(div), 9'(div - 1)), "XCFG effective values");
  endtask

  // A sample point earlier than the board delay reads the previous bit, so the
  // board delay of the model is real; the default sample point reads it right
  task automatic t_xtap_late_sample();
    logic [31:0] v;
    logic [31:0] status;
    logic [ISS_SHIFT_MAX-1:0] expect_bits;
    logic [ISS_SHIFT_MAX-1:0] mask;
    watchdog_limit = 1_000_000;
    boot(1'b0);
    `KD_Q0.u_xtap.board_delay = 14.0ns;
    expect_bits = '0;
    expect_bits[63:0] = {xdev_idcode(0), xdev_idcode(1)};
    mask = '0;
    mask[63:0] = '1;
    asm_start();
    void'(a_ldi(4, 16'd64));
    for (int round = 0; round < 2; round++) begin
      void'(a_li32(0, xcfg_value(8, (round == 0) ? 3 : 0)));
      void'(a_xcfg(0));
      void'(a_xtrst(1));
      void'(a_xtms(4, 32'b0010));
      void'(a_fsel(16'(round)));
      void'(a_shift(4, TARGET_EXT, 1'b1, 1'b1, 1'b1));
      a_shift_data(64, 1'b1, rnd_bits(), expect_bits, mask);
      void'(a_xtms(2, 32'b01));
    end
    void'(a_halt(16'h0));
    proc_load_apb(0, size);
    apb_wr_ok(proc_addr(PROC_CAP_WPTR), 32'h0);
    proc_start(0);
    proc_wait_stop(20000, status);
    check_eq(status[2:0], PROC_HALTED, "program halts");
    apb_expect(proc_addr(PROC_FLAGS), 32'h1, "only the early sample point misses");
    apb_wr_ok(proc_addr(PROC_CAP_ADDR), 32'h0);
    apb_rd_ok(proc_addr(PROC_CAP_DATA), v);
    check_eq(v, {xdev_idcode(1)[30:0], 1'b1}, "early sample point reads one bit late");
    apb_wr_ok(proc_addr(PROC_CAP_ADDR), 32'h2);
    apb_rd_ok(proc_addr(PROC_CAP_DATA), v);
    check_eq(v, xdev_idcode(1), "default sample point reads the IDCODE");
  endtask

  // ===========================================================================
  // Chain ports
  // ===========================================================================
  task automatic t_chain_shift();
    iss_t        s;
    int unsigned len [NUM_CHAIN_PORTS];
    logic [ISS_SHIFT_MAX-1:0] st [4];
    logic [ISS_SHIFT_MAX-1:0] hash;
    logic [ISS_SHIFT_MAX-1:0] mask;
    logic [ISS_SHIFT_MAX-1:0] ex;
    logic [ISS_SHIFT_MAX-1:0] ones;
    longint unsigned shifts0 [NUM_CHAIN_PORTS];
    longint unsigned caps0   [NUM_CHAIN_PORTS];
    longint unsigned shifts_expected [NUM_CHAIN_PORTS];
    int unsigned pos;
    shift_target_e tgt;
    watchdog_limit = 2_000_000;
    boot(1'b0);
    iss_init(s);
    len[0] = 1;
    len[1] = rnd_range(31, 33);
    len[2] = 33;
    len[3] = rnd_range(64, 200);
    asm_start();
    // No chain pin moves outside SHIFT and RUNCLK, boot included
    check_eq(tb.g_quad[0].u_quad.g_chain[0].u_chain.shifts +
             tb.g_quad[0].u_quad.g_chain[1].u_chain.shifts +
             tb.g_quad[0].u_quad.g_chain[2].u_chain.shifts +
             tb.g_quad[0].u_quad.g_chain[3].u_chain.shifts, 0, "chain shifts before any program");
    check_eq(tb.g_quad[0].u_quad.g_chain[0].u_chain.captures +
             tb.g_quad[0].u_quad.g_chain[1].u_chain.captures +
             tb.g_quad[0].u_quad.g_chain[2].u_chain.captures +
             tb.g_quad[0].u_quad.g_chain[3].u_chain.captures, 0,
             "chain captures before any program");
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      realtime t;
      case (p)
        0: t = tb.g_quad[0].u_quad.g_chain[0].u_chain.first_load;
        1: t = tb.g_quad[0].u_quad.g_chain[1].u_chain.first_load;
        2: t = tb.g_quad[0].u_quad.g_chain[2].u_chain.first_load;
        default: t = tb.g_quad[0].u_quad.g_chain[3].u_chain.first_load;
      endcase
      check(t < 0.0, $sformatf("chain %0d loaded at %0.3f ns, before any program", p, t));
    end
    tb.g_quad[0].u_quad.g_chain[0].u_chain.load('0);
    tb.g_quad[0].u_quad.g_chain[1].u_chain.load('0);
    tb.g_quad[0].u_quad.g_chain[2].u_chain.load('0);
    tb.g_quad[0].u_quad.g_chain[3].u_chain.load('0);
    for (int p = 0; p < NUM_CHAIN_PORTS; p++) begin
      case (p)
        0: tb.g_quad[0].u_quad.g_chain[0].u_chain.set_length(len[p]);
        1: tb.g_quad[0].u_quad.g_chain[1].u_chain.set_length(len[p]);
        2: tb.g_quad[0].u_quad.g_chain[2].u_chain.set_length(len[p]);
        default: tb.g_quad[0].u_quad.g_chain[3].u_chain.set_length(len[p]);
      endcase
      s.chain_len[p] = len[p];
      tgt  = shift_target_e'(int'(TARGET_CHAIN0) + p);
      hash = '0;
      ones = '0;
      for (int k = 0; k < int'(len[p]); k++) begin
        hash[k] = chain_capture_hash(p, k);
        ones[k] = 1'b1;
      end
      for (int i = 0; i < 4; i++) st[i] = rnd_bits() & ones;
      void'(a_ldi(1, 16'(len[p])));
      void'(a_fsel(16'(p)));
      // Load, capture once, unload against stimulus XOR capture function
      void'(a_shift(1, tgt, 1'b0, 1'b1, 1'b0));
      a_shift_data(len[p], 1'b0, st[0], '0, '0);
      void'(a_ldi(2, 16'd1));
      void'(a_runclk(2, tgt));
      void'(a_shift(1, tgt, 1'b1, 1'b1, 1'b0));
      a_shift_data(len[p], 1'b1, st[1], st[0] ^ hash, ones);
      // Two captures cancel; a miss under the mask sets the flag
      void'(a_ldi(2, 16'd2));
      void'(a_runclk(2, tgt));
      void'(a_fsel(16'(p + 4)));
      pos = rnd() % len[p];
      ex  = st[1];
      ex[pos] = ~ex[pos];
      void'(a_shift(1, tgt, 1'b1, 1'b0, 1'b0));
      a_shift_data(len[p], 1'b1, st[2], ex, ones);
      // Misses outside the mask do not
      void'(a_fsel(16'(p + 8)));
      mask = ones;
      ex   = st[2];
      for (int f = 0; f < 3; f++) begin
        pos = rnd() % len[p];
        mask[pos] = 1'b0;
        ex[pos]   = ~ex[pos];
      end
      void'(a_shift(1, tgt, 1'b1, 1'b1, 1'b0));
      a_shift_data(len[p], 1'b1, st[3], ex, mask);
      shifts_expected[p] = 4 * len[p];
    end
    void'(a_halt(16'h00C4));
    shifts0[0] = tb.g_quad[0].u_quad.g_chain[0].u_chain.shifts;
    shifts0[1] = tb.g_quad[0].u_quad.g_chain[1].u_chain.shifts;
    shifts0[2] = tb.g_quad[0].u_quad.g_chain[2].u_chain.shifts;
    shifts0[3] = tb.g_quad[0].u_quad.g_chain[3].u_chain.shifts;
    caps0[0]   = tb.g_quad[0].u_quad.g_chain[0].u_chain.captures;
    caps0[1]   = tb.g_quad[0].u_quad.g_chain[1].u_chain.captures;
    caps0[2]   = tb.g_quad[0].u_quad.g_chain[2].u_chain.captures;
    caps0[3]   = tb.g_quad[0].u_quad.g_chain[3].u_chain.captures;
    proc_run_compare(s, 0, "chain program");
    check_eq(s.flags, 16'h00F0, "model flags");
    cap_expect(s, 0, s.cap_wptr, "chain captures");
    check(tb.g_quad[0].u_quad.g_chain[0].u_chain.contents() === s.chain[0], "chain 0 contents");
    check(tb.g_quad[0].u_quad.g_chain[1].u_chain.contents() === s.chain[1], "chain 1 contents");
    check(tb.g_quad[0].u_quad.g_chain[2].u_chain.contents() === s.chain[2], "chain 2 contents");
    check(tb.g_quad[0].u_quad.g_chain[3].u_chain.contents() === s.chain[3], "chain 3 contents");
    check_eq(tb.g_quad[0].u_quad.g_chain[0].u_chain.shifts - shifts0[0], shifts_expected[0],
             "chain 0 shift cycles");
    check_eq(tb.g_quad[0].u_quad.g_chain[1].u_chain.shifts - shifts0[1], shifts_expected[1],
             "chain 1 shift cycles");
    check_eq(tb.g_quad[0].u_quad.g_chain[2].u_chain.shifts - shifts0[2], shifts_expected[2],
             "chain 2 shift cycles");
    check_eq(tb.g_quad[0].u_quad.g_chain[3].u_chain.shifts - shifts0[3], shifts_expected[3],
             "chain 3 shift cycles");
    check_eq(tb.g_quad[0].u_quad.g_chain[0].u_chain.captures - caps0[0], 3, "chain 0 captures");
    check_eq(tb.g_quad[0].u_quad.g_chain[3].u_chain.captures - caps0[3], 3, "chain 3 captures");
    check_eq({`KD_Q0.chain_se, `KD_Q0.chain_ce, `KD_Q0.chain_si}, 12'h0, "chain pins idle");
  endtask

  // ===========================================================================
  // Abort after the last bit of a chunk
  // ===========================================================================
  // SYNCO on SA_MARK is seen on o_sync in the cycle after its execute, in
  // which the SHIFT after it is fetched, and the SHIFT's first bit comes 9
  // cycles after its execute (test processor, 3.1, 3.5 and 6.4). A CTRL write
  // with APB setup in cycle s reaches the processor in s+3 (control path, 5.3
  // and 6.3), which sees it one cycle later (test processor, 7.3).
  localparam int unsigned SA_MARK          = 3;
  localparam int unsigned SA_MARK_TO_FIRST = 2 + 9;
  localparam int unsigned SA_APB_TO_SEEN   = 3 + 1;
  localparam int unsigned SA_DIV           = 8;
  localparam int unsigned SA_FLAG          = 2;

  // APB pins are taken at the rising edge, because the APB model drives them
  // at the falling edge; everything is read at the falling edge
  logic            sa_psel_q    = 1'b0;
  logic            sa_penable_q = 1'b0;
  logic            sa_mark_q    = 1'b0;
  logic            sa_xtck_q    = 1'b0;
  int              sa_port      = -1;
  longint unsigned sa_apb_setup = 0;
  longint unsigned sa_mark      = 0;
  longint unsigned sa_first     = 0;

  always @(posedge tb.clk) begin
    sa_psel_q    <= `KD_Q0.psel;
    sa_penable_q <= `KD_Q0.penable;
  end

  // sa_first: the first shift cycle of chain port sa_port, or with sa_port
  // negative the first rising edge of o_xtck, after the mark
  always @(negedge tb.clk) begin
    if (sa_psel_q && !sa_penable_q) sa_apb_setup = tb.cycle - 1;
    if (`KD_Q0.sync_out[SA_MARK] && !sa_mark_q) sa_mark = tb.cycle;
    sa_mark_q = `KD_Q0.sync_out[SA_MARK];
    if (sa_mark != 0 && sa_first == 0) begin
      if (sa_port >= 0 && `KD_Q0.chain_se[sa_port] && `KD_Q0.chain_ce[sa_port])
        sa_first = tb.cycle;
      if (sa_port < 0 && `KD_Q0.xtck && !sa_xtck_q) sa_first = tb.cycle;
    end
    sa_xtck_q = `KD_Q0.xtck;
  end

  function automatic longint unsigned chain_shifts(input int unsigned p);
    case (p)
      0:       return tb.g_quad[0].u_quad.g_chain[0].u_chain.shifts;
      1:       return tb.g_quad[0].u_quad.g_chain[1].u_chain.shifts;
      2:       return tb.g_quad[0].u_quad.g_chain[2].u_chain.shifts;
      default: return tb.g_quad[0].u_quad.g_chain[3].u_chain.shifts;
    endcase
  endfunction

  task automatic chain_preset(input int unsigned p, input int unsigned len,
                              input logic [ISS_SHIFT_MAX-1:0] value);
    case (p)
      0: begin
        tb.g_quad[0].u_quad.g_chain[0].u_chain.set_length(len);
        tb.g_quad[0].u_quad.g_chain[0].u_chain.load(value);
      end
      1: begin
        tb.g_quad[0].u_quad.g_chain[1].u_chain.set_length(len);
        tb.g_quad[0].u_quad.g_chain[1].u_chain.load(value);
      end
      2: begin
        tb.g_quad[0].u_quad.g_chain[2].u_chain.set_length(len);
        tb.g_quad[0].u_quad.g_chain[2].u_chain.load(value);
      end
      default: begin
        tb.g_quad[0].u_quad.g_chain[3].u_chain.set_length(len);
        tb.g_quad[0].u_quad.g_chain[3].u_chain.load(value);
      end
    endcase
  endtask

  // A 64-bit SHIFT with compare and capture, the mask on bit 31 only and
  // that bit expected inverted; a CTRL ABORT seen `seen` cycles after the
  // cycle of the first bit. Chain port p, or the external target with p
  // negative.
  task automatic shift_abort_case(input int p, input int unsigned seen, input string tag);
    logic [ISS_SHIFT_MAX-1:0] unload;
    logic [ISS_SHIFT_MAX-1:0] expect_bits;
    logic [ISS_SHIFT_MAX-1:0] mask;
    logic [31:0]     status;
    logic [31:0]     v;
    logic [31:0]     flags;
    logic [31:0]     wptr0;
    int unsigned     shift_pc;
    int unsigned     bits_taken;
    longint unsigned first;
    longint unsigned setup;
    longint unsigned shifts0;
    longint unsigned tcks0;

    // Data: the chain's own contents, or both IDCODEs from Shift-DR
    if (p >= 0) begin
      unload = rnd_bits();
      chain_preset(p, rnd_range(64, 100), unload);
    end else begin
      unload = '0;
      unload[63:0] = {xdev_idcode(0), xdev_idcode(1)};
    end
    expect_bits     = unload;
    expect_bits[31] = ~unload[31];
    mask            = '0;
    mask[31]        = 1'b1;

    asm_start();
    void'(a_synco(4'(1) << SA_MARK, 4'h0));
    if (p < 0) begin
      void'(a_li32(0, xcfg_value(SA_DIV, 0)));
      void'(a_xcfg(0));
      void'(a_xtrst(1));
      void'(a_xtms(4, 32'b0010));
    end
    void'(a_ldi(1, 16'd64));
    void'(a_synco(4'(1) << SA_MARK, 4'(1) << SA_MARK));
    shift_pc = a_shift(1, (p >= 0) ? shift_target_e'(int'(TARGET_CHAIN0) + p) : TARGET_EXT,
                       1'b1, 1'b1, 1'b0);
    a_shift_data(64, 1'b1, '0, expect_bits, mask);
    void'(a_halt(16'h00EE));
    proc_load_apb(0, size);

    wptr0 = rnd_range(0, CAPBUF_DEPTH - 1);
    apb_wr_ok(proc_addr(PROC_CAP_WPTR), wptr0);
    apb_wr_ok(proc_addr(PROC_FLAGS), 32'h0);
    apb_wr_ok(proc_addr(PROC_FSEL), SA_FLAG);
    sa_port  = p;
    sa_mark  = 0;
    sa_first = 0;
    proc_start(0);
    first = tb.cycle;
    while (sa_mark == 0) begin
      @(negedge tb.clk);
      if (tb.cycle - first > 5000) begin
        fail({tag, ": o_sync mark never rose"});
        return;
      end
    end
    shifts0 = (p >= 0) ? chain_shifts(p) : 0;
    tcks0   = `KD_Q0.u_xtap.u_dev0.tck_count;
    first   = sa_mark + SA_MARK_TO_FIRST;
    setup   = first + seen - SA_APB_TO_SEEN;
    while (tb.cycle < setup - 1) @(negedge tb.clk);
    apb_wr_ok(proc_addr(PROC_CTRL), 32'h1 << CTRL_ABORT_BIT);
    check_eq(sa_apb_setup, setup, {tag, ": cycle of the abort's APB setup"});
    proc_wait_stop(200, status);

    // Placement at the pins
    if (p >= 0) begin
      check_eq(sa_first, first, {tag, ": cycle of the first shift"});
      bits_taken = seen + 1;
      check_eq(chain_shifts(p) - shifts0, bits_taken, {tag, ": chain shifts"});
    end else begin
      check_eq(sa_first, first + SA_DIV / 2, {tag, ": cycle of the first rising TCK edge"});
      bits_taken = seen / SA_DIV + 1;
      check_eq(`KD_Q0.u_xtap.u_dev0.tck_count - tcks0, bits_taken, {tag, ": TCK periods"});
    end
    check_eq({`KD_Q0.chain_se, `KD_Q0.chain_ce, `KD_Q0.xtck}, '0, {tag, ": pins idle"});

    // One whole capture word and the compare of its chunk
    check_eq(status[15:0], 16'h00A3, {tag, ": STATUS"});
    apb_expect(proc_addr(PROC_ERR_PC), shift_pc, {tag, ": ERR_PC"});
    apb_rd_ok(proc_addr(PROC_FLAGS), flags);
    check_eq(flags, 32'h1 << SA_FLAG, {tag, ": FLAGS"});
    apb_rd_ok(proc_addr(PROC_CAP_WPTR), v);
    check_eq(v, (wptr0 + 1) % CAPBUF_DEPTH, {tag, ": CAP_WPTR"});
    $display("INFO %s: %0d bits taken, STATUS 0x%04h, FLAGS 0x%04h, CAP_WPTR 0x%02h from 0x%02h",
             tag, bits_taken, status[15:0], flags[15:0], v[7:0], wptr0[7:0]);
    apb_wr_ok(proc_addr(PROC_CAP_ADDR), wptr0);
    apb_rd_ok(proc_addr(PROC_CAP_DATA), v);
    check_eq(v, unload[31:0], {tag, ": capture word"});
  endtask

  task automatic t_shift_abort();
    int unsigned p;
    int unsigned c31;
    watchdog_limit = 200_000;
    boot(1'b0);
    p   = rnd_range(0, NUM_CHAIN_PORTS - 1);
    c31 = rnd_range(0, SA_DIV - 1);
    shift_abort_case(p, 31, $sformatf("chain %0d, abort seen with bit 31", p));
    shift_abort_case(p, 32, $sformatf("chain %0d, abort seen one cycle after bit 31", p));
    shift_abort_case(-1, 31 * SA_DIV + c31,
                     $sformatf("external, abort seen in cycle %0d of TCK period 31", c31));
    shift_abort_case(-1, 32 * SA_DIV, "external, abort seen in the first cycle of TCK period 32");
  endtask

  // ===========================================================================
  // APB
  // ===========================================================================
  task automatic apb_xfer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot,
                          output logic [31:0] rdata, output logic err,
                          output int unsigned waits);
    `KD_Q0.u_apb.transfer(write, addr, wdata, strb, prot, rdata, err, waits);
  endtask

  task automatic t_apb_errors();
    logic [31:0] rdata;
    logic        err;
    int unsigned waits;
    logic [15:0] addr;
    boot(1'b0);
    // Wait states of the three kinds of answer
    apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b000, rdata, err, waits);
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, "ID read");
    check_eq(waits, 5, "wait states of a GLOBAL register");
    apb_xfer(1'b0, 16'h0B00, '0, '0, 3'b000, rdata, err, waits);
    check_eq({err, rdata}, {1'b1, 32'h0}, "unmapped block read");
    check_eq(waits, 3, "wait states of a bus refusal");
    apb_xfer(1'b1, 16'h0002, 32'h1, 4'hF, 3'b000, rdata, err, waits);
    check_eq(err, 1'b1, "misaligned write");
    check_eq(waits, 0, "wait states of a local refusal");
    apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b100, rdata, err, waits);
    check_eq({err, rdata}, {1'b1, 32'h0}, "instruction access");
    check_eq(waits, 0, "wait states of an instruction access");
    apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b011, rdata, err, waits);
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, "privileged non-secure read");
    // Unmapped blocks, offsets and misaligned addresses, reads and writes
    for (int n = 0; n < 24; n++) begin
      case (n % 4)
        0: addr = {8'(rnd_range(10, 255)), 8'(rnd()) & 8'hFC};
        1: addr = glb_addr(8'h1C + 8'(4 * (rnd() % 57)));
        2: addr = {8'(rnd() % 10), 8'(rnd())} | 16'(rnd_range(1, 3));
        default: addr = proc_addr(8'h60 + 8'(4 * (rnd() % 40)));
      endcase
      apb_xfer(logic'(n & 1), addr, rnd(), 4'hF, 3'b000, rdata, err, waits);
      check_eq({err, rdata}, {1'b1, 32'h0}, $sformatf("unmapped 0x%04h", addr));
    end
    // Read-only registers refuse writes and keep their value
    apb_wr(glb_addr(GLB_ID), 32'h0, err);
    check_eq(err, 1'b1, "write to ID");
    apb_wr(glb_addr(GLB_INSTANCE), 32'h3, err);
    check_eq(err, 1'b1, "write to INSTANCE");
    apb_wr(glb_addr(GLB_BIST_PASS), 32'hFFFF, err);
    check_eq(err, 1'b1, "write to BIST_PASS");
    apb_wr(glb_addr(GLB_IRQ_RAW), 32'h7FFF, err);
    check_eq(err, 1'b1, "write to IRQ_RAW");
    apb_wr(proc_addr(PROC_STATUS), 32'h1, err);
    check_eq(err, 1'b1, "write to processor STATUS");
    apb_expect(glb_addr(GLB_ID), idcode(2'd0), "ID unchanged");
    apb_expect(glb_addr(GLB_INSTANCE), 32'h0, "INSTANCE");
    apb_expect(glb_addr(GLB_IRQ_RAW), 32'h0, "IRQ_RAW unchanged");
    // Byte strobes on a global register; the processor block ignores them
    apb_wr(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, err, 4'b0001);
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'h0000_00FF, "IRQ_ENABLE after a byte-0 write");
    apb_wr(glb_addr(GLB_IRQ_ENABLE), 32'hFFFF_7F00, err, 4'b0010);
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, "IRQ_ENABLE after a byte-1 write");
    apb_wr(glb_addr(GLB_IRQ_ENABLE), 32'h0000_0000, err, 4'b1100);
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'h0000_7FFF, "IRQ_ENABLE after an upper-byte write");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0);
    apb_wr(proc_addr(PROC_GPR0 + 8'd4), 32'h1234_5678, err, 4'b0001);
    check_eq(err, 1'b0, "GPR write with one strobe");
    apb_expect(proc_addr(PROC_GPR0 + 8'd4), 32'h1234_5678, "GPR write ignores strobes");
    // A LOCK write without byte-0 strobe sets nothing
    apb_wr(glb_addr(GLB_LOCK), 32'h2, err, 4'b1110);
    check_eq(err, 1'b0, "LOCK write without strobe");
    apb_expect(glb_addr(GLB_LOCK), 32'h0, "LOCK after a write without strobe");
  endtask

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  task automatic run_one(input logic [31:0] word, input logic [15:0] code);
    logic [31:0] status;
    asm_start();
    void'(a_nop());
    void'(a_word(word));
    void'(a_halt(code));
    proc_load_apb(0, size);
    proc_start(0);
    proc_wait_stop(200, status);
  endtask

  task automatic t_irq();
    logic [31:0] v;
    boot(1'b0);
    apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'h7FFF);
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'h0, "IRQ_STATUS cleared");
    check_eq(`KD_Q0.irq, 1'b0, "o_irq idle");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'hFFFF_FFFF);
    apb_expect(glb_addr(GLB_IRQ_ENABLE), (32'h1 << IRQ_W) - 1, "IRQ_ENABLE width");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'(1) << IRQ_PROC_HALT);
    run_one(enc(OP_NOP), 16'h1);
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_HALT, "halt cause");
    apb_expect(glb_addr(GLB_IRQ_RAW), 32'(1) << IRQ_PROC_HALT, "IRQ_RAW");
    check_eq(`KD_Q0.irq, 1'b1, "o_irq on an enabled cause");
    apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'h0);
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_HALT, "write of 0 keeps the cause");
    apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_HALT);
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b0, "o_irq after W1C");
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'h0, "cause cleared");
    // A disabled cause stays silent until enabled
    run_one(32'hFC00_0000, 16'h2);
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_ERROR, "error cause");
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b0, "o_irq with the cause disabled");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'(1) << IRQ_PROC_ERROR);
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b1, "o_irq once enabled");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h0);
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b0, "o_irq once disabled");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'(1) << IRQ_PROC_ERROR);
    apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_HALT);
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b1, "clearing another cause keeps o_irq");
    apb_wr_ok(glb_addr(GLB_IRQ_STATUS), 32'(1) << IRQ_PROC_ERROR);
    wait_cycles(2);
    check_eq(`KD_Q0.irq, 1'b0, "o_irq after the last cause clears");
    apb_rd_ok(glb_addr(GLB_IRQ_STATUS), v);
    check_eq(v, 32'h0, "IRQ_STATUS empty");
  endtask

  // ===========================================================================
  // Lock
  // ===========================================================================
  // Waits for the fuse boot to finish, seen in BIST_PASS, which lock allows
  task automatic wait_fuse_boot();
    logic [31:0]  v;
    bist_status_t b;
    int unsigned  polls = 0;
    do begin
      wait_cycles(50);
      apb_rd_ok(glb_addr(GLB_BIST_PASS), v);
      b = bist_status_t'(v[15:0]);
      if (++polls > 400) begin
        fail("fuse boot never done");
        return;
      end
    end while (!b.fuse_boot_done);
  endtask

  // Checks every refusal of a locked part at its ports
  task automatic expect_locked(input string what);
    logic [31:0]  rdata;
    logic         err;
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [31:0]  bist;
    check_eq(`KD_Q0.lock, 1'b1, {what, ": o_lock"});
    check_eq(`KD_Q0.irq, 1'b0, {what, ": o_irq masked"});
    apb_rd(glb_addr(GLB_ID), rdata, err);
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, {what, ": ID reachable"});
    apb_rd(glb_addr(GLB_BIST_PASS), bist, err);
    check_eq(err, 1'b0, {what, ": BIST_PASS reachable"});
    apb_rd(glb_addr(GLB_LOCK), rdata, err);
    check_eq({err, rdata[LOCK_EFFECTIVE_BIT]}, 2'b01, {what, ": LOCK reachable"});
    apb_rd(glb_addr(GLB_INSTANCE), rdata, err);
    check_eq({err, rdata}, {1'b1, 32'h0}, {what, ": INSTANCE refused"});
    apb_rd(glb_addr(GLB_IRQ_STATUS), rdata, err);
    check_eq(err, 1'b1, {what, ": IRQ_STATUS refused"});
    apb_wr(glb_addr(GLB_IRQ_ENABLE), 32'h7FFF, err);
    check_eq(err, 1'b1, {what, ": IRQ_ENABLE write refused"});
    apb_wr(proc_addr(PROC_CTRL), 32'h1, err);
    check_eq(err, 1'b1, {what, ": processor START refused"});
    apb_rd(proc_addr(PROC_STATUS), rdata, err);
    check_eq(err, 1'b1, {what, ": processor STATUS refused"});
    apb_rd(16'h0800, rdata, err);
    check_eq(err, 1'b1, {what, ": fuse block refused"});
    // TAP: everything but IDCODE, BYPASS and BIST_STATUS is BYPASS
    jtag_trst();
    jtag_ir_ok(0, IR_IDCODE);
    tdi = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    jtag_dr(0, 40, tdi, tdo);
    check_eq(tdo[31:0], idcode(2'd0), {what, ": IDCODE"});
    for (int i = 0; i < 5; i++) begin
      logic [4:0] code;
      code = (i == 0) ? IR_EXTEST : (i == 1) ? IR_SAMPLE : (i == 2) ? IR_CLAMP :
             (i == 3) ? IR_HIGHZ : IR_REGACC;
      jtag_ir_ok(0, code);
      check_eq({`KD_Q0.bsr_mode, `KD_Q0.bsr_highz}, 2'b00,
               $sformatf("%s: controls functional in 0x%0h", what, code));
      jtag_dr(0, 9, tdi, tdo);
      check_eq(tdo[8:0], {8'(tdi[7:0] << (NQ - 1)), 1'b0}, $sformatf("%s: 0x%0h decodes as BYPASS", what, code));
    end
    jtag_ir_ok(0, IR_BIST_STATUS);
    jtag_dr(0, 24, tdi, tdo);
    check_eq(tdo[15:0], bist[15:0], {what, ": BIST_STATUS readable"});
    check_eq(tdo[23:16], 8'(tdi[7:0] << (NQ - 1)), {what, ": BIST_STATUS length"});
  endtask

  task automatic t_lock();
    logic [31:0] v;
    logic        err;
    watchdog_limit = 3_000_000;
    // Part 1: a locked lifecycle keeps the part locked from power-on
    #(1ns);
    for (int i = 0; i < LIFECYCLE_COPIES; i++) `KD_Q0.u_fuse.set_word(i, kd_fuse_pkg::LC_LOCKED);
    tb.set_clk_en(1, 1'b0);
    tb.set_clk_en(2, 1'b0);
    tb.set_clk_en(3, 1'b0);
    for (int q = 0; q < NQ; q++) tb.release_reset(q, 1'b1);
    wait_fuse_boot();
    apb_expect(glb_addr(GLB_LOCK), 32'h5, "LOCK with a locked lifecycle");
    expect_locked("locked lifecycle");
    // Part 2: a lifecycle read after a functional reset never unlocks
    for (int i = 0; i < LIFECYCLE_COPIES; i++) `KD_Q0.u_fuse.set_word(i, kd_fuse_pkg::LC_BLANK);
    tb.assert_reset(0, 1'b0);
    wait_cycles(20);
    tb.release_reset(0, 1'b0);
    wait_cycles(20);
    wait_fuse_boot();
    wait_cycles(2000);
    apb_expect(glb_addr(GLB_LOCK), 32'h5, "LOCK after a functional reset with blank fuses");
    // Part 3: power-on reset with a blank lifecycle unlocks
    tb.assert_reset(0, 1'b1);
    wait_cycles(20);
    check_eq(`KD_Q0.lock, 1'b1, "o_lock during power-on reset");
    tb.release_reset(0, 1'b1);
    tb.u_jtag.assume_reset();
    boot(1'b0);
    // Part 4: software lock aborts a running chain shift and closes the part
    jtag_trst();
    jtag_ir_ok(0, IR_EXTEST);
    check_eq(`KD_Q0.bsr_mode, 1'b1, "EXTEST mode while unlocked");
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'(1) << IRQ_PROC_ERROR);
    asm_start();
    void'(a_li32(1, 32'd60000));
    void'(a_shift(1, TARGET_CHAIN0, 1'b0, 1'b0, 1'b0));
    for (int i = 0; i < 1875; i++) void'(a_word(rnd()));
    void'(a_halt(16'h9));
    proc_load_apb(0, size);
    proc_start(0);
    wait_cycles(200);
    check_eq(`KD_Q0.chain_se[0], 1'b1, "chain shifting before the lock");
    apb_wr(glb_addr(GLB_LOCK), 32'h2, err, 4'b0001);
    check_eq(err, 1'b0, "software lock write");
    #(1ns);
    check_eq(`KD_Q0.bsr_mode, 1'b0, "boundary mode falls with the lock");
    wait_cycles(4);
    check_eq({`KD_Q0.chain_se[0], `KD_Q0.chain_ce[0]}, 2'b00, "chain shift aborted by the lock");
    apb_expect(glb_addr(GLB_LOCK), 32'h3, "LOCK after the software lock");
    expect_locked("software lock");
    // Power-on reset clears the software lock
    tb.assert_reset(0, 1'b1);
    wait_cycles(20);
    tb.release_reset(0, 1'b1);
    tb.u_jtag.assume_reset();
    boot(1'b0);
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'h0, "interrupt status after power-on reset");
  endtask

  // ===========================================================================
  // Resets of one domain alone
  // ===========================================================================
  // Functional reset in mid-traffic: APB transfer, processor run and REGACC
  // access in flight; accesses in the first cycle after it
  task automatic t_reset_func();
    regacc_capture_t cap;
    logic [31:0] rdata;
    logic [31:0] status;
    logic        err;
    int unsigned waits;
    bit          pready_seen;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    jtag_trst();
    jtag_ir_ok(0, IR_EXTEST);
    // APB read whose access phase spans the reset
    pready_seen = 1'b0;
    fork
      apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b000, rdata, err, waits);
      begin
        wait_cycles(2);
        tb.assert_reset(0, 1'b0);
        repeat (30) begin
          @(negedge tb.clk);
          if (`KD_Q0.pready) pready_seen = 1'b1;
        end
        tb.release_reset(0, 1'b0);
      end
    join
    check_eq(pready_seen, 1'b0, "PREADY low during functional reset");
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, "transfer across the reset completes");
    check_eq(`KD_Q0.bsr_mode, 1'b1, "EXTEST kept across functional reset");
    // Setup phase in the cycle the reset pin is released
    tb.assert_reset(0, 1'b0);
    wait_cycles(10);
    fork
      tb.release_reset(0, 1'b0);
      apb_xfer(1'b0, glb_addr(GLB_INSTANCE), '0, '0, 3'b000, rdata, err, waits);
    join
    check_eq({err, rdata}, 33'h0, "transfer set up at the reset release");
    apb_expect(glb_addr(GLB_LOCK), 32'h0, "functional reset does not relock");
    // Processor state returns to reset values; the program SRAM keeps its words
    asm_start();
    void'(a_li32(3, 32'hCAFE_F00D));
    void'(a_fset(16'h8001));
    void'(a_li32(1, 32'd60000));
    void'(a_shift(1, TARGET_CHAIN1, 1'b0, 1'b1, 1'b0));
    for (int i = 0; i < 1875; i++) void'(a_word(rnd()));
    void'(a_halt(16'h9));
    proc_load_apb(0, size);
    apb_wr_ok(proc_addr(PROC_XCFG), xcfg_value(40, 9));
    apb_wr_ok(proc_addr(PROC_GPR0 + 8'd28), 32'h7777);
    apb_wr_ok(glb_addr(GLB_IRQ_ENABLE), 32'h3);
    proc_start(0);
    wait_cycles(500);
    check_eq(`KD_Q0.chain_se[1], 1'b1, "chain 1 shifting before the reset");
    tb.assert_reset(0, 1'b0);
    wait_cycles(3);
    check_eq({`KD_Q0.chain_se[1], `KD_Q0.chain_ce[1]}, 2'b00, "chain pins idle in reset");
    wait_cycles(10);
    tb.release_reset(0, 1'b0);
    apb_expect(proc_addr(PROC_STATUS), 32'h0, "STATUS after functional reset");
    apb_expect(proc_addr(PROC_FLAGS), 32'h0, "FLAGS after functional reset");
    apb_expect(proc_addr(PROC_GPR0 + 8'd12), 32'h0, "R3 after functional reset");
    apb_expect(proc_addr(PROC_GPR0 + 8'd28), 32'h0, "R7 after functional reset");
    apb_expect(proc_addr(PROC_XCFG), 32'h0007_0008, "XCFG after functional reset");
    apb_expect(proc_addr(PROC_CAP_WPTR), 32'h0, "CAP_WPTR after functional reset");
    apb_expect(proc_addr(PROC_PROG_ADDR), 32'h0, "PROG_ADDR after functional reset");
    apb_expect(glb_addr(GLB_IRQ_ENABLE), 32'h0, "IRQ_ENABLE after functional reset");
    apb_expect(glb_addr(GLB_IRQ_STATUS), 32'h0, "IRQ_STATUS after functional reset");
    for (int unsigned a = 0; a < 8; a++)
      apb_expect(proc_addr(PROC_PROG_DATA), image[a], "program word kept");
    // REGACC access in flight at the reset is lost; the next one works
    jtag_ir_ok(0, IR_REGACC);
    tb.u_jtag.idle(30);
    regacc_scan(0, 1'b1, glb_addr(GLB_IRQ_ENABLE), 32'h0000_0155, cap);
    tb.assert_reset(0, 1'b0);
    wait_cycles(30);
    tb.release_reset(0, 1'b0);
    wait_cycles(4);
    tb.u_jtag.idle(4);
    regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
    check_eq({cap.rdata, cap.overrun, cap.error, cap.done}, 35'h0,
             "REGACC host view after functional reset");
    tb.u_jtag.idle(30);
    regacc_scan(0, 1'b0, glb_addr(GLB_IRQ_ENABLE), '0, cap);
    check_eq({cap.overrun, cap.error, cap.done}, 3'b001, "first REGACC after functional reset");
    check_eq(cap.rdata, idcode(2'd0), "first REGACC after functional reset, data");
    tb.u_jtag.idle(30);
    regacc_scan(0, 1'b0, glb_addr(GLB_ID), '0, cap);
    check_eq(cap.rdata, 32'h0, "IRQ_ENABLE reset, the lost write never lands");
  endtask

  // TRST and Test-Logic-Reset alone: the i_clk domain runs on
  task automatic t_reset_tap();
    iss_t        s;
    regacc_capture_t cap;
    logic [31:0] status;
    logic [31:0] rdata;
    logic        err;
    logic [255:0] tdo;
    watchdog_limit = 3_000_000;
    boot(1'b0);
    iss_init(s);
    jtag_trst();
    asm_start();
    void'(a_ldi(2, 16'd40));
    void'(a_loopr(2));
    void'(a_waiti(20'd500));
    void'(a_addi(5, 3));
    void'(a_endl());
    void'(a_halt(16'h0D0E));
    proc_load_apb(0, size);
    iss_start(s, 0);
    iss_run(s, image, 100_000);
    proc_start(0);
    // TRST, then a TMS reset, while the program runs
    jtag_trst();
    apb_expect(proc_addr(PROC_STATUS), 32'(PROC_RUNNING), "running after TRST");
    tb.u_jtag.idle(5);
    jtag_tlr();
    apb_expect(proc_addr(PROC_STATUS), 32'(PROC_RUNNING), "running after TLR");
    // REGACC right after TRST release, while the program still runs
    regacc(0, 1'b0, proc_addr(PROC_STATUS), '0, rdata, err);
    check_eq({err, rdata}, {1'b0, 32'(PROC_RUNNING)}, "first REGACC after TRST");
    proc_wait_stop(4000, status);
    proc_expect(s, "program across TAP resets");
    // TRST in the middle of a REGACC shift starts nothing
    regacc(0, 1'b1, proc_addr(PROC_PROG_ADDR), 32'h0100, rdata, err);
    tb.u_jtag.idle(30);
    tb.u_jtag.goto_state(TAP_SHIFT_DR);
    tb.u_jtag.shift_bits(20, '1, tdo);
    jtag_trst();
    regacc(0, 1'b0, proc_addr(PROC_PROG_ADDR), '0, rdata, err);
    check_eq({err, rdata}, 33'h100, "no access from a scan cut by TRST");
  endtask

  // Power-on reset of one quadrant alone relocks it until its lifecycle read,
  // resets its TAP and clears the software lock; the other quadrants keep going
  task automatic t_reset_por();
    logic [NQ-1:0][7:0] caps;
    logic [NQ-1:0][7:0] irs;
    logic [255:0] tdi;
    logic [255:0] tdo;
    logic [31:0]  rdata;
    logic         err;
    int unsigned  waits;
    bit           pready_seen;
    bit           lock_seen;
    watchdog_limit = 3_000_000;
    boot(1'b1);
    jtag_trst();
    for (int q = 0; q < NQ; q++) irs[q] = 8'h1F;
    tb.u_jtag.ir_scan_all(irs, caps);
    apb_wr(glb_addr(GLB_LOCK), 32'h2, err);
    apb_expect(glb_addr(GLB_LOCK), 32'h3, "software lock set");
    tb.u_jtag.idle(3);
    fork
      begin
        tb.assert_reset(0, 1'b1);
        wait_cycles(2);
        check_eq(`KD_Q0.lock, 1'b1, "o_lock during power-on reset");
        wait_cycles(30);
      end
      tb.u_jtag.idle(4);
    join
    // A START set up in the release cycle meets a locked part (DR-2); ID stays
    // readable
    fork
      tb.release_reset(0, 1'b1);
      apb_xfer(1'b1, proc_addr(PROC_CTRL), 32'h1, 4'hF, 3'b000, rdata, err, waits);
    join
    check_eq(err, 1'b1, "START in the first cycle after power-on reset refused");
    apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b000, rdata, err, waits);
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, "ID read right after the release");
    // Quadrant 0's TAP is back in Test-Logic-Reset with IDCODE, the others
    // stayed in Run-Test/Idle with BYPASS
    tb.u_jtag.clock_n(1'b0, 3);
    tdi = {rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd(), rnd()};
    tb.u_jtag.dr_scan_raw(NQ - 1 + 32 + 8, tdi, tdo);
    check_eq(tdo[NQ-2:0], '0, "other quadrants still in BYPASS");
    check_eq(tdo[NQ - 1 +: 32], idcode(2'd0), "quadrant 0 back on IDCODE");
    check_eq(tdo[NQ + 31 +: 8], tdi[7:0], "chain length after power-on reset");
    wait_fuse_boot();
    wait_cycles(100);
    apb_expect(glb_addr(GLB_LOCK), 32'h0, "unlocked again, software lock cleared");
    apb_expect(proc_addr(PROC_STATUS), 32'(PROC_IDLE), "processor never started");
    // Power-on reset pin alone during an APB read's access phase: PREADY
    // stays low, the part relocks and the read of ID completes after it
    pready_seen = 1'b0;
    lock_seen   = 1'b0;
    fork
      apb_xfer(1'b0, glb_addr(GLB_ID), '0, '0, 3'b000, rdata, err, waits);
      begin
        wait_cycles(2);
        tb.assert_por_alone(0);
        repeat (30) begin
          @(negedge tb.clk);
          if (`KD_Q0.pready) pready_seen = 1'b1;
          if (`KD_Q0.lock) lock_seen = 1'b1;
        end
        tb.release_por_alone(0);
      end
    join
    check_eq(pready_seen, 1'b0, "PREADY low during power-on reset alone");
    check_eq(lock_seen, 1'b1, "o_lock during power-on reset alone");
    check_eq({err, rdata}, {1'b0, idcode(2'd0)}, "read across power-on reset alone completes");
    wait_fuse_boot();
    wait_cycles(100);
    apb_expect(glb_addr(GLB_LOCK), 32'h0, "unlocked after power-on reset alone");
  endtask
