=====================================
Model checking of the ordering rules
=====================================

.. contents::
   :depth: 2

1. Scope
========

Two rules of the block decide order or replay on a link. They are checked
with two Murphi models, run by Rumur 2025.02.02 (Debian package ``rumur``).

* ``model/regacc.m``: the REGACC crossing between TCK and i_clk (design
  review DR-4). It is a model of the messages. Each rule firing is one clock
  edge of one domain.
* ``model/root_order.m``: the order of packets at the network root, pattern
  fetch against inline sends (design review DR-5) and the BIST scheduler's
  packets against both after RUN (BS-2). It is a model of the pipeline.
  Each rule firing is one i_clk cycle.

Both models were written from ``doc/interface/control.rst`` sections 2 and 4,
``doc/interface/fetch_net.rst`` sections 2 and 3, ``doc/interface/proc.rst``
section 7.3, and the RTL files ``rtl/tap/kd_tap.sv``,
``rtl/tap/kd_tap_bridge.sv``, ``rtl/net/kd_net_root.sv``,
``rtl/net/kd_pfetch.sv`` and ``rtl/net/kd_pfetch_unpack.sv``. The REGACC
model follows the RTL with the busy bit and the falling-edge request.

``make -f model/model.mk model`` runs every model configuration and prints
one PASS or FAIL line each. ``make -f model/model.mk model-mutants`` runs the
seeded faults of section 4. Both run outside CI. The generated C is compiled
with ``cc -O2 -mcx16``. Logs and counterexample traces are written to
``build/model/``.

In both models a message or state that a rule does not expect is an
assertion failure. A value read while undefined is an error in Rumur; the
models undefine every field that is idle, so reading a stale field fails.
Every model has ``cover`` properties of the hard cases; a cover not reached
is an error, so a pass is not vacuous.

2. REGACC crossing (DR-4)
=========================

2.1 What is modelled
--------------------

TCK side (``kd_tap``):

* The request toggle and the held request word (operation, write data id and
  a ghost tag naming the Update-DR that started it). Both move at the falling
  edge in Update-DR.
* The two-flop acknowledge synchronizer and the acknowledge-seen flop.
* The host view: pending, done, overrun, rdata and the ghost tag of the
  answer, and the capture-busy flag.
* The rules of control.rst 4.3 in their order. At Capture-DR busy is
  ``in_flight | pending | xing_rst`` and capture-busy loads it. At the falling
  edge in Update-DR a start flips the toggle and loads the word. At the rising
  edge that leaves Update-DR a start sets pending and clears the rest, and
  capture-busy set sets overrun. An acknowledge edge with pending set loads
  done and the answer, and with pending clear it is discarded. Update-DR is
  two rule firings, so i_clk edges fall between its falling edge and the
  next rising edge.
* Test-Logic-Reset by TMS at any rising edge: it clears the host view and the
  capture-busy flag and touches neither toggle nor word. TRST at any time
  clears the host view and holds capture-busy set.
* Functional reset at any time: both sides are cleared together and
  capture-busy is held set. The TCK side and the i_clk side leave reset at
  independent later edges, the TCK side never between the falling edge in
  Update-DR and the next rising edge. An Update-DR while the TCK side is in
  reset starts nothing.

i_clk side (``kd_tap_bridge``):

* The two-flop request synchronizer, the last toggle served, the states
  idle, request and wait, the held answer and the acknowledge toggle.
* The register bus and target: the arbiter grants at any later edge; the
  target acts when it takes the request (write updates its one register,
  read returns it) and answers at any later edge.

Host: at each TCK edge it idles, selects a DR scan, captures, exits to
Update-DR, updates with a command (read, write 0 or write 1), leaves
Update-DR, or enters Test-Logic-Reset. It takes a command as started when
its capture showed busy 0.

2.2 Properties
--------------

* No replay and no phantom: the target takes an access only while the last
  started access is untaken, and only with that access's word (ghost tag).
* One access at a time: Update-DR starts an access only when none is in
  flight and the previous one has been taken.
* Fresh answer: a Capture-DR showing done 1 reports the answer of the last
  started access, which has executed, with the data the target returned, and
  never an access started before the last Test-Logic-Reset or reset.
* Host rule (control.rst 4.4): at Update-DR the scan's command starts if
  and only if its Capture-DR showed busy 0. The "if" half is not checked
  when a functional reset fell between the capture and the update (section
  2.3, decision 2).
* Host attribution: a capture showing done 1 reports the command the host
  last took as started. A capture showing done 0 and busy 0 after such a
  command comes only after a Test-Logic-Reset, TRST or functional reset
  since that command's capture.
* Quasi-static word: the bridge reads the request word once per toggle; the
  model undefines it after that read, so a second read fails.
* Progress (Rumur ``liveness``, from every reachable state some path
  reaches it): done 1 is reachable, and the crossing can drain (toggles
  equal, synchronizers settled, bridge idle, nothing pending).
* Deadlock: no state without a successor that changes it (Rumur default,
  stuttering).

2.3 What the writer had to decide
---------------------------------

1. The first host rule (taken if and only if the capture showed done 1)
   does not hold after Test-Logic-Reset or TRST with an access in flight
   (counterexample in 2.6). The capture now reports busy, and the rule is
   stated on busy. Switch ``DONE_RULE`` checks the first rule.
2. A functional reset that asserts between Capture-DR and Update-DR stops a
   command whose capture showed busy 0 (counterexample in 2.7). REGACC
   cannot foresee it. The host sees it afterwards as done 0 with busy 0, and
   the attribution property checks that this reading always means a reset.
   Switch ``STRICT_BUSY`` checks the rule without this exception.
3. Busy includes the reset of the TCK side of the crossing and capture-busy
   is held set in reset, so a capture in reset shows busy 1 and its update
   is dropped even when the reset ends before it. Without the reset term the
   host rule fails (seeded fault ``mut-busy-ignores-reset``).
4. The two clocks are unrelated, so the model interleaves TCK and i_clk
   edges in every order. A synchronizer is two flops; its delay is any
   number of the other clock's edges. A flop that goes metastable and
   settles to the old value is the same as the other clock's edge coming
   first, so it needs no rule of its own.
5. The target acts when the arbiter grants. A functional reset after the
   grant leaves the effect; before it the access is lost (control.rst 2.2).
6. After Test-Logic-Reset the instruction is IDCODE and a real host scans
   REGACC in again. That scan only adds TCK edges, which the model already
   allows, so the model keeps REGACC selected.
7. Three ghost tags tell the last access from the two before it.

2.4 What it leaves out
----------------------

* The lock. REGACC decodes as BYPASS while the TCK lock is set. The lock
  falls only once, at the first lifecycle result after power-on reset
  (control.rst 8.1), before any access can have started; a lock rising
  between Capture-DR and Update-DR drops the command without overrun, which
  the host sees as BYPASS from then on.
* The error bit of the answer. It travels and clears with rdata and is
  treated the same way.
* Addresses and more than one target register. The side effect of a write
  is the one register; the ghost tag tells accesses apart.
* The recommended wait of 8 TCK cycles. The model allows any timing.
* Falling edges outside Update-DR, which move no crossing state.

2.5 Results
-----------

``make -f model/model.mk model`` gave the following results.

===================================  ======  ============  ==================
Configuration                        Result  States        Run time
===================================  ======  ============  ==================
regacc (functional reset on)         PASS    19,394        under 1 s
regacc-no-func-reset                 PASS    14,146        under 1 s
regacc-done-rule                     error   838 to error  under 1 s
regacc-busy-strict                   error   41 to error   under 1 s
===================================  ======  ============  ==================

The two "error" lines are the counterexamples of sections 2.6 and 2.7. They
break the host rule in the form the switch selects and no other property of
section 2.2. ``make model`` expects these two configurations to keep finding
their errors, so they print PASS when the error is found. No other property
fails in any configuration.

2.6 Counterexample: done rule after Test-Logic-Reset
----------------------------------------------------

Configuration ``regacc-done-rule``. The case, written as scans:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   TCK     Scan A (read): Capture-DR, Update-DR. A starts: toggle flips,
            pending 1.
2   TCK     Test-Logic-Reset. Host view cleared. A stays in flight.
3   TCK     Scan B: Capture-DR with A in flight. Capture-busy 1, captured
            done 0.
4   i_clk   The bridge sees the toggle, the target executes A, answers;
            the acknowledge toggle flips.
5   TCK     Update-DR of B: dropped, overrun 1.
6   TCK     The acknowledge reaches TCK. Pending is 0, so the answer is
            discarded. Nothing is in flight.
7   TCK     Scan C: Capture-DR shows done 0, overrun 1. Capture-busy 0.
8   TCK     Update-DR of C: C starts.
==  ======  =============================================================

After the host's own command B, C's capture showed done 0, yet C started.
Under the done rule the host takes C as dropped and scans C again, so C
executes twice, B never executes, and the host files C's answer as B's. The
captures at steps 3 and 7 show busy 1 and busy 0, so the busy rule tells
them apart. The shortest trace of the current model is the same case with
TRST in place of Test-Logic-Reset.

This case is the unit test ``regacc_busy_tlr`` of ``ctl-tap`` (Test-Logic-Reset
and TRST with write A in flight, write B repeated while busy reads 1, then
A and B each executed once) and the ``tlr_resync`` case of the quadrant
tests.

2.7 Counterexample: functional reset between capture and update
---------------------------------------------------------------

Configuration ``regacc-busy-strict``. The shortest trace found:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   TCK     Scan B: Capture-DR shows busy 0. Capture-busy 0.
2   both    Functional reset: toggles, words and host view cleared,
            capture-busy held set. The TCK side of the crossing is in
            reset.
3   TCK     Update-DR of B: the crossing is in reset, so B starts nothing
            and sets nothing (control.rst 2.2).
==  ======  =============================================================

The host saw busy 0 and takes B as started. B never executes. The next
capture shows done 0 and busy 0, which by control.rst 4.4 tells the host
that B's answer was lost to a reset and its effect is unknown. The
attribution property of 2.2 holds on this trace.

The unit test ``func_reset`` of ``ctl-tap`` covers the neighbouring case: a
capture during the reset shows busy 1, and an update after the reset ends
whose capture fell in it is dropped with overrun.

3. Network root order (DR-5, BS-2)
==================================

3.1 What is modelled
--------------------

One rule firing is one i_clk cycle. All values are computed from the
registers before the edge, then all registers load, as in the RTL.

* Processor: a program of 4 items, each an ENQ descriptor or an inline send,
  of 0, 1 or 2 payload words, presented one at a time in program order. The
  next item may be presented from the cycle after the previous one is
  accepted (the RTL needs at least two), and inline words at any rate.
* Pattern fetch: descriptor queue (depth 2), request queue and unpack queue
  (depth 2 each, pushed together at the descriptor pop), the burst
  generator (one burst per descriptor, issued at any later cycle), AXI data
  in order with any latency, the word sequencer and its output register, the
  open flag, and ``o_fetch_idle`` exactly as in ``kd_pfetch.sv``.
* Read error: one AXI read error per run at any arriving word. The fetch
  enters drain, withdraws requests not accepted, flushes the queues and the
  buffer at the next edge, sends a word already presented for an open packet
  then one abort flit, discards later data, and halts when nothing is
  outstanding and the packet is closed. The processor sees
  ``o_fetch_error`` one edge after the error, aborts one edge later,
  withdraws an ENQ, completes an inline send in progress, and stops.
* Root: request selection as in ``kd_net_root.sv`` (scheduler first once
  the drain flag is clear, then fetch; inline only between packets, no
  fetch request waiting and fetch idle), the drain flag, header flit, mask
  flit, payload from the source of the request, and the central stage,
  which loads only when free. The output buffers keep order, so only their
  room matters; it is free or not at each cycle.
* Scheduler (configuration ``root-order-sched`` only): RUN is written once
  per run at any cycle, since any bus master can write it, so it can fall
  while the processor presents an item. The run pulse comes in the next
  cycle. The scheduler raises its request at any later cycle, the cycle of
  the run pulse included, and after the root takes it presents its one
  payload word, with gaps.
* After a run ends (every item sent, or halted on the error, all queues
  empty) the model starts again, so a stuck state shows as a deadlock.

3.2 Properties
--------------

Each flit is checked as it enters the central stage, which is the order in
which it leaves the root.

* Order: packets leave in program order. An id may be skipped only after a
  read error (a flushed descriptor).
* Order after RUN: the scheduler's header follows the header of every item
  presented before RUN, accepted or still waiting, unless a read error has
  flushed it.
* Whole and not interleaved: after a header come its mask flit, then its
  payload words in order with ``last`` on the final one, all from the same
  packet, before the next header. An abort flit ends a packet only after a
  read error.
* No request opens while a fetched packet is open.
* Idle means nothing in flight: when ``o_fetch_idle`` is high no word is
  outstanding or buffered. ``o_fetch_idle`` does not look at outstanding
  bursts or the pattern buffer; this shows it need not.
* Progress: from every state the run can finish with every packet sent
  (``liveness``). Deadlock: Rumur's stuttering check.

3.3 What the writer had to decide
---------------------------------

1. Queue depths of 2 are the smallest at which a descriptor can wait in the
   descriptor queue while another waits at the root, so an inline send
   meets both. A larger configuration (5 items, depths 3) also runs.
2. The processor's next item comes at the earliest possible cycle, one
   cycle earlier than the RTL, so the race between an accepted descriptor
   and a following inline request is at its tightest.
3. Data moves as words, not 128-bit beats. The unpacker sends at most one
   word per cycle either way; beats change only the latency, which is free.
4. One error per run: only the first error is kept until cleared, and the
   run ends at it.
5. Restart after a run stands for the clear of ``FETCH_CTRL`` and a new
   program.
6. The scheduler sends one packet of one word per run. Order depends only
   on when its request is taken, so a longer packet or a second one adds
   states and no case. ``root-order-sched`` has 3 items, with the read
   error on, to stay within five minutes.

3.4 What it leaves out
----------------------

* The lock and lock abort (fetch_net.rst 2.6 and 3.4).
* The format error of a ``DEST_MASK`` descriptor (fetch_net.rst 2.5). It
  stops the pattern by the same path as a read error.
* Bursts split at 16 beats and 4 KB, the 16-burst and buffer-space limits
  (folded into the free choice of when a burst issues), RID and RRESP
  values other than error or not.
* Destination masks and replication to four routers: a flit leaves the
  central stage when all selected buffers have room, one free choice.
* Functional reset.
* The scheduler's withdrawal of its request (at the lock or an ABORT). The
  root takes a request only in the cycle it is valid, so a withdrawn one is
  never taken.

3.5 Results
-----------

``make -f model/model.mk model`` gave the following results.

=====================  ======  ========  ==========
Configuration          Result  States    Run time
=====================  ======  ========  ==========
root-order             PASS    36,988    13 s
root-order-no-error    PASS    24,240    11 s
root-order-large       PASS    182,637   69 s
root-order-sched       PASS    113,852   78 s
=====================  ======  ========  ==========

``root-order-sched`` was added with the scheduler source and run with
``root-order``, which gave the same state count as before.

``root-order`` is the model as committed (read error on). The RTL rule of
fetch_net.rst 3.2 keeps packets in program order, whole and not
interleaved, and never deadlocks, in all four configurations. With the
scheduler, the drain of fetch_net.rst 3.5 keeps its packet behind every
packet requested before RUN. Both terms of the drain that the model can
break are needed: without the drain flag the scheduler's packet overtakes a
queued descriptor, and without the inline term it overtakes an inline send
that was waiting for fetch to go idle when RUN was written.

Seeded faults (section 4) show which terms the order rests on. Dropping
``o_fetch_idle`` from the inline rule, or the empty descriptor queue from
``o_fetch_idle``, lets an inline send overtake a queued descriptor within
three cycles. Dropping any one of the other terms of ``o_fetch_idle``
(burst not issued, request queue, unpack queue, unpacker active, word
presented, open packet, drain state) was run by hand on an edited copy, not
by a make target, and left order intact: while one of them holds the
root is itself inside a fetched packet or a fetch request is waiting. The
drain term keeps ``o_fetch_idle`` honest as a status bit; without it the
"idle means nothing in flight" property fails.

4. Seeded faults
================

``make -f model/model.mk model-mutants`` applies each fault of the following
table to a copy of a model and runs it. Each must be caught.

===============================  ========================================  =============================================
Fault                            Change                                    Caught by
===============================  ========================================  =============================================
mut-tlr-clears-toggle            TLR clears the request toggle (DR-4       one access at a time (replay follows)
                                 before its fix)
mut-busy-ignores-pending         busy without pending                      host attribution
mut-busy-ignores-reset           busy without the crossing reset           host rule
mut-update-ignores-busy          Update-DR ignores capture-busy            host rule
mut-ack-taken-when-not-pending   acknowledge loads done with pending 0     fresh answer (access before TLR)
mut-ack-sync-stuck               acknowledge synchronizer stuck            cover not reached; done unreachable
mut-inline-ignores-idle          inline rule without fetch idle (DR-5)     order
mut-idle-ignores-desc-queue      fetch idle ignores the descriptor queue   order
mut-no-flush-on-error            queues not flushed on error               deadlock
mut-abort-flit-not-last          abort flit without ``last``               whole packet
mut-sched-ignores-drain          scheduler taken while the drain flag is   order after RUN
                                 set (BS-2)
mut-drain-ignores-inline         drain flag clears with an inline request  order after RUN
                                 waiting
===============================  ========================================  =============================================

The first ten were caught in the run of this target. The two scheduler
faults, run on the ``root-order-sched`` configuration, were caught when
they were added.

5. Commands
===========

* ``apt-get install -y rumur`` (Debian package, version 2025.02.02).
* ``make -f model/model.mk model``: all configurations, one line each.
* ``make -f model/model.mk model-mutants``: the seeded faults.
* ``make -f model/model.mk model MODEL_CONFIGS=regacc``: one configuration.

The regacc configurations run on one thread so that a counterexample is a
shortest one; the root-order configurations run on ``MODEL_THREADS`` (2).
