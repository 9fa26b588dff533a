// =============================================================================
// tb_kd_ra_bitlist.sv : bit list under random traffic, flush and reset
// =============================================================================

module tb_kd_ra_bitlist;

  import kd_ra_pkg::*;

  parameter int unsigned WIDTH = 72;

  localparam int unsigned IDX_W       = 8;
  localparam int unsigned CYCLES      = 20_000;
  localparam int unsigned CYCLE_LIMIT = CYCLES + 1_000;

  typedef logic [WIDTH-1:0] bits_t;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $display("TB FAIL: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                  flush;
  logic                                  valid;
  bits_t                                 bits;
  logic                                  out_valid;
  logic [RA_CNT_W-1:0]                   out_count;
  logic [RA_LIST_K-1:0][IDX_W-1:0]       out_idx;

  kd_ra_bitlist #(
    .WIDTH (WIDTH),
    .IDX_W (IDX_W)
  ) u_dut (
    .i_clk   (clk),
    .i_rst_n (rst_n),
    .i_flush (flush),
    .i_valid (valid),
    .i_bits  (bits),
    .o_valid (out_valid),
    .o_count (out_count),
    .o_idx   (out_idx)
  );

  // ===========================================================================
  // Reference: two stages, reset and flush as the pipeline table gives them
  // ===========================================================================
  logic  mid_valid;
  bits_t mid_bits;
  logic  root_valid;
  bits_t root_bits;

  always @(posedge clk) begin
    if (!rst_n) begin
      mid_valid  <= 1'b0;
      root_valid <= 1'b0;
    end else begin
      mid_valid  <= valid && !flush;
      mid_bits   <= bits;
      root_valid <= mid_valid && !flush;
      root_bits  <= mid_bits;
    end
  end

  // Checked at the falling edge, every cycle out of reset
  int unsigned after_reset;
  int unsigned checked;
  int unsigned early_checks;

  always @(negedge clk) begin
    if (rst_n) begin
      if (out_valid !== root_valid) begin
        $display("ERROR cycle %0d (%0d after reset): o_valid %b expected %b", cycle,
                 after_reset, out_valid, root_valid);
        errors++;
      end else if (root_valid) begin
        int unsigned total;
        int unsigned listed;
        total  = 0;
        listed = 0;
        for (int unsigned b = 0; b < WIDTH; b++) begin
          if (root_bits[b]) begin
            if (listed < RA_LIST_K) begin
              if (out_idx[listed] != IDX_W'(b)) begin
                $display("ERROR cycle %0d: bit %0d listed as %0d, expected %0d", cycle, listed,
                         out_idx[listed], b);
                errors++;
              end
              listed++;
            end
            total++;
          end
        end
        if (out_count != RA_CNT_W'((total > RA_CNT_MANY) ? RA_CNT_MANY : total)) begin
          $display("ERROR cycle %0d: count %0d for %0d bits", cycle, out_count, total);
          errors++;
        end
        checked++;
      end
      if (after_reset < 2) early_checks++;
      after_reset++;
    end else begin
      after_reset = 0;
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  function automatic bits_t random_bits();
    bits_t word;
    int unsigned n;
    word = '0;
    case ($urandom_range(0, 5))
      0:       n = 1;
      1:       n = 2;
      2:       n = $urandom_range(3, 5);
      3:       n = $urandom_range(6, 12);
      4:       n = $urandom_range(0, WIDTH);
      default: n = $urandom_range(1, 4);
    endcase
    for (int unsigned k = 0; k < n; k++) begin
      word[$urandom_range(0, WIDTH - 1)] = 1'b1;
    end
    // Runs at the top and bottom bits, where the padding lives
    if ($urandom_range(0, 9) == 0) word[WIDTH-1] = 1'b1;
    if ($urandom_range(0, 9) == 0) word[0] = 1'b1;
    return word;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors       = 0;
    checked      = 0;
    early_checks = 0;
    cycle        = 0;
    after_reset  = 0;
    rst_n        = 1'b0;
    flush        = 1'b0;
    valid        = 1'b0;
    bits         = '0;
    repeat (3) @(posedge clk);

    // Inputs change just after the rising edge, like flop outputs
    while (cycle < CYCLES) begin
      @(posedge clk);
      // Reset in mid-traffic, with reads offered during and right after it
      if ($urandom_range(0, 299) == 0) begin
        rst_n <= 1'b0;
        valid <= 1'b1;
        bits  <= random_bits();
        repeat ($urandom_range(1, 3)) @(posedge clk);
        rst_n <= 1'b1;
        valid <= 1'($urandom_range(0, 1));
        bits  <= random_bits();
        flush <= 1'b0;
        continue;
      end
      rst_n <= 1'b1;
      valid <= ($urandom_range(0, 9) < 6);
      bits  <= random_bits();
      flush <= ($urandom_range(0, 19) == 0);
    end

    @(negedge clk);
    if (checked < 1000 || early_checks < 20) begin
      $display("ERROR only %0d lists and %0d early cycles checked", checked, early_checks);
      errors++;
    end
    $display("INFO %0d lists checked, %0d cycles right after reset", checked, early_checks);
    if (errors == 0) $display("TB PASS bitlist WIDTH=%0d seed=%0d", WIDTH, seed);
    else $display("TB FAIL bitlist WIDTH=%0d seed=%0d: %0d errors", WIDTH, seed, errors);
    $finish;
  end

endmodule
