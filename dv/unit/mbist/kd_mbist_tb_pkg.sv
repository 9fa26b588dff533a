// =============================================================================
// kd_mbist_tb_pkg.sv : faulty SRAM cell model and March reference model
// =============================================================================

package kd_mbist_tb_pkg;

  import kd_pkg::*;

  localparam int MAXW = MEM_WIDTH_MAX;
  localparam int MAXD = MEM_DEPTH_MAX;

  // ===========================================================================
  // Cells and faults
  // ===========================================================================
  typedef enum int {
    CELL_MAIN = 0,  // a = row, b = bit
    CELL_SROW = 1,  // a = spare row, b = bit
    CELL_SCOL = 2   // a = spare column, b = row
  } cell_kind_e;

  typedef struct packed {
    cell_kind_e kind;
    int         a;
    int         b;
  } cell_t;

  typedef enum int {
    F_SA0,
    F_SA1,
    F_TF_UP,      // cell cannot rise
    F_TF_DOWN,    // cell cannot fall
    F_CF_INV,     // aggressor transition inverts the victim
    F_CF_ID,      // aggressor transition forces the victim to val
    F_AF_NONE,    // address row accesses no cell
    F_AF_WRONG,   // address row accesses row other instead
    F_AF_MULTI    // address row accesses row and row other
  } fault_kind_e;

  typedef struct packed {
    fault_kind_e kind;
    cell_t       site;     // faulty cell or aggressor
    cell_t       victim;
    bit          rise;     // coupling trigger: 1 rising, 0 falling
    bit          val;
    int          row;      // address faults
    int          other;
  } fault_t;

  // Repair selects as seen at the SRAM
  typedef struct {
    bit [MAX_SPARE_ROWS-1:0] srow_en;
    int                      srow_addr [MAX_SPARE_ROWS];
    bit [MAX_SPARE_COLS-1:0] scol_en;
    int                      scol_bit  [MAX_SPARE_COLS];
  } repair_t;

  function automatic repair_t no_repair();
    repair_t r;
    r.srow_en = '0;
    r.scol_en = '0;
    for (int i = 0; i < MAX_SPARE_ROWS; i++) r.srow_addr[i] = 0;
    for (int j = 0; j < MAX_SPARE_COLS; j++) r.scol_bit[j] = 0;
    return r;
  endfunction

  function automatic cell_t mk_cell(cell_kind_e kind, int a, int b);
    cell_t c;
    c.kind = kind;
    c.a    = a;
    c.b    = b;
    return c;
  endfunction

  // Deterministic power-up content
  function automatic bit init_bit(int seed, int kind, int a, int b);
    int unsigned h;
    h = 32'h9E3779B9 ^ (seed * 32'h85EBCA6B) ^ (kind * 32'hC2B2AE35) ^ (a * 32'h27D4EB2F) ^
        (b * 32'h165667B1);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    h = h ^ (h >> 12);
    return h[7];
  endfunction

  // ===========================================================================
  // Faulty memory with spare rows and columns
  // ===========================================================================
  class fault_mem;
    int              depth;
    int              width;
    logic [MAXW-1:0] main [];
    logic [MAXW-1:0] srow [MAX_SPARE_ROWS];
    bit   [MAXD-1:0] scol [MAX_SPARE_COLS];
    fault_t          faults [$];

    // Main rows that a fault reaches, rebuilt when the fault list grows
    bit              faulty_row [int];
    int              indexed;

    function new(int depth_i, int width_i, int seed);
      depth   = depth_i;
      width   = width_i;
      indexed = 0;
      main    = new[depth];
      for (int a = 0; a < depth; a++) begin
        main[a] = '0;
        for (int b = 0; b < width; b++) main[a][b] = init_bit(seed, 0, a, b);
      end
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        srow[i] = '0;
        for (int b = 0; b < width; b++) srow[i][b] = init_bit(seed, 1, i, b);
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        scol[j] = '0;
        for (int a = 0; a < depth; a++) scol[j][a] = init_bit(seed, 2, j, a);
      end
    endfunction

    function void add(fault_t f);
      faults.push_back(f);
    endfunction

    function bit same(cell_t x, cell_t y);
      return (x.kind == y.kind) && (x.a == y.a) && (x.b == y.b);
    endfunction

    function bit raw_get(cell_t c);
      case (c.kind)
        CELL_MAIN: return main[c.a][c.b];
        CELL_SROW: return srow[c.a][c.b];
        default:   return scol[c.a][c.b];
      endcase
    endfunction

    function void raw_set(cell_t c, bit v);
      case (c.kind)
        CELL_MAIN: main[c.a][c.b] = v;
        CELL_SROW: srow[c.a][c.b] = v;
        default:   scol[c.a][c.b] = v;
      endcase
    endfunction

    function bit read_cell(cell_t c);
      foreach (faults[k]) begin
        if (same(faults[k].site, c)) begin
          if (faults[k].kind == F_SA0) return 1'b0;
          if (faults[k].kind == F_SA1) return 1'b1;
        end
      end
      return raw_get(c);
    endfunction

    function void write_cell(cell_t c, bit v);
      bit old;
      bit nv;
      old = raw_get(c);
      nv  = v;
      foreach (faults[k]) begin
        if (same(faults[k].site, c)) begin
          if (faults[k].kind == F_TF_UP && !old && v) nv = old;
          if (faults[k].kind == F_TF_DOWN && old && !v) nv = old;
        end
      end
      raw_set(c, nv);
      if (nv != old) begin
        foreach (faults[k]) begin
          if (same(faults[k].site, c) && (faults[k].rise == nv)) begin
            if (faults[k].kind == F_CF_INV) raw_set(faults[k].victim, !raw_get(faults[k].victim));
            if (faults[k].kind == F_CF_ID) raw_set(faults[k].victim, faults[k].val);
          end
        end
      end
    endfunction

    // Rows the decoder selects for an address
    function void decode(int a, ref int rows[$]);
      rows.delete();
      foreach (faults[k]) begin
        if (faults[k].row == a) begin
          case (faults[k].kind)
            F_AF_NONE:  return;
            F_AF_WRONG: begin rows.push_back(faults[k].other); return; end
            F_AF_MULTI: begin rows.push_back(a); rows.push_back(faults[k].other); return; end
            default: ;
          endcase
        end
      end
      rows.push_back(a);
    endfunction

    // Cells behind one bit of one address
    function void cells(int a, int b, repair_t r, ref cell_t list[$]);
      int rows[$];
      list.delete();
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if (r.srow_en[i] && r.srow_addr[i] == a) begin
          list.push_back(mk_cell(CELL_SROW, i, b));
          return;
        end
      end
      for (int j = 0; j < MAX_SPARE_COLS; j++) begin
        if (r.scol_en[j] && r.scol_bit[j] == b) begin
          list.push_back(mk_cell(CELL_SCOL, j, a));
          return;
        end
      end
      decode(a, rows);
      foreach (rows[k]) list.push_back(mk_cell(CELL_MAIN, rows[k], b));
    endfunction

    // -------------------------------------------------------------------------
    // Word access
    // -------------------------------------------------------------------------
    function void index_rows();
      faulty_row.delete();
      foreach (faults[k]) begin
        if (faults[k].site.kind == CELL_MAIN) faulty_row[faults[k].site.a] = 1'b1;
        if (faults[k].victim.kind == CELL_MAIN) faulty_row[faults[k].victim.a] = 1'b1;
        faulty_row[faults[k].row]   = 1'b1;
        faulty_row[faults[k].other] = 1'b1;
      end
      indexed = faults.size();
    endfunction

    // An access that reaches only fault-free main cells takes the whole word.
    // Spare selects and faulty rows go bit by bit.
    function bit plain(int a, repair_t r);
      if (r.scol_en != '0) return 1'b0;
      for (int i = 0; i < MAX_SPARE_ROWS; i++) begin
        if (r.srow_en[i] && r.srow_addr[i] == a) return 1'b0;
      end
      if (indexed != faults.size()) index_rows();
      return !faulty_row.exists(a);
    endfunction

    function logic [MAXW-1:0] width_mask();
      return (width >= MAXW) ? '1 : ((MAXW'(1) << width) - 1);
    endfunction

    function void write(int a, logic [MAXW-1:0] d, repair_t r);
      cell_t list[$];
      if (plain(a, r)) begin
        main[a] = d & width_mask();
        return;
      end
      for (int b = 0; b < width; b++) begin
        cells(a, b, r, list);
        foreach (list[k]) write_cell(list[k], d[b]);
      end
    endfunction

    // Several selected cells read as wired-AND; none reads as 0
    function logic [MAXW-1:0] read(int a, repair_t r);
      cell_t list[$];
      logic [MAXW-1:0] d;
      if (plain(a, r)) return main[a];
      d = '0;
      for (int b = 0; b < width; b++) begin
        cells(a, b, r, list);
        if (list.size() == 0) begin
          d[b] = 1'b0;
        end else begin
          d[b] = 1'b1;
          foreach (list[k]) d[b] = d[b] & read_cell(list[k]);
        end
      end
      return d;
    endfunction
  endclass

  // ===========================================================================
  // March reference model, from the specification
  // ===========================================================================
  typedef struct packed {
    int          order;     // march_order_e
    int          nops;
    march_op_e   op0;
    march_op_e   op1;
    march_op_e   op2;
    march_op_e   op3;
  } elem_t;

  typedef struct packed {
    int        pass;
    int        elem;
    int        op;
    int        addr;
    bit [31:0] mask;
  } log_t;

  function automatic march_op_e elem_op(elem_t e, int k);
    case (k)
      0:       return e.op0;
      1:       return e.op1;
      2:       return e.op2;
      default: return e.op3;
    endcase
  endfunction

  function automatic logic [31:0] ucode_word(elem_t e);
    logic [31:0] w;
    w        = '0;
    w[1:0]   = e.order[1:0];
    w[3:2]   = 2'(e.nops - 1);
    w[5:4]   = e.op0;
    w[7:6]   = e.op1;
    w[9:8]   = e.op2;
    w[11:10] = e.op3;
    return w;
  endfunction

  function automatic elem_t mk_elem(int order, int nops, march_op_e a, march_op_e b = MOP_W0,
                                    march_op_e c = MOP_W0, march_op_e d = MOP_W0);
    elem_t e;
    e.order = order;
    e.nops  = nops;
    e.op0   = a;
    e.op1   = b;
    e.op2   = c;
    e.op3   = d;
    return e;
  endfunction

  // Pattern bit b of word a
  function automatic logic [MAXW-1:0] ref_pattern(int bg, int a, int width, bit invert);
    logic [MAXW-1:0] w;
    w = '0;
    for (int b = 0; b < width; b++) begin
      case (bg)
        BG_SOLID:        w[b] = 1'b0;
        BG_CHECKERBOARD: w[b] = a[0] ^ b[0];
        BG_ROW_STRIPE:   w[b] = a[0];
        default:         w[b] = b[0];
      endcase
      w[b] = w[b] ^ invert;
    end
    return w;
  endfunction

  // One pass over the selected memories; appends log entries and first fails.
  // An unselected memory is neither written nor read.
  function automatic void ref_march(fault_mem mems[$], repair_t reps[$], elem_t el[$], int depth,
                                    int bg, int pass, ref log_t log[$],
                                    ref int first_addr[$], ref logic [MAXW-1:0] first_bits[$],
                                    input bit [31:0] sel = '1);
    for (int e = 0; e < el.size(); e++) begin
      for (int i = 0; i < depth; i++) begin
        int a;
        a = (el[e].order == ORDER_DOWN) ? depth - 1 - i : i;
        for (int k = 0; k < el[e].nops; k++) begin
          march_op_e op;
          bit inv;
          bit rd;
          bit [31:0] mask;
          op   = elem_op(el[e], k);
          inv  = (op == MOP_W1) || (op == MOP_R1);
          rd   = (op == MOP_R0) || (op == MOP_R1);
          mask = '0;
          foreach (mems[m]) begin
            if (sel[m] && (a < mems[m].depth)) begin
              logic [MAXW-1:0] pat;
              pat = ref_pattern(bg, a, mems[m].width, inv);
              if (!rd) begin
                mems[m].write(a, pat, reps[m]);
              end else begin
                logic [MAXW-1:0] got;
                got = mems[m].read(a, reps[m]);
                if (got != pat) begin
                  mask[m] = 1'b1;
                  if (first_addr[m] < 0) begin
                    first_addr[m] = a;
                    first_bits[m] = got ^ pat;
                  end
                end
              end
            end
          end
          if (mask != '0) begin
            log_t l;
            l.pass = pass;
            l.elem = e;
            l.op   = k;
            l.addr = a;
            l.mask = mask;
            log.push_back(l);
          end
        end
      end
    end
  endfunction

endpackage
