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
  // model's image at run start so both start from the same content. Only
  // written words are stored. An unwritten word reads a hash of the seed and
  // its address, so a 16,384-word image costs nothing until it is swept.
  class kd_mem_img;
    int unsigned depth;
    int unsigned width;
    int unsigned rd_lat;
    int unsigned spare_rows;
    int unsigned spare_cols;
    int unsigned seed;
    word_t       main[int unsigned];
    logic [MAX_SPARE_COLS-1:0] scol_cells[int unsigned];
    word_t       srow[MAX_SPARE_ROWS];
    fault_t      faults[$];
    sel_t        cur_sel;
    sel_t        boot_sel;
    bit          boot_seen;
    int unsigned writes;
    int unsigned lock_violations;

    // Rows that a fault touches, rebuilt after the fault list changes
    int unsigned indexed_faults;
    bit          touch_main[int unsigned];
    bit          touch_scol[int unsigned];
    bit          touch_srow[MAX_SPARE_ROWS];

    function new(input int unsigned d, input int unsigned w, input int unsigned l,
                 input int unsigned sr, input int unsigned sc);
      depth      = d;
      width      = w;
      rd_lat     = l;
      spare_rows = sr;
      spare_cols = sc;
      seed       = 1;
      cur_sel    = '0;
      boot_sel   = '0;
      boot_seen  = 1'b0;
      writes     = 0;
      lock_violations = 0;
      indexed_faults  = 0;
      foreach (touch_srow[i]) touch_srow[i] = 1'b0;
    endfunction

    function word_t wmask();
      return (width >= WMAX) ? '1 : ((word_t'(1) << width) - 1);
    endfunction

    function logic [159:0] init_bits(input int unsigned a);
      logic [159:0] v;
      int unsigned  s = seed ^ (a * 32'h9E37_79B9);
      for (int k = 0; k < 5; k++) begin
        s = s * 1103515245 + 12345;
        s = s ^ (s >> 15);
        v[k*32 +: 32] = s;
      end
      return v;
    endfunction

    function void fill(input int unsigned s);
      seed = s;
      main.delete();
      scol_cells.delete();
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        srow[i] = init_bits(32'hFFFF_0000 + i)[WMAX-1:0] & wmask();
    endfunction

    function kd_mem_img clone();
      kd_mem_img c = new(depth, width, rd_lat, spare_rows, spare_cols);
      c.seed       = seed;
      c.main       = main;
      c.scol_cells = scol_cells;
      c.srow       = srow;
      c.faults     = faults;
      return c;
    endfunction

    function void add_fault(input fault_t f);
      faults.push_back(f);
      indexed_faults = 0;
    endfunction

    function void clear_faults();
      faults = {};
      indexed_faults = 0;
    endfunction

    function bit has_faults();
      return faults.size() != 0;
    endfunction

    // -------------------------------------------------------------------------
    // Fault index
    // -------------------------------------------------------------------------
    function void touch(input cell_t c);
      case (c.region)
        REG_MAIN: touch_main[c.row] = 1'b1;
        REG_SROW: if (c.idx < MAX_SPARE_ROWS) touch_srow[c.idx] = 1'b1;
        default:  touch_scol[c.row] = 1'b1;
      endcase
    endfunction

    function void index();
      if (indexed_faults == faults.size() + 1) return;
      touch_main.delete();
      touch_scol.delete();
      foreach (touch_srow[i]) touch_srow[i] = 1'b0;
      foreach (faults[f]) begin
        touch(faults[f].victim);
        if (faults[f].kind == F_CF_IN || faults[f].kind == F_CF_ID) touch(faults[f].aggr);
        if (faults[f].kind inside {F_AF_NONE, F_AF_WRONG, F_AF_MULTI}) begin
          touch_main[faults[f].row]  = 1'b1;
          touch_main[faults[f].row2] = 1'b1;
        end
      end
      indexed_faults = faults.size() + 1;
    endfunction

    // An access that reaches no faulty cell takes the plain word path
    function bit touched(input int unsigned addr, input sel_t sel);
      bit any_row = 1'b0;
      if (faults.size() == 0) return 1'b0;
      index();
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (sel.srow_en[i] && int'(sel.srow_addr[i]) == addr) begin
          any_row = 1'b1;
          if (touch_srow[i]) return 1'b1;
        end
      if (any_row) return 1'b0;
      return touch_main.exists(addr) || (sel.scol_en != '0 && touch_scol.exists(addr));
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

    function word_t main_word(input int unsigned row);
      if (main.exists(row)) return main[row];
      return init_bits(row)[WMAX-1:0] & wmask();
    endfunction

    function logic [MAX_SPARE_COLS-1:0] scol_word(input int unsigned row);
      if (scol_cells.exists(row)) return scol_cells[row];
      return init_bits(row)[MAX_SPARE_COLS-1:0];
    endfunction

    function logic raw_get(input cell_t c);
      word_t w;
      logic [MAX_SPARE_COLS-1:0] sc;
      case (c.region)
        REG_MAIN: begin w = main_word(c.row); return w[c.bitpos]; end
        REG_SROW: return srow[c.idx][c.bitpos];
        default:  begin sc = scol_word(c.row); return sc[c.idx]; end
      endcase
    endfunction

    function void raw_set(input cell_t c, input logic v);
      case (c.region)
        REG_MAIN: begin
          word_t w = main_word(c.row);
          w[c.bitpos] = v;
          main[c.row] = w;
        end
        REG_SROW: srow[c.idx][c.bitpos] = v;
        default: begin
          logic [MAX_SPARE_COLS-1:0] sc = scol_word(c.row);
          sc[c.idx] = v;
          scol_cells[c.row] = sc;
        end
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
      hit = srow_hit(sel, addr);
      if (!touched(addr, sel)) begin
        if (hit >= 0) begin
          for (int i = 0; i < MAX_SPARE_ROWS; i++)
            if (sel.srow_en[i] && int'(sel.srow_addr[i]) == addr) srow[i] = data;
          return;
        end
        main[addr] = data;
        if (sel.scol_en != '0) begin
          logic [MAX_SPARE_COLS-1:0] sc = scol_word(addr);
          for (int j = 0; j < MAX_SPARE_COLS; j++)
            if (sel.scol_en[j] && int'(sel.scol_bit[j]) < width) sc[j] = data[sel.scol_bit[j]];
          scol_cells[addr] = sc;
        end
        return;
      end
      // Coupling aggressors are compared prior and after the whole word
      foreach (faults[f]) prior.push_back(get_cell(faults[f].aggr));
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
      if (!touched(addr, sel)) begin
        if (hit >= 0) return srow[hit];
        d = main_word(addr);
        if (sel.scol_en != '0) begin
          logic [MAX_SPARE_COLS-1:0] sc = scol_word(addr);
          for (int j = MAX_SPARE_COLS - 1; j >= 0; j--)
            if (sel.scol_en[j] && int'(sel.scol_bit[j]) < width) d[sel.scol_bit[j]] = sc[j];
        end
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
    int unsigned pass;
    int unsigned seq;    // issue index within the pass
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

  // Odd bits set, the column stripe and half the checkerboard
  localparam word_t ODD_BITS = {(WMAX / 2){2'b10}};

  function automatic word_t pattern(input int unsigned addr, input background_e bg,
                                    input logic invert, input int unsigned width);
    word_t p;
    word_t m = (width >= WMAX) ? '1 : ((word_t'(1) << width) - 1);
    case (bg)
      BG_SOLID:        p = '0;
      BG_CHECKERBOARD: p = addr[0] ? ~ODD_BITS : ODD_BITS;
      BG_ROW_STRIPE:   p = addr[0] ? '1 : '0;
      default:         p = ODD_BITS;
    endcase
    if (invert) p = ~p;
    return p & m;
  endfunction

  // Runs the microcode on img (modified) and lists every failing READ.
  // Addresses at or above the memory depth are skipped but still counted.
  function automatic void march_ref(kd_mem_img img, input sel_t sel, input logic [11:0] uc[16],
                                    input int unsigned nelem, input int unsigned run_depth,
                                    input background_e bg, output mfail_t fails[$]);
    int unsigned base = 0;
    int unsigned live = (img.depth < run_depth) ? img.depth : run_depth;
    word_t       wm   = img.wmask();
    fails = {};
    for (int unsigned e = 0; e < nelem; e++) begin
      int unsigned nops = uc[e][3:2] + 1;
      bit down = (uc[e][1:0] == ORDER_DOWN);
      int unsigned first = down ? run_depth - live : 0;
      for (int unsigned i = first; i < first + live; i++) begin
        int unsigned a = down ? run_depth - 1 - i : i;
        for (int unsigned o = 0; o < nops; o++) begin
          march_op_e op = march_op_e'(uc[e][4 + 2*o +: 2]);
          logic inv = (op == MOP_W1 || op == MOP_R1);
          word_t p = pattern(a, bg, inv, img.width);
          if (op == MOP_W0 || op == MOP_W1) img.write(a, p, sel);
          else begin
            word_t d = img.read(a, sel);
            word_t diff = (d ^ p) & wm;
            if (diff != '0) begin
              mfail_t m;
              m.pass = 0; m.seq = base + i * nops + o; m.elem = e; m.op = o; m.addr = a; m.bits = diff;
              fails.push_back(m);
            end
          end
        end
      end
      base += nops * run_depth;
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

  // ===========================================================================
  // Analyser reference
  // ===========================================================================
  typedef struct {
    int unsigned row;
    word_t       bits;
  } rread_t;

  typedef struct packed {
    logic                             unrep;
    logic [MAX_SPARE_ROWS-1:0]        row_use;
    logic [MAX_SPARE_ROWS-1:0][31:0]  row_addr;
    logic [MAX_SPARE_COLS-1:0]        col_use;
    logic [MAX_SPARE_COLS-1:0][31:0]  col_bit;
  } ra_result_t;

  typedef struct packed {
    logic        valid;
    int unsigned row;
    int unsigned bitpos;
  } ra_slot_t;

  function automatic ra_result_t unrepairable();
    ra_result_t r;
    r = '0;
    r.unrep = 1'b1;
    return r;
  endfunction

  function automatic int lowest_free(input logic [3:0] free, input logic [3:0] taken,
                                     input int unsigned n);
    for (int i = 0; i < int'(n); i++)
      if (free[i] && !taken[i]) return i;
    return -1;
  endfunction

  // Must-repair on the fly, the 16-entry table and the exhaustive final
  // choice, in the order of the reads
  function automatic ra_result_t ra_ref(input rread_t reads[$], input logic [3:0] row_free,
                                        input logic [1:0] col_free, input int unsigned width);
    ra_result_t  res;
    ra_slot_t    table_q [RA_TABLE_DEPTH];
    int unsigned nr = 0;
    int unsigned nc = 0;
    int          best_cost = -1;
    int          best_cols = 0;
    int          best_a = -1;
    int          best_b = -1;
    int unsigned rows_left;
    int unsigned cols_left;
    res = '0;
    foreach (table_q[t]) table_q[t] = '0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) nr += row_free[i];
    for (int j = 0; j < MAX_SPARE_COLS; j++) nc += col_free[j];

    // Failing reads
    foreach (reads[q]) begin
      int unsigned r = reads[q].row;
      int unsigned newbits [$];
      int unsigned n_r = 0;
      bit          taken = 1'b0;
      bit          free_before [RA_TABLE_DEPTH];
      if (res.unrep) break;
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (res.row_use[i] && res.row_addr[i] == r) taken = 1'b1;
      if (taken) continue;
      for (int unsigned b = 0; b < width; b++) begin
        bit skip = 1'b0;
        if (!reads[q].bits[b]) continue;
        for (int j = 0; j < MAX_SPARE_COLS; j++)
          if (res.col_use[j] && res.col_bit[j] == b) skip = 1'b1;
        foreach (table_q[t])
          if (table_q[t].valid && table_q[t].row == r && table_q[t].bitpos == b) skip = 1'b1;
        if (!skip) newbits.push_back(b);
      end
      if (newbits.size() == 0) continue;
      foreach (table_q[t]) begin
        free_before[t] = !table_q[t].valid;
        if (table_q[t].valid && table_q[t].row == r) n_r++;
      end

      // Must-repair row
      if (n_r + newbits.size() > nc) begin
        int k = lowest_free(row_free, res.row_use, MAX_SPARE_ROWS);
        if (k < 0) begin
          res.unrep = 1'b1;
          continue;
        end
        res.row_use[k]  = 1'b1;
        res.row_addr[k] = r;
        foreach (table_q[t]) if (table_q[t].valid && table_q[t].row == r) table_q[t] = '0;
        continue;
      end

      // Must-repair columns, then the table
      begin
        int unsigned keep [$];
        foreach (newbits[n]) begin
          int unsigned c = newbits[n];
          int unsigned m_c = 0;
          foreach (table_q[t]) if (table_q[t].valid && table_q[t].bitpos == c) m_c++;
          if (m_c + 1 > nr) begin
            int k = lowest_free({2'b00, col_free}, {2'b00, res.col_use}, MAX_SPARE_COLS);
            if (k < 0) begin
              res.unrep = 1'b1;
              break;
            end
            res.col_use[k] = 1'b1;
            res.col_bit[k] = c;
            foreach (table_q[t]) if (table_q[t].valid && table_q[t].bitpos == c) table_q[t] = '0;
          end else keep.push_back(c);
        end
        if (res.unrep) continue;
        foreach (keep[n]) begin
          int slot = -1;
          foreach (table_q[t])
            if (slot < 0 && free_before[t] && !table_q[t].valid) slot = t;
          if (slot < 0) begin
            res.unrep = 1'b1;
            break;
          end
          table_q[slot].valid  = 1'b1;
          table_q[slot].row    = r;
          table_q[slot].bitpos = keep[n];
        end
      end
    end
    if (res.unrep) return unrepairable();

    // Final allocation over every choice of table columns
    rows_left = nr;
    cols_left = nc;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) rows_left -= res.row_use[i];
    for (int j = 0; j < MAX_SPARE_COLS; j++) cols_left -= res.col_use[j];
    for (int a = -1; a < int'(RA_TABLE_DEPTH); a++) begin
      for (int b = a; b < int'(RA_TABLE_DEPTH); b++) begin
        int          ncol;
        int unsigned need = 0;
        bit          seen [int unsigned];
        if (a < 0 && b >= 0) break;
        if (a >= 0 && !table_q[a].valid) continue;
        if (b > a && (!table_q[b].valid || table_q[b].bitpos == table_q[a].bitpos)) continue;
        ncol = (a < 0) ? 0 : ((a == b) ? 1 : 2);
        if (ncol > int'(cols_left)) continue;
        foreach (table_q[t]) begin
          if (!table_q[t].valid) continue;
          if (a >= 0 && table_q[t].bitpos == table_q[a].bitpos) continue;
          if (b >= 0 && table_q[t].bitpos == table_q[b].bitpos) continue;
          if (!seen.exists(table_q[t].row)) begin
            seen[table_q[t].row] = 1'b1;
            need++;
          end
        end
        if (need > rows_left) continue;
        if (best_cost < 0 || ncol + int'(need) < best_cost ||
            (ncol + int'(need) == best_cost && ncol < best_cols)) begin
          best_cost = ncol + need;
          best_cols = ncol;
          best_a    = a;
          best_b    = b;
        end
      end
    end
    if (best_cost < 0) return unrepairable();

    // Spare indices of the choice
    begin
      int unsigned picks [$];
      bit          rseen [int unsigned];
      logic [MAX_SPARE_COLS-1:0] col_taken = res.col_use;
      logic [MAX_SPARE_ROWS-1:0] row_taken = res.row_use;
      if (best_a >= 0) picks.push_back(table_q[best_a].bitpos);
      if (best_b > best_a) picks.push_back(table_q[best_b].bitpos);
      foreach (picks[n]) begin
        int k = lowest_free({2'b00, col_free}, {2'b00, col_taken}, MAX_SPARE_COLS);
        res.col_use[k] = 1'b1;
        res.col_bit[k] = picks[n];
        col_taken[k]   = 1'b1;
      end
      foreach (table_q[t]) begin
        bit covered = 1'b0;
        if (!table_q[t].valid || rseen.exists(table_q[t].row)) continue;
        foreach (picks[n]) if (table_q[t].bitpos == picks[n]) covered = 1'b1;
        if (covered) continue;
        rseen[table_q[t].row] = 1'b1;
        begin
          int k = lowest_free(row_free, row_taken, MAX_SPARE_ROWS);
          res.row_use[k]  = 1'b1;
          res.row_addr[k] = table_q[t].row;
          row_taken[k]    = 1'b1;
        end
      end
    end
    return res;
  endfunction

  // ===========================================================================
  // Collar repair reference
  // ===========================================================================
  // Blame, analyser, APPLY and CLEAR_SOFT of one collar over the passes of
  // its controller
  class kd_collar_ref;
    int unsigned id;
    int unsigned spare_rows;
    int unsigned spare_cols;
    int unsigned width;
    rrepair_t    rep;
    logic [MAX_SPARE_ROWS-1:0] row_chosen;
    logic [MAX_SPARE_COLS-1:0] col_chosen;
    logic [MAX_SPARE_ROWS-1:0] row_blame;
    logic [MAX_SPARE_COLS-1:0] col_blame;
    logic [MAX_SPARE_ROWS-1:0] row_free;
    logic [MAX_SPARE_COLS-1:0] col_free;
    bit          unrep_flag;
    bit          failed;
    bit          ra_done;
    ra_result_t  ra;
    mbist_mode_e mode;
    rread_t      reads [$];

    function new(input int unsigned i, input int unsigned sr, input int unsigned sc,
                 input int unsigned w);
      id         = i;
      spare_rows = sr;
      spare_cols = sc;
      width      = w;
      reset();
    endfunction

    function void reset();
      rep        = repair_free();
      row_chosen = '0;
      col_chosen = '0;
      row_blame  = '0;
      col_blame  = '0;
      row_free   = '0;
      col_free   = '0;
      unrep_flag = 1'b0;
      failed     = 1'b0;
      ra_done    = 1'b0;
      ra         = '0;
      mode       = MMODE_MARCH;
      reads      = {};
    endfunction

    function sel_t sel();
      return repair_sel(rep, spare_rows, spare_cols);
    endfunction

    function void set_spare(input bit is_col, input int unsigned idx, input spare_state_e st,
                            input spare_origin_e origin, input int unsigned target);
      rspare_t s;
      s.state  = st;
      s.origin = origin;
      s.dirty  = (st == SPARE_RETIRED && origin == ORIGIN_SOFT);
      s.target = target;
      if (is_col && idx < spare_cols) rep.cols[idx] = s;
      if (!is_col && idx < spare_rows) rep.rows[idx] = s;
    endfunction

    function void run_start(input mbist_mode_e m, input bit retest);
      mode       = m;
      failed     = 1'b0;
      row_blame  = '0;
      col_blame  = '0;
      unrep_flag = 1'b0;
      ra_done    = 1'b0;
      ra         = '0;
      reads      = {};
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        row_free[i] = (i < int'(spare_rows)) && rep.rows[i].state == SPARE_FREE;
      for (int j = 0; j < MAX_SPARE_COLS; j++)
        col_free[j] = (j < int'(spare_cols)) && rep.cols[j].state == SPARE_FREE;
      if (!retest) begin
        row_chosen = '0;
        col_chosen = '0;
      end
    endfunction

    // One failing READ of the pass
    function void fail_read(input int unsigned addr, input word_t bits);
      bit row_hit = 1'b0;
      failed = 1'b1;
      if (mode == MMODE_MARCH) return;
      for (int i = 0; i < int'(spare_rows); i++)
        if (rep.rows[i].state == SPARE_USED && rep.rows[i].target == addr) begin
          row_blame[i] = 1'b1;
          row_hit = 1'b1;
        end
      if (row_hit) return;
      for (int j = 0; j < int'(spare_cols); j++)
        if (rep.cols[j].state == SPARE_USED && rep.cols[j].target < width &&
            bits[rep.cols[j].target]) begin
          col_blame[j] = 1'b1;
          bits[rep.cols[j].target] = 1'b0;
        end
      if (bits != '0) reads.push_back('{row: addr, bits: bits});
    endfunction

    function void run_end();
      if (mode != MMODE_MARCH) begin
        ra      = ra_ref(reads, row_free, col_free, width);
        ra_done = 1'b1;
      end
      if (!failed) begin
        for (int i = 0; i < MAX_SPARE_ROWS; i++)
          if (rep.rows[i].state == SPARE_USED && rep.rows[i].origin == ORIGIN_SOFT) rep.rows[i].dirty = 1'b1;
        for (int j = 0; j < MAX_SPARE_COLS; j++)
          if (rep.cols[j].state == SPARE_USED && rep.cols[j].origin == ORIGIN_SOFT) rep.cols[j].dirty = 1'b1;
      end
    endfunction

    function void apply();
      if (((row_blame & used_rows()) != '0) || ((col_blame & used_cols()) != '0)) begin
        for (int i = 0; i < MAX_SPARE_ROWS; i++)
          if (row_blame[i] && rep.rows[i].state == SPARE_USED) begin
            rep.rows[i].state  = SPARE_RETIRED;
            rep.rows[i].origin = ORIGIN_SOFT;
            rep.rows[i].dirty  = 1'b1;
          end else if (row_chosen[i]) begin
            rep.rows[i] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
          end
        for (int j = 0; j < MAX_SPARE_COLS; j++)
          if (col_blame[j] && rep.cols[j].state == SPARE_USED) begin
            rep.cols[j].state  = SPARE_RETIRED;
            rep.cols[j].origin = ORIGIN_SOFT;
            rep.cols[j].dirty  = 1'b1;
          end else if (col_chosen[j]) begin
            rep.cols[j] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
          end
        row_chosen = '0;
        col_chosen = '0;
        return;
      end
      if (!ra_done) return;
      if (ra.unrep) begin
        unrep_flag = 1'b1;
        return;
      end
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (ra.row_use[i]) begin
          rep.rows[i] = '{SPARE_USED, ORIGIN_SOFT, 1'b0, ra.row_addr[i]};
          row_chosen[i] = 1'b1;
        end
      for (int j = 0; j < MAX_SPARE_COLS; j++)
        if (ra.col_use[j]) begin
          rep.cols[j] = '{SPARE_USED, ORIGIN_SOFT, 1'b0, ra.col_bit[j]};
          col_chosen[j] = 1'b1;
        end
    endfunction

    function void clear_soft();
      for (int i = 0; i < MAX_SPARE_ROWS; i++)
        if (rep.rows[i].state == SPARE_USED && rep.rows[i].origin == ORIGIN_SOFT)
          rep.rows[i] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
      for (int j = 0; j < MAX_SPARE_COLS; j++)
        if (rep.cols[j].state == SPARE_USED && rep.cols[j].origin == ORIGIN_SOFT)
          rep.cols[j] = '{SPARE_FREE, ORIGIN_FUSE, 1'b0, 0};
      row_chosen = '0;
      col_chosen = '0;
    endfunction

    function logic [MAX_SPARE_ROWS-1:0] used_rows();
      logic [MAX_SPARE_ROWS-1:0] u;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) u[i] = rep.rows[i].state == SPARE_USED;
      return u;
    endfunction

    function logic [MAX_SPARE_COLS-1:0] used_cols();
      logic [MAX_SPARE_COLS-1:0] u;
      for (int j = 0; j < MAX_SPARE_COLS; j++) u[j] = rep.cols[j].state == SPARE_USED;
      return u;
    endfunction

    // RB_STATUS as the collar should answer it out of test
    function logic [31:0] status();
      logic [31:0] v;
      int unsigned n [3][2];
      bit          unchecked = 1'b0;
      foreach (n[s, k]) n[s][k] = 0;
      for (int i = 0; i < int'(spare_rows); i++) begin
        n[rep.rows[i].state][0]++;
        if (rep.rows[i].state == SPARE_USED && rep.rows[i].origin == ORIGIN_SOFT && !rep.rows[i].dirty)
          unchecked = 1'b1;
      end
      for (int j = 0; j < int'(spare_cols); j++) begin
        n[rep.cols[j].state][1]++;
        if (rep.cols[j].state == SPARE_USED && rep.cols[j].origin == ORIGIN_SOFT && !rep.cols[j].dirty)
          unchecked = 1'b1;
      end
      v = '0;
      v[0]     = failed;
      v[1]     = ra_done;
      v[2]     = unrep_flag || (ra_done && ra.unrep);
      v[4]     = (row_blame != '0) || (col_blame != '0);
      v[5]     = unchecked;
      v[10:8]  = 3'(n[SPARE_FREE][0]);
      v[14:12] = 3'(n[SPARE_USED][0]);
      v[18:16] = 3'(n[SPARE_RETIRED][0]);
      v[21:20] = 2'(n[SPARE_FREE][1]);
      v[25:24] = 2'(n[SPARE_USED][1]);
      v[29:28] = 2'(n[SPARE_RETIRED][1]);
      return v;
    endfunction
  endclass

  kd_collar_ref crefs[NUM_MEMS];

endpackage
