=========================================
Network Router and Scan Endpoint
=========================================

The router ``kd_net_router`` and the scan endpoint ``kd_scan_ep`` are the far
tops of the scan network. Four routers fan the root's stimulus out to 32
endpoints. Each endpoint unpacks stimulus onto up to 64 scan chains of its
core, compares the unload under a mask, keeps logs, and answers READ packets
on the response ring. Their ports are given in the interface specification,
sections 3.2 and 3.3. Link protocol, packet formats and the response format
are in its section 4. Unit constants are in ``kd_ep_pkg``.

Both tops run on ``i_clk``. Each synchronizes the release of ``i_rst_n``
locally through ``kd_rst_sync``, so its logic leaves reset two clock edges
after ``i_rst_n`` rises. While in reset every ready output is low and every
valid output is low.

1. Router
=========

1.1 Replication
---------------

Router ``r`` (``i_router_id`` = ``r``) copies a packet to output ``j`` when
bit ``8r+j`` of the packet's mask flit is set. Both header flits and the
payload go unchanged to every selected output, including ``last`` and
``abort``. Unselected outputs see nothing of the packet. Every output keeps
packet and flit order.

A flit leaves the input buffer only when every selected output has taken it
into its output buffer. A stalled output therefore stalls the packet for
every output, and the outputs that keep up continue once it drains.

1.2 Packet framing
------------------

A packet is every flit up to and including a flit with ``last`` or
``abort`` set. The flit after that is the next packet's first header flit.
The mask is the packet's second flit, whatever its ``abort`` bit. The
following cases are consumed without output:

* A packet whose router byte of the mask (bits ``8r+7`` to ``8r``) is zero.
* A packet that ends at its first flit (it has no mask).

1.3 Buffers and throughput
--------------------------

The input buffer holds ``ROUTER_IN_DEPTH`` (6) flits and lowers ``o_ready``
while its free space is below ``LINK_ROUND_TRIP`` (4). ``o_ready`` is a flop
output. Behind the input buffer one staging register holds the flit being
replicated, so the header can wait for its mask without a bubble. Each
output has a buffer of ``ROUTER_OUT_DEPTH`` (5) flits followed by a
``kd_skid``, so ``o_valid`` and ``o_flit`` are flop outputs.

When every selected output's ready stays high, the router forwards one flit
per cycle with no bubble between packets. A flit taken at the input is
presented at the outputs four cycles later when the router is empty and,
for a first header flit, its mask flit has arrived.

1.4 Reset
---------

Reset empties every buffer and drops packets in flight. A reset of the
router alone cuts the packets it held, so the endpoints see a packet without
its end. The root and the routers share one functional reset in a quadrant,
so this happens only when the whole network is reset.

2. Scan endpoint
================

2.1 Structure
-------------

Stimulus enters a ``kd_fifo`` of ``EP_FIFO_DEPTH`` (32) flits. Its ready is a
flop output, low while the free space is below ``LINK_ROUND_TRIP`` (4). A
parser takes one flit per cycle. It applies CONFIG writes, deals SHIFT
payload words to three bit buffers (stimulus S, expected E, mask M), and
takes READ snapshots. A funnel shifter cuts one ``E``-bit slice per kind per
shift. A shift sequencer drives the core interface and the capture
sequence. A four-stage compare pipeline accumulates the fails of the current
SHIFT, which are merged into the logs when the SHIFT completes. A ring stage
passes response traffic on and inserts the endpoint's own answers.

The parser starts a packet only when the previous packet has fully taken
effect: its shifts done, its compares merged, its capture sequence finished
and any change of ``E`` or ``L`` settled. Packets therefore take effect
strictly in stream order.

2.2 Packet acceptance
---------------------

A packet is addressed to the endpoint when mask bit ``i_ep_id`` is set. A
packet not addressed to it is consumed with no effect. A packet that ends at
its first flit is consumed with no effect. Framing follows ``last`` and
``abort`` as for the router.

The parser checks the first header flit of an addressed packet against the
rules of the following table. A packet that fails its check is consumed
and ignored whole, and sets the format error. An abort flit inside it also
sets the abort error.

=========  ==================================================================
Type       Accepted when
=========  ==================================================================
CONFIG     ``length`` is even
SHIFT      ``length`` equals ``n * ceil(E*L/32)``, where ``n`` is the number
           of kinds present (0 to 3)
CAPTURE    ``length`` is zero
READ       ``length`` is one
other      Never
=========  ==================================================================

Fields ``flags`` are ignored. The kind bits and the capture bit are used by
SHIFT only.

After the check the packet's payload is counted. A payload that ends
(``last``) before ``length`` words, or runs past them, is a framing error.
It sets the format error. Its extra words are consumed. What a framing error
does to the packet's work is given with each type below. A CAPTURE whose mask
flit does not carry ``last`` runs no capture.

A flit with ``abort`` ends an addressed packet and sets the abort error. Its
data word is not used, except that a mask flit with ``abort`` is still read
as the mask to decide whether the packet is addressed.

2.3 CONFIG registers
--------------------

A CONFIG payload is pairs of words: a register index (``ep_reg_e``) and the
data. Each pair takes effect when its data word is taken, in order. A pair
with an index outside ``ep_reg_e`` or data outside the register's range is
ignored and sets the format error. Pairs before a framing error or an abort
stay applied. The registers are given in the following table.

=====  ========  ======  =======  ============================================
Index  Name      Access  Reset    Fields and range
=====  ========  ======  =======  ============================================
0x0    CHAINS    WO      1        Chain count ``E``, 1 to 64
0x1    LENGTH    WO      1        Shift length ``L``, 1 to 65,535
0x2    CAPMODE   WO      0        Bit 0 mode (``capture_mode_e``), bits 15:8
                                  launch-to-capture gap ``G``; other bits zero
0x3    DEAD      WO      0        Bits 7:0 dead cycles ``D``; other bits zero
0x4    CTRL      WO      \-       Bit 0 clear logs, bit 1 clear pattern
                                  counter (``EP_CTRL_*``); other bits zero.
                                  Pulses, never stored
=====  ========  ======  =======  ============================================

Clear logs clears the per-chain fails, the first-fail record, the fail count,
the format error, the abort error and the merge count. Clear pattern counter
sets the pattern counter to zero. A CTRL write with both bits set does both.
A CTRL word also sets the format error if it is illegal, and then does
nothing. The registers are written only by CONFIG packets and are not
readable, except through their effect.

2.4 SHIFT
---------

A SHIFT runs ``L`` shifts. Each kind present contributes its slice ``k`` to
shift ``k``. Slice bit ``c`` is bit ``(k*E + c) mod 32`` of the kind's word
``floor((k*E + c) / 32)``, counting the kind's own words from zero. The pad
bits after the last slice are discarded.

Without S the chains are fed zeros. Without E nothing is compared. Without M
every bit of chains 0 to ``E-1`` is compared. Chains ``E`` to 63 are fed
zeros and never compared.

Shift ``k`` happens when the words holding slice ``k`` of every present kind
have arrived, at most one shift per cycle. A SHIFT without kinds shifts once
per cycle.

A SHIFT completes when its ``L`` shifts are done and its payload ended
exactly at ``length`` words. Its fails are then merged into the logs, and it
is counted as a pattern if E is present. If the capture bit is set the
capture sequence follows. A SHIFT ended by an abort, a framing error or the
lock stops shifting at once. Its fails are discarded, the pattern counter is
unchanged and no capture follows. Shifts already made are not undone.

2.5 Core interface timing
-------------------------

Every output to the core is a flop output gated by ``i_lock`` (2.10).

At every rising edge of ``i_clk`` at which ``o_shift_en`` is high, every chain
shifts by one position towards position 0. ``o_scan_in[c]`` enters the far
end of chain ``c``, and ``i_scan_out[c]``, the flop at position 0, is the
unload bit of that shift. The endpoint samples ``i_scan_out`` at that edge.
``o_scan_in`` is zero in every cycle with ``o_shift_en`` low.

``o_scan_en`` is low after reset. It rises in the cycle after the mask flit
of an accepted SHIFT is taken, so it is high in every cycle with
``o_shift_en`` high. It also rises at the end of every capture sequence. It
stays high between packets until a capture sequence or the lock lowers it.
After the lock it stays low until one of these two events.

A SHIFT's capture sequence starts at least one cycle after its last
``o_shift_en`` cycle, once its compares are merged. A CAPTURE packet's
sequence starts in the cycle after its mask flit is taken. Cycle ``n`` = 0 is
the first cycle of the sequence, and ``o_scan_en`` is low in it. The core
applies its capture at each rising edge that ends a cycle with ``o_cap_en``
high. The sequence is given in the following table.

==============  ==========================  ==================================
Mode            ``o_cap_en`` high at        ``o_scan_en`` low for
==============  ==========================  ==================================
Stuck-at        ``n = D``                   ``n = 0`` to ``2D``
Launch-off-     ``n = D`` (launch) and      ``n = 0`` to ``2D + G + 1``
capture         ``n = D + G + 1`` (capture)
==============  ==========================  ==================================

``o_scan_en`` is high again in the cycle after the last low one, so ``D``
dead cycles separate scan enable from each side of the pulses. With ``G`` = 0
the two pulses are on consecutive cycles. ``o_cap_en`` must drive a
synchronous enable or the enable of a latch-based clock gate, never a clock.

2.6 Compare and fail rule
-------------------------

Unload bit ``c`` of shift ``k`` fails exactly when E is present, ``c`` is
below ``E``, the mask bit is 1 (or M is absent), and the unload bit differs
from expected slice ``k`` bit ``c``. The unload of a SHIFT is what the core
captured before that SHIFT, the response to the previous pattern.

2.7 Logs
--------

The logs are kept as in the following table.

================  ===========================================================
Log               Rule
================  ===========================================================
Chain fails       64 sticky bits. Bit ``c`` is set by a completed SHIFT with
                  a fail on chain ``c``.
Pattern counter   32 bits, wraps. Incremented by each completed SHIFT that
                  carries E, whether it failed or not.
First fail        Recorded by the first completed SHIFT with a fail while no
                  first fail is held. Pattern is the pattern counter before
                  that SHIFT's increment. Slice is the lowest failing ``k``;
                  chain is the lowest failing ``c`` in that slice.
Fail count        32 bits, adds the failing bits of each completed SHIFT,
                  saturating at all ones.
Format error      Sticky. Set by the cases of 2.2, 2.3 and 2.4.
Abort error       Sticky. Set by an abort flit of an addressed packet, by a
                  SHIFT or CAPTURE taken while locked, and by a lock abort.
Merge count       8 bits, saturating. Counts replaced snapshots (2.8).
================  ===========================================================

The pattern counter numbers compares from zero. Pattern ``n`` in the first
fail record is the ``n``-th compared SHIFT after the counter was cleared,
whose unload is the response to the pattern loaded by the SHIFT before it.

2.8 READ and response
---------------------

A READ takes a snapshot of the logs when its tag word is taken. By the rule
of 2.1 every earlier packet has then taken full effect. The snapshot is
answered on the ring with the response packet of the interface
specification, section 4.3. Status bit 0 is set when any chain fail bit is
set. FIRST_PAT and FIRST_LOC are zero while no first fail is held.

The endpoint holds one snapshot waiting to be sent and one being sent. A
snapshot counts as sent in the cycle the ring starts inserting its header.
A READ whose snapshot meets a waiting snapshot replaces it, and the merge
count is incremented before the new snapshot is taken, so the new STATUS
word shows it. When the ring starts sending the waiting snapshot in the same
cycle, the old one is sent and the new one waits, with no merge.

The merge count saturates at 255. A READ ended by an abort or a framing
error is not answered.

2.9 Ring
--------

The ring input buffer holds ``RING_IN_DEPTH`` (6) flits and lowers
``o_ring_ready`` while its free space is below ``LINK_ROUND_TRIP``. The
output goes through a ``kd_skid``, so ``o_ring_valid`` and ``o_ring_flit``
are flop outputs. Packets are never cut. A packet on the output runs to its
``last`` or ``abort`` flit before another starts.

At a packet boundary the output takes a waiting pass-through packet or the
waiting own packet. When both wait, priority alternates: after an own
packet the pass-through packet wins, after a pass-through packet the own
packet wins. After reset the own packet has priority. The own packet is one
``resp_hdr_t`` flit (``PKT_RESP``, ``i_ep_id``, reserved zero, length
``RESP_WORDS``) and eight words with ``last`` on the final one. A waiting own
packet therefore waits for at most the packet in progress and one more
pass-through packet. With the output ready high both run at one flit per
cycle.

2.10 Lock
---------

``o_scan_en``, ``o_shift_en``, ``o_cap_en`` and ``o_scan_in`` are each the AND
of a flop and ``NOT i_lock``, so they go low in the cycle ``i_lock`` rises.
``i_lock`` is a flop output in the ``i_clk`` domain. A glitch at the AND can
occur only just after a rising edge and settles within the cycle, and the
core samples these outputs only at the next rising edge (or, for
``o_cap_en``, in the low phase of a clock-gate latch), so no false shift or
capture results.

The endpoint registers ``i_lock`` once for its control. In the cycle after
``i_lock`` rises it aborts a SHIFT in progress (shifting, waiting for data or
waiting for its compares) or a capture sequence. The abort error is set, the
SHIFT's fails are discarded, the rest of its payload is consumed and
ignored, and no capture pulse follows. A SHIFT whose compares were already
merged keeps them, so a lock inside its capture sequence leaves the pattern
counted. A SHIFT or CAPTURE whose mask flit is taken while the registered
lock is high is consumed without effect and sets the abort error. CONFIG and
READ work as usual, and the ring is unaffected.

2.11 Reset
----------

Reset returns the CONFIG registers to their reset values, clears the logs,
the pattern counter and the snapshots, and empties the input FIFO, the bit
buffers and the ring buffers. A packet being sent on the ring is cut. The
endpoints of a quadrant share the hub's functional reset, so this happens
only when the whole network is reset.

3. Verification
===============

The unit tests are in ``dv/unit/far`` and run with ``make -f
dv/unit/far/far.mk test`` from the repository root. They are built with
Verilator ``--binary --timing --assert`` and random initial state. Every run
sets its seed (``SEEDS``, default 1 and 2), has a cycle watchdog, and prints
PASS or FAIL. The router test runs once per router id.

The tests are listed in the following table.

==================  ===========================================================
Test                Checks
==================  ===========================================================
tb_kd_net_router    Random packets with random masks (single bit, broadcast,
                    zero router byte, random), lengths 0 to 200 and aborts
                    with and without ``last``, and random stalls on every
                    output. Each selected output gets every flit in order and
                    unselected outputs get none. One-flit packets and
                    zero-byte packets are dropped. Reset in mid-traffic and a
                    packet in the first cycle after it.
tb_kd_scan_ep       A core model of 64 circular chains of length ``L`` with a
                    fixed capture function and stuck-at defects, and a packet
                    builder and reference model written from this section.
                    Every E in {1, 2, 31, 32, 33, 63, 64} with every L in {1,
                    2, 31, 32, 33, 1000}, then E = 2 with L = 65,535, the
                    longest chain, with random kinds, random masks and
                    random capture modes, dead cycles and gaps. Full chain
                    state at every capture, capture timing, every READ answer
                    word, first fail, READ placement before a clear, merges
                    and merge saturation, format errors of every kind, abort
                    flits, lock in a load and in a capture sequence, and
                    reset in mid-traffic. Random ring traffic checks
                    pass-through order and alternating insertion.
==================  ===========================================================

The measured figures of ``make -f dv/unit/far/far.mk test`` are given in the
following table.

==========================================  ==================================
Measurement                                 Result
==========================================  ==================================
Endpoint, E = 64, L = 1,000, three kinds,   6,002 flits in 6,003 cycles
one SHIFT at full input rate
Router, 20 broadcast packets of 102 flits,  2,040 flits in 2,055 cycles,
every output ready                          including drain
==========================================  ==================================
