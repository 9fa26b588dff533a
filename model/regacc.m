-- =============================================================================
-- regacc.m : REGACC crossing, TCK and i_clk sides (DR-4)
-- =============================================================================
-- One rule firing is one clock edge of one domain. The two clocks are
-- unrelated, so Rumur interleaves TCK edges and i_clk edges in every order;
-- each two-flop synchronizer is therefore a delay of any length.
-- Sources modelled: kd_tap.sv (REGACC crossing, TCK side) and
-- kd_tap_bridge.sv, as given in control.rst sections 2.2 and 4.

-- =============================================================================
-- Switches
-- =============================================================================
const
  -- Functional reset of both sides (control.rst 2.2)
  FUNC_RESET : true;
  -- Host rule checked: false = the busy rule of control.rst 4.4; true = the
  -- first rule, taken iff the capture showed done 1 after any own command
  DONE_RULE : false;
  -- Busy rule checked even when a functional reset falls between the
  -- capture and the update
  STRICT_BUSY : false;
  -- Ghost tags told apart; three tell the last access from the two before it
  NTAG : 3;

-- =============================================================================
-- Types
-- =============================================================================
type
  tag_t  : 0..NTAG-1;
  val_t  : 0..1;
  op_t   : enum { OP_RD, OP_WR };
  word_t : record
    op  : op_t;
    val : val_t;   -- write data id
    tag : tag_t;   -- ghost: which Update-DR started it
  end;
  -- Abstract TAP position: RTI stands for every state outside the DR column.
  -- T_UPDLO is Update-DR after its falling edge.
  tap_t  : enum { T_RTI, T_CAPDR, T_SHIFT, T_UPDDR, T_UPDLO };
  brg_t  : enum { BRG_IDLE, BRG_REQ, BRG_WAIT };

var
  -- TCK side, xing_rst_n domain
  xing_rst  : boolean;
  req_tgl   : boolean;
  req_word  : word_t;    -- undefined once the bridge has registered it
  ack_s1    : boolean;
  ack_sync  : boolean;
  ack_seen  : boolean;
  -- TCK side, host view (tap_rst_n & xing_rst_n)
  pend      : boolean;
  done      : boolean;
  ovr       : boolean;
  rdata     : val_t;     -- undefined unless done
  rtag      : tag_t;     -- ghost, undefined unless done
  cap_busy  : boolean;
  tap       : tap_t;
  upd_start : boolean;   -- access started at the falling edge, undefined
                         -- outside T_UPDLO
  -- i_clk side
  brg_rst   : boolean;
  rq_s1     : boolean;
  rq_sync   : boolean;
  req_seen  : boolean;
  brg       : brg_t;
  brg_word  : word_t;    -- undefined while idle
  bus_rdata : val_t;     -- target answer, undefined unless BRG_WAIT
  ack_tgl   : boolean;
  ack_rdata : val_t;
  ack_tag   : tag_t;     -- ghost
  target    : val_t;     -- the one register of the target
  -- Host and ghosts
  seen_done : boolean;   -- done captured in this scan, undefined outside it
  seen_busy : boolean;   -- busy captured in this scan, undefined outside it
  host_ok   : boolean;   -- done rule: host has scanned a command
  rst_cap   : boolean;   -- functional reset since this scan's capture
  h_valid   : boolean;   -- host has a command it takes as started
  h_tag     : tag_t;     -- its tag, undefined when it was not started
  h_reset   : boolean;   -- TLR, TRST or reset since that command
  c_busy_old : boolean;  -- cover: busy 1 captured after TLR, access in flight
  g_open    : boolean;   -- last started access not yet executed
  g_tag     : tag_t;     -- tag of the last started access
  g_exec    : boolean;   -- last started access executed
  g_rdata   : val_t;     -- its expected answer, undefined until executed
  g_old     : boolean;   -- last started access began before the last TLR

-- =============================================================================
-- Helpers
-- =============================================================================
procedure clear_view();
begin
  pend     := false;
  done     := false;
  ovr      := false;
  cap_busy := false;
  undefine rdata;
  undefine rtag;
end;

procedure host_reset_seen();
begin
  undefine seen_done;
  undefine seen_busy;
  host_ok := false;
  rst_cap := false;
  h_reset := true;
end;

-- =============================================================================
-- Start state: after power-on reset, both sides released
-- =============================================================================
startstate "por"
begin
  xing_rst := false;
  req_tgl  := false;
  undefine req_word;
  ack_s1   := false;
  ack_sync := false;
  ack_seen := false;
  clear_view();
  tap      := T_RTI;
  undefine upd_start;
  brg_rst  := false;
  rq_s1    := false;
  rq_sync  := false;
  req_seen := false;
  brg      := BRG_IDLE;
  undefine brg_word;
  undefine bus_rdata;
  ack_tgl  := false;
  ack_rdata := 0;
  ack_tag  := 0;
  target   := 0;
  host_reset_seen();
  h_valid  := false;
  undefine h_tag;
  c_busy_old := false;
  g_open   := false;
  g_tag    := 0;
  g_exec   := false;
  undefine g_rdata;
  g_old    := false;
end;

-- =============================================================================
-- TCK edges: kd_tap flops from the values before the edge
-- =============================================================================
-- act: 0 idle, 1 select (RTI to Capture-DR), 2 capture, 3 exit (to
-- Update-DR), 4 falling edge in Update-DR with command cmd_op/cmd_val,
-- 5 TMS into TLR, 6 rising edge that leaves Update-DR
ruleset act : 0..6; cmd_op : op_t; cmd_val : val_t do
rule "tck"
  (act = 0 -> (tap = T_RTI | tap = T_SHIFT))
  & (act = 1 -> tap = T_RTI)
  & (act = 2 -> tap = T_CAPDR)
  & (act = 3 -> tap = T_SHIFT)
  & (act = 4 -> tap = T_UPDDR)
  & (act = 5 -> tap != T_UPDLO)
  & (act = 6 -> tap = T_UPDLO)
  & ((act != 4 & cmd_op = OP_RD & cmd_val = 0)
     | (act = 4 & !(cmd_op = OP_RD & cmd_val = 1)))
==>
var
  in_flight : boolean;
  ack_edge  : boolean;
  busy      : boolean;
  start     : boolean;
  nw        : word_t;
begin
  in_flight := (req_tgl != ack_sync);
  ack_edge  := (ack_sync != ack_seen);
  busy      := in_flight | pend | xing_rst;

  if act = 4 then
    -- Falling edge: only the request toggle and word move
    start := !cap_busy & !xing_rst;

    if DONE_RULE then
      if host_ok then
        assert (start = seen_done) "host: taken iff captured done 1";
      end;
    else
      assert (seen_busy -> !start) "host: busy 1 captured, yet taken";
      if STRICT_BUSY | !rst_cap then
        assert (!seen_busy -> start) "host: busy 0 captured, yet dropped";
      end;
    end;

    if start then
      -- One access at a time, else the bridge can miss a toggle (a_one_in_flight)
      assert !in_flight "start while an access is in flight";
      assert !g_open "start before the previous access executed";
      g_tag  := (g_tag + 1) % NTAG;
      g_open := true;
      g_exec := false;
      g_old  := false;
      undefine g_rdata;
      nw.op  := cmd_op;
      nw.val := cmd_val;
      nw.tag := g_tag;
      req_tgl  := !req_tgl;
      req_word := nw;
    end;

    -- The host takes its command as started when it captured busy 0
    if !seen_busy then
      h_valid := true;
      h_reset := rst_cap;
      if start then
        h_tag := g_tag;
      else
        undefine h_tag;
      end;
    end;

    upd_start := start;
    host_ok   := true;
    tap := T_UPDLO;
  else
    -- Rising edge
    if act = 2 & !xing_rst then
      -- Capture: the host sees the view before this edge
      if done then
        assert !g_old "done 1 for an access started before TLR";
        assert g_exec "done 1 for an access not executed";
        assert rtag = g_tag "done 1 with a stale answer";
        assert rdata = g_rdata "done 1 with wrong rdata";
        if !DONE_RULE then
          assert h_valid & !isundefined(h_tag) "done 1 with no command taken";
          assert rtag = h_tag "done 1 for another command than the host's";
        end;
      end;
      if !DONE_RULE & !done & !busy & h_valid then
        assert h_reset "done 0, busy 0 after a taken command, no reset";
      end;
      if busy & g_old & in_flight then
        c_busy_old := true;
      end;
      seen_done := done;
      seen_busy := busy;
      rst_cap   := false;
    elsif act = 2 then
      -- Crossing held in reset: the view reads zero, busy reads 1
      seen_done := false;
      seen_busy := true;
      rst_cap   := false;
    end;

    -- Host view (view_rst_n released)
    if !xing_rst then
      if act = 5 then
        clear_view();
      else
        if act = 2 then
          cap_busy := busy;
        end;
        if act = 6 then
          if upd_start then
            pend  := true;
            done  := false;
            ovr   := false;
            undefine rdata;
            undefine rtag;
          elsif cap_busy then
            ovr := true;
          end;
        end;
        if ack_edge & pend & !(act = 6 & upd_start) then
          pend  := false;
          done  := true;
          rdata := ack_rdata;
          rtag  := ack_tag;
        end;
      end;
    end;

    -- Crossing flops (xing_rst_n): Test-Logic-Reset never touches them
    if !xing_rst then
      ack_seen := ack_sync;
      ack_sync := ack_s1;
      ack_s1   := ack_tgl;
    end;

    -- TAP position and host bookkeeping
    if act = 1 then tap := T_CAPDR;
    elsif act = 2 then tap := T_SHIFT;
    elsif act = 3 then tap := T_UPDDR;
    elsif act = 6 then
      tap := T_RTI;
      undefine upd_start;
      undefine seen_done;
      undefine seen_busy;
      rst_cap := false;
    elsif act = 5 then
      tap := T_RTI;
      host_reset_seen();
      g_old := true;
    end;
  end;
end;
end;

-- TRST: asynchronous, clears the TAP and the host view, no TCK edge
rule "trst"
begin
  clear_view();
  -- Held set while the view is in reset
  cap_busy := true;
  tap := T_RTI;
  undefine upd_start;
  host_reset_seen();
  g_old := true;
end;

-- Release of xing_rst_n at a TCK edge
rule "xing_release"
  xing_rst & tap != T_UPDLO
==>
begin
  xing_rst := false;
end;

-- =============================================================================
-- i_clk edge: kd_tap_bridge and the register bus
-- =============================================================================
-- go: the arbiter grants (BRG_REQ) or the target answers (BRG_WAIT) at this edge
ruleset go : boolean do
rule "iclk"
  !brg_rst & (brg = BRG_IDLE -> !go)
==>
var
  new_req : boolean;
begin
  new_req := (brg = BRG_IDLE) & (rq_sync != req_seen);
  if brg = BRG_IDLE then
    if new_req then
      req_seen := rq_sync;
      -- Quasi-static word: reading it undefined means it was not held
      brg_word := req_word;
      undefine req_word;
      brg := BRG_REQ;
    end;
  elsif brg = BRG_REQ then
    if go then
      -- The target acts when it takes the request
      assert g_open "phantom or replayed access";
      assert brg_word.tag = g_tag "access with another Update-DR's word";
      g_open := false;
      g_exec := true;
      if brg_word.op = OP_WR then
        target    := brg_word.val;
        bus_rdata := 0;
      else
        bus_rdata := target;
      end;
      g_rdata := bus_rdata;
      brg := BRG_WAIT;
    end;
  else
    if go then
      ack_rdata := bus_rdata;
      ack_tag   := brg_word.tag;
      ack_tgl   := !ack_tgl;
      undefine bus_rdata;
      undefine brg_word;
      brg := BRG_IDLE;
    end;
  end;
  rq_sync := rq_s1;
  rq_s1   := req_tgl;
end;
end;

rule "brg_release"
  brg_rst
==>
begin
  brg_rst := false;
end;

-- =============================================================================
-- Functional reset: both sides together (i_rst_n & i_por_n)
-- =============================================================================
rule "func_reset"
  FUNC_RESET
==>
begin
  -- An access not yet taken by the target is lost; a taken one stands
  g_open   := false;
  xing_rst := true;
  req_tgl  := false;
  undefine req_word;
  ack_s1   := false;
  ack_sync := false;
  ack_seen := false;
  clear_view();
  cap_busy := true;
  if tap = T_SHIFT | tap = T_UPDDR | tap = T_UPDLO then
    rst_cap := true;
  end;
  brg_rst  := true;
  rq_s1    := false;
  rq_sync  := false;
  req_seen := false;
  brg      := BRG_IDLE;
  undefine brg_word;
  undefine bus_rdata;
  ack_tgl  := false;
  ack_rdata := 0;
  ack_tag  := 0;
  target   := 0;
  g_old    := true;
  -- REGACC shows the host nothing of the reset; only the ghost knows
  h_reset  := true;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "in flight implies pending or toggle in transit"
  (req_tgl != ack_sync) -> (g_open | brg != BRG_IDLE | rq_sync != req_seen
                            | ack_tgl != ack_sync | xing_rst | brg_rst);

-- From every state the host can still see an answer
liveness "done reachable"
  done;

-- From every state the crossing can drain
liveness "crossing drains"
  req_tgl = ack_sync & ack_sync = ack_seen & ack_s1 = ack_sync
  & brg = BRG_IDLE & rq_sync = req_seen & !pend & !xing_rst & !brg_rst;

-- Reached situations, so a pass is not vacuous (a cover not hit is an error)
cover "command dropped with overrun"
  ovr & !pend;
cover "answer arrives after Test-Logic-Reset and is discarded"
  ack_sync != ack_seen & !pend & g_old;
cover "ack in transit while the next scan has captured"
  ack_tgl != ack_sync & tap = T_SHIFT;
cover "functional reset with an access taken by the target"
  !FUNC_RESET | (xing_rst & g_exec & !g_open);
cover "busy 1 captured after Test-Logic-Reset with an access in flight"
  c_busy_old;
