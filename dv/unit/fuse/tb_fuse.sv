// =============================================================================
// tb_fuse.sv : fuse controller bench with eFuse and collar models
// =============================================================================

`timescale 1ns / 1ps

module tb_fuse;

  import kd_pkg::*;
  import kd_fuse_pkg::*;
  import kd_fuse_ref_pkg::*;

  localparam int unsigned COLLARS_PRESENT = 8;
  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic lock = 1'b0;
  always #1.3 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT and models
  // ---------------------------------------------------------------------------
  logic                              reg_valid;
  reg_req_t                          reg_req;
  logic                              reg_rsp_valid;
  reg_rsp_t                          reg_rsp;
  logic [FUSE_AW-1:0]                fuse_addr;
  logic [FUSE_BIT_W-1:0]             fuse_bit;
  logic                              fuse_read;
  logic                              fuse_prog;
  logic [DATA_W-1:0]                 fuse_rdata;
  logic [NUM_MBIST-1:0]              mop_valid;
  logic [NUM_MBIST-1:0]              mop_ready;
  mop_t                              mop;
  logic [NUM_MBIST-1:0]              rb_valid;
  logic [NUM_MBIST-1:0][DATA_W-1:0]  rb_data;
  logic                              lc_valid;
  logic                              lc_unlocked;
  logic                              boot_done;
  logic                              boot_error;
  logic                              busy;
  logic                              func_rst_n;
  logic                              irq_crc;
  logic                              irq_program;
  logic                              prog_block = 1'b0;

  kd_fuse_ctrl dut (
    .i_clk           (clk),
    .i_rst_n         (rst_n),
    .i_lock          (lock),
    .i_reg_valid     (reg_valid),
    .i_reg_req       (reg_req),
    .o_reg_rsp_valid (reg_rsp_valid),
    .o_reg_rsp       (reg_rsp),
    .o_fuse_addr     (fuse_addr),
    .o_fuse_bit      (fuse_bit),
    .o_fuse_read     (fuse_read),
    .o_fuse_prog     (fuse_prog),
    .i_fuse_rdata    (fuse_rdata),
    .o_mop_valid     (mop_valid),
    .i_mop_ready     (mop_ready),
    .o_mop           (mop),
    .i_rb_valid      (rb_valid),
    .i_rb_data       (rb_data),
    .o_lc_valid      (lc_valid),
    .o_lc_unlocked   (lc_unlocked),
    .o_boot_done     (boot_done),
    .o_boot_error    (boot_error),
    .o_busy          (busy),
    .o_func_rst_n    (func_rst_n),
    .i_prog_block    (prog_block),
    .o_irq_crc       (irq_crc),
    .o_irq_program   (irq_program)
  );

  kd_efuse_model #(
    .ACCESS_CYCLES (3),
    .PULSE_MIN     (32),
    .PULSE_MAX     (256),
    .RECOVER_MIN   (4)
  ) u_efuse (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read),
    .i_prog  (fuse_prog),
    .o_rdata (fuse_rdata)
  );

  // ---------------------------------------------------------------------------
  // Collar repair registers behind each op bus
  // ---------------------------------------------------------------------------
  typedef struct {
    spare_state_e  state;
    spare_origin_e origin;
    bit            dirty;
    int unsigned   target;
  } spare_t;

  spare_t      spares [NUM_MBIST][COLLARS_PER_MBIST][SPARES_PER_MEM];
  int unsigned seed;
  int unsigned cycle;
  int unsigned errors;
  int unsigned irq_crc_count;
  int unsigned irq_program_count;
  int unsigned lc_valid_count;
  bit          last_lc_unlocked;
  int unsigned prog_pulses;
  int unsigned mop_sent;
  logic        fuse_prog_q;

  // Collar population and read-back latency, widened by the reset sweep to
  // keep its program walks short
  int unsigned collars_present = COLLARS_PRESENT;
  int unsigned rb_delay_span   = 5;

  function automatic void clear_spares();
    foreach (spares[c, k, s]) begin
      spares[c][k][s] = '{state: SPARE_FREE, origin: ORIGIN_FUSE, dirty: 1'b0, target: 0};
    end
  endfunction

  function automatic int unsigned spare_slot(input set_spare_arg_t arg);
    return arg.is_col ? MAX_SPARE_ROWS + 32'(arg.index) : 32'(arg.index);
  endfunction

  for (genvar c = 0; c < NUM_MBIST; c++) begin : g_ctrl
    int unsigned rb_delay;
    logic [DATA_W-1:0] rb_word;
    bit          rb_pending;

    always @(posedge clk) begin
      mop_ready[c] <= ($urandom % 4) != 0;
      rb_valid[c]  <= 1'b0;
      if (rb_pending) begin
        if (rb_delay == 0) begin
          rb_valid[c] <= 1'b1;
          rb_data[c]  <= rb_word;
          rb_pending  = 1'b0;
        end else begin
          rb_delay--;
        end
      end
      if (rst_n && mop_valid[c] && mop_ready[c]) begin
        set_spare_arg_t arg;
        arg = set_spare_arg_t'(mop.arg);
        case (mop.cmd)
          MCMD_SET_SPARE: begin
            int unsigned slot;
            slot = spare_slot(arg);
            if (mop.collar < collars_present && slot < SPARES_PER_MEM) begin
              spares[c][mop.collar][slot].state  = arg.state;
              spares[c][mop.collar][slot].origin = arg.origin;
              spares[c][mop.collar][slot].target = 32'(mop.addr);
              if (arg.origin == ORIGIN_FUSE) begin
                spares[c][mop.collar][slot].dirty = 1'b0;
              end
            end
          end
          MCMD_READBACK: begin
            if (mop.collar < collars_present) begin
              rb_spare_t w;
              spare_t    sp;
              sp = spares[c][mop.collar][mop.arg - 16'(RB_SPARE_ROW0)];
              w  = '0;
              w.dirty  = sp.dirty;
              w.origin = sp.origin;
              w.state  = sp.state;
              w.target = MEM_ADDR_W'(sp.target);
              rb_word    = 32'(w);
              rb_delay   = 1 + ($urandom % rb_delay_span);
              rb_pending = 1'b1;
            end
          end
          default: begin
            errors++;
            $display("ERROR unexpected op-bus command %0d on controller %0d", mop.cmd, c);
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog and event counters
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: cycle limit %0d reached", WATCHDOG_CYCLES);
      $fatal(1);
    end
    if (irq_crc) irq_crc_count++;
    if (irq_program) irq_program_count++;
    if (fuse_prog && !fuse_prog_q) prog_pulses++;
    if (rst_n && (mop_valid & mop_ready) != '0) mop_sent++;
    fuse_prog_q <= fuse_prog;
    if (lc_valid) begin
      lc_valid_count++;
      last_lc_unlocked = lc_unlocked;
    end
    if (!boot_done && func_rst_n) begin
      errors++;
      $display("ERROR functional reset released before boot done");
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_access_strb(input bit write, input logic [7:0] offset,
                                 input logic [31:0] wdata, input logic [3:0] wstrb,
                                 output logic [31:0] rdata, output bit error);
    @(posedge clk);
    reg_valid         <= 1'b1;
    reg_req.master    <= MASTER_APB;
    reg_req.write     <= write;
    reg_req.addr      <= {BLOCK_FUSE, offset};
    reg_req.wdata     <= wdata;
    reg_req.wstrb     <= wstrb;
    @(posedge clk);
    reg_valid <= 1'b0;
    while (!reg_rsp_valid) @(posedge clk);
    rdata = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic reg_access(input bit write, input logic [7:0] offset, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    reg_access_strb(write, offset, wdata, 4'hF, rdata, error);
  endtask

  task automatic reg_read(input logic [7:0] offset, output logic [31:0] rdata);
    bit error;
    reg_access(1'b0, offset, '0, rdata, error);
    if (error) begin
      errors++;
      $display("ERROR read of 0x%02h answered error", offset);
    end
  endtask

  task automatic check(input bit cond, input string what);
    if (!cond) begin
      errors++;
      $display("ERROR at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fuse image helpers
  // ---------------------------------------------------------------------------
  int unsigned next_word;

  task automatic fuse_blank();
    for (int i = 0; i < FUSE_WORDS; i++) begin
      u_efuse.preload(i, '0);
      u_efuse.set_weak(i, '0);
    end
    next_word = REPAIR_BASE;
  endtask

  task automatic fuse_lifecycle(input logic [31:0] copy0, input logic [31:0] copy_rest);
    u_efuse.preload(0, copy0);
    for (int i = 1; i < LIFECYCLE_COPIES; i++) u_efuse.preload(i, copy_rest);
  endtask

  task automatic fuse_append(input ref_entry_t entries[$], input bit corrupt);
    logic [31:0] block[$];
    build_block(entries, block);
    if (corrupt) begin
      block[1] ^= 32'h0000_0100;
    end
    foreach (block[i]) u_efuse.preload(next_word + i, block[i]);
    next_word += block.size();
  endtask

  // Expected collar state after applying entries in order
  spare_t expect_spares [NUM_MBIST][COLLARS_PER_MBIST][SPARES_PER_MEM];

  function automatic void expect_clear();
    foreach (expect_spares[c, k, s]) begin
      expect_spares[c][k][s] = '{state: SPARE_FREE, origin: ORIGIN_FUSE, dirty: 1'b0, target: 0};
    end
  endfunction

  function automatic void expect_apply(input ref_entry_t entries[$]);
    foreach (entries[i]) begin
      int unsigned c;
      int unsigned k;
      int unsigned s;
      c = entries[i].mem_id >> 5;
      k = entries[i].mem_id & 31;
      s = entries[i].is_col ? MAX_SPARE_ROWS + entries[i].index : entries[i].index;
      expect_spares[c][k][s].state  = entries[i].retired ? SPARE_RETIRED : SPARE_USED;
      expect_spares[c][k][s].origin = ORIGIN_FUSE;
      expect_spares[c][k][s].dirty  = 1'b0;
      expect_spares[c][k][s].target = entries[i].retired ? 0 : entries[i].target;
    end
  endfunction

  task automatic compare_spares(input string where);
    foreach (spares[c, k, s]) begin
      if (k < collars_present) begin
        if (spares[c][k][s].state != expect_spares[c][k][s].state
            || (spares[c][k][s].state == SPARE_USED
                && spares[c][k][s].target != expect_spares[c][k][s].target)
            || spares[c][k][s].dirty != expect_spares[c][k][s].dirty) begin
          errors++;
          $display("ERROR %s: controller %0d collar %0d spare %0d state %0d target %0d dirty %0d, expected %0d %0d %0d",
                   where, c, k, s, spares[c][k][s].state, spares[c][k][s].target, spares[c][k][s].dirty,
                   expect_spares[c][k][s].state, expect_spares[c][k][s].target, expect_spares[c][k][s].dirty);
        end
      end
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_boot();
    int unsigned start;
    start = cycle;
    while (!boot_done) @(posedge clk);
    repeat (3) @(posedge clk);
    check(func_rst_n, "functional reset released after boot");
    $display("boot took %0d cycles", cycle - start);
  endtask

  // The done bit and code follow the busy bit by one cycle, so the status is
  // read again once busy reads low
  task automatic wait_program(output logic [31:0] status);
    do begin
      repeat (50) @(posedge clk);
      reg_read(FUSE_STATUS, status);
    end while (status[ST_PROG_BUSY_BIT]);
    reg_read(FUSE_STATUS, status);
  endtask

  function automatic ref_entry_t entry(input int unsigned mem_id, input bit is_col,
                                       input int unsigned index, input bit retired,
                                       input int unsigned target);
    return '{mem_id: mem_id, is_col: is_col, index: index, retired: retired, target: target};
  endfunction

  task automatic expect_reg(input logic [7:0] offset, input logic [31:0] expected,
                            input string name);
    logic [31:0] value;
    reg_read(offset, value);
    check(value == expected, $sformatf("%s reads 0x%08h, expected 0x%08h", name, value, expected));
  endtask

  task automatic expect_write_error(input logic [7:0] offset, input string name);
    logic [31:0] value;
    bit          error;
    reg_access(1'b1, offset, 32'hFFFF_FFFF, value, error);
    check(error, $sformatf("write to %s answers error", name));
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_boot_apply();
    ref_entry_t a[$];
    ref_entry_t b[$];
    logic [31:0] value;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(0, 0, 0, 0, 100), entry(0, 1, 1, 0, 71), entry(33, 0, 3, 0, 16383),
          entry(66, 1, 0, 0, 143), entry(99, 0, 2, 0, 5)};
    b = '{entry(0, 0, 0, 1, 0), entry(0, 0, 1, 0, 100), entry(99, 0, 2, 0, 6)};
    fuse_append(a, 1'b0);
    fuse_append(b, 1'b0);
    expect_clear();
    expect_apply(a);
    expect_apply(b);
    do_reset();
    wait_boot();
    compare_spares("boot");
    check(lc_valid_count == 1 && last_lc_unlocked, "blank lifecycle reads unlocked");
    check(!boot_error, "no boot error");
    reg_read(FUSE_BLOCKS, value);
    check(value[23:0] == 24'h00_0202, $sformatf("blocks found/applied/failed 0x%06h", value[23:0]));
    reg_read(FUSE_NEXT_FREE, value);
    check(value == next_word, $sformatf("next free %0d, expected %0d", value, next_word));
  endtask

  task automatic test_boot_crc();
    ref_entry_t a[$];
    ref_entry_t b[$];
    ref_entry_t c[$];
    logic [31:0] value;
    bit error;
    fuse_blank();
    fuse_lifecycle(LC_LOCKED, LC_LOCKED);
    a = '{entry(1, 0, 0, 0, 10)};
    b = '{entry(2, 0, 0, 0, 20), entry(2, 0, 1, 0, 21)};
    c = '{entry(3, 1, 1, 0, 7)};
    fuse_append(a, 1'b0);
    fuse_append(b, 1'b1);
    fuse_append(c, 1'b0);
    expect_clear();
    expect_apply(a);
    expect_apply(c);
    do_reset();
    wait_boot();
    compare_spares("boot with CRC error");
    check(boot_error, "CRC error sticky");
    check(irq_crc_count == 1, $sformatf("one CRC interrupt, saw %0d", irq_crc_count));
    check(lc_valid_count == 1 && !last_lc_unlocked, "locked lifecycle reads locked");
    reg_read(FUSE_BLOCKS, value);
    check(value[23:0] == 24'h01_0203, $sformatf("blocks found/applied/failed 0x%06h", value[23:0]));
    reg_access(1'b1, FUSE_CTRL, 32'h1, value, error);
    check(error, "program refused after a boot CRC error");
    reg_read(FUSE_STATUS, value);
    check(value[ST_PROG_CODE_LSB +: 4] == PROG_ERR_CRC, "refusal code is CRC");
  endtask

  task automatic test_lifecycle();
    fuse_blank();
    fuse_lifecycle(LC_BLANK, 32'h0000_0001);
    do_reset();
    wait_boot();
    check(!last_lc_unlocked, "inconsistent lifecycle reads locked");
    fuse_lifecycle(32'h0000_0010, 32'h0000_0010);
    do_reset();
    wait_boot();
    check(!last_lc_unlocked, "unknown lifecycle value reads locked");
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    do_reset();
    wait_boot();
    check(last_lc_unlocked, "blank lifecycle reads unlocked");
  endtask

  task automatic test_program();
    ref_entry_t a[$];
    ref_entry_t soft_entries[$];
    ref_entry_t merged[$];
    logic [31:0] block[$];
    logic [31:0] status;
    logic [31:0] value;
    bit          error;
    int unsigned base;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(5, 0, 0, 0, 100), entry(40, 1, 0, 0, 3)};
    fuse_append(a, 1'b0);
    expect_clear();
    expect_apply(a);
    do_reset();
    wait_boot();
    compare_spares("boot before program");
    base = next_word;

    // Field retest: memory 5 retires fused row spare 0 and moves row 100 to
    // spare 1; memory 70 gains a soft column; memory 127 is absent.
    spares[0][5][0].state = SPARE_RETIRED;
    spares[0][5][0].dirty = 1'b1;
    spares[0][5][1] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 100};
    spares[2][6][5] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 130};
    soft_entries = '{entry(5, 0, 0, 1, 0), entry(5, 0, 1, 0, 100), entry(70, 1, 1, 0, 130)};

    reg_access(1'b1, FUSE_CTRL, 32'h1, value, error);
    check(!error, "program accepted");
    wait_program(status);
    check(status[ST_PROG_DONE_BIT] && !status[ST_PROG_ERROR_BIT]
          && status[ST_PROG_CODE_LSB +: 4] == PROG_OK,
          $sformatf("program status 0x%08h", status));
    check(irq_program_count == 1, "program interrupt");
    check(u_efuse.violations == 0, "no eFuse timing violations");

    build_block(soft_entries, block);
    foreach (block[i]) begin
      check(u_efuse.peek(base + i) == block[i],
            $sformatf("fuse word %0d is 0x%08h, expected 0x%08h", base + i, u_efuse.peek(base + i), block[i]));
    end
    reg_read(FUSE_NEXT_FREE, value);
    check(value == base + block.size(), "next free after program");

    expect_apply(soft_entries);
    compare_spares("commit after program");

    // A reboot reproduces the merged repair
    clear_spares();
    do_reset();
    wait_boot();
    merged = a;
    foreach (soft_entries[i]) merged.push_back(soft_entries[i]);
    expect_clear();
    expect_apply(merged);
    compare_spares("reboot after program");
    check(!boot_error, "no boot error after program");

    // Nothing soft_entries left: the command has nothing to write
    reg_access(1'b1, FUSE_CTRL, 32'h1, value, error);
    check(!error, "second program accepted");
    wait_program(status);
    check(status[ST_PROG_CODE_LSB +: 4] == PROG_NOTHING, "nothing to program");
  endtask

  task automatic test_lc_lock_and_window();
    logic [31:0] value;
    bit          error;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    u_efuse.preload(200, 32'h1234_5678);
    u_efuse.preload(201, 32'h9ABC_DEF0);
    do_reset();
    wait_boot();
    reg_access(1'b1, FUSE_ARRAY_ADDR, 32'd200, value, error);
    reg_read(FUSE_ARRAY_DATA, value);
    check(value == 32'h1234_5678, $sformatf("window word 200 0x%08h", value));
    reg_read(FUSE_ARRAY_DATA, value);
    check(value == 32'h9ABC_DEF0, $sformatf("window word 201 0x%08h", value));
    lc_valid_count = 0;
    reg_access(1'b1, FUSE_CTRL, 32'h2, value, error);
    check(!error, "lifecycle lock accepted");
    repeat (200) @(posedge clk);
    while (busy) @(posedge clk);
    check(lc_valid_count == 1 && !last_lc_unlocked, "lifecycle lock reports locked");
    for (int i = 0; i < LIFECYCLE_COPIES; i++) begin
      check(u_efuse.peek(i) == LC_LOCKED, "lifecycle copy programmed");
    end
    check(u_efuse.violations == 0, "no eFuse timing violations");
  endtask

  // A lock whose pulses are too short leaves the copies blank, and the
  // controller reports that truthfully instead of claiming the lock
  task automatic test_lc_lock_fail();
    logic [31:0] value;
    bit          error;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    do_reset();
    wait_boot();
    reg_access(1'b1, FUSE_T_PULSE, 32'd16, value, error);
    check(!error, "short pulse width accepted");
    lc_valid_count = 0;
    reg_access(1'b1, FUSE_CTRL, 32'h2, value, error);
    check(!error, "lifecycle lock accepted");
    repeat (200) @(posedge clk);
    while (busy) @(posedge clk);
    check(u_efuse.violations > 0, "the model saw the short pulses");
    check(lc_valid_count == 1 && last_lc_unlocked, "failed lifecycle lock reports unlocked");
    reg_read(FUSE_LIFECYCLE, value);
    check(value[2:0] == 3'b111, $sformatf("LIFECYCLE 0x%0h after a failed lock", value));
    for (int i = 0; i < LIFECYCLE_COPIES; i++) begin
      check(u_efuse.peek(i) == LC_BLANK, "lifecycle copy left blank");
    end
  endtask

  // Register map: reset values, refusals during boot, byte strobes, read-only
  // and unmapped offsets, the clear command and the defaults after reset
  task automatic test_regs();
    ref_entry_t  a[$];
    logic [31:0] value;
    logic [31:0] status;
    bit          error;
    int unsigned start;
    int unsigned boot_cycles;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(3, 0, 0, 0, 17), entry(9, 1, 0, 0, 40), entry(64, 0, 1, 0, 300)};
    fuse_append(a, 1'b0);
    expect_clear();
    expect_apply(a);
    do_reset();
    start = cycle;

    // Refused while the boot runs
    reg_access(1'b1, FUSE_T_READ, 32'h9, value, error);
    check(error, "T_READ write during boot answers error");
    reg_access(1'b1, FUSE_T_PULSE, 32'h99, value, error);
    check(error, "T_PULSE write during boot answers error");
    reg_access(1'b1, FUSE_T_RECOVER, 32'h19, value, error);
    check(error, "T_RECOVER write during boot answers error");
    reg_access(1'b0, FUSE_ARRAY_DATA, '0, value, error);
    check(error, "ARRAY_DATA read during boot answers error");
    reg_read(FUSE_STATUS, status);
    check(status[ST_BOOT_BUSY_BIT], "boot still busy after the refused accesses");
    while (!boot_done) @(posedge clk);
    boot_cycles = cycle - start;
    repeat (3) @(posedge clk);
    compare_spares("boot");

    // Values after boot
    expect_reg(FUSE_CTRL, '0, "CTRL");
    expect_reg(FUSE_T_READ, 32'(T_READ_DEFAULT), "T_READ");
    expect_reg(FUSE_T_PULSE, 32'(T_PULSE_DEFAULT), "T_PULSE");
    expect_reg(FUSE_T_RECOVER, 32'(T_RECOVER_DEFAULT), "T_RECOVER");
    expect_reg(FUSE_ARRAY_ADDR, '0, "ARRAY_ADDR");
    expect_reg(FUSE_PROG_BITS, '0, "PROG_BITS");
    expect_reg(FUSE_NEXT_FREE, next_word, "NEXT_FREE");
    expect_reg(FUSE_BLOCKS, 32'h0000_0101, "BLOCKS");
    expect_reg(FUSE_LIFECYCLE, 32'h7, "LIFECYCLE");
    reg_read(FUSE_BOOT_CYCLES, value);
    check((value + 2 >= boot_cycles) && (value <= boot_cycles + 2),
          $sformatf("BOOT_CYCLES %0d, boot seen to take %0d", value, boot_cycles));

    // Byte strobes
    reg_access_strb(1'b1, FUSE_T_PULSE, 32'h0000_1234, 4'b0001, value, error);
    check(!error, "T_PULSE low byte write");
    expect_reg(FUSE_T_PULSE, 32'h0000_0034, "T_PULSE after its low byte");
    reg_access_strb(1'b1, FUSE_T_PULSE, 32'h0000_AB00, 4'b0010, value, error);
    expect_reg(FUSE_T_PULSE, 32'h0000_AB34, "T_PULSE after its high byte");
    reg_access_strb(1'b1, FUSE_T_RECOVER, 32'h0000_5678, 4'b0010, value, error);
    check(!error, "T_RECOVER high byte write");
    expect_reg(FUSE_T_RECOVER, 32'h0000_5608, "T_RECOVER after its high byte");
    reg_access_strb(1'b1, FUSE_T_RECOVER, 32'h0000_0077, 4'b0001, value, error);
    expect_reg(FUSE_T_RECOVER, 32'h0000_5677, "T_RECOVER after its low byte");
    reg_access_strb(1'b1, FUSE_T_READ, 32'h0000_0700, 4'b0010, value, error);
    expect_reg(FUSE_T_READ, 32'(T_READ_DEFAULT), "T_READ after a strobe outside its field");
    reg_access_strb(1'b1, FUSE_T_READ, 32'h0000_0007, 4'b0001, value, error);
    check(!error, "T_READ write");
    expect_reg(FUSE_T_READ, 32'h7, "T_READ");

    // Read-only and unmapped offsets
    expect_write_error(FUSE_STATUS, "STATUS");
    expect_write_error(FUSE_BOOT_CYCLES, "BOOT_CYCLES");
    expect_write_error(FUSE_BLOCKS, "BLOCKS");
    expect_write_error(FUSE_NEXT_FREE, "NEXT_FREE");
    expect_write_error(FUSE_ARRAY_DATA, "ARRAY_DATA");
    expect_write_error(FUSE_LIFECYCLE, "LIFECYCLE");
    expect_write_error(FUSE_PROG_BITS, "PROG_BITS");
    expect_write_error(8'h30, "offset 0x30");
    expect_write_error(8'h15, "misaligned offset 0x15");
    reg_access(1'b0, 8'h30, '0, value, error);
    check(error, "read of offset 0x30 answers error");
    reg_access(1'b0, 8'hFC, '0, value, error);
    check(error, "read of offset 0xFC answers error");
    expect_reg(FUSE_NEXT_FREE, next_word, "NEXT_FREE after the refused writes");
    expect_reg(FUSE_BLOCKS, 32'h0000_0101, "BLOCKS after the refused writes");

    // A CTRL write with no command bit changes nothing
    reg_read(FUSE_STATUS, status);
    reg_access(1'b1, FUSE_CTRL, 32'h0, value, error);
    expect_reg(FUSE_STATUS, status, "STATUS after an empty CTRL write");

    // Nothing to program, then the clear command
    reg_access(1'b1, FUSE_CTRL, 32'h1, value, error);
    wait_program(status);
    check(status[ST_PROG_DONE_BIT] && (status[ST_PROG_CODE_LSB +: 4] == PROG_NOTHING),
          $sformatf("program with nothing to write, status 0x%08h", status));
    reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_CLEAR_BIT, value, error);
    check(!error, "clear command accepted");
    reg_read(FUSE_STATUS, status);
    check(!status[ST_PROG_DONE_BIT] && !status[ST_PROG_ERROR_BIT]
          && (status[ST_PROG_CODE_LSB +: 4] == PROG_OK),
          $sformatf("status after clear 0x%08h", status));

    // Functional reset restores the timing defaults
    clear_spares();
    do_reset();
    wait_boot();
    expect_reg(FUSE_T_READ, 32'(T_READ_DEFAULT), "T_READ after reset");
    expect_reg(FUSE_T_PULSE, 32'(T_PULSE_DEFAULT), "T_PULSE after reset");
    expect_reg(FUSE_T_RECOVER, 32'(T_RECOVER_DEFAULT), "T_RECOVER after reset");
  endtask


  // Program command refused while the scheduler blocks it
  task automatic expect_refused(input prog_code_e code, input string what);
    logic [31:0] value;
    logic [31:0] status;
    bit          error;
    int unsigned pulses;
    int unsigned sent;
    int unsigned programs;
    int unsigned free_before;
    pulses   = prog_pulses;
    sent     = mop_sent;
    programs = irq_program_count;
    reg_read(FUSE_NEXT_FREE, free_before);
    reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_PROGRAM_BIT, value, error);
    check(error, $sformatf("%s: program answers error", what));
    repeat (300) @(posedge clk);
    reg_read(FUSE_STATUS, status);
    check(status[ST_PROG_CODE_LSB +: 4] == code,
          $sformatf("%s: code %0d, expected %0d", what, status[ST_PROG_CODE_LSB +: 4], code));
    check(!status[ST_PROG_BUSY_BIT], $sformatf("%s: no command running", what));
    check(prog_pulses == pulses, $sformatf("%s: %0d program pulses", what, prog_pulses - pulses));
    check(mop_sent == sent, $sformatf("%s: %0d op-bus commands", what, mop_sent - sent));
    check(irq_program_count == programs, $sformatf("%s: program interrupt", what));
    reg_read(FUSE_NEXT_FREE, value);
    check(value == free_before, $sformatf("%s: NEXT_FREE %0d, was %0d", what, value, free_before));
    check(!busy, $sformatf("%s: o_busy", what));
  endtask

  task automatic test_prog_block();
    ref_entry_t  a[$];
    ref_entry_t  soft_entries[$];
    logic [31:0] block[$];
    logic [31:0] image[];
    logic [31:0] status;
    logic [31:0] value;
    bit          error;
    int unsigned base;
    int unsigned pulses;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(12, 0, 1, 0, 300)};
    fuse_append(a, 1'b0);
    expect_clear();
    expect_apply(a);
    do_reset();
    wait_boot();
    compare_spares("boot");
    base = next_word;

    // A checked soft change is waiting to be programmed
    spares[1][3][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 77};
    soft_entries = '{entry(35, 0, 0, 0, 77)};
    image = new[FUSE_WORDS];
    foreach (image[i]) image[i] = u_efuse.peek(i);

    // Blocked: refused with its own code, nothing read or programmed
    @(posedge clk);
    prog_block <= 1'b1;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    expect_refused(PROG_ERR_BLOCKED, "blocked");
    foreach (image[i]) begin
      if (u_efuse.peek(i) != image[i]) begin
        check(1'b0, $sformatf("blocked: fuse word %0d changed", i));
        break;
      end
    end

    // Locked comes first; the timing registers and the window still work
    lock <= 1'b1;
    @(posedge clk);
    expect_refused(PROG_ERR_LOCKED, "blocked and locked");
    lock <= 1'b0;
    @(posedge clk);
    reg_access(1'b1, FUSE_T_RECOVER, 32'd40, value, error);
    check(!error, "blocked: T_RECOVER write accepted");
    reg_read(FUSE_T_RECOVER, value);
    check(value == 40, $sformatf("blocked: T_RECOVER 0x%0h", value));
    reg_access(1'b1, FUSE_ARRAY_ADDR, REPAIR_BASE, value, error);
    reg_read(FUSE_ARRAY_DATA, value);
    check(value == image[REPAIR_BASE], $sformatf("blocked: window word 0x%08h", value));
    reg_access(1'b1, FUSE_T_RECOVER, 32'(T_RECOVER_DEFAULT), value, error);

    // Unblocked: the same command programs the change
    prog_block <= 1'b0;
    @(posedge clk);
    pulses = prog_pulses;
    reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_PROGRAM_BIT, value, error);
    check(!error, "unblocked: program accepted");

    // A block raised while the command runs does not stop it
    repeat ($urandom_range(2, 40)) @(posedge clk);
    prog_block <= 1'b1;
    wait_program(status);
    check(status[ST_PROG_DONE_BIT] && !status[ST_PROG_ERROR_BIT]
          && status[ST_PROG_CODE_LSB +: 4] == PROG_OK,
          $sformatf("unblocked: program status 0x%08h", status));
    check(prog_pulses > pulses, "unblocked: fuse bits programmed");
    build_block(soft_entries, block);
    foreach (block[i]) begin
      check(u_efuse.peek(base + i) == block[i],
            $sformatf("unblocked: fuse word %0d is 0x%08h, expected 0x%08h", base + i,
                      u_efuse.peek(base + i), block[i]));
    end
    expect_apply(soft_entries);
    compare_spares("after the program");

    // The lifecycle lock command is not blocked
    lc_valid_count = 0;
    reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_LC_LOCK_BIT, value, error);
    check(!error, "blocked: lifecycle lock accepted");
    repeat (200) @(posedge clk);
    while (busy) @(posedge clk);
    check(lc_valid_count == 1 && !last_lc_unlocked, "blocked: lifecycle lock reports locked");
    prog_block <= 1'b0;
  endtask

  // Blocked ahead of a sticky boot CRC error
  task automatic test_prog_block_crc();
    ref_entry_t a[$];
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(1, 0, 0, 0, 10)};
    fuse_append(a, 1'b1);
    do_reset();
    wait_boot();
    check(boot_error, "CRC error sticky");
    @(posedge clk);
    prog_block <= 1'b1;
    @(posedge clk);
    expect_refused(PROG_ERR_BLOCKED, "blocked with a CRC error");
    prog_block <= 1'b0;
    @(posedge clk);
    expect_refused(PROG_ERR_CRC, "CRC error unblocked");
  endtask

  // ---------------------------------------------------------------------------
  // Boot and program checks against the reference walk
  // ---------------------------------------------------------------------------

  // Reset with the collars cleared, boot, and compare every boot result with
  // the reference walk of the fuse image
  task automatic boot_and_check(input string where);
    logic [31:0] image[];
    ref_boot_t   expected;
    ref_entry_t  entries[$];
    logic [31:0] value;
    int unsigned irqs;
    int unsigned sent;
    image = new[FUSE_WORDS];
    foreach (image[i]) image[i] = u_efuse.peek(i);
    boot_walk(image, expected, entries);
    clear_spares();
    irqs = irq_crc_count;
    sent = mop_sent;
    do_reset();
    wait_boot();
    expect_clear();
    expect_apply(entries);
    compare_spares(where);
    check(mop_sent - sent == entries.size(),
          $sformatf("%s: %0d SET_SPARE commands, expected %0d", where, mop_sent - sent,
                    entries.size()));
    check(irq_crc_count - irqs == expected.irq_crc,
          $sformatf("%s: %0d CRC interrupts, expected %0d", where, irq_crc_count - irqs,
                    expected.irq_crc));
    reg_read(FUSE_STATUS, value);
    check(value[ST_BOOT_DONE_BIT] && value[ST_CRC_ERROR_BIT] == expected.crc_error
          && value[ST_REGION_ERROR_BIT] == expected.region_error,
          $sformatf("%s: STATUS 0x%08h, expected CRC error %0d region error %0d", where, value,
                    expected.crc_error, expected.region_error));
    check(boot_error == (expected.crc_error || expected.region_error),
          $sformatf("%s: o_boot_error %0d", where, boot_error));
    expect_reg(FUSE_BLOCKS, boot_blocks_word(expected), $sformatf("%s: BLOCKS", where));
    expect_reg(FUSE_NEXT_FREE, expected.next_free, $sformatf("%s: NEXT_FREE", where));
  endtask

  // Program command expected to end with `code`
  task automatic program_expect(input prog_code_e code, input string where);
    logic [31:0] value;
    logic [31:0] status;
    bit          error;
    int unsigned programs;
    programs = irq_program_count;
    reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_PROGRAM_BIT, value, error);
    check(!error, $sformatf("%s: program accepted", where));
    wait_program(status);
    check(status[ST_PROG_DONE_BIT] && status[ST_PROG_CODE_LSB +: 4] == code,
          $sformatf("%s: program status 0x%08h, expected code %0d", where, status, code));
    check(irq_program_count == programs + 1, $sformatf("%s: program interrupt", where));
  endtask

  task automatic expect_words(input int unsigned base, input logic [31:0] words[$],
                              input string where);
    foreach (words[i]) begin
      check(u_efuse.peek(base + i) == words[i],
            $sformatf("%s: fuse word %0d is 0x%08h, expected 0x%08h", where, base + i,
                      u_efuse.peek(base + i), words[i]));
    end
  endtask

  // Change a spare once the first walk is over, at the header's first pulse
  task automatic change_after_count(input int unsigned c, input int unsigned k, input int unsigned s,
                                    input spare_t value);
    fork
      begin
        @(posedge fuse_prog);
        spares[c][k][s] = value;
      end
    join_none
  endtask

  // A length that runs past the region is caught for every value of the bits
  // field, including lengths whose word count is a multiple of 1,024
  // STATUS polled back to back through a command with nothing to program,
  // at three phases: every answer that reads not busy must carry the done
  // bit and the code of the command just ended
  task automatic test_status_poll();
    logic [31:0] status;
    logic [31:0] value;
    bit          error;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    do_reset();
    wait_boot();
    for (int phase = 0; phase < 3; phase++) begin
      reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_CLEAR_BIT, value, error);
      check(!error, "clear accepted");
      reg_access(1'b1, FUSE_CTRL, 32'h1 << CTRL_PROGRAM_BIT, value, error);
      check(!error, "program accepted");
      repeat (phase) @(posedge clk);
      do begin
        reg_read(FUSE_STATUS, status);
        if (!status[ST_PROG_BUSY_BIT]) begin
          check(status[ST_PROG_DONE_BIT] && status[ST_PROG_CODE_LSB +: 4] == PROG_NOTHING,
                $sformatf("phase %0d: STATUS 0x%08h reads not busy before the result", phase,
                          status));
        end
      end while (status[ST_PROG_BUSY_BIT]);
    end
  endtask

  task automatic test_boot_overrun();
    ref_entry_t  a[$];
    logic [31:0] block[$];
    logic [31:0] headers[$];
    a = '{entry(4, 0, 1, 0, 200), entry(37, 1, 0, 0, 9)};
    build_block(a, block);
    headers = '{32'hB501_FFFF, 32'hB500_8000, 32'hB500_7FE1, 32'hB500_BB80, 32'hB500_3F61,
                32'hFF00_FFFF, 32'hB700_FFFF, 32'hB500_3F40};
    foreach (headers[h]) begin
      fuse_blank();
      fuse_lifecycle(LC_BLANK, LC_BLANK);
      u_efuse.preload(REPAIR_BASE, headers[h]);
      foreach (block[i]) u_efuse.preload(REPAIR_BASE + 2 + i, block[i]);
      boot_and_check($sformatf("header 0x%08h", headers[h]));
    end

    // The same behind a good block
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    fuse_append(a, 1'b0);
    u_efuse.preload(next_word, 32'hB501_FFFF);
    foreach (block[i]) u_efuse.preload(next_word + 2 + i, block[i]);
    boot_and_check("overrun behind a block");
  endtask

  // A change between the walks moves NEXT_FREE past the planned block, and a
  // retry programs its block there
  task automatic test_prog_changed();
    ref_entry_t  planned[$];
    ref_entry_t  retry[$];
    logic [31:0] block[$];
    logic [31:0] value;
    int unsigned base;
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_and_check("blank boot");
    base = REPAIR_BASE;

    // A spare added in an earlier collar: the records run past the header
    spares[1][7][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 1234};
    planned = '{entry(39, 0, 0, 0, 1234)};
    build_block(planned, block);
    change_after_count(0, 2, 1, '{state: SPARE_RETIRED, origin: ORIGIN_SOFT, dirty: 1'b1,
                                  target: 0});
    program_expect(PROG_ERR_CHANGED, "records past the header");
    reg_read(FUSE_NEXT_FREE, value);
    check(value == base + block.size(),
          $sformatf("records past the header: NEXT_FREE %0d, expected %0d", value,
                    base + block.size()));
    base += block.size();

    // The retry records both spares after the abandoned block
    retry = '{entry(2, 0, 1, 1, 0), entry(39, 0, 0, 0, 1234)};
    build_block(retry, block);
    program_expect(PROG_OK, "retry");
    expect_words(base, block, "retry");
    expect_reg(FUSE_NEXT_FREE, base + block.size(), "NEXT_FREE after the retry");
    base += block.size();

    // A spare dropped between the walks: the records fall short of the header
    spares[0][3][2] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 77};
    spares[2][5][4] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 201};
    planned = '{entry(3, 0, 2, 0, 77), entry(69, 1, 0, 0, 201)};
    build_block(planned, block);
    change_after_count(2, 5, 4, '{state: SPARE_FREE, origin: ORIGIN_SOFT, dirty: 1'b0,
                                  target: 0});
    program_expect(PROG_ERR_CHANGED, "records short of the header");
    reg_read(FUSE_NEXT_FREE, value);
    check(value == base + block.size(),
          $sformatf("records short of the header: NEXT_FREE %0d, expected %0d", value,
                    base + block.size()));
    base += block.size();
    retry = '{entry(3, 0, 2, 0, 77)};
    build_block(retry, block);
    program_expect(PROG_OK, "second retry");
    expect_words(base, block, "second retry");
  endtask

  // An abandoned block is voided and costs neither the boot nor later programs
  task automatic test_prog_void();
    ref_entry_t  planned[$];
    ref_entry_t  later[$];
    logic [31:0] block[$];
    logic [31:0] value;
    int unsigned base;

    // A weak payload bit: the command ends PROG_ERR_VERIFY
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_and_check("blank boot");
    base = REPAIR_BASE;
    spares[0][3][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 4321};
    planned = '{entry(3, 0, 0, 0, 4321)};
    build_block(planned, block);
    check(block[1][0], "weak bit is a one of the block");
    u_efuse.set_weak(base + 1, 32'h1);
    program_expect(PROG_ERR_VERIFY, "weak bit");
    check(u_efuse.peek(base) == void_header(block[0]),
          $sformatf("weak bit: header 0x%08h, expected 0x%08h", u_efuse.peek(base),
                    void_header(block[0])));
    expect_reg(FUSE_NEXT_FREE, base + block.size(), "weak bit: NEXT_FREE");
    boot_and_check("boot after a weak bit");
    check(!boot_error, "weak bit: no boot error, pass bits not forced");
    base += block.size();

    spares[2][6][3] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 16000};
    later = '{entry(70, 0, 3, 0, 16000)};
    build_block(later, block);
    program_expect(PROG_OK, "program after a weak bit");
    expect_words(base, block, "program after a weak bit");
    boot_and_check("boot applying the program after a weak bit");

    // A change between the walks: the command ends PROG_ERR_CHANGED
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_and_check("blank boot");
    base = REPAIR_BASE;
    spares[1][7][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 1234};
    planned = '{entry(39, 0, 0, 0, 1234)};
    build_block(planned, block);
    change_after_count(0, 2, 1, '{state: SPARE_RETIRED, origin: ORIGIN_SOFT, dirty: 1'b1,
                                  target: 0});
    program_expect(PROG_ERR_CHANGED, "changed");
    check(u_efuse.peek(base) == void_header(block[0]),
          $sformatf("changed: header 0x%08h, expected 0x%08h", u_efuse.peek(base),
                    void_header(block[0])));
    expect_reg(FUSE_NEXT_FREE, base + block.size(), "changed: NEXT_FREE");
    boot_and_check("boot after a change");
    check(!boot_error, "changed: no boot error, pass bits not forced");
    base += block.size();

    spares[2][6][3] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 16000};
    build_block(later, block);
    program_expect(PROG_OK, "program after a change");
    expect_words(base, block, "program after a change");
    boot_and_check("boot applying the program after a change");

    // A weak bit in the header's bits field: the region closes until a boot
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_and_check("blank boot");
    base = REPAIR_BASE;
    spares[0][3][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 4321};
    planned = '{entry(3, 0, 0, 0, 4321)};
    build_block(planned, block);
    check(block[0][4], "weak length bit is a one of the header");
    u_efuse.set_weak(base, 32'h10);
    program_expect(PROG_ERR_VERIFY, "weak length bit");
    check(u_efuse.peek(base) == (void_header(block[0]) & ~32'h10),
          $sformatf("weak length bit: header 0x%08h", u_efuse.peek(base)));
    expect_reg(FUSE_NEXT_FREE, 32'(FUSE_WORDS), "weak length bit: NEXT_FREE");
    expect_refused(PROG_ERR_FULL, "weak length bit");
    boot_and_check("boot after a weak length bit");

    // A weak void bit as well as a weak payload bit leaves a damaged block
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_and_check("blank boot");
    spares[0][3][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: 4321};
    u_efuse.set_weak(base, 32'h4000_0000);
    u_efuse.set_weak(base + 1, 32'h1);
    program_expect(PROG_ERR_VERIFY, "weak void bit");
    expect_reg(FUSE_NEXT_FREE, base + block.size(), "weak void bit: NEXT_FREE");
    boot_and_check("boot after a weak void bit");
    check(boot_error, "weak void bit: boot error");
    expect_refused(PROG_ERR_CRC, "weak void bit");
  endtask

  // Boot classes: block, void, damaged and wrong marker
  task automatic test_boot_void();
    ref_entry_t  a[$];
    ref_entry_t  v[$];
    ref_entry_t  d[$];
    ref_entry_t  b[$];
    logic [31:0] block[$];
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    a = '{entry(1, 0, 0, 0, 10), entry(1, 1, 1, 0, 3)};
    v = '{entry(1, 0, 0, 1, 0), entry(66, 0, 2, 0, 99)};
    d = '{entry(34, 0, 1, 0, 55)};
    b = '{entry(7, 0, 3, 0, 700)};
    fuse_append(a, 1'b0);

    // Void: a good image with its marker raised, and one cut short
    build_block(v, block);
    block[0] = void_header(block[0]);
    foreach (block[i]) u_efuse.preload(next_word + i, block[i]);
    next_word += block.size();
    u_efuse.preload(next_word, void_header(block[0]));
    u_efuse.preload(next_word + 1, block[1]);
    next_word += block.size();

    // Damaged: the marker gained a one, the CRC would still match
    build_block(d, block);
    block[0][25] = 1'b1;
    foreach (block[i]) u_efuse.preload(next_word + i, block[i]);
    next_word += block.size();

    fuse_append(b, 1'b0);
    boot_and_check("block, void, damaged, block");

    // A marker that lost a one closes the region
    u_efuse.preload(next_word, 32'hB400_0010);
    next_word += 3;
    fuse_append(a, 1'b0);
    boot_and_check("wrong marker");
  endtask

  // ---------------------------------------------------------------------------
  // Reset recovery
  // ---------------------------------------------------------------------------
  localparam int unsigned SWEEP_T_PULSE = 32;

  bit          strobe_watch;
  string       placement;
  int unsigned expect_t_read;
  int unsigned expect_t_pulse;
  logic        sampled_rst_n;
  logic        sampled_read;
  logic        sampled_prog;
  int unsigned read_length;
  int unsigned pulse_length;
  int unsigned release_cycle;
  bit          first_read_seen;
  bit          boot_end_seen;
  int unsigned boot_cycles_seen;
  int unsigned boot_reads;
  int unsigned releases;
  int unsigned first_read_min;
  int unsigned first_read_max;

  // A strobe that a reset ends may be shorter than its setting
  task automatic check_strobe_width(input string kind, input int unsigned length,
                                    input int unsigned expected);
    if (rst_n) begin
      check(length == expected, $sformatf("%s: %s of %0d cycles, expected %0d", placement, kind,
                                          length, expected));
    end else begin
      check(length <= expected, $sformatf("%s: %s of %0d cycles cut by reset, expected at most %0d",
                                          placement, kind, length, expected));
    end
  endtask

  // Every value is sampled at the edge that ends its cycle
  always @(posedge clk) begin
    if (strobe_watch) begin
      int unsigned gap;

      // Strobe widths
      if (fuse_read) read_length++;
      if (fuse_prog) pulse_length++;
      if (!fuse_read && sampled_read) begin
        check_strobe_width("read", read_length, expect_t_read);
        read_length = 0;
      end
      if (!fuse_prog && sampled_prog) begin
        check_strobe_width("pulse", pulse_length, expect_t_pulse);
        pulse_length = 0;
      end

      // Reset and release
      // o_busy is a flop, so it is checked from the first edge of reset
      if (!rst_n) begin
        if (!sampled_rst_n) check(busy, $sformatf("%s: o_busy low in reset", placement));
        expect_t_read  = T_READ_DEFAULT;
        expect_t_pulse = T_PULSE_DEFAULT;
      end else if (!sampled_rst_n) begin
        release_cycle   = cycle;
        first_read_seen = 1'b0;
        boot_end_seen   = 1'b0;
        boot_reads      = 0;
        releases++;
      end

      // Boot after the release
      if (rst_n && !boot_end_seen) begin
        if (fuse_read && !sampled_read) begin
          boot_reads++;
          if (!first_read_seen) begin
            first_read_seen = 1'b1;
            gap = cycle - release_cycle;
            if (gap < first_read_min) first_read_min = gap;
            if (gap > first_read_max) first_read_max = gap;
            // The boot's first read rises in the tenth cycle with the reset
            // high, after the default recovery
            check(gap == 9,
                  $sformatf("%s: first boot read in cycle %0d with the reset high, expected 10",
                            placement, gap + 1));
          end
        end
        if (boot_done) begin
          boot_end_seen    = 1'b1;
          boot_cycles_seen = cycle - release_cycle;
        end else begin
          check(busy, $sformatf("%s: o_busy low during the boot", placement));
        end
      end
    end
    sampled_rst_n = rst_n;
    sampled_read  = fuse_read;
    sampled_prog  = fuse_prog;
  end

  // Driven after the edge, so the controller and the eFuse model both see
  // exactly `length` edges in reset
  task automatic reset_pulse(input int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset with the collars, boot, and compare the boot with the reference
  // walk of the image that the reset left
  task automatic reset_and_check(input int unsigned length);
    logic [31:0] image[];
    ref_boot_t   expected;
    ref_entry_t  entries[$];
    logic [31:0] value;
    int unsigned crc_irqs;
    int unsigned program_irqs;
    int unsigned sent;
    int unsigned lc_results;
    int unsigned violations;
    bit          consistent;
    bit          unlocked;

    // Counted from the end of reset, when nothing of the cut command is left
    violations = u_efuse.violations;
    clear_spares();
    reset_pulse(length);
    crc_irqs     = irq_crc_count;
    program_irqs = irq_program_count;
    sent         = mop_sent;
    lc_results   = lc_valid_count;
    repeat (2) @(posedge clk);
    while (!boot_done) @(posedge clk);
    repeat (3) @(posedge clk);

    // Reference
    image = new[FUSE_WORDS];
    foreach (image[i]) image[i] = u_efuse.peek(i);
    boot_walk(image, expected, entries);
    consistent = 1'b1;
    for (int i = 1; i < LIFECYCLE_COPIES; i++) begin
      if (image[LC_BASE + i] != image[LC_BASE]) consistent = 1'b0;
    end
    unlocked = consistent && (image[LC_BASE] == LC_BLANK);

    // Macro, lifecycle, interrupts and op bus
    check(u_efuse.violations == violations,
          $sformatf("%s: %0d eFuse violations", placement, u_efuse.violations - violations));
    check(first_read_seen && boot_end_seen, $sformatf("%s: boot seen", placement));
    check(lc_valid_count - lc_results == 1 && last_lc_unlocked == unlocked,
          $sformatf("%s: %0d lifecycle results, unlocked %0d, expected one, unlocked %0d",
                    placement, lc_valid_count - lc_results, last_lc_unlocked, unlocked));
    check(irq_crc_count - crc_irqs == expected.irq_crc,
          $sformatf("%s: %0d CRC interrupts, expected %0d", placement, irq_crc_count - crc_irqs,
                    expected.irq_crc));
    check(irq_program_count == program_irqs, $sformatf("%s: program interrupt", placement));
    check(mop_sent - sent == entries.size(),
          $sformatf("%s: %0d SET_SPARE commands, expected %0d", placement, mop_sent - sent,
                    entries.size()));
    expect_clear();
    expect_apply(entries);
    compare_spares(placement);
    check(boot_error == (expected.crc_error || expected.region_error),
          $sformatf("%s: o_boot_error %0d", placement, boot_error));

    // Registers
    value = 32'(1) << ST_BOOT_DONE_BIT;
    value[ST_CRC_ERROR_BIT]    = expected.crc_error;
    value[ST_REGION_ERROR_BIT] = expected.region_error;
    expect_reg(FUSE_STATUS, value, $sformatf("%s: STATUS", placement));
    expect_reg(FUSE_BLOCKS, boot_blocks_word(expected), $sformatf("%s: BLOCKS", placement));
    expect_reg(FUSE_NEXT_FREE, expected.next_free, $sformatf("%s: NEXT_FREE", placement));
    expect_reg(FUSE_LIFECYCLE, {29'b0, unlocked, consistent, 1'b1},
               $sformatf("%s: LIFECYCLE", placement));
    expect_reg(FUSE_T_READ, 32'(T_READ_DEFAULT), $sformatf("%s: T_READ", placement));
    expect_reg(FUSE_T_PULSE, 32'(T_PULSE_DEFAULT), $sformatf("%s: T_PULSE", placement));
    expect_reg(FUSE_T_RECOVER, 32'(T_RECOVER_DEFAULT), $sformatf("%s: T_RECOVER", placement));
    reg_read(FUSE_BOOT_CYCLES, value);
    check((value + 1 >= boot_cycles_seen) && (value <= boot_cycles_seen + 1),
          $sformatf("%s: BOOT_CYCLES %0d, boot seen to take %0d", placement, value,
                    boot_cycles_seen));
  endtask

  task automatic set_timing(input int unsigned t_read, input int unsigned t_pulse,
                            input int unsigned t_recover);
    logic [31:0] value;
    bit          error;
    reg_access(1'b1, FUSE_T_READ, t_read, value, error);
    check(!error, $sformatf("%s: T_READ write", placement));
    reg_access(1'b1, FUSE_T_PULSE, t_pulse, value, error);
    check(!error, $sformatf("%s: T_PULSE write", placement));
    reg_access(1'b1, FUSE_T_RECOVER, t_recover, value, error);
    check(!error, $sformatf("%s: T_RECOVER write", placement));
    expect_t_read  = t_read;
    expect_t_pulse = t_pulse;
    u_efuse.set_recover_min(t_recover);
  endtask

  // Wait for cycle `offset` of read `target` of the boot, where cycle
  // T_READ is the idle cycle after it
  task automatic wait_read(input int unsigned target, input int unsigned offset);
    repeat (target + 1) @(posedge fuse_read);
    if (offset < T_READ_DEFAULT) begin
      repeat (offset) @(posedge clk);
    end else begin
      @(negedge fuse_read);
      repeat (offset - T_READ_DEFAULT) @(posedge clk);
    end
  endtask

  // Wait for cycle `offset` of pulse `target`, or of the recovery after it
  task automatic wait_pulse(input int unsigned target, input bit in_recovery,
                            input int unsigned offset);
    repeat (target + 1) @(posedge fuse_prog);
    if (in_recovery) @(negedge fuse_prog);
    repeat (offset) @(posedge clk);
  endtask

  task automatic cut_command(input int unsigned command, input int unsigned target,
                             input bit in_recovery, input int unsigned offset,
                             input int unsigned length);
    logic [31:0] value;
    bit          error;
    fork
      wait_pulse(target, in_recovery, offset);
      begin
        reg_access(1'b1, FUSE_CTRL, 32'h1 << command, value, error);
        check(!error, $sformatf("%s: command accepted", placement));
      end
    join
    reset_and_check(length);
  endtask

  function automatic string phase_name(input bit in_recovery);
    if (in_recovery) return "recovery";
    return "pulse";
  endfunction

  task automatic blank_boot(input string where);
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    placement = where;
    reset_and_check($urandom_range(1, 4));
  endtask

  // Program command cut at cycle `offset` of pulse `target` or of its
  // recovery. The block is left as far as its completed pulses.
  task automatic program_cut(input logic [31:0] block[$], input int unsigned row,
                             input int unsigned target, input bit in_recovery,
                             input int unsigned offset, input int unsigned length,
                             input int unsigned t_recover);
    int unsigned blown;
    blank_boot($sformatf("blank boot before program pulse %0d", target));
    set_timing($urandom_range(3, 8), SWEEP_T_PULSE, t_recover);
    spares[0][3][0] = '{state: SPARE_USED, origin: ORIGIN_SOFT, dirty: 1'b1, target: row};
    placement = $sformatf("program pulse %0d %s cycle %0d, reset of %0d, T_RECOVER %0d", target,
                          phase_name(in_recovery), offset, length, t_recover);
    cut_command(CTRL_PROGRAM_BIT, target, in_recovery, offset, length);
    blown = 0;
    foreach (block[i]) begin
      logic [31:0] word;
      word = u_efuse.peek(REPAIR_BASE + i);
      blown += $countones(word);
      check((word & ~block[i]) == 0,
            $sformatf("%s: fuse word %0d is 0x%08h, outside the block word 0x%08h", placement,
                      REPAIR_BASE + i, word, block[i]));
    end
    check(blown == target + 32'(in_recovery),
          $sformatf("%s: %0d bits blown, expected %0d", placement, blown,
                    target + 32'(in_recovery)));
  endtask

  // Resets of one to four cycles at every cycle of a boot read and its idle
  // cycle, and of a program and a lifecycle lock pulse and their recovery.
  // T_PULSE is set to the model's shortest pulse, so a cut pulse blows nothing.
  task automatic test_reset_recover();
    ref_entry_t  boot_entries[$];
    ref_entry_t  change[$];
    logic [31:0] block[$];
    int unsigned row;
    int unsigned target;
    int unsigned t_recover;
    int unsigned header_ones;
    int unsigned payload_ones;
    int unsigned blown;

    collars_present = COLLARS_PER_MBIST;
    rb_delay_span   = 1;
    expect_t_read   = T_READ_DEFAULT;
    expect_t_pulse  = T_PULSE_DEFAULT;
    read_length     = 0;
    pulse_length    = 0;
    sampled_rst_n   = 1'b1;
    releases        = 0;
    first_read_min  = '1;
    first_read_max  = 0;
    strobe_watch    = 1'b1;
    u_efuse.allow_cut(1'b1);
    u_efuse.set_recover_min(T_RECOVER_DEFAULT);
    u_efuse.set_release_min(T_RECOVER_DEFAULT);

    // Boot reads
    fuse_blank();
    fuse_lifecycle(LC_BLANK, LC_BLANK);
    boot_entries = '{entry(1, 0, 0, 0, 10), entry(40, 1, 1, 0, 7)};
    fuse_append(boot_entries, 1'b0);
    placement = "first boot";
    @(posedge clk);
    reset_and_check($urandom_range(1, 4));
    target = $urandom_range(0, boot_reads - 1);
    for (int length = 1; length <= 4; length++) begin
      for (int offset = 0; offset <= int'(T_READ_DEFAULT); offset++) begin
        placement = $sformatf("boot read %0d cycle %0d, reset of %0d", target, offset, length);
        reset_pulse($urandom_range(1, 4));
        wait_read(target, offset);
        reset_and_check(length);
      end
    end

    // Program pulses in the payload, the header whole
    row = $urandom_range(1, (1 << MEM_ADDR_W) - 1);
    change = '{entry(3, 0, 0, 0, row)};
    build_block(change, block);
    header_ones  = $countones(block[0]);
    payload_ones = 0;
    for (int i = 1; i < block.size() - 1; i++) payload_ones += $countones(block[i]);
    for (int length = 1; length <= 4; length++) begin
      t_recover = (length % 2 == 1) ? $urandom_range(2, 7) : $urandom_range(9, 14);
      target    = header_ones + $urandom_range(0, payload_ones - 1);
      for (int slot = 0; slot < int'(SWEEP_T_PULSE + t_recover); slot++) begin
        bit in_recovery;
        in_recovery = slot >= int'(SWEEP_T_PULSE);
        program_cut(block, row, target, in_recovery, in_recovery ? slot - SWEEP_T_PULSE : slot,
                    length, t_recover);
        check(u_efuse.peek(REPAIR_BASE) == block[0],
              $sformatf("%s: header 0x%08h, expected 0x%08h", placement, u_efuse.peek(REPAIR_BASE),
                        block[0]));
        check(boot_error, $sformatf("%s: partly programmed block boots without a CRC error",
                                    placement));
      end
    end

    // First header pulse: a blank region, or a header of one bit that closes it
    for (int length = 1; length <= 4; length++) begin
      t_recover = $urandom_range(2, 14);
      program_cut(block, row, 0, 1'b0, $urandom_range(0, SWEEP_T_PULSE - 1), length, t_recover);
      check(!boot_error, $sformatf("%s: blank region boots with an error", placement));
      program_cut(block, row, 0, 1'b1, $urandom_range(0, t_recover - 1), length, t_recover);
      check(boot_error, $sformatf("%s: one-bit header boots without a region error", placement));
    end

    // Lifecycle lock pulses
    for (int length = 1; length <= 4; length++) begin
      t_recover = (length % 2 == 0) ? $urandom_range(2, 7) : $urandom_range(9, 14);
      target    = $urandom_range(1, 12);
      for (int slot = 0; slot < int'(SWEEP_T_PULSE + t_recover); slot++) begin
        bit          in_recovery;
        int unsigned offset;
        in_recovery = slot >= int'(SWEEP_T_PULSE);
        offset      = in_recovery ? slot - SWEEP_T_PULSE : slot;
        blank_boot($sformatf("blank boot before lock pulse %0d", target));
        set_timing($urandom_range(3, 8), SWEEP_T_PULSE, t_recover);
        placement = $sformatf("lock pulse %0d %s cycle %0d, reset of %0d, T_RECOVER %0d", target,
                              phase_name(in_recovery), offset, length, t_recover);
        cut_command(CTRL_LC_LOCK_BIT, target, in_recovery, offset, length);
        blown = 0;
        for (int i = 0; i < LIFECYCLE_COPIES; i++) blown += $countones(u_efuse.peek(LC_BASE + i));
        check(blown == target + 32'(in_recovery),
              $sformatf("%s: %0d lifecycle bits blown, expected %0d", placement, blown,
                        target + 32'(in_recovery)));
        check(!last_lc_unlocked, $sformatf("%s: partly locked lifecycle reads unlocked",
                                           placement));
      end
    end

    $display("reset_recover: first boot read %0d to %0d cycles after the release, %0d releases, %0d cut pulses",
             first_read_min, first_read_max, releases, u_efuse.cut_pulses);
    strobe_watch = 1'b0;
  endtask

  initial begin
    string test;
    reg_valid = 1'b0;
    reg_req   = '0;
    rb_valid  = '0;
    rb_data   = '0;
    mop_ready = '0;
    errors    = 0;
    cycle     = 0;
    prog_pulses = 0;
    mop_sent    = 0;
    strobe_watch = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test)) test = "boot_apply";
    clear_spares();
    case (test)
      "boot_apply":    test_boot_apply();
      "boot_crc":      test_boot_crc();
      "lifecycle":     test_lifecycle();
      "program":       test_program();
      "lc_lock":       test_lc_lock_and_window();
      "lc_lock_fail":  test_lc_lock_fail();
      "regs":          test_regs();
      "prog_block":    test_prog_block();
      "prog_block_crc": test_prog_block_crc();
      "boot_overrun":  test_boot_overrun();
      "prog_changed":  test_prog_changed();
      "prog_void":     test_prog_void();
      "boot_void":     test_boot_void();
      "status_poll":   test_status_poll();
      "reset_recover": test_reset_recover();
      default: begin
        $display("FAIL %s: unknown test", test);
        $fatal(1);
      end
    endcase
    if (test != "lc_lock_fail") begin
      check(u_efuse.violations == 0, "no eFuse timing violations");
    end
    if (errors == 0) begin
      $display("PASS fuse_%s seed=%0d", test, seed);
    end else begin
      $display("FAIL fuse_%s seed=%0d errors=%0d", test, seed, errors);
    end
    $finish;
  end

endmodule
