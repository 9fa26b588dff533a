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
  -- capture and the update, or asserts before a capture that cannot show it
  STRICT_BUSY : false;
  -- Fresh answer checked on every capture showing done 1, busy 1 included
  FRESH_ANY_BUSY : false;
  -- i_clk may stall while the functional reset is held. Off: i_clk runs
  -- through reset (interface 2) and is eight times faster than TCK, so the
  -- i_clk side clears before a second TCK edge.
  ICLK_STALL : false;
  -- Premise of the RTL assertion a_arm_idle checked at every arming edge
  ARM_IDLE : false;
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
  -- i_clk side reset: asserted, then cleared at the next i_clk edge
  brst_t : enum { BR_OFF, BR_HELD, BR_CLEAR };

var
  -- TCK side, xing_rst_n domain
  xing_rst  : boolean;
  xing_cnt  : 0..2;      -- rising edges seen in reset, 0 outside it
  rel_cnt   : 0..3;      -- rising edges seen out of reset, up to 3
  req_tgl   : boolean;
  req_word  : word_t;    -- undefined once the bridge has registered it
  arm       : boolean;   -- also reset by TRST
  -- TCK side, tap_rst_n domain: synchronizers
  live_s1   : boolean;
  live_rst  : boolean;   -- ghost: live_s1 low from a sample of the reset
  xing_live : boolean;
  sent_s1   : boolean;
  req_sent  : boolean;
  ack_s1    : boolean;
  ack_sync  : boolean;
  ack_seen  : boolean;
  -- TCK side, host view (tap_rst_n, and xing_live at rising edges)
  pend      : boolean;
  done      : boolean;
  ovr       : boolean;
  rdata     : val_t;     -- undefined unless done
  rtag      : tag_t;     -- ghost, undefined unless done
  cap_busy  : boolean;
  tap       : tap_t;
  -- i_clk side
  brg_rst   : brst_t;
  held_tck  : boolean;   -- a TCK edge has passed while BR_HELD
  rq_s1     : boolean;
  rq_sync   : boolean;
  req_seen  : boolean;
  brg       : brg_t;
  brg_word  : word_t;    -- undefined while idle
  bus_rdata : val_t;     -- target answer, undefined unless BRG_WAIT
  ack_tgl   : boolean;
  ack_rdata : val_t;     -- held answer, no reset
  ack_tag   : tag_t;     -- ghost
  target    : val_t;     -- the one register of the target
  -- Host and ghosts
  seen_done : boolean;   -- done captured in this scan, undefined outside it
  seen_busy : boolean;   -- busy captured in this scan, undefined outside it
  host_ok   : boolean;   -- done rule: host has scanned a command
  rst_cap   : boolean;   -- reset this scan's capture could not show
  rst_unseen : boolean;  -- functional reset not yet shown by xing_live
  rst_async : boolean;   -- functional reset asserted since the last rising edge
  view_async : boolean;  -- captured bits changed since the last rising edge
  h_valid   : boolean;   -- host has a command it takes as started
  h_tag     : tag_t;     -- its tag, undefined when it was not started
  h_reset   : boolean;   -- TLR, TRST or reset since that command
  w_sent    : boolean;   -- request word sent and not yet registered
  g_open    : boolean;   -- last started access not yet executed
  g_tag     : tag_t;     -- tag of the last started access
  g_exec    : boolean;   -- last started access executed
  g_rdata   : val_t;     -- its expected answer, undefined until executed
  g_old     : boolean;   -- last started access began before the last TLR
                         -- or TRST

-- =============================================================================
-- Helpers
-- =============================================================================
procedure clear_view();
begin
  pend     := false;
  done     := false;
  ovr      := false;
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

function busy_now() : boolean;
begin
  return (req_sent != ack_sync) | pend | !xing_live;
end;

-- Bridge and target in reset; the held answer is not touched
procedure clear_bridge();
begin
  rq_s1    := false;
  rq_sync  := false;
  req_seen := false;
  brg      := BRG_IDLE;
  undefine brg_word;
  undefine bus_rdata;
  ack_tgl  := false;
  target   := 0;
end;

-- =============================================================================
-- Start state: after power-on reset, both sides released
-- =============================================================================
startstate "por"
begin
  xing_rst := false;
  xing_cnt := 0;
  rel_cnt  := 3;
  req_tgl  := false;
  undefine req_word;
  arm      := false;
  live_s1  := true;
  live_rst := false;
  xing_live := true;
  sent_s1  := false;
  req_sent := false;
  ack_s1   := false;
  ack_sync := false;
  ack_seen := false;
  clear_view();
  cap_busy := false;
  tap      := T_RTI;
  brg_rst  := BR_OFF;
  held_tck := false;
  clear_bridge();
  undefine ack_rdata;
  undefine ack_tag;
  host_reset_seen();
  rst_unseen := false;
  rst_async := false;
  view_async := false;
  h_valid  := false;
  undefine h_tag;
  w_sent   := false;
  g_open   := false;
  g_tag    := 0;
  g_exec   := false;
  undefine g_rdata;
  g_old    := false;
end;

-- =============================================================================
-- TCK edges: kd_tap flops from the values before the edge
-- =============================================================================
-- act: 0 idle, 1 select (RTI to Capture-DR), 2 capture, 3 rising edge that
-- enters Update-DR with command cmd_op/cmd_val, 4 falling edge in Update-DR,
-- 5 TMS into TLR, 6 rising edge that leaves Update-DR.
-- slow_live, slow_sent: the first stage of u_live_sync or u_sent_sync keeps
-- its old value when a functional reset asserted inside its window.
ruleset act : 0..6; cmd_op : op_t; cmd_val : val_t;
        slow_live : boolean; slow_sent : boolean do
rule "tck"
  (act = 0 -> (tap = T_RTI | tap = T_SHIFT))
  & (act = 1 -> tap = T_RTI)
  & (act = 2 -> tap = T_CAPDR)
  & (act = 3 -> tap = T_SHIFT)
  & (act = 4 -> tap = T_UPDDR)
  & (act = 5 -> tap != T_UPDLO)
  & (act = 6 -> tap = T_UPDLO)
  & ((act != 3 & cmd_op = OP_RD & cmd_val = 0)
     | (act = 3 & !(cmd_op = OP_RD & cmd_val = 1)))
  & ((slow_live | slow_sent) -> (act != 4 & rst_async))
  & (ICLK_STALL | !held_tck)
==>
var
  in_flight : boolean;
  ack_edge  : boolean;
  busy      : boolean;
  armed     : boolean;
  start     : boolean;
  start_upd : boolean;
  nw        : word_t;
begin
  in_flight := (req_sent != ack_sync);
  ack_edge  := (ack_sync != ack_seen);
  busy      := in_flight | pend | !xing_live;
  start_upd := (act = 6) & !cap_busy;

  if act = 4 then
    -- Falling edge: only the request toggle moves, from the arm flag
    start := arm;
    cover "functional reset disarms an access"
      !FUNC_RESET | (!start & !seen_busy & xing_rst);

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
      -- The bridge would miss a toggle or replay a word
      assert !g_open "start before the previous access executed";
      g_tag  := req_word.tag;
      g_open := true;
      g_exec := false;
      g_old  := false;
      undefine g_rdata;
      w_sent := true;
      req_tgl := !req_tgl;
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

    host_ok := true;
    held_tck := (brg_rst = BR_HELD);
    tap := T_UPDLO;
  else
    -- Rising edge
    if act = 2 then
      -- Capture: the host sees the view before this edge
      assert !view_async "capture of a view that a reset is changing";
      if done & (FRESH_ANY_BUSY | !busy) then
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
      cover "busy 1 captured after Test-Logic-Reset with an access in flight"
        busy & g_old & in_flight;
      cover "busy 0 captured after a functional reset asserted"
        !FUNC_RESET | (!busy & rst_unseen);
      seen_done := done;
      seen_busy := busy;
      rst_cap   := rst_unseen;
    end;

    -- Arm and request word at the edge that enters Update-DR, both held
    -- in reset by xing_rst_n
    if act = 3 then
      armed := !cap_busy & !xing_rst;
      if armed then
        if ARM_IDLE & xing_live & rel_cnt = 3 then
          assert !in_flight & !pend "armed while an access is in flight";
        end;
        assert !w_sent "request word reloaded before the bridge took it";
        nw.op  := cmd_op;
        nw.val := cmd_val;
        nw.tag := (g_tag + 1) % NTAG;
        req_word := nw;
      end;
      arm := armed;
    else
      arm := false;
    end;

    -- Host view: cleared while xing_live is low, and at TLR
    if !xing_live then
      clear_view();
      cap_busy := true;
    else
      if act = 5 then
        clear_view();
        cap_busy := false;
      else
        if act = 2 then
          cap_busy := busy;
        end;
        if act = 6 then
          if start_upd then
            pend  := true;
            done  := false;
            ovr   := false;
            undefine rdata;
            undefine rtag;
          else
            ovr := true;
          end;
        end;
        if ack_edge & pend & !start_upd then
          pend  := false;
          done  := true;
          rdata := ack_rdata;
          rtag  := ack_tag;
        end;
      end;
    end;

    -- Synchronizers (tap_rst_n): a functional reset reaches none of them
    ack_seen := ack_sync;
    ack_sync := ack_s1;
    ack_s1   := ack_tgl;
    req_sent := sent_s1;
    if !slow_sent then
      sent_s1 := req_tgl;
    end;
    if live_rst then
      rst_unseen := false;
    end;
    cover "xing_live falls at the third edge"
      !FUNC_RESET | (slow_live & live_s1);
    xing_live := live_s1;
    if !slow_live then
      live_s1  := !xing_rst;
      live_rst := xing_rst;
    else
      live_rst := false;
    end;
    rst_async  := false;
    view_async := false;
    held_tck   := (brg_rst = BR_HELD);

    if xing_rst & xing_cnt < 2 then
      xing_cnt := xing_cnt + 1;
    end;
    if !xing_rst & rel_cnt < 3 then
      rel_cnt := rel_cnt + 1;
    end;

    -- TAP position and host bookkeeping
    if act = 1 then tap := T_CAPDR;
    elsif act = 2 then tap := T_SHIFT;
    elsif act = 3 then tap := T_UPDDR;
    elsif act = 6 then
      tap := T_RTI;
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

-- TRST: asynchronous, clears the TAP, the host view and its synchronizers
-- and the arm flag, no TCK edge
rule "trst"
begin
  if arm & tap = T_UPDDR then
    -- TRST at the arming edge can leave a part of the word loaded
    undefine req_word;
  end;
  cover "TRST with an access armed"
    arm & tap = T_UPDDR;
  arm := false;
  clear_view();
  cap_busy  := true;
  live_s1   := false;
  live_rst  := false;
  xing_live := false;
  sent_s1   := false;
  req_sent  := false;
  ack_s1    := false;
  ack_sync  := false;
  ack_seen  := false;
  rst_unseen := false;
  tap := T_RTI;
  host_reset_seen();
  g_old := true;
end;

-- Release of xing_rst_n at a rising TCK edge, the second after the pins
-- at the earliest
rule "xing_release"
  xing_rst & xing_cnt = 2 & tap != T_UPDLO
==>
begin
  xing_rst := false;
  xing_cnt := 0;
end;

-- =============================================================================
-- i_clk edge: kd_tap_bridge and the register bus
-- =============================================================================
-- go: the arbiter grants (BRG_REQ) or the target answers (BRG_WAIT) at this edge
ruleset go : boolean do
rule "iclk"
  brg_rst != BR_CLEAR & ((brg_rst = BR_HELD | brg = BRG_IDLE) -> !go)
==>
var
  new_req : boolean;
begin
  if brg_rst = BR_HELD then
    -- Synchronous reset; the held answer keeps its value
    clear_bridge();
    brg_rst  := BR_CLEAR;
    held_tck := false;
  else
    new_req := (brg = BRG_IDLE) & (rq_sync != req_seen);
    if brg = BRG_IDLE then
      if new_req then
        req_seen := rq_sync;
        -- Quasi-static word: reading it undefined means it was not held
        brg_word := req_word;
        undefine req_word;
        w_sent := false;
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
end;

rule "brg_release"
  brg_rst = BR_CLEAR
==>
begin
  brg_rst := BR_OFF;
end;

-- =============================================================================
-- Functional reset: both sides together (i_rst_n & i_por_n)
-- =============================================================================
rule "func_reset"
  FUNC_RESET
==>
var
  old_done : boolean;
  old_busy : boolean;
  old_ovr  : boolean;
begin
  old_done := done;
  old_busy := busy_now();
  old_ovr  := ovr;

  -- An access not yet taken by the target is lost; a taken one stands
  g_open   := false;
  w_sent   := false;

  -- TCK side: xing_rst_n flops at once, the host view through xing_live
  if !xing_rst then
    rst_async := true;
  end;
  xing_rst := true;
  xing_cnt := 0;
  rel_cnt  := 0;
  req_tgl  := false;
  undefine req_word;
  arm      := false;

  -- i_clk side: held until its next edge
  brg_rst  := BR_HELD;
  held_tck := false;

  rst_cap  := true;
  rst_unseen := true;
  -- REGACC shows the host nothing of the reset; only the ghost knows
  h_reset  := true;

  if done != old_done | busy_now() != old_busy | ovr != old_ovr then
    view_async := true;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "in flight implies pending or toggle in transit"
  (req_tgl != ack_sync) -> (g_open | brg != BRG_IDLE | rq_sync != req_seen
                            | ack_tgl != ack_sync | xing_rst
                            | brg_rst != BR_OFF);

-- From every state the host can still see an answer
liveness "done reachable"
  done;

-- From every state the crossing can drain
liveness "crossing drains"
  req_tgl = req_sent & sent_s1 = req_tgl & req_tgl = ack_sync
  & ack_sync = ack_seen & ack_s1 = ack_sync & brg = BRG_IDLE
  & rq_sync = req_seen & !pend & !xing_rst & brg_rst = BR_OFF
  & xing_live & live_s1;

-- Reached situations, so a pass is not vacuous (a cover not hit is an error)
cover "command dropped with overrun"
  ovr & !pend;
cover "answer arrives after Test-Logic-Reset and is discarded"
  ack_sync != ack_seen & !pend & g_old;
cover "ack in transit while the next scan has captured"
  ack_tgl != ack_sync & tap = T_SHIFT;
cover "functional reset with an access taken by the target"
  !FUNC_RESET | (xing_rst & g_exec & !g_open);
