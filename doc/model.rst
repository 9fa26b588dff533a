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
model follows the RTL with the arm flag, the request toggle at the falling
edge in Update-DR, and the host view cleared through ``xing_live``.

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

* The request word (operation, write data id and a ghost tag naming the
  Update-DR that started it) and the arm flag, both loaded at the rising
  edge that enters Update-DR when the capture-busy flag is clear. The word
  is held in functional reset. The arm flag is cleared by TRST and by a
  functional reset and is cleared again at the next rising edge.
* The request toggle, which flips at the falling edge in Update-DR from the
  arm flag alone and is cleared by a functional reset.
* The synchronizers of ``kd_tap``, each two flops at rising edges and reset
  by TRST only: ``u_sent_sync`` (request toggle), ``u_ack_sync``
  (acknowledge toggle), the acknowledge-seen flop and ``u_live_sync``
  (``xing_rst_n``, giving ``xing_live``). The first stage of ``u_live_sync``
  or ``u_sent_sync`` may keep its old value at the first rising edge after a
  functional reset asserts, so ``xing_live`` falls at the second or third
  edge.
* The host view: pending, done, overrun, rdata and the ghost tag of the
  answer, and the capture-busy flag. Busy is ``in_flight | pending |
  !xing_live`` with ``in_flight`` the difference of the two synchronized
  toggles.
* The rules of control.rst 4.3 in their order. At Capture-DR capture-busy
  loads busy. At the rising edge that leaves Update-DR capture-busy clear
  sets pending and clears the rest, and capture-busy set sets overrun. An
  acknowledge edge with pending set loads done and the answer, and with
  pending clear it is discarded. While ``xing_live`` is low the view is
  cleared at every rising edge and capture-busy is held set.
* Test-Logic-Reset by TMS at any rising edge clears the host view and the
  capture-busy flag and touches neither toggle nor word. TRST at any time
  clears the host view, the arm flag and the synchronizers and holds
  capture-busy set. TRST between the edge that arms an access and the
  falling edge may leave part of a word loaded, so the model makes the word
  undefined.
* Functional reset at any time. The toggle, the word and the arm flag clear
  at once. The TCK side leaves reset right after a rising edge, at the
  second rising edge after the assertion or later, and never between the
  falling edge in Update-DR and the next rising edge.

i_clk side (``kd_tap_bridge``):

* The two-flop request synchronizer, the last toggle served, the states
  idle, request and wait, the held answer and the acknowledge toggle.
* The synchronous reset: the bridge, the target register and the
  acknowledge toggle clear at the first i_clk edge after the functional
  reset asserts, and the held answer keeps its value. At most one TCK edge
  falls between the assertion and that i_clk edge (decision 8).
* The register bus and target: the arbiter grants at any later edge; the
  target acts when it takes the request (write updates its one register,
  read returns it) and answers at any later edge.

Host: at each TCK edge it idles, selects a DR scan, captures, enters
Update-DR with a command (read, write 0 or write 1), takes the falling edge
in Update-DR, leaves Update-DR, or enters Test-Logic-Reset. It takes a
command as started when its capture showed busy 0.

2.2 Properties
--------------

* No replay and no phantom: the target takes an access only while the last
  started access is untaken, and only with that access's word (ghost tag).
* One access at a time: the toggle flips only when the previous access has
  been taken or lost, and the word is loaded only when the bridge has
  registered the word last sent.
* Fresh answer: a Capture-DR showing done 1 and busy 0 reports the answer of
  the last started access, which has executed, with the data the target
  returned, and never an access started before the last Test-Logic-Reset or
  TRST.
* Whole capture: no bit that Capture-DR loads changes between rising edges
  when a functional reset asserts.
* Host rule (control.rst 4.4): at the falling edge in Update-DR the scan's
  command starts if and only if its Capture-DR showed busy 0. The "if" half
  is not checked when a functional reset asserted after the capture, or
  before it without yet having brought ``xing_live`` low (decision 2).
* Host attribution: a capture showing done 1 and busy 0 reports the command
  the host last took as started. A capture showing done 0 and busy 0 after
  such a command comes only after a Test-Logic-Reset, TRST or functional
  reset since that command's capture.
* Quasi-static word: the bridge reads the request word once per toggle; the
  model undefines it after that read and after a reset, so a second read,
  or a read of a word that TRST may have torn, fails.
* Progress (Rumur ``liveness``, from every reachable state some path
  reaches it): done 1 is reachable, and the crossing can drain (toggles and
  their copies equal, synchronizers settled, ``xing_live`` high, bridge
  idle, nothing pending).
* Deadlock: no state without a successor that changes it (Rumur default,
  stuttering).

Switch ``ARM_IDLE`` also checks the premise of the RTL assertion
``a_arm_idle``: an access is armed only with nothing in flight and pending
clear while ``xing_live`` is high and ``xing_rst_n`` has been high at the
three rising edges before.

2.3 What the writer had to decide
---------------------------------

1. The first host rule (taken if and only if the capture showed done 1)
   does not hold after Test-Logic-Reset or TRST (counterexample in 2.6). The
   capture reports busy, and the rule is stated on busy. Switch
   ``DONE_RULE`` checks the first rule.
2. A functional reset stops a command whose capture showed busy 0 when it
   asserts after the capture, or before it but less than two or three edges
   before (counterexample in 2.7). REGACC cannot foresee it. The host sees
   it afterwards as done 0 with busy 0, and the attribution property checks
   that this reading always means a reset. Switch ``STRICT_BUSY`` checks the
   rule without this exception.
3. Busy includes ``!xing_live`` and capture-busy is held set while it is
   low, so a capture in that time shows busy 1 and its update is dropped.
   Without the term the host rule fails (seeded fault
   ``mut-busy-ignores-reset``).
4. The two clocks are unrelated, so the model interleaves TCK and i_clk
   edges in every order. A synchronizer is two flops; its delay is any
   number of the other clock's edges. A flop that goes metastable and
   settles to the old value is the same as the other clock's edge coming
   first. Within the TCK domain this does not hold for a functional reset,
   which two first stages can sample apart at one edge, so each has its own
   choice.
5. The target acts when the arbiter grants. A functional reset after the
   grant leaves the effect; before it the access is lost (control.rst 2.2).
6. After Test-Logic-Reset the instruction is IDCODE and a real host scans
   REGACC in again. That scan only adds TCK edges, which the model already
   allows, so the model keeps REGACC selected.
7. Three ghost tags tell the last access from the two before it.
8. i_clk runs during reset and is eight times faster than TCK (interface
   section 2), so the model lets at most one TCK edge pass before the i_clk
   side clears. Without this bound the TCK side can leave reset, see its
   own new toggle against the old acknowledge and start a second access
   (switch ``ICLK_STALL``, 2.8).
9. A capture before ``xing_live`` falls may show done 1 for an answer that
   arrived before the reset. Its data is right, so the model checks it as
   any other answer. The fresh-answer property holds only for captures
   with busy 0 (2.9), which are the only ones whose done the host reads.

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
* Power-on reset, which the start state stands for.
* The TCK edge that TRST's synchronized release holds in reset. The model
  releases TRST at once, which is the same as TRST asserting one edge
  later.
* A word torn by TRST at an edge other than the arming edge, where the
  word's load enable is low.

2.5 Results
-----------

``make -f model/model.mk model`` gave the following results on one thread.

=========================  =============  =================  ==========
Configuration              Result         States             Run time
=========================  =============  =================  ==========
regacc                     PASS           754,522            46 s
regacc-no-func-reset       PASS           11,612             under 1 s
regacc-done-rule           error          286 to error       under 1 s
regacc-busy-strict         error          158 to error       under 1 s
regacc-fresh-any-busy      error          37,222 to error    under 1 s
regacc-iclk-stall          error          82,335 to error    1 s
regacc-arm-idle            PASS           754,522            48 s
=========================  =============  =================  ==========

The first four "error" lines are the counterexamples of sections 2.6 to
2.9. Each breaks the property that its switch selects and no other, and
``make model`` prints PASS when the error is found. ``regacc-arm-idle``
passes with the premise of section 2.10. No other property fails in any
configuration, and every cover is reached in ``regacc``.

2.6 Counterexample: done rule after TRST
----------------------------------------

Configuration ``regacc-done-rule``. The shortest trace found:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   async   TRST. Host view cleared, ``xing_live`` low, capture-busy set.
2   TCK     Scan A: Capture-DR with ``xing_live`` low. Busy 1, done 0.
3   TCK     Update-DR of A: nothing armed, overrun 1.
4   TCK     Scan B: Capture-DR shows busy 0, done 0.
5   TCK     Update-DR of B: B is armed and starts.
==  ======  =============================================================

After the host's own command A, B's capture showed done 0, yet B started.
Under the done rule the host takes B as dropped and scans it again. The
case with Test-Logic-Reset and an access in flight (scan A started, TLR,
scan B dropped while A is in flight, scan C taken with done 0) fails the
same way. The busy rule tells both apart.

These cases are the unit test ``regacc_busy_tlr`` of ``ctl-tap``
(Test-Logic-Reset and TRST with write A in flight, write B repeated while
busy reads 1, then A and B each executed once) and the ``tlr_resync`` case
of the quadrant tests.

2.7 Counterexample: functional reset between capture and update
---------------------------------------------------------------

Configuration ``regacc-busy-strict``. The shortest trace found:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   TCK     Scan B: Capture-DR shows busy 0. Capture-busy 0.
2   TCK     Rising edge into Update-DR: B's word loaded, B armed.
3   async   Functional reset: toggle, word and arm flag cleared.
4   TCK     Falling edge in Update-DR: not armed, nothing sent.
==  ======  =============================================================

The host saw busy 0 and takes B as started. B never executes. A later
capture shows done 0 and busy 0, which by control.rst 4.4 tells the host
that B's answer was lost to a reset and its effect is unknown. The same
holds when the reset asserts one or two edges before the capture, while
``xing_live`` is still high. The attribution property holds on these
traces.

The unit test ``func_reset`` of ``ctl-tap`` covers the neighbouring case: a
capture while ``xing_live`` is low shows busy 1, and an update after it is
dropped with overrun.

2.8 Counterexample: i_clk stalled through a functional reset
------------------------------------------------------------

Configuration ``regacc-iclk-stall``. Outside the stated clocking, the
shortest trace found is:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   both    Access A executes and answers; the acknowledge toggle is 1.
            Test-Logic-Reset.
2   async   Functional reset. The TCK side clears its toggle. The i_clk
            side takes no edge.
3   TCK     Capture shows busy 0 (``xing_live`` still high). The TCK side
            leaves reset. Access B is armed and sent; toggle 1.
4   TCK     Both synchronized toggles read 1, so nothing is in flight. The
            next capture shows busy 0 and arms C, reloading the word
            before the bridge has registered B's.
==  ======  =============================================================

Once the i_clk side clears, its acknowledge falls and the TCK side would
count it as an answer. The bound of decision 8 rules this out, and it
holds only while i_clk runs during reset.

2.9 Counterexample: stale answer with busy 1
--------------------------------------------

Configuration ``regacc-fresh-any-busy`` checks the fresh answer on every
capture showing done 1. The shortest trace found:

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   both    Access A executes and answers. Test-Logic-Reset. Scan B
            captures busy 0.
2   async   Functional reset before B enters Update-DR. B is not armed.
3   i_clk   The bridge clears; the acknowledge toggle returns to 0.
4   TCK     B leaves Update-DR: pending set. ``xing_live`` falls at the
            third edge.
5   TCK     The acknowledge edge from the reset meets pending: done 1 with
            A's held answer.
6   TCK     Capture shows done 1, busy 1, with A's answer.
==  ======  =============================================================

This is the case of control.rst 4.5: the word is whole and busy reads 1,
so the host repeats its command and reads no answer from this capture.

2.10 Premise of a_arm_idle
--------------------------

Without the three edges after the release of ``xing_rst_n`` the check
fails, and the shortest trace found is given in the following table.

==  ======  =============================================================
#   Clock   Event and effect
==  ======  =============================================================
1   both    Access A executes and answers. Test-Logic-Reset.
2   async   Functional reset, shorter than one TCK period, asserting just
            before rising edge E1.
3   TCK     E1: the first stage of ``u_live_sync`` keeps its old value;
            the acknowledge first stage takes 1 before the i_clk side
            clears.
4   TCK     E2: Capture-DR shows busy 0. ``xing_rst_n`` is released.
5   TCK     E3 enters Update-DR. ``xing_live`` is still high, the request
            copy reads 0 and the acknowledge copy 1, so ``in_flight`` is 1
            while the access is armed.
==  ======  =============================================================

The access is sent whole, the bridge has already cleared, and the view is
cleared at the next edges, so no functional property fails (configuration
``regacc``). The RTL assertion therefore holds only once ``xing_rst_n`` has
been high at the three rising edges before the arming edge, by which time
both synchronized toggles have settled, and the model checks it in that
form.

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
mut-tlr-clears-toggle            TLR clears the request toggle (DR-4       one access at a time (word reloaded)
                                 before its fix)
mut-busy-ignores-pending         busy without pending                      host attribution
mut-busy-ignores-reset           busy without ``!xing_live``               host rule
mut-update-ignores-busy          arming ignores capture-busy               host rule
mut-toggle-from-update           toggle flips from Update-DR and           quasi-static word (reset word sent)
                                 capture-busy, not from the arm flag
mut-view-reset-direct            functional reset clears the host view     whole capture
                                 at once
mut-ack-taken-when-not-pending   acknowledge loads done with pending 0     fresh answer (access before TLR)
mut-ack-sync-stuck               acknowledge synchronizer stuck            cover not reached
mut-inline-ignores-idle          inline rule without fetch idle (DR-5)     order
mut-idle-ignores-desc-queue      fetch idle ignores the descriptor queue   order
mut-no-flush-on-error            queues not flushed on error               deadlock
mut-abort-flit-not-last          abort flit without ``last``               whole packet
mut-sched-ignores-drain          scheduler taken while the drain flag is   order after RUN
                                 set (BS-2)
mut-drain-ignores-inline         drain flag clears with an inline request  order after RUN
                                 waiting
===============================  ========================================  =============================================

The first three REGACC faults keep their lines. ``mut-busy-ignores-pending``
and ``mut-busy-ignores-reset`` edit the new busy line, whose reset term is
now ``!xing_live``, and the second no longer edits the capture taken in
reset, which the model no longer has. ``mut-update-ignores-busy`` edits the
arming line, because the falling edge no longer reads capture-busy.
``mut-toggle-from-update`` and ``mut-view-reset-direct`` undo the two
changes of the new structure. With the first, an update that spans a short
functional reset flips the toggle with the word still in reset and sends
it; with the second, a capture just after the reset asserts loads a view
that is being cleared.

All fourteen faults were caught in one run of this target.

5. Commands
===========

* ``apt-get install -y rumur`` (Debian package, version 2025.02.02).
* ``make -f model/model.mk model``: all configurations, one line each.
* ``make -f model/model.mk model-mutants``: the seeded faults.
* ``make -f model/model.mk model MODEL_CONFIGS=regacc``: one configuration.

The regacc configurations run on one thread so that a counterexample is a
shortest one; the root-order configurations run on ``MODEL_THREADS`` (2).
