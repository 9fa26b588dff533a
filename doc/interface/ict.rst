========================================
Interconnect test engine
========================================

The interconnect test engine ``kd_ict`` sits inside ``kd_top`` and tests the
528 die-to-die lanes for shorts and opens. It implements the adaptive
algorithm A2 of *O teste de cartas de circuito impresso com BST: arquitectura
de um controlador residente, e geração automática do programa de teste*
(section 4.4.2.6), with the first set of the self-diagnosis algorithm of the
same thesis (section 4.4.1.6). It owns register block ``BLOCK_ICT``. Widths,
offsets and codes are in ``kd_ict_pkg``.

1. Lanes and polarity
=====================

1.1 Lanes under test
--------------------

Lanes 0 to 511 are functional and lanes 512 to 527 are spares. A run tests
``N`` functional lanes (0 to ``N-1``, ``N`` from 2 to 512) and ``S`` spares
(512 to ``512+S-1``, ``S`` from 0 to 16) together. These ``T = N+S`` lanes
are the nets under test. They are numbered in lane order, functional lanes
first, and net ``t`` gets the ``t``-th code of the first set. Every other lane
is driven to the non-dominant value for the whole run.

1.2 Dominance and polarity
--------------------------

The analysis always sees a wired-OR package. With wired-OR dominance the
engine drives and captures lanes as they are. With wired-AND dominance it
inverts every driven bit and every captured bit. The non-dominant value is
therefore 0 in the analysis, and physically 0 for wired-OR and 1 for
wired-AND.

The open value is the level that an open lane reads at the receiver, given
in physical polarity. It enters the analysis as ``A = OPEN_VALUE xor
WIRED_AND``. The classification of an open does not depend on ``A`` (see
3.3), because a short always reads both levels. ``A`` only marks an open
that reads the other level as stuck (see 5.2).

1.3 Drive and capture
---------------------

``o_d2d_tx`` is a register. ``i_d2d_rx`` passes through ``kd_sync`` (two
flops) and then into a 528-bit capture register. The capture register
samples on a clock edge at least ``SETTLE`` cycles after the edge on which
the last lane of the drive vector was written (exactly ``SETTLE`` in the
first set, one or two more in the second set). With a package that
settles within one cycle, the minimum ``SETTLE`` is 3: one cycle for the
package and two for the synchronizer. A package that needs ``d`` more cycles
needs ``SETTLE`` of at least ``3+d``.

``o_d2d_test_en`` rises three cycles after the ``CTRL`` write that starts a
run, in the same cycle as ``o_d2d_tx`` turns to the non-dominant value. At
the end of the run it falls in the same cycle as ``o_d2d_tx`` returns to all
zeros. While it is low and ``i_lock`` is low, ``o_d2d_tx`` is all zeros.

2. Vectors
==========

2.1 First set
-------------

``p`` is the smallest integer of at least 2 with ``C(p, floor(p/2)) >= T``.
For ``T = 2``, ``p`` is 2. For ``T`` up to 528, ``p`` is at most 12
(``ICT_P_MAX``). The thresholds are given in the following table.

=========  ===  ========  ===  ===========  ===
T          p    T         p    T            p
=========  ===  ========  ===  ===========  ===
2          2    11..20    6    127..252     10
3          3    21..35    7    253..462     11
4..6       4    36..70    8    463..528     12
7..10      5    71..126   9
=========  ===  ========  ===  ===========  ===

Codes are ``p``-bit words of weight ``w = floor(p/2)``, assigned in
decreasing numerical order. The first code is ``w`` ones followed by
``p-w`` zeros. Each next code is the largest ``p``-bit word of weight
``w`` below the previous one. The engine generates the codes one per cycle
with this successor function and keeps them in a RAM.

Vectors are numbered from 1 in the order they are applied. In first-set
vector ``v`` (1 to ``p``) net ``t`` drives bit ``p-v`` of its code. Vector 1
therefore drives the most significant bit. The first-set response of a net
is the ``p``-bit word whose bit ``p-v`` is the value it read in vector
``v``. A fault-free net reads back its code.

2.2 Groups
----------

A net whose first-set response differs from its code is faulty. Faulty nets
enter the group table in lane order, up to 64 (``ICT_GROUP_LANES``). The
65th faulty net ends the run (see 4.2). Faulty nets with equal first-set
responses form a group. Groups are numbered from 0 in the order of their
lowest lane. ``G`` is the number of groups. The member index of a net is the
number of nets of its group with a lower lane, and ``K`` is the size of the
largest group.

2.3 Second set
--------------

The second set has ``K`` member vectors, then ``G`` group vectors. Member
vector ``k`` (``k`` from 0, vector number ``p+1+k``) drives every faulty net
whose member index is ``k``. Group vector ``g`` (``g`` from 0, vector
number ``p+K+1+g``) drives every member of group ``g``. When ``G`` is 1 the
single group vector drives nothing, so every short reads the non-dominant
value at least once. Nets that are not faulty are never driven in the second
set. The vector count is ``p+K+G``, at most 77 (``ICT_VEC_MAX``). A run with
no faulty net applies ``p`` vectors.

The full response of a faulty net is its first-set response followed by the
values it read in the ``K+G`` vectors of the second set.

2.4 Example
-----------

The thesis example has ``N = 11``, ``S = 0`` and wired-OR shorts {1,5},
{2,6} and {7,10}, so ``p = 6``. The codes run from ``111000`` (net 0) to
``011100`` (net 10). Nets 1, 5, 7 and 10 read ``111110`` and form group 0;
nets 2 and 6 read ``111011`` and form group 1. ``K`` is 4 and ``G`` is 2.
Member vectors 7 to 10 drive nets {1,2}, {5,6}, {7} and {10}. Group vectors
11 and 12 drive {1,5,7,10} and {2,6}. Net 1 reads ``1100`` in the member
vectors and ``10`` in the group vectors, net 7 reads ``0011`` and ``10``.
Twelve vectors are applied.

3. Diagnosis
============

3.1 Opens
---------

A faulty net whose full response is constant is an open, whatever the
number of nets that share its response.

3.2 Shorts
----------

Faulty nets that are not opens and have equal full responses form a short.
A faulty net that is not an open and shares its full response with no other
net is unclassified. Short groups are numbered from 0 in the order of their
lowest lane.

3.3 Why opens and shorts never mix
----------------------------------

Every code has weight of at least 1, so a short reads 1 in some first-set
vector. It reads 0 in every group vector but its own group's, and in the
only group vector when ``G`` is 1. An open reads the same level in every
vector. Nets with equal full responses are therefore either all opens or
all not opens.

4. Operation
============

4.1 Run
-------

A write of 1 to ``CTRL`` bit 0 while the engine is idle and ``i_lock`` is
low starts a run (a direct run). The BIST scheduler ``kd_bist_sched`` starts
a run through its own handshake (a scheduled run, 4.5). The start clears ``STATUS``, the counts, the result
window, the remap outputs, ``o_done`` and ``o_fail``. The run then:

1. computes ``p`` from ``T``,
2. writes the code of every lane into the code RAM, one lane per cycle (an
   untested lane gets code 0),
3. applies the ``p`` first-set vectors; each vector is assembled by sweeping
   the code RAM eight lanes per cycle (``ICT_BEAT_LANES``), and the
   responses of the previous vector are stored by sweeping the response RAM
   in the same pass,
4. compares every tested lane's response with its code, one lane per cycle,
   and fills the group table,
5. numbers the groups and members in 12 sweeps of the group table
   (``ICT_CODE_W``), one per response bit, each taking one entry per cycle,
6. applies the ``K+G`` second-set vectors, sweeping the table once per
   vector,
7. classifies the faulty nets and computes the remap.

4.2 End of a run
----------------

A run ends in one of three ways, given in the following table.

=============  ===========================================================
End            Effect
=============  ===========================================================
Done           The diagnosis is complete. ``o_fail`` rises when any net is
               faulty. ``o_done`` rises one cycle after ``o_fail`` is final,
               with a one-cycle ``o_irq_done`` pulse.
Too many       The 65th faulty net ends the run after the first set.
               ``STATUS`` shows done, fail, too many and unrepairable. The
               window holds the first 64 faulty nets with kind 0. The
               vector count is ``p``, ``G`` and ``K`` are 0 and every remap
               entry is invalid. ``o_done``, ``o_fail`` and ``o_irq_done``
               behave as for done.
Aborted        ``i_lock`` high or a write of 1 to ``CTRL`` bit 1 while busy.
               ``o_d2d_test_en`` falls in the same cycle as ``i_lock``
               rises. ``STATUS`` shows aborted, and every count, window
               entry and remap entry reads as after a start. ``o_done``
               stays low and no interrupt is raised. ``STATUS`` fail and
               ``o_fail`` are low, except in a direct run whose fail is
               already final: an abort that reaches the run in the cycle
               before ``o_done`` would rise (``i_lock`` rising in that
               cycle, or a ``CTRL`` abort written one cycle earlier)
               leaves them at the run's result beside aborted. A
               scheduled run shows aborted only and reports its abort on
               ``o_sched_end`` (4.5).
=============  ===========================================================

Too many faulty nets are always unrepairable, because at least 49 of 65 are
functional and there are 16 spares.

4.3 Remap
---------

The remap lists the faulty functional lanes in increasing lane order, and
the good spares in increasing index. A spare ``i`` is good when ``i < S``
and lane ``512+i`` is not faulty. The ``j``-th faulty functional lane goes
to the ``j``-th good spare. Entry ``i`` of ``o_d2d_remap_valid`` and
``o_d2d_remap_lane`` describes spare lane ``512+i``: valid high means the
spare carries the functional lane given. When the faulty functional lanes
outnumber the good spares, the unrepairable bit is set and the first lanes
are still mapped. Opens, shorts and unclassified lanes are all remapped.

4.4 Lock and reset
------------------

``i_lock`` high aborts a run and forces ``o_d2d_test_en`` low in the same
cycle. A start while ``i_lock`` is high answers error. The engine is in the
``i_clk`` domain only. ``i_rst_n`` (released synchronously by ``kd_top``)
drops a run, returns every register to its reset value and clears the
outputs. While ``i_rst_n`` is low ``o_d2d_test_en`` is low and ``o_d2d_tx``
is all zeros, from the moment it falls and not only from the next clock
edge, and the register slave answers nothing. A reset of the TCK domain
alone does not reach the engine.

4.5 Scheduler port
------------------

The scheduler starts a run with a valid/ready handshake. A start is taken
in a cycle *t* in which ``i_sched_start_valid`` and ``o_sched_start_ready``
are both high, and acts as a ``CTRL`` start written in cycle *t*: the run
clears the same results and uses ``CONFIG`` and ``SETTLE`` as written
beforehand, and ``o_d2d_test_en`` rises in cycle *t* + 3.

``o_sched_start_ready`` is high in cycle *t* when ``i_lock`` is low in cycle
*t*, the engine was out of reset and ``STATUS`` busy was low in cycle *t* - 1,
and no ``CTRL`` start was accepted and no start taken in cycles *t* - 2 and
*t* - 1. It is a register ANDed with the inverted ``i_lock``, so no start is
taken while locked. It falls in the cycle after a start is taken, and after
a reset it is first high in the cycle after the edge that samples
``i_rst_n`` high.

Every scheduled run ends with exactly one ``o_sched_end`` pulse, in the end
cycle *E* given in the following table, with ``o_sched_end_result`` valid in
the same cycle. ``o_sched_start_ready`` can be high again from *E* + 1. A
direct run never pulses ``o_sched_end``.

================  ===============  =========================================
End               Result           End cycle *E*
================  ===============  =========================================
Done, pass        ENG_PASS         ``o_done`` rises, with ``o_irq_done``
Done, fail        ENG_FAIL         ``o_done`` rises, with ``o_irq_done``
Too many          ENG_FAIL         ``o_done`` rises, with ``o_irq_done``
Abort in *c*      ENG_ABORTED      *c* + 2
Lock in *c*       ENG_ABORTED      *c* + 1, for ``i_lock`` rising in *c*;
                                   *c* + 2 when *c* is the cycle after the
                                   start was taken
================  ===============  =========================================

An abort in cycle *c* comes from ``i_sched_abort`` or from a ``CTRL`` write
with bit 1 set. ``i_sched_abort`` acts from the cycle in which a scheduled
start is taken until the cycle before *E*, and is ignored at every other time
and during a direct run. When ``o_done`` would rise in cycle *c* + 1 or
earlier, the abort is ignored and the run ends with its own result. An
abort in the cycle in which the start is taken ends the run before any lane
is driven, with *E* = *c* + 3, and ``o_d2d_test_en`` stays low. An aborted
scheduled run shows aborted only in ``STATUS`` and holds ``o_fail`` low, also
when the abort meets a fail that is already final (an abort in cycle *c* with
``o_done`` due in *c* + 2, or ``i_lock`` rising in the cycle before ``o_done``
is due). Its counts, window and remap read as in 4.2, and it raises neither
``o_done`` nor ``o_irq_done``.

While ``i_sched_own`` is high, a ``CTRL`` write with bit 0 or bit 1 set
answers error and does nothing, whether the engine is idle or busy. The
other registers keep their rules. ``i_sched_own`` does not act on a run in
progress. When it falls during a scheduled run, the run continues and still
reports at its end, and a ``CTRL`` abort is accepted again.

In the cycle *t* in which a scheduled start is taken the engine counts as
busy for every register access. Requests in that cycle have the outcomes
given in the following table.

==============================  =============================================
Request in cycle *t*            Outcome
==============================  =============================================
``CTRL`` start                  Error, nothing done; the scheduled run starts
``CTRL`` abort                  Error while ``i_sched_own`` is high;
                                otherwise it aborts the run just taken
                                (*E* = *t* + 3)
``CONFIG``, ``SETTLE`` write    Error, nothing written
``RES_DATA``, ``RES_AUX``,      Error
``LANE_DATA`` read
Other register access           As usual; reads return the values before
                                the start
``i_sched_abort``               The run ends aborted, *E* = *t* + 3
==============================  =============================================

A direct run that is active when a batch begins holds
``o_sched_start_ready`` low until it ends, and gives no end report. A reset
stops a scheduled run without an end report.

5. Registers
============

5.1 Map
-------

The registers are given in the following table. A write to a register
marked "idle" while a run is busy answers error and changes nothing. An
unmapped offset, a write to a read-only register and a read of ``CTRL``
answer error. Byte strobes are ignored: every write is a whole word. Every
answer arrives one cycle after the request, except a read of ``RES_DATA``,
``RES_AUX`` or ``LANE_DATA``, which arrives two cycles after it.

======  ==========  ======  ==========  =======================================
Offset  Name        Access  Reset       Fields
======  ==========  ======  ==========  =======================================
0x00    CTRL        WO      0           Bit 0 start, bit 1 abort (see 5.3)
0x04    STATUS      RO      0           Bit 0 busy, bit 1 done, bit 2 fail,
                                        bit 3 too many, bit 4 unrepairable,
                                        bit 5 aborted
0x08    CONFIG      RW      0x200       Bits 9:0 ``N`` (2 to 512), bits 20:16
                                        ``S`` (0 to 16), bit 24 dominance (0
                                        wired-OR, 1 wired-AND), bit 25 open
                                        value. Other ``N`` or ``S`` answer
                                        error (idle)
0x0C    SETTLE      RW      8           Bits 15:0 settle cycles, 3 to 65,535;
                                        0 to 2 answer error (idle)
0x10    VECTORS     RO      0           Bits 6:0 vectors applied, ``p+K+G``
0x14    P           RO      0           Bits 3:0 ``p``
0x18    GROUPS      RO      0           Bits 6:0 ``G``
0x1C    KMAX        RO      0           Bits 6:0 ``K``
0x20    COUNTS      RO      0           Bits 6:0 faulty nets, bits 14:8 short
                                        groups, bits 22:16 opens, bits 30:24
                                        unclassified nets
0x24    RES_ADDR    RW      0           Bits 5:0 result entry, per master
0x28    RES_DATA    RO      0           Result entry (5.2); the read
                                        advances ``RES_ADDR`` by 1, 63 wraps
                                        to 0; error while busy
0x2C    RES_AUX     RO      0           Entry detail (5.2); no advance;
                                        error while busy
0x30    LANE_ADDR   RW      0           Bits 9:0 lane, per master; 528 and
                                        above answer error
0x34    LANE_DATA   RO      0           Bits 11:0 code, bits 27:16 first-set
                                        response of the lane; the read
                                        advances ``LANE_ADDR`` by 1, 527 wraps
                                        to 0; error while busy
0x40    REMAP0      RO      0           Bit 31 valid, bits 9:0 lane carried by
                                        spare 512; ``REMAPi`` at ``0x40+4i``
                                        for spare ``512+i``, up to 0x7C
======  ==========  ======  ==========  =======================================

``VECTORS``, ``P``, ``GROUPS``, ``KMAX`` and ``COUNTS`` are written when the
run computes them and read 0 after a start and after an abort. ``STATUS``
bits 1 to 4 are final when bit 0 falls.

5.2 Result entries
------------------

Result entry ``e`` describes the ``e``-th faulty net in lane order. Its
``RES_DATA`` fields are given in the following table.

=====  =========  ==============================================================
Bits   Field      Meaning
=====  =========  ==============================================================
9:0    lane       Physical lane
13:12  kind       0 not classified (too many), 1 short, 2 open, 3 unclassified
21:16  short      Short group number, when kind is 1
24     level      Open: the physical level read
25     stuck      Open: level differs from the configured open value
31     valid      ``e`` is below the faulty-net count
=====  =========  ==============================================================

The ``RES_AUX`` fields are given in the following table.

=====  =========  ==============================================================
Bits   Field      Meaning
=====  =========  ==============================================================
11:0   response   First-set response, analysis polarity
21:16  group      Group number
29:24  member     Member index in its group
=====  =========  ==============================================================

An entry at or above the faulty-net count reads 0. After a start and after an
abort every entry reads 0. ``LANE_DATA`` reads the RAMs as the last run left
them, and its value is undefined after a reset until a run has written
them. The code and the response of an untested lane are 0 and the value the
lane read in analysis polarity.

5.3 Control
-----------

While idle, a ``CTRL`` write with bit 1 set changes nothing and answers
without error, and a write with only bit 0 set starts a run. While busy, a
write with bit 1 set aborts the run and answers without error, and any other
write answers error. A start while ``i_lock`` is high answers error. While
``i_sched_own`` is high, a write with bit 0 or bit 1 set answers error
(4.5).

5.4 Window address registers
----------------------------

``RES_ADDR`` and ``LANE_ADDR`` exist once per master (``reg_req_t.master``).
A read or write of either, and the advance after a data read, use and change
only the requesting master's copy. A master value of 3 answers error.

6. Ports
========

The ports are given in the following table.

====================  ======  ====================  ============================
Port                  Dir     Type                  Description
====================  ======  ====================  ============================
i_clk                 in      logic                 Clock
i_rst_n               in      logic                 Functional reset
i_lock                in      logic                 Effective lock
i_reg_valid           in      logic                 Register request
i_reg_req             in      reg_req_t             Register request
o_reg_rsp_valid       out     logic                 Register answer
o_reg_rsp             out     reg_rsp_t             Register answer
o_d2d_tx              out     logic [527:0]         Lane drive
o_d2d_test_en         out     logic                 Test drive on
i_d2d_rx              in      logic [527:0]         Lane receive, asynchronous
o_d2d_remap_valid     out     logic [15:0]          Remap entries
o_d2d_remap_lane      out     logic [15:0][9:0]     Remap entries
o_done                out     logic                 Run done, level
o_fail                out     logic                 Faulty lane, level
o_irq_done            out     logic                 Done event
i_sched_start_valid   in      logic                 Scheduled start
o_sched_start_ready   out     logic                 Scheduled start
i_sched_abort         in      logic                 Scheduled abort
o_sched_end           out     logic                 End report
o_sched_end_result    out     eng_end_e             End report
i_sched_own           in      logic                 Owned by a batch
====================  ======  ====================  ============================

7. Timing
=========

A run takes about ``528 + (p+1)*(67+SETTLE) + 530`` cycles for the code
generation, the first set and the compare. The grouping then takes
``12*(nets+3)+1`` cycles (``nets`` being the faulty-net count), the second
set about ``(K+G+1)*(nets+6+SETTLE)`` and the classification and remap about
``2*nets+30``. The engine is busy for the whole run. A run with no faulty net
ends after the compare.

8. Verification
===============

The engine bench (``dv/unit/ict``) connects ``kd_ict`` to a package model.
The model computes each receive lane from the drive lanes: a lane in a short
reads the wired function (OR or AND) of the drives of its short, an open lane
reads the configured open value, and every other lane reads its own drive.
An untested lane is driven to the non-dominant value by the engine, so it
reads that value unless it is open or in a short. A reference model written
from this section computes codes, responses, the second set, the
classification and the remap, and the bench compares every register result
and remap output with it. ``make ict-ci`` runs the directed tests, 100
seeded random cases and the first 200 cases of ``make perf-ict``, which must
meet the same targets. ``make perf-ict`` runs 2,000 seeded cases of up to four
shorts of 2 to 4 lanes and up to four opens on disjoint lanes, on 512
functional lanes, and prints the diagnosis rate and the vector counts. Each
case draws its dominance and open value from its seed and uses ``SETTLE``
of 3. The package model settles half a cycle after the drive edge.

The measured results are given in the following table.

=================================================  ============  ==========
Figure                                             Value         Target
=================================================  ============  ==========
Cases diagnosed exactly (short groups and opens)   2,000/2,000   99%
Cases with a vector count above ``p+K+G``          0             0
Largest vector count                               28            None
Mean vector count                                  18.32         None
Mean run, start to done                            2,271 cycles  None
=================================================  ============  ==========

The figures come from ``make perf-ict`` (seed 2026). ``make ict-ci`` runs
the thesis example (12 vectors, every drive and response bit equal to the
example), the register map and its errors, 18 corner runs (``N`` of 2 and
512, ``S`` of 0 and 16, both dominances, both open values), a short whose
other member is open (one unclassified net), faults on spares, unrepairable
and too-many runs, lock and software aborts, CTRL and scheduler aborts in
the last eight cycles of a fault-free run and too-many runs whose 65th
faulty net is lane 526, each followed by a faulted run, a functional reset
in mid-run, 100 random configurations and the first 200 target cases (200
of 200 diagnosed exactly, none above ``p+K+G``). It also runs the scheduler port
(4.5) in two processes, sched_port and sched_own: start ready, end reports
and their cycles for every end, aborts around the natural end, the lock
before done in a direct and a scheduled run, ownership refusals and
requests in the take cycle. The other runs hold the scheduler inputs low,
except the scheduler aborts at the end of a fault-free run.
