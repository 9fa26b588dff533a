// =============================================================================
// tb_kd_net_router.sv : router replication test with random output stalls
// =============================================================================

module tb_kd_net_router;

  import kd_pkg::*;
  import tb_far_pkg::*;

  localparam int unsigned WATCHDOG = 400_000;
  localparam int          FANOUT   = ROUTER_FANOUT;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic [1:0]                router_id = '0;
  logic                      in_valid = 1'b0;
  logic                      in_ready;
  flit_t                     in_flit = '0;
  logic [FANOUT-1:0]         out_valid;
  logic [FANOUT-1:0]         out_ready = '0;
  flit_t [FANOUT-1:0]        out_flit;

  always #1 clk = !clk;

  kd_net_router u_dut (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_router_id (router_id),
    .i_valid     (in_valid),
    .o_ready     (in_ready),
    .i_flit      (in_flit),
    .o_valid     (out_valid),
    .i_ready     (out_ready),
    .o_flit      (out_flit)
  );

  int unsigned cycle = 0;
  int          errors = 0;
  int unsigned seed = 1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR @%0t: %s", $time, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_kd_net_router: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Input driver
  // ===========================================================================
  flit_t       in_q [$];
  int          in_gap_pct = 20;
  int unsigned in_xfers = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        in_xfers++;
      end
      if (!in_valid || in_ready) begin
        if (in_q.size() != 0 && ($urandom_range(99) >= in_gap_pct)) begin
          in_valid <= 1'b1;
          in_flit  <= in_q.pop_front();
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Output monitors
  // ===========================================================================
  flit_t       exp_q [FANOUT][$];
  int          ready_pct [FANOUT];
  int unsigned out_xfers [FANOUT];
  bit          ready_gap_one = 1'b0;

  always @(posedge clk) begin
    for (int j = 0; j < FANOUT; j++) begin
      if (rst_n && out_valid[j] && out_ready[j]) begin
        out_xfers[j]++;
        if (exp_q[j].size() == 0) begin
          fail($sformatf("output %0d: unexpected flit %h", j, out_flit[j].data));
        end else begin
          flit_t want;
          want = exp_q[j].pop_front();
          if (out_flit[j] !== want) begin
            fail($sformatf("output %0d: got %h/%0d/%0d want %h/%0d/%0d", j, out_flit[j].data,
                           out_flit[j].last, out_flit[j].abort, want.data, want.last,
                           want.abort));
          end
        end
      end
      // With ready_gap_one, ready is never low two cycles in a row, the
      // condition under which the router's delivery bound is checked
      out_ready[j] <= ($urandom_range(99) < ready_pct[j]) || (ready_gap_one && !out_ready[j]);
    end
  end

  // ===========================================================================
  // Packet builder and reference
  // ===========================================================================
  int pkt_id = 0;

  // Abort at flit index abort_at (-1 none); the packet then ends there
  task automatic send_packet(bit [31:0] mask, int payload, int abort_at = -1);
    flit_t  f [$];
    bit [7:0] sel;
    f.push_back(mk_flit({4'(PKT_SHIFT), 8'(pkt_id), 20'(payload)}, 1'b0));
    f.push_back(mk_flit(mask, payload == 0));
    for (int w = 0; w < payload; w++) begin
      f.push_back(mk_flit({16'(pkt_id), 16'(w)}, w == payload - 1));
    end
    if (abort_at >= 0 && abort_at < f.size()) begin
      while (f.size() > abort_at + 1) void'(f.pop_back());
      f[abort_at].abort = 1'b1;
      f[abort_at].last  = 1'($urandom);
    end
    pkt_id++;
    sel = mask[8*router_id +: 8];
    foreach (f[i]) begin
      in_q.push_back(f[i]);
    end
    // A packet that ends at its first flit has no mask and goes nowhere
    if (f.size() < 2) return;
    for (int j = 0; j < FANOUT; j++) begin
      if (sel[j]) begin
        foreach (f[i]) exp_q[j].push_back(f[i]);
      end
    end
  endtask

  function automatic bit [31:0] rand_mask();
    case ($urandom_range(5))
      0: return 32'd1 << $urandom_range(31);
      1: return '1;
      2: return {$urandom} & ~(32'hFF << (8 * router_id));
      default: return $urandom;
    endcase
  endfunction

  task automatic drain();
    int busy;
    do begin
      @(posedge clk);
      busy = (in_q.size() != 0) || in_valid;
      for (int j = 0; j < FANOUT; j++) busy |= (exp_q[j].size() != 0);
    end while (busy);
    repeat (10) @(posedge clk);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int id;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("router_id=%d", id)) id = 0;
    void'($urandom(seed));
    router_id = 2'(id);
    $display("tb_kd_net_router seed %0d router %0d", seed, id);
    for (int j = 0; j < FANOUT; j++) ready_pct[j] = 100;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic, random stalls per output
    for (int round = 0; round < 4; round++) begin
      for (int j = 0; j < FANOUT; j++) ready_pct[j] = 20 + $urandom_range(80);
      in_gap_pct = $urandom_range(40);
      for (int p = 0; p < 150; p++) begin
        int len;
        int ab;
        len = ($urandom_range(9) == 0) ? $urandom_range(200) : $urandom_range(12);
        ab  = ($urandom_range(9) == 0) ? $urandom_range(len + 1) : -1;
        if ($urandom_range(19) == 0) begin
          // One-flit packet
          in_q.push_back(mk_flit(32'hF000_0000 | pkt_id, 1'b1));
          pkt_id++;
        end else begin
          send_packet(rand_mask(), len, ab);
        end
      end
      drain();
    end

    // Heavy stalls, ready low at most one cycle at a time
    ready_gap_one = 1'b1;
    for (int j = 0; j < FANOUT; j++) ready_pct[j] = $urandom_range(30);
    in_gap_pct = 0;
    for (int p = 0; p < 150; p++) begin
      send_packet(rand_mask(), $urandom_range(12));
    end
    drain();
    ready_gap_one = 1'b0;

    // Throughput: broadcast with every output ready
    begin
      int unsigned x0;
      int unsigned c0;
      int unsigned o0;
      for (int j = 0; j < FANOUT; j++) ready_pct[j] = 100;
      repeat (5) @(posedge clk);
      in_gap_pct = 0;
      x0 = in_xfers;
      o0 = out_xfers[FANOUT-1];
      c0 = cycle;
      for (int p = 0; p < 20; p++) send_packet('1, 100);
      drain();
      $display("throughput: %0d flits in, %0d flits on output 7, %0d cycles", in_xfers - x0,
               out_xfers[FANOUT-1] - o0, cycle - c0);
      if ((cycle - c0) > (in_xfers - x0) + 40) fail("replication below one flit per cycle");
    end

    // Reset in mid-traffic, then a packet from the first cycle after it
    in_gap_pct = 0;
    for (int j = 0; j < FANOUT; j++) ready_pct[j] = 50;
    for (int p = 0; p < 20; p++) send_packet('1, 30);
    repeat (200) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    in_q.delete();
    for (int j = 0; j < FANOUT; j++) exp_q[j].delete();
    repeat (3) @(posedge clk);
    if (in_ready || (out_valid != '0)) fail("router ports active in reset");
    rst_n <= 1'b1;
    send_packet('1, 5);
    send_packet(rand_mask(), 17);
    drain();

    if (errors == 0) begin
      $display("PASS tb_kd_net_router seed %0d router %0d", seed, id);
    end else begin
      $display("FAIL tb_kd_net_router seed %0d router %0d errors %0d", seed, id, errors);
      $fatal(1, "failed");
    end
    $finish;
  end

endmodule
