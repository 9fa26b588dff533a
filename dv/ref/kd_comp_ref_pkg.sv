// =============================================================================
// kd_comp_ref_pkg.sv : reference model of the endpoint compressed mode
// =============================================================================

package kd_comp_ref_pkg;

  localparam int COMP_CHAINS  = 64;
  localparam int COMP_CO      = 8;
  localparam int COMP_GEN_W   = 32;
  localparam int COMP_CI_MAX  = 8;
  localparam int COMP_FIELD_W = 8;

  typedef bit [COMP_GEN_W-1:0]   comp_gen_t;
  typedef bit [COMP_CHAINS-1:0]  comp_chains_t;
  typedef bit [COMP_CO-1:0]      comp_out_t;
  typedef bit [COMP_FIELD_W-1:0] comp_field_t;

  // One entry per slice or per shift of a SHIFT
  typedef comp_chains_t comp_chains_a [];
  typedef comp_field_t  comp_field_a  [];

  // ===========================================================================
  // Generator tables
  // ===========================================================================
  localparam int GEN_TAPS = 4;

  localparam int GEN_TAP_DST [GEN_TAPS] = '{3, 4, 19, 25};
  localparam int GEN_TAP_SRC [GEN_TAPS] = '{30, 21, 16, 19};

  localparam int INJ_CELL [COMP_CI_MAX] = '{30, 14, 22, 6, 26, 10, 18, 2};

  // Characteristic polynomial without its x^32 term
  localparam bit [31:0] GEN_POLY_LOW = 32'h1649_1001;

  // ===========================================================================
  // Phase shifter
  // ===========================================================================
  localparam int PS_CELLS [COMP_CHAINS][3] = '{
    '{15, 18, 21}, '{ 1,  3, 14}, '{22, 23, 31}, '{ 3, 13, 21},
    '{ 7, 12, 30}, '{ 6, 13, 21}, '{ 8, 11, 14}, '{ 0,  4, 31},
    '{ 6,  7, 17}, '{ 1, 18, 30}, '{ 9, 21, 24}, '{ 1, 10, 26},
    '{ 4,  5, 23}, '{ 9, 12, 18}, '{ 8, 14, 27}, '{ 1,  5, 30},
    '{ 6, 11, 27}, '{17, 19, 28}, '{ 0, 20, 26}, '{11, 19, 23},
    '{ 3, 27, 28}, '{ 0,  4, 15}, '{ 7, 18, 19}, '{ 5,  6, 10},
    '{10, 15, 26}, '{ 7, 10, 25}, '{11, 26, 29}, '{ 9, 17, 19},
    '{ 3,  7, 26}, '{ 2,  5, 29}, '{ 1, 22, 31}, '{ 6, 16, 20},
    '{11, 12, 24}, '{23, 24, 25}, '{14, 16, 17}, '{ 2, 24, 28},
    '{15, 29, 30}, '{ 0, 23, 30}, '{ 3,  5, 22}, '{ 0, 11, 27},
    '{ 0, 13, 28}, '{ 3, 13, 29}, '{ 8, 12, 29}, '{ 4, 16, 28},
    '{14, 19, 31}, '{ 6, 21, 29}, '{ 9, 15, 22}, '{ 2, 17, 27},
    '{ 8,  9, 27}, '{ 2, 13, 16}, '{12, 15, 20}, '{ 4,  5, 17},
    '{ 8, 18, 21}, '{ 9, 16, 23}, '{ 2, 25, 31}, '{10, 25, 26},
    '{10, 13, 14}, '{22, 24, 25}, '{ 1, 20, 25}, '{ 7, 16, 18},
    '{ 8, 12, 22}, '{19, 20, 31}, '{ 4, 20, 28}, '{ 2, 24, 30}
  };

  localparam bit [31:0] PS_MASK [COMP_CHAINS] = '{
    32'h0024_8000, 32'h0000_400A, 32'h80C0_0000, 32'h0020_2008,
    32'h4000_1080, 32'h0020_2040, 32'h0000_4900, 32'h8000_0011,
    32'h0002_00C0, 32'h4004_0002, 32'h0120_0200, 32'h0400_0402,
    32'h0080_0030, 32'h0004_1200, 32'h0800_4100, 32'h4000_0022,
    32'h0800_0840, 32'h100A_0000, 32'h0410_0001, 32'h0088_0800,
    32'h1800_0008, 32'h0000_8011, 32'h000C_0080, 32'h0000_0460,
    32'h0400_8400, 32'h0200_0480, 32'h2400_0800, 32'h000A_0200,
    32'h0400_0088, 32'h2000_0024, 32'h8040_0002, 32'h0011_0040,
    32'h0100_1800, 32'h0380_0000, 32'h0003_4000, 32'h1100_0004,
    32'h6000_8000, 32'h4080_0001, 32'h0040_0028, 32'h0800_0801,
    32'h1000_2001, 32'h2000_2008, 32'h2000_1100, 32'h1001_0010,
    32'h8008_4000, 32'h2020_0040, 32'h0040_8200, 32'h0802_0004,
    32'h0800_0300, 32'h0001_2004, 32'h0010_9000, 32'h0002_0030,
    32'h0024_0100, 32'h0081_0200, 32'h8200_0004, 32'h0600_0400,
    32'h0000_6400, 32'h0340_0000, 32'h0210_0002, 32'h0005_0080,
    32'h0040_1100, 32'h8018_0000, 32'h1010_0010, 32'h4100_0004
  };

  // ===========================================================================
  // Compactor columns
  // ===========================================================================
  localparam bit [7:0] CMP_COLUMN [COMP_CHAINS] = '{
    8'h07, 8'h0B, 8'h13, 8'h23, 8'h43, 8'h83, 8'h0D, 8'h15,
    8'h25, 8'h45, 8'h85, 8'h19, 8'h29, 8'h49, 8'h89, 8'h31,
    8'h51, 8'h91, 8'h61, 8'hA1, 8'hC1, 8'h0E, 8'h16, 8'h26,
    8'h46, 8'h86, 8'h1A, 8'h2A, 8'h4A, 8'h8A, 8'h32, 8'h52,
    8'h92, 8'h62, 8'hA2, 8'hC2, 8'h1C, 8'h2C, 8'h4C, 8'h8C,
    8'h34, 8'h54, 8'h94, 8'h64, 8'hA4, 8'hC4, 8'h38, 8'h58,
    8'h98, 8'h68, 8'hA8, 8'hC8, 8'h70, 8'hB0, 8'hD0, 8'hE0,
    8'h1F, 8'h3E, 8'h7C, 8'hF8, 8'hF1, 8'hE3, 8'hC7, 8'h8F
  };

  // ===========================================================================
  // CONFIG register
  // ===========================================================================
  localparam bit [31:0] COMP_CONFIG_RESET = 32'h0000_0100;
  localparam bit [31:0] COMP_CONFIG_LEGAL = 32'h003F_0F01;

  function automatic bit comp_config_legal(bit [31:0] data);
    int ci;
    ci = int'(data[11:8]);
    return ((data & ~COMP_CONFIG_LEGAL) == 0) && (ci >= 1) && (ci <= COMP_CI_MAX);
  endfunction

  function automatic bit [31:0] comp_config_word(bit mode, int ci, int w);
    return {10'd0, 6'(w), 4'd0, 4'(ci), 7'd0, mode};
  endfunction

  // ===========================================================================
  // Generator and phase shifter
  // ===========================================================================
  // One advance; bits of s at or above ci are not injected
  function automatic comp_gen_t comp_gen_step(comp_gen_t g, int ci, comp_field_t s);
    comp_gen_t n;
    for (int i = 0; i < COMP_GEN_W; i++) begin
      n[i] = g[(i + 1) % COMP_GEN_W];
    end
    for (int t = 0; t < GEN_TAPS; t++) begin
      n[GEN_TAP_DST[t]] ^= g[GEN_TAP_SRC[t]];
    end
    for (int i = 0; i < ci && i < COMP_CI_MAX; i++) begin
      n[INJ_CELL[i]] ^= s[i];
    end
    return n;
  endfunction

  // Chain inputs from one generator state; chains e to 63 are fed zeros
  function automatic comp_chains_t comp_phase_shift(comp_gen_t g, int e = COMP_CHAINS);
    comp_chains_t v;
    v = '0;
    for (int c = 0; c < e && c < COMP_CHAINS; c++) begin
      v[c] = g[PS_CELLS[c][0]] ^ g[PS_CELLS[c][1]] ^ g[PS_CELLS[c][2]];
    end
    return v;
  endfunction

  // Chain inputs of the L shifts of a SHIFT from its W+L S fields
  function automatic comp_chains_a comp_chain_inputs(comp_field_a s, int ci, bit ks, int w,
                                                     int l, int e);
    comp_chains_a v;
    comp_gen_t    g;
    v = new[l];
    g = '0;
    for (int t = 0; t < w + l; t++) begin
      g = comp_gen_step(g, ci, ks ? s[t] : '0);
      if (t >= w) begin
        v[t-w] = comp_phase_shift(g, e);
      end
    end
    return v;
  endfunction

  // ===========================================================================
  // Compactor
  // ===========================================================================
  function automatic comp_out_t comp_compact(comp_chains_t unload, comp_chains_t chain_mask,
                                             int e);
    comp_out_t v;
    v = '0;
    for (int c = 0; c < e && c < COMP_CHAINS; c++) begin
      if (!chain_mask[c] && unload[c]) begin
        v ^= CMP_COLUMN[c];
      end
    end
    return v;
  endfunction

  // Compacted values with one unknown flag per output; an output is unknown
  // when any unblocked chain below e that feeds it is unknown
  function automatic void comp_compact_x(input comp_chains_t unload, input comp_chains_t unknown,
                                         input comp_chains_t chain_mask, input int e,
                                         output comp_out_t value, output comp_out_t value_x);
    value   = comp_compact(unload, chain_mask, e);
    value_x = '0;
    for (int c = 0; c < e && c < COMP_CHAINS; c++) begin
      if (!chain_mask[c] && unknown[c]) begin
        value_x |= CMP_COLUMN[c];
      end
    end
  endfunction

  // ===========================================================================
  // Payload
  // ===========================================================================
  function automatic int comp_slice_width(int ci, bit ks, bit ke, bit km);
    return (ks ? ci : 0) + (ke ? COMP_FIELD_W : 0) + (km ? COMP_FIELD_W : 0);
  endfunction

  function automatic int comp_length(bit cmask, int w, int l, int sw);
    return (cmask ? 2 : 0) + ((w + l) * sw + 31) / 32;
  endfunction

  // Chain-mask words when cmask is set, then the W+L slices packed densely;
  // absent kinds may pass empty arrays
  function automatic void comp_payload(ref bit [31:0] words [$], input bit cmask,
                                       input comp_chains_t chain_mask, input int ci,
                                       input bit ks, input bit ke, input bit km,
                                       input comp_field_a s, input comp_field_a ex,
                                       input comp_field_a m, input int slices);
    int sw;
    int base;
    int nbits;
    words.delete();
    if (cmask) begin
      words.push_back(chain_mask[31:0]);
      words.push_back(chain_mask[63:32]);
    end
    base  = words.size();
    sw    = comp_slice_width(ci, ks, ke, km);
    nbits = slices * sw;
    for (int i = 0; i < (nbits + 31) / 32; i++) begin
      words.push_back('0);
    end
    for (int t = 0; t < slices; t++) begin
      bit [23:0] v;
      int        at;
      v  = '0;
      at = 0;
      if (ks) begin
        for (int i = 0; i < ci; i++) v[at+i] = s[t][i];
        at += ci;
      end
      if (ke) begin
        for (int i = 0; i < COMP_FIELD_W; i++) v[at+i] = ex[t][i];
        at += COMP_FIELD_W;
      end
      if (km) begin
        for (int i = 0; i < COMP_FIELD_W; i++) v[at+i] = m[t][i];
        at += COMP_FIELD_W;
      end
      for (int b = 0; b < sw; b++) begin
        int bit_index;
        bit_index = t * sw + b;
        words[base + bit_index / 32][bit_index % 32] = v[b];
      end
    end
  endfunction

  // ===========================================================================
  // Expected values and compare
  // ===========================================================================
  // E and M fields of the W+L slices from the fault-free unload of the L
  // shifts. M clears every output fed by an unknown unblocked chain.
  // Warm-up fields are zero.
  function automatic void comp_expect(ref comp_field_a ex, ref comp_field_a m,
                                      input comp_chains_a unload, input comp_chains_a unknown,
                                      input comp_chains_t chain_mask, input int e,
                                      input int w, input int l);
    ex = new[w + l];
    m  = new[w + l];
    for (int t = 0; t < w; t++) begin
      ex[t] = '0;
      m[t]  = '0;
    end
    for (int k = 0; k < l; k++) begin
      comp_out_t value;
      comp_out_t value_x;
      comp_compact_x(unload[k], unknown[k], chain_mask, e, value, value_x);
      ex[w+k] = value;
      m[w+k]  = ~value_x;
    end
  endfunction

  // Compare of one SHIFT. Outputs: the OR of failing outputs, the lowest
  // failing shift and its lowest output (-1 without a fail), the count of
  // failing bits, and the count of compared outputs with an unknown input,
  // which a correct test keeps at zero.
  function automatic void comp_compare(input comp_chains_a unload, input comp_chains_a unknown,
                                       input comp_chains_t chain_mask, input int e,
                                       input int w, input int l, input bit ke, input bit km,
                                       input comp_field_a ex, input comp_field_a m,
                                       output comp_out_t fails, output int first_k,
                                       output int first_j, output int count,
                                       output int x_compared);
    fails      = '0;
    first_k    = -1;
    first_j    = -1;
    count      = 0;
    x_compared = 0;
    if (!ke) return;
    for (int k = 0; k < l; k++) begin
      comp_out_t value;
      comp_out_t value_x;
      comp_out_t compared;
      comp_out_t diff;
      comp_compact_x(unload[k], unknown[k], chain_mask, e, value, value_x);
      compared   = km ? m[w+k] : '1;
      diff       = (value ^ ex[w+k]) & compared;
      x_compared += $countones(value_x & compared);
      if (diff != '0 && first_k < 0) begin
        first_k = k;
        for (int j = COMP_CO - 1; j >= 0; j--) begin
          if (diff[j]) first_j = j;
        end
      end
      fails |= diff;
      count += $countones(diff);
    end
  endfunction

  // ===========================================================================
  // Table self-check
  // ===========================================================================
  // Cell lists against masks, six chains per cell, odd and distinct columns,
  // and p(A) = 0 through the step function
  function automatic int comp_table_errors();
    int        errors;
    int        per_cell [COMP_GEN_W];
    comp_gen_t powers [33];
    errors = 0;
    for (int i = 0; i < COMP_GEN_W; i++) per_cell[i] = 0;
    for (int c = 0; c < COMP_CHAINS; c++) begin
      bit [31:0] mask;
      mask = '0;
      for (int t = 0; t < 3; t++) begin
        mask[PS_CELLS[c][t]] = 1'b1;
        per_cell[PS_CELLS[c][t]]++;
      end
      if (mask != PS_MASK[c] || $countones(mask) != 3) errors++;
      if ($countones(CMP_COLUMN[c]) % 2 != 1) errors++;
      for (int d = 0; d < c; d++) begin
        if (CMP_COLUMN[d] == CMP_COLUMN[c]) errors++;
      end
    end
    for (int i = 0; i < COMP_GEN_W; i++) begin
      if (per_cell[i] != 6) errors++;
    end
    for (int i = 0; i < COMP_GEN_W; i++) begin
      comp_gen_t sum;
      powers[0]    = '0;
      powers[0][i] = 1'b1;
      for (int n = 1; n <= 32; n++) powers[n] = comp_gen_step(powers[n-1], 0, '0);
      sum = powers[32];
      for (int n = 0; n < 32; n++) begin
        if (GEN_POLY_LOW[n]) sum ^= powers[n];
      end
      if (sum != '0) errors++;
    end
    return errors;
  endfunction

endpackage
