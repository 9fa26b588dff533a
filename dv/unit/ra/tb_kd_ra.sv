// =============================================================================
// tb_kd_ra.sv : map-stream testbench of the redundancy analyser
// =============================================================================

module tb_kd_ra;

  import kd_pkg::*;
  import kd_ra_pkg::*;

  parameter int unsigned WIDTH      = 72;
  parameter int unsigned AW         = 12;
  parameter int unsigned SPARE_ROWS = 4;
  parameter int unsigned SPARE_COLS = 2;

  localparam int unsigned MAX_READS   = 8192;
  localparam int unsigned BOUND       = 40;
  localparam longint unsigned CYCLE_LIMIT = 50_000_000;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic clk;
  logic rst_n;
  longint unsigned cycle;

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
  logic [WIDTH-1:0]                         fail_bits;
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
    .SPARE_ROWS (SPARE_ROWS),
    .SPARE_COLS (SPARE_COLS)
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
  // Bus-functional model of the collar side
  // ===========================================================================
  int unsigned      errors;
  int unsigned      mid_clears;
  int unsigned      late_reads;
  int unsigned      finish_with_read;
  int unsigned      worst_latency;
  int unsigned      read_count;
  int unsigned      read_gap  [MAX_READS];
  logic [AW-1:0]    read_row  [MAX_READS];
  logic [WIDTH-1:0] read_bits [MAX_READS];

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic start_map(input logic [MAX_SPARE_ROWS-1:0] rows,
                           input logic [MAX_SPARE_COLS-1:0] cols);
    clear     = 1'b1;
    row_free  = rows;
    col_free  = cols;
    @(negedge clk);
    clear     = 1'b0;
    row_free  = '0;
    col_free  = '0;
  endtask

  task automatic send_read(input logic [AW-1:0] row, input logic [WIDTH-1:0] bits);
    fail_valid  = 1'b1;
    fail_row    = row;
    fail_bits   = bits;
    @(negedge clk);
    fail_valid  = 1'b0;
    fail_row    = '0;
    fail_bits   = '0;
  endtask

  // Streams reads [0, upto); the finish may share the last read's cycle
  task automatic stream(input int unsigned upto, input bit finish_with_last);
    for (int unsigned n = 0; n < upto; n++) begin
      idle(read_gap[n]);
      if (finish_with_last && (n == upto - 1)) begin
        finish  = 1'b1;
      end
      send_read(read_row[n], read_bits[n]);
      finish  = 1'b0;
    end
  endtask

  // Latency monitor: edges from the one sampling i_finish to the first one
  // sampling o_done high
  longint unsigned fin_edge;
  bit              fin_pending;
  bit              measured_valid;
  int unsigned     measured;

  always @(posedge clk) begin
    if (clear) begin
      fin_pending    <= 1'b0;
      measured_valid <= 1'b0;
    end else if (finish && !fin_pending && !measured_valid) begin
      fin_edge    <= cycle;
      fin_pending <= 1'b1;
    end else if (fin_pending && done) begin
      measured       <= int'(cycle - fin_edge);
      measured_valid <= 1'b1;
      fin_pending    <= 1'b0;
    end
  end

  task automatic finish_and_wait(input bit already, output int unsigned latency);
    int unsigned waited;
    if (!already) begin
      finish  = 1'b1;
      @(negedge clk);
      finish  = 1'b0;
    end
    // reads after the finish belong to no run and must be ignored
    if ($urandom_range(0, 19) == 0) begin
      late_reads++;
      send_read(AW'($urandom), WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom}) | WIDTH'(1));
    end
    waited = 0;
    while (!measured_valid) begin
      @(negedge clk);
      waited++;
      if (waited > BOUND + 8) begin
        $fatal(1, "TB FAIL: no verdict %0d cycles after finish", waited);
      end
    end
    @(negedge clk);
    latency = measured;
  endtask

  // ===========================================================================
  // Record checks against the streamed reads
  // ===========================================================================
  task automatic check_record(input int id,
                              input logic [MAX_SPARE_ROWS-1:0] rows,
                              input logic [MAX_SPARE_COLS-1:0] cols,
                              input int unsigned latency);
    if (latency != RA_LATENCY || latency > BOUND) begin
      $display("ERROR map %0d: latency %0d, specified %0d, bound %0d", id, latency, RA_LATENCY, BOUND);
      errors++;
    end
    if (unrep) begin
      if (row_use != '0 || col_use != '0) begin
        $display("ERROR map %0d: unrepairable with spares chosen", id);
        errors++;
      end
      return;
    end
    if ((row_use & ~rows) != '0 || (col_use & ~cols) != '0) begin
      $display("ERROR map %0d: record uses a spare that is not free", id);
      errors++;
    end
    for (int unsigned n = 0; n < read_count; n++) begin
      for (int unsigned b = 0; b < WIDTH; b++) begin
        if (read_bits[n][b]) begin
          bit covered;
          covered = 1'b0;
          for (int unsigned p = 0; p < MAX_SPARE_ROWS; p++) begin
            covered |= row_use[p] && (row_addr[p] == read_row[n]);
          end
          for (int unsigned q = 0; q < MAX_SPARE_COLS; q++) begin
            covered |= col_use[q] && (col_bit[q] == MEM_BIT_W'(b));
          end
          if (!covered) begin
            $display("ERROR map %0d: cell row %0d bit %0d not covered", id, read_row[n], b);
            errors++;
            return;
          end
        end
      end
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    string       stream_path;
    string       out_path;
    int          seed;
    int          in_fd;
    int          out_fd;
    int          code;
    string       tag;
    int          id;
    int unsigned maps;
    logic [MAX_SPARE_ROWS-1:0] rows;
    logic [MAX_SPARE_COLS-1:0] cols;

    if (!$value$plusargs("stream=%s", stream_path)) $fatal(1, "TB FAIL: +stream= missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "TB FAIL: +out= missing");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "TB FAIL: +seed= missing");
    void'($urandom(seed));
    in_fd  = $fopen(stream_path, "r");
    out_fd = $fopen(out_path, "w");
    if (in_fd == 0 || out_fd == 0) $fatal(1, "TB FAIL: cannot open files");

    errors        = 0;
    mid_clears    = 0;
    late_reads    = 0;
    finish_with_read = 0;
    worst_latency = 0;
    maps          = 0;
    fin_pending    = 1'b0;
    measured_valid = 1'b0;
    measured       = 0;
    fin_edge       = 0;
    cycle         = 0;
    clear         = 1'b0;
    row_free      = '0;
    col_free      = '0;
    fail_valid    = 1'b0;
    fail_row      = '0;
    fail_bits     = '0;
    finish        = 1'b0;
    rst_n         = 1'b0;
    idle(3);
    rst_n = 1'b1;
    idle(2);

    forever begin
      int unsigned latency;
      bit          with_last;
      code = $fscanf(in_fd, "%s", tag);
      if (code != 1 || tag == "E") break;
      if (tag != "M") $fatal(1, "TB FAIL: bad stream tag %s", tag);
      code = $fscanf(in_fd, "%d %h %h %d", id, rows, cols, read_count);
      if (read_count > MAX_READS) $fatal(1, "TB FAIL: map %0d has too many reads", id);
      for (int unsigned n = 0; n < read_count; n++) begin
        code = $fscanf(in_fd, "%s %d %h %h", tag, read_gap[n], read_row[n], read_bits[n]);
        if (code != 4 || tag != "R") $fatal(1, "TB FAIL: bad read in map %0d", id);
      end

      idle($urandom_range(0, 3));
      start_map(rows, cols);

      // a clear in mid-run: the partial stream must be forgotten
      if (read_count > 2 && $urandom_range(0, 49) == 0) begin
        stream(read_count / 2, 1'b0);
        start_map(rows, cols);
        mid_clears++;
      end

      with_last = (read_count > 0) && ($urandom_range(0, 9) == 0);
      if (with_last) finish_with_read++;
      stream(read_count, with_last);
      finish_and_wait(with_last, latency);
      if (latency > worst_latency) worst_latency = latency;
      check_record(id, rows, cols, latency);

      $fwrite(out_fd, "%0d %0d %0d %h", id, unrep, latency, row_use);
      for (int unsigned p = 0; p < MAX_SPARE_ROWS; p++) $fwrite(out_fd, " %h", row_addr[p]);
      $fwrite(out_fd, " %h", col_use);
      for (int unsigned q = 0; q < MAX_SPARE_COLS; q++) $fwrite(out_fd, " %h", col_bit[q]);
      $fwrite(out_fd, "\n");
      maps++;
    end

    $fclose(in_fd);
    $fclose(out_fd);
    $display("TB maps %0d errors %0d worst latency %0d cycles", maps, errors, worst_latency);
    $display("TB clears in mid-run %0d, reads after finish %0d, finish with last read %0d",
             mid_clears, late_reads, finish_with_read);
    if (errors != 0) $fatal(1, "TB FAIL: %0d errors", errors);
    $display("TB PASS");
    $finish;
  end

endmodule
