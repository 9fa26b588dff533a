// =============================================================================
// tb_kd_lbist_ref.sv : logic BIST reference model on the worked example
// =============================================================================

module tb_kd_lbist_ref;

  import kd_comp_ref_pkg::*;
  import kd_lbist_ref_pkg::*;

  localparam int          ROWS     = 12;
  localparam int unsigned WATCHDOG = 1000;

  // Worked example of the specification: PRPG after the step, chain inputs
  // and unload as chain 0 first, compacted byte and MISR
  localparam bit [31:0] EX_PRPG [ROWS] = '{
    32'h091A_2B2C, 32'h068D_1596, 32'h014E_8ACB, 32'h82A7_4565,
    32'hC15B_A2A2, 32'h62A5_D159, 32'hB15A_E8B4, 32'h5AAD_745A,
    32'h2F5E_BA35, 32'h95AF_5D1A, 32'h48DF_AE9D, 32'hA667_D746
  };
  localparam string EX_IN [ROWS] = '{
    "010", "111", "001", "010", "110", "101", "110", "011", "001", "010", "010", "100"
  };
  localparam string EX_UNLOAD [ROWS] = '{
    "", "", "", "", "101", "000", "110", "101", "001", "010", "001", "100"
  };
  localparam bit [7:0] EX_COMPACT [ROWS] = '{
    8'h00, 8'h00, 8'h00, 8'h00, 8'h14, 8'h00, 8'h0C, 8'h14, 8'h13, 8'h0B, 8'h13, 8'h07
  };
  localparam bit [31:0] EX_MISR [ROWS] = '{
    32'h0, 32'h0, 32'h0, 32'h0,
    32'h0001_0100, 32'h0002_0200, 32'h0004_1500, 32'h0009_2B00,
    32'h0013_5611, 32'h0026_BC33, 32'h004C_7877, 32'h0098_F1FF
  };
  localparam bit [31:0] EX_SEED      = 32'h1234_5678;
  localparam bit [31:0] EX_SAVED     = 32'h5AAD_745A;
  localparam bit [31:0] EX_SIGNATURE = 32'h0098_F1FF;
  localparam int        EX_CYCLES    = 22;

  int errors = 0;
  int checks = 0;
  int seed = 1;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  function automatic string bits3(lb_slice_t v);
    string s;
    s = "";
    for (int c = 0; c < 3; c++) s = {s, v[c] ? "1" : "0"};
    return s;
  endfunction

  function automatic lb_seg_t example_seg();
    lb_seg_t seg;
    seg.e      = 3;
    seg.l      = 4;
    seg.p      = 2;
    seg.loc    = 1'b0;
    seg.dead   = 0;
    seg.gap    = 0;
    seg.mask   = '0;
    seg.g0     = EX_SEED;
    seg.misr0  = 0;
    seg.total0 = 0;
    return seg;
  endfunction

  // ===========================================================================
  // Worked example, row by row
  // ===========================================================================
  task automatic check_example();
    lb_invert_core_c core;
    lb_seg_t         seg;
    lb_result_c      r;
    core = new;
    seg  = example_seg();
    r    = lb_run(seg, core);
    check(r.shifts() == ROWS, "shift count");
    for (int s = 0; s < ROWS; s++) begin
      check(r.prpg[s] == EX_PRPG[s],
            $sformatf("shift %0d PRPG %h, want %h", s, r.prpg[s], EX_PRPG[s]));
      check(bits3(r.sin[s]) == EX_IN[s],
            $sformatf("shift %0d inputs %s, want %s", s, bits3(r.sin[s]), EX_IN[s]));
      check(r.sin[s][63:3] == '0, $sformatf("shift %0d feeds chains at or above E", s));
      if (s >= seg.l) begin
        check(bits3(r.unload[s]) == EX_UNLOAD[s],
              $sformatf("shift %0d unload %s, want %s", s, bits3(r.unload[s]), EX_UNLOAD[s]));
        check(r.compact[s] == EX_COMPACT[s],
              $sformatf("shift %0d compacted %h, want %h", s, r.compact[s], EX_COMPACT[s]));
      end
      check(r.misr[s] == EX_MISR[s],
            $sformatf("shift %0d MISR %h, want %h", s, r.misr[s], EX_MISR[s]));
      $display("EXAMPLE load %0d shift %0d prpg %h in %s unload %s compact %h misr %h",
               s / seg.l, s % seg.l, r.prpg[s], bits3(r.sin[s]),
               (s >= seg.l) ? bits3(r.unload[s]) : "-", r.compact[s], r.misr[s]);
    end
    check(r.saved == EX_SAVED, $sformatf("saved state %h, want %h", r.saved, EX_SAVED));
    check(r.signature == EX_SIGNATURE,
          $sformatf("signature %h, want %h", r.signature, EX_SIGNATURE));
    check(r.total == 2, $sformatf("pattern total %0d, want 2", r.total));
    check(r.x_entered == 0, "unknown bits entered the MISR");
    check(lb_end_cycle(seg) + 1 == EX_CYCLES,
          $sformatf("segment of %0d cycles, want %0d", lb_end_cycle(seg) + 1, EX_CYCLES));
    $display("EXAMPLE saved %h signature %h cycles %0d", r.saved, r.signature,
             lb_end_cycle(seg) + 1);
  endtask

  // ===========================================================================
  // Continue after the example
  // ===========================================================================
  // A continue loads the saved state and feeds load 0 with the bits of the
  // last load, and one-pattern segments give the two-pattern signature
  task automatic check_continue();
    lb_invert_core_c core;
    lb_seg_t         seg;
    lb_result_c      whole;
    lb_result_c      first;
    lb_result_c      second;
    lb_result_c      next;
    core  = new;
    whole = lb_run(example_seg(), core);
    next  = lb_run(lb_next_seg(whole), core);
    for (int j = 0; j < whole.seg.l; j++) begin
      check(next.sin[j] == whole.sin[2 * whole.seg.l + j],
            $sformatf("continue load 0 shift %0d inputs differ from load 2", j));
    end

    seg    = example_seg();
    seg.p  = 1;
    first  = lb_run(seg, core);
    second = lb_run(lb_next_seg(first), core);
    check(second.signature == EX_SIGNATURE,
          $sformatf("two segments of one pattern give %h, want %h", second.signature,
                    EX_SIGNATURE));
    check(second.total == 2, "two segments of one pattern total");
  endtask

  // ===========================================================================
  // Pin timing of the example
  // ===========================================================================
  task automatic check_pins();
    lb_seg_t seg;
    int      shifts;
    int      pulses;
    seg    = example_seg();
    shifts = 0;
    pulses = 0;
    for (longint t = 0; t <= lb_end_cycle(seg) + 3; t++) begin
      lb_pins_t pins;
      bit       want_shift;
      bit       want_scan;
      bit       want_cap;
      pins = lb_pins(seg, t);
      // Shifts 2..5, 8..11 and 14..17, captures in 6 and 12
      want_shift = (t >= 2 && t <= 5) || (t >= 8 && t <= 11) || (t >= 14 && t <= 17);
      want_cap   = (t == 6) || (t == 12);
      want_scan  = !want_cap;
      check(pins.shift_en == want_shift && pins.cap_en == want_cap &&
            (t == 0 || pins.scan_en == want_scan),
            $sformatf("cycle %0d pins shift %0d scan %0d cap %0d", t, pins.shift_en,
                      pins.scan_en, pins.cap_en));
      if (pins.shift_en) begin
        check(pins.shift == shifts, $sformatf("cycle %0d shift index %0d", t, pins.shift));
        shifts++;
      end
      if (pins.cap_en) pulses++;
    end
    check(shifts == 12 && pulses == 2, "shift and pulse count");
    check(lb_shift_cycle(seg, 2, 3) == 17 && lb_capture_cycle(seg, 2) == 12,
          "shift and capture cycle functions");
  endtask

  // ===========================================================================
  // MISR polynomial and register words
  // ===========================================================================
  // The MISR without input returns to its start after 2^32 - 1 steps only if
  // q(x) is primitive; that loop is too long here, so the check is that a
  // single one walks through cell 31 into cells 0, 1, 2 and 22
  task automatic check_misr();
    bit [31:0] m;
    m = lb_misr_step(32'h8000_0000, '0);
    check(m == 32'h0040_0007, $sformatf("feedback of cell 31 gives %h", m));
    m = lb_misr_step(32'h0, 8'hFF);
    check(m == 32'h1111_1111, $sformatf("input cells give %h", m));
    check(lb_ctrl_legal(32'h1) && lb_ctrl_legal(32'h5) && lb_ctrl_legal(32'h6) &&
          lb_ctrl_legal(32'h8) && !lb_ctrl_legal(32'hC) && !lb_ctrl_legal(32'h3) &&
          !lb_ctrl_legal(32'h0) && !lb_ctrl_legal(32'h4) && !lb_ctrl_legal(32'h11),
          "LB_CTRL legality");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (comp_table_errors() != 0) check(1'b0, "compressed-mode tables");
    check_example();
    check_continue();
    check_pins();
    check_misr();
    if (errors == 0 && checks > 0) begin
      $display("PASS tb_kd_lbist_ref lbist_ref seed %0d: %0d checks", seed, checks);
    end else begin
      $display("FAIL tb_kd_lbist_ref lbist_ref seed %0d: %0d of %0d checks failed", seed,
               errors, checks);
      $fatal(1, "failed");
    end
    $finish;
  end

  // Cycle watchdog, although the model takes no simulated time
  initial begin
    repeat (WATCHDOG) #1;
    $display("FAIL tb_kd_lbist_ref lbist_ref seed %0d: watchdog", seed);
    $fatal(1, "watchdog");
  end

endmodule
