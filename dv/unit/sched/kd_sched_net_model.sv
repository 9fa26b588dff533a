// =============================================================================
// kd_sched_net_model.sv : root, logic BIST endpoints and sink tap
// =============================================================================

module kd_sched_net_model
  import kd_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_lock,
  input  longint               i_cycle,
  input  logic                 i_run,
  input  logic                 i_req_valid,
  output logic                 o_req_ready,
  input  pkt_req_t             i_req,
  input  logic                 i_valid,
  output logic                 o_ready,
  input  logic [FLIT_W-1:0]    i_data,
  input  logic                 i_last,
  output logic                 o_ans_valid,
  output logic [EP_ID_W-1:0]   o_ans_ep,
  output logic [FLIT_W-1:0]    o_ans_tag,
  output logic [FLIT_W-1:0]    o_ans_status,
  output logic [LB_ST_W-1:0]   o_ans_lb_status
);

  localparam int MAX_WORDS  = 64;
  localparam int STOP_WORDS = 2;

  int errors;

  // ===========================================================================
  // Root: drain, other sources and the third source
  // ===========================================================================
  // Knobs set by the bench
  int     drain_min;
  int     drain_max;
  int     req_ready_pct;
  int     word_ready_pct;
  int     other_pct;
  int     other_max;
  int     deliver_min;
  int     deliver_max;

  int     drain_left;
  int     other_left;
  bit     in_packet;
  logic   req_ready_q;
  logic   word_ready_q;
  logic   packet_q;
  pkt_req_t pkt_req;
  longint pkt_take;
  int     pkt_words;
  bit     pkt_cut;
  logic [FLIT_W-1:0] pkt_data [MAX_WORDS];

  // Taken requests, for the bench: cycle, request and payload
  typedef struct {
    longint            take;
    pkt_req_t          req;
    int                words;
    bit                cut;
    logic [FLIT_W-1:0] data [MAX_WORDS];
  } packet_t;

  packet_t taken [$];
  int      taken_count;

  initial begin
    drain_min      = 0;
    drain_max      = 40;
    req_ready_pct  = 70;
    word_ready_pct = 80;
    other_pct      = 3;
    other_max      = 30;
    deliver_min    = 3;
    deliver_max    = 14;
    errors         = 0;
    taken_count    = 0;
    req_ready_q    = 1'b0;
    word_ready_q   = 1'b0;
    packet_q       = 1'b0;
    in_packet      = 1'b0;
    drain_left     = 0;
    other_left     = 0;
  end

  function automatic int draw(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic void flag(string what);
    errors++;
    $display("ERROR: net model: %s (cycle %0d)", what, i_cycle);
  endfunction

  // Ready outputs are flops, so no model process races the bench at an edge
  assign o_req_ready = req_ready_q && !i_lock;
  assign o_ready     = word_ready_q || (packet_q && i_lock);

  // ===========================================================================
  // Endpoints
  // ===========================================================================
  typedef enum int {
    SEG_IDLE,
    SEG_SCHEDULED,
    SEG_FOREIGN
  } seg_e;

  // A plan fixes the endpoint's answer to one scheduled start. A duration of
  // -1 never ends, and a stop delay of -1 ignores the stop.
  typedef struct {
    bit refuse;
    int duration;
    bit fail;
    int stop_delay;
  } ep_plan_t;

  typedef struct {
    longint            due;
    bit                is_read;
    int                words;
    bit                cut;
    longint            take;
    logic [FLIT_W-1:0] data [MAX_WORDS];
  } delivery_t;

  typedef struct {
    longint            due;
    logic [FLIT_W-1:0] tag;
    logic [FLIT_W-1:0] status;
    logic [LB_ST_W-1:0] lb;
  } answer_t;

  // Random plan knobs
  int ep_refuse_pct;
  int ep_dur_min;
  int ep_dur_max;
  int ep_fail_pct;
  int ep_deaf_pct;
  int ep_hang_pct;
  int ep_stop_max;
  int ring_min;
  int ring_max;

  ep_plan_t  ep_plans [NUM_EPS][$];
  delivery_t ep_inbox [NUM_EPS][$];
  answer_t   ep_outbox [NUM_EPS][$];
  longint    ep_last_due [NUM_EPS];
  longint    ep_last_answer [NUM_EPS];

  seg_e             seg [NUM_EPS];
  int               seg_left [NUM_EPS];
  bit               seg_compare [NUM_EPS];
  bit               seg_stopped [NUM_EPS];
  bit               seg_locked [NUM_EPS];
  ep_plan_t         seg_plan [NUM_EPS];
  longint           seg_key [NUM_EPS];
  logic [LB_ST_W-1:0] lb_st [NUM_EPS];
  bit               log_fail [NUM_EPS];
  bit               log_abort [NUM_EPS];
  bit               log_format [NUM_EPS];
  int               merges [NUM_EPS];
  bit               held [NUM_EPS];
  logic [FLIT_W-1:0] held_tag [NUM_EPS];
  int               answers_sent;
  int               segments_begun;

  // Directed timing: the segment ends so that its answer pulses in this cycle
  longint           answer_cycle [NUM_EPS];

  initial begin
    ep_refuse_pct = 5;
    ep_dur_min    = 20;
    ep_dur_max    = 300;
    ep_fail_pct   = 15;
    ep_deaf_pct   = 0;
    ep_hang_pct   = 0;
    ep_stop_max   = 12;
    ring_min      = 2;
    ring_max      = 24;
    answers_sent  = 0;
    segments_begun = 0;
    for (int e = 0; e < NUM_EPS; e++) begin
      seg[e]            = SEG_IDLE;
      lb_st[e]          = '0;
      held[e]           = 1'b0;
      ep_last_due[e]    = 0;
      ep_last_answer[e] = 0;
      answer_cycle[e]   = -1;
    end
  end

  function automatic ep_plan_t random_ep_plan();
    ep_plan_t p;
    p.refuse     = draw(1, 100) <= ep_refuse_pct;
    p.duration   = draw(ep_dur_min, ep_dur_max);
    p.fail       = draw(1, 100) <= ep_fail_pct;
    p.stop_delay = draw(1, ep_stop_max);
    if (draw(1, 100) <= ep_deaf_pct) p.stop_delay = -1;
    if (draw(1, 100) <= ep_hang_pct) begin
      p.duration   = -1;
      p.stop_delay = -1;
    end
    return p;
  endfunction

  // ===========================================================================
  // Bench controls
  // ===========================================================================
  function automatic void push_ep_plan(int ep, bit refuse, int duration, bit fail,
                                       int stop_delay = 4);
    ep_plan_t p;
    p.refuse     = refuse;
    p.duration   = duration;
    p.fail       = fail;
    p.stop_delay = stop_delay;
    ep_plans[ep].push_back(p);
  endfunction

  function automatic void clear_plans();
    for (int e = 0; e < NUM_EPS; e++) ep_plans[e].delete();
  endfunction

  // A segment begun before RUN by software, never charged by the scheduler
  function automatic void foreign_segment(int ep, int duration, bit compare, bit fail);
    if (seg[ep] != SEG_IDLE) return;
    seg[ep]            = SEG_FOREIGN;
    seg_left[ep]       = duration;
    seg_compare[ep]    = compare;
    seg_stopped[ep]    = 1'b0;
    seg_locked[ep]     = 1'b0;
    seg_plan[ep].fail  = fail;
    seg_plan[ep].stop_delay = 4;
    seg_key[ep]        = -1;
    lb_st[ep][3:0]     = '0;
  endfunction

  // A reset of the core by other means: the segment stops with no answer
  function automatic void kill(int ep);
    seg[ep]  = SEG_IDLE;
    held[ep] = 1'b0;
  endfunction

  // A scheduler-tagged answer that no READ asked for
  function automatic void stray_answer(int ep, logic [FLIT_W-1:0] tag,
                                       logic [LB_ST_W-1:0] lb);
    answer_t a;
    a.due    = i_cycle + 1;
    a.tag    = tag;
    a.status = '0;
    a.lb     = lb;
    ep_outbox[ep].push_back(a);
  endfunction

  // Ends the endpoint's segment with its answer on the sink tap in cycle
  // pulse, the held READ being answered with no ring delay
  function automatic void answer_at(int ep, longint pulse);
    answer_cycle[ep] = pulse;
  endfunction

  function automatic void set_drain(int lo, int hi);
    drain_min = lo;
    drain_max = hi;
  endfunction

  // Drawing power for a scheduled job: a segment it began, not yet gated
  function automatic bit powered(int ep, output longint key);
    key = seg_key[ep];
    return (seg[ep] == SEG_SCHEDULED) && !seg_locked[ep];
  endfunction

  // ===========================================================================
  // Endpoint actions
  // ===========================================================================
  // An answer from the endpoint's state, picked by the sink in cycle due + 1,
  // or after a random ring delay
  function automatic void snapshot(int ep, logic [FLIT_W-1:0] tag, longint due = -1);
    answer_t a;
    if (due < 0) due = i_cycle + draw(ring_min, ring_max);
    if (due <= ep_last_answer[ep]) due = ep_last_answer[ep] + 1;
    ep_last_answer[ep] = due;
    a.due    = due;
    a.tag    = tag;
    a.status = '0;
    a.status[RESP_ST_FAIL_BIT]   = log_fail[ep];
    a.status[RESP_ST_FORMAT_BIT] = log_format[ep];
    a.status[RESP_ST_ABORT_BIT]  = log_abort[ep];
    a.status[RESP_ST_MERGE_LSB+:RESP_ST_MERGE_W] = RESP_ST_MERGE_W'(merges[ep]);
    a.lb     = lb_st[ep];
    ep_outbox[ep].push_back(a);
  endfunction

  function automatic void clear_logs(int ep);
    log_fail[ep]    = 1'b0;
    log_abort[ep]   = 1'b0;
    log_format[ep]  = 1'b0;
    merges[ep]      = 0;
    lb_st[ep][5:0]  = '0;
  endfunction

  function automatic void segment_end(int ep, longint due = -1);
    bit completed;
    completed = !seg_stopped[ep] && !seg_locked[ep];
    lb_st[ep][LB_ST_DONE_BIT]    = completed;
    lb_st[ep][LB_ST_ABORTED_BIT] = !completed;
    lb_st[ep][LB_ST_PASS_BIT]    = completed && seg_compare[ep] && !seg_plan[ep].fail;
    lb_st[ep][LB_ST_FAIL_BIT]    = completed && seg_compare[ep] && seg_plan[ep].fail;
    lb_st[ep][LB_ST_CONT_BIT]    = completed;
    if (completed && seg_compare[ep] && seg_plan[ep].fail) log_fail[ep] = 1'b1;
    if (seg_locked[ep]) log_abort[ep] = 1'b1;
    seg[ep] = SEG_IDLE;
    if (held[ep]) begin
      held[ep] = 1'b0;
      snapshot(ep, held_tag[ep], due);
    end
  endfunction

  function automatic void lb_ctrl(int ep, logic [FLIT_W-1:0] data, longint key);
    bit start;
    bit cont;
    bit stop;
    start = data[LB_CTRL_START_BIT];
    cont  = data[LB_CTRL_CONTINUE_BIT];
    stop  = data[LB_CTRL_STOP_BIT];
    if ((int'(start) + int'(cont) + int'(stop) != 1) || (data[31:4] != '0)
        || (stop && data[LB_CTRL_COMPARE_BIT])) begin
      log_format[ep] = 1'b1;
      flag($sformatf("illegal LB_CTRL word 0x%08h to endpoint %0d", data, ep));
      return;
    end

    // Stop
    if (stop) begin
      if ((seg[ep] != SEG_IDLE) && !seg_stopped[ep] && (seg_plan[ep].stop_delay >= 0)) begin
        seg_stopped[ep] = 1'b1;
        seg_left[ep]    = seg_plan[ep].stop_delay;
      end
      return;
    end

    // Start or continue
    if (seg[ep] != SEG_IDLE) begin
      lb_st[ep][LB_ST_BUSY_BIT] = 1'b1;
      if (ep_plans[ep].size() != 0) void'(ep_plans[ep].pop_front());
      return;
    end
    seg_plan[ep] = (ep_plans[ep].size() != 0) ? ep_plans[ep].pop_front() : random_ep_plan();
    if (seg_plan[ep].refuse || i_lock || (cont && !lb_st[ep][LB_ST_CONT_BIT])) begin
      lb_st[ep][LB_ST_REFUSED_BIT] = 1'b1;
      lb_st[ep][LB_ST_CONT_BIT]    = 1'b0;
      return;
    end
    if (start) clear_logs(ep);
    lb_st[ep][3:0]  = '0;
    seg[ep]         = SEG_SCHEDULED;
    seg_left[ep]    = seg_plan[ep].duration;
    seg_compare[ep] = data[LB_CTRL_COMPARE_BIT];
    seg_stopped[ep] = 1'b0;
    seg_locked[ep]  = 1'b0;
    seg_key[ep]     = key;
    segments_begun++;
  endfunction

  function automatic void apply(int ep, delivery_t d);
    if (d.is_read) begin
      if (d.cut) return;
      if (seg[ep] != SEG_IDLE) begin
        if (held[ep]) merges[ep] = (merges[ep] < 255) ? merges[ep] + 1 : 255;
        held[ep]     = 1'b1;
        held_tag[ep] = d.data[0];
      end else begin
        snapshot(ep, d.data[0]);
      end
      return;
    end
    for (int w = 0; w + 1 < d.words; w += 2) begin
      unique case (d.data[w][3:0])
        EP_REG_CTRL: begin
          if (seg[ep] != SEG_IDLE) lb_st[ep][LB_ST_BUSY_BIT] = 1'b1;
          else if (d.data[w+1][EP_CTRL_CLEAR_LOGS_BIT]) clear_logs(ep);
        end
        EP_REG_LB_CTRL: lb_ctrl(ep, d.data[w+1], d.take);
        default: flag($sformatf("unexpected CONFIG register 0x%0h to endpoint %0d",
                                d.data[w], ep));
      endcase
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_ready_q  <= 1'b0;
      word_ready_q <= 1'b0;
      packet_q     <= 1'b0;
      in_packet  = 1'b0;
      drain_left = 0;
      other_left = 0;
      for (int e = 0; e < NUM_EPS; e++) begin
        seg[e]  = SEG_IDLE;
        lb_st[e] = '0;
        held[e] = 1'b0;
        clear_logs(e);
        ep_inbox[e].delete();
        ep_outbox[e].delete();
      end
      o_ans_valid <= 1'b0;
    end else begin
      // Root: request, payload, drain and other traffic
      if (i_req_valid && o_req_ready) begin
        if (i_req.spec.dest_mode != DEST_MASK) flag("request not in DEST_MASK mode");
        if ((i_req.spec.ptype_sel != PSEL_CONFIG) && (i_req.spec.ptype_sel != PSEL_READ)) begin
          flag($sformatf("request type %0d", i_req.spec.ptype_sel));
        end
        if (i_req.length == 0 || i_req.length > MAX_WORDS) begin
          flag($sformatf("request length %0d", i_req.length));
        end
        in_packet = 1'b1;
        pkt_req   = i_req;
        pkt_take  = i_cycle;
        pkt_words = 0;
        pkt_cut   = i_lock;
      end else if (in_packet && i_valid && o_ready) begin
        if (i_lock) pkt_cut = 1'b1;
        if (!pkt_cut && pkt_words < MAX_WORDS) pkt_data[pkt_words] = i_data;
        if (!pkt_cut) pkt_words++;
        if (i_last) begin
          packet_t p;
          if (!pkt_cut && (pkt_words != int'(pkt_req.length))) begin
            flag($sformatf("packet of length %0d ended after %0d words", pkt_req.length,
                           pkt_words));
          end
          p.take  = pkt_take;
          p.req   = pkt_req;
          p.words = pkt_words;
          p.cut   = pkt_cut;
          p.data  = pkt_data;
          taken.push_back(p);
          taken_count++;
          deliver(p);
          in_packet = 1'b0;
        end else if (!pkt_cut && (pkt_words >= int'(pkt_req.length))) begin
          flag("payload runs past the request length");
        end
      end
      // Every packet requested before RUN drains first, for a random number
      // of cycles, and the third source is not taken meanwhile
      if (i_run) drain_left = draw(drain_min, drain_max);
      else if (drain_left > 0) drain_left--;
      if (other_left > 0) other_left--;
      else if (!in_packet && !i_req_valid && (drain_left == 0) && (draw(1, 100) <= other_pct)) begin
        other_left = draw(1, other_max);
      end
      req_ready_q  <= !in_packet && (drain_left == 0) && (other_left == 0)
                      && (draw(1, 100) <= req_ready_pct);
      word_ready_q <= in_packet && (draw(1, 100) <= word_ready_pct);
      packet_q     <= in_packet;

      // Endpoints: lock, deliveries, segment ends
      for (int e = 0; e < NUM_EPS; e++) begin
        if (i_lock && (seg[e] != SEG_IDLE) && !seg_locked[e]) begin
          seg_locked[e] = 1'b1;
          seg_left[e]   = draw(0, 3);
        end
        while ((ep_inbox[e].size() != 0) && (ep_inbox[e][0].due <= i_cycle)) begin
          apply(e, ep_inbox[e].pop_front());
        end
        if ((seg[e] != SEG_IDLE) && (answer_cycle[e] == i_cycle + 1)) begin
          answer_cycle[e] = -1;
          segment_end(e, i_cycle);
        end else if (seg[e] != SEG_IDLE) begin
          if (seg_left[e] == 0) segment_end(e);
          else if (seg_left[e] > 0) seg_left[e]--;
        end
      end

      // Sink tap: the oldest due answer, one a cycle
      begin
        int     pick;
        longint best;
        pick = -1;
        best = 0;
        for (int e = 0; e < NUM_EPS; e++) begin
          if ((ep_outbox[e].size() != 0) && (ep_outbox[e][0].due <= i_cycle)
              && ((pick < 0) || (ep_outbox[e][0].due < best))) begin
            pick = e;
            best = ep_outbox[e][0].due;
          end
        end
        if (pick >= 0) begin
          answer_t a;
          a = ep_outbox[pick].pop_front();
          o_ans_valid     <= 1'b1;
          o_ans_ep        <= EP_ID_W'(pick);
          o_ans_tag       <= a.tag;
          o_ans_status    <= a.status;
          o_ans_lb_status <= a.lb;
          answers_sent++;
        end else begin
          o_ans_valid     <= 1'b0;
          o_ans_ep        <= '0;
          o_ans_tag       <= '0;
          o_ans_status    <= '0;
          o_ans_lb_status <= '0;
        end
      end
    end
  end

  // ===========================================================================
  // Stop time
  // ===========================================================================
  // With capture_cycles set to the capture sequence C, a stop CONFIG packet
  // and the READ after it are answered as late as the stop time of the
  // scheduler specification allows. Every endpoint of the mask ends its
  // segment, then answers its held start READ and the stop READ, and the 2N
  // answers reach the sink 12 cycles apart, in endpoint order, the first with
  // its answer cycle C + 97 cycles after the root took the stop request.
  int          capture_cycles;
  longint      stop_take;
  logic [31:0] stop_mask;
  bit          stop_read_due;

  initial begin
    capture_cycles = -1;
    stop_read_due  = 1'b0;
  end

  // Answer cycle of the k-th answer, counted from 1, after the stop request
  function automatic longint stop_answer_cycle(longint take, int k);
    return take + capture_cycles + 85 + 12 * k;
  endfunction

  function automatic void stop_answers(packet_t p, bit read);
    int k;
    k = read ? 2 : 1;
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!p.req.mask[e]) continue;
      if (read) begin
        snapshot(e, p.data[0], stop_answer_cycle(stop_take, k) - 2);
      end else if (seg[e] != SEG_IDLE) begin
        seg_stopped[e] = 1'b1;
        segment_end(e, stop_answer_cycle(stop_take, k) - 2);
      end
      k += 2;
    end
  endfunction

  // Each addressed endpoint acts on a packet some cycles after the root takes
  // its last word, in packet order
  function automatic void deliver(packet_t p);
    delivery_t d;
    if ((capture_cycles >= 0) && !p.cut && (p.req.spec.ptype_sel != PSEL_READ)
        && (p.words == STOP_WORDS) && p.data[1][LB_CTRL_STOP_BIT]) begin
      stop_take     = p.take;
      stop_mask     = p.req.mask;
      stop_read_due = 1'b1;
      stop_answers(p, 1'b0);
      return;
    end
    if ((capture_cycles >= 0) && stop_read_due && !p.cut && (p.req.spec.ptype_sel == PSEL_READ)
        && (p.req.mask == stop_mask)) begin
      stop_read_due = 1'b0;
      stop_answers(p, 1'b1);
      return;
    end
    d.is_read = p.req.spec.ptype_sel == PSEL_READ;
    d.words   = p.words;
    d.cut     = p.cut;
    d.take    = p.take;
    d.data    = p.data;
    for (int e = 0; e < NUM_EPS; e++) begin
      if (!p.req.mask[e]) continue;
      d.due = i_cycle + draw(deliver_min, deliver_max);
      if (d.due < ep_last_due[e]) d.due = ep_last_due[e];
      ep_last_due[e] = d.due;
      ep_inbox[e].push_back(d);
    end
  endfunction

  // ===========================================================================
  // Protocol checks
  // ===========================================================================
  logic              req_held;
  pkt_req_t          req_prev;
  logic              word_held;
  logic [FLIT_W-1:0] data_prev;
  logic              last_prev;

  // A word offered and not taken stays until taken. A start request may be
  // withdrawn, but never changed while offered.
  always @(posedge i_clk) begin
    if (i_rst_n && !i_lock) begin
      if (req_held && i_req_valid && (i_req != req_prev)) flag("request changed before taken");
      if (word_held && (!i_valid || (i_data != data_prev) || (i_last != last_prev))) begin
        flag("payload word dropped or changed before taken");
      end
    end
    req_held  <= i_rst_n && i_req_valid && !o_req_ready;
    req_prev  <= i_req;
    word_held <= i_rst_n && i_valid && !o_ready;
    data_prev <= i_data;
    last_prev <= i_last;
  end

endmodule
