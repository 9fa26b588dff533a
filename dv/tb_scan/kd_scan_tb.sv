// =============================================================================
// kd_scan_tb.sv : whole-quadrant scan data path testbench
// =============================================================================

`timescale 1ns / 1ps

module kd_scan_tb;

  import kd_pkg::*;
  import kd_net_pkg::*;
  import kd_proc_pkg::*;
  import kd_asm_pkg::*;
  import kd_scan_ref_pkg::*;
  import kd_comp_ref_pkg::*;

  // ===========================================================================
  // Clock, resets, run control
  // ===========================================================================
  logic            clk = 1'b0;
  // Resets start high and fall after time zero, so every asynchronous reset
  // sees an edge even from a random initial state
  logic            por_n = 1'b1;
  logic            rst_n = 1'b1;
  logic            net_rst_follow = 1'b0;
  logic            net_rst_hold   = 1'b1;
  logic            net_rst_n;
  longint unsigned cycle = 0;

  always #1.3 clk = ~clk;
  always @(posedge clk) cycle++;

  string           test_name = "none";
  int unsigned     seed = 1;
  longint unsigned watchdog_limit = 2_000_000;
  int unsigned     errors = 0;
  int unsigned     checks = 0;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, msg);
    if (errors >= 30) finish_test();
  endtask

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s seed=%0d cycle=%0d: %s", test_name, seed, cycle, msg);
    end
  endfunction

  function automatic void check_eq(input logic [63:0] seen, input logic [63:0] expected,
                                   input string what);
    check(seen === expected, $sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  task automatic finish_test();
    errors += u_axi.errors;
    errors += link_errors();
    errors += rst_errors;
    if (u_axi.errors != 0) $display("ERROR %s: %0d AXI protocol errors", test_name, u_axi.errors);
    if (checks == 0) begin
      errors++;
      $display("ERROR %s: no check ran", test_name);
    end
    if (errors == 0) begin
      $display("PASS %s seed=%0d cycles=%0d checks=%0d", test_name, seed, cycle, checks);
      $finish;
    end else begin
      $display("FAIL %s seed=%0d cycle=%0d errors=%0d checks=%0d", test_name, seed, cycle,
               errors, checks);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  always @(posedge clk) begin
    if (cycle >= watchdog_limit) begin
      $display("FAIL %s seed=%0d cycle=%0d watchdog: test still running", test_name, seed,
               cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // ===========================================================================
  // Nets
  // ===========================================================================
  logic                        func_rst_n;
  logic                        tck;
  logic                        trst_n;
  logic                        tms;
  logic                        tdi;
  logic                        tdo;
  logic                        bsr_tdi;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [REG_ADDR_W-1:0]       paddr;
  logic [DATA_W-1:0]           pwdata;
  logic [STRB_W-1:0]           pstrb;
  logic [2:0]                  pprot;
  logic                        pready;
  logic [DATA_W-1:0]           prdata;
  logic                        pslverr;
  logic                        irq;
  logic                        arvalid;
  logic                        arready;
  logic [AXI_ID_W-1:0]         arid;
  logic [AXI_ADDR_W-1:0]       araddr;
  logic [7:0]                  arlen;
  logic [2:0]                  arsize;
  logic [1:0]                  arburst;
  logic [3:0]                  arcache;
  logic [2:0]                  arprot;
  logic                        rvalid;
  logic                        rready;
  logic [AXI_ID_W-1:0]         rid;
  logic [AXI_DATA_W-1:0]       rdata;
  logic [1:0]                  rresp;
  logic                        rlast;
  logic [NUM_ROUTERS-1:0]      net_valid;
  logic [NUM_ROUTERS-1:0]      net_ready;
  flit_t [NUM_ROUTERS-1:0]     net_flit;
  logic                        hub_ring_valid;
  logic                        hub_ring_ready;
  flit_t                       hub_ring_flit;
  logic [FUSE_AW-1:0]          fuse_addr;
  logic [FUSE_BIT_W-1:0]       fuse_bit;
  logic                        fuse_read;
  logic                        fuse_prog;
  logic [DATA_W-1:0]           fuse_rdata;
  logic                        lock;
  logic [NUM_SYNC-1:0]         sync_in = '0;
  logic [NUM_SYNC-1:0]         sync_out;

  // Routers and endpoints take the hub's functional reset combined with
  // power-on reset, not o_func_rst_n
  assign net_rst_n = net_rst_follow ? (rst_n && por_n) : net_rst_hold;

  // Any reset on either side of a link relay
  logic link_rst_n;
  assign link_rst_n = rst_n && por_n && net_rst_n;

  // Reset seen at the previous edge, for the flop outputs
  logic net_rst_seen = 1'b0;
  always @(posedge clk) net_rst_seen <= !net_rst_n;

  // Router inputs after the root-link gates
  logic [NUM_ROUTERS-1:0]      rt_valid;
  logic [NUM_ROUTERS-1:0]      rt_ready;
  flit_t [NUM_ROUTERS-1:0]     rt_flit;
  // Router outputs and endpoint inputs
  logic [NUM_EPS-1:0]          ro_valid;
  logic [NUM_EPS-1:0]          ro_ready;
  flit_t [NUM_EPS-1:0]         ro_flit;
  logic [NUM_EPS-1:0]          ep_valid;
  logic [NUM_EPS-1:0]          ep_ready;
  flit_t [NUM_EPS-1:0]         ep_flit;
  // Ring: ring_*[e] leaves endpoint e, rin_*[e] enters endpoint e+1 (or the hub)
  logic [NUM_EPS-1:0]          ring_valid;
  logic [NUM_EPS-1:0]          ring_ready;
  flit_t [NUM_EPS-1:0]         ring_flit;
  logic [NUM_EPS-1:0]          rin_valid;
  logic [NUM_EPS-1:0]          rin_ready;
  flit_t [NUM_EPS-1:0]         rin_flit;
  logic [NUM_EPS-1:0]          ep_rin_valid;
  logic [NUM_EPS-1:0]          ep_rin_ready;
  flit_t [NUM_EPS-1:0]         ep_rin_flit;

  // ===========================================================================
  // Device under test: hub
  // ===========================================================================
  kd_quad_harness u_harness (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_por_n      (por_n),
    .o_func_rst_n (func_rst_n),
    .i_instance   (2'd1),
    .i_tck        (tck),
    .i_trst_n     (trst_n),
    .i_tms        (tms),
    .i_tdi        (tdi),
    .o_tdo        (tdo),
    .o_bsr_tdi    (bsr_tdi),
    .i_bsr_tdo    (bsr_tdi),
    .i_psel       (psel),
    .i_penable    (penable),
    .i_pwrite     (pwrite),
    .i_paddr      (paddr),
    .i_pwdata     (pwdata),
    .i_pstrb      (pstrb),
    .i_pprot      (pprot),
    .o_pready     (pready),
    .o_prdata     (prdata),
    .o_pslverr    (pslverr),
    .o_irq        (irq),
    .o_arvalid    (arvalid),
    .i_arready    (arready),
    .o_arid       (arid),
    .o_araddr     (araddr),
    .o_arlen      (arlen),
    .o_arsize     (arsize),
    .o_arburst    (arburst),
    .o_arcache    (arcache),
    .o_arprot     (arprot),
    .i_rvalid     (rvalid),
    .o_rready     (rready),
    .i_rid        (rid),
    .i_rdata      (rdata),
    .i_rresp      (rresp),
    .i_rlast      (rlast),
    .o_net_valid  (net_valid),
    .i_net_ready  (net_ready),
    .o_net_flit   (net_flit),
    .i_ring_valid (hub_ring_valid),
    .o_ring_ready (hub_ring_ready),
    .i_ring_flit  (hub_ring_flit),
    .o_fuse_addr  (fuse_addr),
    .o_fuse_bit   (fuse_bit),
    .o_fuse_read  (fuse_read),
    .o_fuse_prog  (fuse_prog),
    .i_fuse_rdata (fuse_rdata),
    .o_lock       (lock),
    .o_sync       (sync_out),
    .i_sync       (sync_in)
  );

  // ===========================================================================
  // Hub-side models
  // ===========================================================================
  kd_efuse_model #(
    .ACCESS_CYCLES (3),
    .PULSE_MIN     (32),
    .PULSE_MAX     (256),
    .RECOVER_MIN   (4)
  ) u_efuse (
    .i_clk   (clk),
    .i_rst_n (1'b1),
    .i_addr  (fuse_addr),
    .i_bit   (fuse_bit),
    .i_read  (fuse_read),
    .i_prog  (fuse_prog),
    .o_rdata (fuse_rdata)
  );

  kd_apb_bfm u_apb (
    .i_clk     (clk),
    .o_psel    (psel),
    .o_penable (penable),
    .o_pwrite  (pwrite),
    .o_paddr   (paddr),
    .o_pwdata  (pwdata),
    .o_pstrb   (pstrb),
    .o_pprot   (pprot),
    .i_pready  (pready),
    .i_prdata  (prdata),
    .i_pslverr (pslverr)
  );

  kd_jtag_bfm #(
    .NUM_DEV  (1),
    .MAX_BITS (64)
  ) u_jtag (
    .o_tck    (tck),
    .o_trst_n (trst_n),
    .o_tms    (tms),
    .o_tdi    (tdi),
    .i_tdo    (tdo)
  );

  kd_axi_mem_bfm u_axi (
    .i_clk     (clk),
    .i_rst_n   (func_rst_n),
    .i_arvalid (arvalid),
    .o_arready (arready),
    .i_arid    (arid),
    .i_araddr  (araddr),
    .i_arlen   (arlen),
    .i_arsize  (arsize),
    .i_arburst (arburst),
    .i_arcache (arcache),
    .i_arprot  (arprot),
    .o_rvalid  (rvalid),
    .i_rready  (rready),
    .o_rid     (rid),
    .o_rdata   (rdata),
    .o_rresp   (rresp),
    .o_rlast   (rlast)
  );

  // ===========================================================================
  // Network: root links, routers, endpoints, cores, ring
  // ===========================================================================
  int unsigned stall_pct = 0;

  for (genvar r = 0; r < NUM_ROUTERS; r++) begin : g_rt
    kd_link_throttle u_gate (
      .i_clk   (clk),
      .i_rst_n (link_rst_n),
      .i_valid (net_valid[r]),
      .o_ready (net_ready[r]),
      .i_flit  (net_flit[r]),
      .o_valid (rt_valid[r]),
      .i_ready (rt_ready[r]),
      .o_flit  (rt_flit[r])
    );

    kd_net_router u_router (
      .i_clk       (clk),
      .i_rst_n     (net_rst_n),
      .i_router_id (2'(r)),
      .i_valid     (rt_valid[r]),
      .o_ready     (rt_ready[r]),
      .i_flit      (rt_flit[r]),
      .o_valid     (ro_valid[8*r +: 8]),
      .i_ready     (ro_ready[8*r +: 8]),
      .o_flit      (ro_flit[8*r +: 8])
    );
  end

  ep_ref refs [NUM_EPS];
  ep_ref good [NUM_EPS];
  bit    core_setup = 1'b0;
  bit    core_check = 1'b0;
  int unsigned core_checked = 0;

  // Unknown draws, link cuts, shift counts and shift utilization per core
  longint unsigned x_seed = 0;
  bit              x_flip = 1'b0;
  int              cut_pkt [NUM_EPS];
  int unsigned     cut_flit [NUM_EPS];
  int unsigned     cuts_done [NUM_EPS];
  longint unsigned core_shifts [NUM_EPS];
  longint unsigned core_pulses [NUM_EPS];
  bit              util_on = 1'b0;
  longint unsigned util_first [NUM_EPS];
  longint unsigned util_last [NUM_EPS];
  longint unsigned util_shifts [NUM_EPS];
  int unsigned     rst_errors = 0;

  initial begin
    for (int e = 0; e < NUM_EPS; e++) cut_pkt[e] = -1;
  end

  for (genvar e = 0; e < NUM_EPS; e++) begin : g_ep
    logic        scan_en;
    logic        shift_en;
    logic        cap_en;
    logic [63:0] scan_in;
    logic [63:0] scan_out;

    kd_link_throttle u_gate (
      .i_clk   (clk),
      .i_rst_n (link_rst_n),
      .i_valid (ro_valid[e]),
      .o_ready (ro_ready[e]),
      .i_flit  (ro_flit[e]),
      .o_valid (ep_valid[e]),
      .i_ready (ep_ready[e]),
      .o_flit  (ep_flit[e])
    );

    kd_scan_ep u_ep (
      .i_clk        (clk),
      .i_rst_n      (net_rst_n),
      .i_lock       (lock),
      .i_ep_id      (5'(e)),
      .i_valid      (ep_valid[e]),
      .o_ready      (ep_ready[e]),
      .i_flit       (ep_flit[e]),
      .i_ring_valid (ep_rin_valid[e]),
      .o_ring_ready (ep_rin_ready[e]),
      .i_ring_flit  (ep_rin_flit[e]),
      .o_ring_valid (ring_valid[e]),
      .i_ring_ready (ring_ready[e]),
      .o_ring_flit  (ring_flit[e]),
      .o_scan_en    (scan_en),
      .o_shift_en   (shift_en),
      .o_cap_en     (cap_en),
      .o_scan_in    (scan_in),
      .i_scan_out   (scan_out)
    );

    kd_scan_core_model u_core (
      .i_clk      (clk),
      .i_scan_en  (scan_en),
      .i_shift_en (shift_en),
      .i_cap_en   (cap_en),
      .i_scan_in  (scan_in),
      .o_scan_out (scan_out)
    );

    kd_link_throttle u_ring_gate (
      .i_clk   (clk),
      .i_rst_n (link_rst_n),
      .i_valid (ring_valid[e]),
      .o_ready (ring_ready[e]),
      .i_flit  (ring_flit[e]),
      .o_valid (rin_valid[e]),
      .i_ready (rin_ready[e]),
      .o_flit  (rin_flit[e])
    );

    // Core setup from the reference, and the end-of-run chain comparison
    always @(posedge clk) begin
      slice_t      st [];
      int unsigned idx;
      if (shift_en || cap_en || ep_valid[e] || ring_valid[e]) last_act = cycle;
      u_gate.cut_pkt  = cut_pkt[e];
      u_gate.cut_flit = cut_flit[e];
      cuts_done[e]    = u_gate.cuts_done;
      core_shifts[e]  = u_core.shifts;
      core_pulses[e]  = u_core.pulses;
      if (util_on && shift_en) begin
        if (util_shifts[e] == 0) util_first[e] = cycle;
        util_last[e] = cycle;
        util_shifts[e]++;
      end
      // Nothing reaches the core in reset, and no input accepts a flit
      // from the first edge of reset on
      if (!net_rst_n && (scan_en || shift_en || cap_en || scan_in != '0)) begin
        rst_errors++;
        if (rst_errors <= 5) $display("ERROR endpoint %0d: core outputs active in reset at cycle %0d",
                                      e, cycle);
      end
      if (!net_rst_n && net_rst_seen && (ep_ready[e] || ep_rin_ready[e])) begin
        rst_errors++;
        if (rst_errors <= 5) $display("ERROR endpoint %0d: ready high in reset at cycle %0d", e,
                                      cycle);
      end
      if (core_setup) begin
        u_core.set_length(refs[e].core_len);
        u_core.defects = refs[e].defects;
        u_core.xcells  = refs[e].xcells;
        u_core.x_seed  = x_seed;
        u_core.x_flip  = x_flip;
        u_gate.clear_counters();
        u_gate.cuts_done = 0;
        u_gate.stall_pct      = stall_pct;
        u_ring_gate.stall_pct = stall_pct;
        // Flits seen before reset took effect are not link traffic
        u_gate.errors         = 0;
        u_ring_gate.errors    = 0;
      end
      if (core_check) begin
        check(u_gate.errors == 0 && u_ring_gate.errors == 0,
              $sformatf("endpoint %0d: link held-flit errors", e));
        check(u_core.protocol_errors == 0,
              $sformatf("endpoint %0d core interface protocol errors %0d", e,
                        u_core.protocol_errors));
        check(u_core.cap_lens.size() == refs[e].cap_lens.size(),
              $sformatf("endpoint %0d: %0d capture sequences, expected %0d", e,
                        u_core.cap_lens.size(), refs[e].cap_lens.size()));
        if (u_core.cap_states.size() == refs[e].cap_states.size()) begin
          idx = 0;
          for (int i = 0; i < refs[e].cap_lens.size(); i++) begin
            for (int unsigned p = 0; p < refs[e].cap_lens[i]; p++) begin
              if ((u_core.cap_states[idx] & ~refs[e].cap_xms[idx])
                  !== (refs[e].cap_states[idx] & ~refs[e].cap_xms[idx])) begin
                check(1'b0, $sformatf({"endpoint %0d load %0d position %0d: chain state ",
                                       "0x%016h, expected 0x%016h, unknown 0x%016h"}, e, i,
                                      p, u_core.cap_states[idx], refs[e].cap_states[idx],
                                      refs[e].cap_xms[idx]));
                p   = refs[e].cap_lens[i];
              end
              idx++;
            end
          end
          checks++;
        end
        if (refs[e].known) begin
          u_core.linear(st);
          for (int unsigned p = 0; p < refs[e].core_len; p++) begin
            if ((st[p] & ~refs[e].xm[p]) !== (refs[e].st[p] & ~refs[e].xm[p])) begin
              check(1'b0, $sformatf({"endpoint %0d final state position %0d: 0x%016h, ",
                                     "expected 0x%016h, unknown 0x%016h"}, e, p, st[p],
                                    refs[e].st[p], refs[e].xm[p]));
              break;
            end
          end
          checks++;
        end
        check(refs[e].errors == 0,
              $sformatf("endpoint %0d: %0d reference model errors", e, refs[e].errors));
        refs[e].errors = 0;
        u_core.cap_states.delete();
        u_core.cap_lens.delete();
        refs[e].cap_states.delete();
        refs[e].cap_xms.delete();
        refs[e].cap_lens.delete();
        core_checked++;
      end
    end
  end

  // No hub or router port takes a transfer in reset. The hub's handshake
  // outputs are gated by its reset synchronizer, and the router readies are
  // flops that fall at the first edge of reset.
  always @(posedge clk) begin
    if (!(rst_n && por_n) && (pready || arvalid || rready || net_valid != '0 || hub_ring_ready))
    begin
      rst_errors++;
      if (rst_errors <= 5) $display("ERROR hub: handshake output high in reset at cycle %0d", cycle);
    end
    if (!net_rst_n && net_rst_seen && rt_ready != '0) begin
      rst_errors++;
      if (rst_errors <= 5) $display("ERROR router: input ready high in reset at cycle %0d", cycle);
    end
  end

  // ===========================================================================
  // Logic BIST monitors: endpoint ports, core pins, answers at the hub
  // ===========================================================================
  // Sampled at the falling edge, so every value and the cycle number belong
  // to the same cycle. A flit counts in the cycle its valid and ready are
  // both high, as a shift counts in the cycle its shift enable is high.
  typedef struct {
    longint unsigned cycle;
    word_t           data;
  } lb_seen_t;

  // A run of consecutive cycles; marked counts the shifts with scan_in[63]
  // high
  typedef struct {
    longint unsigned first;
    longint unsigned len;
    longint unsigned marked;
  } lb_run_t;

  typedef struct {
    word_t           hdr;
    word_t           mask;
    word_t           word0;
    longint unsigned first;
    longint unsigned last;
    int unsigned     flits;
    int unsigned     ready_low;
  } lb_pkt_t;

  typedef struct {
    int unsigned     ep;
    word_t           tag;
    longint unsigned cycle;
    word_t           words [RESP_WORDS];
  } lb_ans_t;

  bit              lb_mon_on = 1'b0;
  lb_seen_t        lb_ctrl_seen [NUM_EPS][$];
  lb_run_t         lb_shift_runs [NUM_EPS][$];
  lb_run_t         lb_low_runs [NUM_EPS][$];
  longint unsigned lb_cap_cycles [NUM_EPS][$];
  lb_pkt_t         lb_pkts [NUM_EPS][$];
  lb_ans_t         lb_answers [$];
  longint unsigned lb_lock_cycle = 0;
  bit              lb_lock_seen = 1'b0;
  int unsigned     lb_locked_active [NUM_EPS];
  // Cycles in which an endpoint's own answer header left its ring output
  longint unsigned lb_departs [NUM_EPS][$];

  for (genvar e = 0; e < NUM_EPS; e++) begin : g_lbmon
    bit              open;
    int unsigned     idx;
    word_t           index;
    longint unsigned last_shift;
    longint unsigned last_low;
    always @(negedge clk) begin
      pkt_hdr_t h;
      if (!lb_mon_on || !net_rst_n) begin
        open       = 1'b0;
        idx        = 0;
        last_shift = 0;
        last_low   = 0;
      end else begin
        // Packets into the endpoint, and the LB_CTRL pairs of those
        // addressed to it
        if (open && !ep_ready[e]) lb_pkts[e][$].ready_low++;
        if (ep_valid[e] && ep_ready[e]) begin
          if (!open) begin
            lb_pkt_t p;
            p.hdr       = ep_flit[e].data;
            p.mask      = '0;
            p.word0     = '0;
            p.first     = cycle;
            p.last      = cycle;
            p.flits     = 0;
            p.ready_low = 0;
            lb_pkts[e].push_back(p);
            open = 1'b1;
            idx  = 0;
          end
          lb_pkts[e][$].flits++;
          lb_pkts[e][$].last = cycle;
          h = pkt_hdr_t'(lb_pkts[e][$].hdr);
          if (idx == 1) lb_pkts[e][$].mask = ep_flit[e].data;
          if (idx == 2) lb_pkts[e][$].word0 = ep_flit[e].data;
          if (idx >= 2 && h.ptype == PKT_CONFIG && lb_pkts[e][$].mask[e] && !ep_flit[e].abort
              && h.length[0] == 1'b0) begin
            if (idx % 2 == 0) begin
              index = ep_flit[e].data;
            end else if (index == 32'(EP_REG_LB_CTRL) && kd_lbist_ref_pkg::lb_ctrl_legal(ep_flit[e].data)) begin
              lb_ctrl_seen[e].push_back('{cycle, ep_flit[e].data});
            end
          end
          idx++;
          if (ep_flit[e].last || ep_flit[e].abort) open = 1'b0;
        end

        // Core pins
        if (g_ep[e].shift_en) begin
          if (lb_shift_runs[e].size() != 0 && last_shift == cycle - 1) begin
            lb_shift_runs[e][$].len++;
          end else begin
            lb_shift_runs[e].push_back('{cycle, 1, 0});
          end
          if (g_ep[e].scan_in[MAX_CHAINS-1]) lb_shift_runs[e][$].marked++;
          last_shift = cycle;
        end
        if (!g_ep[e].scan_en) begin
          if (lb_low_runs[e].size() != 0 && last_low == cycle - 1) lb_low_runs[e][$].len++;
          else lb_low_runs[e].push_back('{cycle, 1, 0});
          last_low = cycle;
        end
        if (g_ep[e].cap_en) lb_cap_cycles[e].push_back(cycle);
        if (lock && (g_ep[e].shift_en || g_ep[e].cap_en || g_ep[e].scan_en
                     || g_ep[e].scan_in != '0)) begin
          lb_locked_active[e]++;
        end
      end
    end
  end

  // Whole answers at the hub's ring input, at the cycle of their last flit
  int unsigned lb_ans_idx = 0;
  lb_ans_t     lb_ans_cur;
  always @(negedge clk) begin
    resp_hdr_t rh;
    if (!lb_mon_on) begin
      lb_ans_idx = 0;
    end else begin
      if (lock && !lb_lock_seen) begin
        lb_lock_seen  = 1'b1;
        lb_lock_cycle = cycle;
      end
      if (hub_ring_valid && hub_ring_ready) begin
        if (lb_ans_idx == 0) begin
          rh            = resp_hdr_t'(hub_ring_flit.data);
          lb_ans_cur.ep = rh.ep_id;
        end
        if (lb_ans_idx == 1) lb_ans_cur.tag = hub_ring_flit.data;
        if (lb_ans_idx >= 1 && lb_ans_idx <= RESP_WORDS) begin
          lb_ans_cur.words[lb_ans_idx-1] = hub_ring_flit.data;
        end
        lb_ans_idx++;
        if (hub_ring_flit.last || hub_ring_flit.abort) begin
          lb_ans_cur.cycle = cycle;
          lb_answers.push_back(lb_ans_cur);
          lb_ans_idx = 0;
        end
      end
    end
  end

  // Own answers leaving each endpoint
  for (genvar e = 0; e < NUM_EPS; e++) begin : g_lbring
    bit in_packet;
    always @(negedge clk) begin
      resp_hdr_t rh;
      if (!lb_mon_on || !net_rst_n) begin
        in_packet = 1'b0;
      end else if (ring_valid[e] && ring_ready[e]) begin
        rh = resp_hdr_t'(ring_flit[e].data);
        if (!in_packet && rh.ptype == PKT_RESP && rh.ep_id == 5'(e)) begin
          lb_departs[e].push_back(cycle);
        end
        in_packet = !(ring_flit[e].last || ring_flit[e].abort);
      end
    end
  end

  function automatic void lb_mon_clear();
    for (int e = 0; e < NUM_EPS; e++) begin
      lb_ctrl_seen[e].delete();
      lb_departs[e].delete();
      lb_shift_runs[e].delete();
      lb_low_runs[e].delete();
      lb_cap_cycles[e].delete();
      lb_pkts[e].delete();
      lb_locked_active[e] = 0;
    end
    lb_answers.delete();
    lb_lock_seen = 1'b0;
  endfunction

  // Ring: endpoint 0 input tied off, endpoint 31 into the hub
  assign ep_rin_valid[0] = 1'b0;
  assign ep_rin_flit[0]  = '0;
  for (genvar e = 1; e < NUM_EPS; e++) begin : g_ring
    assign ep_rin_valid[e] = rin_valid[e-1];
    assign ep_rin_flit[e]  = rin_flit[e-1];
    assign rin_ready[e-1]  = ep_rin_ready[e];
  end
  assign rin_ready[NUM_EPS-1] = hub_ring_ready;
  assign hub_ring_valid       = rin_valid[NUM_EPS-1];
  assign hub_ring_flit        = rin_flit[NUM_EPS-1];

  // ===========================================================================
  // Phase trace, on with +phases
  // ===========================================================================
  logic [NUM_EPS-1:0] pin_shift;
  logic [NUM_EPS-1:0] pin_cap;
  for (genvar e = 0; e < NUM_EPS; e++) begin : g_pins
    assign pin_shift[e] = g_ep[e].shift_en;
    assign pin_cap[e]   = g_ep[e].cap_en;
  end

  kd_scan_phase_mon u_phase (
    .i_clk            (clk),
    .i_rst_n          (rst_n && por_n),
    .i_cycle          (cycle),
    .i_net_valid      (net_valid),
    .i_net_ready      (net_ready),
    .i_net_flit       (net_flit),
    .i_ep_valid       (ep_valid),
    .i_ep_ready       (ep_ready),
    .i_ep_flit        (ep_flit),
    .i_shift_en       (pin_shift),
    .i_cap_en         (pin_cap),
    .i_ring_valid     (ring_valid),
    .i_ring_ready     (ring_ready),
    .i_ring_flit      (ring_flit),
    .i_hub_ring_valid (hub_ring_valid),
    .i_hub_ring_ready (hub_ring_ready),
    .i_hub_ring_flit  (hub_ring_flit),
    .i_psel           (psel),
    .i_penable        (penable),
    .i_pready         (pready),
    .i_pwrite         (pwrite),
    .i_paddr          (paddr),
    .i_pwdata         (pwdata),
    .i_prdata         (prdata),
    .i_arvalid        (arvalid),
    .i_arready        (arready),
    .i_rvalid         (rvalid),
    .i_rready         (rready)
  );

  function automatic int unsigned link_errors();
    return g_rt[0].u_gate.errors + g_rt[1].u_gate.errors + g_rt[2].u_gate.errors
           + g_rt[3].u_gate.errors;
  endfunction

  for (genvar r = 0; r < NUM_ROUTERS; r++) begin : g_rtcfg
    always @(posedge clk) begin
      if (core_setup) begin
        g_rt[r].u_gate.stall_pct = stall_pct;
        g_rt[r].u_gate.errors    = 0;
      end
    end
  end

  // ===========================================================================
  // Root output monitor: packets per link and payload utilization
  // ===========================================================================
  typedef struct {
    word_t       hdr;
    word_t       mask;
    int unsigned payload;
    bit          aborted;
    bit          last_ok;
    longint unsigned checksum;
  } link_pkt_t;

  link_pkt_t       link_pkts [NUM_ROUTERS][$];
  word_t           link_words [NUM_ROUTERS][$];
  int unsigned     link_idx [NUM_ROUTERS];
  // Same figure over SHIFT packets only, the pattern stream
  longint unsigned spay_first = 0;
  longint unsigned spay_last = 0;
  longint unsigned spay_cycles = 0;
  bit              spay_seen = 1'b0;
  bit              link_shift [NUM_ROUTERS];
  longint unsigned last_act = 0;
  longint unsigned pay_first = 0;
  longint unsigned pay_last = 0;
  longint unsigned pay_cycles = 0;
  bit              pay_seen = 1'b0;
  bit              mon_on = 1'b1;

  always @(posedge clk) begin
    bit any_payload;
    bit any_shift;
    link_pkt_t p;
    pkt_hdr_t  h;
    any_payload = 1'b0;
    any_shift   = 1'b0;
    if (rst_n && por_n && mon_on) begin
      for (int r = 0; r < NUM_ROUTERS; r++) begin
        if (net_valid[r] && net_ready[r]) begin
          if (link_idx[r] == 0) begin
            p.hdr      = net_flit[r].data;
            p.payload  = 0;
            p.aborted  = 1'b0;
            p.mask     = '0;
            p.last_ok  = 1'b0;
            p.checksum = 0;
            link_pkts[r].push_back(p);
            h             = pkt_hdr_t'(net_flit[r].data);
            link_shift[r] = (h.ptype == PKT_SHIFT);
          end else if (link_idx[r] == 1) begin
            link_pkts[r][$].mask = net_flit[r].data;
          end else if (!net_flit[r].abort) begin
            link_pkts[r][$].payload++;
            link_words[r].push_back(net_flit[r].data);
            any_payload = 1'b1;
            if (link_shift[r]) any_shift = 1'b1;
          end
          if (net_flit[r].abort) link_pkts[r][$].aborted = 1'b1;
          if (net_flit[r].last || net_flit[r].abort) begin
            link_pkts[r][$].last_ok = net_flit[r].last;
            link_idx[r] = 0;
          end else begin
            link_idx[r]++;
          end
        end
      end
    end
    for (int r = 0; r < NUM_ROUTERS; r++) if (net_valid[r] && net_ready[r]) last_act = cycle;
    if (hub_ring_valid) last_act = cycle;
    if (any_payload) begin
      if (!pay_seen) pay_first = cycle;
      pay_seen = 1'b1;
      pay_last = cycle;
      pay_cycles++;
    end
    if (any_shift) begin
      if (!spay_seen) spay_first = cycle;
      spay_seen = 1'b1;
      spay_last = cycle;
      spay_cycles++;
    end
  end

  function automatic void mon_clear();
    for (int r = 0; r < NUM_ROUTERS; r++) begin
      link_pkts[r].delete();
      link_words[r].delete();
      link_idx[r] = 0;
    end
    pay_seen    = 1'b0;
    pay_cycles  = 0;
    spay_seen   = 1'b0;
    spay_cycles = 0;
  endfunction

  // ===========================================================================
  // APB helpers
  // ===========================================================================
  function automatic logic [15:0] ra(input reg_block_e blk, input logic [7:0] off);
    return {blk, off};
  endfunction

  task automatic apb_wr(input logic [15:0] addr, input logic [31:0] data);
    logic err;
    u_apb.write(addr, data, err);
    check(!err, $sformatf("APB write 0x%04h answered PSLVERR", addr));
  endtask

  task automatic apb_rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    u_apb.read(addr, data, err);
    check(!err, $sformatf("APB read 0x%04h answered PSLVERR", addr));
  endtask

  `include "kd_scan_tests.svh"
  `include "kd_scan_comp_tests.svh"
  `include "kd_scan_lbist_tests.svh"

endmodule
