// =============================================================================
// tb_kd_scan_ep_comp.sv : scan endpoint compressed-mode unit test
// =============================================================================

module tb_kd_scan_ep_comp;

  import kd_pkg::*;
  import tb_far_pkg::*;
  import kd_comp_ref_pkg::*;

  localparam int          EP_ID    = 9;
  localparam int unsigned WATCHDOG = 40_000_000;
  localparam string       BENCH    = "tb_kd_scan_ep_comp";

  `include "tb_kd_scan_ep_harness.svh"

  // ===========================================================================
  // Compressed-mode helpers
  // ===========================================================================
  bit vary_rate = 1'b1;

  // Chain length, E, capture timing, then the mode. The core model is
  // reshaped only while the endpoint is idle.
  task automatic setup(int e, int l, bit loc, int gap, int dead, bit mode, int ci, int w);
    bit [31:0] p [$];
    sync_read();
    u_core.clear_defects();
    u_core.clear_unknowns();
    u_core.set_length(l);
    u_core.set_timing(dead, gap, loc);
    p = '{32'h0, 32'(e), 32'h1, 32'(l), 32'h2, {16'd0, 8'(gap), 7'd0, loc}, 32'h3, 32'(dead),
          32'h5, comp_config_word(mode, ci, w)};
    send_config(p);
    r_known = 1'b0;
    if (vary_rate) begin
      case ($urandom_range(3))
        0:       in_gap_pct = 0;
        1:       in_gap_pct = $urandom_range(60, 95);
        default: in_gap_pct = $urandom_range(1, 40);
      endcase
    end
    if ($urandom_range(3) == 0) ring_send($urandom_range(12));
  endtask

  // Fault-free expected fields of the current unload, built from r_gold
  task automatic expect_fields(output comp_field_a ex, output comp_field_a m,
                               input comp_chains_t chain_mask);
    comp_expect(ex, m, r_gold, r_xs, chain_mask, r_e, r_w, r_l);
  endtask

  // Load with random stimulus and a capture, in the current mode
  task automatic cload(bit cap = 1'b1);
    comp_field_a  s;
    comp_chains_a none;
    if (!r_mode) begin
      send_shift(1, 0, 0, cap, rand_slices(r_l), none, none);
      return;
    end
    s = rand_fields(r_w + r_l, r_ci);
    send_cshift(1, 0, 0, cap, 0, '0, s, no_fields(), no_fields());
  endtask

  task automatic check_no_fail(string what);
    sync_read();
    if (last_answer[RESP_STATUS][RESP_ST_FAIL_BIT] || last_answer[RESP_FAIL_COUNT] != 0) begin
      fail($sformatf("%s: fail logged", what));
    end
  endtask

  // ===========================================================================
  // comp_config
  // ===========================================================================
  task automatic test_config();
    bit [31:0] bad [$];
    int        shifts;
    comp_field_a ex;
    comp_field_a m;

    // Reset value: uncompressed, STATUS bit 3 clear
    sync_read();
    if (last_answer[RESP_STATUS][3]) fail("STATUS bit 3 set after reset");

    // Illegal words: CI of 0, 9 and 15, and each bit outside the fields
    setup(8, 12, 1'b0, 0, 0, 1'b0, 1, 0);
    cload();
    bad = '{comp_config_word(1, 0, 5), comp_config_word(1, 9, 5),
            comp_config_word(1, 15, 5)};
    for (int b = 0; b < 32; b++) begin
      if (!COMP_CONFIG_LEGAL[b]) bad.push_back(comp_config_word(1, 4, 5) | (32'd1 << b));
    end
    foreach (bad[i]) begin
      if (comp_config_legal(bad[i])) $fatal(1, "test bug: %h legal", bad[i]);
      clear_logs();
      cfg1(32'h5, bad[i]);
      sync_read();
      if (!last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) begin
        fail($sformatf("illegal CONFIG %h without format error", bad[i]));
      end
      // Still uncompressed: a SHIFT with the uncompressed length works
      shifts = u_core.shift_count;
      send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
      sync_read();
      if (u_core.shift_count != shifts + r_l) fail($sformatf("mode changed by %h", bad[i]));
    end

    // A SHIFT right after each legal write uses the new length, with no
    // wait in between
    for (int i = 0; i < 12; i++) begin
      int ci;
      int w;
      ci = (i < 8) ? i + 1 : $urandom_range(1, 8);
      w  = (i % 3 == 0) ? 0 : ((i % 3 == 1) ? 63 : $urandom_range(1, 62));
      shifts = u_core.shift_count;
      set_mode(1'b1, ci, w);
      cload();
      expect_fields(ex, m, '0);
      send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
      set_mode(1'b0, ci, w);
      send_shift(1, 1, 0, 1, rand_slices(r_l), r_state, r_state);
      sync_read();
      if (u_core.shift_count != shifts + 3 * r_l) fail("SHIFT after CONFIG write lost");
    end

    // A mode change clears the logs and keeps the pattern counter
    set_mode(1'b1, 4, 2);
    cload();
    expect_fields(ex, m, '0);
    ex[r_w + 3] ^= 8'h10;
    send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
    cfg1(32'h0, 32'd99);
    sync_read();
    if (!last_answer[RESP_STATUS][RESP_ST_FAIL_BIT] ||
        !last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) begin
      fail("compressed fail and format error not logged");
    end
    // A READ just before the write answers the logs as they were
    send_read(tag_next++);
    set_mode(1'b0, 4, 2);
    sync_read();
    if (last_answer[RESP_STATUS][3:0] != 4'b0000 || last_answer[RESP_FAIL_COUNT] != 0 ||
        last_answer[RESP_PATTERNS] == 0) begin
      fail("mode change did not clear the logs or lost the pattern counter");
    end

    // A same-mode write with a new CI and W clears nothing
    set_mode(1'b1, 3, 7);
    cload();
    expect_fields(ex, m, '0);
    ex[r_w] ^= 8'h01;
    send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
    cfg1(32'h0, 32'd0);
    set_mode(1'b1, 8, 63);
    set_mode(1'b1, 8, 63);
    sync_read();
    if (!last_answer[RESP_STATUS][RESP_ST_FAIL_BIT] ||
        !last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT] || !last_answer[RESP_STATUS][3]) begin
      fail("same-mode write cleared the logs");
    end

    // Several pairs in one packet take effect in order
    begin
      bit [31:0] p [$];
      p = '{32'h5, comp_config_word(0, 2, 1), 32'h0, 32'd0, 32'h5, comp_config_word(1, 5, 9)};
      send_config(p);
      cload();
      sync_read();
    end
  endtask

  // ===========================================================================
  // comp_payload
  // ===========================================================================
  task automatic test_payload(int rounds);
    int          shifts;
    comp_field_a ex;
    comp_field_a m;
    for (int r = 0; r < rounds; r++) begin
      int e_val;
      int l_val;
      e_val = (r % 4 == 0) ? 64 : $urandom_range(1, 64);
      l_val = (r % 5 == 0) ? 1 : $urandom_range(1, 40);
      setup(e_val, l_val, 1'($urandom), $urandom_range(2), $urandom_range(2), 1'b1,
            $urandom_range(1, 8), $urandom_range(0, 9));
      cload();
      for (int kinds = 0; kinds < 8; kinds++) begin
        bit           ks;
        bit           ke;
        bit           km;
        bit           cm;
        comp_chains_t chain_mask;
        ks = kinds[0];
        ke = kinds[1];
        km = kinds[2];
        cm = 1'($urandom);
        chain_mask = {$urandom, $urandom} & {$urandom, $urandom};
        expect_fields(ex, m, cm ? chain_mask : '0);
        for (int t = r_w; t < r_w + r_l; t++) begin
          if ($urandom_range(9) == 0) ex[t] ^= 8'(1 << $urandom_range(7));
          if ($urandom_range(3) == 0) m[t] &= 8'($urandom);
        end

        // One word short and one long are consumed whole
        sync_read();
        shifts = u_core.shift_count;
        if (comp_length(cm, r_w, r_l, comp_slice_width(r_ci, ks, ke, km)) > 0) begin
          send_cshift(ks, ke, km, 1, cm, chain_mask, rand_fields(r_w + r_l, r_ci), ex, m, 0,
                      -1);
        end
        send_cshift(ks, ke, km, 1, cm, chain_mask, rand_fields(r_w + r_l, r_ci), ex, m, 0,
                    1);
        // CMASK flag off but the mask words sent
        if (cm) begin
          comp_field_a s;
          s = rand_fields(r_w + r_l, r_ci);
          send_cshift(ks, ke, km, 1, 1'b0, chain_mask, s, ex, m, 0, 2);
        end
        sync_read();
        if (u_core.shift_count != shifts) begin
          fail($sformatf("SHIFT with a wrong length shifted: kinds %0d CMASK %0d", kinds, cm));
        end
        if (!last_answer[RESP_STATUS][RESP_ST_FORMAT_BIT]) fail("length error not logged");
        clear_logs();

        // The exact length works, with and without a capture
        send_cshift(ks, ke, km, 1'($urandom), cm, chain_mask, rand_fields(r_w + r_l, r_ci),
                    ex, m);
        if (!r_known || $urandom_range(1)) cload();
        sync_read();
      end
    end

    // CMASK in the uncompressed mode is ignored, so mask words there are a
    // length error
    setup(5, 7, 1'b0, 0, 0, 1'b0, 1, 0);
    send_shift(1, 0, 0, 1, rand_slices(r_l), rand_slices(r_l), rand_slices(r_l));
    for (int i = 0; i < 6; i++) begin
      comp_chains_a st;
      st = r_state;
      send_shift(1, 1, 1, 1, rand_slices(r_l), st, rand_slices(r_l), 0, (i % 2) ? 2 : 0);
    end
    sync_read();

    // A READ ending at its mask flit is a framing error and gets no answer
    set_mode(1'b1, $urandom_range(1, 8), $urandom_range(0, 63));
    clear_logs();
    push_hdr(other_hdr(PKT_READ, 1), dest_mask, 1'b1);
    r_fmt = 1'b1;
    sync_read();
  endtask

  // ===========================================================================
  // comp_gen
  // ===========================================================================
  task automatic test_gen(bit full);
    int e_list [7] = '{1, 2, 31, 32, 33, 63, 64};
    int l_list [6] = '{1, 2, 31, 32, 33, 1000};
    int w_list [3] = '{0, 1, 63};
    int kinds = 0;
    int runs = 0;
    for (int ci = 1; ci <= 8; ci++) begin
      foreach (w_list[iw]) begin
        foreach (e_list[ie]) begin
          foreach (l_list[il]) begin
            int per;
            if (!full && (ie + il + ci + iw) % 5 != 0) continue;
            setup(e_list[ie], l_list[il], 1'($urandom), $urandom_range(2), $urandom_range(2),
                  1'b1, ci, w_list[iw]);
            per = (l_list[il] == 1000) ? 2 : 8;
            for (int n = 0; n < per; n++) begin
              bit           ks;
              bit           ke;
              bit           km;
              bit           cm;
              comp_chains_t chain_mask;
              comp_field_a  ex;
              comp_field_a  m;
              ks = kinds[0] | (n == 0);
              ke = kinds[1] & r_known;
              km = kinds[2];
              kinds = (kinds + 1) % 8;
              cm = 1'($urandom);
              chain_mask = {$urandom, $urandom};
              if (ke) begin
                int at;
                expect_fields(ex, m, cm ? chain_mask : '0);
                at = r_w + $urandom_range(r_l - 1);
                if ($urandom_range(3) == 0) ex[at] ^= 8'h80;
              end
              send_cshift(ks, ke, km, 1'($urandom_range(3) != 0), cm, chain_mask,
                          rand_fields(r_w + r_l, r_ci), ex, m);
              runs++;
            end
            send_read(tag_next++);
          end
        end
      end
    end
    sync_read();
    gen_rate();
    $display("GEN %0d SHIFTs, %0d shifts compared with the model", runs, sin_checked);
  endtask

  // Shift rate of a compressed SHIFT at full input rate, widest slice
  task automatic gen_rate();
    comp_field_a ex;
    comp_field_a m;
    int unsigned first;
    int unsigned last;
    int          shifts;
    int unsigned since;
    setup(64, 1000, 1'b0, 0, 0, 1'b1, 8, 8);
    cload();
    sync_read();
    in_gap_pct     = 0;
    ring_ready_pct = 100;
    expect_fields(ex, m, '0);
    shifts = u_core.shift_count;
    send_cshift(1, 1, 1, 0, 1, {$urandom, $urandom}, rand_fields(r_w + r_l, r_ci), ex, m);
    since = cycle;
    while (u_core.shift_count == shifts) wait_step("gen_rate: first shift", since);
    first = cycle;
    since = cycle;
    while (u_core.shift_count < shifts + r_l) wait_step("gen_rate: last shift", since);
    last = cycle;
    $display("RATE %0d shifts in %0d cycles, CI = 8 with E, M and CMASK at full input rate",
             r_l, last - first + 1);
    if ((last - first + 1) * 9 > r_l * 10) fail("compressed SHIFT below 90% shift rate");
    ring_ready_pct = 70;
    sync_read();
  endtask

  // ===========================================================================
  // comp_logs
  // ===========================================================================
  task automatic logs_case(int e, int l, int ci, int w, int flips);
    comp_field_a ex;
    comp_field_a m;
    setup(e, l, 1'($urandom), $urandom_range(3), $urandom_range(3), 1'b1, ci, w);
    clear_logs();
    cload();
    for (int n = 0; n < 3; n++) begin
      bit km;
      km = 1'($urandom);
      expect_fields(ex, m, '0);
      for (int f = 0; f < flips; f++) begin
        int at;
        at = w + $urandom_range(l - 1);
        ex[at] ^= 8'(1 << $urandom_range(7));
      end
      for (int t = w; t < w + l; t++) begin
        if (km) m[t] = 8'($urandom) | 8'h01;
      end
      send_cshift(1, 1, km, 1, 0, '0, rand_fields(w + l, ci), ex, m);
      send_read(tag_next++);
    end
    sync_read();
  endtask

  task automatic test_logs(bit full);
    int e_list [2] = '{1, 64};
    int l_list [2] = '{1, 1000};
    int c_list [2] = '{1, 8};
    int w_list [2] = '{0, 63};
    foreach (e_list[ie]) begin
      foreach (l_list[il]) begin
        foreach (c_list[ic]) begin
          foreach (w_list[iw]) begin
            logs_case(e_list[ie], l_list[il], c_list[ic], w_list[iw], (ie + il) % 2 ? 1 : 4);
          end
        end
      end
    end

    // First failing shift at 65,500 of 65,535 after 63 warm-up slices
    if (full) begin
      comp_field_a ex;
      comp_field_a m;
      setup(2, 65535, 1'b0, 0, 0, 1'b1, 3, 63);
      clear_logs();
      cload();
      expect_fields(ex, m, '0);
      ex[63 + 65500] ^= 8'h04;
      ex[63 + 65534] ^= 8'h01;
      send_cshift(1, 1, 0, 0, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
      if (last_first_k != 65500) fail("reference: first failing shift is not 65500");
      sync_read();
      if (last_answer[RESP_FIRST_LOC] != {1'b1, 9'd0, 6'(last_first_j), 16'(last_first_k)}) begin
        fail($sformatf("first fail at %h, want shift %0d output %0d",
                       last_answer[RESP_FIRST_LOC], last_first_k, last_first_j));
      end
    end

    // A compressed fail, a mode change, then an uncompressed fail
    begin
      comp_field_a  ex;
      comp_field_a  m;
      comp_chains_a expv;
      int           chain;
      int           slice;
      setup(40, 20, 1'b0, 0, 1, 1'b1, 5, 3);
      clear_logs();
      cload();
      expect_fields(ex, m, '0);
      ex[r_w + 4] ^= 8'h08;
      send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
      sync_read();
      set_mode(1'b0, 5, 3);
      expv = new[r_l];
      for (int k = 0; k < r_l; k++) expv[k] = r_state[k];
      chain = $urandom_range(r_e - 1);
      slice = $urandom_range(r_l - 1);
      expv[slice][chain] ^= 1'b1;
      send_shift(1, 1, 0, 1, rand_slices(r_l), expv, expv);
      sync_read();
      if ({last_answer[RESP_CHAIN_HI], last_answer[RESP_CHAIN_LO]} != (64'd1 << chain) ||
          last_answer[RESP_STATUS][3] || last_answer[RESP_FAIL_COUNT] != 1 ||
          last_answer[RESP_FIRST_LOC] != {1'b1, 9'd0, 6'(chain), 16'(slice)}) begin
        fail("uncompressed logs after a mode change hold compressed results");
      end
    end
  endtask

  // ===========================================================================
  // comp_detect and comp_unknown
  // ===========================================================================
  int detect_cases = 0;
  int detect_flagged = 0;
  int alias_cases = 0;
  int unknown_cases = 0;
  int unknown_clean = 0;
  int single_cases = 0;
  int single_flagged = 0;

  // Erroneous bits at one shift, no unknowns, every output compared
  task automatic detect_case(int nerr);
    int           k;
    int           chains [$];
    int           fp [$];
    comp_chains_t chain_mask;
    bit           cm;
    comp_out_t    want;
    comp_field_a  ex;
    comp_field_a  m;
    bit           km;
    setup($urandom_range(4, 64), $urandom_range(1, 24), 1'($urandom), $urandom_range(2),
          $urandom_range(2), 1'b1, $urandom_range(1, 8), $urandom_range(0, 12));
    clear_logs();
    cload(1'b0);
    k = $urandom_range(r_l - 1);
    while (chains.size() < nerr) begin
      int c;
      c = $urandom_range(r_e - 1);
      if (!(c inside {chains})) chains.push_back(c);
    end
    cm         = 1'($urandom);
    chain_mask = {$urandom, $urandom};
    want       = '0;
    foreach (chains[i]) begin
      chain_mask[chains[i]] = 1'b0;
      fp.push_back(k);
      want ^= CMP_COLUMN[chains[i]];
    end
    set_plan(1'b0, 0, 1'b0, chains, fp);
    send_capture();
    expect_fields(ex, m, cm ? chain_mask : '0);
    km = 1'($urandom);
    for (int t = r_w; t < r_w + r_l; t++) m[t] = (t == r_w + k) ? 8'hFF : 8'($urandom);
    send_cshift(1'($urandom), 1, km, 0, cm, chain_mask, rand_fields(r_w + r_l, r_ci), ex, m);
    detect_cases++;
    if (last_first_k != k || last_fails != want || want == '0) begin
      fail($sformatf("reference misses %0d erroneous chains %p at shift %0d", nerr, chains, k));
    end
    sync_read();
    if (last_answer[RESP_CHAIN_LO] == 32'(want) &&
        last_answer[RESP_FIRST_LOC] == {1'b1, 9'd0, 6'(last_first_j), 16'(k)}) begin
      detect_flagged++;
    end
  endtask

  // The two aliasing cases of the compare section: no fail is expected
  task automatic alias_case(int which);
    int          fc [$];
    int          fp [$];
    int          k;
    comp_field_a s_load;
    comp_field_a ex;
    comp_field_a m;
    setup($urandom_range(41, 64), $urandom_range(4, 20), 1'($urandom), 1, 1, 1'b1,
          $urandom_range(1, 8), $urandom_range(0, 8));
    k = $urandom_range(r_l - 1);
    if (which == 0) begin
      fc = '{0, 11, 27, 40};
    end else begin
      fc = '{0, 1};
      u_core.add_unknown(39, k);
    end
    foreach (fc[i]) fp.push_back(k);
    s_load = rand_fields(r_w + r_l, r_ci);
    for (int run = 0; run < 2; run++) begin
      clear_logs();
      set_plan(which == 1, 7000 + alias_cases, 1'(run), fc, fp);
      send_cshift(1, 0, 0, 1, 0, '0, s_load, no_fields(), no_fields());
      if (run == 0) begin
        expect_fields(ex, m, '0);
        if (which == 1 && m[r_w + k] != 8'h73) begin
          fail($sformatf("test bug: chain 39 mask %h, want outputs 2, 3 and 7 cleared",
                         m[r_w + k]));
        end
      end
      send_cshift(1, 1, 1, 0, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
      if (last_fails != '0) fail($sformatf("reference flags aliasing case %0d", which));
      check_no_fail($sformatf("aliasing case %0d run %0d", which, run));
      if (which == 0) break;
    end
    alias_cases++;
    u_core.clear_unknowns();
  endtask

  // Unknowns blocked by the chain mask or masked by M, each pattern run
  // with both draws; with single set, one erroneous bit goes beside them
  task automatic unknown_case(bit single, bit loc);
    int           nunk;
    int           unk_c [$];
    int           unk_p [$];
    comp_chains_t chain_mask;
    bit           cm;
    int           fc [$];
    int           fp [$];
    int           err_c;
    int           err_k;
    comp_field_a  ex;
    comp_field_a  m;
    comp_field_a  s_load;
    comp_out_t    results [2];
    int           counts [2];
    bit [31:0]    seen_bits [2];
    bit [31:0]    seen_loc [2];
    int           id;

    setup($urandom_range(8, 64), $urandom_range(2, 30), loc, $urandom_range(2),
          $urandom_range(2), 1'b1, $urandom_range(1, 8), $urandom_range(0, 12));
    u_core.set_draw_seed(int'(seed));
    id = 1000 + unknown_cases + single_cases;

    // Unknown sources; a blocked chain takes all its unknowns with it
    cm         = 1'($urandom);
    chain_mask = '0;
    nunk       = $urandom_range(1, 6);
    for (int i = 0; i < nunk; i++) begin
      int c;
      int p;
      c = $urandom_range(r_e - 1);
      p = $urandom_range(r_l - 1);
      u_core.add_unknown(c, p);
      unk_c.push_back(c);
      unk_p.push_back(p);
      if (cm && $urandom_range(1)) chain_mask[c] = 1'b1;
    end

    err_c = -1;
    err_k = -1;
    if (single) begin
      // A chain that is not blocked and captures no unknown
      for (int tries = 0; tries < 200 && err_c < 0; tries++) begin
        int c;
        c = $urandom_range(r_e - 1);
        if ((cm && chain_mask[c]) || (c inside {unk_c})) continue;
        err_c = c;
        err_k = $urandom_range(r_l - 1);
      end
      if (err_c >= 0) begin
        fc.push_back(err_c);
        fp.push_back(err_k);
      end
    end

    s_load = rand_fields(r_w + r_l, r_ci);
    for (int run = 0; run < 2; run++) begin
      clear_logs();
      set_plan(1'b1, id, 1'(run), fc, fp);
      send_cshift(1, 0, 0, 1, 0, '0, s_load, no_fields(), no_fields());
      if (run == 0) begin
        expect_fields(ex, m, cm ? chain_mask : '0);
        // Extra M bits cleared at random, never on the erroneous shift
        for (int t = r_w; t < r_w + r_l; t++) begin
          if ($urandom_range(3) == 0 && t != r_w + err_k) m[t] &= 8'($urandom);
        end
        if (single && err_c >= 0 && (m[r_w + err_k] & CMP_COLUMN[err_c]) == '0) begin
          // Every output of the erroneous chain is masked in its shift
          err_c = -2;
        end
      end
      send_cshift(1'($urandom), 1, 1, 0, cm, chain_mask, rand_fields(r_w + r_l, r_ci), ex, m);
      results[run] = last_fails;
      counts[run]  = last_count;
      sync_read();
      seen_bits[run] = last_answer[RESP_CHAIN_LO];
      seen_loc[run]  = last_answer[RESP_FIRST_LOC];
    end
    if (results[0] != results[1] || counts[0] != counts[1]) begin
      fail("reference results differ between the two draws");
    end

    // A fully masked erroneous bit must not fail either
    if (!single || err_c < 0) begin
      unknown_cases++;
      if (results[0] != '0) fail("reference: false fail beside blocked or masked unknowns");
      else if (seen_bits[0] == 0 && seen_bits[1] == 0) unknown_clean++;
    end else if (err_c >= 0) begin
      comp_out_t want;
      bit [31:0] want_loc;
      want = CMP_COLUMN[err_c] & m[r_w + err_k];
      want_loc = {1'b1, 9'd0, 6'(last_first_j), 16'(err_k)};
      single_cases++;
      if (results[0] != want || last_first_k != err_k) begin
        fail($sformatf("reference: single error on chain %0d shift %0d gives %h, want %h",
                       err_c, err_k, results[0], want));
      end else if (seen_bits[0] == 32'(want) && seen_bits[1] == 32'(want) &&
                   seen_loc[0] == want_loc && seen_loc[1] == want_loc) begin
        single_flagged++;
      end
    end
    u_core.clear_unknowns();
  endtask

  // Every set of one, two or three erroneous chains among 64, one set per
  // SHIFT of one shift. Each SHIFT compares the capture that carried the
  // previous set's flips and loads the next, and a READ follows each one.
  task automatic detect_all(int max_chains);
    int          sets [$][$];
    int          flagged;
    int          skipped_before;
    int          errors_before;
    comp_field_a ex;
    comp_field_a m;
    int          none [$];
    int unsigned since;
    for (int a = 0; a < 64; a++) begin
      sets.push_back('{a});
    end
    for (int a = 0; a < 64 && max_chains >= 2; a++) begin
      for (int b = a + 1; b < 64; b++) sets.push_back('{a, b});
    end
    for (int a = 0; a < 64 && max_chains >= 3; a++) begin
      for (int b = a + 1; b < 64; b++) begin
        for (int c = b + 1; c < 64; c++) sets.push_back('{a, b, c});
      end
    end
    setup(64, 1, 1'b0, 0, 0, 1'b1, $urandom_range(1, 8), $urandom_range(0, 3));
    in_gap_pct     = 0;
    ring_ready_pct = 100;
    sync_read();
    skipped_before = skipped;
    errors_before  = errors;
    flagged        = 0;
    set_plan(1'b0, 0, 1'b0, sets[0], '{0, 0, 0});
    cload();
    for (int i = 0; i < sets.size(); i++) begin
      comp_out_t want;
      int        pos [$];
      want = '0;
      foreach (sets[i][n]) want ^= CMP_COLUMN[sets[i][n]];
      clear_logs();
      expect_fields(ex, m, '0);
      if (i + 1 < sets.size()) begin
        foreach (sets[i+1][n]) pos.push_back(0);
        set_plan(1'b0, 0, 1'b0, sets[i+1], pos);
      end
      foreach (m[t]) m[t] = 8'hFF;
      send_cshift(1, 1, 1'($urandom), 1, 1'($urandom), '0, rand_fields(r_w + r_l, r_ci), ex, m);
      if (last_fails != want || want == '0) begin
        fail($sformatf("reference misses erroneous chains %p", sets[i]));
      end
      send_read(tag_next++);
      since = cycle;
      while (in_q.size() > 64) wait_step("detect_all: input queue", since);
    end
    sync_read();
    ring_ready_pct = 70;
    in_gap_pct     = 10;
    if (skipped != skipped_before) fail("answers merged away in the exhaustive detection run");
    if (errors == errors_before) flagged = sets.size();
    $display("DETECT-ALL %0d/%0d sets of 1 to %0d erroneous chains flagged", flagged,
             sets.size(), max_chains);
  endtask

  // Every unknown chain beside every other erroneous chain, both draws.
  // The erroneous chain must fail exactly on its outputs outside the
  // unknown chain's column, and stays hidden only when a weight-3 column
  // lies inside a weight-5 one.
  task automatic detect_beside_unknown();
    int          pairs [$][2];
    int          visible;
    int          hidden;
    int          skipped_before;
    int          errors_before;
    comp_field_a ex;
    comp_field_a m;
    comp_field_a s_load;
    int unsigned since;
    for (int u = 0; u < 64; u++) begin
      for (int c = 0; c < 64; c++) begin
        if (c != u) pairs.push_back('{u, c});
      end
    end
    setup(64, 1, 1'b0, 0, 0, 1'b1, $urandom_range(1, 8), $urandom_range(0, 3));
    in_gap_pct     = 0;
    ring_ready_pct = 100;
    sync_read();
    skipped_before = skipped;
    errors_before  = errors;
    visible        = 0;
    hidden         = 0;
    s_load         = rand_fields(r_w + r_l, r_ci);
    foreach (pairs[i]) begin
      comp_out_t want;
      bit        covered;
      int        u;
      int        c;
      u      = pairs[i][0];
      c      = pairs[i][1];
      want   = CMP_COLUMN[c] & ~CMP_COLUMN[u];
      covered = ($countones(CMP_COLUMN[u]) == 5) && ($countones(CMP_COLUMN[c]) == 3) &&
                ((CMP_COLUMN[c] & ~CMP_COLUMN[u]) == '0);
      if ((want == '0) != covered) begin
        fail($sformatf("reference: chain %0d beside unknown %0d", c, u));
      end
      if (want == '0) hidden++;
      else visible++;
      for (int run = 0; run < 2; run++) begin
        set_plan(1'b1, 20000 + i, 1'(run), '{c}, '{0});
        set_plan_unknowns('{u}, '{0});
        send_cshift(1, 0, 0, 1, 0, '0, s_load, no_fields(), no_fields());
        if (run == 0) begin
          expect_fields(ex, m, '0);
          if (m[r_w] != ~CMP_COLUMN[u]) fail("test bug: unknown chain not masked");
        end
        clear_logs();
        send_cshift(1, 1, 1, 0, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
        if (last_fails != want) fail($sformatf("reference: chain %0d beside unknown %0d", c, u));
        send_read(tag_next++);
        since = cycle;
        while (in_q.size() > 64) wait_step("detect_beside_unknown: input queue", since);
      end
    end
    sync_read();
    ring_ready_pct = 70;
    in_gap_pct     = 10;
    if (skipped != skipped_before) fail("answers merged away in the unknown pair run");
    if (errors != errors_before) visible = -1;
    $display("DETECT-X %0d visible and %0d hidden of %0d pairs of an erroneous chain %s",
             visible, hidden, pairs.size(), "beside a masked unknown chain, two draws each");
  endtask

  task automatic test_detect(int cases);
    for (int i = 0; i < cases; i++) detect_case(1 + (i % 3));
    for (int i = 0; i < 2; i++) begin
      alias_case(0);
      alias_case(1);
    end
    for (int i = 0; i < cases / 2; i++) unknown_case(1'b0, 1'($urandom));
    for (int i = 0; i < cases / 2; i++) unknown_case(1'b1, 1'($urandom));
    $display("DETECT %0d/%0d erroneous-chain cases flagged", detect_flagged, detect_cases);
    $display("ALIAS %0d cases without a fail", alias_cases);
    $display("UNKNOWN %0d/%0d blocked or masked patterns without a false fail, two draws each",
             unknown_clean, unknown_cases);
    $display("SINGLE %0d/%0d single erroneous bits beside unknowns flagged", single_flagged,
             single_cases);
  endtask

  task automatic test_unknown(int cases);
    for (int i = 0; i < cases; i++) unknown_case(1'(i % 2), 1'(i % 3 == 0));
    $display("UNKNOWN %0d/%0d blocked or masked patterns without a false fail, two draws each",
             unknown_clean, unknown_cases);
    $display("SINGLE %0d/%0d single erroneous bits beside unknowns flagged", single_flagged,
             single_cases);
  endtask

  // ===========================================================================
  // comp_abort
  // ===========================================================================
  // Region: 0 chain-mask words, 1 warm-up, 2 shifts. How: 0 abort flit,
  // 1 early last, 2 lock while the parser waits for the next word, 3 lock
  // while shifting at full rate.
  task automatic abort_case(int region, int how);
    int          shifts;
    int          caps;
    int          cut;
    int          sw;
    int          first_shift_word;
    int          most;
    comp_field_a ex;
    comp_field_a m;
    int unsigned since;
    setup($urandom_range(1, 64), (region == 2) ? 200 : $urandom_range(2, 40), 1'($urandom),
          $urandom_range(2), $urandom_range(2), 1'b1, $urandom_range(1, 8),
          (region == 1) ? 63 : $urandom_range(0, 10));
    cload();
    sync_read();
    clear_logs();
    wait_idle();
    sw = comp_slice_width(r_ci, 1, 1, 1);
    first_shift_word = 2 + (r_w * sw) / 32;
    case (region)
      0:       cut = $urandom_range(1);
      1:       cut = $urandom_range(2, first_shift_word - 1);
      default: cut = first_shift_word + 20 + $urandom_range(40);
    endcase
    // Slices whose words all come before the cut may shift
    most = (region == 2) ? ((cut - 2) * 32 / sw - r_w) : 0;
    expect_fields(ex, m, '0);
    ex[r_w + r_l - 1] ^= 8'hFF;
    shifts = u_core.shift_count;
    caps   = u_core.seq_count;
    if (how >= 2) begin
      if (how == 2) in_stop_at = in_xfers + 2 + cut;
      send_cshift(1, 1, 1, 1, 1, '0, rand_fields(r_w + r_l, r_ci), ex, m, 4);
      if (how == 2) begin
        since = cycle;
        while (in_xfers < in_stop_at) wait_step("abort_case: flits before the lock", since);
        repeat (40) @(posedge clk);
      end else begin
        since = cycle;
        while (u_core.shift_count < shifts + 30) wait_step("abort_case: 30 shifts", since);
        most = r_l;
      end
      lock     <= 1'b1;
      r_locked = 1'b1;
      @(posedge clk);
      in_stop_at = '1;
      wait_idle();
      // A compressed SHIFT while locked is consumed without effect
      send_cshift(1, 0, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), no_fields(), no_fields());
      wait_idle();
      lock     <= 1'b0;
      r_locked = 1'b0;
      repeat (3) @(posedge clk);
    end else begin
      send_cshift(1, 1, 1, 1, 1, '0, rand_fields(r_w + r_l, r_ci), ex, m, (how == 0) ? 3 : 1,
                  0, cut);
      wait_idle();
    end
    if (u_core.shift_count > shifts + most) begin
      fail($sformatf("%0d shifts in a SHIFT cut in region %0d, at most %0d allowed",
                     u_core.shift_count - shifts, region, most));
    end
    if (u_core.seq_count != caps) fail("capture after a cut SHIFT");
    sin_flush();
    sync_read();
    // The next SHIFT starts from a cleared generator
    cload();
    expect_fields(ex, m, '0);
    send_cshift(1, 1, 1, 1, 1, {$urandom, $urandom}, rand_fields(r_w + r_l, r_ci), ex, m);
    sync_read();
  endtask

  task automatic test_abort();
    comp_field_a ex;
    comp_field_a m;
    int          caps;
    int unsigned since;
    vary_rate = 1'b0;
    for (int region = 0; region < 3; region++) begin
      for (int how = 0; how < ((region == 2) ? 4 : 3); how++) begin
        abort_case(region, how);
      end
    end
    vary_rate = 1'b1;

    // A payload running past its length shifts everything and counts nothing
    // The framing error stops shifting at once, which can be before slices
    // already taken into the bit buffer have shifted, so only the count of
    // shifts is bounded.
    setup(30, 25, 1'b0, 0, 1, 1'b1, 6, 5);
    cload();
    sync_read();
    caps = u_core.shift_count;
    expect_fields(ex, m, '0);
    ex[r_w + 2] ^= 8'h40;
    send_cshift(1, 1, 1, 1, 1, {$urandom, $urandom}, rand_fields(r_w + r_l, r_ci), ex, m, 2);
    sync_read();
    if (u_core.shift_count - caps > r_l) begin
      fail($sformatf("%0d shifts for a payload past its length", u_core.shift_count - caps));
    end
    sin_flush();
    cload();
    sync_read();

    // An abort on the mask flit of a compressed SHIFT
    push_hdr(with_flags(mk_hdr(PKT_SHIFT, 1, 1, 0, 1, 4), 1'b1), dest_mask, 1'b1);
    in_q[$].abort = 1'b1;
    r_abort = 1'b1;
    sync_read();
    cload();
    sync_read();

    // Lock inside the capture sequence of a compressed SHIFT: its compare
    // is already merged, its capture never comes
    setup(2, 5, 1'b1, 255, 255, 1'b1, 2, 3);
    cload();
    sync_read();
    clear_logs();
    sync_read();
    caps = u_core.cap_count;
    expect_fields(ex, m, '0);
    ex[r_w + 1] ^= 8'h21;
    send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
    drop_capture();
    r_known = 1'b0;
    r_abort = 1'b1;
    since = cycle;
    while (!u_core.in_seq) wait_step("test_abort: capture sequence", since);
    repeat (100) @(posedge clk);
    lock <= 1'b1;
    repeat (20) @(posedge clk);
    lock <= 1'b0;
    repeat (600) @(posedge clk);
    if (u_core.cap_count != caps) fail("capture after a lock in a compressed capture sequence");
    sync_read();
    if (!last_answer[RESP_STATUS][RESP_ST_FAIL_BIT]) fail("merged compare lost by a lock");
    cload();
    sync_read();

    // Lock after the last shift, while the compactor and compare stages
    // still drain: the SHIFT is aborted, its fail is discarded, it is not
    // counted and its capture never comes
    setup(64, 12, 1'b0, 0, 0, 1'b1, 4, 2);
    cload();
    sync_read();
    clear_logs();
    sync_read();
    begin
      ref_logs_t    kept;
      int           shifts;
      comp_chains_t chain_mask;
      kept       = ref_logs();
      caps       = u_core.cap_count;
      shifts     = u_core.shift_count;
      chain_mask = {$urandom, $urandom};
      expect_fields(ex, m, chain_mask);
      ex[r_w + r_l - 1] ^= 8'h81;
      send_cshift(1, 1, 0, 1, 1, chain_mask, rand_fields(r_w + r_l, r_ci), ex, m);
      if (last_fails == '0) fail("reference: drain lock case has no fail to discard");
      drop_capture();
      ref_restore(kept);
      r_known = 1'b0;
      r_abort = 1'b1;
      since = cycle;
      while (u_core.shift_count < shifts + r_l) begin
        wait_step("test_abort: last shift before the lock", since);
      end
      lock <= 1'b1;
      repeat (20) @(posedge clk);
      lock <= 1'b0;
      repeat (600) @(posedge clk);
      if (u_core.cap_count != caps) fail("capture after a lock while compares drain");
      sync_read();
      if (last_answer[RESP_STATUS][RESP_ST_FAIL_BIT] ||
          !last_answer[RESP_STATUS][RESP_ST_ABORT_BIT]) begin
        fail("lock while compares drain: fail kept or abort error not set");
      end
    end
    cload();
    sync_read();

    // Reset in the middle of a compressed SHIFT, then CONFIG and a
    // compressed SHIFT from the first cycle after reset
    setup(64, 1000, 1'b0, 0, 0, 1'b1, 4, 8);
    cload();
    cload();
    repeat (700) @(posedge clk);
    reset_in_traffic();
    set_mode(1'b1, 8, 2);
    cload();
    send_read(tag_next++);
    cload();
    send_read(tag_next++);
    sync_read();
    if (!last_answer[RESP_STATUS][3]) fail("compressed mode lost after reset and CONFIG");
  endtask

  // ===========================================================================
  // Uncompressed mode after a switch back
  // ===========================================================================
  task automatic test_uncomp(int rounds);
    for (int r = 0; r < rounds; r++) begin
      comp_chains_a stim;
      comp_chains_a expv;
      comp_chains_a mask;
      comp_field_a  ex;
      comp_field_a  m;
      setup($urandom_range(1, 64), $urandom_range(1, 40), 1'($urandom), $urandom_range(2),
            $urandom_range(2), 1'b1, $urandom_range(1, 8), $urandom_range(0, 9));
      cload();
      expect_fields(ex, m, '0);
      ex[r_w] ^= 8'h02;
      send_cshift(1, 1, 0, 1, 0, '0, rand_fields(r_w + r_l, r_ci), ex, m);
      set_mode(1'b0, $urandom_range(1, 8), $urandom_range(0, 63));
      for (int n = 0; n < 4; n++) begin
        bit km;
        km   = 1'($urandom);
        mask = rand_slices(r_l);
        expv = new[r_l];
        for (int k = 0; k < r_l; k++) begin
          int c;
          expv[k] = r_state[k];
          c = $urandom_range(r_e - 1);
          if ($urandom_range(9) == 0) expv[k][c] ^= 1'b1;
        end
        send_shift(1'($urandom_range(3) != 0), 1, km, 1, rand_slices(r_l), expv, mask);
        send_read(tag_next++);
      end
      sync_read();
    end
  endtask

  // ===========================================================================
  // Random mix without waits: mode, CI and W changes, both SHIFT forms,
  // captures, clears and READs back to back
  // ===========================================================================
  task automatic test_mix(int blocks, int packets);
    for (int b = 0; b < blocks; b++) begin
      setup($urandom_range(1, 64), ($urandom_range(4) == 0) ? 1000 : $urandom_range(1, 48),
            1'($urandom), $urandom_range(3), $urandom_range(3), 1'($urandom),
            $urandom_range(1, 8), $urandom_range(0, 63));
      cload();
      for (int n = 0; n < packets; n++) begin
        int what;
        what = $urandom_range(9);
        if (what == 0) begin
          set_mode(1'($urandom), $urandom_range(1, 8), $urandom_range(0, 63));
        end else if (what == 1) begin
          cfg1(32'h4, 32'($urandom_range(3)));
        end else if (what == 2) begin
          send_read(tag_next++);
        end else if (what == 3) begin
          send_capture();
        end else if (!r_mode) begin
          comp_chains_a expv;
          bit           ke;
          ke   = r_known && 1'($urandom);
          expv = new[r_l];
          for (int k = 0; k < r_l; k++) begin
            expv[k] = ke ? r_state[k] : '0;
            if ($urandom_range(19) == 0) expv[k] ^= 64'd1 << $urandom_range(r_e - 1);
          end
          send_shift(1'($urandom), ke, 1'($urandom), 1'($urandom), rand_slices(r_l), expv,
                     rand_slices(r_l));
        end else begin
          comp_field_a  ex;
          comp_field_a  m;
          comp_chains_t chain_mask;
          bit           ke;
          bit           cm;
          ke         = r_known && 1'($urandom);
          cm         = 1'($urandom);
          chain_mask = {$urandom, $urandom} & {$urandom, $urandom};
          if (ke) begin
            expect_fields(ex, m, cm ? chain_mask : '0);
            for (int t = r_w; t < r_w + r_l; t++) begin
              if ($urandom_range(19) == 0) ex[t] ^= 8'(1 << $urandom_range(7));
              m[t] = 8'($urandom) | 8'($urandom);
            end
          end
          send_cshift(1'($urandom_range(3) != 0), ke, 1'($urandom), 1'($urandom), cm,
                      chain_mask, rand_fields(r_w + r_l, r_ci), ex, m);
        end
      end
      send_read(tag_next++);
    end
    sync_read();
  endtask

  // ===========================================================================
  // comp-encode: encoder patterns in simulation
  // ===========================================================================
  task automatic test_encode(string path, int limit);
    int fd;
    int patterns;
    int care_total;
    int care_ok;
    int ref_ok;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL tb_kd_scan_ep_comp comp_encode: cannot open %s", path);
      $fatal(1, "no encoder file");
    end
    patterns   = 0;
    care_total = 0;
    care_ok    = 0;
    ref_ok     = 0;
    while (patterns < limit) begin
      int          index;
      int          pseed;
      int          ci;
      int          w;
      int          e;
      int          l;
      int          ncare;
      int          got;
      int          cc [$];
      int          cp [$];
      int          cv [$];
      comp_field_a s;
      comp_chains_a sin;
      got = $fscanf(fd, " P %d %d %d %d %d %d %d", index, pseed, ci, w, e, l, ncare);
      if (got != 7) break;
      s = new[w + l];
      for (int t = 0; t < w + l; t++) begin
        int v;
        void'($fscanf(fd, " %h", v));
        s[t] = 8'(v);
      end
      for (int i = 0; i < ncare; i++) begin
        int c;
        int p;
        int v;
        void'($fscanf(fd, " %d %d %d", c, p, v));
        cc.push_back(c);
        cp.push_back(p);
        cv.push_back(v);
      end
      if (patterns == 0 || e != r_e || l != r_l || ci != r_ci || w != r_w) begin
        setup(e, l, 1'b0, 0, 0, 1'b1, ci, w);
      end
      // The model agrees with the encoder before the design is asked
      sin = comp_chain_inputs(s, ci, 1'b1, w, l, e);
      foreach (cc[i]) begin
        if (sin[cp[i]][cc[i]] == cv[i][0]) ref_ok++;
        else fail($sformatf("model: pattern %0d care bit chain %0d position %0d wrong", pseed,
                            cc[i], cp[i]));
      end
      send_cshift(1, 0, 0, 0, 0, '0, s, no_fields(), no_fields());
      sync_read();
      foreach (cc[i]) begin
        care_total++;
        if (u_core.get_pos(cp[i])[cc[i]] == cv[i][0]) care_ok++;
        else fail($sformatf("pattern %0d care bit chain %0d position %0d not loaded", pseed,
                            cc[i], cp[i]));
      end
      patterns++;
    end
    $fclose(fd);
    $display("ENCODE-SIM %0d patterns, %0d/%0d care bits at their chain position (model %0d)",
             patterns, care_ok, care_total, ref_ok);
    if (patterns == 0) fail("no encoded pattern simulated");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int    quick;
    int    cases;
    int    encmax;
    string encfile;
    string known [$];
    if (!$value$plusargs("quick=%d", quick)) quick = 0;
    if (!$value$plusargs("cases=%d", cases)) cases = quick ? 24 : 300;
    if (!$value$plusargs("encmax=%d", encmax)) encmax = 20;
    if (!$value$plusargs("encfile=%s", encfile)) encfile = "";
    start_test(4);
    if (comp_table_errors() != 0) begin
      $display("FAIL %s %s seed %0d: model tables inconsistent", BENCH, test_name, seed);
      $fatal(1, "tables");
    end
    known = '{"all", "comp_config", "comp_payload", "comp_gen", "comp_logs", "comp_detect",
              "comp_unknown", "comp_abort", "comp_uncomp", "comp_mix", "comp_encode"};
    if (!(test_name inside {known})) fail($sformatf("no test named %s", test_name));

    if (test_name == "all" || test_name == "comp_config") test_config();
    if (test_name == "all" || test_name == "comp_payload") test_payload(quick ? 2 : 6);
    if (test_name == "all" || test_name == "comp_gen") test_gen(quick == 0);
    if (test_name == "all" || test_name == "comp_logs") test_logs(quick == 0);
    if (test_name == "all" || test_name == "comp_detect") begin
      detect_all(quick ? 2 : 3);
      detect_beside_unknown();
      test_detect(cases);
    end
    if (test_name == "all" || test_name == "comp_unknown") test_unknown(cases);
    if (test_name == "all" || test_name == "comp_abort") test_abort();
    if (test_name == "all" || test_name == "comp_uncomp") test_uncomp(quick ? 3 : 10);
    if (test_name == "all" || test_name == "comp_mix") test_mix(quick ? 6 : 40, 30);
    if (test_name == "comp_encode") test_encode(encfile, encmax);
    finish_test();
  end

endmodule
