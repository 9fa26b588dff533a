// =============================================================================
// kd_ict_ref_pkg.sv : A2 reference model from the interface specification
// =============================================================================

package kd_ict_ref_pkg;

  import kd_pkg::*;
  import kd_ict_pkg::*;

  localparam int LANES = D2D_LANES;
  localparam int TABLE = ICT_GROUP_LANES;

  typedef bit [LANES-1:0] lanes_t;

  // ===========================================================================
  // Faults in the package
  // ===========================================================================
  class ict_faults;
    int short_of [LANES];
    bit open     [LANES];
    int nshorts;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (short_of[l]) begin
        short_of[l] = -1;
        open[l]     = 1'b0;
      end
      nshorts = 0;
    endfunction

    function void add_short(int lanes[$]);
      foreach (lanes[i]) begin
        short_of[lanes[i]] = nshorts;
      end
      nshorts++;
    endfunction

    function void add_open(int lane);
      open[lane] = 1'b1;
    endfunction

    // Receive lanes in analysis polarity for a drive in analysis polarity
    function lanes_t apply(lanes_t drive, bit open_analysis);
      lanes_t    rx;
      bit        wired [];
      wired = new[nshorts];
      foreach (wired[k]) begin
        wired[k] = 1'b0;
      end
      for (int l = 0; l < LANES; l++) begin
        if (short_of[l] >= 0 && drive[l]) begin
          wired[short_of[l]] = 1'b1;
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (open[l]) begin
          rx[l] = open_analysis;
        end else if (short_of[l] >= 0) begin
          rx[l] = wired[short_of[l]];
        end else begin
          rx[l] = drive[l];
        end
      end
      return rx;
    endfunction
  endclass

  // ===========================================================================
  // Expected run
  // ===========================================================================
  class ict_ref;
    // Configuration
    int n;
    int s;
    bit wired_and;
    bit open_value;

    // Results
    int       p;
    int       t;
    bit [ICT_CODE_W-1:0] code [LANES];
    bit [ICT_CODE_W-1:0] resp [LANES];
    bit       is_tested [LANES];
    int       entry_lane [$];
    int       entry_group [$];
    int       entry_member [$];
    bit [ICT_CODE_W-1:0] entry_resp [$];
    string    entry_full [$];
    int       entry_kind [$];
    int       entry_short [$];
    bit       entry_level [$];
    int       groups;
    int       kmax;
    int       vectors;
    bit       too_many;
    bit       unrepairable;
    bit       fail;
    int       nshort;
    int       nopen;
    int       nuncl;
    bit       remap_valid [D2D_SPARE_LANES];
    int       remap_lane [D2D_SPARE_LANES];
    lanes_t   vec_drive [$];
    lanes_t   vec_resp [$];

    function new(int n_in, int s_in, bit wired_and_in, bit open_value_in);
      n          = n_in;
      s          = s_in;
      wired_and  = wired_and_in;
      open_value = open_value_in;
    endfunction

    static function longint binom(int a, int b);
      longint r = 1;
      for (int i = 1; i <= b; i++) begin
        r = r * (a - b + i) / i;
      end
      return r;
    endfunction

    static function int popcount(int x);
      int c = 0;
      for (int i = 0; i < 32; i++) begin
        c += (x >> i) & 1;
      end
      return c;
    endfunction

    function void run(ict_faults f);
      int         nets [$];
      int         w;
      int         x;
      int         idx;
      bit         a;
      lanes_t     drive;
      lanes_t     rx;
      int         gid_of [string];
      int         gsize [$];
      string      key;
      int         cls_size [string];
      int         sid_of [string];
      int         nfunc;
      int         used;

      a = open_value ^ wired_and;
      vec_drive.delete();
      vec_resp.delete();

      // Nets in lane order, functional first
      foreach (is_tested[l]) begin
        is_tested[l] = 1'b0;
        code[l]      = '0;
        resp[l]      = '0;
      end
      for (int l = 0; l < n; l++) nets.push_back(l);
      for (int i = 0; i < s; i++) nets.push_back(D2D_FUNC_LANES + i);
      t = nets.size();
      foreach (nets[i]) is_tested[nets[i]] = 1'b1;

      // p and codes in decreasing order
      p = 2;
      while (binom(p, p / 2) < t) p++;
      w   = p / 2;
      idx = 0;
      x   = (1 << p) - 1;
      while (idx < t) begin
        if (popcount(x) == w) begin
          code[nets[idx]] = ICT_CODE_W'(x);
          idx++;
        end
        x--;
      end

      // First set: vector v drives code bit p-v
      for (int v = 1; v <= p; v++) begin
        drive = '0;
        foreach (nets[i]) drive[nets[i]] = code[nets[i]][p - v];
        rx = f.apply(drive, a);
        vec_drive.push_back(drive);
        vec_resp.push_back(rx);
        for (int l = 0; l < LANES; l++) begin
          resp[l] = {resp[l][ICT_CODE_W-2:0], rx[l]};
        end
      end

      // Faulty nets and groups
      entry_lane.delete();
      entry_group.delete();
      entry_member.delete();
      entry_resp.delete();
      entry_full.delete();
      entry_kind.delete();
      entry_short.delete();
      entry_level.delete();
      too_many = 1'b0;
      foreach (nets[i]) begin
        if (resp[nets[i]] != code[nets[i]]) begin
          if (entry_lane.size() == TABLE) begin
            too_many = 1'b1;
            break;
          end
          entry_lane.push_back(nets[i]);
          entry_resp.push_back(resp[nets[i]]);
        end
      end

      groups  = 0;
      kmax    = 0;
      vectors = p;
      nshort  = 0;
      nopen   = 0;
      nuncl   = 0;
      foreach (remap_valid[i]) begin
        remap_valid[i] = 1'b0;
        remap_lane[i]  = 0;
      end
      fail = too_many || (entry_lane.size() != 0);

      if (too_many) begin
        unrepairable = 1'b1;
        foreach (entry_lane[e]) begin
          entry_group.push_back(0);
          entry_member.push_back(0);
          entry_kind.push_back(KIND_NONE);
          entry_short.push_back(0);
          entry_level.push_back(1'b0);
          entry_full.push_back("");
        end
        return;
      end

      foreach (entry_lane[e]) begin
        key = $sformatf("%0h", entry_resp[e]);
        if (!gid_of.exists(key)) begin
          gid_of[key] = groups;
          gsize.push_back(0);
          groups++;
        end
        entry_group.push_back(gid_of[key]);
        entry_member.push_back(gsize[gid_of[key]]);
        gsize[gid_of[key]]++;
        if (gsize[gid_of[key]] > kmax) kmax = gsize[gid_of[key]];
      end
      vectors = p + kmax + groups;

      // Full responses: first set, then member and group vectors
      foreach (entry_lane[e]) begin
        string str = "";
        for (int b = p - 1; b >= 0; b--) str = {str, entry_resp[e][b] ? "1" : "0"};
        entry_full.push_back(str);
      end
      for (int u = 0; u < kmax + groups; u++) begin
        drive = '0;
        foreach (entry_lane[e]) begin
          if (u < kmax) begin
            drive[entry_lane[e]] = (entry_member[e] == u);
          end else begin
            drive[entry_lane[e]] = (groups > 1) && (entry_group[e] == u - kmax);
          end
        end
        rx = f.apply(drive, a);
        vec_drive.push_back(drive);
        vec_resp.push_back(rx);
        foreach (entry_lane[e]) begin
          entry_full[e] = {entry_full[e], rx[entry_lane[e]] ? "1" : "0"};
        end
      end

      // Classification
      foreach (entry_lane[e]) begin
        if (!cls_size.exists(entry_full[e])) cls_size[entry_full[e]] = 0;
        cls_size[entry_full[e]]++;
      end
      foreach (entry_lane[e]) begin
        bit has0 = 1'b0;
        bit has1 = 1'b0;
        foreach (entry_full[e][c]) begin
          if (entry_full[e][c] == "1") has1 = 1'b1;
          else has0 = 1'b1;
        end
        entry_level.push_back(1'b0);
        entry_short.push_back(0);
        if (!(has0 && has1)) begin
          entry_kind.push_back(KIND_OPEN);
          entry_level[e] = has1 ^ wired_and;
          nopen++;
        end else if (cls_size[entry_full[e]] >= 2) begin
          entry_kind.push_back(KIND_SHORT);
          if (!sid_of.exists(entry_full[e])) begin
            sid_of[entry_full[e]] = nshort;
            nshort++;
          end
          entry_short[e] = sid_of[entry_full[e]];
        end else begin
          entry_kind.push_back(KIND_UNCL);
          nuncl++;
        end
      end

      // Remap: faulty functional lanes onto good spares, both in order
      nfunc = 0;
      used  = 0;
      foreach (entry_lane[e]) if (entry_lane[e] < D2D_FUNC_LANES) nfunc++;
      for (int i = 0; i < D2D_SPARE_LANES; i++) begin
        bit good = (i < s);
        foreach (entry_lane[e]) if (entry_lane[e] == D2D_FUNC_LANES + i) good = 1'b0;
        if (good && used < nfunc) begin
          remap_valid[i] = 1'b1;
          remap_lane[i]  = entry_lane[used];
          used++;
        end
      end
      unrepairable = (nfunc > used);
    endfunction
  endclass

endpackage
