// =============================================================================
// kd_mem_ref_pkg.sv : SRAM fault image, March and repair reference
// =============================================================================

package kd_mem_ref_pkg;

  import kd_pkg::*;

  localparam int unsigned NUM_MEMS = NUM_MBIST * COLLARS_PER_MBIST;
  localparam int unsigned WMAX     = MEM_WIDTH_MAX;

  typedef logic [WMAX-1:0] word_t;

  // ===========================================================================
  // Faults
  // ===========================================================================
  // A cell is a main cell (row, bit), a bit of spare row idx, or the cell of
  // spare column idx in row.
  typedef enum int unsigned {
    REG_MAIN = 0,
    REG_SROW = 1,
    REG_SCOL = 2
  } region_e;

  typedef struct packed {
    region_e     region;
    int unsigned idx;
    int unsigned row;
    int unsigned bitpos;
  } cell_t;

  typedef enum int unsigned {
    F_SA0,
    F_SA1,
    F_TF_UP,      // cell cannot rise
    F_TF_DOWN,    // cell cannot fall
    F_CF_IN,      // aggressor transition inverts victim
    F_CF_ID,      // aggressor transition forces victim to val
    F_AF_NONE,    // address row reaches no cell, reads zero
    F_AF_WRONG,   // address row reaches row2 instead
    F_AF_MULTI    // address row reaches row and row2, reads wired-AND
  } fault_kind_e;

  localparam int unsigned NUM_FAULT_KINDS = 9;

  typedef struct packed {
    fault_kind_e kind;
    cell_t       victim;
    cell_t       aggr;
    logic        rise;    // aggressor transition direction for coupling
    logic        val;     // forced value of an idempotent coupling
    int unsigned row;     // address-decoder faulty address
    int unsigned row2;
  } fault_t;

  // Spare selects as the collar drives them
  typedef struct packed {
    logic [MAX_SPARE_ROWS-1:0]                   srow_en;
    logic [MAX_SPARE_ROWS-1:0][MEM_ADDR_W-1:0]   srow_addr;
    logic [MAX_SPARE_COLS-1:0]                   scol_en;
    logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0]    scol_bit;
  } sel_t;

  function automatic cell_t main_cell(input int unsigned row, input int unsigned b);
    cell_t c;
    c.region = REG_MAIN;
    c.idx    = 0;
    c.row    = row;
    c.bitpos = b;
    return c;
  endfunction

  function automatic cell_t srow_cell(input int unsigned idx, input int unsigned b);
    cell_t c;
    c.region = REG_SROW;
    c.idx    = idx;
    c.row    = 0;
    c.bitpos = b;
    return c;
  endfunction

  function automatic cell_t scol_cell(input int unsigned idx, input int unsigned row);
    cell_t c;
    c.region = REG_SCOL;
    c.idx    = idx;
    c.row    = row;
    c.bitpos = 0;
    return c;
  endfunction

  function automatic string cell_str(input cell_t c);
    case (c.region)
      REG_MAIN: return $sformatf("main[%0d].%0d", c.row, c.bitpos);
      REG_SROW: return $sformatf("srow%0d.%0d", c.idx, c.bitpos);
      default:  return $sformatf("scol%0d[%0d]", c.idx, c.row);
    endcase
  endfunction

  function automatic string fault_str(input fault_t f);
    case (f.kind)
      F_AF_NONE:  return $sformatf("%s row %0d", f.kind.name(), f.row);
      F_AF_WRONG, F_AF_MULTI: return $sformatf("%s row %0d row2 %0d", f.kind.name(), f.row, f.row2);
      F_CF_IN, F_CF_ID: return $sformatf("%s aggr %s rise %0d victim %s val %0d", f.kind.name(),
                                         cell_str(f.aggr), f.rise, cell_str(f.victim), f.val);
      default:    return $sformatf("%s %s", f.kind.name(), cell_str(f.victim));
    endcase
  endfunction

  // ===========================================================================
  // Memory image with faults and spares
  // ===========================================================================
  // The SRAM model and the reference each hold one; the reference clones the
  // model's image at run start so both start from the same content.
  class kd_mem_img;
    int unsigned depth;
    int unsigned width;
    int unsigned rd_lat;
    int unsigned spare_rows;
    int unsigned spare_cols;
    word_t       main[];
    word_t       srow[MAX_SPARE_ROWS];
    word_t       scol[MAX_SPARE_COLS];  // placeholder, columns below
    logic        scol_bits[MAX_SPARE_COLS][];
    fault_t      faults[$];
    sel_t        cur_sel;
    sel_t        boot_sel;
    bit          boot_seen;
    int unsigned writes;
    int unsigned lock_violations;

    function new(input int unsigned d, input int unsigned w, input int unsigned l,
                 input int unsigned sr, input int unsigned sc);
      depth      = d;
      width      = w;
      rd_lat     = l;
      spare_rows = sr;
      spare_cols = sc;
      main       = new[d];
      for (int j = 0; j < MAX_SPARE_COLS; j++) scol_bits[j] = new[d];
      cur_sel    = '0;
      boot_sel   = '0;
      boot_seen  = 1'b0;
      writes     = 0;
      lock_violations = 0;
    endfunction

    function word_t wmask();
      return (width >= WMAX) ? '1 : ((word_t'(1) << width) - 1);
    endfunction

    function void fill(input int unsigned seed);
      int unsigned s = seed;
      for (int unsigned a = 0; a < depth; a++) begin
        logic [159:0] v;
        for (int k = 0; k < 5; k++) begin
          s = s * 1103515245 + 12345;
          v[k*32 +: 32] = s;
        end
        main[a] = v[WMAX-1:0] & wmask();
        for (int j = 0; j < MAX_SPARE_COLS; j++) scol_bits[j][a] = v[j];
      end
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        s = s * 1103515245 + 12345;
        srow[i] = {5{s}};
        srow[i] &= wmask();
      end
    endfunction

    function kd_mem_img clone();
      kd_mem_img c = new(depth, width, rd_lat, spare_rows, spare_cols);
      for (int unsigned a = 0; a < depth; a++) begin
        c.main[a] = main[a];
        for (int j = 0; j < MAX_SPARE_COLS; j++) c.scol_bits[j][a] = scol_bits[j][a];
      end
      for (int i = 0; i < MAX_SPARE_ROWS; i++) c.srow[i] = srow[i];
      foreach (faults[f]) c.faults.push_back(faults[f]);
      return c;
    endfunction

    // -------------------------------------------------------------------------
    // Raw cells
    // -------------------------------------------------------------------------
    function logic stuck(input cell_t c, output logic v);
      foreach (faults[f]) begin
        if ((faults[f].kind == F_SA0 || faults[f].kind == F_SA1) && faults[f].victim == c) begin
          v = (faults[f].kind == F_SA1);
          return 1'b1;
        end
      end
      v = 1'b0;
      return 1'b0;
    endfunction

    function logic raw_get(input cell_t c);
      case (c.region)
        REG_MAIN: return main[c.row][c.bitpos];
        REG_SROW: return srow[c.idx][c.bitpos];
        default:  return scol_bits[c.idx][c.row];
      endcase
    endfunction

    function void raw_set(input cell_t c, input logic v);
      case (c.region)
        REG_MAIN: main[c.row][c.bitpos] = v;
        REG_SROW: srow[c.idx][c.bitpos] = v;
        default:  scol_bits[c.idx][c.row] = v;
      endcase
    endfunction

    function logic get_cell(input cell_t c);
      logic v;
      if (stuck(c, v)) return v;
      return raw_get(c);
    endfunction

    function void set_cell(input cell_t c, input logic v);
      logic old;
      logic sv;
      if (stuck(c, sv)) return;
      old = raw_get(c);
      foreach (faults[f]) begin
        if (faults[f].victim == c) begin
          if (faults[f].kind == F_TF_UP && !old && v) return;
          if (faults[f].kind == F_TF_DOWN && old && !v) return;
        end
      end
      raw_set(c, v);
    endfunction

    // -------------------------------------------------------------------------
    // Address decoding of a logical access
    // -------------------------------------------------------------------------
    function int srow_hit(input sel_t sel, input int unsigned addr);
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (sel.srow_en[i] && int'(sel.srow_addr[i]) == addr) return i;
      return -1;
    endfunction

    function int scol_hit(input sel_t sel, input int unsigned b);
      for (int j = 0; j < MAX_SPARE_COLS; j++)
        if (sel.scol_en[j] && int'(sel.scol_bit[j]) == b) return j;
      return -1;
    endfunction

    // Main rows an address reaches through the decoder
    function void decode(input int unsigned addr, output int unsigned rows[$]);
      rows = {};
      foreach (faults[f]) begin
        if (faults[f].row == addr) begin
          case (faults[f].kind)
            F_AF_NONE:  return;
            F_AF_WRONG: begin rows.push_back(faults[f].row2); return; end
            F_AF_MULTI: begin rows.push_back(addr); rows.push_back(faults[f].row2); return; end
            default: ;
          endcase
        end
      end
      rows.push_back(addr);
    endfunction

    function bit has_faults();
      return faults.size() != 0;
    endfunction

    // -------------------------------------------------------------------------
    // Word access
    // -------------------------------------------------------------------------
    function void write(input int unsigned addr, input word_t data, input sel_t sel);
      logic        prior[$];
      int          hit;
      int unsigned rows[$];
      writes++;
      if (addr >= depth) return;
      data &= wmask();
      if (!has_faults()) begin
        hit = srow_hit(sel, addr);
        if (hit >= 0) begin
          for (int i = 0; i < MAX_SPARE_ROWS; i++)
            if (sel.srow_en[i] && int'(sel.srow_addr[i]) == addr) srow[i] = data;
          return;
        end
        main[addr] = data;
        for (int j = 0; j < MAX_SPARE_COLS; j++)
          if (sel.scol_en[j] && int'(sel.scol_bit[j]) < width)
            scol_bits[j][addr] = data[sel.scol_bit[j]];
        return;
      end
      // Coupling aggressors are compared prior and after the whole word
      foreach (faults[f]) prior.push_back(get_cell(faults[f].aggr));
      hit = srow_hit(sel, addr);
      if (hit >= 0) begin
        for (int i = 0; i < MAX_SPARE_ROWS; i++)
          if (sel.srow_en[i] && int'(sel.srow_addr[i]) == addr)
            for (int unsigned b = 0; b < width; b++) set_cell(srow_cell(i, b), data[b]);
      end else begin
        decode(addr, rows);
        for (int unsigned b = 0; b < width; b++) begin
          bit col_done = 1'b0;
          for (int j = 0; j < MAX_SPARE_COLS; j++)
            if (sel.scol_en[j] && int'(sel.scol_bit[j]) == b) begin
              set_cell(scol_cell(j, addr), data[b]);
              col_done = 1'b1;
            end
          if (!col_done) foreach (rows[r]) set_cell(main_cell(rows[r], b), data[b]);
        end
      end
      foreach (faults[f]) begin
        if (faults[f].kind == F_CF_IN || faults[f].kind == F_CF_ID) begin
          logic now;
          now = get_cell(faults[f].aggr);
          if (now != prior[f] && now == faults[f].rise) begin
            logic sv;
            if (!stuck(faults[f].victim, sv)) begin
              if (faults[f].kind == F_CF_IN)
                raw_set(faults[f].victim, !raw_get(faults[f].victim));
              else
                raw_set(faults[f].victim, faults[f].val);
            end
          end
        end
      end
    endfunction

    function word_t read(input int unsigned addr, input sel_t sel);
      word_t       d;
      int          hit;
      int unsigned rows[$];
      d = '0;
      if (addr >= depth) return d;
      hit = srow_hit(sel, addr);
      if (!has_faults()) begin
        if (hit >= 0) return srow[hit];
        d = main[addr];
        for (int j = MAX_SPARE_COLS - 1; j >= 0; j--)
          if (sel.scol_en[j] && int'(sel.scol_bit[j]) < width)
            d[sel.scol_bit[j]] = scol_bits[j][addr];
        return d;
      end
      if (hit >= 0) begin
        for (int unsigned b = 0; b < width; b++) d[b] = get_cell(srow_cell(hit, b));
        return d;
      end
      decode(addr, rows);
      for (int unsigned b = 0; b < width; b++) begin
        int j = scol_hit(sel, b);
        if (j >= 0) d[b] = get_cell(scol_cell(j, addr));
        else if (rows.size() == 0) d[b] = 1'b0;
        else begin
          logic v = 1'b1;
          foreach (rows[r]) v &= get_cell(main_cell(rows[r], b));
          d[b] = v;
        end
      end
      return d;
    endfunction
  endclass

  // Every SRAM model registers its image here under its memory id
  kd_mem_img imgs[NUM_MEMS];

  // ===========================================================================
  // March reference
  // ===========================================================================
  typedef struct {
    int unsigned seq;    // issue index within the run
    int unsigned elem;
    int unsigned op;
    int unsigned addr;
    word_t       bits;
  } mfail_t;

  function automatic logic [MARCH_OPS*2+3:0] ucode(input march_order_e order,
                                                    input march_op_e ops[$]);
    logic [MARCH_OPS*2+3:0] u;
    u = '0;
    u[1:0] = order;
    u[3:2] = 2'(ops.size() - 1);
    foreach (ops[i]) u[4 + 2*i +: 2] = ops[i];
    return u;
  endfunction

  function automatic word_t pattern(input int unsigned addr, input background_e bg,
                                    input logic invert, input int unsigned width);
    word_t p;
    p = '0;
    for (int unsigned b = 0; b < width; b++) begin
      case (bg)
        BG_SOLID:        p[b] = 1'b0;
        BG_CHECKERBOARD: p[b] = addr[0] ^ b[0];
        BG_ROW_STRIPE:   p[b] = addr[0];
        default:         p[b] = b[0];
      endcase
      p[b] ^= invert;
    end
    return p;
  endfunction

  // Runs the microcode on img (modified) and lists every failing READ
  function automatic void march_ref(kd_mem_img img, input sel_t sel, input logic [11:0] uc[16],
                                    input int unsigned nelem, input int unsigned run_depth,
                                    input background_e bg, output mfail_t fails[$]);
    int unsigned seq = 0;
    fails = {};
    for (int unsigned e = 0; e < nelem; e++) begin
      int unsigned nops = uc[e][3:2] + 1;
      bit down = (uc[e][1:0] == ORDER_DOWN);
      for (int unsigned i = 0; i < run_depth; i++) begin
        int unsigned a = down ? run_depth - 1 - i : i;
        for (int unsigned o = 0; o < nops; o++) begin
          march_op_e op = march_op_e'(uc[e][4 + 2*o +: 2]);
          logic inv = (op == MOP_W1 || op == MOP_R1);
          if (a < img.depth) begin
            word_t p = pattern(a, bg, inv, img.width);
            if (op == MOP_W0 || op == MOP_W1) img.write(a, p, sel);
            else begin
              word_t d = img.read(a, sel);
              word_t diff = (d ^ p) & img.wmask();
              if (diff != '0) begin
                mfail_t m;
                m.seq = seq; m.elem = e; m.op = o; m.addr = a; m.bits = diff;
                fails.push_back(m);
              end
            end
          end
          seq++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Repair reference
  // ===========================================================================
  typedef struct packed {
    int unsigned row;
    int unsigned bitpos;
  } fcell_t;

  // Distinct failing cells of a fail list
  function automatic void fail_cells(input mfail_t fails[$], input int unsigned width,
                                     output fcell_t cells[$]);
    bit seen[fcell_t];
    cells = {};
    foreach (fails[i])
      for (int unsigned b = 0; b < width; b++)
        if (fails[i].bits[b]) begin
          fcell_t c;
          c.row = fails[i].addr;
          c.bitpos = b;
          if (!seen.exists(c)) begin
            seen[c] = 1'b1;
            cells.push_back(c);
          end
        end
  endfunction

  function automatic int unsigned rows_left(input fcell_t cells[$], input int ca, input int cb);
    bit          rowseen[int unsigned];
    int unsigned nrow = 0;
    foreach (cells[i]) begin
      if (int'(cells[i].bitpos) == ca || int'(cells[i].bitpos) == cb) continue;
      if (!rowseen.exists(cells[i].row)) begin
        rowseen[cells[i].row] = 1'b1;
        nrow++;
      end
    end
    return nrow;
  endfunction

  // Exhaustive repair: fewest spares covering cells with r rows and c columns,
  // or -1 when no repair exists
  function automatic int min_repair(input fcell_t cells[$], input int unsigned r,
                                    input int unsigned c);
    int unsigned cols[$];
    bit          colseen[int unsigned];
    int          best = -1;
    foreach (cells[i])
      if (!colseen.exists(cells[i].bitpos)) begin
        colseen[cells[i].bitpos] = 1'b1;
        cols.push_back(cells[i].bitpos);
      end
    // Column sets of size 0, 1 and 2 (c is at most 2)
    for (int a = -1; a < int'(cols.size()); a++) begin
      for (int b = a; b < int'(cols.size()); b++) begin
        int unsigned ncol;
        int unsigned nrow;
        if (a < 0 && b >= 0) break;
        ncol = (a < 0) ? 0 : ((a == b) ? 1 : 2);
        if (ncol > c) continue;
        nrow = rows_left(cells, (a < 0) ? -1 : int'(cols[a]), (b < 0) ? -1 : int'(cols[b]));
        if (nrow <= r && (best < 0 || int'(ncol + nrow) < best)) best = ncol + nrow;
      end
    end
    return best;
  endfunction

  // Repair register reference: one spare of one memory
  typedef struct packed {
    spare_state_e  state;
    spare_origin_e origin;
    logic          dirty;
    int unsigned   target;
  } rspare_t;

  typedef struct packed {
    rspare_t [MAX_SPARE_ROWS-1:0] rows;
    rspare_t [MAX_SPARE_COLS-1:0] cols;
  } rrepair_t;

  function automatic rrepair_t repair_free();
    rrepair_t r;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
      r.rows[i].state = SPARE_FREE; r.rows[i].origin = ORIGIN_FUSE;
      r.rows[i].dirty = 1'b0; r.rows[i].target = 0;
    end
    for (int j = 0; j < MAX_SPARE_COLS; j++) begin
      r.cols[j].state = SPARE_FREE; r.cols[j].origin = ORIGIN_FUSE;
      r.cols[j].dirty = 1'b0; r.cols[j].target = 0;
    end
    return r;
  endfunction

  // Selects a repair register drives
  function automatic sel_t repair_sel(input rrepair_t r, input int unsigned sr,
                                      input int unsigned sc);
    sel_t s;
    s = '0;
    for (int i = 0; i < int'(sr); i++)
      if (r.rows[i].state == SPARE_USED) begin
        s.srow_en[i] = 1'b1;
        s.srow_addr[i] = MEM_ADDR_W'(r.rows[i].target);
      end
    for (int j = 0; j < int'(sc); j++)
      if (r.cols[j].state == SPARE_USED) begin
        s.scol_en[j] = 1'b1;
        s.scol_bit[j] = MEM_BIT_W'(r.cols[j].target);
      end
    return s;
  endfunction

  // Only enabled selects are meaningful; disabled targets are don't-care
  function automatic bit sel_equal(input sel_t a, input sel_t b);
    if (a.srow_en != b.srow_en || a.scol_en != b.scol_en) return 1'b0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (a.srow_en[i] && a.srow_addr[i] != b.srow_addr[i]) return 1'b0;
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (a.scol_en[j] && a.scol_bit[j] != b.scol_bit[j]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic string sel_str(input sel_t s);
    string r = "";
    for (int i = 0; i < MAX_SPARE_ROWS; i++)
      if (s.srow_en[i]) r = {r, $sformatf(" R%0d=%0d", i, s.srow_addr[i])};
    for (int j = 0; j < MAX_SPARE_COLS; j++)
      if (s.scol_en[j]) r = {r, $sformatf(" C%0d=%0d", j, s.scol_bit[j])};
    return (r == "") ? " none" : r;
  endfunction

endpackage
