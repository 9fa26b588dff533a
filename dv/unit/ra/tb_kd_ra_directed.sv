// =============================================================================
// tb_kd_ra_directed.sv : directed cases of the redundancy analyser
// =============================================================================

module tb_kd_ra_directed;

  import kd_pkg::*;
  import kd_ra_pkg::*;

  localparam int unsigned WIDTH       = 72;
  localparam int unsigned AW          = 12;
  localparam int unsigned CYCLE_LIMIT = 100_000;

  typedef logic [WIDTH-1:0] bits_t;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "TB FAIL: watchdog at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                     clear;
  logic [MAX_SPARE_ROWS-1:0]                row_free;
  logic [MAX_SPARE_COLS-1:0]                col_free;
  logic                                     fail_valid;
  logic [AW-1:0]                            fail_row;
  bits_t                                    fail_bits;
  logic                                     finish;
  logic                                     done;
  logic                                     unrep;
  logic [MAX_SPARE_ROWS-1:0]                row_use;
  logic [MAX_SPARE_ROWS-1:0][AW-1:0]        row_addr;
  logic [MAX_SPARE_COLS-1:0]                col_use;
  logic [MAX_SPARE_COLS-1:0][MEM_BIT_W-1:0] col_bit;

  kd_ra #(
    .WIDTH      (WIDTH),
    .AW         (AW),
    .SPARE_ROWS (4),
    .SPARE_COLS (2)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_clear        (clear),
    .i_row_free     (row_free),
    .i_col_free     (col_free),
    .i_fail_valid   (fail_valid),
    .i_fail_row     (fail_row),
    .i_fail_bits    (fail_bits),
    .i_finish       (finish),
    .o_done         (done),
    .o_unrepairable (unrep),
    .o_row_use      (row_use),
    .o_row_addr     (row_addr),
    .o_col_use      (col_use),
    .o_col_bit      (col_bit)
  );

  // ===========================================================================
  // Tasks
  // ===========================================================================
  int unsigned errors;
  int unsigned checks;

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start(input logic [3:0] rows, input logic [1:0] cols);
    clear     = 1'b1;
    row_free  = rows;
    col_free  = cols;
    @(negedge clk);
    clear     = 1'b0;
    row_free  = '0;
    col_free  = '0;
  endtask

  task automatic rd(input int row, input bits_t bits);
    fail_valid  = 1'b1;
    fail_row    = AW'(row);
    fail_bits   = bits;
    @(negedge clk);
    fail_valid  = 1'b0;
    fail_row    = '0;
    fail_bits   = '0;
  endtask

  function automatic bits_t bit1(input int b);
    return bits_t'(1) << b;
  endfunction

  task automatic finish_wait();
    int unsigned waited;
    finish  = 1'b1;
    @(negedge clk);
    finish  = 1'b0;
    waited = 1;
    while (!done) begin
      @(negedge clk);
      waited++;
      if (waited > 40) $fatal(1, "TB FAIL: no verdict within 40 cycles");
    end
  endtask

  // Expected record, written from the specification's rules
  task automatic expect_record(input string name,
                               input bit exp_unrep,
                               input logic [3:0] exp_row_use,
                               input int exp_rows [4],
                               input logic [1:0] exp_col_use,
                               input int exp_cols [2]);
    bit ok;
    ok = (unrep == exp_unrep) && (row_use == exp_row_use) && (col_use == exp_col_use);
    for (int p = 0; p < 4; p++) begin
      if (exp_row_use[p] && row_addr[p] != AW'(exp_rows[p])) ok = 1'b0;
    end
    for (int q = 0; q < 2; q++) begin
      if (exp_col_use[q] && col_bit[q] != MEM_BIT_W'(exp_cols[q])) ok = 1'b0;
    end
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s: unrep %0d row_use %b rows %0d %0d %0d %0d col_use %b cols %0d %0d",
               name, unrep, row_use, row_addr[0], row_addr[1], row_addr[2], row_addr[3],
               col_use, col_bit[0], col_bit[1]);
    end else begin
      $display("ok    %s", name);
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors     = 0;
    checks     = 0;
    cycle      = 0;
    clear      = 1'b0;
    row_free   = '0;
    col_free   = '0;
    fail_valid = 1'b0;
    fail_row   = '0;
    fail_bits  = '0;
    finish     = 1'b0;
    rst_n      = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);

    // no fail: repairable, nothing used
    start(4'hF, 2'b11);
    finish_wait();
    expect_record("no fail", 0, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    // single fail: choice 0 needs one row, one column costs the same and
    // fewer columns wins, so spare row 0 takes row 5
    start(4'hF, 2'b11);
    rd(5, bit1(3));
    finish_wait();
    expect_record("single fail", 0, 4'b0001, '{5, 0, 0, 0}, 2'b00, '{0, 0});

    // single fail with no spare row: column 3 on spare column 0
    start(4'h0, 2'b11);
    rd(5, bit1(3));
    finish_wait();
    expect_record("single fail, columns only", 0, 4'b0000, '{0, 0, 0, 0}, 2'b01, '{3, 0});

    // must-repair row: three bits with C = 2, read three times
    start(4'hF, 2'b11);
    rd(7, bit1(1) | bit1(9));
    rd(7, bit1(9) | bit1(20));
    rd(7, bit1(1));
    finish_wait();
    expect_record("must-repair row", 0, 4'b0001, '{7, 0, 0, 0}, 2'b00, '{0, 0});

    // must-repair row accumulated back to back over reads of one cell each,
    // on the lowest free spare row (spare 0 is not free); the read right
    // after the row is taken is dropped
    start(4'b1110, 2'b11);
    rd(9, bit1(4));
    rd(9, bit1(4));
    rd(9, bit1(5));
    rd(9, bit1(6));
    rd(9, bit1(7));
    finish_wait();
    expect_record("must-repair row, spare 1", 0, 4'b0010, '{0, 9, 0, 0}, 2'b00, '{0, 0});

    // must-repair column: bit 33 fails in five rows with R = 4, back to back,
    // and the sixth read meets the column in the cycle after it was taken
    start(4'hF, 2'b11);
    for (int r = 0; r < 6; r++) rd(100 + r, bit1(33));
    finish_wait();
    expect_record("must-repair column", 0, 4'b0000, '{0, 0, 0, 0}, 2'b01, '{33, 0});

    // must-repair column on spare column 1 when only it is free
    start(4'hF, 2'b10);
    for (int r = 0; r < 5; r++) rd(200 + 3 * r, bit1(12));
    rd(200, bit1(12));
    finish_wait();
    expect_record("must-repair column, spare 1", 0, 4'b0000, '{0, 0, 0, 0}, 2'b10, '{0, 12});

    // zero free spares: any fail is unrepairable
    start(4'h0, 2'b00);
    rd(1, bit1(0));
    finish_wait();
    expect_record("zero free spares", 1, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    // must-repair row with no spare row
    start(4'h0, 2'b11);
    rd(3, bit1(0) | bit1(1) | bit1(2));
    finish_wait();
    expect_record("must-repair row, none free", 1, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    // table overflow: 17 cells in distinct rows and bits with R = 4, C = 2
    start(4'hF, 2'b11);
    for (int n = 0; n < 17; n++) rd(n * 3, bit1(n));
    finish_wait();
    expect_record("table overflow", 1, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    // exactly two columns and four rows, table full with 16 entries: rows
    // 10..13 fail on bits 60, 61 (two each), columns 2 and 3 fail on rows
    // 20..23 (four each); choices (0,1) and (8,9) both cost six, (0,1) is
    // the lower one, so bits 60 and 61 take the columns and rows 20..23 the
    // rows in slot order
    start(4'hF, 2'b11);
    for (int r = 0; r < 4; r++) rd(10 + r, bit1(60) | bit1(61));
    for (int r = 0; r < 4; r++) rd(20 + r, bit1(2) | bit1(3));
    finish_wait();
    expect_record("two columns and four rows", 0, 4'b1111, '{20, 21, 22, 23}, 2'b11, '{60, 61});

    // one cell more than two columns and four rows can repair
    start(4'hF, 2'b11);
    for (int r = 0; r < 4; r++) rd(10 + r, bit1(60) | bit1(61));
    for (int r = 0; r < 4; r++) rd(20 + r, bit1(2) | bit1(3));
    rd(30, bit1(40));
    finish_wait();
    expect_record("one cell too many", 1, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    // must-repair row, then the final allocation: with R = 1, C = 1 cells
    // (1,5) (1,6) make row 1 a must-repair row and (2,5) takes column 5
    start(4'b0001, 2'b01);
    rd(1, bit1(5) | bit1(6));
    rd(2, bit1(5));
    finish_wait();
    expect_record("must-repair row, final column", 0, 4'b0001, '{1, 0, 0, 0}, 2'b01, '{5, 0});

    // decided by the final allocation alone: R = 2, C = 1, cells (1,5) (2,5)
    // (3,6); column 5 and row 3 cost two, rows alone need three
    start(4'b0011, 2'b01);
    rd(1, bit1(5));
    rd(2, bit1(5));
    rd(3, bit1(6));
    finish_wait();
    expect_record("final allocation", 0, 4'b0001, '{3, 0, 0, 0}, 2'b01, '{5, 0});

    // reads after the finish are ignored, and so is a second finish
    start(4'b0001, 2'b00);
    rd(8, bit1(2));
    finish  = 1'b1;
    @(negedge clk);
    finish  = 1'b0;
    rd(9, bit1(2));
    finish  = 1'b1;
    @(negedge clk);
    finish  = 1'b0;
    idle(40);
    expect_record("reads after finish", 0, 4'b0001, '{8, 0, 0, 0}, 2'b00, '{0, 0});

    // clear in mid-run forgets the partial map
    start(4'hF, 2'b11);
    for (int n = 0; n < 17; n++) rd(n * 3, bit1(n));
    start(4'hF, 2'b11);
    rd(11, bit1(0) | bit1(1) | bit1(2) | bit1(3) | bit1(4) | bit1(5));
    finish_wait();
    expect_record("clear in mid-run", 0, 4'b0001, '{11, 0, 0, 0}, 2'b00, '{0, 0});

    // reset in mid-run, then a read in the first cycle after it
    start(4'hF, 2'b11);
    rd(1, bit1(1));
    rst_n  = 1'b0;
    idle(2);
    rst_n  = 1'b1;
    checks++;
    if (done) begin
      errors++;
      $display("ERROR reset: done after reset");
    end
    start(4'b0100, 2'b00);
    rd(6, bit1(7));
    finish_wait();
    expect_record("after reset", 0, 4'b0100, '{0, 0, 6, 0}, 2'b00, '{0, 0});

    // four bits, two of them on taken columns: the other two fit the row
    start(4'hF, 2'b11);
    for (int r = 0; r < 5; r++) rd(300 + r, bit1(1) | bit1(2));
    rd(50, bit1(1) | bit1(2) | bit1(3) | bit1(4));
    finish_wait();
    expect_record("four bits over taken columns", 0, 4'b0001, '{50, 0, 0, 0}, 2'b11, '{1, 2});

    // five bits, two of them on taken columns: a must-repair row
    start(4'hF, 2'b11);
    for (int r = 0; r < 5; r++) rd(300 + r, bit1(1) | bit1(2));
    rd(51, bit1(1) | bit1(2) | bit1(3) | bit1(4) | bit1(5));
    rd(52, bit1(9));
    finish_wait();
    expect_record("five bits over taken columns", 0, 4'b0011, '{51, 52, 0, 0}, 2'b11, '{1, 2});

    // a clear during the final allocation abandons it
    start(4'hF, 2'b11);
    for (int n = 0; n < 12; n++) rd(n * 5, bit1(n));
    finish = 1'b1;
    @(negedge clk);
    finish = 1'b0;
    idle(12);
    start(4'b1000, 2'b00);
    rd(77, bit1(70));
    finish_wait();
    expect_record("clear during allocation", 0, 4'b1000, '{0, 0, 0, 77}, 2'b00, '{0, 0});

    // a reset during the final allocation, then a read in the first cycle
    start(4'hF, 2'b11);
    for (int n = 0; n < 12; n++) rd(n * 5, bit1(n));
    finish = 1'b1;
    @(negedge clk);
    finish = 1'b0;
    idle(15);
    rst_n = 1'b0;
    idle(1);
    rst_n = 1'b1;
    start(4'b0010, 2'b00);
    rd(78, bit1(71));
    finish_wait();
    expect_record("reset during allocation", 0, 4'b0010, '{0, 78, 0, 0}, 2'b00, '{0, 0});

    // a read in the first cycle after reset, with no clear: reset leaves no
    // free spare, so the map is unrepairable
    rst_n = 1'b0;
    idle(1);
    rst_n = 1'b1;
    rd(79, bit1(1));
    finish_wait();
    expect_record("read right after reset", 1, 4'b0000, '{0, 0, 0, 0}, 2'b00, '{0, 0});

    $display("TB directed checks %0d errors %0d", checks, errors);
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

endmodule
