// =============================================================================
// kd_sched_ref_pkg.sv : reference model of the BIST scheduler
// =============================================================================

package kd_sched_ref_pkg;

  import kd_pkg::*;

  // ===========================================================================
  // Registers
  // ===========================================================================
  localparam logic [7:0] SR_CTRL        = 8'h00;
  localparam logic [7:0] SR_STATUS      = 8'h04;
  localparam logic [7:0] SR_COUNT_A     = 8'h08;
  localparam logic [7:0] SR_COUNT_B     = 8'h0C;
  localparam logic [7:0] SR_BUDGET      = 8'h10;
  localparam logic [7:0] SR_STAGGER     = 8'h14;
  localparam logic [7:0] SR_LOAD        = 8'h18;
  localparam logic [7:0] SR_PEAK        = 8'h1C;
  localparam logic [7:0] SR_CYCLE       = 8'h20;
  localparam logic [7:0] SR_STATES_LO   = 8'h24;
  localparam logic [7:0] SR_STATES_HI   = 8'h28;
  localparam logic [7:0] SR_JOB_SEL     = 8'h30;
  localparam logic [7:0] SR_JOB_CTRL    = 8'h34;
  localparam logic [7:0] SR_JOB_MASK    = 8'h38;
  localparam logic [7:0] SR_JOB_WEIGHT  = 8'h3C;
  localparam logic [7:0] SR_JOB_TIMEOUT = 8'h40;
  localparam logic [7:0] SR_JOB_STATE   = 8'h44;
  localparam logic [7:0] SR_JOB_START   = 8'h48;
  localparam logic [7:0] SR_JOB_END     = 8'h4C;
  localparam logic [7:0] SR_STOP_TIMEOUT = 8'h50;

  localparam int CMD_RUN     = 0;
  localparam int CMD_ABORT   = 1;
  localparam int CMD_RELEASE = 2;

  // JOB_CTRL fields
  localparam int          JC_KIND_LSB    = 0;
  localparam int          JC_TARGET_LSB  = 4;
  localparam int          JC_CONTINUE    = 8;
  localparam int          JC_COMPARE     = 9;
  localparam int          JC_BARRIER     = 12;
  localparam int          JC_STOP_ON_FAIL = 13;
  localparam logic [31:0] JC_FIELDS      = 32'h0000_3337;

  // Job kinds
  localparam int KIND_NONE  = 0;
  localparam int KIND_MARCH = 1;
  localparam int KIND_ICT   = 2;
  localparam int KIND_LBIST = 3;

  // Job state codes
  localparam int JS_EMPTY     = 0;
  localparam int JS_IDLE      = 1;
  localparam int JS_PENDING   = 2;
  localparam int JS_RUNNING   = 3;
  localparam int JS_STOPPING  = 4;
  localparam int JS_PASSED    = 8;
  localparam int JS_FAILED    = 9;
  localparam int JS_ABORTED   = 10;
  localparam int JS_ERROR     = 11;
  localparam int JS_TIMED_OUT = 12;
  localparam int JS_LOST      = 13;
  localparam int JS_SKIPPED   = 14;
  localparam int JS_REFUSED   = 15;

  // Batch states
  localparam int BS_IDLE    = 0;
  localparam int BS_RUNNING = 1;
  localparam int BS_DONE    = 2;
  localparam int BS_ABORTED = 3;

  // STATUS bits
  localparam int ST_STOPPED_BIT = 2;
  localparam int ST_ERROR_BIT   = 3;
  localparam int ST_HELD_BIT    = 4;
  localparam int ST_BATCH_LSB   = 8;

  // Timing and sizes
  localparam int PICK_DELAY  = 2;
  localparam int MIN_SPACING = 3;
  localparam int STAGGER_MAX = 1023;
  localparam int START_LEN   = 4;
  localparam int STOP_LEN    = 2;
  localparam int READ_LEN    = 1;
  localparam int STOP_TIMEOUT_RESET = 4096;

  // READ tag
  localparam int TAG_STOP_BIT  = 4;
  localparam int TAG_BATCH_LSB = 8;

  function automatic string state_name(int code);
    case (code)
      JS_EMPTY:     return "EMPTY";
      JS_IDLE:      return "IDLE";
      JS_PENDING:   return "PENDING";
      JS_RUNNING:   return "RUNNING";
      JS_STOPPING:  return "STOPPING";
      JS_PASSED:    return "PASSED";
      JS_FAILED:    return "FAILED";
      JS_ABORTED:   return "ABORTED";
      JS_ERROR:     return "ERROR";
      JS_TIMED_OUT: return "TIMED_OUT";
      JS_LOST:      return "LOST";
      JS_SKIPPED:   return "SKIPPED";
      JS_REFUSED:   return "REFUSED";
      default:      return $sformatf("code%0d", code);
    endcase
  endfunction

  function automatic logic [31:0] job_ctrl_word(int kind, int target = 0, bit cont = 1'b0,
                                                bit compare = 1'b0, bit barrier = 1'b0,
                                                bit stop_on_fail = 1'b0);
    logic [31:0] w;
    w = '0;
    w[JC_KIND_LSB+:3]   = 3'(kind);
    w[JC_TARGET_LSB+:2] = 2'(target);
    w[JC_CONTINUE]      = cont;
    w[JC_COMPARE]       = compare;
    w[JC_BARRIER]       = barrier;
    w[JC_STOP_ON_FAIL]  = stop_on_fail;
    return w;
  endfunction

  // ===========================================================================
  // Port values of one cycle
  // ===========================================================================
  typedef struct {
    longint                      cycle;
    bit                          rst_n;
    bit                          lock;
    bit                          reg_valid;
    reg_req_t                    reg_req;
    logic [NUM_MBIST-1:0]        mb_ready;
    logic [NUM_MBIST-1:0]        mb_end;
    eng_end_e                    mb_result [NUM_MBIST];
    bit                          ict_ready;
    bit                          ict_end;
    eng_end_e                    ict_result;
    bit                          fuse_busy;
    bit                          net_req_ready;
    bit                          net_ready;
    bit                          ans_valid;
    logic [EP_ID_W-1:0]          ans_ep;
    logic [FLIT_W-1:0]           ans_tag;
    logic [LB_ST_W-1:0]          ans_lb;
  } sched_in_t;

  typedef struct {
    bit                          reg_rsp_valid;
    reg_rsp_t                    reg_rsp;
    logic [NUM_MBIST-1:0]        mb_start_valid;
    logic [COLLARS_PER_MBIST-1:0] mb_mem_sel;
    logic [NUM_MBIST-1:0]        mb_abort;
    logic [NUM_MBIST-1:0]        mb_own;
    bit                          ict_start_valid;
    bit                          ict_abort;
    bit                          ict_own;
    bit                          fuse_prog_block;
    bit                          net_run;
    bit                          net_req_valid;
    pkt_req_t                    net_req;
    bit                          net_valid;
    logic [FLIT_W-1:0]           net_data;
    bit                          net_last;
    bit                          irq_done;
    bit                          irq_error;
  } sched_out_t;

  // ===========================================================================
  // Job entry and events
  // ===========================================================================
  typedef struct {
    logic [31:0] ctrl;
    logic [31:0] mask;
    logic [15:0] weight;
    logic [31:0] timeout;
    int          state;
    bit          held;
    logic [31:0] start_bc;
    logic [31:0] end_bc;
    logic [7:0]  batch;
    longint      take;
    bit          stop_by_abort;
    bit          reached;
    longint      reach;
    bit          stop_wait;
    logic [31:0] pending;
    int          worst;
  } job_t;

  typedef struct {
    int     job;
    longint cycle;
    int     kind;
    int     target;
    int     weight;
  } take_ev_t;

  typedef struct {
    int     job;
    longint cycle;
    int     result;
  } end_ev_t;

  typedef enum int {
    BLD_IDLE,
    BLD_CFG_REQ,
    BLD_CFG_PAY,
    BLD_RD_REQ,
    BLD_RD_PAY
  } builder_e;

  // Outcome ranks of an answering endpoint, worst wins
  localparam int OUT_PASS  = 0;
  localparam int OUT_FAIL  = 1;
  localparam int OUT_ABORT = 2;
  localparam int OUT_ERROR = 3;

  function automatic int lb_outcome(logic [LB_ST_W-1:0] lb, bit compare);
    if (lb[LB_ST_REFUSED_BIT] || lb[LB_ST_BUSY_BIT]) return OUT_ERROR;
    if (lb[LB_ST_ABORTED_BIT]) return OUT_ABORT;
    if (lb[LB_ST_DONE_BIT] && compare && !lb[LB_ST_PASS_BIT]) return OUT_FAIL;
    if (lb[LB_ST_DONE_BIT]) return OUT_PASS;
    return OUT_ERROR;
  endfunction

  // ===========================================================================
  // Scheduler model, one step a cycle
  // ===========================================================================
  class kd_sched_ref;

    job_t         jobs [SCHED_JOBS];
    int           batch_state;
    logic [7:0]   batch_no;
    logic [31:0]  cycle_count;
    logic [15:0]  peak;
    logic [15:0]  budget;
    logic [9:0]   stagger;
    logic [31:0]  stop_timeout;
    logic [3:0]   job_sel [NUM_MASTERS];
    bit           stopped_on_fail;
    bit           job_error;
    bit           abort_seen;
    bit           have_take;
    longint       last_take;

    // Admission pipeline and the offered start
    logic [SCHED_JOBS-1:0] eligible_r;
    bit           offer_valid;
    int           offer_job;

    // Packet builder
    builder_e     bld;
    int           bld_job;
    bit           bld_stop;
    int           bld_word;
    bit           bld_cut;

    // Output flops
    bit                   rsp_valid_r;
    reg_rsp_t             rsp_r;
    logic [NUM_MBIST-1:0] mb_abort_r;
    bit                   ict_abort_r;
    bit                   net_run_r;
    bit                   irq_done_r;
    bit                   irq_error_r;

    // Registered sink tap
    bit                 ans_valid_r;
    logic [EP_ID_W-1:0] ans_ep_r;
    logic [FLIT_W-1:0]  ans_tag_r;
    logic [LB_ST_W-1:0] ans_lb_r;

    // Observations for the bench
    longint   now;
    longint   run_cycle;
    take_ev_t takes [$];
    end_ev_t  ends [$];
    int       batches;
    int       ambiguous;
    string    ambiguous_notes [$];

    function new();
      now = 0;
      reset();
    endfunction

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------
    function void reset();
      foreach (jobs[j]) begin
        jobs[j]         = '{default: 0};
        jobs[j].state   = JS_IDLE;
        jobs[j].ctrl    = '0;
        jobs[j].mask    = '0;
        jobs[j].pending = '0;
      end
      batch_state     = BS_IDLE;
      batch_no        = '0;
      cycle_count     = '0;
      peak            = '0;
      budget          = '0;
      stagger         = '0;
      stop_timeout    = 32'(STOP_TIMEOUT_RESET);
      foreach (job_sel[m]) job_sel[m] = '0;
      stopped_on_fail = 1'b0;
      job_error       = 1'b0;
      abort_seen      = 1'b0;
      have_take       = 1'b0;
      last_take       = 0;
      eligible_r      = '0;
      offer_valid     = 1'b0;
      offer_job       = 0;
      bld             = BLD_IDLE;
      bld_job         = 0;
      bld_stop        = 1'b0;
      bld_word        = 0;
      bld_cut         = 1'b0;
      rsp_valid_r     = 1'b0;
      rsp_r           = '0;
      mb_abort_r      = '0;
      ict_abort_r     = 1'b0;
      net_run_r       = 1'b0;
      irq_done_r      = 1'b0;
      irq_error_r     = 1'b0;
      ans_valid_r     = 1'b0;
      ans_ep_r        = '0;
      ans_tag_r       = '0;
      ans_lb_r        = '0;
    endfunction

    // -------------------------------------------------------------------------
    // Entry views
    // -------------------------------------------------------------------------
    function int kind_of(int j);
      return int'(jobs[j].ctrl[JC_KIND_LSB+:3]);
    endfunction

    function int target_of(int j);
      return int'(jobs[j].ctrl[JC_TARGET_LSB+:2]);
    endfunction

    function int code_of(int j);
      return (kind_of(j) == KIND_NONE) ? JS_EMPTY : jobs[j].state;
    endfunction

    function bit active(int j);
      return (jobs[j].state == JS_RUNNING) || (jobs[j].state == JS_STOPPING);
    endfunction

    function bit charged(int j);
      return active(j) || jobs[j].held;
    endfunction

    function int load();
      int sum = 0;
      foreach (jobs[j]) if (charged(j)) sum += int'(jobs[j].weight);
      return sum;
    endfunction

    function bit any_held();
      foreach (jobs[j]) if (jobs[j].held) return 1'b1;
      return 1'b0;
    endfunction

    function bit engine_free(int j);
      foreach (jobs[i]) begin
        if ((i == j) || !charged(i) || (kind_of(i) != kind_of(j))) continue;
        unique case (kind_of(j))
          KIND_MARCH: if (target_of(i) == target_of(j)) return 1'b0;
          KIND_ICT:   return 1'b0;
          KIND_LBIST: if ((jobs[i].mask & jobs[j].mask) != '0) return 1'b0;
          default: ;
        endcase
      end
      return 1'b1;
    endfunction

    function bit barrier_clear(int j, bit pending_only);
      if (!jobs[j].ctrl[JC_BARRIER]) return 1'b1;
      for (int i = 0; i < j; i++) begin
        if (code_of(i) == JS_PENDING) return 1'b0;
        if (!pending_only && active(i)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit fits(int j);
      return (17'(load()) + 17'(jobs[j].weight)) <= 17'(budget);
    endfunction

    // Second timeout: the job's own timeout, or STOP_TIMEOUT when that is zero
    function longint second_timeout(int j);
      return (jobs[j].timeout != 0) ? longint'(jobs[j].timeout) : longint'(stop_timeout);
    endfunction

    function bit stop_waiting();
      foreach (jobs[j]) if (jobs[j].stop_wait) return 1'b1;
      return 1'b0;
    endfunction

    function bit batch_open();
      return (batch_state == BS_RUNNING) && !abort_seen && !stopped_on_fail;
    endfunction

    // Holder of an engine: the active or lost job on it
    function int holder(int kind, int target);
      foreach (jobs[j]) begin
        if ((kind_of(j) == kind) && charged(j) && ((kind != KIND_MARCH) || (target_of(j) == target))) begin
          return j;
        end
      end
      return -1;
    endfunction

    function logic [31:0] tag_word(int j, bit stop);
      logic [31:0] t;
      t = '0;
      t[SCHED_TAG_BIT]          = 1'b1;
      t[TAG_BATCH_LSB+:8]       = jobs[j].batch;
      t[TAG_STOP_BIT]           = stop;
      t[SCHED_JOB_W-1:0]        = SCHED_JOB_W'(j);
      return t;
    endfunction

    function logic [31:0] payload(int j, bit stop, int word);
      logic [31:0] ctrl;
      if (stop) return (word == 0) ? 32'(EP_REG_LB_CTRL) : 32'h8;
      ctrl = jobs[j].ctrl[JC_CONTINUE] ? 32'h2 : 32'h1;
      if (jobs[j].ctrl[JC_COMPARE]) ctrl |= 32'h4;
      unique case (word)
        0: return 32'(EP_REG_CTRL);
        1: return 32'h1;
        2: return 32'(EP_REG_LB_CTRL);
        default: return ctrl;
      endcase
    endfunction

    function pkt_req_t request(int j, bit read, bit stop);
      pkt_req_t r;
      r                = '0;
      r.spec.dest_mode = DEST_MASK;
      r.spec.ptype_sel = read ? PSEL_READ : PSEL_CONFIG;
      r.length         = read ? PKT_LEN_W'(READ_LEN) : (stop ? PKT_LEN_W'(STOP_LEN)
                                                             : PKT_LEN_W'(START_LEN));
      r.mask           = jobs[j].mask;
      return r;
    endfunction

    function int packet_length();
      if ((bld == BLD_RD_REQ) || (bld == BLD_RD_PAY)) return READ_LEN;
      return bld_stop ? STOP_LEN : START_LEN;
    endfunction

    function void note(string what);
      ambiguous++;
      if (ambiguous_notes.size() < 20) ambiguous_notes.push_back($sformatf("cycle %0d: %s", now, what));
    endfunction

    // -------------------------------------------------------------------------
    // Outputs of the current cycle
    // -------------------------------------------------------------------------
    function sched_out_t outputs(bit lock);
      sched_out_t o;
      o = '{default: 0};
      o.reg_rsp_valid = rsp_valid_r;
      o.reg_rsp       = rsp_r;
      o.mb_abort      = mb_abort_r;
      o.ict_abort     = ict_abort_r;
      o.net_run       = net_run_r;
      o.irq_done      = irq_done_r;
      o.irq_error     = irq_error_r;

      // Start requests
      if (offer_valid && !lock) begin
        unique case (kind_of(offer_job))
          KIND_MARCH: begin
            o.mb_start_valid[target_of(offer_job)] = 1'b1;
            o.mb_mem_sel = jobs[offer_job].mask;
          end
          KIND_ICT: o.ict_start_valid = 1'b1;
          default: ;
        endcase
      end

      // Packet builder
      unique case (bld)
        BLD_CFG_REQ: begin
          o.net_req_valid = !lock;
          o.net_req       = request(bld_job, 1'b0, bld_stop);
        end
        BLD_CFG_PAY: begin
          o.net_valid = 1'b1;
          o.net_data  = payload(bld_job, bld_stop, bld_word);
          o.net_last  = bld_word == packet_length() - 1;
        end
        BLD_RD_REQ: begin
          o.net_req_valid = !lock;
          o.net_req       = request(bld_job, 1'b1, bld_stop);
        end
        BLD_RD_PAY: begin
          o.net_valid = 1'b1;
          o.net_data  = tag_word(bld_job, bld_stop);
          o.net_last  = 1'b1;
        end
        default: ;
      endcase

      // Ownership
      if (batch_state == BS_RUNNING) begin
        foreach (jobs[j]) begin
          if (jobs[j].state == JS_REFUSED) continue;
          if (kind_of(j) == KIND_MARCH) o.mb_own[target_of(j)] = 1'b1;
          if (kind_of(j) == KIND_ICT) o.ict_own = 1'b1;
        end
      end
      o.fuse_prog_block = |o.mb_own;
      return o;
    endfunction

    // -------------------------------------------------------------------------
    // Register read of the current cycle
    // -------------------------------------------------------------------------
    function bit read_reg(logic [7:0] offset, int master, output logic [31:0] data);
      int sel;
      int counts [16];
      sel  = job_sel[master];
      data = '0;
      foreach (counts[c]) counts[c] = 0;
      foreach (jobs[j]) counts[code_of(j)]++;
      unique case (offset)
        SR_STATUS: begin
          data[1:0]                = 2'(batch_state);
          data[ST_STOPPED_BIT]     = stopped_on_fail;
          data[ST_ERROR_BIT]       = job_error;
          data[ST_HELD_BIT]        = any_held();
          data[ST_BATCH_LSB+:8]    = batch_no;
        end
        SR_COUNT_A: data = {3'b0, 5'(counts[JS_ERROR]), 3'b0, 5'(counts[JS_ABORTED]),
                            3'b0, 5'(counts[JS_FAILED]), 3'b0, 5'(counts[JS_PASSED])};
        SR_COUNT_B: data = {3'b0, 5'(counts[JS_REFUSED]), 3'b0, 5'(counts[JS_SKIPPED]),
                            3'b0, 5'(counts[JS_LOST]), 3'b0, 5'(counts[JS_TIMED_OUT])};
        SR_BUDGET:  data = 32'(budget);
        SR_STAGGER: data = 32'(stagger);
        SR_LOAD:    data = 32'(16'(load()));
        SR_PEAK:    data = 32'(peak);
        SR_CYCLE:   data = cycle_count;
        SR_STATES_LO: for (int j = 0; j < 8; j++) data[4*j+:4] = 4'(code_of(j));
        SR_STATES_HI: for (int j = 8; j < 16; j++) data[4*(j-8)+:4] = 4'(code_of(j));
        SR_JOB_SEL:     data = 32'(job_sel[master]);
        SR_JOB_CTRL:    data = jobs[sel].ctrl;
        SR_JOB_MASK:    data = jobs[sel].mask;
        SR_JOB_WEIGHT:  data = 32'(jobs[sel].weight);
        SR_JOB_TIMEOUT: data = jobs[sel].timeout;
        SR_JOB_STATE: begin
          data[3:0]  = 4'(code_of(sel));
          data[4]    = jobs[sel].held;
          data[15:8] = jobs[sel].batch;
        end
        SR_JOB_START: data = jobs[sel].start_bc;
        SR_JOB_END:   data = jobs[sel].end_bc;
        SR_STOP_TIMEOUT: data = stop_timeout;
        default: return 1'b0;
      endcase
      return 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // One cycle: the ports of cycle now, then the edge that ends it
    // -------------------------------------------------------------------------
    function void step(sched_in_t in);
      bit          lock;
      int          ld;
      bit          end_now [SCHED_JOBS];
      int          end_result [SCHED_JOBS];
      bit          release_now [SCHED_JOBS];
      bit          lost_now [SCHED_JOBS];
      bit          stop_now [SCHED_JOBS];
      bit          stop_abort [SCHED_JOBS];
      logic [31:0] pending_clear [SCHED_JOBS];
      int          outcome_now [SCHED_JOBS];
      bit          run_acc;
      bit          abort_acc;
      bit          release_acc;
      bit          rsp_error;
      logic [31:0] rsp_data;
      int          take_job;
      bit          sof_fail;
      bit          batch_end;
      bit          skipped_at_end;
      bit          issue;
      int          pick;
      logic [SCHED_JOBS-1:0] eligible_next;
      bit          error_event;
      logic [NUM_MBIST-1:0] mb_abort_next;
      bit          ict_abort_next;
      int          master;
      logic [7:0]  offset;
      logic [31:0] wdata;
      int          sel;
      bit          held_before [SCHED_JOBS];

      now = in.cycle;
      if (!in.rst_n) begin
        reset();
        return;
      end
      lock = in.lock;
      ld   = load();
      foreach (jobs[j]) held_before[j] = jobs[j].held;
      foreach (jobs[j]) begin
        end_now[j]       = 1'b0;
        end_result[j]    = 0;
        release_now[j]   = 1'b0;
        lost_now[j]      = 1'b0;
        stop_now[j]      = 1'b0;
        stop_abort[j]    = 1'b0;
        pending_clear[j] = '0;
        outcome_now[j]   = -1;
      end
      run_acc        = 1'b0;
      abort_acc      = 1'b0;
      release_acc    = 1'b0;
      take_job       = -1;
      sof_fail       = 1'b0;
      batch_end      = 1'b0;
      skipped_at_end = 1'b0;
      issue          = 1'b0;
      error_event    = 1'b0;
      mb_abort_next  = '0;
      ict_abort_next = 1'b0;

      // -----------------------------------------------------------------------
      // Register request
      // -----------------------------------------------------------------------
      rsp_error = 1'b0;
      rsp_data  = '0;
      master    = int'(in.reg_req.master);
      offset    = in.reg_req.addr[7:0];
      wdata     = in.reg_req.wdata;
      if (in.reg_valid) begin
        if (master >= NUM_MASTERS) begin
          rsp_error = 1'b1;
        end else if (!in.reg_req.write) begin
          if (offset == SR_CTRL) rsp_error = 1'b1;
          else rsp_error = !read_reg(offset, master, rsp_data);
        end else begin
          sel = job_sel[master];
          unique case (offset)
            SR_CTRL: begin
              if ((wdata[31:3] != '0) || (wdata[CMD_RUN] && wdata[CMD_ABORT])
                  || (wdata[CMD_RUN] && ((batch_state == BS_RUNNING) || lock))) begin
                rsp_error = 1'b1;
              end else begin
                run_acc     = wdata[CMD_RUN];
                abort_acc   = wdata[CMD_ABORT] && (batch_state == BS_RUNNING);
                release_acc = wdata[CMD_RELEASE];
              end
            end
            SR_BUDGET: begin
              if ((batch_state == BS_RUNNING) || (wdata[31:16] != '0) || (int'(wdata) < ld)) begin
                rsp_error = 1'b1;
              end else begin
                budget = wdata[15:0];
              end
            end
            SR_STAGGER: begin
              if ((batch_state == BS_RUNNING) || (wdata[31:10] != '0)) rsp_error = 1'b1;
              else stagger = wdata[9:0];
            end
            SR_STOP_TIMEOUT: begin
              if ((batch_state == BS_RUNNING) || (wdata == '0)) rsp_error = 1'b1;
              else stop_timeout = wdata;
            end
            SR_JOB_SEL: begin
              if (wdata[31:4] != '0) rsp_error = 1'b1;
              else job_sel[master] = wdata[3:0];
            end
            SR_JOB_CTRL, SR_JOB_MASK, SR_JOB_WEIGHT, SR_JOB_TIMEOUT: begin
              if ((batch_state == BS_RUNNING) || jobs[sel].held
                  || ((offset == SR_JOB_CTRL) && ((wdata & ~JC_FIELDS) != '0))
                  || ((offset == SR_JOB_WEIGHT) && (wdata[31:16] != '0))) begin
                rsp_error = 1'b1;
              end else begin
                unique case (offset)
                  SR_JOB_CTRL:   jobs[sel].ctrl    = wdata;
                  SR_JOB_MASK:   jobs[sel].mask    = wdata;
                  SR_JOB_WEIGHT: jobs[sel].weight  = wdata[15:0];
                  default:       jobs[sel].timeout = wdata;
                endcase
                jobs[sel].state    = JS_IDLE;
                jobs[sel].start_bc = '0;
                jobs[sel].end_bc   = '0;
              end
            end
            default: rsp_error = 1'b1;
          endcase
        end
      end

      // -----------------------------------------------------------------------
      // Start taken
      // -----------------------------------------------------------------------
      if (offer_valid && !lock) begin
        unique case (kind_of(offer_job))
          KIND_MARCH: if (in.mb_ready[target_of(offer_job)]) take_job = offer_job;
          KIND_ICT:   if (in.ict_ready) take_job = offer_job;
          KIND_LBIST: if ((bld == BLD_CFG_REQ) && !bld_stop && in.net_req_ready) take_job = offer_job;
          default: ;
        endcase
      end

      // -----------------------------------------------------------------------
      // End reports
      // -----------------------------------------------------------------------
      for (int k = 0; k < NUM_MBIST; k++) begin
        if (in.mb_end[k]) engine_report(holder(KIND_MARCH, k), in.mb_result[k], end_now,
                                        end_result, release_now);
      end
      if (in.ict_end) engine_report(holder(KIND_ICT, 0), in.ict_result, end_now, end_result,
                                    release_now);

      // Answer registered in the cycle before
      if (ans_valid_r) begin
        int j;
        j = int'(ans_tag_r[SCHED_JOB_W-1:0]);
        if ((kind_of(j) == KIND_LBIST) && charged(j) && (jobs[j].batch == ans_tag_r[TAG_BATCH_LSB+:8])
            && jobs[j].mask[ans_ep_r] && jobs[j].pending[ans_ep_r]) begin
          pending_clear[j][ans_ep_r] = 1'b1;
          outcome_now[j] = lb_outcome(ans_lb_r, jobs[j].ctrl[JC_COMPARE]);
          if ((jobs[j].pending & ~pending_clear[j]) == '0) begin
            if (jobs[j].held) begin
              release_now[j] = 1'b1;
            end else begin
              int worst;
              worst         = (outcome_now[j] > jobs[j].worst) ? outcome_now[j] : jobs[j].worst;
              end_now[j]    = 1'b1;
              if (jobs[j].state == JS_STOPPING) begin
                end_result[j] = jobs[j].stop_by_abort ? JS_ABORTED : JS_TIMED_OUT;
              end else begin
                unique case (worst)
                  OUT_ERROR: end_result[j] = JS_ERROR;
                  OUT_ABORT: end_result[j] = JS_ABORTED;
                  OUT_FAIL:  end_result[j] = JS_FAILED;
                  default:   end_result[j] = JS_PASSED;
                endcase
              end
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Timeouts and lost jobs
      // -----------------------------------------------------------------------
      foreach (jobs[j]) begin
        if (end_now[j]) continue;
        if ((jobs[j].timeout != 0) && (jobs[j].state == JS_RUNNING)
            && (now == jobs[j].take + longint'(jobs[j].timeout))) begin
          stop_now[j] = 1'b1;
        end
        if ((jobs[j].state == JS_STOPPING) && jobs[j].reached
            && (now == jobs[j].reach + second_timeout(j))) begin
          lost_now[j] = 1'b1;
        end
      end

      // ABORT stops every running job and the one taken now. A job that
      // times out in the same cycle stops by its timeout.
      if (abort_acc) begin
        foreach (jobs[j]) begin
          if ((((jobs[j].state == JS_RUNNING) && !end_now[j]) || (j == take_job)) && !stop_now[j]) begin
            stop_now[j]   = 1'b1;
            stop_abort[j] = 1'b1;
          end
        end
      end

      // Lock ends every active job aborted
      if (lock) begin
        foreach (jobs[j]) begin
          stop_now[j] = 1'b0;
          lost_now[j] = 1'b0;
          if (active(j)) begin
            end_now[j]    = 1'b1;
            end_result[j] = JS_ABORTED;
          end
        end
      end

      // Results of the cycle
      foreach (jobs[j]) begin
        int result;
        result = lost_now[j] ? JS_LOST : (end_now[j] ? end_result[j] : -1);
        if ((result > 0) && jobs[j].ctrl[JC_STOP_ON_FAIL] && (result != JS_PASSED)) sof_fail = 1'b1;
        if ((result == JS_TIMED_OUT) || (result == JS_LOST)) error_event = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Batch end
      // -----------------------------------------------------------------------
      if ((batch_state == BS_RUNNING) && !lock && !offer_valid && (bld == BLD_IDLE)) begin
        batch_end = 1'b1;
        foreach (jobs[j]) begin
          if (active(j)) batch_end = 1'b0;
          if ((jobs[j].state == JS_PENDING) && fits(j) && engine_free(j) && barrier_clear(j, 1'b1)) begin
            batch_end = 1'b0;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Admission: second stage, then first stage
      // -----------------------------------------------------------------------
      pick = -1;
      for (int j = 0; j < SCHED_JOBS; j++) begin
        if (eligible_r[j]) begin
          pick = j;
          break;
        end
      end
      if ((pick >= 0) && !offer_valid && batch_open() && !lock && !abort_acc && !sof_fail
          && (!have_take || (now + 1 >= last_take + longint'(stagger)))) begin
        issue = 1'b1;
        if ((kind_of(pick) == KIND_LBIST) && (bld != BLD_IDLE)) begin
          note("LBIST start issued with the builder busy");
        end
      end

      eligible_next = '0;
      if (batch_open() && !(offer_valid && !lock)) begin
        foreach (jobs[j]) begin
          if ((jobs[j].state != JS_PENDING) || !fits(j) || !engine_free(j) || !barrier_clear(j, 1'b0)) begin
            continue;
          end
          if ((kind_of(j) == KIND_MARCH) && in.fuse_busy) continue;
          if ((kind_of(j) == KIND_LBIST) && ((bld != BLD_IDLE) || stop_waiting())) continue;
          eligible_next[j] = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Edge: apply everything
      // -----------------------------------------------------------------------
      // Packet builder
      unique case (bld)
        BLD_IDLE: begin
          if (issue && (kind_of(pick) == KIND_LBIST)) begin
            bld      = BLD_CFG_REQ;
            bld_job  = pick;
            bld_stop = 1'b0;
            bld_cut  = 1'b0;
          end else if (!lock) begin
            foreach (jobs[j]) begin
              if (jobs[j].stop_wait) begin
                bld            = BLD_CFG_REQ;
                bld_job        = j;
                bld_stop       = 1'b1;
                bld_cut        = 1'b0;
                jobs[j].stop_wait = 1'b0;
                break;
              end
            end
          end
        end
        BLD_CFG_REQ: begin
          if (lock) begin
            bld = BLD_IDLE;
          end else if (in.net_req_ready) begin
            bld      = BLD_CFG_PAY;
            bld_word = 0;
            if (bld_stop && (jobs[bld_job].state == JS_STOPPING) && !end_now[bld_job] && !jobs[bld_job].reached) begin
              jobs[bld_job].reached = 1'b1;
              jobs[bld_job].reach   = now;
            end
          end else if (!bld_stop && (abort_acc || sof_fail)) begin
            bld = BLD_IDLE;
          end
        end
        BLD_CFG_PAY: begin
          if (lock) bld_cut = 1'b1;
          if (in.net_ready) begin
            if (bld_word == packet_length() - 1) bld = bld_cut ? BLD_IDLE : BLD_RD_REQ;
            else bld_word++;
          end
        end
        BLD_RD_REQ: begin
          if (lock) bld = BLD_IDLE;
          else if (in.net_req_ready) bld = BLD_RD_PAY;
        end
        BLD_RD_PAY: begin
          if (in.net_ready) bld = BLD_IDLE;
        end
        default: ;
      endcase

      // Take
      if (take_job >= 0) begin
        take_ev_t ev;
        jobs[take_job].state    = JS_RUNNING;
        jobs[take_job].take     = now;
        jobs[take_job].start_bc = cycle_count;
        jobs[take_job].batch    = batch_no;
        jobs[take_job].reached  = 1'b0;
        jobs[take_job].worst    = OUT_PASS;
        jobs[take_job].pending  = (kind_of(take_job) == KIND_LBIST) ? jobs[take_job].mask : '0;
        jobs[take_job].stop_by_abort = 1'b0;
        have_take   = 1'b1;
        last_take   = now;
        offer_valid = 1'b0;
        ev.job    = take_job;
        ev.cycle  = now;
        ev.kind   = kind_of(take_job);
        ev.target = target_of(take_job);
        ev.weight = int'(jobs[take_job].weight);
        takes.push_back(ev);
      end

      // Answers, ends, releases
      foreach (jobs[j]) begin
        if (outcome_now[j] >= 0) begin
          jobs[j].pending &= ~pending_clear[j];
          if (outcome_now[j] > jobs[j].worst) jobs[j].worst = outcome_now[j];
        end
        if (release_now[j]) jobs[j].held = 1'b0;
        if (end_now[j] || lost_now[j]) begin
          end_ev_t ev;
          jobs[j].state     = lost_now[j] ? JS_LOST : end_result[j];
          jobs[j].end_bc    = cycle_count;
          jobs[j].stop_wait = 1'b0;
          if (lost_now[j]) jobs[j].held = 1'b1;
          ev.job    = j;
          ev.cycle  = now;
          ev.result = jobs[j].state;
          ends.push_back(ev);
        end
      end

      // Stops
      foreach (jobs[j]) begin
        if (!stop_now[j]) continue;
        jobs[j].state         = JS_STOPPING;
        jobs[j].stop_by_abort = stop_abort[j];
        jobs[j].reached       = 1'b0;
        unique case (kind_of(j))
          KIND_MARCH: begin
            mb_abort_next[target_of(j)] = 1'b1;
            jobs[j].reached = 1'b1;
            jobs[j].reach   = now + 1;
          end
          KIND_ICT: begin
            ict_abort_next  = 1'b1;
            jobs[j].reached = 1'b1;
            jobs[j].reach   = now + 1;
          end
          default: jobs[j].stop_wait = 1'b1;
        endcase
      end

      // Withdrawn offer, skipped jobs
      if ((abort_acc || sof_fail || lock) && offer_valid && (take_job < 0)) offer_valid = 1'b0;
      if (abort_acc || sof_fail || lock || batch_end) begin
        foreach (jobs[j]) begin
          if ((jobs[j].state == JS_PENDING) && (batch_state == BS_RUNNING)) begin
            end_ev_t ev;
            jobs[j].state  = JS_SKIPPED;
            jobs[j].end_bc = cycle_count;
            ev.job    = j;
            ev.cycle  = now;
            ev.result = JS_SKIPPED;
            ends.push_back(ev);
            if (batch_end) skipped_at_end = 1'b1;
          end
        end
      end
      if (skipped_at_end) error_event = 1'b1;
      if (sof_fail && (batch_state == BS_RUNNING)) stopped_on_fail = 1'b1;

      // Lock releases every charge and pending endpoint
      if (lock) begin
        foreach (jobs[j]) begin
          jobs[j].held      = 1'b0;
          jobs[j].pending   = '0;
          jobs[j].stop_wait = 1'b0;
        end
      end
      // Offer
      if (issue) begin
        offer_valid = 1'b1;
        offer_job   = pick;
      end

      // Counters and batch state
      if (batch_state == BS_RUNNING) begin
        if (ld > int'(peak)) peak = 16'(ld);
        if (cycle_count != '1) cycle_count++;
      end
      irq_done_r = 1'b0;
      if ((batch_state == BS_RUNNING) && (lock || batch_end)) begin
        batch_state = (lock || abort_seen || abort_acc) ? BS_ABORTED : BS_DONE;
        irq_done_r  = 1'b1;
        offer_valid = 1'b0;
      end
      if (abort_acc) abort_seen = 1'b1;
      if (error_event) job_error = 1'b1;
      irq_error_r = error_event;

      // RUN: an entry that held a charge in the RUN cycle stays out of the
      // batch, even when a late report or RELEASE frees it at this edge
      net_run_r = 1'b0;
      if (run_acc) begin
        batch_state     = BS_RUNNING;
        batch_no++;
        cycle_count     = '0;
        peak            = '0;
        stopped_on_fail = 1'b0;
        job_error       = 1'b0;
        abort_seen      = 1'b0;
        have_take       = 1'b0;
        net_run_r       = 1'b1;
        run_cycle       = now;
        batches++;
        foreach (jobs[j]) begin
          int kind;
          kind = kind_of(j);
          if ((kind == KIND_NONE) || held_before[j]) continue;
          jobs[j].start_bc = '0;
          jobs[j].end_bc   = '0;
          if ((kind > KIND_LBIST) || ((kind != KIND_MARCH) && (target_of(j) != 0))
              || (jobs[j].weight > budget)
              || ((kind != KIND_ICT) && (jobs[j].mask == '0))) begin
            jobs[j].state = JS_REFUSED;
          end else begin
            jobs[j].state = JS_PENDING;
          end
        end
      end

      if (release_acc) foreach (jobs[j]) jobs[j].held = 1'b0;

      eligible_r  = eligible_next;
      mb_abort_r  = mb_abort_next;
      ict_abort_r = ict_abort_next;
      rsp_valid_r = in.reg_valid;
      rsp_r.rdata = rsp_error ? '0 : rsp_data;
      rsp_r.error = rsp_error;
      ans_valid_r = in.ans_valid;
      ans_ep_r    = in.ans_ep;
      ans_tag_r   = in.ans_tag;
      ans_lb_r    = in.ans_lb;
    endfunction

    // An end report of an engine: ends its active job or releases a lost one
    function void engine_report(int j, eng_end_e result, ref bit end_now [SCHED_JOBS],
                                ref int end_result [SCHED_JOBS], ref bit release_now [SCHED_JOBS]);
      if (j < 0) return;
      if (jobs[j].held) begin
        release_now[j] = 1'b1;
        return;
      end
      end_now[j] = 1'b1;
      if (jobs[j].state == JS_STOPPING) begin
        end_result[j] = jobs[j].stop_by_abort ? JS_ABORTED : JS_TIMED_OUT;
      end else begin
        unique case (result)
          ENG_PASS: end_result[j] = JS_PASSED;
          ENG_FAIL: end_result[j] = JS_FAILED;
          default:  end_result[j] = JS_ABORTED;
        endcase
      end
    endfunction

  endclass

endpackage
