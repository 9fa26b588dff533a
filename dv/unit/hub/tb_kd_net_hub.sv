// =============================================================================
// tb_kd_net_hub.sv : unit tests of pattern fetch, root and sink
// =============================================================================

module tb_kd_net_hub;

  import kd_pkg::*;
  import kd_net_pkg::*;
  import tb_hub_pkg::*;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  logic   lock;
  longint cyc;
  longint watchdog_limit;
  int     errors;
  string  test;
  int     seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > watchdog_limit) begin
      $display("ports: idle %0d error %0d desc %0d/%0d inline req %0d/%0d data %0d/%0d net %b/%b ring %0d/%0d",
               fetch_idle, fetch_error, desc_valid, desc_ready, inl_req_valid, inl_req_ready,
               inl_valid, inl_ready, net_valid, net_ready, ring_valid, ring_ready);
      $display("models: flits taken %0d %0d %0d %0d, bursts outstanding %0d, arvalid %0d",
               got_size(0), got_size(1), got_size(2), got_size(3), u_axi.outstanding, arvalid);
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test, cyc);
    end
  end

  function automatic void fail(input string msg);
    $display("ERROR [%0d] %s", cyc, msg);
    errors++;
  endfunction

  // ===========================================================================
  // DUT
  // ===========================================================================
  reg_req_t                reg_req;
  logic                    fetch_reg_valid;
  logic                    fetch_rsp_valid;
  reg_rsp_t                fetch_rsp;
  logic                    net_reg_valid;
  logic                    net_rsp_valid;
  reg_rsp_t                net_rsp;
  logic                    desc_valid;
  logic                    desc_ready;
  fetch_desc_t             desc;
  logic                    fetch_idle;
  logic                    fetch_error;
  logic                    inl_req_valid;
  logic                    inl_req_ready;
  pkt_req_t                inl_req;
  logic                    inl_valid;
  logic                    inl_ready;
  logic [31:0]             inl_data;
  logic                    inl_last;
  logic                    sch_run;
  logic                    sch_req_valid;
  logic                    sch_req_ready;
  pkt_req_t                sch_req;
  logic                    sch_valid;
  logic                    sch_ready;
  logic [31:0]             sch_data;
  logic                    sch_last;
  logic                    arvalid;
  logic                    arready;
  logic [AXI_ID_W-1:0]     arid;
  logic [AXI_ADDR_W-1:0]   araddr;
  logic [7:0]              arlen;
  logic [2:0]              arsize;
  logic [1:0]              arburst;
  logic [3:0]              arcache;
  logic [2:0]              arprot;
  logic                    rvalid;
  logic                    rready;
  logic [AXI_ID_W-1:0]     rid;
  logic [AXI_DATA_W-1:0]   rdata;
  logic [1:0]              rresp;
  logic                    rlast;
  logic [3:0]              net_valid;
  logic [3:0]              net_ready;
  flit_t [3:0]             net_flit;
  logic                    ring_valid;
  logic                    ring_ready;
  flit_t                   ring_flit;
  logic [SYNC_TAG_W-1:0]   sync_tag;
  logic                    sync_tag_load;
  logic [31:0]             ans_match;
  logic [31:0]             ans_fail;
  logic                    irq_fetch_error;
  logic                    irq_rsp_overflow;

  kd_net_hub u_dut (
    .i_clk                 (clk),
    .i_rst_n               (rst_n),
    .i_lock                (lock),
    .i_reg_req             (reg_req),
    .i_fetch_reg_valid     (fetch_reg_valid),
    .o_fetch_reg_rsp_valid (fetch_rsp_valid),
    .o_fetch_reg_rsp       (fetch_rsp),
    .i_net_reg_valid       (net_reg_valid),
    .o_net_reg_rsp_valid   (net_rsp_valid),
    .o_net_reg_rsp         (net_rsp),
    .i_desc_valid          (desc_valid),
    .o_desc_ready          (desc_ready),
    .i_desc                (desc),
    .o_fetch_idle          (fetch_idle),
    .o_fetch_error         (fetch_error),
    .i_inl_req_valid       (inl_req_valid),
    .o_inl_req_ready       (inl_req_ready),
    .i_inl_req             (inl_req),
    .i_inl_valid           (inl_valid),
    .o_inl_ready           (inl_ready),
    .i_inl_data            (inl_data),
    .i_inl_last            (inl_last),
    .i_sch_run             (sch_run),
    .i_sch_req_valid       (sch_req_valid),
    .o_sch_req_ready       (sch_req_ready),
    .i_sch_req             (sch_req),
    .i_sch_valid           (sch_valid),
    .o_sch_ready           (sch_ready),
    .i_sch_data            (sch_data),
    .i_sch_last            (sch_last),
    .o_arvalid             (arvalid),
    .i_arready             (arready),
    .o_arid                (arid),
    .o_araddr              (araddr),
    .o_arlen               (arlen),
    .o_arsize              (arsize),
    .o_arburst             (arburst),
    .o_arcache             (arcache),
    .o_arprot              (arprot),
    .i_rvalid              (rvalid),
    .o_rready              (rready),
    .i_rid                 (rid),
    .i_rdata               (rdata),
    .i_rresp               (rresp),
    .i_rlast               (rlast),
    .o_net_valid           (net_valid),
    .i_net_ready           (net_ready),
    .o_net_flit            (net_flit),
    .i_ring_valid          (ring_valid),
    .o_ring_ready          (ring_ready),
    .i_ring_flit           (ring_flit),
    .i_sync_tag            (sync_tag),
    .i_sync_tag_load       (sync_tag_load),
    .o_ans_match           (ans_match),
    .o_ans_fail            (ans_fail),
    .o_sch_ans_valid       (),
    .o_sch_ans_ep          (),
    .o_sch_ans_tag         (),
    .o_sch_ans_status      (),
    .o_sch_ans_lb_status   (),
    .o_irq_fetch_error     (irq_fetch_error),
    .o_irq_rsp_overflow    (irq_rsp_overflow)
  );

  // ===========================================================================
  // Bus-functional models
  // ===========================================================================
  int                    lat_mean;
  int                    lat_spread;
  int                    arready_pct;
  int                    rvalid_pct;
  logic                  err_en;
  logic [AXI_ADDR_W-1:0] err_addr;
  int                    ready_pct [4];

  tb_hub_axi_slave u_axi (
    .clk         (clk),
    .rst_n       (rst_n),
    .lat_mean    (lat_mean),
    .lat_spread  (lat_spread),
    .arready_pct (arready_pct),
    .rvalid_pct  (rvalid_pct),
    .err_en      (err_en),
    .err_addr    (err_addr),
    .arvalid     (arvalid),
    .arready     (arready),
    .arid        (arid),
    .araddr      (araddr),
    .arlen       (arlen),
    .arsize      (arsize),
    .arburst     (arburst),
    .rvalid      (rvalid),
    .rready      (rready),
    .rid         (rid),
    .rdata       (rdata),
    .rresp       (rresp),
    .rlast       (rlast)
  );

  tb_hub_router_sink u_rs0 (.clk(clk), .rst_n(rst_n), .ready_pct(ready_pct[0]),
    .valid(net_valid[0]), .ready(net_ready[0]), .flit(net_flit[0]));
  tb_hub_router_sink u_rs1 (.clk(clk), .rst_n(rst_n), .ready_pct(ready_pct[1]),
    .valid(net_valid[1]), .ready(net_ready[1]), .flit(net_flit[1]));
  tb_hub_router_sink u_rs2 (.clk(clk), .rst_n(rst_n), .ready_pct(ready_pct[2]),
    .valid(net_valid[2]), .ready(net_ready[2]), .flit(net_flit[2]));
  tb_hub_router_sink u_rs3 (.clk(clk), .rst_n(rst_n), .ready_pct(ready_pct[3]),
    .valid(net_valid[3]), .ready(net_ready[3]), .flit(net_flit[3]));

  function automatic int got_size(input int r);
    case (r)
      0:       return u_rs0.got.size();
      1:       return u_rs1.got.size();
      2:       return u_rs2.got.size();
      default: return u_rs3.got.size();
    endcase
  endfunction

  function automatic flit_t got_at(input int r, input int i);
    case (r)
      0:       return u_rs0.got[i];
      1:       return u_rs1.got[i];
      2:       return u_rs2.got[i];
      default: return u_rs3.got[i];
    endcase
  endfunction

  task automatic clear_got();
    u_rs0.got.delete();
    u_rs1.got.delete();
    u_rs2.got.delete();
    u_rs3.got.delete();
  endtask

  // ===========================================================================
  // Port monitors
  // ===========================================================================
  int irq_fetch_count;
  int irq_ovf_count;
  int fetch_pending;
  int net_pending;
  int axi_error_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (desc_ready || inl_req_ready || inl_ready || ring_ready || rready || arvalid
          || net_valid != '0) begin
        fail("a port is open during reset");
      end
    end else begin
      if (irq_fetch_error) irq_fetch_count++;
      if (irq_rsp_overflow) irq_ovf_count++;
      if (rvalid && rready && rresp != 2'b00) axi_error_beats++;
      // An inline packet may start only when fetch is idle
      if (inl_req_valid && inl_req_ready && !fetch_idle) begin
        fail("inline request accepted while fetch is not idle");
      end
      if (fetch_rsp_valid) begin
        if (fetch_pending == 0) fail("FETCH answer without a request");
        fetch_pending--;
      end
      if (net_rsp_valid) begin
        if (net_pending == 0) fail("NET answer without a request");
        net_pending--;
      end
    end
  end

  // ===========================================================================
  // Scheduler source: drain flag reference and take rules
  // ===========================================================================
  // Inline packets of length zero end inside the root, so the scheduler test
  // sends none and the flag below follows the ports exactly. sched_exact
  // also asks for the take in every cycle the root must take the request,
  // which holds only with every router ready.
  typedef struct {
    longint cycle;
    int     descs;
    int     inlines;
  } run_rec_t;

  bit       drain_ref;
  bit       inl_open;
  bit       sch_open;
  bit       sched_exact;
  bit       sch_late;
  int       desc_taken;
  int       inl_taken;
  run_rec_t run_recs[$];
  longint   sch_takes[$];
  longint   sch_last_cyc;
  event     sch_last_ev;
  event     inl_take_ev;

  always @(posedge clk) begin
    if (!rst_n) begin
      drain_ref = 1'b0;
      inl_open  = 1'b0;
      sch_open  = 1'b0;
      sch_late  = 1'b0;
    end else begin
      bit sch_take;
      bit inl_take;
      bit eligible;
      sch_take = sch_req_valid && sch_req_ready;
      inl_take = inl_req_valid && inl_req_ready;
      eligible = sch_req_valid && !drain_ref && !sch_run && !lock;

      // Take rules
      if (sch_take && (drain_ref || sch_run || lock || inl_open || sch_open)) begin
        fail($sformatf("scheduler request taken with drain %0d run %0d lock %0d, inline open %0d, scheduler open %0d",
                       drain_ref, sch_run, lock, inl_open, sch_open));
      end
      if (inl_take && eligible) fail("inline request taken ahead of the scheduler's");
      // Reported once per request
      if (sched_exact && eligible && !sch_take && fetch_idle && !inl_open && !sch_open && !sch_late) begin
        fail("scheduler request not taken with the root between packets and the drain flag low");
        sch_late = 1'b1;
      end
      if (sch_take) sch_late = 1'b0;

      // Requests before each RUN
      if (desc_valid && desc_ready) desc_taken++;
      if (sch_run) run_recs.push_back('{cyc, desc_taken, inl_taken + int'(inl_req_valid)});
      if (inl_take) inl_taken++;
      if (sch_take) sch_takes.push_back(cyc);

      // Drain flag and open packets
      if (sch_run) drain_ref = 1'b1;
      else if (fetch_idle && !inl_req_valid && !inl_open) drain_ref = 1'b0;
      if (inl_valid && inl_ready && inl_last) inl_open = 1'b0;
      if (inl_take) begin
        inl_open = 1'b1;
        -> inl_take_ev;
      end
      if (sch_valid && sch_ready && sch_last) begin
        sch_open     = 1'b0;
        sch_last_cyc = cyc;
        -> sch_last_ev;
      end
      if (sch_take) sch_open = 1'b1;
    end
  end

  // ===========================================================================
  // Register master
  // ===========================================================================
  // Procedural code runs at the falling edge and drives with blocking
  // assignments; handshakes are sampled at the rising edge.
  task automatic reg_op(input bit net, input bit write, input logic [7:0] off,
                        input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
    int n;
    reg_req.master = MASTER_APB;
    reg_req.write  = write;
    reg_req.addr   = {net ? BLOCK_NET : BLOCK_FETCH, off};
    reg_req.wdata  = wdata;
    reg_req.wstrb  = 4'hF;
    if (net) begin
      net_reg_valid = 1'b1;
      net_pending++;
    end else begin
      fetch_reg_valid = 1'b1;
      fetch_pending++;
    end
    @(negedge clk);
    net_reg_valid   = 1'b0;
    fetch_reg_valid = 1'b0;
    n = 0;
    while (!(net ? net_rsp_valid : fetch_rsp_valid)) begin
      @(negedge clk);
      n++;
      if (n > 10) begin
        fail($sformatf("no answer to %s offset %h", net ? "NET" : "FETCH", off));
        break;
      end
    end
    rdata = net ? net_rsp.rdata : fetch_rsp.rdata;
    err   = net ? net_rsp.error : fetch_rsp.error;
    // Exactly one answer
    @(negedge clk);
    if (net ? net_rsp_valid : fetch_rsp_valid) fail("second answer to one request");
  endtask

  task automatic reg_wr(input bit net, input logic [7:0] off, input logic [31:0] wdata,
                        input bit exp_err = 1'b0);
    logic [31:0] d;
    logic        e;
    reg_op(net, 1'b1, off, wdata, d, e);
    if (e != exp_err) fail($sformatf("write %s %h: error %0d, expected %0d",
                                     net ? "NET" : "FETCH", off, e, exp_err));
  endtask

  task automatic reg_rd(input bit net, input logic [7:0] off, output logic [31:0] d,
                        input bit exp_err = 1'b0);
    logic e;
    reg_op(net, 1'b0, off, 32'h0, d, e);
    if (e != exp_err) fail($sformatf("read %s %h: error %0d, expected %0d",
                                     net ? "NET" : "FETCH", off, e, exp_err));
  endtask

  task automatic reg_expect(input bit net, input logic [7:0] off, input logic [31:0] exp,
                            input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] d;
    reg_rd(net, off, d);
    if ((d & mask) != (exp & mask)) fail($sformatf("%s %h reads %h, expected %h",
                                         net ? "NET" : "FETCH", off, d, exp));
  endtask

  // ===========================================================================
  // Reference packets
  // ===========================================================================
  class exp_pkt;
    logic [3:0]  sel;
    logic [31:0] words[$];
    int          desc_idx;
    root_src_e   src;
  endclass

  exp_pkt              exp_q[$];
  logic [15:0][31:0]   groups;

  function automatic exp_pkt make_pkt(input pkt_spec_t s, input logic [19:0] len,
                                      input logic [31:0] m);
    exp_pkt p;
    logic [31:0] mask;
    p = new();
    mask = ref_mask(s, m, groups);
    p.sel = ref_sel(mask);
    p.words.push_back(ref_hdr(s, len));
    p.words.push_back(mask);
    p.desc_idx = -1;
    p.src = SRC_INLINE;
    return p;
  endfunction

  // Word w of packet p as a router must see it. The root clears the
  // scheduler mark in every READ payload word from fetch or an inline send.
  function automatic logic [31:0] exp_word(input exp_pkt p, input int w);
    pkt_hdr_t    hdr;
    logic [31:0] word;
    hdr  = pkt_hdr_t'(p.words[0]);
    word = p.words[w];
    if (w >= 2 && hdr.ptype == PKT_READ && p.src != SRC_SCHED) word[SCHED_TAG_BIT] = 1'b0;
    return word;
  endfunction

  // Per router: flits of packet p from index gi; 0 complete, 1 none, 2 aborted
  function automatic int match_pkt(input int r, inout int gi, input exp_pkt p,
                                   input bit allow_abort, output int nwords);
    nwords = 0;
    for (int w = 0; w < p.words.size(); w++) begin
      flit_t       f;
      logic [31:0] word;
      if (gi >= got_size(r)) begin
        if (allow_abort && w == 0) return 1;
        fail($sformatf("router %0d: stream ends inside a packet at word %0d", r, w));
        return 3;
      end
      f = got_at(r, gi);
      if (allow_abort && f.abort) begin
        gi++;
        nwords = w;
        if (!f.last || f.data != 0 || w < 2) begin
          fail($sformatf("router %0d: bad abort flit at word %0d", r, w));
        end
        return 2;
      end
      word = exp_word(p, w);
      if (f.data != word || f.last != (w == p.words.size() - 1) || f.abort) begin
        fail($sformatf("router %0d: word %0d is %h last %0d abort %0d, expected %h last %0d",
                       r, w, f.data, f.last, f.abort, word, w == p.words.size() - 1));
        return 3;
      end
      gi++;
    end
    return 0;
  endfunction

  // Returns the index of the first packet not delivered whole
  task automatic check_streams(input bit allow_abort, output int k);
    int gi [4];
    int status;
    int first_status;
    int nw;
    int first_nw;
    bit seen;
    gi = '{0, 0, 0, 0};
    k = exp_q.size();
    for (int p = 0; p < exp_q.size(); p++) begin
      seen = 1'b0;
      first_status = 0;
      first_nw = 0;
      for (int r = 0; r < 4; r++) begin
        if (exp_q[p].sel[r]) begin
          status = match_pkt(r, gi[r], exp_q[p], allow_abort, nw);
          if (status == 3) begin
            k = p;
            return;
          end
          if (!seen) begin
            first_status = status;
            first_nw = nw;
            seen = 1'b1;
          end else if (status != first_status || nw != first_nw) begin
            fail($sformatf("packet %0d: routers disagree", p));
          end
        end
      end
      if (first_status != 0) begin
        k = p;
        break;
      end
    end
    for (int r = 0; r < 4; r++) begin
      if (gi[r] != got_size(r)) begin
        fail($sformatf("router %0d: %0d flits beyond the expected stream", r, got_size(r) - gi[r]));
      end
    end
    if (!allow_abort && k != exp_q.size()) fail("not every packet delivered");
  endtask

  // The root holds at most this many flits for one router: its central
  // stage, the output FIFO and the two-entry link stage
  localparam int ROOT_HOLD = 1 + ROOT_OBUF_DEPTH + 2;

  // Packet of exp_q in progress on router r and its flits taken so far
  function automatic void stream_position(input int r, output int p, output int taken);
    int gi;
    gi = 0;
    for (p = 0; p < exp_q.size(); p++) begin
      if (exp_q[p].sel[r]) begin
        if (got_size(r) - gi < exp_q[p].words.size()) break;
        gi += exp_q[p].words.size();
      end
    end
    taken = got_size(r) - gi;
  endfunction

  // ===========================================================================
  // Processor model: descriptors and inline sends in program order
  // ===========================================================================
  int inl_gap_pct;
  int desc_count;

  // Waits for the rising edge at which ready is high, returns at the next
  // falling edge
  task automatic handshake(ref logic ready);
    bit ok;
    do begin
      @(posedge clk);
      ok = ready;
      @(negedge clk);
    end while (!ok);
  endtask

  task automatic push_desc(input fetch_desc_t d);
    exp_pkt p;
    p = make_pkt(d.spec, d.length, 32'h0);
    for (int i = 0; i < int'(d.length); i++) p.words.push_back(desc_word(d, i));
    p.desc_idx = desc_count;
    p.src = SRC_FETCH;
    exp_q.push_back(p);
    desc_count++;
    desc_valid = 1'b1;
    desc       = d;
    handshake(desc_ready);
    desc_valid = 1'b0;
  endtask

  function automatic void drive_word(input root_src_e src, input logic valid,
                                     input logic [31:0] data, input logic last);
    if (src == SRC_SCHED) begin
      sch_valid = valid;
      sch_data  = data;
      sch_last  = last;
    end else begin
      inl_valid = valid;
      inl_data  = data;
      inl_last  = last;
    end
  endfunction

  // Header request, then the payload words with random gaps, on the inline
  // or the scheduler port
  task automatic source_send(input root_src_e src, input pkt_spec_t s, input logic [31:0] words[$],
                             input logic [31:0] m, input int gap_pct, input bit stop_on_lock = 1'b0);
    exp_pkt   p;
    pkt_req_t rq;
    p = make_pkt(s, 20'(words.size()), m);
    p.src = src;
    foreach (words[i]) p.words.push_back(words[i]);
    exp_q.push_back(p);
    rq.spec   = s;
    rq.length = 20'(words.size());
    rq.mask   = m;
    if (src == SRC_SCHED) begin
      sch_req_valid = 1'b1;
      sch_req       = rq;
      handshake(sch_req_ready);
      sch_req_valid = 1'b0;
    end else begin
      inl_req_valid = 1'b1;
      inl_req       = rq;
      handshake(inl_req_ready);
      inl_req_valid = 1'b0;
    end
    foreach (words[i]) begin
      while ($urandom_range(99) < gap_pct) begin
        drive_word(src, 1'b0, words[i], 1'b0);
        @(negedge clk);
      end
      if (stop_on_lock && lock) begin
        drive_word(src, 1'b0, words[i], 1'b0);
        return;
      end
      drive_word(src, 1'b1, words[i], i == words.size() - 1);
      if (src == SRC_SCHED) handshake(sch_ready);
      else handshake(inl_ready);
    end
    drive_word(src, 1'b0, '0, 1'b0);
  endtask

  task automatic send_inline(input pkt_spec_t s, input logic [19:0] len, input logic [31:0] m,
                             input bit stop_on_lock = 1'b0);
    logic [31:0] words[$];
    for (int i = 0; i < int'(len); i++) words.push_back($urandom);
    source_send(SRC_INLINE, s, words, m, inl_gap_pct, stop_on_lock);
  endtask

  // ===========================================================================
  // Stimulus generators
  // ===========================================================================
  function automatic pkt_spec_t rand_spec(input bit allow_mask);
    pkt_spec_t s;
    s = pkt_spec_t'($urandom);
    if (!allow_mask && s.dest_mode == DEST_MASK) s.dest_mode = DEST_BROADCAST;
    return s;
  endfunction

  function automatic fetch_desc_t rand_desc(input int max_len, input bit allow_mask);
    fetch_desc_t d;
    d.addr = {8'($urandom), $urandom};
    d.addr[1:0] = 2'($urandom);
    // Often start close to a 4 KB boundary
    if ($urandom_range(2) == 0) d.addr[11:0] = 12'(13'h1000 - 13'($urandom_range(1, 300)));
    d.length = 20'($urandom_range(max_len));
    if ($urandom_range(9) == 0) d.length = 20'($urandom_range(3));
    d.spec = rand_spec(allow_mask);
    return d;
  endfunction

  task automatic wait_idle(input int quiet = 40);
    int n;
    n = 0;
    while (n < quiet) begin
      @(negedge clk);
      if (fetch_idle && net_valid == '0 && !inl_req_valid) n++;
      else n = 0;
    end
  endtask

  // With to_router0 every group includes an endpoint of router 0
  task automatic set_groups(input bit to_router0 = 1'b0);
    for (int g = 0; g < 16; g++) begin
      groups[g] = $urandom;
      if (g == 3) groups[g] = 32'h0;
      if (g == 4) groups[g] = 32'h0000_0100;
      if (to_router0) groups[g][g % 8] = 1'b1;
      reg_wr(1'b1, 8'(4 * g), groups[g]);
    end
  endtask

  task automatic reset_phase();
    exp_q.delete();
    desc_count = 0;
  endtask

  task automatic check_counters();
    logic [31:0] d;
    reg_expect(1'b0, FETCH_ACCEPTED, 32'(desc_count));
    reg_expect(1'b0, FETCH_COMPLETED, 32'(desc_count));
    reg_expect(1'b0, FETCH_LEVEL, 32'h0);
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    reg_rd(1'b0, FETCH_CTRL, d);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic t_regs();
    logic [31:0] d;
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, 32'h0);
    reg_expect(1'b0, FETCH_ERR_ADDR_HI, 32'h0);
    reg_expect(1'b0, FETCH_CTRL, 32'h0);
    reg_expect(1'b0, FETCH_LEVEL, 32'h0);
    reg_expect(1'b0, FETCH_ACCEPTED, 32'h0);
    reg_expect(1'b0, FETCH_COMPLETED, 32'h0);
    reg_wr(1'b0, FETCH_STATUS, 32'h1, 1'b1);
    reg_wr(1'b0, FETCH_ACCEPTED, 32'h1, 1'b1);
    reg_rd(1'b0, 8'h1C, d, 1'b1);
    reg_rd(1'b0, 8'h02, d, 1'b1);
    reg_wr(1'b0, 8'hFC, 32'h0, 1'b1);
    reg_wr(1'b0, FETCH_CTRL, 32'h3);
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    set_groups();
    for (int g = 15; g >= 0; g--) reg_expect(1'b1, 8'(4 * g), groups[g]);
    reg_expect(1'b1, NET_ANSWERED, 32'h0);
    reg_expect(1'b1, NET_FAIL, 32'h0);
    reg_expect(1'b1, NET_SUM_CLEAR, 32'h0);
    reg_expect(1'b1, NET_RSP_LEVEL, 32'h0);
    reg_expect(1'b1, NET_DROP_COUNT, 32'h0);
    reg_expect(1'b1, NET_BAD_COUNT, 32'h0);
    reg_expect(1'b1, NET_SYNC_TAG, 32'h0);
    reg_expect(1'b1, NET_ANS_MATCH, 32'h0);
    reg_expect(1'b1, NET_ANS_FAIL, 32'h0);
    reg_rd(1'b1, NET_RSP_DATA, d, 1'b1);
    reg_wr(1'b1, NET_ANSWERED, 32'h1, 1'b1);
    reg_wr(1'b1, NET_RSP_LEVEL, 32'h1, 1'b1);
    reg_wr(1'b1, NET_RSP_DATA, 32'h1, 1'b1);
    reg_rd(1'b1, 8'h68, d, 1'b1);
    reg_rd(1'b1, 8'h41, d, 1'b1);
    reg_rd(1'b1, 8'h3E, d, 1'b1);
    reg_wr(1'b1, NET_DROP_COUNT, 32'h5);
    reg_expect(1'b1, NET_DROP_COUNT, 32'h0);
  endtask

  task automatic t_fetch(input int n, input int max_len);
    int k;
    set_groups();
    reset_phase();
    for (int i = 0; i < n; i++) push_desc(rand_desc(max_len, 1'b0));
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
  endtask

  // Inline sends follow the fetched packets before them (DR-5)
  task automatic t_order();
    int k;
    pkt_spec_t s;
    set_groups();
    reset_phase();
    // Directed: one descriptor on an idle hub, then a READ 0 to 3 cycles later
    for (int gap = 0; gap < 4; gap++) begin
      fetch_desc_t x;
      x = rand_desc(50, 1'b0);
      x.length = 20'd40;
      push_desc(x);
      repeat (gap) @(negedge clk);
      s = rand_spec(1'b0);
      s.ptype_sel = PSEL_READ;
      send_inline(s, 20'd1, 32'h0);
      wait_idle();
    end
    for (int round = 0; round < 6; round++) begin
      int nd;
      nd = $urandom_range(3);
      for (int i = 0; i < nd; i++) push_desc(rand_desc(400, 1'b0));
      for (int i = 0; i < 1 + $urandom_range(2); i++) begin
        s = rand_spec(1'b1);
        if (i == 0) s.ptype_sel = PSEL_READ;
        send_inline(s, (s.ptype_sel == PSEL_READ) ? 20'd1 : 20'($urandom_range(12)), $urandom);
      end
    end
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
  endtask

  task automatic t_mask();
    int k;
    pkt_spec_t s;
    set_groups();
    reset_phase();
    for (int i = 0; i < 60; i++) begin
      s = rand_spec(1'b1);
      if ($urandom_range(1) == 0) begin
        push_desc(rand_desc(64, 1'b0));
      end else begin
        logic [31:0] m;
        m = $urandom;
        if ($urandom_range(3) == 0) m = 32'h1 << $urandom_range(31);
        if ($urandom_range(7) == 0) m = 32'h0;
        send_inline(s, 20'($urandom_range(20)), m);
      end
    end
    wait_idle();
    check_streams(1'b0, k);
  endtask

  // Read error in descriptor target, abort, drain, halt, clear, recover
  task automatic t_error(input int target);
    int           k;
    int           nd;
    logic [31:0]  d;
    fetch_desc_t  ds [$];
    fetch_desc_t  x;
    int           beat;
    int           irq0;
    reset_phase();
    irq0 = irq_fetch_count;
    nd = target + 4;
    for (int i = 0; i < nd; i++) begin
      x = rand_desc(500, 1'b0);
      x.length = 20'd100 + 20'($urandom_range(400));
      // Every packet must reach a router for the prefix check to hold
      x.spec.dest_mode = ($urandom_range(1) == 0) ? DEST_UNICAST : DEST_BROADCAST;
      ds.push_back(x);
    end
    beat = $urandom_range(desc_beats(ds[target]) - 1);
    err_addr = desc_first_beat(ds[target]) + 40'(16 * beat);
    err_en   = 1'b1;
    fork
      begin
        foreach (ds[i]) push_desc(ds[i]);
      end
      begin
        // The descriptor push may stall once the queue is refused
        while (!fetch_error) @(negedge clk);
      end
    join_any
    disable fork;
    desc_valid = 1'b0;
    while (!fetch_error) @(negedge clk);
    // A clear while draining answers error and changes nothing
    reg_rd(1'b0, FETCH_STATUS, d);
    if (d[FST_DRAINING_BIT]) begin
      reg_wr(1'b0, FETCH_CTRL, 32'h1, 1'b1);
      if (!fetch_error) fail("clear while draining took effect");
    end
    do reg_rd(1'b0, FETCH_STATUS, d); while (d[FST_DRAINING_BIT]);
    wait_idle();
    err_en = 1'b0;
    if (d[FST_READ_ERROR_BIT] != 1'b1 || d[FST_LOCK_ABORT_BIT] || d[5:4] != 2'b10) begin
      fail($sformatf("status %h after read error", d));
    end
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, err_addr[31:0]);
    reg_expect(1'b0, FETCH_ERR_ADDR_HI, 32'(err_addr[39:32]));
    if (desc_ready) fail("descriptors accepted after a read error");
    if (irq_fetch_count != irq0 + 1) fail($sformatf("%0d error events", irq_fetch_count - irq0));
    // Only the descriptors pushed are expected; later ones are refused
    while (exp_q.size() > desc_count) void'(exp_q.pop_back());
    check_streams(1'b1, k);
    if (k > target) fail($sformatf("packet %0d beyond the failing descriptor %0d was not delivered whole", k, target));
    $display("error test: failing descriptor %0d, first incomplete packet %0d", target, k);
    reg_expect(1'b0, FETCH_LEVEL, 32'h0);
    // Recovery
    reg_wr(1'b0, FETCH_CTRL, 32'h3);
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    if (fetch_error) fail("fetch error level stays after clear");
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, 32'h0);
    clear_got();
    reset_phase();
    for (int i = 0; i < 6; i++) push_desc(rand_desc(200, 1'b0));
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
    clear_got();
  endtask

  // Pushes a descriptor that must produce no packet
  task automatic push_desc_no_pkt(input fetch_desc_t d);
    desc_count++;
    desc_valid = 1'b1;
    desc       = d;
    handshake(desc_ready);
    desc_valid = 1'b0;
  endtask

  task automatic halt_clear_recover();
    int k;
    reg_wr(1'b0, FETCH_CTRL, 32'h3);
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    if (fetch_error) fail("fetch error level stays after clear");
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, 32'h0);
    reg_expect(1'b0, FETCH_ERR_ADDR_HI, 32'h0);
    clear_got();
    reset_phase();
    for (int i = 0; i < 4; i++) push_desc(rand_desc(200, 1'b0));
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
    clear_got();
  endtask

  // Router 0 takes nothing, and packet A fills the root's hold for it, so
  // once the root has taken A's last word (fetch idle) it cannot accept B's
  // request. B's failing first beat then arrives between packets.
  task automatic t_error_between();
    int          k;
    int          irq0;
    int          errors0;
    int          waited;
    logic [31:0] d;
    fetch_desc_t a;
    fetch_desc_t b;
    reset_phase();
    clear_got();
    reg_wr(1'b0, FETCH_CTRL, 32'h2);
    irq0 = irq_fetch_count;
    errors0 = axi_error_beats;
    ready_pct = '{0, 100, 100, 100};
    a = rand_desc(8, 1'b0);
    a.addr[3:0] = 4'h0;
    a.length = 20'(ROOT_HOLD - 2);
    a.spec.dest_mode = DEST_UNICAST;
    a.spec.dest_id = 5'd0;
    b = a;
    b.addr = a.addr + 40'h1000;
    b.length = 20'd8;
    push_desc(a);
    waited = 0;
    while (!fetch_idle && waited < 2000) begin
      @(negedge clk);
      waited++;
    end
    if (!fetch_idle) fail("the root never took the last word of packet A");
    err_addr = desc_first_beat(b);
    err_en   = 1'b1;
    push_desc_no_pkt(b);
    while (!fetch_error) @(negedge clk);
    if (axi_error_beats != errors0 + 1) begin
      fail($sformatf("%0d error beats at the AXI port, expected 1", axi_error_beats - errors0));
    end
    ready_pct = '{70, 50, 90, 30};
    do reg_rd(1'b0, FETCH_STATUS, d); while (d[FST_DRAINING_BIT]);
    wait_idle();
    err_en = 1'b0;
    if (d != (32'h8 | 32'h1 | (32'h2 << FST_RRESP_LSB))) begin
      fail($sformatf("status %h after a read error between packets", d));
    end
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, err_addr[31:0]);
    if (irq_fetch_count != irq0 + 1) fail($sformatf("%0d error events", irq_fetch_count - irq0));
    // A arrives whole and nothing follows it: no abort flit. A flit of B
    // means the root accepted B before the error arrived.
    if (got_size(0) > exp_q[0].words.size()) begin
      fail("packet B reached router 0; the between-packets case was not reached");
    end
    check_streams(1'b0, k);
    reg_expect(1'b0, FETCH_ACCEPTED, 32'd2);
    reg_expect(1'b0, FETCH_COMPLETED, 32'd1);
    halt_clear_recover();
  endtask

  // DEST_MASK descriptor: format error alone, and behind a packet in progress
  task automatic t_format();
    int          k;
    int          irq0;
    int          waited;
    bit          aborted;
    logic [31:0] d;
    fetch_desc_t x;
    fetch_desc_t bad;
    int          bursts0;
    logic [AXI_ADDR_W-1:0] bad_addr;

    // Alone on an idle hub
    bursts0 = u_axi.bursts;
    reset_phase();
    clear_got();
    reg_wr(1'b0, FETCH_CTRL, 32'h2);
    irq0 = irq_fetch_count;
    bad = rand_desc(300, 1'b0);
    bad.spec.dest_mode = DEST_MASK;
    bad_addr = {bad.addr[AXI_ADDR_W-1:2], 2'b00};
    push_desc_no_pkt(bad);
    @(negedge clk);
    if (desc_ready) fail("descriptor ready after a format error");
    while (!fetch_error) @(negedge clk);
    wait_idle();
    reg_expect(1'b0, FETCH_STATUS, 32'h8 | (32'h1 << FST_FORMAT_ERROR_BIT));
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, bad_addr[31:0]);
    reg_expect(1'b0, FETCH_ERR_ADDR_HI, 32'(bad_addr[39:32]));
    reg_expect(1'b0, FETCH_ACCEPTED, 32'd1);
    reg_expect(1'b0, FETCH_COMPLETED, 32'd0);
    reg_expect(1'b0, FETCH_LEVEL, 32'h0);
    if (irq_fetch_count != irq0 + 1) fail($sformatf("%0d error events", irq_fetch_count - irq0));
    if (got_size(0) + got_size(1) + got_size(2) + got_size(3) != 0) fail("format error sent flits");
    if (u_axi.bursts != bursts0) fail("format error descriptor was read");
    halt_clear_recover();

    // Behind a packet in progress: that packet ends with an abort flit
    reset_phase();
    clear_got();
    reg_wr(1'b0, FETCH_CTRL, 32'h2);
    irq0 = irq_fetch_count;
    x = rand_desc(100, 1'b0);
    x.length = 20'd1500;
    x.spec.dest_mode = DEST_BROADCAST;
    push_desc(x);
    // A header taken by router 0 shows that the root has accepted the request
    waited = 0;
    while (got_size(0) == 0 && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (got_size(0) == 0) fail("packet never opened");
    bad = rand_desc(300, 1'b0);
    bad.spec.dest_mode = DEST_MASK;
    bad_addr = {bad.addr[AXI_ADDR_W-1:2], 2'b00};
    push_desc_no_pkt(bad);
    while (!fetch_error) @(negedge clk);
    wait_idle();
    reg_rd(1'b0, FETCH_STATUS, d);
    if (d != (32'h8 | (32'h1 << FST_FORMAT_ERROR_BIT))) fail($sformatf("status %h after a format error", d));
    reg_expect(1'b0, FETCH_ERR_ADDR_LO, bad_addr[31:0]);
    if (irq_fetch_count != irq0 + 1) fail($sformatf("%0d error events", irq_fetch_count - irq0));
    check_streams(1'b1, k);
    if (k != 0) fail($sformatf("packet %0d was the first cut, expected 0", k));
    aborted = 1'b0;
    for (int i = 0; i < got_size(0); i++) if (got_at(0, i).abort) aborted = 1'b1;
    if (!aborted) fail("open packet not ended with an abort flit");
    reg_expect(1'b0, FETCH_COMPLETED, 32'd0);
    halt_clear_recover();
  endtask

  // Lock mid-packet: abort flit, LOCK_ABORT, refusal, recovery
  task automatic t_lock();
    int          k;
    int          lock_pkt;
    int          taken;
    int          waited;
    bit          aborted;
    logic [31:0] d;
    pkt_spec_t   s;
    reset_phase();
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          fetch_desc_t x;
          x = rand_desc(100, 1'b0);
          x.length = 20'd300 + 20'($urandom_range(300));
          x.spec.dest_mode = DEST_BROADCAST;
          push_desc(x);
        end
      end
      begin
        // Lock where router 0 has taken a packet's header and more of the
        // packet is still owed than the root can hold, so the root has not
        // yet taken its last word
        repeat (300 + $urandom_range(400)) @(negedge clk);
        waited = 0;
        stream_position(0, lock_pkt, taken);
        while (!(taken > 0 && lock_pkt < exp_q.size()
                 && exp_q[lock_pkt].words.size() - taken > ROOT_HOLD)
               && waited < 20000) begin
          @(negedge clk);
          waited++;
          stream_position(0, lock_pkt, taken);
        end
        if (waited >= 20000) fail("router 0 was never inside a packet");
        lock = 1'b1;
      end
    join
    wait_idle();
    check_streams(1'b1, k);
    aborted = 1'b0;
    for (int i = 0; i < got_size(0); i++) if (got_at(0, i).abort) aborted = 1'b1;
    if (!aborted) fail("lock during a packet sent no abort flit");
    if (k != lock_pkt) fail($sformatf("packet %0d was the first cut, expected %0d", k, lock_pkt));
    $display("lock test: first incomplete packet %0d of %0d, abort flit %0d", k, desc_count, aborted);
    if (fetch_error || irq_fetch_count != 0) fail("lock abort raised the read error");
    reg_rd(1'b0, FETCH_STATUS, d);
    if (d[3:0] != 4'b1010) fail($sformatf("status %h after lock abort", d));
    if (desc_ready) fail("descriptors accepted while locked");
    // Requests are refused while locked
    inl_req_valid = 1'b1;
    inl_req       = '{spec: rand_spec(1'b0), length: 20'd0, mask: 32'h0};
    repeat (50) begin
      @(negedge clk);
      if (inl_req_ready) fail("inline request accepted while locked");
    end
    inl_req_valid = 1'b0;
    @(negedge clk);
    lock = 1'b0;
    reg_wr(1'b0, FETCH_CTRL, 32'h3);
    reg_expect(1'b0, FETCH_STATUS, 32'h8);
    clear_got();
    reset_phase();
    for (int i = 0; i < 4; i++) push_desc(rand_desc(100, 1'b0));
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
    // Lock during an inline packet while fetch is idle
    clear_got();
    reset_phase();
    inl_gap_pct = 70;
    s = rand_spec(1'b0);
    s.dest_mode = DEST_BROADCAST;
    fork
      send_inline(s, 20'd60, 32'h0, 1'b1);
      begin
        repeat (40) @(negedge clk);
        lock = 1'b1;
      end
    join
    inl_gap_pct = 0;
    wait_idle();
    check_streams(1'b1, k);
    if (k != 0) fail("inline packet not aborted by lock");
    reg_rd(1'b0, FETCH_STATUS, d);
    if (d[FST_LOCK_ABORT_BIT]) fail("lock with fetch idle set LOCK_ABORT");
    lock = 1'b0;
    clear_got();
  endtask

  // ---------------------------------------------------------------------------
  // Response sink
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] words[$];
    bit          good;
  } ring_pkt_t;

  int          ring_gap_pct;
  logic [31:0] sent_good[$];
  int          sent_good_len[$];

  task automatic ring_send(input logic [31:0] words[$], input bit abort_at_end);
    for (int i = 0; i < words.size(); i++) begin
      while ($urandom_range(99) < ring_gap_pct) begin
        ring_valid = 1'b0;
        @(negedge clk);
      end
      ring_valid      = 1'b1;
      ring_flit.data  = words[i];
      ring_flit.last  = (i == words.size() - 1);
      ring_flit.abort = abort_at_end && (i == words.size() - 1);
      handshake(ring_ready);
    end
    ring_valid = 1'b0;
  endtask

  // Builds a response; kind 0 good, 1 bad type, 2 short, 3 long, 4 abort, 5 length < 2
  function automatic void build_resp(input int kind, input int ep, input logic [31:0] tag,
                                     input bit fail_bit, input int len,
                                     output logic [31:0] words[$]);
    resp_hdr_t h;
    words.delete();
    h = '0;
    h.ptype  = (kind == 1) ? PKT_READ : PKT_RESP;
    h.ep_id  = 5'(ep);
    h.length = (kind == 5) ? 20'd1 : 20'(len);
    words.push_back(h);
    words.push_back(tag);
    words.push_back({$urandom_range(255) << 8, 7'($urandom), fail_bit});
    for (int i = 2; i < len; i++) words.push_back($urandom);
    if (kind == 2) void'(words.pop_back());
    if (kind == 3) words.push_back($urandom);
  endfunction

  task automatic t_sink();
    logic [31:0] w[$];
    logic [31:0] stored[$];
    logic [31:0] d;
    logic [31:0] exp_answered;
    logic [31:0] exp_fail;
    logic [31:0] exp_match;
    logic [31:0] exp_mfail;
    int          free_words;
    int          drops;
    int          bads;
    int          ovf0;
    logic [15:0] tag;

    // Phase A: fill without reads, whole-packet fit decisions are exact
    for (int round = 0; round < 3; round++) begin
      stored.delete();
      free_words = RSP_FIFO_DEPTH;
      drops = 0;
      bads = 0;
      exp_answered = 0;
      exp_fail = 0;
      exp_match = 0;
      exp_mfail = 0;
      ovf0 = irq_ovf_count;
      tag = 16'($urandom);
      sync_tag      = tag;
      sync_tag_load = 1'b1;
      @(negedge clk);
      sync_tag_load = 1'b0;
      @(negedge clk);
      if (ans_match != 0 || ans_fail != 0) fail("tag load did not clear the matches");
      reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
      reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
      reg_wr(1'b1, NET_BAD_COUNT, 32'h0);
      ring_gap_pct = (round == 0) ? 0 : 40;
      for (int i = 0; i < 100; i++) begin
        int  kind;
        int  ep;
        int  len;
        bit  fb;
        logic [31:0] t;
        kind = ($urandom_range(5) == 0) ? 1 + $urandom_range(4) : 0;
        ep   = $urandom_range(31);
        len  = (round == 2) ? 2 + $urandom_range(20) : RESP_WORDS;
        fb   = 1'($urandom);
        t    = ($urandom_range(1) == 0) ? 32'(tag) : $urandom;
        build_resp(kind, ep, t, fb, len, w);
        ring_send(w, kind == 4);
        if (kind == 0) begin
          exp_answered[ep] = 1'b1;
          exp_fail[ep]     = fb;
          if (t == 32'(tag)) begin
            exp_match[ep] = 1'b1;
            exp_mfail[ep] = fb;
          end
          if (len + 1 <= free_words) begin
            free_words -= len + 1;
            foreach (w[j]) stored.push_back(w[j]);
          end else begin
            drops++;
          end
        end else begin
          bads++;
        end
      end
      repeat (4) @(negedge clk);
      if (ans_match != exp_match) fail($sformatf("match %h, expected %h", ans_match, exp_match));
      if (ans_fail != exp_mfail) fail($sformatf("match fail %h, expected %h", ans_fail, exp_mfail));
      reg_expect(1'b1, NET_ANSWERED, exp_answered);
      reg_expect(1'b1, NET_FAIL, exp_fail);
      reg_expect(1'b1, NET_ANS_MATCH, exp_match);
      reg_expect(1'b1, NET_ANS_FAIL, exp_mfail);
      reg_expect(1'b1, NET_SYNC_TAG, 32'(tag));
      reg_expect(1'b1, NET_DROP_COUNT, 32'(drops));
      reg_expect(1'b1, NET_BAD_COUNT, 32'(bads));
      reg_expect(1'b1, NET_RSP_LEVEL, 32'(stored.size()));
      if (irq_ovf_count - ovf0 != drops) fail($sformatf("%0d overflow events for %0d drops",
                                                        irq_ovf_count - ovf0, drops));
      if (drops == 0) fail("phase did not overflow the FIFO");
      foreach (stored[j]) begin
        reg_rd(1'b1, NET_RSP_DATA, d);
        if (d != stored[j]) begin
          fail($sformatf("response word %0d is %h, expected %h", j, d, stored[j]));
          break;
        end
      end
      reg_rd(1'b1, NET_RSP_DATA, d, 1'b1);
      // Per-endpoint clear
      d = $urandom;
      reg_wr(1'b1, NET_SUM_CLEAR, d);
      reg_expect(1'b1, NET_ANSWERED, exp_answered & ~d);
      reg_expect(1'b1, NET_FAIL, exp_fail & ~d);
      $display("sink round %0d: %0d words stored, %0d dropped, %0d malformed",
               round, stored.size(), drops, bads);
    end

    // Phase B: reads race the ring; every packet read must be whole and in order
    begin
      logic [31:0] sent[$];
      int          sent_len[$];
      int          good;
      int          got_pkts;
      int          si;
      bit          done;
      sent.delete();
      good = 0;
      got_pkts = 0;
      si = 0;
      done = 1'b0;
      reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
      ring_gap_pct = 10;
      fork
        begin
          for (int i = 0; i < 150; i++) begin
            int kind;
            kind = ($urandom_range(7) == 0) ? 1 + $urandom_range(4) : 0;
            build_resp(kind, $urandom_range(31), $urandom, 1'($urandom), 2 + $urandom_range(10), w);
            ring_send(w, kind == 4);
            if (kind == 0) begin
              sent_len.push_back(w.size());
              foreach (w[j]) sent.push_back(w[j]);
              good++;
            end
          end
          repeat (10) @(negedge clk);
          done = 1'b1;
        end
        begin
          int pi;
          pi = 0;
          forever begin
            logic [31:0] lvl;
            reg_rd(1'b1, NET_RSP_LEVEL, lvl);
            if (lvl == 0) begin
              if (done) break;
              continue;
            end
            // Read one whole packet
            begin
              logic [31:0] hw;
              logic [31:0] pkt_words[$];
              int          len;
              bit          found;
              reg_rd(1'b1, NET_RSP_DATA, hw);
              len = int'(hw[19:0]);
              if (lvl < 32'(len + 1)) fail("level shows a partial packet");
              pkt_words.delete();
              pkt_words.push_back(hw);
              for (int j = 1; j <= len; j++) begin
                reg_rd(1'b1, NET_RSP_DATA, d);
                pkt_words.push_back(d);
              end
              // The first good packet not yet passed that matches word for word
              found = 1'b0;
              while (pi < sent_len.size() && !found) begin
                found = (sent_len[pi] == pkt_words.size());
                for (int j = 0; found && j < pkt_words.size(); j++) begin
                  if (sent[si + j] != pkt_words[j]) found = 1'b0;
                end
                if (!found) begin
                  si += sent_len[pi];
                  pi++;
                end
              end
              if (!found) begin
                fail("read packet does not match any sent packet in order");
                break;
              end
              si += sent_len[pi];
              pi++;
              got_pkts++;
              repeat ($urandom_range(30)) @(negedge clk);
            end
          end
        end
      join
      reg_rd(1'b1, NET_DROP_COUNT, d);
      if (int'(d) + got_pkts != good) fail($sformatf("%0d read + %0d dropped != %0d sent",
                                                     got_pkts, d, good));
      $display("sink race: %0d good packets, %0d read, %0d dropped", good, got_pkts, d);
    end

    // Phase C: a broadcast READ fits whole; a second one finds room for 10
    begin
      int          expect_level;
      logic [31:0] first_words[$];
      reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
      reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
      reg_expect(1'b1, NET_RSP_LEVEL, 32'h0);
      ovf0 = irq_ovf_count;
      ring_gap_pct = 0;
      stored.delete();
      for (int round = 0; round < 2; round++) begin
        for (int ep = 0; ep < NUM_EPS; ep++) begin
          build_resp(0, ep, 32'(round), 1'b0, RESP_WORDS, w);
          ring_send(w, 1'b0);
          if (stored.size() + w.size() <= RSP_FIFO_DEPTH) begin
            foreach (w[j]) stored.push_back(w[j]);
          end
        end
        repeat (4) @(negedge clk);
        if (round == 0) begin
          reg_expect(1'b1, NET_RSP_LEVEL, 32'(NUM_EPS * (RESP_WORDS + 1)));
          reg_expect(1'b1, NET_DROP_COUNT, 32'h0);
          reg_expect(1'b1, NET_ANSWERED, 32'hFFFF_FFFF);
          if (irq_ovf_count != ovf0) fail("overflow event for a broadcast READ that fits");
        end
      end
      expect_level = stored.size();
      reg_expect(1'b1, NET_RSP_LEVEL, 32'(expect_level));
      reg_expect(1'b1, NET_DROP_COUNT, 32'(2 * NUM_EPS - expect_level / (RESP_WORDS + 1)));
      if (irq_ovf_count - ovf0 != 2 * NUM_EPS - expect_level / (RESP_WORDS + 1)) begin
        fail("overflow events do not match the drops of the second broadcast");
      end
      foreach (stored[j]) begin
        reg_rd(1'b1, NET_RSP_DATA, d);
        if (d != stored[j]) begin
          fail($sformatf("broadcast word %0d is %h, expected %h", j, d, stored[j]));
          break;
        end
      end
      reg_expect(1'b1, NET_RSP_LEVEL, 32'h0);
      $display("sink broadcast: %0d words kept of two broadcast READs", expect_level);
    end
  endtask

  // Malformed ring packets, one kind at a time between good ones: each adds
  // exactly one to BAD_COUNT and touches no summary, level or drop count
  localparam int BAD_KINDS = 14;

  task automatic ring_send_flits(input logic [31:0] words[$], input bit lasts[$],
                                 input bit aborts[$]);
    for (int i = 0; i < words.size(); i++) begin
      while ($urandom_range(99) < ring_gap_pct) begin
        ring_valid = 1'b0;
        @(negedge clk);
      end
      ring_valid      = 1'b1;
      ring_flit.data  = words[i];
      ring_flit.last  = lasts[i];
      ring_flit.abort = aborts[i];
      handshake(ring_ready);
    end
    ring_valid = 1'b0;
  endtask

  // Kind 0 is well formed; kinds 1 to 13 break one rule of the ring format
  // A nonzero body_len fixes the length of a well-formed packet
  function automatic void build_ring_pkt(input int kind, input int ep, input logic [31:0] tag,
                                         input bit fail_bit, output logic [31:0] words[$],
                                         output bit lasts[$], output bit aborts[$],
                                         input int body_len = 0);
    int         len;
    int         flits;
    int         cut;
    logic [3:0] ptype;
    words.delete();
    lasts.delete();
    aborts.delete();
    len   = (kind == 0 && body_len != 0) ? body_len : 2 + $urandom_range(6);
    ptype = 4'(PKT_RESP);
    flits = len + 1;
    cut   = -1;
    case (kind)
      1: begin
        do ptype = 4'($urandom); while (ptype == 4'(PKT_RESP));
      end
      2: begin
        len   = 0;
        flits = 1;
      end
      3: begin
        len   = 1;
        flits = 2;
      end
      4: flits = 1 + $urandom_range(len - 1);
      5: flits = len + 2 + $urandom_range(2);
      6, 7: cut = 1 + $urandom_range(len - 1);
      8: begin
        cut   = 0;
        flits = 1;
      end
      9: flits = 1;
      // Declared length past the whole FIFO, body ended early
      11: begin
        len   = 600 + $urandom_range(20'hFFFFF - 600);
        flits = 2 + $urandom_range(6);
      end
      // Declared length past the FIFO, one to three words too many
      12: begin
        len   = 600 + $urandom_range(200);
        flits = len + 2 + $urandom_range(2);
      end
      // Declared length a power of two above the words sent
      13: begin
        flits = len + 1;
        len   = len + (1 << (8 + $urandom_range(8)));
      end
      default: cut = 1 + $urandom_range(len - 1);
    endcase
    words.push_back({ptype, 5'(ep), 3'b000, 20'(len)});
    words.push_back(tag);
    words.push_back({16'($urandom), 15'($urandom), fail_bit});
    while (words.size() < flits) words.push_back($urandom);
    while (words.size() > flits) void'(words.pop_back());
    for (int i = 0; i < flits; i++) begin
      lasts.push_back(i == flits - 1);
      aborts.push_back(1'b0);
    end
    // 6 abort on the last flit with last, 7 abort alone mid-packet, 8 abort
    // on the header, 10 abort and last together mid-packet
    if (kind == 6) begin
      aborts[flits - 1] = 1'b1;
    end else if (kind == 7 || kind == 8 || kind == 10) begin
      while (words.size() > cut + 1) begin
        void'(words.pop_back());
        void'(lasts.pop_back());
        void'(aborts.pop_back());
      end
      aborts[cut] = 1'b1;
      lasts[cut]  = (kind == 10) || (kind == 8 && $urandom_range(1) == 1);
    end
  endfunction

  // A response 2^20 words longer than its header says. The word counter
  // wraps, so only the sticky malformed flag keeps it out of the FIFO.
  task automatic t_rsp_len_wrap();
    logic [31:0] w[$];
    logic [31:0] good[$];
    logic [31:0] d;

    watchdog_limit = cyc + 3_000_000;
    ring_gap_pct   = 0;
    reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
    reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
    reg_wr(1'b1, NET_BAD_COUNT, 32'h0);

    build_resp(0, 3, 32'h0000_5A5A, 1'b0, 4, w);
    for (int i = 0; i < (1 << PKT_LEN_W); i++) w.push_back($urandom);
    ring_send(w, 1'b0);
    repeat (8) @(negedge clk);
    reg_expect(1'b1, NET_BAD_COUNT, 32'h1);
    reg_expect(1'b1, NET_DROP_COUNT, 32'h0);
    reg_expect(1'b1, NET_RSP_LEVEL, 32'h0, 32'h0000_03FF);

    // A good packet after it is stored whole
    build_resp(0, 4, 32'h0000_A5A5, 1'b1, 4, good);
    ring_send(good, 1'b0);
    repeat (8) @(negedge clk);
    reg_expect(1'b1, NET_BAD_COUNT, 32'h1);
    reg_expect(1'b1, NET_RSP_LEVEL, 32'(good.size()), 32'h0000_03FF);
    foreach (good[j]) begin
      reg_rd(1'b1, NET_RSP_DATA, d);
      if (d != good[j]) begin
        fail($sformatf("word %0d after the wrapped packet is %h, expected %h", j, d, good[j]));
        break;
      end
    end
    $display("rsp_len_wrap: %0d flits rejected, %0d words stored after", w.size(), good.size());
  endtask

  task automatic t_rsp_bad_count();
    logic [31:0] w[$];
    bit          lasts[$];
    bit          aborts[$];
    logic [31:0] stored[$];
    logic [31:0] d;
    logic [31:0] exp_answered;
    logic [31:0] exp_fail;
    logic [31:0] exp_match;
    logic [31:0] exp_mfail;
    logic [15:0] tag;
    int          bads;
    int          kinds_seen[BAD_KINDS];
    int          kind;
    int          ep;
    bit          fb;
    logic [31:0] t;
    int          errors0;
    int          drops;

    errors0 = errors;
    reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
    reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
    reg_wr(1'b1, NET_BAD_COUNT, 32'h0);
    foreach (kinds_seen[k]) kinds_seen[k] = 0;

    for (int round = 0; round < 2; round++) begin
      tag           = 16'($urandom);
      sync_tag      = tag;
      sync_tag_load = 1'b1;
      @(negedge clk);
      sync_tag_load = 1'b0;
      stored.delete();
      exp_answered = '0;
      exp_fail     = '0;
      exp_match    = '0;
      exp_mfail    = '0;
      bads         = 0;
      ring_gap_pct = (round == 0) ? 0 : 35;
      reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
      reg_wr(1'b1, NET_BAD_COUNT, 32'h0);
      reg_expect(1'b1, NET_BAD_COUNT, 32'h0);
      // Every malformed kind once in order, then random kinds, each one
      // followed by a good packet on round 1
      for (int i = 0; i < 2 * BAD_KINDS + 6; i++) begin
        if (i < BAD_KINDS - 1) kind = i + 1;
        else kind = $urandom_range(BAD_KINDS - 1);
        for (int half = 0; half < 1 + round; half++) begin
          if (half == 1) kind = 0;
          ep = $urandom_range(31);
          fb = 1'($urandom);
          t  = ($urandom_range(1) == 0) ? 32'(tag) : $urandom;
          build_ring_pkt(kind, ep, t, fb, w, lasts, aborts);
          ring_send_flits(w, lasts, aborts);
          kinds_seen[kind]++;
          if (kind == 0) begin
            exp_answered[ep] = 1'b1;
            exp_fail[ep]     = fb;
            if (t == 32'(tag)) begin
              exp_match[ep] = 1'b1;
              exp_mfail[ep] = fb;
            end
            foreach (w[j]) stored.push_back(w[j]);
          end else begin
            bads++;
          end
          repeat (2) @(negedge clk);
          reg_expect(1'b1, NET_BAD_COUNT, 32'(bads));
          reg_expect(1'b1, NET_RSP_LEVEL, 32'(stored.size()));
          reg_expect(1'b1, NET_ANSWERED, exp_answered);
          if (errors != errors0) begin
            fail($sformatf("round %0d packet %0d: kind %0d, %0d flits", round, i, kind,
                           w.size()));
            return;
          end
        end
      end
      reg_expect(1'b1, NET_FAIL, exp_fail);
      reg_expect(1'b1, NET_ANS_MATCH, exp_match);
      reg_expect(1'b1, NET_ANS_FAIL, exp_mfail);
      reg_expect(1'b1, NET_DROP_COUNT, 32'h0);
      if (ans_match != exp_match) fail($sformatf("match %h, expected %h", ans_match, exp_match));
      foreach (stored[j]) begin
        reg_rd(1'b1, NET_RSP_DATA, d);
        if (d != stored[j]) begin
          fail($sformatf("round %0d response word %0d is %h, expected %h", round, j, d,
                         stored[j]));
          break;
        end
      end
      reg_rd(1'b1, NET_RSP_DATA, d, 1'b1);
      $display("rsp_bad_count round %0d: %0d malformed, %0d words stored", round, bads,
               stored.size());
    end

    // Full FIFO: whole answers fill it up to the first drop, then malformed
    // packets are counted as bad and never as dropped
    begin
      int fill;
      stored.delete();
      drops        = 0;
      bads         = 0;
      ring_gap_pct = 10;
      reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
      reg_wr(1'b1, NET_BAD_COUNT, 32'h0);
      for (fill = 0; fill < 200; fill++) begin
        build_ring_pkt(0, $urandom_range(31), $urandom, 1'($urandom), w, lasts, aborts,
                       RESP_WORDS);
        ring_send_flits(w, lasts, aborts);
        repeat (2) @(negedge clk);
        reg_rd(1'b1, NET_DROP_COUNT, d);
        if (d != 0) break;
        foreach (w[j]) stored.push_back(w[j]);
      end
      drops = 1;
      if (fill == 200) fail("the FIFO never filled");
      if (stored.size() != (RSP_FIFO_DEPTH / (RESP_WORDS + 1)) * (RESP_WORDS + 1)) begin
        fail($sformatf("the first drop came after %0d stored words", stored.size()));
      end
      for (int i = 0; i < 3 * BAD_KINDS; i++) begin
        kind = (i < BAD_KINDS - 1) ? i + 1 : $urandom_range(BAD_KINDS - 1);
        build_ring_pkt(kind, $urandom_range(31), $urandom, 1'($urandom), w, lasts, aborts);
        // A good packet here is a full answer, so it cannot fit either
        if (kind == 0) begin
          build_ring_pkt(0, $urandom_range(31), $urandom, 1'($urandom), w, lasts, aborts,
                         RESP_WORDS);
        end
        ring_send_flits(w, lasts, aborts);
        kinds_seen[kind]++;
        if (kind == 0) drops++;
        else bads++;
        repeat (2) @(negedge clk);
        reg_expect(1'b1, NET_BAD_COUNT, 32'(bads));
        reg_expect(1'b1, NET_DROP_COUNT, 32'(drops));
        reg_expect(1'b1, NET_RSP_LEVEL, 32'(stored.size()));
        if (errors != errors0) begin
          fail($sformatf("full FIFO packet %0d: kind %0d, %0d flits", i, kind, w.size()));
          return;
        end
      end
      foreach (stored[j]) begin
        reg_rd(1'b1, NET_RSP_DATA, d);
        if (d != stored[j]) begin
          fail($sformatf("full FIFO response word %0d is %h, expected %h", j, d, stored[j]));
          break;
        end
      end
      $display("rsp_bad_count full FIFO: %0d words stored, %0d malformed, %0d dropped",
               stored.size(), bads, drops);
    end
    for (int k = 1; k < BAD_KINDS; k++)
      if (kinds_seen[k] == 0) fail($sformatf("malformed kind %0d never sent", k));

    // Random flit streams: random type, length, flit count and abort, each
    // packet classified by the ring format rules alone
    begin
      int         flits;
      int         len;
      int         ab;
      bit         good_pkt;
      logic [3:0] ptype;
      stored.delete();
      exp_answered = '0;
      exp_fail     = '0;
      bads         = 0;
      drops        = 0;
      ring_gap_pct = 20;
      reg_wr(1'b1, NET_SUM_CLEAR, 32'hFFFF_FFFF);
      reg_wr(1'b1, NET_BAD_COUNT, 32'h0);
      reg_wr(1'b1, NET_DROP_COUNT, 32'h0);
      for (int i = 0; i < 400; i++) begin
        ptype = ($urandom_range(2) != 0) ? 4'(PKT_RESP) : 4'($urandom);
        len   = ($urandom_range(9) == 0) ? $urandom_range(20'hFFFFF) : $urandom_range(9);
        flits = ($urandom_range(2) != 0 && len < 10) ? len + 1 : 1 + $urandom_range(11);
        // Now and then a well-formed answer too long for any FIFO
        if ($urandom_range(19) == 0) begin
          len   = 600 + $urandom_range(300);
          flits = len + 1;
        end
        ab    = ($urandom_range(4) == 0) ? $urandom_range(flits - 1) : -1;
        if (ab >= 0) flits = ab + 1;
        ep    = $urandom_range(31);
        fb    = 1'($urandom);
        w.delete();
        lasts.delete();
        aborts.delete();
        w.push_back({ptype, 5'(ep), 3'($urandom), 20'(len)});
        w.push_back($urandom);
        w.push_back({16'($urandom), 15'($urandom), fb});
        while (w.size() < flits) w.push_back($urandom);
        while (w.size() > flits) void'(w.pop_back());
        for (int f = 0; f < flits; f++) begin
          aborts.push_back(f == ab);
          lasts.push_back((f == flits - 1) && (f != ab || $urandom_range(1) == 1));
        end
        good_pkt = (ptype == 4'(PKT_RESP)) && len >= 2 && flits == len + 1 && ab < 0;
        ring_send_flits(w, lasts, aborts);
        if (good_pkt) begin
          exp_answered[ep] = 1'b1;
          exp_fail[ep]     = fb;
        end else begin
          bads++;
        end
        if (good_pkt && len >= 600) drops++;
        else if (good_pkt) foreach (w[k]) stored.push_back(w[k]);
        // Drain well before the FIFO could fill, so no good packet drops
        if (stored.size() > 150) begin
          repeat (2) @(negedge clk);
          reg_expect(1'b1, NET_RSP_LEVEL, 32'(stored.size()));
          foreach (stored[k]) begin
            reg_rd(1'b1, NET_RSP_DATA, d);
            if (d != stored[k]) begin
              fail($sformatf("random round response word %0d is %h, expected %h", k, d,
                             stored[k]));
              break;
            end
          end
          stored.delete();
        end
        if (i % 8 == 7 || !good_pkt) begin
          repeat (2) @(negedge clk);
          reg_expect(1'b1, NET_BAD_COUNT, 32'(bads));
          reg_expect(1'b1, NET_ANSWERED, exp_answered);
          reg_expect(1'b1, NET_FAIL, exp_fail);
          if (errors != errors0) begin
            fail($sformatf("random packet %0d: type %h length %0d, %0d flits, abort at %0d",
                           i, ptype, len, flits, ab));
            return;
          end
        end
      end
      repeat (2) @(negedge clk);
      reg_expect(1'b1, NET_DROP_COUNT, 32'(drops));
      reg_expect(1'b1, NET_RSP_LEVEL, 32'(stored.size()));
      $display("rsp_bad_count random: %0d malformed of 400", bads);
    end
    // Reset in the middle of a malformed packet, then a malformed and a good
    // packet from the first cycle after it
    fork
      begin
        build_ring_pkt(5, 3, 32'h0, 1'b1, w, lasts, aborts);
        ring_send_flits(w, lasts, aborts);
      end
      repeat (3) @(negedge clk);
    join_any
    disable fork;
    rst_n      = 1'b0;
    ring_valid = 1'b0;
    net_pending = 0;
    fetch_pending = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ring_gap_pct = 0;
    kind = 1 + $urandom_range(BAD_KINDS - 2);
    build_ring_pkt(kind, 9, 32'h0, 1'b1, w, lasts, aborts);
    ring_send_flits(w, lasts, aborts);
    build_ring_pkt(0, 12, 32'h0, 1'b1, w, lasts, aborts);
    ring_send_flits(w, lasts, aborts);
    repeat (2) @(negedge clk);
    reg_expect(1'b1, NET_BAD_COUNT, 32'h1);
    reg_expect(1'b1, NET_ANSWERED, 32'h1 << 12);
    reg_expect(1'b1, NET_RSP_LEVEL, 32'(w.size()));
    if (errors != errors0) fail($sformatf("after reset: malformed kind %0d first", kind));

    // A write sets the count to zero
    reg_wr(1'b1, NET_BAD_COUNT, $urandom);
    reg_expect(1'b1, NET_BAD_COUNT, 32'h0);
  endtask

  // Reset in mid-traffic, then accesses in the first cycle after it
  task automatic t_reset();
    int          k;
    logic [31:0] d;
    set_groups();
    reset_phase();
    fork
      begin
        for (int i = 0; i < 20; i++) push_desc(rand_desc(300, 1'b0));
      end
      begin
        for (int i = 0; i < 400; i++) begin
          logic [31:0] w[$];
          build_resp(0, i % 32, 32'h0, 1'b0, RESP_WORDS, w);
          ring_send(w, 1'b0);
        end
      end
      begin
        repeat (500 + $urandom_range(500)) @(negedge clk);
      end
    join_any
    disable fork;
    rst_n = 1'b0;
    desc_valid    = 1'b0;
    inl_req_valid = 1'b0;
    inl_valid     = 1'b0;
    ring_valid    = 1'b0;
    fetch_pending = 0;
    net_pending   = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    reset_phase();
    groups = '0;
    clear_got();
    // First cycle after reset: a register read, a descriptor and a ring flit
    fork
      reg_expect(1'b0, FETCH_STATUS, 32'h8);
      push_desc(rand_desc(100, 1'b0));
      begin
        logic [31:0] w[$];
        build_resp(0, 7, 32'h0, 1'b1, RESP_WORDS, w);
        ring_send(w, 1'b0);
      end
    join
    repeat (2) @(negedge clk);
    reg_expect(1'b1, NET_RSP_LEVEL, 32'(RESP_WORDS + 1));
    reg_expect(1'b1, NET_ANSWERED, 32'h80);
    reg_expect(1'b1, NET_FAIL, 32'h80);
    reg_expect(1'b1, NET_GROUP0 + 8'h8, 32'h0);
    wait_idle();
    check_streams(1'b0, k);
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler source
  // ---------------------------------------------------------------------------
  task automatic sched_run_pulse();
    sch_run = 1'b1;
    @(negedge clk);
    sch_run = 1'b0;
  endtask

  // Start or stop of a logic BIST job as the scheduler's builder sends it:
  // the CONFIG packet, then the READ with the job's tag
  task automatic sched_job(input logic [3:0] job, input bit stop, input logic [7:0] batch,
                           input logic [31:0] m, input int gap_pct);
    pkt_spec_t   s;
    logic [31:0] cfg[$];
    logic [31:0] tag;
    logic [31:0] lb;
    lb = ($urandom_range(1) == 0) ? 32'(1 << LB_CTRL_START_BIT) : 32'(1 << LB_CTRL_CONTINUE_BIT);
    if ($urandom_range(1) == 0) lb |= 32'(1 << LB_CTRL_COMPARE_BIT);
    if (stop) cfg = '{32'(EP_REG_LB_CTRL), 32'(1 << LB_CTRL_STOP_BIT)};
    else cfg = '{32'(EP_REG_CTRL), 32'(1 << EP_CTRL_CLEAR_LOGS_BIT), 32'(EP_REG_LB_CTRL), lb};
    tag = '0;
    tag[SCHED_TAG_BIT] = 1'b1;
    tag[15:8] = batch;
    tag[4]    = stop;
    tag[3:0]  = job;
    s = '0;
    s.dest_mode = DEST_MASK;
    s.ptype_sel = PSEL_CONFIG;
    source_send(SRC_SCHED, s, cfg, m, gap_pct);
    s.ptype_sel = PSEL_READ;
    source_send(SRC_SCHED, s, '{tag}, m, gap_pct);
  endtask

  // Destinations that always include router 0, and no packet of length zero
  function automatic logic [31:0] r0_mask();
    return $urandom | (32'h1 << $urandom_range(7));
  endfunction

  function automatic pkt_spec_t r0_spec();
    pkt_spec_t s;
    s = rand_spec(1'b1);
    if (s.dest_mode == DEST_UNICAST) s.dest_id[4:3] = 2'b00;
    return s;
  endfunction

  function automatic fetch_desc_t r0_desc(input int min_len, input int max_len);
    fetch_desc_t d;
    d = rand_desc(max_len, 1'b0);
    d.length = 20'($urandom_range(max_len, min_len));
    if (d.spec.dest_mode == DEST_UNICAST) d.spec.dest_id[4:3] = 2'b00;
    return d;
  endfunction

  // Packet p at index gi of router r's stream, without reporting
  function automatic bit pkt_at(input int r, input int gi, input exp_pkt p);
    for (int w = 0; w < p.words.size(); w++) begin
      flit_t f;
      if (gi + w >= got_size(r)) return 1'b0;
      f = got_at(r, gi + w);
      if (f.data != exp_word(p, w) || f.last != (w == p.words.size() - 1) || f.abort) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Rebuilds exp_q in the order in which router 0 received the packets. Each
  // source keeps its own order, so only the head of each can come next.
  task automatic merge_sources(output string order);
    exp_pkt heads[3][$];
    exp_pkt merged[$];
    string  letter[3] = '{"F", "I", "S"};
    int     gi;
    order = "";
    gi = 0;
    foreach (exp_q[i]) heads[exp_q[i].src].push_back(exp_q[i]);
    while (gi < got_size(0)) begin
      int hit;
      int hits;
      hit  = 0;
      hits = 0;
      for (int src = 0; src < 3; src++) begin
        if (heads[src].size() != 0 && pkt_at(0, gi, heads[src][0])) begin
          hit = src;
          hits++;
        end
      end
      if (hits != 1) begin
        fail($sformatf("router 0 packet %0d at flit %0d matches %0d source heads (order so far %s)",
                       merged.size(), gi, hits, order));
        break;
      end
      gi += heads[hit][0].words.size();
      merged.push_back(heads[hit].pop_front());
      order = {order, letter[hit]};
    end
    for (int src = 0; src < 3; src++) begin
      if (heads[src].size() != 0) begin
        fail($sformatf("%0d %s packets never reached router 0", heads[src].size(), letter[src]));
      end
    end
    exp_q = merged;
  endtask

  // Every descriptor accepted and every inline request raised by the cycle
  // of a RUN goes ahead of each scheduler packet taken after it
  task automatic check_drain_order();
    int fetched;
    int inlined;
    int sched;
    fetched = 0;
    inlined = 0;
    sched   = 0;
    foreach (exp_q[i]) begin
      if (exp_q[i].src == SRC_FETCH) begin
        fetched++;
      end else if (exp_q[i].src == SRC_INLINE) begin
        inlined++;
      end else begin
        longint   take;
        run_rec_t run;
        bit       found;
        take  = (sched < sch_takes.size()) ? sch_takes[sched] : -1;
        found = 1'b0;
        foreach (run_recs[j]) begin
          if (run_recs[j].cycle < take) begin
            run   = run_recs[j];
            found = 1'b1;
          end
        end
        if (found && (fetched < run.descs || inlined < run.inlines)) begin
          fail($sformatf("scheduler packet %0d taken in cycle %0d after %0d fetch and %0d inline packets, RUN in cycle %0d asks for %0d and %0d",
                         sched, take, fetched, inlined, run.cycle, run.descs, run.inlines));
        end
        sched++;
      end
    end
    if (sched != sch_takes.size()) fail($sformatf("%0d scheduler takes for %0d packets", sch_takes.size(), sched));
  endtask

  task automatic sched_phase_start();
    clear_got();
    reset_phase();
    reg_wr(1'b0, FETCH_CTRL, 32'h2);
    desc_taken = 0;
    inl_taken  = 0;
    run_recs.delete();
    sch_takes.delete();
  endtask

  // An empty expected order accepts any order that the rules allow
  task automatic sched_phase_end(input string name, input string expected);
    string order;
    int    k;
    wait_idle();
    merge_sources(order);
    check_streams(1'b0, k);
    check_drain_order();
    check_counters();
    if (expected != "" && order != expected) fail($sformatf("%s: source order %s, expected %s", name, order, expected));
    $display("sched %s: order %s, %0d RUN pulses", name, order, run_recs.size());
  endtask

  task automatic t_sched();
    pkt_spec_t   s;
    fetch_desc_t x;
    longint      config_end;
    watchdog_limit = 100000;
    set_groups(1'b1);
    ready_pct   = '{100, 100, 100, 100};
    sched_exact = 1'b1;

    // Idle hub, RUN with the request: the flag holds it two cycles
    sched_phase_start();
    fork
      sched_run_pulse();
      sched_job(4'd1, 1'b0, 8'd1, r0_mask(), 0);
    join
    sched_phase_end("idle", "SS");
    if (run_recs.size() != 1 || sch_takes[0] - run_recs[0].cycle != 2) begin
      fail($sformatf("idle: request taken %0d cycles after RUN, expected 2", sch_takes[0] - run_recs[0].cycle));
    end

    // RUN in the cycle after the CONFIG packet ends, with the READ request
    sched_phase_start();
    fork
      sched_job(4'd2, 1'b0, 8'd1, r0_mask(), 0);
      begin
        @(sch_last_ev);
        config_end = sch_last_cyc;
        @(negedge clk);
        sched_run_pulse();
      end
    join
    sched_phase_end("boundary", "SS");
    if (sch_takes[1] - run_recs[0].cycle != 2 || run_recs[0].cycle != config_end + 1) begin
      fail($sformatf("boundary: CONFIG ends in cycle %0d, RUN in %0d, READ taken in %0d, expected RUN + 2",
                     config_end, run_recs[0].cycle, sch_takes[1]));
    end

    // Drain behind fetch, with a descriptor accepted while the flag is set
    sched_phase_start();
    for (int i = 0; i < 3; i++) push_desc(r0_desc(100, 300));
    fork
      sched_run_pulse();
      sched_job(4'd3, 1'b0, 8'd2, r0_mask(), 0);
      begin
        @(negedge clk);
        push_desc(r0_desc(20, 80));
      end
    join
    push_desc(r0_desc(1, 40));
    sched_phase_end("drain", "FFFFSSF");

    // An inline request waiting at RUN goes first
    sched_phase_start();
    for (int i = 0; i < 2; i++) push_desc(r0_desc(100, 300));
    fork
      send_inline(r0_spec(), 20'd5, r0_mask());
      begin
        repeat (2) @(negedge clk);
        fork
          sched_run_pulse();
          sched_job(4'd4, 1'b1, 8'd2, r0_mask(), 0);
        join
      end
    join
    sched_phase_end("inline waiting", "FFISS");

    // RUN while an inline packet is open
    sched_phase_start();
    inl_gap_pct = 50;
    fork
      send_inline(r0_spec(), 20'd30, r0_mask());
      begin
        @(inl_take_ev);
        @(negedge clk);
        fork
          sched_run_pulse();
          sched_job(4'd5, 1'b0, 8'd3, r0_mask(), 0);
        join
      end
    join
    inl_gap_pct = 20;
    sched_phase_end("inline open", "ISS");

    // Priority without RUN: the scheduler follows the open fetch packet and
    // holds off fetch and inline while it presents requests. The inline READ
    // carries the mark, which the root must clear.
    sched_phase_start();
    x = r0_desc(1500, 1500);
    push_desc(x);
    while (got_size(0) == 0) @(negedge clk);
    push_desc(r0_desc(20, 60));
    push_desc(r0_desc(20, 60));
    s = r0_spec();
    s.ptype_sel = PSEL_READ;
    fork
      source_send(SRC_INLINE, s, '{$urandom | 32'h8000_0000}, r0_mask(), 0);
      begin
        sched_job(4'd6, 1'b0, 8'd3, r0_mask(), 0);
        sched_job(4'd6, 1'b1, 8'd3, r0_mask(), 0);
      end
    join
    sched_phase_end("priority", "FSSSSFFI");

    // Random mix on busy routers. Fetch must go idle now and then, or every
    // batch after a RUN waits behind all of it.
    sched_phase_start();
    ready_pct   = '{80, 60, 100, 50};
    sched_exact = 1'b0;
    fork
      for (int i = 0; i < 40; i++) begin
        if ($urandom_range(1) == 0) repeat ($urandom_range(400)) @(negedge clk);
        push_desc(r0_desc(1, 80));
      end
      for (int i = 0; i < 25; i++) begin
        repeat ($urandom_range(200)) @(negedge clk);
        s = r0_spec();
        send_inline(s, (s.ptype_sel == PSEL_READ) ? 20'd1 : 20'($urandom_range(12, 1)), r0_mask());
      end
      for (int batch = 0; batch < 12; batch++) begin
        int jobs;
        int delay;
        repeat ($urandom_range(400)) @(negedge clk);
        jobs  = 1 + $urandom_range(2);
        delay = $urandom_range(20);
        case ($urandom_range(2))
          // A stop with no RUN
          0: sched_job(4'($urandom), 1'b1, 8'(batch), r0_mask(), 20);
          // RUN, then the batch's starts 0 to 3 cycles later
          1: begin
            fork
              sched_run_pulse();
              begin
                repeat ($urandom_range(3)) @(negedge clk);
                for (int j = 0; j < jobs; j++) sched_job(4'(j), 1'b0, 8'(batch), r0_mask(), 20);
              end
            join
          end
          // RUN while the scheduler's own packets are under way
          default: begin
            fork
              for (int j = 0; j < jobs; j++) sched_job(4'(j), 1'b1, 8'(batch), r0_mask(), 20);
              begin
                repeat (delay) @(negedge clk);
                sched_run_pulse();
              end
            join
          end
        endcase
      end
    join
    sched_phase_end("random", "");
  endtask

  // Broadcast of 64 chains of 1,000 flops at 200-cycle latency
  task automatic t_perf();
    int          k;
    fetch_desc_t x;
    real         util;
    longint      span;
    reset_phase();
    lat_mean    = 200;
    lat_spread  = 20;
    arready_pct = 50;
    rvalid_pct  = 60;
    ready_pct   = '{100, 100, 100, 100};
    x.addr = 40'h12_3400_0000;
    for (int i = 0; i < 6; i++) begin
      x.spec = '0;
      x.spec.dest_mode = DEST_BROADCAST;
      x.spec.ptype_sel = PSEL_SHIFT;
      x.spec.kind_s = 1'b1;
      x.spec.kind_e = 1'b1;
      x.spec.kind_m = 1'b1;
      x.spec.capture = 1'b1;
      x.length = 20'd6000;
      push_desc(x);
      x.addr = x.addr + 40'd24000;
    end
    wait_idle();
    check_streams(1'b0, k);
    span = u_rs0.last_cycle - u_rs0.first_cycle + 1;
    util = real'(u_rs0.payload) / real'(span);
    $display("perf: %0d payload flits in %0d cycles, utilization %0.2f%%, max %0d bursts outstanding",
             u_rs0.payload, span, 100.0 * util, u_axi.max_outstanding);
    if (util < 0.90) fail("root payload utilization below 90%");
    if (u_axi.max_outstanding != 16) fail("16 bursts in flight never reached");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test)) test = "fetch";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors          = 0;
    cyc             = 0;
    watchdog_limit  = 400000;
    void'($value$plusargs("WD=%d", watchdog_limit));
    irq_fetch_count = 0;
    irq_ovf_count   = 0;
    axi_error_beats = 0;
    fetch_pending   = 0;
    net_pending     = 0;
    desc_count      = 0;
    inl_gap_pct     = 20;
    ring_gap_pct    = 0;
    groups          = '0;
    lat_mean        = 60;
    lat_spread      = 50;
    arready_pct     = 60;
    rvalid_pct      = 70;
    err_en          = 1'b0;
    err_addr        = '0;
    ready_pct       = '{70, 50, 90, 30};
    // Reset starts from the random initial state and is held for four edges
    rst_n           = 1'b1;
    lock            = 1'b0;
    reg_req         = '0;
    fetch_reg_valid = 1'b0;
    net_reg_valid   = 1'b0;
    desc_valid      = 1'b0;
    desc            = '0;
    inl_req_valid   = 1'b0;
    inl_req         = '0;
    inl_valid       = 1'b0;
    inl_data        = '0;
    inl_last        = 1'b0;
    sch_run         = 1'b0;
    sch_req_valid   = 1'b0;
    sch_req         = '0;
    sch_valid       = 1'b0;
    sch_data        = '0;
    sch_last        = 1'b0;
    sched_exact     = 1'b0;
    sch_late        = 1'b0;
    desc_taken      = 0;
    inl_taken       = 0;
    ring_valid      = 1'b0;
    ring_flit       = '0;
    sync_tag        = '0;
    sync_tag_load   = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test)
      "regs":  t_regs();
      "fetch": t_fetch(60, 700);
      "order": t_order();
      "mask": begin
        ready_pct = '{20, 100, 60, 45};
        t_mask();
      end
      "error": begin
        for (int i = 0; i < 4; i++) t_error(1 + $urandom_range(5));
        t_error_between();
      end
      "format": t_format();
      "lock":  t_lock();
      "sink":  t_sink();
      "rsp_bad_count": t_rsp_bad_count();
      "rsp_len_wrap": t_rsp_len_wrap();
      "reset": t_reset();
      "perf":  t_perf();
      "sched": t_sched();
      default: fail($sformatf("unknown test %s", test));
    endcase

    errors += u_axi.errors + u_rs0.errors + u_rs1.errors + u_rs2.errors + u_rs3.errors;
    if (errors == 0) begin
      $display("PASS %s seed %0d (%0d cycles)", test, seed, cyc);
      $finish;
    end else begin
      $fatal(1, "FAIL %s seed %0d: %0d errors", test, seed, errors);
    end
  end

endmodule
