-- =============================================================================
-- root_order.m : network root packet order: fetch, inline and scheduler
-- =============================================================================
-- One rule firing is one i_clk cycle: every value is computed from the
-- registers before the edge, then every register is loaded, as in the RTL.
-- Sources modelled: kd_net_root.sv (request selection, header build, central
-- stage), kd_pfetch.sv (descriptor queue, request and unpack queues, burst
-- issue, idle) and kd_pfetch_unpack.sv (word sequencer, open flag), as given
-- in fetch_net.rst sections 2.3, 2.4, 2.6 and 3.2, and the processor's
-- reaction to a fetch error (proc.rst 7.3), and the scheduler as the
-- root's third source with the drain after RUN (fetch_net.rst 3.5). Words
-- travel as ghost (packet id, index, last) so the checker sees which packet
-- each flit is.

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NPROG  : 4;   -- program items (ENQ or inline send) per run
  MAXLEN : 2;   -- payload words per packet
  QDEPTH : 2;   -- descriptor queue, request queue and unpack queue
  MAXW   : 6;   -- words in flight: QDEPTH queued packets and one active
  READ_ERROR : true;   -- one AXI read error per run may occur
  SCHED  : false;      -- one scheduler RUN and packet per run may occur

type
  id_t   : 0..NPROG-1;
  len_t  : 0..MAXLEN;
  idx_t  : 0..MAXLEN-1;
  cnt_t  : 0..QDEPTH;
  wcnt_t : 0..MAXW;
  pc_t   : 0..NPROG;
  desc_t : record
    id  : id_t;
    len : len_t;
  end;
  queue_t : record
    n : cnt_t;
    e : array [0..QDEPTH-1] of desc_t;
  end;
  word_t : record
    abort : boolean;
    sch   : boolean;   -- a scheduler word; id is then 0
    id    : id_t;      -- undefined in an abort flit
    idx   : idx_t;
    last  : boolean;
  end;
  proc_t : enum { P_NEXT, P_ENQ, P_IREQ, P_IDATA, P_STOP };
  fst_t  : enum { F_RUN, F_DRAIN, F_HALT };
  root_t : enum { R_IDLE, R_MASK, R_DATA };
  src_t  : enum { SRC_FETCH, SRC_INLINE, SRC_SCHED };
  sch_t  : enum { S_NONE, S_WAIT, S_REQ, S_DATA, S_DONE };

var
  -- Processor (kd_proc_core ENQ and inline send, one item at a time)
  pc       : pc_t;      -- items presented so far
  proc     : proc_t;
  p_id     : id_t;      -- item presented, undefined in P_NEXT
  p_len    : len_t;
  p_idx    : idx_t;     -- next inline word, undefined outside P_IDATA
  abort_p  : boolean;   -- abort_pend_r: fetch error seen by the processor
  -- Pattern fetch
  fstate   : fst_t;
  ferr     : boolean;   -- o_fetch_error
  dq       : queue_t;
  ag_act   : boolean;   -- reads of the popped descriptor not yet issued
  ag_len   : len_t;     -- undefined unless ag_act
  rd_words : wcnt_t;    -- words requested, not arrived
  bf_words : wcnt_t;    -- words arrived, not loaded by the unpacker
  pq       : queue_t;   -- requests for the root
  uq       : queue_t;   -- packets for the unpacker
  u_act    : boolean;
  u_id     : id_t;      -- undefined unless u_act
  u_idx    : idx_t;
  u_left   : len_t;
  out_vld  : boolean;
  out_w    : word_t;    -- undefined unless out_vld
  p_open   : boolean;   -- root took the request, last word not yet taken
  -- Root
  rstate   : root_t;
  src      : src_t;
  r_id     : id_t;      -- ghost, undefined in R_IDLE
  r_len    : len_t;     -- undefined in R_IDLE
  seq_vld  : boolean;
  drain    : boolean;   -- drain_r
  -- Scheduler (one RUN and one packet)
  sch_run  : boolean;   -- i_sch_run in this cycle
  s_st     : sch_t;
  s_len    : len_t;     -- undefined in S_NONE
  s_idx    : idx_t;     -- next word, undefined outside S_DATA
  s_before : pc_t;      -- program items presented before RUN
  -- Checker
  exp_id   : pc_t;      -- next packet id to leave the root
  c_open   : boolean;
  c_sch    : boolean;   -- the open packet is the scheduler's
  c_id     : id_t;      -- undefined unless c_open
  c_len    : len_t;
  c_mask   : boolean;   -- mask flit still due
  c_next   : idx_t;     -- next payload index
  err_seen : boolean;   -- a read error has occurred in this run

-- =============================================================================
-- Helpers
-- =============================================================================
procedure q_clear(var q : queue_t);
begin
  q.n := 0;
  for i : 0..QDEPTH-1 do
    undefine q.e[i];
  end;
end;

procedure q_push(var q : queue_t; d : desc_t);
begin
  assert q.n < QDEPTH "queue overflow";
  q.e[q.n] := d;
  q.n := q.n + 1;
end;

procedure q_pop(var q : queue_t);
begin
  for i : 0..QDEPTH-2 do
    q.e[i] := q.e[i+1];
  end;
  undefine q.e[QDEPTH-1];
  q.n := q.n - 1;
end;

-- Flits entering the central stage, checked in the order they leave the root
procedure emit_hdr(id : id_t; len : len_t);
begin
  assert !c_open "header inside another packet";
  c_sch := false;
  assert id >= exp_id "packet after a later one (out of program order)";
  -- Only descriptors flushed by a read error may be skipped; otherwise a
  -- skipped id is an earlier packet still to come, so order is broken
  assert id = exp_id | err_seen "packet overtook an earlier one";
  c_open := true;
  c_id   := id;
  c_len  := len;
  c_mask := true;
  c_next := 0;
  exp_id := id + 1;
end;

-- A scheduler packet follows every packet presented before its RUN; only
-- descriptors flushed by a read error may be missing
procedure emit_hdr_sched(len : len_t);
begin
  assert !c_open "header inside another packet";
  assert exp_id >= s_before | err_seen "scheduler packet overtook a packet requested before RUN";
  c_open := true;
  c_sch  := true;
  c_id   := 0;
  c_len  := len;
  c_mask := true;
  c_next := 0;
end;

procedure emit_mask(id : id_t; last : boolean);
begin
  assert c_open & c_mask & id = c_id "mask flit out of place";
  assert last = (c_len = 0) "mask flit last bit wrong";
  c_mask := false;
  if last then
    c_open := false;
    undefine c_id;
    undefine c_len;
    undefine c_next;
  end;
end;

procedure emit_data(w : word_t);
begin
  assert c_open & !c_mask "payload outside a packet";
  if w.abort then
    assert err_seen & w.last & !c_sch "abort flit without an error";
    c_open := false;
    undefine c_id;
    undefine c_len;
    undefine c_next;
    return;
  end;
  assert w.sch = c_sch & w.id = c_id "payload of another packet (interleaved)";
  assert w.idx = c_next "payload word skipped or repeated";
  assert w.last = (w.idx = c_len - 1) "payload last bit wrong";
  if w.last then
    c_open := false;
    undefine c_id;
    undefine c_len;
    undefine c_next;
  else
    c_next := c_next + 1;
  end;
end;

-- o_fetch_idle (fetch_net.rst 2.6)
function idle() : boolean;
begin
  return fstate != F_DRAIN & dq.n = 0 & !ag_act & pq.n = 0 & uq.n = 0
         & !u_act & !out_vld & !p_open;
end;

procedure init();
begin
  pc := 0;
  proc := P_NEXT;
  undefine p_id;
  undefine p_len;
  undefine p_idx;
  abort_p := false;
  fstate := F_RUN;
  ferr := false;
  q_clear(dq);
  ag_act := false;
  undefine ag_len;
  rd_words := 0;
  bf_words := 0;
  q_clear(pq);
  q_clear(uq);
  u_act := false;
  undefine u_id;
  undefine u_idx;
  undefine u_left;
  out_vld := false;
  undefine out_w;
  p_open := false;
  rstate := R_IDLE;
  src := SRC_FETCH;
  undefine r_id;
  undefine r_len;
  seq_vld := false;
  drain := false;
  sch_run := false;
  s_st := S_NONE;
  undefine s_len;
  undefine s_idx;
  s_before := 0;
  exp_id := 0;
  c_open := false;
  c_sch := false;
  undefine c_id;
  undefine c_len;
  c_mask := false;
  undefine c_next;
  err_seen := false;
end;

startstate "reset"
begin
  init();
end;

-- =============================================================================
-- One i_clk cycle
-- =============================================================================
-- obuf: the selected router buffers have room; ar: the burst issues (ARREADY
-- and buffer space); arr: one word arrives; go: the processor presents its
-- next item (or the next inline word); inl/len: the item presented; srun:
-- RUN is written (by any bus master, so at any time); sgo: the scheduler
-- raises its request or presents its next word
ruleset obuf : boolean; ar : boolean; arr : boolean; bad : boolean;
        go : boolean; inl : boolean; len : len_t; srun : boolean; sgo : boolean do
rule "cycle"
  -- Item choice matters only when the processor can present one
  ((go & pc < NPROG) | (!inl & len = 0))
  & (srun -> (SCHED & s_st = S_NONE))
  & (sgo -> (s_st = S_WAIT | s_st = S_DATA))
  & (bad -> (READ_ERROR & fstate = F_RUN & arr & rd_words > 0 & !err_seen))
==>
var
  run        : boolean;
  rd_error   : boolean;
  fetch_idle : boolean;
  seq_push   : boolean;
  seq_free   : boolean;
  take_fetch : boolean;
  take_inl   : boolean;
  take_sch   : boolean;
  sch_first  : boolean;
  drain_done : boolean;
  sch_w      : word_t;
  data_vld   : boolean;
  data_take  : boolean;
  out_take   : boolean;
  desc_push  : boolean;
  dq_pop     : boolean;
  pkt_start  : boolean;
  word_load  : boolean;
  inl_w      : word_t;
  head       : desc_t;
  d          : desc_t;
  p_free     : boolean;   -- processor finishes its item this cycle
  load       : boolean;   -- central stage loads a flit
  p_open_old : boolean;
  rd_words_old : wcnt_t;
begin
  p_open_old   := p_open;
  rd_words_old := rd_words;
  -- Combinational values from the registers
  run        := fstate = F_RUN;
  rd_error   := run & bad;
  fetch_idle := idle();
  seq_push   := seq_vld & obuf;
  seq_free   := !seq_vld | seq_push;
  sch_first  := s_st = S_REQ & !drain & !sch_run;
  take_sch   := rstate = R_IDLE & seq_free & sch_first;
  take_fetch := rstate = R_IDLE & seq_free & !sch_first & run & pq.n > 0;
  take_inl   := rstate = R_IDLE & seq_free & !sch_first & pq.n = 0 & fetch_idle
                & proc = P_IREQ;
  drain_done := fetch_idle & proc != P_IREQ & !(rstate != R_IDLE & src != SRC_SCHED);
  if s_st = S_DATA & sgo then
    sch_w.abort := false;
    sch_w.sch  := true;
    sch_w.id   := 0;
    sch_w.idx  := s_idx;
    sch_w.last := (s_idx = s_len - 1);
  end;
  if proc = P_IDATA & go then
    inl_w.abort := false;
    inl_w.sch  := false;
    inl_w.id   := p_id;
    inl_w.idx  := p_idx;
    inl_w.last := (p_idx = p_len - 1);
  end;
  if src = SRC_FETCH then
    data_vld := out_vld;
  elsif src = SRC_INLINE then
    data_vld := proc = P_IDATA & go;
  else
    data_vld := s_st = S_DATA & sgo;
  end;
  data_take  := rstate = R_DATA & seq_free & data_vld;
  out_take   := data_take & src = SRC_FETCH;
  desc_push  := proc = P_ENQ & run & dq.n < QDEPTH;
  dq_pop     := run & !ag_act & dq.n > 0 & pq.n < QDEPTH & uq.n < QDEPTH;
  pkt_start  := run & !u_act & uq.n > 0;
  word_load  := run & u_act & bf_words > 0 & (!out_vld | out_take);

  -- Root: request selection, header, mask and payload into the central stage
  load := false;
  if rstate = R_IDLE then
    if take_sch then
      emit_hdr_sched(s_len);
      src    := SRC_SCHED;
      r_id   := 0;
      r_len  := s_len;
      rstate := R_MASK;
      load   := true;
    elsif take_fetch | take_inl then
      if take_fetch then
        head := pq.e[0];
        src  := SRC_FETCH;
      else
        head.id  := p_id;
        head.len := p_len;
        src      := SRC_INLINE;
      end;
      emit_hdr(head.id, head.len);
      r_id   := head.id;
      r_len  := head.len;
      rstate := R_MASK;
      load   := true;
    end;
  elsif rstate = R_MASK then
    if seq_free then
      emit_mask(r_id, r_len = 0);
      load := true;
      if r_len = 0 then
        rstate := R_IDLE;
        undefine r_id;
        undefine r_len;
      else
        rstate := R_DATA;
      end;
    end;
  else
    if data_take then
      load := true;
      if src = SRC_FETCH then
        emit_data(out_w);
        if out_w.last then
          rstate := R_IDLE;
          undefine r_id;
          undefine r_len;
        end;
      elsif src = SRC_SCHED then
        emit_data(sch_w);
        if sch_w.last then
          rstate := R_IDLE;
          undefine r_id;
          undefine r_len;
        end;
      else
        emit_data(inl_w);
        if inl_w.last then
          rstate := R_IDLE;
          undefine r_id;
          undefine r_len;
        end;
      end;
    end;
  end;
  if load then
    seq_vld := true;
  elsif seq_push then
    seq_vld := false;
  end;

  -- Open flag: request taken with payload until its last word is taken
  if take_fetch then
    if pq.e[0].len != 0 then
      assert !p_open "request opened while a packet is open";
      p_open := true;
    end;
  elsif out_take then
    if out_w.last then
      p_open := false;
    end;
  end;

  -- Unpacker word sequencer and output register
  if pkt_start then
    head   := uq.e[0];
    u_act  := head.len != 0;
    if head.len != 0 then
      u_id   := head.id;
      u_idx  := 0;
      u_left := head.len;
    end;
  elsif word_load then
    out_w.id   := u_id;
    out_w.idx  := u_idx;
    out_w.last := (u_left = 1);
    bf_words   := bf_words - 1;
    if u_left = 1 then
      u_act := false;
      undefine u_id;
      undefine u_idx;
      undefine u_left;
    else
      u_idx  := u_idx + 1;
      u_left := u_left - 1;
    end;
  end;
  if !run then
    u_act := false;
    undefine u_id;
    undefine u_idx;
    undefine u_left;
  end;
  if run then
    if word_load then
      out_w.abort := false;
      out_w.sch   := false;
      out_vld := true;
    elsif out_take then
      out_vld := false;
      undefine out_w;
    end;
  elsif out_take & out_w.last then
    out_vld := false;
    undefine out_w;
  elsif out_vld & !out_take & p_open_old then
    -- A word already presented for an open packet is sent first
  elsif p_open_old then
    out_vld := true;
    undefine out_w;
    out_w.abort := true;
    out_w.sch   := false;
    out_w.last  := true;
  else
    -- A word of a packet the root has not taken is withdrawn
    out_vld := false;
    undefine out_w;
  end;

  -- AXI: in-order data, any latency
  if arr & rd_words > 0 then
    rd_words := rd_words - 1;
    -- A failing word and words read while not running are not stored
    if run & !rd_error then
      bf_words := bf_words + 1;
    end;
  end;
  if !run then
    bf_words := 0;
  end;

  -- Burst issue, then descriptor pop (same edge order as the RTL)
  if dq_pop then
    head := dq.e[0];
    ag_act := head.len != 0;
    if head.len != 0 then
      ag_len := head.len;
    end;
  elsif run & ag_act & ar then
    rd_words := rd_words + ag_len;
    ag_act := false;
    undefine ag_len;
  elsif !run then
    ag_act := false;
    undefine ag_len;
  end;

  -- Queues: pops before pushes, as a FIFO that is not full
  if take_fetch then
    q_pop(pq);
  end;
  if pkt_start then
    q_pop(uq);
  end;
  if dq_pop then
    d := dq.e[0];
    q_pop(dq);
    q_push(pq, d);
    q_push(uq, d);
  end;
  if desc_push then
    d.id  := p_id;
    d.len := p_len;
    q_push(dq, d);
  end;
  -- Queues flush while not running
  if !run then
    q_clear(dq);
    q_clear(pq);
    q_clear(uq);
  end;

  -- Fetch state: drain until nothing is outstanding and the packet is closed
  if fstate = F_RUN then
    if rd_error then
      fstate   := F_DRAIN;
      err_seen := true;
    end;
  elsif fstate = F_DRAIN then
    if rd_words_old = 0 & !p_open_old then
      fstate := F_HALT;
    end;
  end;

  -- Drain flag, set by the run pulse, cleared once nothing requested before
  -- it is left outside the root
  if sch_run then
    drain := true;
  elsif drain & drain_done then
    drain := false;
  end;
  sch_run := false;

  -- Scheduler: RUN is a register write, so the run pulse comes in the next
  -- cycle. Every item presented so far, taken or not, precedes the batch.
  -- The request follows at a free time, then its words with gaps.
  if srun then
    sch_run  := true;
    s_st     := S_WAIT;
    s_len    := 1;
    s_before := pc;
  elsif s_st = S_WAIT & sgo then
    s_st := S_REQ;
  elsif take_sch then
    if s_len = 0 then
      s_st := S_DONE;
    else
      s_st  := S_DATA;
      s_idx := 0;
    end;
  elsif data_take & src = SRC_SCHED then
    if sch_w.last then
      s_st := S_DONE;
      undefine s_idx;
    else
      s_idx := s_idx + 1;
    end;
  end;

  -- Processor: next item at the earliest in the cycle after acceptance
  -- ENQ is withdrawn on abort
  p_free := desc_push | (proc = P_ENQ & abort_p);
  if take_inl then
    if p_len = 0 then
      p_free := true;
    else
      proc  := P_IDATA;
      p_idx := 0;
    end;
  elsif data_take & src = SRC_INLINE then
    if inl_w.last then
      p_free := true;
    else
      p_idx := p_idx + 1;
    end;
  end;
  if p_free | proc = P_NEXT then
    if abort_p then
      proc := P_STOP;
      undefine p_id;
      undefine p_len;
      undefine p_idx;
    elsif go & pc < NPROG then
      p_id  := pc;
      p_len := len;
      pc    := pc + 1;
      undefine p_idx;
      if inl then
        proc := P_IREQ;
      else
        proc := P_ENQ;
      end;
    else
      proc := P_NEXT;
      undefine p_id;
      undefine p_len;
      undefine p_idx;
    end;
  end;
  -- o_fetch_error, then abort_pend_r one edge later
  if ferr then
    abort_p := true;
  end;
  ferr := ferr | rd_error;
end;
end;

-- The program has run and every packet has left (or the run ended on a read
-- error and the fetch halted): clear and start again
rule "restart"
  ((pc = NPROG & proc = P_NEXT) | proc = P_STOP) & (exp_id = NPROG | err_seen)
  & !c_open & !seq_vld & rstate = R_IDLE & fstate != F_DRAIN
  & dq.n = 0 & pq.n = 0 & uq.n = 0 & !ag_act
  & !u_act & !out_vld & !p_open & rd_words = 0 & bf_words = 0
  & (s_st = S_NONE | s_st = S_DONE) & !sch_run
==>
begin
  init();
end;

-- =============================================================================
-- Properties
-- =============================================================================
-- Idle leaves out outstanding reads and the pattern buffer, as the RTL does;
-- this shows nothing is left there when idle
invariant "idle implies no words in flight"
  idle() -> (rd_words = 0 & bf_words = 0);

-- Every run can finish with every packet sent
liveness "program completes"
  ((pc = NPROG & proc = P_NEXT) | proc = P_STOP) & (exp_id = NPROG | err_seen)
  & !c_open & !seq_vld & rstate = R_IDLE & fstate != F_DRAIN
  & dq.n = 0 & pq.n = 0 & uq.n = 0 & !ag_act
  & !u_act & !out_vld & !p_open & rd_words = 0 & bf_words = 0
  & (s_st = S_NONE | s_st = S_DONE) & !sch_run;

-- Reached situations, so a pass is not vacuous (a cover not hit is an error)
cover "inline waits while a fetched packet's data is outstanding"
  proc = P_IREQ & rstate = R_DATA & src = SRC_FETCH & rd_words > 0;
cover "inline waits while a descriptor is queued"
  proc = P_IREQ & dq.n > 0;
cover "two fetched packets queued behind the root"
  pq.n = QDEPTH & rstate != R_IDLE;
cover "abort flit presented to the root"
  !READ_ERROR | (out_vld & rstate = R_DATA & out_w.abort);
cover "inline waits while the fetch drains"
  !READ_ERROR | (proc = P_IREQ & fstate = F_DRAIN);
cover "scheduler request held by the drain while a descriptor is read"
  !SCHED | (s_st = S_REQ & drain & rd_words > 0);
cover "scheduler request held by the drain while an inline send waits"
  !SCHED | (s_st = S_REQ & drain & proc = P_IREQ);
cover "scheduler packet sent while a fetch request waits"
  !SCHED | (rstate = R_DATA & src = SRC_SCHED & pq.n > 0);
cover "scheduler packet sent while an inline send waits"
  !SCHED | (rstate != R_IDLE & src = SRC_SCHED & proc = P_IREQ);
