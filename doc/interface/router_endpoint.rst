=========================================
Network Router and Scan Endpoint
=========================================

The router ``kd_net_router`` and the scan endpoint ``kd_scan_ep`` are the far
tops of the scan network. Four routers fan the root's stimulus out to 32
endpoints. Each endpoint unpacks stimulus onto up to 64 scan chains of its
core, compares the unload under a mask, keeps logs, and answers READ packets
on the response ring. Section 2 describes the uncompressed mode, section 3
the compressed mode and section 4 logic BIST. Their ports are given in the interface specification,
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
passes response traffic on and inserts the endpoint's own answers. In the
compressed mode (section 3) a ring generator and phase shifter feed the
chains, and a chain mask and an XOR compactor sit in front of the compare.

The parser starts a packet only when the previous packet has fully taken
effect: its shifts done, its compares merged, its capture sequence finished
and any change of ``E``, ``L`` or the CONFIG register settled. Packets
therefore take effect strictly in stream order.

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
           of kinds present (0 to 3). In the compressed mode the length of
           3.3 applies instead.
CAPTURE    ``length`` is zero
READ       ``length`` is one
other      Never
=========  ==================================================================

In the uncompressed mode the ``flags`` field is ignored. In the compressed
mode a SHIFT reads flags bit 0 (3.3), and the other flag bits are ignored.
The kind bits and the capture bit are used by SHIFT only.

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
0x5    CONFIG    WO      0x100    Bit 0 mode, bits 11:8 ``CI`` 1 to 8, bits
                                  21:16 ``W`` 0 to 63; other bits zero (3.2)
=====  ========  ======  =======  ============================================

Indices 0x6 to 0xB are the logic BIST registers of 4.2.

Clear logs clears the per-chain fails, the first-fail record, the fail count,
the format error, the abort error, the merge count, the LBIST fail and bits 0
to 5 of the LBIST status (4.5). Clear pattern counter
sets the pattern counter to zero. A CTRL write with both bits set does both.
A legal CONFIG register write that changes the mode clears the logs in the
same way (3.2).
A CTRL word also sets the format error if it is illegal, and then does
nothing. The registers are written only by CONFIG packets and are not
readable, except through their effect.

2.4 SHIFT
---------

This section and 2.6 describe the uncompressed mode. Payload, timing and
compare of the compressed mode are given in 3.3 to 3.8. A SHIFT runs ``L``
shifts. Each kind present contributes its slice ``k`` to shift ``k``. Slice
bit ``c`` is bit ``(k*E + c) mod 32`` of the kind's word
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

==============  ============================  ================================
Mode            ``o_cap_en`` high at          ``o_scan_en`` low for
==============  ============================  ================================
Stuck-at        ``n = D``                     ``n = 0`` to ``2D``
Launch-off-     ``n = D`` (launch) and        ``n = 0`` to ``2D + G + 1``
capture         ``n = D + G + 1`` (capture)
==============  ============================  ================================

``o_scan_en`` is high again in the cycle after the last low one, so ``D``
dead cycles separate scan enable from each side of the pulses. With ``G`` = 0
the two pulses are on consecutive cycles. ``o_cap_en`` must drive a
synchronous enable or the enable of a latch-based clock gate, never a clock.

2.6 Compare and fail rule
-------------------------

Unload bit ``c`` of shift ``k`` fails exactly when E is present, ``c`` is
below ``E``, the mask bit is 1 (or M is absent), and the unload bit differs
from expected slice ``k`` bit ``c``. The unload of a SHIFT is what the core
captured before that SHIFT, the response to the previous pattern. In the
compressed mode the rule of 3.8 takes the place of this one.

2.7 Logs
--------

The logs are kept as in the following table. The compressed mode keeps
output fails in place of chain fails and records an output in the first
fail (3.9).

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
LBIST fail        Sticky. Set by a failing LBIST compare (4.5).
================  ===========================================================

The pattern counter numbers compares from zero. Pattern ``n`` in the first
fail record is the ``n``-th compared SHIFT after the counter was cleared,
whose unload is the response to the pattern loaded by the SHIFT before it.

The fail count is ``FAIL_COUNT_W`` bits wide. This parameter of
``kd_scan_ep`` defaults to 32 (``DATA_W``), and the shipped build uses the
default. Narrower counts, 1 to 31 bits, exist for verification only, so that
a test can reach saturation. Such a count saturates at 2^FAIL_COUNT_W − 1
and is zero-extended into the FAIL_COUNT word. Elaboration fails for a width
outside 1 to 32.

2.8 READ and response
---------------------

A READ takes a snapshot of the logs when its tag word is taken. By the rule
of 2.1 every earlier packet has then taken full effect. The snapshot is
answered on the ring with the response packet of the interface
specification, section 4.3. Status bit 0 is set when any chain fail bit or
the LBIST fail (4.5) is set. Status bit 3 gives the mode the logs were taken in (3.9). FIRST_PAT and
FIRST_LOC are zero while no first fail is held.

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
``RESP_WORDS``) and eleven words with ``last`` on the final one. A waiting own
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

Reset returns the CONFIG registers to their reset values, which select the
uncompressed mode. It clears the logs, the pattern counter, the
snapshots and the LBIST state (4.8), and empties the input FIFO, the bit buffers and the ring
buffers. A packet being sent on the ring is cut. The
endpoints of a quadrant share the hub's functional reset, so this happens
only when the whole network is reset.

3. Compressed mode
==================

3.1 Structure
-------------

In the compressed mode each slice of a SHIFT carries ``CI`` stimulus bits
(1 to 8), which are injected into a 32-bit ring generator. A phase shifter
feeds every chain the XOR of three generator cells. On the unload side a
chain mask, sent with each SHIFT, blocks chosen chains, and a fixed XOR
compactor folds the unload of chains 0 to ``E-1`` into ``CO`` (8) compacted
bits per shift. The expected and mask fields of a slice are 8 bits wide and
apply to the compacted bits. The generator and the compactor are separate
modules, because logic BIST will reuse them as its pattern generator and in
front of its signature register.

The parser, bit buffers, sequencer, compare pipeline, logs and ring serve
both modes. The uncompressed mode of section 2 is unchanged bit for bit, and
it still ignores the header flags. It remains the diagnosis mode, because
its logs name the failing chain.

The tables of this section define the generator, the phase shifter and the
compactor. Software encodes patterns from them, and the reference model
types them from here. The generated block of ``kd_ep_pkg`` holds the same
tables for the RTL, and ``make comp-tables`` checks that the two agree.

3.2 CONFIG register
-------------------

Register ``CONFIG`` (index 0x5, ``EP_REG_CONFIG``) selects the mode. Its
fields are given in the following table. The reset value is 0x0000_0100.

=======  =====  =====  ======================================================
Bits     Field  Reset  Range
=======  =====  =====  ======================================================
0        MODE   0      0 uncompressed, 1 compressed (``ep_mode_e``)
11:8     CI     1      Injector count, 1 to 8
21:16    W      0      Warm-up cycles, 0 to 63
others          0      Zero (``CONFIG_LEGAL``)
=======  =====  =====  ======================================================

A data word with ``CI`` of 0 or above 8, or with any other bit set, is
illegal. Like every illegal CONFIG pair (2.3) it is ignored whole and sets
the format error. ``CI`` and ``W`` are checked and stored in both modes and
used only in the compressed mode.

A legal write whose ``MODE`` differs from the stored one clears the logs
as a CTRL clear logs does (2.3), so the logs of the two modes are not merged.
The pattern counter is kept. A legal write that leaves ``MODE`` as it is
clears nothing, even when it changes ``CI`` or ``W``. A snapshot taken
before the write is sent as it was taken.

A change of ``MODE``, ``CI`` or ``W`` applies from the next packet. As for
``E`` and ``L``, the parser starts no packet until the length check of 3.3
reflects the new values (2.1).

3.3 Header flag and payload
---------------------------

Header bit 20 (``pkt_hdr_t`` flags bit 0, ``HDR_FLAG_CMASK``) is the
chain-mask flag ``CMASK``. The root copies it from ``pkt_spec_t`` flags bit
0, which is bit 0 of the imm16 of ENQ and SEND, so pattern fetch and the
root need no change. Only a SHIFT in the compressed mode reads ``CMASK``.
Header bits 23:21, the flags of other packet types and every flag in the
uncompressed mode are ignored.

The payload of a compressed SHIFT is laid out as in the following table.

==============================  ===============================================
Words                           Content
==============================  ===============================================
0 and 1, when ``CMASK`` is set  Chain mask. Word 0 holds chains 31:0 and word
                                1 chains 63:32. Bit ``c`` set blocks chain
                                ``c``.
Then                            ``W + L`` slices, packed densely
==============================  ===============================================

Without ``CMASK`` no chain is blocked. The chain mask applies to the unload
of its own SHIFT, which is the response to the pattern loaded by the SHIFT
before it. Mask bits of chains ``E`` to 63 have no effect.

A slice holds the fields of the kinds present, in the order of the following
table, starting at its least significant bit.

=====  ==========  =====  =====================================================
Field  Present     Width  Use
=====  ==========  =====  =====================================================
S      ``kind_s``  CI     Bit ``i`` is injected at injector ``i``
E      ``kind_e``  8      Bit ``j`` is the expected value of compacted bit
                          ``j``
M      ``kind_m``  8      Bit ``j`` set includes compacted bit ``j`` in the
                          compare
=====  ==========  =====  =====================================================

The slice width is ``SW = CI*s + 8*e + 8*m``, where ``s``, ``e`` and ``m``
are the kind bits, and it is at most ``SLICE_MAX_W`` (24). Bit ``b`` of
slice ``t`` is bit ``(t*SW + b) mod 32`` of slice word
``floor((t*SW + b) / 32)``, where slice words are counted from zero after
the chain-mask words. Software pads the last word with zeros, and the endpoint ignores the
pad bits. The E and M fields of the warm-up slices (``t < W``) are present
and ignored.

A compressed SHIFT is accepted when its length is ``2*CMASK +
ceil((W+L)*SW/32)``. Any other length is a format error, and the packet is
consumed and ignored (2.2). As an example, with ``CI`` = 4, all three kinds,
``CMASK`` set, ``W`` = 8 and ``L`` = 1,000, the slice width is 20 and the
length is 2 + ceil(1,008 × 20 / 32) = 632. Slice 0 then holds S in bits 3:0,
E in bits 11:4 and M in bits 19:12 of slice word 0, and slice 1 starts at
bit 20.

Without S nothing is injected, the generator stays at zero and the chains
are fed zeros. Without E nothing is compared and the SHIFT is not counted as
a pattern. Without M every compacted bit is compared. A SHIFT with no kinds
has a slice width of zero and a length of ``2*CMASK``. It takes one empty
slice per cycle, so it runs ``W`` warm-up cycles and then ``L`` shifts of
zeros, and compares nothing. Its empty slices need no payload word, so with
``CMASK`` set they may start before its chain-mask words arrive.

3.4 Generator
-------------

The generator state is ``g[31:0]``. It is cleared to zero when a compressed
SHIFT is accepted, in the cycle its mask flit is taken. In each cycle that
takes a slice the state advances once, and in any other cycle it holds:

``g_next[i] = g[(i+1) mod 32] ^ f[i] ^ u[i]``

Term ``f[i]`` is ``g[src]`` when cell ``i`` is the destination of a
feedback tap from cell ``src``, and zero otherwise. Term ``u[i]`` is bit
``n`` of the slice's S field when cell ``i`` is the cell of injector ``n``
with ``n < CI``, and zero otherwise or without S. The generator therefore
shifts towards cell 0, and cell 0 feeds cell 31.

Written as ``g_next = A·g ^ B·s`` over GF(2), the characteristic polynomial
of ``A`` is the primitive polynomial

``p(x) = x^32 + x^28 + x^26 + x^25 + x^22 + x^19 + x^16 + x^12 + 1``

(``GEN_CHAR_POLY``, 0x1_1649_1001). Without injection the generator runs
through all 2\ :sup:`32` - 1 nonzero states. The feedback taps are given in
the following table. No cell is the destination or the source of more
than one tap, and no tap ends at an injector cell.

================  ===========
Destination cell  Source cell
================  ===========
3                 30
4                 21
19                16
25                19
================  ===========

The injector cells are given in the following table. Injectors ``CI`` to 7
inject nothing.

========  ====
Injector  Cell
========  ====
0         30
1         14
2         22
3         6
4         26
5         10
6         18
7         2
========  ====

3.5 Timing
----------

A compressed SHIFT takes slices 0 to ``W+L-1`` in order, at most one per
cycle, each once the words holding it have arrived. Slices 0 to ``W-1`` are
the warm-up. They advance the generator with ``o_shift_en`` low, while
``o_scan_in`` stays zero. Slice ``W+k`` makes shift ``k``, for ``k`` = 0 to
``L-1``. In that cycle ``o_shift_en`` is high, and chain ``c`` below ``E``
is fed the XOR of its three cells (3.6) taken from the state after slice
``W+k`` has advanced the generator, injection included. Chains ``E`` to 63
are fed zeros. With ``W`` = 0 the first shift therefore already depends on
the S bits of slice 0.

In closed form, with ``g(0) = 0`` and ``g(t+1) = A·g(t) ^ B·s(t)``, chain
``c`` receives ``a(c)·g(W+k+1)`` at shift ``k``, where ``a(c)`` is the cell
mask of chain ``c``. A care bit at chain ``c``, position ``k`` is thus one
linear equation in the S bits of slices 0 to ``W+k``. Shift ``k`` loads
chain position ``k`` and unloads the bit captured there, as in 2.4 and 2.5.
The unload of shift ``k`` is compacted (3.7) and compared with the E and M
fields of slice ``W+k`` (3.8). ``o_scan_en`` follows 2.5 and is high during
the warm-up.

3.6 Phase shifter
-----------------

The three generator cells of each chain are given in the following table,
with their cell mask ``PS_CELLS[c]``. Each cell feeds six chains.
With the generator running free, no chain sees the sequence of another chain,
or that sequence moved by 1 to 65,598 cycles, the longest compressed SHIFT.
In terms of 3.5, ``a(d)`` differs from ``a(c)·A^n`` for every pair of chains
``c`` and ``d`` and every ``n`` from 0 to 65,598. The table was found by
``dv/comp/gen_comp_tables.py`` with phase-shifter seed 198, and the feedback
taps with tap seed 1.

=====  ==========  ==========
Chain  Cells       Cell mask
=====  ==========  ==========
0      15, 18, 21  0x00248000
1      1, 3, 14    0x0000400A
2      22, 23, 31  0x80C00000
3      3, 13, 21   0x00202008
4      7, 12, 30   0x40001080
5      6, 13, 21   0x00202040
6      8, 11, 14   0x00004900
7      0, 4, 31    0x80000011
8      6, 7, 17    0x000200C0
9      1, 18, 30   0x40040002
10     9, 21, 24   0x01200200
11     1, 10, 26   0x04000402
12     4, 5, 23    0x00800030
13     9, 12, 18   0x00041200
14     8, 14, 27   0x08004100
15     1, 5, 30    0x40000022
16     6, 11, 27   0x08000840
17     17, 19, 28  0x100A0000
18     0, 20, 26   0x04100001
19     11, 19, 23  0x00880800
20     3, 27, 28   0x18000008
21     0, 4, 15    0x00008011
22     7, 18, 19   0x000C0080
23     5, 6, 10    0x00000460
24     10, 15, 26  0x04008400
25     7, 10, 25   0x02000480
26     11, 26, 29  0x24000800
27     9, 17, 19   0x000A0200
28     3, 7, 26    0x04000088
29     2, 5, 29    0x20000024
30     1, 22, 31   0x80400002
31     6, 16, 20   0x00110040
32     11, 12, 24  0x01001800
33     23, 24, 25  0x03800000
34     14, 16, 17  0x00034000
35     2, 24, 28   0x11000004
36     15, 29, 30  0x60008000
37     0, 23, 30   0x40800001
38     3, 5, 22    0x00400028
39     0, 11, 27   0x08000801
40     0, 13, 28   0x10002001
41     3, 13, 29   0x20002008
42     8, 12, 29   0x20001100
43     4, 16, 28   0x10010010
44     14, 19, 31  0x80084000
45     6, 21, 29   0x20200040
46     9, 15, 22   0x00408200
47     2, 17, 27   0x08020004
48     8, 9, 27    0x08000300
49     2, 13, 16   0x00012004
50     12, 15, 20  0x00109000
51     4, 5, 17    0x00020030
52     8, 18, 21   0x00240100
53     9, 16, 23   0x00810200
54     2, 25, 31   0x82000004
55     10, 25, 26  0x06000400
56     10, 13, 14  0x00006400
57     22, 24, 25  0x03400000
58     1, 20, 25   0x02100002
59     7, 16, 18   0x00050080
60     8, 12, 22   0x00401100
61     19, 20, 31  0x80180000
62     4, 20, 28   0x10100010
63     2, 24, 30   0x41000004
=====  ==========  ==========

3.7 Compactor
-------------

Compacted bit ``j`` of shift ``k`` is the XOR of the unload bits of that
shift over every chain ``c`` below ``E`` whose chain-mask bit is clear and
whose column has bit ``j`` set. The columns (``CMP_COLUMN[c]``) are given in
the following table. Chains 0 to 55 take the 56 columns of weight 3 in
lexicographic order. Chains 56 to 63 take the eight columns of weight 5 that
hold five consecutive outputs, modulo 8, starting at output ``c - 56``.

=====  =============  ======
Chain  Outputs        Column
=====  =============  ======
0      0, 1, 2        0x07
1      0, 1, 3        0x0B
2      0, 1, 4        0x13
3      0, 1, 5        0x23
4      0, 1, 6        0x43
5      0, 1, 7        0x83
6      0, 2, 3        0x0D
7      0, 2, 4        0x15
8      0, 2, 5        0x25
9      0, 2, 6        0x45
10     0, 2, 7        0x85
11     0, 3, 4        0x19
12     0, 3, 5        0x29
13     0, 3, 6        0x49
14     0, 3, 7        0x89
15     0, 4, 5        0x31
16     0, 4, 6        0x51
17     0, 4, 7        0x91
18     0, 5, 6        0x61
19     0, 5, 7        0xA1
20     0, 6, 7        0xC1
21     1, 2, 3        0x0E
22     1, 2, 4        0x16
23     1, 2, 5        0x26
24     1, 2, 6        0x46
25     1, 2, 7        0x86
26     1, 3, 4        0x1A
27     1, 3, 5        0x2A
28     1, 3, 6        0x4A
29     1, 3, 7        0x8A
30     1, 4, 5        0x32
31     1, 4, 6        0x52
32     1, 4, 7        0x92
33     1, 5, 6        0x62
34     1, 5, 7        0xA2
35     1, 6, 7        0xC2
36     2, 3, 4        0x1C
37     2, 3, 5        0x2C
38     2, 3, 6        0x4C
39     2, 3, 7        0x8C
40     2, 4, 5        0x34
41     2, 4, 6        0x54
42     2, 4, 7        0x94
43     2, 5, 6        0x64
44     2, 5, 7        0xA4
45     2, 6, 7        0xC4
46     3, 4, 5        0x38
47     3, 4, 6        0x58
48     3, 4, 7        0x98
49     3, 5, 6        0x68
50     3, 5, 7        0xA8
51     3, 6, 7        0xC8
52     4, 5, 6        0x70
53     4, 5, 7        0xB0
54     4, 6, 7        0xD0
55     5, 6, 7        0xE0
56     0, 1, 2, 3, 4  0x1F
57     1, 2, 3, 4, 5  0x3E
58     2, 3, 4, 5, 6  0x7C
59     3, 4, 5, 6, 7  0xF8
60     0, 4, 5, 6, 7  0xF1
61     0, 1, 5, 6, 7  0xE3
62     0, 1, 2, 6, 7  0xC7
63     0, 1, 2, 3, 7  0x8F
=====  =============  ======

3.8 Compare and fail rule
-------------------------

Compacted bit ``j`` of shift ``k`` fails exactly when E is present, bit
``j`` of the M field of slice ``W+k`` is 1 (or M is absent), and the
compacted bit differs from bit ``j`` of the E field of slice ``W+k``. This
is the compressed form of the fail invariant. The per-chain rule of 2.6
holds in the uncompressed mode only.

Every column has odd weight and no two columns are equal, which gives the
following guarantees within one shift. An erroneous bit is an unload bit
that differs from its fault-free value.

* One, two or three chains with an erroneous bit, none of them blocked, with
  all eight compacted bits compared, always give a fail.
* An unknown bit on a blocked chain never causes a fail. An unknown bit on
  an unblocked chain never causes a fail when M clears every output of its
  column.
* A single erroneous bit on a chain that is not blocked, and whose outputs
  are not all masked, fails on every compared output of its column, provided
  every other bit that reaches those outputs is known and fault-free.
* Masking the outputs of one unknown chain leaves five outputs compared for
  a weight-3 chain and three for a weight-5 chain. A single erroneous chain
  stays visible beside it, except a weight-3 chain whose column lies inside
  the unknown chain's weight-5 column (10 such chains for each weight-5
  column).

Nothing else is guaranteed, because compaction aliases. Two cases show it:

* Four erroneous chains whose columns XOR to zero give no fail. Chains 0,
  11, 27 and 40 (outputs {0,1,2}, {0,3,4}, {1,3,5} and {2,4,5}) are one such
  set.
* Two erroneous chains whose columns differ only on masked outputs give no
  fail. With chain 39 (outputs {2,3,7}) unknown and masked by clearing M
  bits 2, 3 and 7, chains 0 ({0,1,2}) and 1 ({0,1,3}) in error together
  flip outputs 2 and 3 only, both masked.

3.9 Logs and response
---------------------

In the compressed mode the logs of 2.7 are kept with the changes of the
following table. The format error, abort error and merge count are
unchanged.

================  ===========================================================
Log               Rule in the compressed mode
================  ===========================================================
Output fails      8 sticky bits. Bit ``j`` is set by a completed SHIFT with a
                  fail on compacted bit ``j``.
Pattern counter   As in 2.7.
First fail        Recorded as in 2.7. Slice is the lowest failing shift
                  index ``k``, which is the chain position and never the
                  payload slice number ``W+k``. Chain is the lowest failing
                  output ``j`` in that shift.
Fail count        Adds the failing compacted bits of each completed SHIFT,
                  saturating at all ones.
================  ===========================================================

The response words change as in the following table. Every other word and
field is as given in the interface specification, section 4.3.

==========  ==================================================================
Word        Content in the compressed mode
==========  ==================================================================
STATUS      Bit 0 any output fail bit set. Bit 3 (``RESP_ST_COMP_BIT``) is
            1, the logs were taken in the compressed mode.
FIRST_LOC   Bit 31 valid, bits 18:16 output ``j``, bits 21:19 zero, bits
            15:0 shift index ``k``
CHAIN_LO    Bits 7:0 output fails, bits 31:8 zero
CHAIN_HI    Zero
==========  ==================================================================

STATUS bit 3 is the stored ``MODE`` when the snapshot is taken, so it is 0
in the uncompressed mode. Because a change of mode clears the logs, every
log in a snapshot was gathered in the mode that bit 3 gives.

3.10 Abort, framing error, lock and reset
-----------------------------------------

A compressed SHIFT ends early in the same way as an uncompressed one (2.4,
2.10), in its chain-mask words, in its warm-up or in its shifts:

* An abort flit, a framing error or the lock stops it at once. Its fails
  are discarded, the pattern counter is unchanged and no capture follows.
  Shifts already made are not undone. The abort or format error is set as
  in 2.2 and 2.10.
* A compressed SHIFT whose mask flit is taken while the registered lock is
  high is consumed without effect and sets the abort error. While locked
  nothing reaches the chains (2.10).
* A SHIFT completes when its ``W+L`` slices are taken and its payload ended
  exactly at ``length`` words. Its fails are then merged and its capture
  sequence follows as in 2.4.
* Reset returns CONFIG to 0x0000_0100 (uncompressed, ``CI`` = 1, ``W`` = 0),
  clears the generator and acts as in 2.11. While in reset ``o_ready`` and
  ``o_ring_ready`` are low, so no input accepts a transfer.

The next compressed SHIFT clears the generator again, so an aborted one
leaves nothing behind.

3.11 Verification
-----------------

The compressed mode is tested on its own endpoint bench
``tb_kd_scan_ep_comp``, which shares the core model and the packet tasks of
the bench of section 5, and on the quadrant bench (test plan, section 2).
Its reference model is ``kd_comp_ref_pkg``, written from this section. The
model
types the tables of 3.4, 3.6 and 3.7 from this document and does not read
``kd_ep_pkg``. The core model can capture unknown values. The model marks
every unload bit known or unknown through stuck-at and launch-off-capture
captures, and asserts that no compared compacted bit has an unknown input.
The core model draws the unknown values from the test's seed, and each
pattern with unknowns runs twice with opposite draws and must pass both
times. The cases are listed in the following table.

================  ============================================================
Case              Checks
================  ============================================================
comp_config       CONFIG reset value, legal and illegal words (``CI`` of 0,
                  9 and 15, every bit outside the fields), a mode change
                  clearing the logs, a same-mode write with new ``CI`` and
                  ``W`` clearing nothing, and a SHIFT right after each write
                  using the new length.
comp_gen          Chain inputs against the model for every ``CI`` from 1 to
                  8, ``W`` of 0, 1 and 63, every E in {1, 2, 31, 32, 33, 63,
                  64} with every L in {1, 2, 31, 32, 33, 1000}, all eight
                  kind sets, with and without ``CMASK``.
comp_payload      Lengths one word short and one long, ``CMASK`` set in the
                  uncompressed mode (ignored, so mask words there make a
                  format error), random header flags in both modes, and a
                  READ ending at its mask flit.
comp_detect       One to three erroneous unblocked chains in a shift always
                  fail. The two aliasing cases of 3.8 give no fail.
comp_unknown      Unknowns blocked by the chain mask or masked by M bits,
                  with two opposite draws per pattern. A single erroneous
                  bit beside them fails as 3.8 states.
comp_logs         Output fail bits, fail count, STATUS bit 3, and the first
                  fail with ``W`` = 63, ``L`` = 65,535 and the first
                  failing shift at 65,500, which must record 65,500. The
                  mixed-mode case of a compressed fail followed by an
                  uncompressed fail, with a mode change between them.
comp_abort        Abort flits, framing errors and lock in the chain-mask
                  words, the warm-up and the shifts. Lock after the last
                  shift while the compares drain. Reset in mid-SHIFT and a
                  compressed SHIFT in the first cycle after reset.
comp_uncomp       The uncompressed mode after a switch back, with random
                  header flags, against the model of section 2.
comp_mix          A random mix of compressed and uncompressed packets and
                  mode changes with no waits between them.
================  ============================================================

The uncompressed cases of section 5 keep running unchanged. The compressed
mode has four targets, each with its own
make target and a seeded subset in CI. They are given in the following
table.

===============  ==============================================================
Make target      Pass criterion
===============  ==============================================================
comp-gen         Chain inputs equal the model's bit for bit for every ``CI``
                 from 1 to 8 and ``W`` of 0 and 63.
comp-encode      With ``CI`` = 4, ``W`` = 8, 64 chains of 1,000 and 1% care
                 bits at random places, at least 99% of 1,000 seeded
                 patterns encode, and in simulation every care bit of an
                 encoded pattern lands at its chain position.
perf-comp        A broadcast of compressed patterns (``CI`` = 4, E and M
                 present, ``CMASK`` set) to 32 endpoints with 64 chains of
                 1,000, fed by AXI at 200-cycle latency with random ready.
                 Every endpoint shifts on at least 90% of the cycles from
                 its first shift to its last (``W`` = 8).
comp-detect      With no unknowns one to three erroneous chains in a shift
                 always fail. With unknowns blocked or masked no false fail
                 occurs, and a single erroneous bit on a chain neither
                 blocked nor masked on all its outputs fails.
===============  ==============================================================

``make comp-tables`` runs ``dv/comp/gen_comp_tables.py``. It checks the
primitivity of 3.4 by ``A^(2^32-1) = I``, ``A^((2^32-1)/q) ≠ I`` for ``q``
in 3, 5, 17, 257 and 65,537, and Rabin's irreducibility test on ``p(x)``.
It checks the phase-shifter property of 3.6, the compactor guarantees and
aliasing cases of 3.7 and 3.8, and that the package and this document hold
the same tables. Its encoding check draws, for each seed from 1 to 1,000,
640 care bits (1% of 64 chains of 1,000) at random places with random
values, solves them over GF(2) against the S bits of ``CI`` = 4, and loads
every solution into an independent bit-level model of the generator to
confirm each care bit. The results of the run on this revision are given in
the following table.

===========================================  ================================
Check                                        Result
===========================================  ================================
Primitivity, irreducibility                  Pass
Phase shifter, 65,598-cycle separation       Pass
Compactor guarantees and aliasing cases      Pass
Package and specification tables agree       Pass
Encoding, ``CI`` = 4, ``W`` = 0              655 of 1,000 (65.5%)
Encoding, ``CI`` = 4, ``W`` = 8              1,000 of 1,000 (100%)
===========================================  ================================

With ``W`` = 0 the early shifts see only the few cells that slice 0 has
reached, so care bits near position 0 often cannot be met. Eight warm-up
cycles remove this at a cost of 0.8% of a 1,000-bit load.

4. Logic BIST
=============

4.1 Structure
-------------

Logic BIST runs a test of the core from the endpoint alone, without
stimulus from the network, so that a core can be tested in the field during
an idle slot while the rest of the quadrant keeps working. The system takes
the core out of service before a segment and reinitializes it afterwards,
because a segment overwrites every flop of the core.

The ring generator of 3.4 is the pattern generator (PRPG). LBIST loads its
32-bit state in parallel and steps it once per shift with the injectors
off, and the phase shifter of 3.6 drives chains 0 to ``E-1`` (chains ``E``
to 63 get zeros). The unload of chains 0 to ``E-1`` passes a session chain
mask and the compactor of 3.7 into a 32-bit multiple-input signature
register (MISR). The generator, phase shifter and compactor are the
compressed mode's modules. Because a compressed SHIFT clears the generator,
LBIST keeps its own saved PRPG state and its own MISR, which nothing else
writes.

A segment is one run of LBIST. It loads the PRPG, runs one load of ``L``
shifts whose unload is ignored, because the chains hold the core's
functional state, then ``P`` times a capture sequence followed by ``L``
shifts that unload the response into the MISR and load the next pattern. It
takes no network data. ``E``, ``L``, the capture mode, ``G`` and ``D`` are
the registers of 2.3, so LBIST captures stuck-at or launch-off-capture
exactly as a SHIFT does. LBIST runs in both modes of ``CONFIG`` (3.2), and
the mode affects only STATUS bit 3 of the answers.

4.2 CONFIG registers
--------------------

LBIST adds the registers of the following table to those of 2.3. They are
written by CONFIG pairs as in 2.3, and a pair with data outside the range is
ignored and sets the format error.

=====  ==========  ======  =====  ==============================================
Index  Name        Access  Reset  Fields and range
=====  ==========  ======  =====  ==============================================
0x6    LB_SEED     WO      0      PRPG seed, any 32-bit value. Zero is stored
                                  and refused at start (4.7)
0x7    LB_COUNT    WO      0      Bits 15:0 pattern count ``P``; other bits
                                  zero. Zero is stored and refused at start
0x8    LB_EXPECT   WO      0      Expected signature, any 32-bit value
0x9    LB_MASK_LO  WO      0      Session chain mask, chains 31:0. Bit ``c``
                                  set blocks the unload of chain ``c``
0xA    LB_MASK_HI  WO      0      Session chain mask, chains 63:32
0xB    LB_CTRL     WO      \-     Bit 0 start, bit 1 continue, bit 2 compare,
                                  bit 3 stop (``LB_CTRL_*``); other bits
                                  zero. Pulses, never stored
=====  ==========  ======  =====  ==============================================

An ``LB_CTRL`` word is legal when exactly one of start, continue and stop
is set, compare is set only with start or continue, and bits 31:4 are
zero. Any other word sets the format error and does nothing.

* Start begins a segment from ``LB_SEED``. It clears the logs as a change
  of mode does (3.2), the MISR and the pattern total.
* Continue begins a segment from the saved PRPG state and keeps the logs,
  the MISR and the pattern total.
* Compare, with start or continue, compares the MISR with ``LB_EXPECT`` at
  the end of that segment if it completes (4.5).
* Stop ends a running segment early (4.8). While no segment runs it does
  nothing and sets no error.

While a segment runs, every legal CONFIG pair other than a stop is ignored
and sets the busy error, whatever its register, ``CHAINS``, ``LENGTH``,
``CTRL`` and ``CONFIG`` included. An illegal pair sets the format error as
it always does. Each segment uses the values of ``CHAINS``, ``LENGTH``,
``CAPMODE``, ``DEAD``, ``LB_COUNT``, ``LB_EXPECT`` and the session mask that
are stored when its start or continue pair is taken, which the busy rule
keeps for the whole segment.

4.3 Segment sequence
--------------------

Cycle 0 is the cycle in which the data word of an accepted start or
continue pair is taken. The segment runs as in the following table, in
which the load ``q`` runs from 0 to ``P`` and the shift ``j`` from 0 to
``L-1``. ``C`` is the length of the capture sequence in cycles: ``2D + 1``
for stuck-at and ``2D + G + 2`` for launch-off-capture (2.5).

=====================================  =========================================
Cycle                                  Event
=====================================  =========================================
0                                      The pair is taken. At the edge that
                                       ends the cycle the PRPG takes the seed
                                       (start) or the saved state (continue),
                                       and start clears the logs, the MISR
                                       and the pattern total.
1                                      ``o_scan_en`` high, no shift
``2 + q(L + C + 1) + j``               Shift ``j`` of load ``q``
``2 + L + (p - 1)(L + C + 1) + n``     Cycle ``n`` of the capture sequence of
                                       pattern ``p``, ``p`` = 1 to ``P``,
                                       ``n`` = 0 to ``C - 1``
``1 + p(L + C + 1)``                   ``o_scan_en`` high again, no shift
``P(L + C + 1) + L + 5``               Segment end ``e``
=====================================  =========================================

In every shift cycle ``o_shift_en`` is high. ``o_scan_en`` is high from
cycle 1 on, except in the cycles of the capture sequences, where it and
``o_cap_en`` follow the table of 2.5 exactly as for a CAPTURE. The capture
of pattern ``p`` begins in the cycle after the last shift of load ``p-1``,
and load ``p`` begins in the cycle after ``o_scan_en`` is high again.
``o_scan_en`` stays high after the segment.

Before each shift the PRPG steps once with no injection, ``g_next = A·g``
in the notation of 3.5. In the shift cycle chain ``c`` below ``E`` is fed
``a(c)·g`` of the state after that step, as in 3.5, and chains ``E`` to
63 are fed zeros. With ``g0`` the state loaded in cycle 0, shift ``j`` of
load ``q`` feeds chain ``c`` with ``a(c)·A^(qL + j + 1)·g0``.

The unload of load 0 is ignored. The unload of shift ``j`` of load ``p``,
for ``p`` of 1 or more, is the response of the core to pattern ``p`` at
chain position ``j``, and enters the MISR (4.4). Load ``p`` also loads
pattern ``p + 1``. A segment thus has ``(P + 1)·L`` shifts and ``P``
captures, and takes ``P(L + C + 1) + L + 6`` cycles, cycles 0 to ``e``.

The PRPG state at the start of load ``P``, ``A^(PL)·g0``, is saved when load
``P`` begins. A continued segment loads it, so its load 0 loads again the
pattern that the last load of the previous segment loaded and no capture
used. The pattern total adds one at the end of each load ``p`` of 1 or
more, so a completed segment adds ``P``. A test split into segments of
``P1``, ``P2``, ... patterns, the first by start and the others by
continue, with the registers of 4.2 unchanged between them, therefore
gives the MISR and pattern total of one segment of ``P1 + P2 + ...``
patterns.

In the segment end cycle ``e`` the MISR holds the signature. With compare
set, the verdict (4.5) is already in the logs, and a held READ takes its
snapshot in this cycle (4.9). The segment is over from cycle ``e + 1``.

4.4 MISR
--------

The MISR state is ``m[31:0]``. Start clears it, and a shift's compacted
unload ``d[7:0]`` (3.7, through the session mask) enters it as

``m_next[i] = m[i-1] ^ (h[i] & m[31]) ^ x[i]``, with ``m[-1]`` = 0,

where ``h[i]`` is the coefficient of ``x^i`` in the primitive polynomial

``q(x) = x^32 + x^22 + x^2 + x + 1``

(``MISR_POLY``, 0x1_0040_0007), so ``h[i]`` is 1 for ``i`` of 0, 1, 2 and 22
only, and ``x[i]`` is compacted bit ``j`` when ``i = 4j`` and zero in the
other cells. The MISR therefore shifts towards cell 31 and feeds cell 31
back into cells 0, 1, 2 and 22. The input cells are given in the following
table.

==============  ====  ==  ==  ==  ==  ==  ==  ==
Compacted bit   0     1   2   3   4   5   6   7
==============  ====  ==  ==  ==  ==  ==  ==  ==
MISR cell       0     4   8   12  16  20  24  28
==============  ====  ==  ==  ==  ==  ==  ==  ==

The compacted unload of a shift in cycle ``s`` enters the MISR at the edge
that ends cycle ``s + 2``. In every other cycle the MISR holds. An unload
enters only if the shift reached the core: in a cycle in which ``i_lock``
gates ``o_shift_en`` low (2.10) nothing enters. A blocked chain contributes
zero, and so do chains ``E`` to 63.

4.5 Compare and logs
--------------------

LBIST is a mode of the logs in the way the compressed mode is. Start clears
the logs of 2.7 as a change of mode does, with the pattern counter kept.
At the end of a completed segment with compare set, the MISR is compared
with ``LB_EXPECT``. A mismatch sets the LBIST fail of the logs, a sticky
bit that CTRL clear logs, a change of mode and the next start clear. STATUS
bit 0 of an answer is set when any chain or output fail bit or the LBIST
fail is set, so it keeps its one meaning: some fail since the logs were
cleared. A compare changes no other log. An aborted segment compares
nothing.

The LBIST status word of the answer (4.9) holds the bits of the following
table. Bits 31:7 are zero.

===  =========  ==============================================================
Bit  Name       Set by, and cleared by
===  =========  ==============================================================
0    DONE       The last segment ran to its end. Cleared when a segment
                begins
1    ABORTED    The last segment was ended by a stop or the lock. Cleared
                when a segment begins
2    PASS       The last segment completed with compare set and the MISR
                equal to ``LB_EXPECT``. Cleared when a segment begins
3    FAIL       As PASS, with the MISR different. Cleared when a segment
                begins; the LBIST fail of the logs stays
4    REFUSED    Sticky: a start or continue was refused (4.7)
5    BUSY       Sticky: the busy error of 4.2 and 4.8
6    CONT       A continue would be accepted now (4.7)
===  =========  ==============================================================

CTRL clear logs, a change of mode and a start clear bits 0 to 5 with the
logs. Bit 6 is the state of 4.7 and no clear changes it. The status has no
running bit, because no answer is taken while a segment runs (4.9).

4.6 Worked example
------------------

The example uses seed 0x1234_5678, ``E`` = 3, ``L`` = 4, ``P`` = 2,
stuck-at with ``D`` = 0 (``C`` = 1), no blocked chain, and a core in which
every flop captures the inverse of its own value. Chains 0, 1 and 2 take
cell masks 0x00248000, 0x0000400A and 0x80C00000 (3.6), and columns 0x07,
0x0B and 0x13 (3.7). The following table gives, for each shift, the PRPG
state after its step, the bits fed to chains 0, 1 and 2, the unload bits of
chains 0, 1 and 2, the compacted byte and the MISR after it has entered.
Bit strings list chain 0 first.

====  =====  ==========  ======  =======  =======  ==========
Load  Shift  PRPG        In      Unload   Compact  MISR
====  =====  ==========  ======  =======  =======  ==========
0     0      0x091A2B2C  010     \-       \-       \-
0     1      0x068D1596  111     \-       \-       \-
0     2      0x014E8ACB  001     \-       \-       \-
0     3      0x82A74565  010     \-       \-       \-
1     0      0xC15BA2A2  110     101      0x14     0x00010100
1     1      0x62A5D159  101     000      0x00     0x00020200
1     2      0xB15AE8B4  110     110      0x0C     0x00041500
1     3      0x5AAD745A  011     101      0x14     0x00092B00
2     0      0x2F5EBA35  001     001      0x13     0x00135611
2     1      0x95AF5D1A  010     010      0x0B     0x0026BC33
2     2      0x48DFAE9D  010     001      0x13     0x004C7877
2     3      0xA667D746  100     100      0x07     0x0098F1FF
====  =====  ==========  ======  =======  =======  ==========

The unload of load 1 is the inverse of what load 0 fed in, and that of load
2 the inverse of load 1. The saved PRPG state is 0x5AAD745A, the state
before the first step of load 2, and the signature is 0x0098F1FF. A
continue after this segment loads 0x5AAD745A and feeds load 0 with the bits
that load 2 fed. The segment takes ``2·(4 + 1 + 1) + 4 + 6`` = 22 cycles.
``dv/comp/lbist_example.py`` computes this table from this specification
(``make lbist-example``) and checks that the document holds its figures.

4.7 Refusals
------------

A start or continue pair that meets any of the following conditions is
refused. It sets REFUSED, clears CONT, starts nothing and clears nothing
else.

* The registered lock (2.10) is high when the pair is taken.
* Start with ``LB_SEED`` of zero, which would run the PRPG at zero.
* ``LB_COUNT`` of zero.
* Continue while CONT is clear.

CONT is set when a segment completes and cleared by a refused start or
continue, an aborted segment and reset. A start or continue taken while a
segment runs is not refused: it is ignored with the busy error (4.2). A
continue after a CTRL clear, a change of mode, or any SHIFT, CAPTURE or
READ between segments is accepted, and the saved PRPG state makes it
independent of what a compressed SHIFT did to the generator.

4.8 The network during a segment
--------------------------------

The network never waits for a segment. The parser goes on to the next pair
or packet in the cycle after a start or continue pair, as after any pair.
While a segment runs it takes one flit per cycle, and the packets to the endpoint are handled as in the
following table. Packets not addressed to the endpoint are consumed as
always (2.2).

==========  ===================================================================
Packet      While a segment runs
==========  ===================================================================
SHIFT,      Consumed to its ``last`` or ``abort`` flit at full rate without
CAPTURE     effect, with no length or framing check. Sets the busy error. An
            abort flit in it sets the abort error as in 2.2
CONFIG      Checked as in 2.2 and 2.3. A legal stop pair ends the segment as
            below; every other legal pair sets the busy error and is ignored
READ        Taken and held (4.9). A READ ended by an abort or a framing
            error is not held, as in 2.8
==========  ===================================================================

Stop. With the stop pair's data word taken in cycle ``x``, no shift is made
after cycle ``x + 1``. A capture sequence whose cycle ``n`` = 0 is at or
before cycle ``x + 1`` runs to its end with ``o_scan_en`` high again, and
none begins after cycle ``x + 1``. The segment end ``e`` is at most 4 cycles
after the later of cycle ``x + 1`` and the last cycle of that capture
sequence, and ABORTED is set in it. Under the packet-order rule of 2.1 the
parser takes nothing after the stop pair, of the same packet or the next,
until cycle ``e + 1``, a wait of at most ``C + 6`` cycles. The MISR and
the pattern total hold every shift made and every load completed before
the stop, and no compare is made. A stop taken in cycle ``e`` itself finds
the segment complete and changes nothing.

Lock. In the cycle after ``i_lock`` rises (the registered lock, 2.10), a
segment aborts as a SHIFT does: the outputs are gated from the cycle
``i_lock`` rises, no further shift or capture is made, a capture sequence
in progress ends with ``o_scan_en`` low, the abort error is set, and the
segment end follows within 4 cycles with ABORTED set and no compare. The
parser does not wait.

The cases in which two of these meet are given in the following table.

====================================  ========================================
Case                                  Outcome
====================================  ========================================
Stop pair taken in the cycle the      The lock aborts the segment and sets
registered lock rises                 the abort error. The parser waits as
                                      for a stop.
A READ held, then a stop              The READ is answered with the snapshot
                                      of the segment end, ABORTED set.
A stop, then a READ                   The READ is taken after cycle ``e``
                                      and answered at once, ABORTED set. Both
                                      orders give the same words.
Start pair taken while the            Refused (4.7). A lock that rises in
registered lock is high               the cycle after aborts the segment just
                                      begun.
Reset in a segment                    Reset acts as in 2.11 and clears every
                                      LBIST register, the MISR, the pattern
                                      total, the saved state and CONT. A
                                      continue after it is refused.
====================================  ========================================

4.9 READ and response
---------------------

A READ taken while a segment runs is held. Its tag is kept, and at the
segment end ``e``, completed or aborted, it takes its snapshot as a READ
taken in that cycle would (2.8). A READ whose tag word is taken in cycle
``e`` itself is answered with the snapshot of that cycle. A newer READ taken during the same segment
replaces the held one, and the merge count is incremented when it is taken.
The snapshot therefore also shows the busy errors of packets that followed
the READ. There is no unsolicited answer: the way to wait for a segment end
is a READ with its own tag, then a wait for the tagged answers.

The answer grows by three words, after CHAIN_HI, as given in the following
table. ``RESP_WORDS`` is 11, so each answer is 12 flits and a broadcast
READ brings 32 × 12 = 384 words, inside the 512-word response FIFO of the
hub. The hub parses answers by their length field and needs no other
change.

====  ===========  ============================================================
Word  Name         Content
====  ===========  ============================================================
8     LB_STATUS    The LBIST status of 4.5
9     LB_PATTERNS  Pattern total, 32 bits, wrapping. Start clears it, continue
                   keeps it
10    LB_MISR      The MISR
====  ===========  ============================================================

The three words are zero after reset. Outside LBIST they keep their
values, so an answer after a segment shows its result until the next
segment or reset.

5. Verification
===============

The unit tests are in ``dv/unit/far`` and run with ``make test-far``. They
are built with Verilator ``--binary --timing --assert`` and random initial
state. Every run sets its seed (``FAR_SEEDS``, default 1 and 2), has a cycle
watchdog, and prints PASS or FAIL. The router test runs once per router id.
The two endpoint benches share one harness of DUT, core model, ring
monitor, reference model and packet tasks.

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
fail_sat            A second build of ``tb_kd_scan_ep`` with a 6-bit fail
                    count (``make test-ep-sat``). The count is driven to
                    63, past it by one bit and by a whole unload of 1,024
                    bits, and must stay at 63 until a clear. A clear starts
                    it again, and one SHIFT alone saturates it.
==================  ===========================================================

The measured figures of ``make test-far`` are given in the
following table.

==========================================  ==================================
Measurement                                 Result
==========================================  ==================================
Endpoint, E = 64, L = 1,000, three kinds,   6,002 flits in 6,003 cycles
one SHIFT at full input rate
Router, 20 broadcast packets of 102 flits,  2,040 flits in 2,055 cycles,
every output ready                          including drain
==========================================  ==================================
