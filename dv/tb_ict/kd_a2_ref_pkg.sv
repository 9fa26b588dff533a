// =============================================================================
// kd_a2_ref_pkg.sv : A2 interconnect diagnosis reference functions
// =============================================================================
// Written from doc/interface/ict.rst (sections 1 to 5) and the thesis "O teste
// de cartas de circuito impresso com BST", section 4.4.2.6. Every vector is
// computed in analysis polarity and passed through the package function in
// physical polarity, as the engine sees it through kd_top's lanes.

package kd_a2_ref_pkg;

  import kd_pkg::*;
  import kd_ict_pkg::*;

  // ===========================================================================
  // Types
  // ===========================================================================
  localparam int unsigned A2_LANES     = D2D_LANES;
  localparam int unsigned A2_TABLE     = ICT_GROUP_LANES;
  localparam int unsigned A2_SPARES    = D2D_SPARE_LANES;
  localparam int unsigned A2_SHORT_IDS = 64;
  localparam int unsigned A2_FULL_W    = ICT_P_MAX + 2 * ICT_GROUP_LANES + 2;
  localparam int          A2_NONE      = -1;

  // Run configuration as written to CONFIG
  typedef struct {
    int unsigned n;
    int unsigned s;
    bit          wired_and;
    bit          open_value;
  } a2_cfg_t;

  // Package faults: short membership per lane, opens per lane
  typedef struct {
    int short_id [A2_LANES];
    bit open     [A2_LANES];
    bit wired_and;
    bit open_value;
  } a2_faults_t;

  // Expected results of one run
  typedef struct {
    int unsigned p;
    int unsigned k;
    int unsigned g;
    int unsigned vectors;
    int unsigned faulty;
    int unsigned shorts;
    int unsigned opens;
    int unsigned uncl;
    bit          fail;
    bit          too_many;
    bit          unrep;
    int unsigned code       [A2_LANES];
    int unsigned resp       [A2_LANES];
    int unsigned lane       [A2_TABLE];
    int unsigned kind       [A2_TABLE];
    int unsigned short_no   [A2_TABLE];
    bit          level      [A2_TABLE];
    bit          stuck      [A2_TABLE];
    int unsigned group      [A2_TABLE];
    int unsigned member     [A2_TABLE];
    bit          remap_valid[A2_SPARES];
    int unsigned remap_lane [A2_SPARES];
  } a2_result_t;

  // ===========================================================================
  // First set
  // ===========================================================================
  function automatic int unsigned a2_binom(input int unsigned n, input int unsigned k);
    longint unsigned r = 1;
    for (int unsigned i = 1; i <= k; i++) begin
      r = r * (n - k + i) / i;
    end
    return int'(r);
  endfunction

  // Smallest p of at least 2 with C(p, floor(p/2)) >= T
  function automatic int unsigned a2_p(input int unsigned t);
    int unsigned p = ICT_P_MIN;
    while (a2_binom(p, p / 2) < t) begin
      p++;
    end
    return p;
  endfunction

  function automatic int unsigned a2_weight(input int unsigned x);
    int unsigned w = 0;
    for (int i = 0; i < 32; i++) begin
      w += (x >> i) & 1;
    end
    return w;
  endfunction

  // w ones followed by p-w zeros
  function automatic int unsigned a2_first_code(input int unsigned p);
    int unsigned w = p / 2;
    return ((1 << w) - 1) << (p - w);
  endfunction

  // Largest p-bit word of weight floor(p/2) below prev
  function automatic int unsigned a2_next_code(input int unsigned p, input int unsigned prev);
    int unsigned x = prev;
    while (x > 0) begin
      x--;
      if (a2_weight(x) == p / 2) begin
        return x;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Package
  // ===========================================================================
  function automatic void a2_clear_faults(output a2_faults_t f);
    for (int l = 0; l < A2_LANES; l++) begin
      f.short_id[l] = A2_NONE;
      f.open[l]     = 1'b0;
    end
    f.wired_and  = 1'b0;
    f.open_value = 1'b0;
  endfunction

  // Receive lanes from drive lanes, physical polarity, package settled
  function automatic logic [A2_LANES-1:0] a2_package(input a2_faults_t f,
                                                     input logic [A2_LANES-1:0] tx);
    logic [A2_SHORT_IDS-1:0] any_one;
    logic [A2_SHORT_IDS-1:0] any_zero;
    logic [A2_LANES-1:0]     rx;
    any_one  = '0;
    any_zero = '0;
    for (int l = 0; l < A2_LANES; l++) begin
      if (f.short_id[l] != A2_NONE) begin
        if (tx[l]) any_one[f.short_id[l]]  = 1'b1;
        else       any_zero[f.short_id[l]] = 1'b1;
      end
    end
    rx = tx;
    for (int l = 0; l < A2_LANES; l++) begin
      if (f.open[l]) begin
        rx[l] = f.open_value;
      end else if (f.short_id[l] != A2_NONE) begin
        rx[l] = f.wired_and ? !any_zero[f.short_id[l]] : any_one[f.short_id[l]];
      end
    end
    return rx;
  endfunction

  // One vector: analysis drive in, analysis capture out
  function automatic logic [A2_LANES-1:0] a2_apply(input a2_cfg_t c, input a2_faults_t f,
                                                   input logic [A2_LANES-1:0] drive);
    logic [A2_LANES-1:0] inv;
    inv = {A2_LANES{c.wired_and}};
    return a2_package(f, drive ^ inv) ^ inv;
  endfunction

  // ===========================================================================
  // Whole run
  // ===========================================================================
  function automatic int unsigned a2_lane_of_net(input a2_cfg_t c, input int unsigned t);
    return (t < c.n) ? t : D2D_FUNC_LANES + (t - c.n);
  endfunction

  function automatic void a2_run(input a2_cfg_t c, input a2_faults_t f, output a2_result_t r);
    int unsigned         t_nets;
    int unsigned         code;
    int unsigned         total_faulty;
    int unsigned         len;
    int unsigned         gsize [A2_TABLE];
    int unsigned         gresp [A2_TABLE];
    bit                  tested [A2_LANES];
    bit                  in_table [A2_LANES];
    int unsigned         entry_of [A2_LANES];
    bit [A2_FULL_W-1:0]  full [A2_TABLE];
    bit                  is_open [A2_TABLE];
    logic [A2_LANES-1:0] drive;
    logic [A2_LANES-1:0] cap;
    int unsigned         good_spares [$];
    int unsigned         bad_func [$];

    // Clear
    r.k = 0; r.g = 0; r.faulty = 0; r.shorts = 0; r.opens = 0; r.uncl = 0;
    r.fail = 1'b0; r.too_many = 1'b0; r.unrep = 1'b0;
    for (int l = 0; l < A2_LANES; l++) begin
      r.code[l]   = 0;
      r.resp[l]   = 0;
      tested[l]   = 1'b0;
      in_table[l] = 1'b0;
      entry_of[l] = 0;
    end
    for (int e = 0; e < A2_TABLE; e++) begin
      r.lane[e] = 0; r.kind[e] = 0; r.short_no[e] = 0; r.level[e] = 1'b0;
      r.stuck[e] = 1'b0; r.group[e] = 0; r.member[e] = 0;
      full[e] = '0; is_open[e] = 1'b0; gsize[e] = 0; gresp[e] = 0;
    end
    for (int i = 0; i < A2_SPARES; i++) begin
      r.remap_valid[i] = 1'b0;
      r.remap_lane[i]  = 0;
    end

    // Codes in net order
    t_nets = c.n + c.s;
    r.p    = a2_p(t_nets);
    code   = a2_first_code(r.p);
    for (int unsigned t = 0; t < t_nets; t++) begin
      r.code[a2_lane_of_net(c, t)] = code;
      tested[a2_lane_of_net(c, t)] = 1'b1;
      code = a2_next_code(r.p, code);
    end

    // First set: vector v drives bit p-v
    for (int unsigned v = 1; v <= r.p; v++) begin
      for (int l = 0; l < A2_LANES; l++) begin
        drive[l] = tested[l] && ((r.code[l] >> (r.p - v)) & 1);
      end
      cap = a2_apply(c, f, drive);
      for (int l = 0; l < A2_LANES; l++) begin
        r.resp[l] |= int'(cap[l]) << (r.p - v);
      end
    end

    // Faulty nets in lane order, table of 64
    total_faulty = 0;
    for (int l = 0; l < A2_LANES; l++) begin
      if (tested[l] && (r.resp[l] != r.code[l])) begin
        if (total_faulty < A2_TABLE) begin
          r.lane[total_faulty] = l;
          in_table[l]          = 1'b1;
          entry_of[l]          = total_faulty;
          full[total_faulty]   = A2_FULL_W'(r.resp[l]);
        end
        total_faulty++;
      end
    end
    r.fail     = (total_faulty > 0);
    r.too_many = (total_faulty > A2_TABLE);
    r.faulty   = r.too_many ? A2_TABLE : total_faulty;
    if (r.too_many) begin
      r.unrep   = 1'b1;
      r.vectors = r.p;
      return;
    end

    // Groups by first-set response, numbered by lowest lane
    for (int unsigned e = 0; e < r.faulty; e++) begin
      bit found;
      found = 1'b0;
      for (int unsigned gi = 0; gi < r.g; gi++) begin
        if (!found && (gresp[gi] == r.resp[r.lane[e]])) begin
          found       = 1'b1;
          r.group[e]  = gi;
          r.member[e] = gsize[gi];
          gsize[gi]++;
        end
      end
      if (!found) begin
        gresp[r.g]  = r.resp[r.lane[e]];
        r.group[e]  = r.g;
        r.member[e] = 0;
        gsize[r.g]  = 1;
        r.g++;
      end
    end
    for (int unsigned gi = 0; gi < r.g; gi++) begin
      if (gsize[gi] > r.k) r.k = gsize[gi];
    end

    // Second set: K member vectors then G group vectors
    for (int unsigned v = 0; v < r.k + r.g; v++) begin
      drive = '0;
      for (int unsigned e = 0; e < r.faulty; e++) begin
        if (v < r.k) begin
          drive[r.lane[e]] = (r.member[e] == v);
        end else begin
          drive[r.lane[e]] = (r.g > 1) && (r.group[e] == v - r.k);
        end
      end
      cap = a2_apply(c, f, drive);
      for (int unsigned e = 0; e < r.faulty; e++) begin
        full[e] = {full[e][A2_FULL_W-2:0], cap[r.lane[e]]};
      end
    end
    r.vectors = r.p + r.k + r.g;
    len       = r.vectors;

    // Opens: constant full response
    for (int unsigned e = 0; e < r.faulty; e++) begin
      bit [A2_FULL_W-1:0] mask;
      mask = '0;
      for (int unsigned b = 0; b < len; b++) mask[b] = 1'b1;
      if (((full[e] & mask) == '0) || ((full[e] & mask) == mask)) begin
        is_open[e] = 1'b1;
        r.kind[e]  = KIND_OPEN;
        r.level[e] = full[e][0] ^ c.wired_and;
        r.stuck[e] = r.level[e] != c.open_value;
        r.opens++;
      end
    end

    // Shorts: equal full responses among the others; a lone one unclassified
    for (int unsigned e = 0; e < r.faulty; e++) begin
      if (!is_open[e]) begin
        bit earlier;
        bit later;
        earlier = 1'b0;
        later   = 1'b0;
        for (int unsigned o = 0; o < r.faulty; o++) begin
          if ((o != e) && !is_open[o] && (full[o] == full[e])) begin
            if (o < e) begin
              if (!earlier) r.short_no[e] = r.short_no[o];
              earlier = 1'b1;
            end else begin
              later = 1'b1;
            end
          end
        end
        if (earlier) begin
          r.kind[e] = KIND_SHORT;
        end else if (later) begin
          r.kind[e]     = KIND_SHORT;
          r.short_no[e] = r.shorts;
          r.shorts++;
        end else begin
          r.kind[e] = KIND_UNCL;
          r.uncl++;
        end
      end
    end

    // Remap: j-th faulty functional lane to j-th good spare
    for (int unsigned i = 0; i < c.s; i++) begin
      if (!in_table[D2D_FUNC_LANES + i]) good_spares.push_back(i);
    end
    for (int unsigned e = 0; e < r.faulty; e++) begin
      if (r.lane[e] < D2D_FUNC_LANES) bad_func.push_back(r.lane[e]);
    end
    for (int j = 0; j < bad_func.size(); j++) begin
      if (j < good_spares.size()) begin
        r.remap_valid[good_spares[j]] = 1'b1;
        r.remap_lane[good_spares[j]]  = bad_func[j];
      end
    end
    r.unrep = bad_func.size() > good_spares.size();
  endfunction

endpackage
