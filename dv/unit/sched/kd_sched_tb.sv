// =============================================================================
// kd_sched_tb.sv : unit bench of the BIST scheduler
// =============================================================================

module kd_sched_tb;

  import kd_pkg::*;
  import kd_sched_ref_pkg::*;

  localparam int BATCH_WATCHDOG = 400000;
  localparam int REPORT_LIMIT   = 12;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================
  logic   i_clk;
  logic   i_rst_n;
  logic   i_lock;
  logic   fuse_busy;
  longint cycle;
  longint max_cycles;
  int     errors;
  string  test_name;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $display("FAIL sched-%s watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                 reg_valid;
  reg_req_t                             reg_req;
  logic                                 reg_rsp_valid;
  reg_rsp_t                             reg_rsp;
  logic [NUM_MBIST-1:0]                 mb_start_valid;
  logic [NUM_MBIST-1:0]                 mb_start_ready;
  logic [COLLARS_PER_MBIST-1:0]         mb_mem_sel;
  logic [NUM_MBIST-1:0]                 mb_abort;
  logic [NUM_MBIST-1:0]                 mb_end;
  eng_end_e [NUM_MBIST-1:0]             mb_end_result;
  logic [NUM_MBIST-1:0]                 mb_own;
  logic                                 ict_start_valid;
  logic                                 ict_start_ready;
  logic                                 ict_abort;
  logic                                 ict_end;
  eng_end_e                             ict_end_result;
  logic                                 ict_own;
  logic                                 fuse_prog_block;
  logic                                 net_run;
  logic                                 net_req_valid;
  logic                                 net_req_ready;
  pkt_req_t                             net_req;
  logic                                 net_valid;
  logic                                 net_ready;
  logic [FLIT_W-1:0]                    net_data;
  logic                                 net_last;
  logic                                 ans_valid;
  logic [EP_ID_W-1:0]                   ans_ep;
  logic [FLIT_W-1:0]                    ans_tag;
  logic [FLIT_W-1:0]                    ans_status;
  logic [LB_ST_W-1:0]                   ans_lb_status;
  logic                                 irq_done;
  logic                                 irq_error;

  kd_bist_sched u_dut (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_lock            (i_lock),
    .i_reg_valid       (reg_valid),
    .i_reg_req         (reg_req),
    .o_reg_rsp_valid   (reg_rsp_valid),
    .o_reg_rsp         (reg_rsp),
    .o_mb_start_valid  (mb_start_valid),
    .i_mb_start_ready  (mb_start_ready),
    .o_mb_mem_sel      (mb_mem_sel),
    .o_mb_abort        (mb_abort),
    .i_mb_end          (mb_end),
    .i_mb_end_result   (mb_end_result),
    .o_mb_own          (mb_own),
    .o_ict_start_valid (ict_start_valid),
    .i_ict_start_ready (ict_start_ready),
    .o_ict_abort       (ict_abort),
    .i_ict_end         (ict_end),
    .i_ict_end_result  (ict_end_result),
    .o_ict_own         (ict_own),
    .i_fuse_busy       (fuse_busy),
    .o_fuse_prog_block (fuse_prog_block),
    .o_net_run         (net_run),
    .o_net_req_valid   (net_req_valid),
    .i_net_req_ready   (net_req_ready),
    .o_net_req         (net_req),
    .o_net_valid       (net_valid),
    .i_net_ready       (net_ready),
    .o_net_data        (net_data),
    .o_net_last        (net_last),
    .i_ans_valid       (ans_valid),
    .i_ans_ep          (ans_ep),
    .i_ans_tag         (ans_tag),
    .i_ans_status      (ans_status),
    .i_ans_lb_status   (ans_lb_status),
    .o_irq_done        (irq_done),
    .o_irq_error       (irq_error)
  );

  // ===========================================================================
  // Engines, network and register master
  // ===========================================================================
  // With reset_alone set, a reset reaches the scheduler and the register
  // master only, and the engines and endpoints run on
  bit   reset_alone;
  logic env_rst_n;

  assign env_rst_n = i_rst_n || reset_alone;

  kd_sched_eng_model #(.NAME("mbist0")) u_mb0 (
    .i_clk         (i_clk),
    .i_rst_n       (env_rst_n),
    .i_lock        (i_lock),
    .i_start_valid (mb_start_valid[0]),
    .o_start_ready (mb_start_ready[0]),
    .i_mem_sel     (mb_mem_sel),
    .i_abort       (mb_abort[0]),
    .o_end         (mb_end[0]),
    .o_end_result  (mb_end_result[0]),
    .i_own         (mb_own[0]),
    .i_cycle       (cycle)
  );

  kd_sched_eng_model #(.NAME("mbist1")) u_mb1 (
    .i_clk         (i_clk),
    .i_rst_n       (env_rst_n),
    .i_lock        (i_lock),
    .i_start_valid (mb_start_valid[1]),
    .o_start_ready (mb_start_ready[1]),
    .i_mem_sel     (mb_mem_sel),
    .i_abort       (mb_abort[1]),
    .o_end         (mb_end[1]),
    .o_end_result  (mb_end_result[1]),
    .i_own         (mb_own[1]),
    .i_cycle       (cycle)
  );

  kd_sched_eng_model #(.NAME("mbist2")) u_mb2 (
    .i_clk         (i_clk),
    .i_rst_n       (env_rst_n),
    .i_lock        (i_lock),
    .i_start_valid (mb_start_valid[2]),
    .o_start_ready (mb_start_ready[2]),
    .i_mem_sel     (mb_mem_sel),
    .i_abort       (mb_abort[2]),
    .o_end         (mb_end[2]),
    .o_end_result  (mb_end_result[2]),
    .i_own         (mb_own[2]),
    .i_cycle       (cycle)
  );

  kd_sched_eng_model #(.NAME("mbist3")) u_mb3 (
    .i_clk         (i_clk),
    .i_rst_n       (env_rst_n),
    .i_lock        (i_lock),
    .i_start_valid (mb_start_valid[3]),
    .o_start_ready (mb_start_ready[3]),
    .i_mem_sel     (mb_mem_sel),
    .i_abort       (mb_abort[3]),
    .o_end         (mb_end[3]),
    .o_end_result  (mb_end_result[3]),
    .i_own         (mb_own[3]),
    .i_cycle       (cycle)
  );

  kd_sched_eng_model #(.NAME("ict")) u_ict (
    .i_clk         (i_clk),
    .i_rst_n       (env_rst_n),
    .i_lock        (i_lock),
    .i_start_valid (ict_start_valid),
    .o_start_ready (ict_start_ready),
    .i_mem_sel     ('0),
    .i_abort       (ict_abort),
    .o_end         (ict_end),
    .o_end_result  (ict_end_result),
    .i_own         (ict_own),
    .i_cycle       (cycle)
  );

  kd_sched_net_model u_net (
    .i_clk           (i_clk),
    .i_rst_n         (env_rst_n),
    .i_lock          (i_lock),
    .i_cycle         (cycle),
    .i_run           (net_run),
    .i_req_valid     (net_req_valid),
    .o_req_ready     (net_req_ready),
    .i_req           (net_req),
    .i_valid         (net_valid),
    .o_ready         (net_ready),
    .i_data          (net_data),
    .i_last          (net_last),
    .o_ans_valid     (ans_valid),
    .o_ans_ep        (ans_ep),
    .o_ans_tag       (ans_tag),
    .o_ans_status    (ans_status),
    .o_ans_lb_status (ans_lb_status)
  );

  kd_sched_reg_bfm u_bfm (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .o_reg_valid     (reg_valid),
    .o_reg_req       (reg_req),
    .i_reg_rsp_valid (reg_rsp_valid),
    .i_reg_rsp       (reg_rsp)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  int mismatches;

  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      if (errors <= 40) $display("ERROR: %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic void mismatch(string what);
    errors++;
    mismatches++;
    if (mismatches <= REPORT_LIMIT) $display("ERROR: cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Reference model, stepped every cycle on the sampled ports
  // ===========================================================================
  kd_sched_ref model;
  bit          trace;
  int          ends_seen;
  int          takes_seen;
  int          take_weight [longint];
  longint      peak_alt;

  function automatic longint source_key(int source, longint take);
    return (longint'(source) << 40) | take;
  endfunction

  function automatic sched_in_t sample();
    sched_in_t in;
    in.cycle         = cycle;
    in.rst_n         = i_rst_n;
    in.lock          = i_lock;
    in.reg_valid     = reg_valid;
    in.reg_req       = reg_req;
    in.mb_ready      = mb_start_ready;
    in.mb_end        = mb_end;
    for (int k = 0; k < NUM_MBIST; k++) in.mb_result[k] = mb_end_result[k];
    in.ict_ready     = ict_start_ready;
    in.ict_end       = ict_end;
    in.ict_result    = ict_end_result;
    in.fuse_busy     = fuse_busy;
    in.net_req_ready = net_req_ready;
    in.net_ready     = net_ready;
    in.ans_valid     = ans_valid;
    in.ans_ep        = ans_ep;
    in.ans_tag       = ans_tag;
    in.ans_lb        = ans_lb_status;
    return in;
  endfunction

  // PEAK during a batch may or may not include the current cycle's LOAD.
  // The data of a write answer is not specified. The batch number field of
  // JOB_STATE is counted on its own, so that its known difference does not
  // hide the rest of a case.
  bit     peak_read_q;
  longint peak_other_q;
  bit     read_q;
  bit     job_state_read_q;
  int     job_batch_errors;

  function automatic void compare_outputs(sched_out_t exp);
    if (exp.reg_rsp_valid != reg_rsp_valid) begin
      mismatch($sformatf("o_reg_rsp_valid %0b, model %0b", reg_rsp_valid, exp.reg_rsp_valid));
    end else if (reg_rsp_valid) begin
      if (reg_rsp.error != exp.reg_rsp.error) begin
        mismatch($sformatf("register answer error %0b, model %0b", reg_rsp.error,
                           exp.reg_rsp.error));
      end else if (read_q && !reg_rsp.error && (reg_rsp.rdata != exp.reg_rsp.rdata)
                   && !(peak_read_q && (longint'(reg_rsp.rdata) == peak_other_q))) begin
        if (job_state_read_q && (((reg_rsp.rdata ^ exp.reg_rsp.rdata) & ~32'h0000_FF00) == '0)) begin
          job_batch_errors++;
          if (job_batch_errors <= 3) begin
            $display("ERROR: cycle %0d: JOB_STATE batch number 0x%02h, model 0x%02h", cycle,
                     reg_rsp.rdata[15:8], exp.reg_rsp.rdata[15:8]);
          end
        end else begin
          mismatch($sformatf("register read data 0x%08h, model 0x%08h", reg_rsp.rdata,
                             exp.reg_rsp.rdata));
        end
      end
    end
    if (mb_start_valid != exp.mb_start_valid) begin
      mismatch($sformatf("o_mb_start_valid %b, model %b", mb_start_valid, exp.mb_start_valid));
    end else if ((mb_start_valid != '0) && (mb_mem_sel != exp.mb_mem_sel)) begin
      mismatch($sformatf("o_mb_mem_sel %08h, model %08h", mb_mem_sel, exp.mb_mem_sel));
    end
    if (mb_abort != exp.mb_abort) mismatch($sformatf("o_mb_abort %b, model %b", mb_abort, exp.mb_abort));
    if (mb_own != exp.mb_own) mismatch($sformatf("o_mb_own %b, model %b", mb_own, exp.mb_own));
    if (ict_start_valid != exp.ict_start_valid) begin
      mismatch($sformatf("o_ict_start_valid %0b, model %0b", ict_start_valid, exp.ict_start_valid));
    end
    if (ict_abort != exp.ict_abort) mismatch($sformatf("o_ict_abort %0b, model %0b", ict_abort, exp.ict_abort));
    if (ict_own != exp.ict_own) mismatch($sformatf("o_ict_own %0b, model %0b", ict_own, exp.ict_own));
    if (fuse_prog_block != exp.fuse_prog_block) begin
      mismatch($sformatf("o_fuse_prog_block %0b, model %0b", fuse_prog_block, exp.fuse_prog_block));
    end
    if (net_run != exp.net_run) mismatch($sformatf("o_net_run %0b, model %0b", net_run, exp.net_run));
    if (net_req_valid != exp.net_req_valid) begin
      mismatch($sformatf("o_net_req_valid %0b, model %0b", net_req_valid, exp.net_req_valid));
    end else if (net_req_valid && (net_req != exp.net_req)) begin
      mismatch($sformatf("o_net_req %h, model %h", net_req, exp.net_req));
    end
    if (net_valid != exp.net_valid) begin
      mismatch($sformatf("o_net_valid %0b, model %0b", net_valid, exp.net_valid));
    end else if (net_valid && ((net_data != exp.net_data) || (net_last != exp.net_last))) begin
      mismatch($sformatf("payload %08h last %0b, model %08h last %0b", net_data, net_last,
                         exp.net_data, exp.net_last));
    end
    if (irq_done != exp.irq_done) mismatch($sformatf("o_irq_done %0b, model %0b", irq_done, exp.irq_done));
    if (irq_error != exp.irq_error) begin
      mismatch($sformatf("o_irq_error %0b, model %0b", irq_error, exp.irq_error));
    end

  endfunction

  // Outputs are defined from the first edge in reset on
  bit reset_seen;

  always @(posedge i_clk) if (model != null) begin
    sched_in_t  in;
    sched_out_t exp;
    in  = sample();
    exp = model.outputs(i_lock);
    if (reset_seen) compare_outputs(exp);
    reset_seen = reset_seen || !i_rst_n;

    // PEAK read during a batch: the value with this cycle's LOAD is accepted too
    read_q       <= reg_valid && !reg_req.write;
    job_state_read_q <= reg_valid && !reg_req.write && (reg_req.addr[7:0] == SR_JOB_STATE);
    peak_read_q  <= reg_valid && !reg_req.write && (reg_req.addr[7:0] == SR_PEAK)
                    && (model.batch_state == BS_RUNNING);
    peak_other_q <= (model.load() > int'(model.peak)) ? longint'(model.load()) : longint'(model.peak);

    model.step(in);
    if (model.load() > int'(model.budget)) begin
      mismatch($sformatf("model LOAD %0d above BUDGET %0d", model.load(), model.budget));
    end

    // Weights of the starts just taken, for the budget monitor
    while (takes_seen < model.takes.size()) begin
      take_ev_t ev;
      int       source;
      ev     = model.takes[takes_seen];
      source = (ev.kind == KIND_MARCH) ? ev.target : ((ev.kind == KIND_ICT) ? 4 : 5);
      take_weight[source_key(source, ev.cycle)] = ev.weight;
      takes_seen++;
      if (trace) $display("TRACE %0d: take job %0d kind %0d weight %0d", ev.cycle, ev.job, ev.kind, ev.weight);
    end
    while (trace && (ends_seen < model.ends.size())) begin
      $display("TRACE %0d: end job %0d %s", model.ends[ends_seen].cycle, model.ends[ends_seen].job,
               state_name(model.ends[ends_seen].result));
      ends_seen++;
    end
    if (trace && reg_valid && reg_req.write) begin
      $display("TRACE %0d: write 0x%02h = 0x%08h%s", cycle, reg_req.addr[7:0], reg_req.wdata,
               i_lock ? " locked" : "");
    end
    if (trace && (i_lock || !i_rst_n)) $display("TRACE %0d: lock %0b reset %0b", cycle, i_lock, !i_rst_n);
  end

  // ===========================================================================
  // Port events, for the directed cases and the trace
  // ===========================================================================
  typedef enum int {
    PE_MB_TAKE,
    PE_ICT_TAKE,
    PE_MB_END,
    PE_ICT_END,
    PE_MB_ABORT,
    PE_ICT_ABORT,
    PE_START_REQ,
    PE_STOP_REQ,
    PE_READ_REQ,
    PE_ANSWER,
    PE_IRQ_DONE,
    PE_IRQ_ERROR
  } port_ev_e;

  typedef struct {
    port_ev_e    kind;
    longint      cycle;
    int          index;
    logic [31:0] data;
  } port_ev_t;

  port_ev_t port_log [$];
  bit       port_record;

  function automatic void port_event(port_ev_e kind, int index, logic [31:0] data);
    port_ev_t ev;
    ev.kind  = kind;
    ev.cycle = cycle;
    ev.index = index;
    ev.data  = data;
    port_log.push_back(ev);
    if (trace) $display("TRACE %0d: port %s %0d 0x%08h", cycle, kind.name(), index, data);
  endfunction

  // First event of a kind and index in or after cycle from, -1 when none. An
  // index of -1 matches any, and with by_data set the data must match too.
  function automatic longint port_seen(port_ev_e kind, int index, longint from, bit by_data = 1'b0,
                                       logic [31:0] data = '0);
    foreach (port_log[i]) begin
      if ((port_log[i].kind == kind) && ((index < 0) || (port_log[i].index == index))
          && (port_log[i].cycle >= from) && (!by_data || (port_log[i].data == data))) begin
        return port_log[i].cycle;
      end
    end
    return -1;
  endfunction

  // The same for a request to one endpoint mask
  function automatic longint request_seen(port_ev_e kind, logic [31:0] mask, longint from);
    return port_seen(kind, -1, from, 1'b1, mask);
  endfunction

  // Recorded in reset too, so that an input pulse in a reset cycle is seen
  always @(posedge i_clk) if (port_record) begin
    for (int k = 0; k < NUM_MBIST; k++) begin
      if (mb_start_valid[k] && mb_start_ready[k]) port_event(PE_MB_TAKE, k, mb_mem_sel);
      if (mb_end[k]) port_event(PE_MB_END, k, 32'(mb_end_result[k]));
      if (mb_abort[k]) port_event(PE_MB_ABORT, k, '0);
    end
    if (ict_start_valid && ict_start_ready) port_event(PE_ICT_TAKE, 0, '0);
    if (ict_end) port_event(PE_ICT_END, 0, 32'(ict_end_result));
    if (ict_abort) port_event(PE_ICT_ABORT, 0, '0);
    if (net_req_valid && net_req_ready) begin
      if (net_req.spec.ptype_sel == PSEL_READ) port_event(PE_READ_REQ, 0, net_req.mask);
      else if (net_req.length == PKT_LEN_W'(STOP_LEN)) port_event(PE_STOP_REQ, 0, net_req.mask);
      else port_event(PE_START_REQ, 0, net_req.mask);
    end
    if (ans_valid) port_event(PE_ANSWER, int'(ans_ep), ans_tag);
    if (irq_done) port_event(PE_IRQ_DONE, 0, '0);
    if (irq_error) port_event(PE_IRQ_ERROR, 0, '0);
  end

  // Port events recorded and every event printed, for a directed case
  function automatic void trace_on();
    trace       = 1'b1;
    port_record = 1'b1;
    ends_seen   = model.ends.size();
  endfunction

  // ===========================================================================
  // Budget and stagger monitor, from the ports alone
  // ===========================================================================
  // Load is the weight of every engine run and logic BIST segment begun by a
  // taken start and drawing power. The weight is that of the job the model
  // names for the take, and a take it does not name is an error itself.
  logic [15:0] budget_shadow;
  logic [9:0]  stagger_shadow;
  int          monitor_peak;
  int          monitor_cycles;
  longint      last_start;
  bit          have_start;
  int          starts_seen;

  function automatic int weight_of(longint key, string what);
    if (!take_weight.exists(key)) begin
      mismatch($sformatf("budget monitor: %s draws power with no taken job", what));
      take_weight[key] = 0;
    end
    return take_weight[key];
  endfunction

  always @(negedge i_clk) begin
    int     load;
    longint keys [$];
    if (i_rst_n && (model != null)) begin
      load = 0;
      if (u_mb0.powered()) load += weight_of(source_key(0, u_mb0.run_start), "mbist0");
      if (u_mb1.powered()) load += weight_of(source_key(1, u_mb1.run_start), "mbist1");
      if (u_mb2.powered()) load += weight_of(source_key(2, u_mb2.run_start), "mbist2");
      if (u_mb3.powered()) load += weight_of(source_key(3, u_mb3.run_start), "mbist3");
      if (u_ict.powered()) load += weight_of(source_key(4, u_ict.run_start), "ict");
      for (int e = 0; e < NUM_EPS; e++) begin
        longint key;
        if (u_net.powered(e, key)) begin
          bit seen = 1'b0;
          foreach (keys[i]) if (keys[i] == key) seen = 1'b1;
          if (!seen) begin
            keys.push_back(key);
            load += weight_of(source_key(5, key), $sformatf("endpoint %0d", e));
          end
        end
      end
      if (load > int'(budget_shadow)) begin
        mismatch($sformatf("budget monitor: load %0d above BUDGET %0d", load, budget_shadow));
      end
      if (load > monitor_peak) monitor_peak = load;
      monitor_cycles++;
    end
  end

  always @(posedge i_clk) begin
    int     taken;
    longint spacing;
    taken = 0;
    for (int k = 0; k < NUM_MBIST; k++) if (mb_start_valid[k] && mb_start_ready[k]) taken++;
    if (ict_start_valid && ict_start_ready) taken++;
    if (net_req_valid && net_req_ready && (net_req.spec.ptype_sel == PSEL_CONFIG)
        && (net_req.length == PKT_LEN_W'(START_LEN))) begin
      taken++;
    end
    if (i_rst_n) begin
      if ($countones(mb_start_valid) + int'(ict_start_valid)
          + int'(net_req_valid && (net_req.spec.ptype_sel == PSEL_CONFIG)
                 && (net_req.length == PKT_LEN_W'(START_LEN))) > 1) begin
        mismatch("more than one start request offered");
      end
      if (i_lock && ((mb_start_valid != '0) || ict_start_valid || net_req_valid)) begin
        mismatch("start or packet request offered while locked");
      end
      if (net_run) have_start = 1'b0;
      if (taken != 0) begin
        spacing = (stagger_shadow > MIN_SPACING) ? longint'(stagger_shadow) : MIN_SPACING;
        if (have_start && (cycle - last_start < spacing)) begin
          mismatch($sformatf("stagger monitor: starts %0d cycles apart, STAGGER %0d",
                             cycle - last_start, stagger_shadow));
        end
        have_start = 1'b1;
        last_start = cycle;
        starts_seen++;
      end
    end else begin
      have_start = 1'b0;
    end
  end

  // ===========================================================================
  // Random numbers, seeded per test
  // ===========================================================================
  int unsigned rng_state;

  function automatic void seed_rng(int unsigned seed);
    rng_state = seed * 32'h9E3779B9 + 32'h7F4A7C15;
    if (rng_state == 0) rng_state = 1;
  endfunction

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return rnd_range(1, 100) <= pct;
  endfunction

  // ===========================================================================
  // Register helpers
  // ===========================================================================
  // Every access goes through one process that calls the bus master, so the
  // master's task is elaborated once rather than at every call site
  typedef struct {
    bit          write;
    logic [7:0]  offset;
    logic [31:0] wdata;
    reg_master_e master;
    bit          now;
  } reg_op_t;

  reg_op_t     reg_ops [$];
  int          reg_issued;
  int          reg_done;
  logic [31:0] reg_rdata;
  bit          reg_error;
  event        reg_kick;
  event        reg_finished;

  initial begin
    reg_op_t     op;
    logic [31:0] rdata;
    bit          error;
    bit          aborted;
    reg_issued = 0;
    reg_done   = 0;
    forever begin
      while (reg_ops.size() == 0) @(reg_kick);
      op = reg_ops.pop_front();
      u_bfm.access(op.write, op.offset, op.wdata, rdata, error, aborted, op.master, op.now);
      reg_rdata = rdata;
      reg_error = error;
      reg_done++;
      ->reg_finished;
    end
  end

  task automatic reg_access(bit write, logic [7:0] offset, logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error,
                            input reg_master_e master = MASTER_APB, input bit now = 1'b0);
    reg_op_t op;
    int      id;
    op.write  = write;
    op.offset = offset;
    op.wdata  = wdata;
    op.master = master;
    op.now    = now;
    reg_issued++;
    id = reg_issued;
    reg_ops.push_back(op);
    ->reg_kick;
    while (reg_done < id) @(reg_finished);
    rdata = reg_rdata;
    error = reg_error;
    if (write && !error) begin
      if (offset == SR_BUDGET) budget_shadow = wdata[15:0];
      if (offset == SR_STAGGER) stagger_shadow = wdata[9:0];
    end
  endtask

  task automatic wr(logic [7:0] offset, logic [31:0] data, output bit error);
    logic [31:0] rdata;
    reg_access(1'b1, offset, data, rdata, error);
  endtask

  task automatic wr_ok(logic [7:0] offset, logic [31:0] data);
    bit error;
    wr(offset, data, error);
    check(!error, $sformatf("write 0x%02h = 0x%08h answered error", offset, data));
  endtask

  task automatic wr_err(logic [7:0] offset, logic [31:0] data, string what);
    bit error;
    wr(offset, data, error);
    check(error, $sformatf("%s: write 0x%02h = 0x%08h answered no error", what, offset, data));
  endtask

  // A write presented in the current cycle, which is its request cycle. The
  // bus issues no request in the cycle of an answer.
  task automatic write_now(logic [7:0] offset, logic [31:0] data, output bit error);
    logic [31:0] rdata;
    check(!reg_rsp_valid, "request placed in the cycle of an answer");
    reg_access(1'b1, offset, data, rdata, error, MASTER_APB, 1'b1);
  endtask

  // The same with i_lock high in the request cycle alone
  task automatic write_locked(logic [7:0] offset, logic [31:0] data, output bit error);
    fork
      begin
        i_lock = 1'b1;
        wait_cycles(1);
        i_lock = 1'b0;
      end
      write_now(offset, data, error);
    join
  endtask

  task automatic rd(logic [7:0] offset, output logic [31:0] data);
    bit error;
    reg_access(1'b0, offset, '0, data, error);
  endtask

  // Inputs change one time step after an edge, never at it
  task automatic wait_cycles(int n);
    repeat (n) begin
      @(posedge i_clk);
      #1;
    end
  endtask

  // Wait until cycle c has begun
  task automatic wait_until(longint c);
    while (cycle < c) begin
      @(posedge i_clk);
      #1;
    end
  endtask

  // Wait for cycle c exactly, which a directed case must not have passed
  task automatic wait_exact(longint c, string what);
    check(cycle <= c, $sformatf("%s: cycle %0d already past", what, c));
    wait_until(c);
  endtask

  // ===========================================================================
  // Jobs and batches
  // ===========================================================================
  typedef struct {
    int          kind;
    int          target;
    logic [31:0] mask;
    int          weight;
    int          timeout;
    bit          cont;
    bit          compare;
    bit          barrier;
    bit          stop_on_fail;
    logic [31:0] raw_ctrl;
    bit          use_raw;
  } job_cfg_t;

  function automatic job_cfg_t job_march(int k, logic [31:0] mask, int weight, int timeout = 0,
                                         bit barrier = 1'b0, bit stop_on_fail = 1'b0);
    job_cfg_t c;
    c = '{default: 0};
    c.kind = KIND_MARCH;
    c.target = k;
    c.mask = mask;
    c.weight = weight;
    c.timeout = timeout;
    c.barrier = barrier;
    c.stop_on_fail = stop_on_fail;
    return c;
  endfunction

  function automatic job_cfg_t job_ict(int weight, int timeout = 0, bit barrier = 1'b0,
                                       bit stop_on_fail = 1'b0);
    job_cfg_t c;
    c = '{default: 0};
    c.kind = KIND_ICT;
    c.weight = weight;
    c.timeout = timeout;
    c.barrier = barrier;
    c.stop_on_fail = stop_on_fail;
    return c;
  endfunction

  function automatic job_cfg_t job_lbist(logic [31:0] mask, int weight, int timeout = 0,
                                         bit compare = 1'b1, bit cont = 1'b0,
                                         bit barrier = 1'b0, bit stop_on_fail = 1'b0);
    job_cfg_t c;
    c = '{default: 0};
    c.kind = KIND_LBIST;
    c.mask = mask;
    c.weight = weight;
    c.timeout = timeout;
    c.compare = compare;
    c.cont = cont;
    c.barrier = barrier;
    c.stop_on_fail = stop_on_fail;
    return c;
  endfunction

  function automatic job_cfg_t job_none();
    job_cfg_t c;
    c = '{default: 0};
    return c;
  endfunction

  task automatic write_job(int j, job_cfg_t c);
    logic [31:0] ctrl;
    ctrl = c.use_raw ? c.raw_ctrl
                     : job_ctrl_word(c.kind, c.target, c.cont, c.compare, c.barrier, c.stop_on_fail);
    wr_ok(SR_JOB_SEL, 32'(j));
    wr_ok(SR_JOB_CTRL, ctrl);
    wr_ok(SR_JOB_MASK, c.mask);
    wr_ok(SR_JOB_WEIGHT, 32'(c.weight));
    wr_ok(SR_JOB_TIMEOUT, 32'(c.timeout));
  endtask

  job_cfg_t tbl [SCHED_JOBS];

  // Writes every entry that the model does not hold by a lost charge
  task automatic do_write_table();
    for (int j = 0; j < SCHED_JOBS; j++) begin
      if (model.jobs[j].held) continue;
      write_job(j, tbl[j]);
    end
  endtask

  task automatic run_batch();
    bit error;
    wr(SR_CTRL, 32'h1 << CMD_RUN, error);
    check(!error, "RUN answered error");
  endtask

  function automatic bit batch_running();
    return model.batch_state == BS_RUNNING;
  endfunction

  // Waits for the model's batch end with polling reads of the live registers,
  // then for the done pulse
  task automatic do_wait_batch(string tag, int poll_pct);
    longint start;
    logic [31:0] d;
    start = cycle;
    while (batch_running()) begin
      if (cycle - start > BATCH_WATCHDOG) begin
        check(1'b0, $sformatf("%s: batch still running after %0d cycles", tag, BATCH_WATCHDOG));
        return;
      end
      if (chance(poll_pct)) begin
        unique case (rnd_range(0, 5))
          0: rd(SR_STATUS, d);
          1: rd(SR_LOAD, d);
          2: rd(SR_STATES_LO, d);
          3: rd(SR_STATES_HI, d);
          4: rd(SR_CYCLE, d);
          default: rd(SR_PEAK, d);
        endcase
      end else begin
        wait_cycles(rnd_range(1, 20));
      end
    end
    wait_cycles(2);
  endtask

  // Every register of every entry and of the batch, compared by the model
  task automatic do_read_back();
    logic [31:0] d;
    rd(SR_STATUS, d);
    rd(SR_COUNT_A, d);
    rd(SR_COUNT_B, d);
    rd(SR_LOAD, d);
    rd(SR_PEAK, d);
    rd(SR_CYCLE, d);
    rd(SR_STATES_LO, d);
    rd(SR_STATES_HI, d);
    rd(SR_BUDGET, d);
    rd(SR_STAGGER, d);
    rd(SR_STOP_TIMEOUT, d);
    for (int j = 0; j < SCHED_JOBS; j++) begin
      wr_ok(SR_JOB_SEL, 32'(j));
      rd(SR_JOB_STATE, d);
      rd(SR_JOB_START, d);
      rd(SR_JOB_END, d);
      rd(SR_JOB_CTRL, d);
      rd(SR_JOB_MASK, d);
      rd(SR_JOB_WEIGHT, d);
      rd(SR_JOB_TIMEOUT, d);
    end
  endtask

  // The table, batch and read-back steps run in one process, so each is
  // elaborated once however many tests call it
  typedef enum int {
    BC_WRITE_TABLE,
    BC_WAIT,
    BC_READ_BACK,
    BC_BATCH
  } bench_cmd_e;

  typedef struct {
    bench_cmd_e cmd;
    string      tag;
    int         poll_pct;
  } bench_op_t;

  bench_op_t bench_ops [$];
  int        bench_issued;
  int        bench_done;
  event      bench_kick;
  event      bench_finished;

  initial begin
    bench_op_t op;
    bench_issued = 0;
    bench_done   = 0;
    forever begin
      while (bench_ops.size() == 0) @(bench_kick);
      op = bench_ops.pop_front();
      if ((op.cmd == BC_WRITE_TABLE) || (op.cmd == BC_BATCH)) do_write_table();
      if (op.cmd == BC_BATCH) run_batch();
      if ((op.cmd == BC_WAIT) || (op.cmd == BC_BATCH)) do_wait_batch(op.tag, op.poll_pct);
      if ((op.cmd == BC_READ_BACK) || (op.cmd == BC_BATCH)) do_read_back();
      bench_done++;
      ->bench_finished;
    end
  end

  task automatic bench_step(bench_cmd_e cmd, string tag = "", int poll_pct = 30);
    bench_op_t op;
    int        id;
    op.cmd      = cmd;
    op.tag      = tag;
    op.poll_pct = poll_pct;
    bench_issued++;
    id = bench_issued;
    bench_ops.push_back(op);
    ->bench_kick;
    while (bench_done < id) @(bench_finished);
  endtask

  task automatic write_table();
    bench_step(BC_WRITE_TABLE);
  endtask

  task automatic wait_batch(string tag, int poll_pct = 30);
    bench_step(BC_WAIT, tag, poll_pct);
  endtask

  task automatic read_back();
    bench_step(BC_READ_BACK);
  endtask

  // Table, RUN, the batch to its end, every register read back
  task automatic batch(string tag, int poll_pct = 30);
    bench_step(BC_BATCH, tag, poll_pct);
  endtask

  // Result of job j in the model, after the batch
  function automatic int result_of(int j);
    return model.code_of(j);
  endfunction

  task automatic expect_result(int j, int code, string tag);
    check(model.code_of(j) == code, $sformatf("%s: job %0d ended %s, the case needs %s", tag, j,
          state_name(model.code_of(j)), state_name(code)));
  endtask

  function automatic longint take_cycle(int j);
    for (int i = model.takes.size() - 1; i >= 0; i--) begin
      if (model.takes[i].job == j) return model.takes[i].cycle;
    end
    return -1;
  endfunction

  // Waits for a take of job j in the current batch
  task automatic wait_take(int j, int limit = 20000);
    longint start;
    start = cycle;
    forever begin
      if (take_cycle(j) > model.run_cycle) return;
      if (cycle - start > limit) begin
        check(1'b0, $sformatf("job %0d not started within %0d cycles", j, limit));
        return;
      end
      wait_cycles(1);
    end
  endtask

  // ===========================================================================
  // Model hooks into the engine models
  // ===========================================================================
  function automatic void mb_plan(int k, int duration, eng_end_e result, int abort_delay = 2);
    unique case (k)
      0: u_mb0.push_plan(duration, result, abort_delay);
      1: u_mb1.push_plan(duration, result, abort_delay);
      2: u_mb2.push_plan(duration, result, abort_delay);
      default: u_mb3.push_plan(duration, result, abort_delay);
    endcase
  endfunction

  function automatic void mb_kill(int k);
    unique case (k)
      0: u_mb0.kill();
      1: u_mb1.kill();
      2: u_mb2.kill();
      default: u_mb3.kill();
    endcase
  endfunction

  function automatic void mb_stray(int k, eng_end_e result);
    unique case (k)
      0: u_mb0.stray_end(result);
      1: u_mb1.stray_end(result);
      2: u_mb2.stray_end(result);
      default: u_mb3.stray_end(result);
    endcase
  endfunction

  function automatic void mb_finish(int k, longint report_cycle, eng_end_e result);
    unique case (k)
      0: u_mb0.finish_at(report_cycle, result);
      1: u_mb1.finish_at(report_cycle, result);
      2: u_mb2.finish_at(report_cycle, result);
      default: u_mb3.finish_at(report_cycle, result);
    endcase
  endfunction

  function automatic bit mb_running(int k);
    unique case (k)
      0: return u_mb0.running;
      1: return u_mb1.running;
      2: return u_mb2.running;
      default: return u_mb3.running;
    endcase
  endfunction

  function automatic void clear_all_plans();
    u_mb0.clear_plans();
    u_mb1.clear_plans();
    u_mb2.clear_plans();
    u_mb3.clear_plans();
    u_ict.clear_plans();
    u_net.clear_plans();
  endfunction

  // Engine knobs: ready drop, durations, fail, never-answer shares
  function automatic void engine_knobs(int ready_drop, int dur_min, int dur_max, int fail_pct,
                                       int deaf_pct, int hang_pct);
    u_mb0.ready_drop_pct = ready_drop; u_mb0.dur_min = dur_min; u_mb0.dur_max = dur_max;
    u_mb1.ready_drop_pct = ready_drop; u_mb1.dur_min = dur_min; u_mb1.dur_max = dur_max;
    u_mb2.ready_drop_pct = ready_drop; u_mb2.dur_min = dur_min; u_mb2.dur_max = dur_max;
    u_mb3.ready_drop_pct = ready_drop; u_mb3.dur_min = dur_min; u_mb3.dur_max = dur_max;
    u_ict.ready_drop_pct = ready_drop; u_ict.dur_min = dur_min; u_ict.dur_max = dur_max;
    u_mb0.fail_pct = fail_pct; u_mb0.deaf_pct = deaf_pct; u_mb0.hang_pct = hang_pct;
    u_mb1.fail_pct = fail_pct; u_mb1.deaf_pct = deaf_pct; u_mb1.hang_pct = hang_pct;
    u_mb2.fail_pct = fail_pct; u_mb2.deaf_pct = deaf_pct; u_mb2.hang_pct = hang_pct;
    u_mb3.fail_pct = fail_pct; u_mb3.deaf_pct = deaf_pct; u_mb3.hang_pct = hang_pct;
    u_ict.fail_pct = fail_pct; u_ict.deaf_pct = deaf_pct; u_ict.hang_pct = hang_pct;
  endfunction

  function automatic void endpoint_knobs(int refuse_pct, int dur_min, int dur_max, int fail_pct,
                                         int deaf_pct, int hang_pct);
    u_net.ep_refuse_pct = refuse_pct;
    u_net.ep_dur_min    = dur_min;
    u_net.ep_dur_max    = dur_max;
    u_net.ep_fail_pct   = fail_pct;
    u_net.ep_deaf_pct   = deaf_pct;
    u_net.ep_hang_pct   = hang_pct;
  endfunction

  // Fixed delays everywhere, so that a directed case can place its events
  function automatic void exact_timing();
    engine_knobs(0, 20, 80, 0, 0, 0);
    endpoint_knobs(0, 20, 80, 0, 0, 0);
    u_mb0.recover_max = 0;
    u_mb1.recover_max = 0;
    u_mb2.recover_max = 0;
    u_mb3.recover_max = 0;
    u_ict.recover_max = 0;
    u_net.set_drain(0, 0);
    u_net.req_ready_pct  = 100;
    u_net.word_ready_pct = 100;
    u_net.other_pct      = 0;
    u_net.deliver_min    = 3;
    u_net.deliver_max    = 3;
    u_net.ring_min       = 2;
    u_net.ring_max       = 2;
  endfunction

  // Stops, by other means, every engine and endpoint whose job holds a lost
  // charge, as software must before RELEASE
  function automatic void kill_lost_engines();
    foreach (model.jobs[j]) begin
      if (!model.jobs[j].held) continue;
      unique case (model.kind_of(j))
        KIND_MARCH: mb_kill(model.target_of(j));
        KIND_ICT:   u_ict.kill();
        KIND_LBIST: for (int e = 0; e < NUM_EPS; e++) if (model.jobs[j].mask[e]) u_net.kill(e);
        default: ;
      endcase
    end
  endfunction

  task automatic reset_dut(int cycles = 3);
    @(posedge i_clk);
    #1;
    i_rst_n = 1'b0;
    repeat (cycles) @(posedge i_clk);
    #1;
    i_rst_n = 1'b1;
    budget_shadow  = '0;
    stagger_shadow = '0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================
  `include "kd_sched_tests.svh"
  `include "kd_sched_meet.svh"
  `include "kd_sched_rules.svh"

  // The tests are split over several processes, one of which runs the test
  // named, because the compile time of one process grows faster than its
  // length
  localparam int SIDE_PROCESSES = 5;

  event  side_start;
  int    side_done;
  int    side_missed;
  int    batches;

  initial begin
    @(side_start);
    case (test_name)
      "basic":             test_basic();
      "results":           test_results();
      "refuse":            test_refuse();
      "stagger":           test_stagger();
      "barrier":           test_barrier();
      "stop_on_fail":      test_stop_on_fail();
      "sof_abort_lock":    test_sof_abort_lock();
      "release_idle":      test_release_running(1'b0);
      "release_held":      test_release_running(1'b1);
      default: side_missed++;
    endcase
    side_done++;
  end

  initial begin
    @(side_start);
    case (test_name)
      "lost":              test_lost();
      "abort":             test_abort();
      "lock":              test_lock();
      "reset":             test_reset();
      "regs":              test_regs();
      default: side_missed++;
    endcase
    side_done++;
  end

  initial begin
    @(side_start);
    case (test_name)
      "meet":              test_meet();
      "fuse":              test_fuse();
      "random":            test_random(batches);
      default: side_missed++;
    endcase
    side_done++;
  end

  initial begin
    @(side_start);
    case (test_name)
      "meet_lock_end":     test_meet_lock_end();
      "meet_lock_write":   test_meet_lock_write();
      "meet_sof_take":     test_meet_sof_take();
      "meet_timeouts":     test_meet_timeouts();
      "meet_stop_wait":    test_meet_stop_wait();
      "meet_release_late": test_meet_release_late();
      "meet_answer":       test_meet_answer();
      default: side_missed++;
    endcase
    side_done++;
  end

  initial begin
    @(side_start);
    case (test_name)
      "stop_timeout":      test_stop_timeout();
      "stop_time":         test_stop_time();
      "run_release":       test_run_release();
      "engine_flags":      test_engine_flags();
      "first_cycle":       test_first_cycle();
      default: side_missed++;
    endcase
    side_done++;
  end

  task automatic report(string name, int err_mark);
    if (model.ambiguous != 0) begin
      $display("INFO sched-%s: %0d model events at an unstated order, first: %s", name,
               model.ambiguous, model.ambiguous_notes[0]);
    end
    if (errors == err_mark) $display("PASS sched-%s", name);
    else $display("FAIL sched-%s (%0d errors)", name, errors - err_mark);
    if (job_batch_errors == 0) $display("PASS sched-%s-job-batch", name);
    else $display("FAIL sched-%s-job-batch (%0d reads)", name, job_batch_errors);
  endtask

  initial begin
    int unsigned seed;
    int          err_mark;
    errors         = 0;
    reset_seen     = 1'b0;
    mismatches     = 0;
    job_batch_errors = 0;
    cycle          = 0;
    max_cycles     = 64'd400_000_000;
    i_lock         = 1'b0;
    i_rst_n        = 1'b0;
    reset_alone    = 1'b0;
    port_record    = 1'b0;
    fuse_busy      = 1'b0;
    takes_seen     = 0;
    ends_seen      = 0;
    trace          = $test$plusargs("TRACE");
    budget_shadow  = '0;
    stagger_shadow = '0;
    monitor_peak   = 0;
    monitor_cycles = 0;
    have_start     = 1'b0;
    starts_seen    = 0;
    model          = new();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BATCHES=%d", batches)) batches = 40;
    void'($value$plusargs("MAXCYC=%d", max_cycles));
    $display("kd_sched_tb: test %s seed %0d", test_name, seed);
    seed_rng(seed);
    reset_dut();
    err_mark = 0;

    ->side_start;
    wait (side_done == SIDE_PROCESSES);
    if (side_missed != SIDE_PROCESSES - 1) $fatal(1, "unknown test %s", test_name);

    wait_cycles(4);
    errors += u_net.errors + u_bfm.errors + u_mb0.errors + u_mb1.errors + u_mb2.errors
              + u_mb3.errors + u_ict.errors;
    if (monitor_cycles == 0) check(1'b0, "budget monitor never ran");
    $display("INFO sched-%s.%0d: %0d batches, %0d starts, %0d ends, monitor peak %0d, %0d cycles",
             test_name, seed, model.batches, model.takes.size(), model.ends.size(), monitor_peak, cycle);
    begin
      int counts [16];
      foreach (counts[c]) counts[c] = 0;
      foreach (model.ends[i]) counts[model.ends[i].result]++;
      $display("INFO sched-%s.%0d: results passed %0d failed %0d aborted %0d error %0d timed out %0d lost %0d skipped %0d",
               test_name, seed, counts[JS_PASSED], counts[JS_FAILED], counts[JS_ABORTED],
               counts[JS_ERROR], counts[JS_TIMED_OUT], counts[JS_LOST], counts[JS_SKIPPED]);
    end
    report($sformatf("%s.%0d", test_name, seed), err_mark);
    if ((errors != 0) || (job_batch_errors != 0)) begin
      $fatal(1, "FAIL: %s, %0d errors, %0d batch number reads", test_name, errors, job_batch_errors);
    end
    $display("kd_sched_tb: %s done, %0d cycles", test_name, cycle);
    $finish;
  end

endmodule
