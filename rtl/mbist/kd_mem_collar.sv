// =============================================================================
// kd_mem_collar.sv : SRAM test collar with compare, analyser and repair
// =============================================================================

module kd_mem_collar #(
  parameter int unsigned DEPTH      = 1024,
  parameter int unsigned WIDTH      = 32,
  parameter int unsigned RD_LAT     = 1,
  parameter int unsigned SPARE_ROWS = 4,
  parameter int unsigned SPARE_COLS = 2,
  localparam int unsigned AW        = $clog2(DEPTH)
) (
  input  logic                                                     i_clk,
  input  logic                                                     i_rst_n,
  input  logic                                                     i_lock,
  input  logic [kd_pkg::COLLAR_ID_W-1:0]                           i_collar_id,

  // Op bus
  input  kd_pkg::mop_t                                             i_mop,
  output logic                                                     o_fail,
  output logic                                                     o_rb_valid,
  output logic [kd_pkg::RB_W-1:0]                                  o_rb_data,

  // Functional port
  input  logic                                                     i_func_en,
  input  logic                                                     i_func_we,
  input  logic [AW-1:0]                                            i_func_addr,
  input  logic [WIDTH-1:0]                                         i_func_wdata,
  output logic [WIDTH-1:0]                                         o_func_rdata,

  // SRAM port
  output logic                                                     o_sram_en,
  output logic                                                     o_sram_we,
  output logic [AW-1:0]                                            o_sram_addr,
  output logic [WIDTH-1:0]                                         o_sram_wdata,
  input  logic [WIDTH-1:0]                                         i_sram_rdata,

  // Repair
  output logic [kd_pkg::MAX_SPARE_ROWS-1:0]                        o_srow_en,
  output logic [kd_pkg::MAX_SPARE_ROWS-1:0][AW-1:0]                o_srow_addr,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0]                        o_scol_en,
  output logic [kd_pkg::MAX_SPARE_COLS-1:0][kd_pkg::MEM_BIT_W-1:0] o_scol_bit
);

  import kd_pkg::*;
  import kd_mbist_pkg::*;

  localparam int unsigned NR        = MAX_SPARE_ROWS;
  localparam int unsigned NC        = MAX_SPARE_COLS;
  // Tag stages from the SRAM request to the aligned read data
  localparam int unsigned TAG_DEPTH = MEM_LAT_MAX + 2;
  // Read data stages: one capture plus the alignment to the longest latency
  localparam int unsigned RD_DEPTH  = MEM_LAT_MAX - RD_LAT + 1;

  typedef struct packed {
    logic          read;
    logic          start;
    logic          finish;
    logic [AW-1:0] addr;
    background_e   bg;
    logic          invert;
  } ctag_t;

  // The functions of the collar stay out of line in Verilator (no_inline_task).
  // Inlined, their temporaries are named per call site in each of the 128
  // collars of a quadrant bench, which doubles the C++ of the collar code.

  // Pattern of one word, see the data generation table
  function automatic logic [WIDTH-1:0] pattern(input background_e bg, input logic addr0,
                                               input logic invert);
    /* verilator no_inline_task */
    logic [WIDTH-1:0] alt;
    logic [WIDTH-1:0] word;
    for (int b = 0; b < WIDTH; b++) begin
      alt[b] = b[0];
    end
    case (bg)
      BG_CHECKERBOARD: word = addr0 ? ~alt : alt;
      BG_ROW_STRIPE:   word = {WIDTH{addr0}};
      BG_COL_STRIPE:   word = alt;
      default:         word = '0;
    endcase
    return word ^ {WIDTH{invert}};
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_n;

  kd_rst_sync u_rst_sync (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .o_rst_n (rst_n)
  );

  // ===========================================================================
  // Op bus input register and decode
  // ===========================================================================
  mop_t        mop_r;
  logic        hit;
  logic        in_range;
  logic        test_r;
  mbist_mode_e mode_r;
  logic        analyse;
  logic        cmd_write;
  logic        cmd_read;
  logic        cmd_start;
  logic        cmd_end;
  logic        cmd_abort;
  logic        cmd_apply;
  logic        cmd_set;
  logic        cmd_clear_soft;
  logic        cmd_readback;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mop_r <= '0;
    end else begin
      mop_r <= i_mop;
    end
  end

  assign hit      = mop_r.bcast || (mop_r.collar == i_collar_id);
  assign in_range = ({1'b0, mop_r.addr} < (MEM_ADDR_W + 1)'(DEPTH));
  assign analyse  = (mode_r != MMODE_MARCH);

  assign cmd_write      = hit && (mop_r.cmd == MCMD_WRITE) && test_r && in_range;
  assign cmd_read       = hit && (mop_r.cmd == MCMD_READ) && test_r && in_range;
  assign cmd_start      = hit && (mop_r.cmd == MCMD_RUN_START);
  assign cmd_end        = hit && (mop_r.cmd == MCMD_RUN_END);
  assign cmd_abort      = hit && (mop_r.cmd == MCMD_ABORT);
  assign cmd_apply      = hit && (mop_r.cmd == MCMD_APPLY);
  assign cmd_set        = hit && (mop_r.cmd == MCMD_SET_SPARE);
  assign cmd_clear_soft = hit && (mop_r.cmd == MCMD_CLEAR_SOFT);
  assign cmd_readback   = !mop_r.bcast && (mop_r.collar == i_collar_id) &&
                          (mop_r.cmd == MCMD_READBACK);

  // Test state and mode
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      test_r <= 1'b0;
      mode_r <= MMODE_MARCH;
    end else begin
      if (i_lock || cmd_end || cmd_abort) begin
        test_r <= 1'b0;
      end else if (cmd_start) begin
        test_r <= 1'b1;
      end
      if (cmd_start) begin
        mode_r <= mbist_mode_e'(mop_r.arg[MODE_W-1:0]);
      end
    end
  end

  // ===========================================================================
  // Request stage and test multiplexer
  // ===========================================================================
  logic             req_en_r;
  logic             req_we_r;
  logic [AW-1:0]    req_addr_r;
  logic [WIDTH-1:0] req_wdata_r;
  logic             use_test;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      req_en_r    <= 1'b0;
      req_we_r    <= 1'b0;
      req_addr_r  <= '0;
      req_wdata_r <= '0;
    end else begin
      req_en_r    <= (cmd_write || cmd_read) && !i_lock;
      req_we_r    <= cmd_write && !i_lock;
      req_addr_r  <= mop_r.addr[AW-1:0];
      req_wdata_r <= pattern(mop_r.bg, mop_r.addr[0], mop_r.invert);
    end
  end

  // Lock reaches the port without a register, so a test write never lands
  assign use_test     = test_r && !i_lock;
  assign o_sram_en    = use_test ? req_en_r : i_func_en;
  assign o_sram_we    = use_test ? req_we_r : i_func_we;
  assign o_sram_addr  = use_test ? req_addr_r : i_func_addr;
  assign o_sram_wdata = use_test ? req_wdata_r : i_func_wdata;
  assign o_func_rdata = i_sram_rdata;

  // ===========================================================================
  // Read alignment
  // ===========================================================================
  ctag_t [TAG_DEPTH-1:0]             tag_r;
  logic  [RD_DEPTH-1:0][WIDTH-1:0]   rd_r;
  logic                              flush;

  assign flush = i_lock || cmd_abort;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0].read   <= cmd_read && !flush;
      tag_r[0].start  <= cmd_start && !flush;
      tag_r[0].finish <= cmd_end && test_r && !flush;
      tag_r[0].addr   <= mop_r.addr[AW-1:0];
      tag_r[0].bg     <= mop_r.bg;
      tag_r[0].invert <= mop_r.invert;
      for (int k = 1; k < TAG_DEPTH; k++) begin
        tag_r[k] <= tag_r[k-1];
        if (flush) begin
          tag_r[k].read   <= 1'b0;
          tag_r[k].start  <= 1'b0;
          tag_r[k].finish <= 1'b0;
        end
      end
    end
  end

  // Data path flops need no reset
  always_ff @(posedge i_clk) begin
    rd_r[0] <= i_sram_rdata;
    for (int k = 1; k < RD_DEPTH; k++) begin
      rd_r[k] <= rd_r[k-1];
    end
  end

  // ===========================================================================
  // Compare
  // ===========================================================================
  ctag_t            al_tag;
  logic [WIDTH-1:0] al_data;
  logic             cmp_read_r;
  logic             cmp_start_r;
  logic             cmp_finish_r;
  logic [AW-1:0]    cmp_addr_r;
  logic [WIDTH-1:0] cmp_diff_r;
  logic [NR-1:0]    cmp_row_hit_r;

  assign al_tag  = tag_r[TAG_DEPTH-1];
  assign al_data = rd_r[RD_DEPTH-1];

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      cmp_read_r    <= 1'b0;
      cmp_start_r   <= 1'b0;
      cmp_finish_r  <= 1'b0;
      cmp_addr_r    <= '0;
      cmp_diff_r    <= '0;
      cmp_row_hit_r <= '0;
    end else begin
      cmp_read_r   <= al_tag.read && !flush;
      cmp_start_r  <= al_tag.start && !flush;
      cmp_finish_r <= al_tag.finish && !flush;
      cmp_addr_r   <= al_tag.addr;
      cmp_diff_r   <= al_data ^ pattern(al_tag.bg, al_tag.addr[0], al_tag.invert);
      for (int i = 0; i < NR; i++) begin
        cmp_row_hit_r[i] <= o_srow_en[i] && (o_srow_addr[i] == al_tag.addr);
      end
    end
  end

  // ===========================================================================
  // Fail, blame and analyser feed
  // ===========================================================================
  logic             any_fail;
  logic             any_row_hit;
  logic [WIDTH-1:0] col_mask;
  logic [NC-1:0][WIDTH-1:0] col_onehot;
  logic [WIDTH-1:0] ra_diff;
  logic [NR-1:0]    blame_row;
  logic [NC-1:0]    blame_col;
  logic             fail_r;
  logic             ra_valid_r;
  logic [AW-1:0]    ra_row_r;
  logic [WIDTH-1:0] ra_bits_r;
  logic             ra_finish_r;
  logic             ra_clear_r;
  logic             report_armed_r;
  logic             ra_done;
  logic             march_report;
  logic             ra_report;
  logic             pass_ok;
  logic             sticky_fail_r;
  logic             first_valid_r;
  logic [AW-1:0]    first_addr_r;
  logic [WIDTH-1:0] first_bits_r;

  assign any_fail    = cmp_read_r && (|cmp_diff_r);
  assign march_report = cmp_finish_r && !analyse;
  assign ra_report    = report_armed_r && ra_done;
  assign pass_ok      = cmp_finish_r && !sticky_fail_r;
  assign any_row_hit = |cmp_row_hit_r;
  assign ra_diff     = cmp_diff_r & ~col_mask;

  always_comb begin
    blame_row = '0;
    blame_col = '0;
    if (any_fail && analyse) begin
      blame_row = cmp_row_hit_r;
      for (int j = 0; j < NC; j++) begin
        blame_col[j] = !any_row_hit && o_scol_en[j] && (|(cmp_diff_r & col_onehot[j]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fail_r        <= 1'b0;
      ra_valid_r    <= 1'b0;
      ra_row_r      <= '0;
      ra_bits_r     <= '0;
      ra_finish_r   <= 1'b0;
      ra_clear_r    <= 1'b0;
      report_armed_r <= 1'b0;
      sticky_fail_r <= 1'b0;
      first_valid_r <= 1'b0;
      first_addr_r  <= '0;
      first_bits_r  <= '0;
    end else begin
      fail_r      <= any_fail || cmp_start_r || march_report || ra_report;
      ra_valid_r  <= any_fail && analyse && !any_row_hit && (|ra_diff);
      ra_row_r    <= cmp_addr_r;
      ra_bits_r   <= ra_diff;
      ra_finish_r <= cmp_finish_r && analyse;
      ra_clear_r  <= cmd_start;

      // One report per pass, withdrawn by an abort or a new pass
      if (cmd_start || flush || ra_report) begin
        report_armed_r <= 1'b0;
      end else if (cmp_finish_r && analyse) begin
        report_armed_r <= 1'b1;
      end

      if (cmd_start) begin
        sticky_fail_r <= 1'b0;
        first_valid_r <= 1'b0;
      end else if (any_fail) begin
        sticky_fail_r <= 1'b1;
        if (!first_valid_r) begin
          first_valid_r <= 1'b1;
          first_addr_r  <= cmp_addr_r;
          first_bits_r  <= cmp_diff_r;
        end
      end
    end
  end

  assign o_fail = fail_r;

  // ===========================================================================
  // Repair register and analyser
  // ===========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved argument bits
  set_spare_arg_t                   set_arg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NR-1:0]                    row_free;
  logic [NC-1:0]                    col_free;
  logic [NR-1:0]                    ra_row_free_r;
  logic [NC-1:0]                    ra_col_free_r;
  spare_t [NR-1:0]                  rows;
  spare_t [NC-1:0]                  cols;
  logic                             unrep;
  logic                             blame_any;
  logic                             unchecked;
  logic [SPARE_CNT_W-1:0]           rows_free_cnt;
  logic [SPARE_CNT_W-1:0]           rows_used_cnt;
  logic [SPARE_CNT_W-1:0]           rows_ret_cnt;
  logic [SPARE_COL_CNT_W-1:0]       cols_free_cnt;
  logic [SPARE_COL_CNT_W-1:0]       cols_used_cnt;
  logic [SPARE_COL_CNT_W-1:0]       cols_ret_cnt;
  logic                             ra_unrep;
  logic [NR-1:0]                    ra_row_use;
  logic [NR-1:0][AW-1:0]            ra_row_addr;
  logic [NC-1:0]                    ra_col_use;
  logic [NC-1:0][MEM_BIT_W-1:0]     ra_col_bit;

  assign set_arg = set_spare_arg_t'(mop_r.arg);

  kd_collar_repair #(
    .WIDTH      (WIDTH),
    .AW         (AW),
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
  ) u_repair (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_set           (cmd_set),
    .i_set_is_col    (set_arg.is_col),
    .i_set_index     (set_arg.index),
    .i_set_state     (set_arg.state),
    .i_set_origin    (set_arg.origin),
    .i_set_target    (mop_r.addr),
    .i_apply         (cmd_apply),
    .i_clear_soft    (cmd_clear_soft),
    .i_run_start     (cmd_start),
    .i_run_new       (cmd_start && !mop_r.arg[RUN_ARG_RETEST_BIT]),
    .i_pass_ok       (pass_ok),
    .i_blame_row     (blame_row),
    .i_blame_col     (blame_col),
    .i_ra_done       (ra_done),
    .i_ra_unrep      (ra_unrep),
    .i_ra_row_use    (ra_row_use),
    .i_ra_row_addr   (ra_row_addr),
    .i_ra_col_use    (ra_col_use),
    .i_ra_col_bit    (ra_col_bit),
    .o_srow_en       (o_srow_en),
    .o_srow_addr     (o_srow_addr),
    .o_scol_en       (o_scol_en),
    .o_scol_bit      (o_scol_bit),
    .o_col_mask      (col_mask),
    .o_col_onehot    (col_onehot),
    .o_row_free      (row_free),
    .o_col_free      (col_free),
    .o_rows          (rows),
    .o_cols          (cols),
    .o_unrep         (unrep),
    .o_blame_any     (blame_any),
    .o_unchecked     (unchecked),
    .o_rows_free_cnt (rows_free_cnt),
    .o_rows_used_cnt (rows_used_cnt),
    .o_rows_ret_cnt  (rows_ret_cnt),
    .o_cols_free_cnt (cols_free_cnt),
    .o_cols_used_cnt (cols_used_cnt),
    .o_cols_ret_cnt  (cols_ret_cnt)
  );

  // Free spares are frozen for the analyser from RUN_START on
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      ra_row_free_r <= '0;
      ra_col_free_r <= '0;
    end else if (cmd_start) begin
      ra_row_free_r <= row_free;
      ra_col_free_r <= col_free;
    end
  end

  kd_ra #(
    .WIDTH      (WIDTH),
    .AW         (AW),
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
  ) u_ra (
    .i_clk          (i_clk),
    .i_rst_n        (rst_n),
    .i_clear        (ra_clear_r),
    .i_row_free     (ra_row_free_r),
    .i_col_free     (ra_col_free_r),
    .i_fail_valid   (ra_valid_r),
    .i_fail_row     (ra_row_r),
    .i_fail_bits    (ra_bits_r),
    .i_finish       (ra_finish_r),
    .o_done         (ra_done),
    .o_unrepairable (ra_unrep),
    .o_row_use      (ra_row_use),
    .o_row_addr     (ra_row_addr),
    .o_col_use      (ra_col_use),
    .o_col_bit      (ra_col_bit)
  );

  // ===========================================================================
  // Read-back
  // ===========================================================================
  logic [MEM_BIT_W-1:0] first_lo_r;
  logic [MEM_BIT_W-1:0] first_hi_r;
  logic [DATA_W-1:0]    rb_word;

  // First-fail bit range in two stages of 16-bit groups, settled long before
  // any read-back can ask for it
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS  = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam int unsigned GIDX_W  = $clog2(GROUP_W);

  logic [GROUPS*GROUP_W-1:0]        first_pad;
  logic [GROUPS-1:0]                grp_any_r;
  logic [GROUPS-1:0][GIDX_W-1:0]    grp_lo_r;
  logic [GROUPS-1:0][GIDX_W-1:0]    grp_hi_r;

  assign first_pad = (GROUPS * GROUP_W)'(first_bits_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      grp_any_r <= '0;
      grp_lo_r  <= '0;
      grp_hi_r  <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        grp_any_r[g] <= |first_pad[g*GROUP_W+:GROUP_W];
        grp_lo_r[g]  <= '0;
        grp_hi_r[g]  <= '0;
        for (int b = GROUP_W - 1; b >= 0; b--) begin
          if (first_pad[g*GROUP_W+b]) begin
            grp_lo_r[g] <= GIDX_W'(b);
          end
        end
        for (int b = 0; b < GROUP_W; b++) begin
          if (first_pad[g*GROUP_W+b]) begin
            grp_hi_r[g] <= GIDX_W'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      first_lo_r <= '0;
      first_hi_r <= '0;
    end else begin
      first_lo_r <= '0;
      first_hi_r <= '0;
      for (int g = GROUPS - 1; g >= 0; g--) begin
        if (grp_any_r[g]) begin
          first_lo_r <= MEM_BIT_W'(g * GROUP_W) + MEM_BIT_W'(grp_lo_r[g]);
        end
      end
      for (int g = 0; g < GROUPS; g++) begin
        if (grp_any_r[g]) begin
          first_hi_r <= MEM_BIT_W'(g * GROUP_W) + MEM_BIT_W'(grp_hi_r[g]);
        end
      end
    end
  end

  function automatic logic [DATA_W-1:0] spare_word(input spare_t s);
    /* verilator no_inline_task */
    rb_spare_t w;
    w            = '0;
    w.dirty      = s.dirty;
    w.origin     = s.origin;
    w.state      = s.state;
    w.target     = s.target;
    return DATA_W'(w);
  endfunction

  always_comb begin
    rb_word = '0;
    case (mop_r.arg[3:0])
      RB_STATUS: begin
        rb_word[CST_FAIL_BIT]    = sticky_fail_r;
        rb_word[CST_RA_DONE_BIT] = ra_done;
        rb_word[CST_UNREP_BIT]   = unrep || (ra_done && ra_unrep);
        rb_word[CST_TEST_BIT]    = test_r;
        rb_word[CST_BLAME_BIT]   = blame_any;
        rb_word[CST_UNCHECKED_BIT] = unchecked;
        rb_word[CST_ROWS_FREE_LSB+:SPARE_CNT_W] = rows_free_cnt;
        rb_word[CST_ROWS_USED_LSB+:SPARE_CNT_W] = rows_used_cnt;
        rb_word[CST_ROWS_RET_LSB+:SPARE_CNT_W]  = rows_ret_cnt;
        rb_word[CST_COLS_FREE_LSB+:SPARE_COL_CNT_W] = cols_free_cnt;
        rb_word[CST_COLS_USED_LSB+:SPARE_COL_CNT_W] = cols_used_cnt;
        rb_word[CST_COLS_RET_LSB+:SPARE_COL_CNT_W]  = cols_ret_cnt;
      end
      RB_SPARE_ROW0: rb_word = spare_word(rows[0]);
      RB_SPARE_ROW1: rb_word = spare_word(rows[1]);
      RB_SPARE_ROW2: rb_word = spare_word(rows[2]);
      RB_SPARE_ROW3: rb_word = spare_word(rows[3]);
      RB_SPARE_COL0: rb_word = spare_word(cols[0]);
      RB_SPARE_COL1: rb_word = spare_word(cols[1]);
      RB_FIRST_ADDR: begin
        rb_word[FIRST_VALID_BIT] = first_valid_r;
        rb_word[AW-1:0]          = first_addr_r;
      end
      RB_FIRST_BITS: begin
        rb_word[FIRST_VALID_BIT]             = first_valid_r;
        rb_word[FIRST_LO_LSB+:MEM_BIT_W]     = first_lo_r;
        rb_word[FIRST_HI_LSB+:MEM_BIT_W]     = first_hi_r;
      end
      RB_GEOMETRY: begin
        rb_word[GEO_DEPTH_LSB+:16] = 16'(DEPTH);
        rb_word[GEO_WIDTH_LSB+:8]  = 8'(WIDTH);
        rb_word[GEO_LAT_LSB+:2]    = 2'(RD_LAT);
        rb_word[GEO_SROW_LSB+:3]   = 3'(SPARE_ROWS);
        rb_word[GEO_SCOL_LSB+:2]   = 2'(SPARE_COLS);
      end
      default: rb_word = '0;
    endcase
  end

  kd_collar_rb u_rb (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_req      (cmd_readback),
    .i_word     (rb_word),
    .o_rb_valid (o_rb_valid),
    .o_rb_data  (o_rb_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= MEM_DEPTH_MIN && DEPTH <= MEM_DEPTH_MAX) else $fatal(1, "DEPTH range");
    assert (WIDTH >= MEM_WIDTH_MIN && WIDTH <= MEM_WIDTH_MAX) else $fatal(1, "WIDTH range");
    assert (RD_LAT >= 1 && RD_LAT <= MEM_LAT_MAX) else $fatal(1, "RD_LAT range");
    assert (SPARE_ROWS <= MAX_SPARE_ROWS && SPARE_COLS <= MAX_SPARE_COLS)
      else $fatal(1, "spare count range");
  end

  a_no_test_write_locked : assert property (@(posedge i_clk) disable iff (!rst_n)
    i_lock |-> (o_sram_we == i_func_we) && (o_sram_en == i_func_en));
  a_fail_only_after_read : assert property (@(posedge i_clk) disable iff (!rst_n)
    o_fail |-> $past(cmp_read_r || cmp_start_r || march_report || ra_report));
  a_report_once : assert property (@(posedge i_clk) disable iff (!rst_n)
    ra_report |=> !ra_report);
  a_events_apart : assert property (@(posedge i_clk) disable iff (!rst_n)
    $onehot0({cmp_read_r, cmp_start_r, cmp_finish_r, ra_report}));
  a_ra_fail_nonzero : assert property (@(posedge i_clk) disable iff (!rst_n)
    ra_valid_r |-> (ra_bits_r != '0));
`endif

endmodule
