========================================
March controller and memory collar
========================================

Each quadrant has four March controllers (``kd_mbist_ctrl``) inside
``kd_top``. Controller ``c`` owns register block ``BLOCK_MBIST0 + c`` and one
op bus (see the March op bus section of the interface specification) to 32
memory collars (``kd_mem_collar``). A collar sits beside one SRAM. It holds
the test multiplexer, the data generator and comparator, the redundancy
analyser ``kd_ra`` and the repair register of its memory. Register offsets and
field positions are in ``kd_mbist_pkg``. A run is started either by software
through CTRL (a direct run) or by the BIST scheduler ``kd_bist_sched``
through a start handshake (a scheduled run, 1.11). MEM_SEL selects the
collars that take part (1.10).

1. Controller
=============

1.1 Ports
---------

The controller ports are given in the following table.

====================  ======  ============================  ====================
Port                  Dir     Type                          Description
====================  ======  ============================  ====================
i_clk                 in      logic                         Clock
i_rst_n               in      logic                         Functional reset
i_lock                in      logic                         Effective lock
i_reg_valid           in      logic                         Register request
i_reg_req             in      reg_req_t                     Register request
o_reg_rsp_valid       out     logic                         Register answer
o_reg_rsp             out     reg_rsp_t                     Register answer
o_mop                 out     mop_t                         Op bus, a flop
i_mfail               in      logic [31:0]                  Collar fail bits
i_mrb_valid           in      logic [31:0]                  Collar read-back
i_mrb_data            in      logic [31:0][7:0]             Collar read-back
i_ext_mop_valid       in      logic                         Injection port
o_ext_mop_ready       out     logic                         Injection port
i_ext_mop             in      mop_t                         Injection port
o_ext_rb_valid        out     logic                         Injected read-back
o_ext_rb_data         out     logic [31:0]                  Injected read-back
i_hold                in      logic                         Fuse controller
                                                            busy (``o_busy``)
o_done                out     logic                         Run finished (level)
o_fail                out     logic                         Run failed (level)
o_irq_done            out     logic                         Done event
o_irq_fail            out     logic                         Fail event
i_sched_start_valid   in      logic                         Scheduled start
o_sched_start_ready   out     logic                         Scheduled start
i_sched_mem_sel       in      logic [31:0]                  Mask of the start
i_sched_abort         in      logic                         Scheduled abort
o_sched_end           out     logic                         End report
o_sched_end_result    out     eng_end_e                     End report
i_sched_own           in      logic                         Owned by a batch
====================  ======  ============================  ====================

``o_mop`` is connected to the 32 collars with no further stage. Collar ``k``
drives ``i_mfail[k]``, ``i_mrb_valid[k]`` and ``i_mrb_data[k]``. The
controller registers these inputs and ORs the read-back bytes of all collars.

1.2 Registers
-------------

The registers are given in the following table. A write to a register marked
"idle" while a run is active answers error and changes nothing. A write to a
read-only register, a read of a write-only register and any access to an
unmapped offset answer error. Reads
have no side effects. Byte strobes are ignored, so every write writes the
whole register. Every answer arrives one cycle after the request, except a
write to RB_SEL (see 1.7).

======  =========  ======  ==========  ========================================
Offset  Name       Access  Reset       Fields
======  =========  ======  ==========  ========================================
0x00    CTRL       WO      0           Bit 0 start, bit 1 abort, bit 2 apply,
                                       bit 3 clear soft repair, bit 4 clear
                                       log. Reads answer error.
0x04    STATUS     RO      0           Bit 0 running, bit 1 done, bit 2 fail,
                                       bit 3 aborted, bit 4 log not empty, bit
                                       5 read-back busy, bit 6 late (1.4),
                                       bits 11:8 current or last pass (0
                                       first), bits 21:16 log entries
0x08    MODE       RW      0           Bits 1:0 ``mbist_mode_e``
                                       (``MMODE_MARCH`` 0, ``MMODE_ANALYSE``
                                       1, ``MMODE_REPAIR`` 2); value 3
                                       answers error (idle)
0x0C    PASSES     RW      1           Bits 3:0 maximum passes of a repair
                                       run, 1 to 15; 0 answers error (idle)
0x10    DEPTH      RW      64          Bits 14:0 addresses swept, 64 to
                                       16,384; other values answer error
                                       (idle)
0x14    BG         RW      0           Bits 1:0 ``background_e`` (idle)
0x18    NELEM      RW      1           Bits 4:0 elements, 1 to 16; other
                                       values answer error (idle)
0x1C    FAIL_MASK  RO      0           Sticky failing-memory mask of the run
0x20    LOG_TAG    RO      0           Oldest log entry: bits 13:0 address,
                                       bits 17:16 operation, bits 23:20
                                       element, bits 27:24 pass, bit 31 valid
0x24    LOG_MASK   RO      0           Oldest log entry: failing-memory mask
0x28    LOG_POP    WO      0           Bit 0 removes the oldest entry (no
                                       effect on an empty log)
0x2C    LOG_OVF    RO      0           Entries dropped because the log was
                                       full, saturating
0x30    RB_SEL     RW      0           Bits 3:0 ``rb_index_e``, bits 12:8
                                       collar. Bit 16 (RO) is set when the
                                       last read-back had no answer (idle, per
                                       master)
0x34    RB_DATA    RO      0           Last read-back word (per master)
0x38    LATE_MASK  RO      0           Collars that acknowledged the last
                                       RUN_START and gave no report within
                                       ``VERDICT_TIMEOUT`` (1.4)
0x40    UCODE0     RW      0           Element 0 (idle), see 1.3; reset is one
                                       W0 upwards
...     ...        RW      0           Elements 1 to 14
0x7C    UCODE15    RW      0           Element 15 (idle)
0x80    MEM_SEL    RW      0xFFFFFFFF  Bit *k* selects collar *k* (1.10);
                                       every value is accepted (idle)
======  =========  ======  ==========  ========================================

CTRL start while a run is active, while a read-back is in flight, while
locked, while the fuse controller is busy (boot or a program command) or
while MEM_SEL is zero answers error. CTRL apply and clear soft repair issue one ``APPLY`` or
``CLEAR_SOFT`` broadcast and answer error while a run or a read-back is
active or the fuse controller is busy. CTRL abort is ignored when no run is active. Clear log empties the log
and zeroes LOG_OVF. A write with abort set does nothing else. A write with
more than one of start, apply and clear soft repair set answers error and
does nothing.

While ``i_sched_own`` is high, a CTRL write with any of start, abort, apply
and clear soft repair set answers error and does nothing, clear log
included, and so does every RB_SEL write. The other registers keep their
usual rules. In the cycle in which a scheduled start is taken, every
register write is decided as if the run were already active (1.11).

1.3 Microcode
-------------

Register UCODE\ *n* holds element *n*. The fields are given in the following
table.

=====  ========  ==============================================================
Bits   Field     Meaning
=====  ========  ==============================================================
1:0    order     ``march_order_e``; ``ORDER_EITHER`` and code 3 run up
3:2    last_op   Number of operations minus one
5:4    op0       ``march_op_e`` of the first operation
7:6    op1       Second operation
9:8    op2       Third operation
11:10  op3       Fourth operation
=====  ========  ==============================================================

The codes of ``march_order_e`` are ``ORDER_UP`` 0, ``ORDER_DOWN`` 1 and
``ORDER_EITHER`` 2. The codes of ``march_op_e`` are ``MOP_W0`` 0, ``MOP_W1``
1, ``MOP_R0`` 2 and ``MOP_R1`` 3.

A run executes elements 0 to NELEM-1. Within an element the address sweeps
0 to DEPTH-1 (up) or DEPTH-1 to 0 (down), and at each address the operations
op0 to op\ *last_op* are issued on consecutive cycles. The next element starts
on the cycle after the last operation of the previous one, so a run of *E*
operations per address summed over the elements issues exactly *E* × DEPTH
consecutive WRITE or READ commands. ``W0`` and ``R0`` carry ``invert = 0``,
``W1`` and ``R1`` carry ``invert = 1``. Every WRITE and READ carries
``bcast = 1``, ``collar = 0``, ``arg = 0`` and ``bg`` from BG.

1.4 Runs and modes
------------------

A run starts with CTRL start or with a scheduled start (1.11). DEPTH,
NELEM, MODE, PASSES, BG, MEM_SEL and the microcode are read while the run is
active and cannot change. The start clears FAIL_MASK, LATE_MASK, the log,
LOG_OVF, done, fail, aborted and late. With MEM_SEL all ones a pass issues
the following op-bus commands back to back (a partial selection is given in
1.10):

#. ``RUN_START`` with ``arg[1:0]`` = MODE and ``arg[2]``
   (``RUN_ARG_RETEST_BIT``) set on every pass after the first of the run.
#. The WRITE and READ commands of every element (1.3).
#. ``RUN_END``.

Every collar that enters test at ``RUN_START`` acknowledges it on its fail
line, and reports on the same line once its pass has ended (2.4). The
controller records the acknowledging collars in the ``RUN_START`` slot of
``i_mfail`` and then waits for a report from each of them. Collars that did
not acknowledge are not waited for. With ``RUN_END`` on ``o_mop`` in cycle
*t*, a report is taken when it is on ``i_mfail`` in a cycle from
*t* + ``MOP_FAIL_DELAY`` to *t* + ``VERDICT_TIMEOUT`` (52). The wait ends in
the cycle after the last awaited report is on ``i_mfail``. When an
acknowledging collar has not reported by cycle *t* + 52, the pass is late.
The run then ends at once with a fail, STATUS late set and LATE_MASK holding
the collars that did not report. A late pass issues no ``APPLY``. ``VERDICT_TIMEOUT`` covers the fail return (8 cycles),
the analyser bound given by the architecture (40 cycles) and 4 cycles of
margin.

``MMODE_MARCH`` and ``MMODE_ANALYSE`` run one pass and ignore PASSES.
``MMODE_REPAIR`` runs up to PASSES passes. After a pass with no fail the run
ends with a pass. After a failing pass that is not the last one allowed
(fewer than PASSES passes have run) the controller issues ``APPLY``, waits
``WAIT_APPLY`` (4) cycles and starts the next pass. With the last ``APPLY``
of a pass on ``o_mop`` in cycle *t*, the first ``RUN_START`` of the next pass
is on ``o_mop`` in cycle *t* + ``WAIT_APPLY`` + 2. A failing final pass
issues no ``APPLY`` and the run ends with a fail. So the repair register
holds only allocations that the following pass of the run has checked, and
a memory whose final pass failed reports fail in RB_STATUS. A fault inside a
chosen spare costs two passes (2.7), so PASSES should allow two passes for
every spare expected to fail, plus two.

When a run ends, fail is set to the run's result on one cycle and done rises
on the next, so ``o_fail`` is final at least one cycle before ``o_done``.
``o_irq_done`` pulses for one cycle as done rises, and ``o_irq_fail`` pulses
in the same cycle when fail is set. The run result is a fail when any READ of
the run failed in ``MMODE_MARCH`` and ``MMODE_ANALYSE``, when the last pass
failed in ``MMODE_REPAIR``, when a pass was late, and when the run was
aborted. ``o_done`` and ``o_fail`` hold until the next start.

1.5 Fail return and log
-----------------------

A READ issued on ``o_mop`` in cycle *t* has its failing-memory mask on
``i_mfail`` in cycle *t* + ``MOP_FAIL_DELAY``. The controller tags the mask
with the pass, the element, the operation index and the address of that READ.
Every mask bit ORs into FAIL_MASK. A nonzero mask writes one entry into the
32-entry log (``MLOG_DEPTH``). When the log is full the entry is dropped and
LOG_OVF increments. The log is one queue shared by every register master.

1.6 Abort and lock
------------------

CTRL abort, ``i_sched_abort`` during a scheduled run (1.11), or ``i_lock``
while a run is active, ends the run at once. The
controller issues ``ABORT`` on the next op-bus cycle, sets fail and aborted,
and raises done one cycle later with both event pulses. Fails and reports
still returning from earlier commands are ignored, and an aborted pass issues
no ``APPLY``. While ``i_lock`` is high CTRL start answers
error. The injection port and read-back stay available while locked, because
boot repair runs while locked. The controller issues one ``ABORT`` after
every reset, so collars left in test by a controller reset return to
functional.

1.7 Read-back
-------------

A write to RB_SEL issues ``READBACK`` with ``collar`` and ``arg[3:0]`` from
the written value and ``bcast = 0``. It answers error while a run is active or
a read-back is in flight, including an injected READBACK accepted in the
same cycle. The write is answered once the fourth byte has arrived, or after ``RB_TIMEOUT`` (16) cycles with bit 16 (no answer)
set and RB_DATA zero. The word is stored in the writing master's RB_DATA and
that master's RB_SEL. Bytes arrive least significant first. A byte arriving
with no read-back in flight is ignored.

1.8 Injection port
------------------

The fuse controller uses the injection port to send ``SET_SPARE``,
``READBACK``, ``APPLY`` and ``CLEAR_SOFT`` to the collars. ``o_ext_mop_ready``
is high when no run is active, no read-back is in flight, no register
command is waiting, the controller is out of reset and no scheduled start is
taken in the same cycle. A command accepted in
cycle *t* is on ``o_mop`` in cycle *t* + 1, unchanged. An injected
``READBACK`` delivers its word on ``o_ext_rb_data`` with a one-cycle
``o_ext_rb_valid`` pulse, or a zero word after ``RB_TIMEOUT`` cycles. An
injected ``WRITE``, ``READ``, ``RUN_START`` or ``RUN_END`` is forwarded like
any other command, and its fails are not logged.

1.9 Reset
---------

A reset of the controller alone stops a run without done, returns every
register to its reset value, empties the log and then issues one ``ABORT``.
The collars keep their repair registers. A scheduled run stopped by the
reset gives no end report.

1.10 Memory select
------------------

MEM_SEL selects the collars of a run, bit *k* for collar *k* of the op bus.
A direct run uses the value that MEM_SEL holds at CTRL start. A scheduled
start loads ``i_sched_mem_sel`` into MEM_SEL at the edge that takes it. With
all bits set the run issues exactly the commands and cycles of 1.3 and 1.4.

A collar whose bit is clear takes no part in the run. No WRITE or READ
reaches its SRAM, it returns no fail, acknowledge or report, it adds nothing
to the log, FAIL_MASK or LATE_MASK, and the verdict wait does not wait for
it. Its analyser, fail state, first fail, blame bits and repair register keep
their values. The collar commands of 2.5 are used as they are, because a
collar acts on WRITE and READ only in test and only RUN_START puts it in
test. A RUN_END that reaches a collar out of test has no effect on it. An
ABORT that reaches it cancels what the collar still has due, as given in 2.4
and 2.5. When MEM_SEL is not all ones, the commands of a run are given in the
following table.

=============  ===================  ==========================================
Command        All ones             Partial selection
=============  ===================  ==========================================
ABORT          None at the start    One broadcast ABORT as the first command
                                    of the run
RUN_START      One broadcast        One per selected collar (``bcast`` 0,
                                    ``collar`` set), in increasing collar
                                    order on consecutive cycles
WRITE, READ    Broadcast            Broadcast, unchanged
RUN_END        Broadcast            Broadcast, unchanged
APPLY          One broadcast        One per selected collar, in increasing
                                    collar order on consecutive cycles;
                                    ``WAIT_APPLY`` counts from the last
ABORT (1.6)    Broadcast            Broadcast, unchanged
=============  ===================  ==========================================

The ABORT at the start takes out of test a collar that an injected
RUN_START may have left there, so that the broadcast WRITE and READ commands
reach selected collars only. The controller also masks ``i_mfail`` with
MEM_SEL as it registers it.

With *s* collars selected, *s* from 1 to 31, a run takes one cycle more for
the ABORT, *s* - 1 more cycles in every pass for the RUN_START commands and
*s* - 1 more cycles for every APPLY. The first WRITE follows the last
RUN_START on the next cycle, and every other interval of 1.3 and 1.4 is
unchanged. A single pass therefore ends at most 31 cycles later than with
every collar selected.

A CTRL start with MEM_SEL zero answers error and changes nothing. The
scheduler refuses an empty mask, so a scheduled start should not carry one.
If one is taken, the run issues the ABORT, one ``NOP`` in place of
RUN_START, the WRITE and READ commands and RUN_END. No collar is in test and
no report is awaited, so with RUN_END on ``o_mop`` in cycle *t* the wait of
1.4 ends in cycle *t* + ``MOP_FAIL_DELAY`` + 1 and the run ends with a pass.
Its end, compared with the same single pass with every collar selected, is
given in the following table.

=================  ========================================================
Mode               End of the empty-mask run
=================  ========================================================
``MMODE_MARCH``    One cycle later (the ABORT), because selected collars
                   report at *t* + ``MOP_FAIL_DELAY``
``MMODE_ANALYSE``  ``RA_LATENCY`` (28) cycles sooner, because selected
                   collars report ``RA_LATENCY`` + 1 cycles later than in
                   ``MMODE_MARCH`` (2.4)
``MMODE_REPAIR``   As ``MMODE_ANALYSE``, after one pass, since no fail is
                   returned
=================  ========================================================

1.11 Scheduler port
-------------------

The scheduler starts a run with a valid/ready handshake. A start is taken
in a cycle *t* in which ``i_sched_start_valid`` and ``o_sched_start_ready``
are both high. At the edge that ends cycle *t*, MEM_SEL takes
``i_sched_mem_sel`` and the run begins as after a CTRL start written in
cycle *t*: the same status, log and FAIL_MASK are cleared, MODE, PASSES,
DEPTH, BG, NELEM and the microcode are used as written beforehand, and the
first command of the run is on ``o_mop`` in cycle *t* + 2.

``o_sched_start_ready`` is high in cycle *t* when ``i_lock`` and ``i_hold``
are low in cycle *t* and the controller was idle and out of reset in cycle
*t* - 1 with none of the following in that cycle:

* a CTRL start accepted or a scheduled start taken,
* a read-back in flight, an RB_SEL write accepted or an injected READBACK
  accepted,
* a CTRL apply or clear soft repair accepted or waiting for the op bus.

It is a register ANDed with the inverted ``i_lock`` and ``i_hold``, so no
start is ever taken while locked or while the fuse controller is busy. It
falls in the cycle after a start is taken, and after a reset it is first
high in the second cycle after the edge that samples ``i_rst_n`` high.

Every scheduled run ends with exactly one ``o_sched_end`` pulse, in the
cycle *E* in which ``o_done`` rises and ``o_irq_done`` pulses.
``o_sched_end_result`` is valid in that cycle with the value given in the
following table. ``o_sched_start_ready`` can be high again from *E* + 1. A
direct run never pulses ``o_sched_end``.

==============  ==============================================================
Result          Run
==============  ==============================================================
ENG_PASS        Ended with fail low
ENG_FAIL        Ended with fail high and not aborted, a late pass included
ENG_ABORTED     Ended by ``i_sched_abort``, CTRL abort or ``i_lock``
==============  ==============================================================

``i_sched_abort`` acts from the cycle in which a scheduled start is taken
until the cycle before *E*, and is ignored at every other time and during a
direct run. An abort in cycle *c*, from either ``i_sched_abort`` or CTRL,
puts ABORT on ``o_mop`` in cycle *c* + 2, sets fail and aborted in the same
cycle and raises done with the end report in cycle *c* + 3. When done would
rise in cycle *c* + 2 or earlier without the abort, the abort is ignored and
the run ends with its own result. An abort in the cycle in which the start
is taken ends the run before any RUN_START, so only the ABORT reaches the
collars.

``i_sched_own`` refuses the register writes of 1.2 while it is high. It
does not act on a run in progress. When it falls during a scheduled run, the
run continues and still reports at its end, and a CTRL abort is accepted
again.

Requests that meet a scheduled start in the cycle *t* in which it is taken
have the outcomes given in the following table.

===============================  ============================================
Request in cycle *t*             Outcome
===============================  ============================================
CTRL start, apply, clear soft    Error, nothing done; the scheduled run
repair, RB_SEL                   starts
CTRL abort                       Error while ``i_sched_own`` is high;
                                 otherwise it aborts the run just taken
                                 (done in *t* + 3)
MODE, PASSES, DEPTH, BG, NELEM,  Error, nothing written
UCODE, MEM_SEL write
LOG_POP, CTRL clear log          Answered without error; the start empties
                                 the log at the same edge
Register read                    Returns the values before the start
Injected command                 Not accepted, ``o_ext_mop_ready`` is low
``i_sched_abort``                The run ends aborted, done in *t* + 3
===============================  ============================================

Requests that meet a run or a pending start at other times are handled as
follows. A direct run that is active when a batch begins holds
``o_sched_start_ready`` low until it ends, and it gives no end report. A
read-back in flight, from RB_SEL or the injection port, holds it low until
the read-back ends (1.7). The boot and a fuse
program command hold it low through ``i_hold``. ``i_lock`` during a
scheduled run aborts it as in 1.6, and the run reports ENG_ABORTED in *E*.
A controller reset stops a scheduled run without done and without an end
report.

2. Collar
=========

2.1 Parameters and ports
------------------------

Parameters and ports are those of the interface specification (section
3.4). The SRAM behind the collar holds its own spare rows and columns,
selected by ``o_srow_*`` and ``o_scol_*``. The collar compares the data the
SRAM returns, whichever cells supplied it.

2.2 Test multiplexer
--------------------

``RUN_START`` puts the collar in test, unless ``i_lock`` is high.
``RUN_END``, ``ABORT`` and ``i_lock`` return it to functional. In test the
SRAM port carries only collar requests, and functional requests are dropped.
Out of test, ``o_sram_*`` equal the functional inputs in the same cycle.
``i_lock`` switches the port to the functional inputs in the cycle it rises,
without a register, so no test write reaches the SRAM while it is high.
``o_func_rdata`` always equals ``i_sram_rdata``.

2.3 Data generation
-------------------

Rows are word addresses and columns are data bits. Bit *b* of the pattern for
address *a* is given in the following table, then XORed with ``invert``.

====  ==================  ===================
Code  Background          Bit *b* of word *a*
====  ==================  ===================
0     BG_SOLID            0
1     BG_CHECKERBOARD     a[0] XOR b[0]
2     BG_ROW_STRIPE       a[0]
3     BG_COL_STRIPE       b[0]
====  ==================  ===================

A WRITE or READ whose ``addr`` is ``DEPTH`` or more does nothing and never
fails. A WRITE or READ out of test does nothing.

2.4 Timing
----------

A WRITE or READ on ``i_mop`` in cycle *t* drives the SRAM port in cycle
*t* + 2. The read data, valid ``RD_LAT`` cycles later, is delayed so that
every latency compares at the same point. ``o_fail`` is high in cycle
*t* + ``MOP_FAIL_DELAY`` when any bit of the word read differs from the
pattern. A READBACK on ``i_mop`` in cycle *t* drives its four bytes in cycles
*t* + 3 to *t* + 6.

``o_fail`` also carries two events of a run, each high for one cycle. They
are given in the following table, for the command on ``i_mop`` in cycle *t*.

==================  ==========================================  ==============
Event               Condition                                   Cycle
==================  ==========================================  ==============
Start acknowledge   ``RUN_START`` that puts the collar in test  *t* + 8
Report              ``RUN_END`` with the collar in test,        *t* + 8
                    ``MMODE_MARCH``
Report              ``RUN_END`` with the collar in test, other  *t* + 37
                    modes
==================  ==========================================  ==============

The report in the analysing modes comes in the cycle after the analyser
verdict is ready (``MOP_FAIL_DELAY`` + ``RA_LATENCY`` + 1). ``o_fail`` is low
in every other cycle. A collar that is not in test when ``RUN_END`` arrives,
because it was reset or locked during the run, gives no report.

An ``ABORT`` on ``i_mop`` in cycle *a* cancels every fail, start acknowledge
and report that earlier commands would put on ``o_fail`` in cycle *a* + 3
or later. Events due in cycle *a* + 2 or earlier are still sent. This holds
in every mode and whether or not the collar is in test.

2.5 Commands
------------

A command applies to this collar when ``bcast`` is 1 or ``collar`` equals
``i_collar_id``. ``READBACK`` is answered only with ``bcast = 0``.

* ``RUN_START`` clears the fail state, the first fail, the blame bits, the
  unrepairable flag and the analyser, samples the free spares as the
  analyser's spares and stores ``arg[1:0]`` as the mode. A retired spare is
  never free. With ``arg[2]`` clear it starts a new run, and no spare is
  marked as chosen in this run any more (2.7).
* ``RUN_END`` leaves test. After the last READ before it has been compared,
  the analyser gets its finish pulse (modes other than ``MMODE_MARCH``). At
  the same point the pass checks the repair: when no READ since
  ``RUN_START`` failed in this collar, every used spare of origin soft
  becomes dirty (checked). A pass in any mode counts, whatever its
  algorithm and DEPTH.
* ``ABORT`` leaves test and discards every compare in flight (2.4). With
  ``ABORT`` on ``i_mop`` in cycle *a*, a ``RUN_END`` on ``i_mop`` in cycles
  *a* - 5 to *a* - 1 gives no analyser finish and no pass check.
* ``APPLY`` merges repair (2.7).
* ``SET_SPARE`` writes spare ``index`` (``set_spare_arg_t``) with state,
  origin and target ``addr``. The dirty bit becomes 1 for state retired with
  origin soft and 0 otherwise, so a used spare set with origin soft is
  unchecked. An index beyond ``SPARE_ROWS`` or ``SPARE_COLS`` is ignored.
* ``CLEAR_SOFT`` sets every used spare of origin soft to free, origin fuse,
  target 0 and dirty 0. Retired spares keep their state, origin and target,
  so CLEAR_SOFT never returns a faulty spare to use.
* ``READBACK`` returns word ``arg[3:0]`` (2.8). An index not in
  ``rb_index_e`` returns zero. A second READBACK before the first has ended
  restarts the answer. With the second READBACK on ``i_mop`` in cycle *t'*,
  no byte is sent in cycle *t'* + 2 and its four bytes follow in cycles
  *t'* + 3 to *t'* + 6.

Commands meet the collar one per cycle, in order, so no two commands meet on
one spare in one cycle. ``SET_SPARE`` does not check that two spares name
distinct targets. When two used spare rows name one row, both are blamed for
its fails. A ``RUN_START`` while ``i_lock`` is high clears the collar state
but leaves it functional, so the run finds no fail in it.

The ``set_spare_arg_t`` argument of ``SET_SPARE`` is laid out as in the
following table.

=====  ======  ================================================================
Bits   Field   Meaning
=====  ======  ================================================================
0      is_col  1 for a spare column, 0 for a spare row
3:1    index   Spare index
5:4    state   ``spare_state_e``
6      origin  ``spare_origin_e``
15:7   \-      Ignored
=====  ======  ================================================================

2.6 Spares and blame
--------------------

Each spare has a state (``spare_state_e``), an origin (``spare_origin_e``), a
target row or column and a dirty bit. A spare drives its enable only when
used. A spare row replaces the whole word of its row. A spare column replaces
its bit in every row not replaced by a spare row. Spares beyond the
parameters stay free and disabled. The combinations are given in the
following table.

=======  ======  =====  ======================================================
State    Origin  Dirty  Meaning
=======  ======  =====  ======================================================
Free     Fuse    0      Free
Used     Fuse    0      Fused repair, or soft repair already programmed
Used     Soft    0      Soft repair that no pass has checked (unchecked)
Used     Soft    1      Soft repair checked by a pass, not yet programmed
Retired  Soft    1      Retired, not yet programmed
Retired  Fuse    0      Retired and programmed
=======  ======  =====  ======================================================

The state codes (``spare_state_e``) are ``SPARE_FREE`` 0, ``SPARE_USED`` 1
and ``SPARE_RETIRED`` 2. The origin codes (``spare_origin_e``) are
``ORIGIN_FUSE`` 0 and ``ORIGIN_SOFT`` 1.

The fuse program command programs the spares that read back dirty and not
free, so it never programs an unchecked allocation.

In every mode other than ``MMODE_MARCH``, each failing READ is examined:

* At an address replaced by used spare row *i*, spare row *i* is blamed and
  nothing goes to the analyser.
* Otherwise each failing bit replaced by used spare column *j* blames spare
  column *j*. The remaining failing bits, when any, go to the analyser as one
  failing read.

Blame bits stay set until the next ``RUN_START``.

2.7 APPLY
---------

``APPLY`` changes the repair register in one cycle. When a used spare is
blamed, it acts as follows:

#. Each blamed used spare becomes retired, origin soft, dirty.
#. Every other spare chosen in this run becomes free (origin fuse, target 0,
   dirty 0).
#. The analyser result is not merged and the unrepairable flag is unchanged.

The next pass tests the memory again with the spares that remain. The rows
and columns that the retired spares replaced fail like any others in that
pass, and its analyser chooses among every good free spare at once, so the
new allocation is chosen jointly. The spares kept in use (fused repair, soft
repair of earlier runs) stay where they are. A memory is unrepairable only
when no allocation of the good free spares covers every failing cell that the
kept spares leave uncovered.

When no used spare is blamed, ``APPLY`` merges the analyser result. When the
analyser is done and not unrepairable, each spare it chose becomes used,
origin soft, not dirty (unchecked), with its row or bit, and is marked as
chosen in this run. When it is done and unrepairable, the unrepairable flag
is set and nothing is merged. When it is not done, nothing changes.

A spare is chosen in this run from its merge until the next ``RUN_START``
with ``arg[2]`` clear, a ``CLEAR_SOFT``, a reset, an ``APPLY`` that retires
a blamed spare, or a ``SET_SPARE`` of that spare. A CTRL apply after an
``MMODE_ANALYSE`` run or a failed repair run merges an allocation that no
pass has checked. It stays unchecked (RB_STATUS bit 5) until a later pass of
the memory ends with no fail, and the fuse program command does not program
it until then. A retired spare never matches. Spares set by ``SET_SPARE``
with origin fuse start as used and clean.

2.8 Read-back words
-------------------

Read-back words and their indices (``rb_index_e``) are given in the following
table.

=====  =============  ========================================================
Index  Word           Contents
=====  =============  ========================================================
0      RB_STATUS      Bit 0 fail since RUN_START, bit 1 analyser done, bit 2
                      unrepairable (flag, or analyser done and unrepairable),
                      bit 3 in test, bit 4 any blame, bit 5 unchecked (a used
                      spare of origin soft is not dirty), bits 10:8 free spare
                      rows, bits 14:12 used spare rows, bits 18:16 retired
                      spare rows, bits 21:20 free spare columns, bits 25:24
                      used, bits 29:28 retired
1+n    RB_SPARE_ROWn  ``rb_spare_t`` of spare row *n*
5+n    RB_SPARE_COLn  ``rb_spare_t`` of spare column *n* (target is the bit)
7      RB_FIRST_ADDR  Bit 31 valid, bits 13:0 address of the first failing
                      READ since RUN_START
8      RB_FIRST_BITS  Bit 31 valid, bits 7:0 lowest and bits 15:8 highest
                      failing bit of that READ
15     RB_GEOMETRY    Bits 15:0 DEPTH, bits 23:16 WIDTH, bits 25:24 RD_LAT,
                      bits 28:26 SPARE_ROWS, bits 30:29 SPARE_COLS
=====  =============  ========================================================

While bit 31 is 0, the other bits of RB_FIRST_ADDR and RB_FIRST_BITS are
undefined. The ``rb_spare_t`` word of a spare is laid out as in the following
table.

=====  ======  ================================================================
Bits   Field   Meaning
=====  ======  ================================================================
13:0   target  Row of a spare row, data bit of a spare column
15:14  \-      Zero
17:16  state   ``spare_state_e``
18     origin  ``spare_origin_e``
19     dirty   Dirty bit (2.6)
31:20  \-      Zero
=====  ======  ================================================================

2.9 Reset
---------

A reset of the collar alone returns it to functional, frees every spare and
clears every flag. Its repair is lost until the fuse controller broadcasts it
again at the next boot. A collar reset during a run leaves the collar out of
test until the next ``RUN_START``, so it reports no fail for the rest of the
run and gives no report at ``RUN_END``, which makes the pass late (1.4).

A retirement ends only at a collar reset or when ``SET_SPARE`` writes that
spare. Only the fuse controller sends ``SET_SPARE``: at boot, from the fuse
records, and at the end of a program command, with the state it has just
programmed. So after a power-on reset a spare stays retired exactly when the
fuses retire it.

3. Verification and measured results
====================================

``make test-mbist`` builds one bench with Verilator (``--assert``, random
initial state) and runs each case below in its own process with a fixed
seed. The bench holds one controller and five collars with their SRAM models,
given in the following table. A second build of the same bench
(``KD_MBIST_DEEP``) adds collars 5 and 6 and runs cases full_depth and
odd_depth only, so the other cases keep five collars and their seeds keep
their faults.

======  =======  =====  ======  ==========  =============
Collar  Depth    Width  RD_LAT  Spare rows  Spare columns
======  =======  =====  ======  ==========  =============
0       64       8      1       2           1
1       4,096    72     3       4           2
2       1,024    144    2       4           2
3       512      16     2       0           0
4       16,384   32     1       1           1
5       16,384   144    3       4           2
6       3,000    40     2       2           1
======  =======  =====  ======  ==========  =============

The SRAM model carries stuck-at, transition, inversion and idempotent
coupling, and address-decoder faults (no cell, wrong cell, two cells read as
wired-AND), in main cells and inside spare rows and columns, which it selects
from the collar's repair outputs. A reference model of the March, written
from this section, runs the same faults on its own copy of each memory and
predicts the log, FAIL_MASK and first fails. A monitor checks every SRAM
request against the op that caused it and the data generation table, and
another checks that no test access reaches an SRAM while locked. The cases
are given in the following table.

==================  ===========================================================
Case                Checks
==================  ===========================================================
marchc              March C- in ``MMODE_ANALYSE`` over 4,096 words, log
                    overflow, analyser verdicts, cycle count
march_a             March A in ``MMODE_MARCH``, checkerboard, fused spares with
                    faults inside, injected SET_SPARE and READBACK, geometry
                    words
march_y             March Y over 16,384 words, row stripe
march_col           Inverted March C- over 1,024 words with any-order
                    elements that write and read ones, one run on each of the
                    four backgrounds (seeds 16 to 19)
march_col_runs      The same March on the four backgrounds one after another
                    in one process
repair              ``MMODE_REPAIR`` with a clean retest that checks the soft
                    repair, then a fault inside the chosen spare row and the
                    chosen spare column, retirement, joint analysis of the
                    exposed cells, and CLEAR_SOFT keeping the retirements
final_pass          A failing single pass and a failing final pass apply
                    nothing, and a CTRL apply stays unchecked until a clean
                    March
spare_joint         The chosen spare row of a lone failing cell fails with no
                    spare row left, and the spare column covers the cell
unrep_joint         The same with a second cell in another row and column,
                    which no allocation covers
clear_soft_retire   A fused spare row fails and is retired, CLEAR_SOFT keeps it
                    out of use, and SET_SPARE ends the retirement
verdict_late        Acknowledge and report cycles of every collar, and collar
                    2's report forced to the last cycle of the bound, one cycle
                    later, never, and in a repair run
lock                Lock in mid-March, functional access while locked, start
                    refused
regs                Register errors, busy rules, abort, read-back timeout,
                    per-master read-back, log overflow and clear
reset               Controller reset alone and collar reset alone in mid-run (a
                    late pass), an access in the first cycle after reset
random              Random faults, fused spares, algorithm, background and
                    depth
full_depth          Second build. March C- over all 16,384 words of collar 5
                    with rows 16,383 and 16,380 failing in three bits each:
                    the log, FAIL_MASK and first fails of an analysis, a repair
                    run that gives both rows spare rows and retests clean, and
                    a fault inside the spare row of row 16,383, which is
                    blamed, retired and replaced in a third run
odd_depth           Second build. March C- on checkerboard with DEPTH 4,096
                    over collar 6, whose depth is not a power of two, with
                    words 2,999 and 2,997 failing in two bits each: the log,
                    FAIL_MASK and first fails of an analysis, a repair run
                    that gives both words spare rows and retests clean, and
                    the SRAM writes and reads of every run, which must cover
                    words 0 to 2,999 exactly. A monitor fails the case on
                    any SRAM request of collar 6 at 3,000 or more
memsel              An analysis on every collar with random faults, then the
                    same analysis on a random mask written to MEM_SEL, each
                    against the reference, with the op-bus commands and the
                    extra cycles of 1.10 (seeds 201 and 202)
memsel_sched        The same with the mask loaded by a scheduled start, and
                    one end report with the run's result (seeds 203 and 204)
memsel_repair       A two-pass repair run on collars 1 and 2 and random
                    collars above the bench, APPLY to the selected collars
                    only, started through CTRL or the scheduler port (seeds
                    205 and 206)
memsel_zero         MEM_SEL reset value and read-back, a CTRL start with
                    MEM_SEL zero refused, a MEM_SEL write in a run refused, a
                    scheduled start with an empty mask in ``MMODE_MARCH`` and
                    ``MMODE_ANALYSE`` (commands, end cycle, no collar
                    touched), and MEM_SEL after a controller reset
sched_ready         Start ready after a reset, under the fuse hold and the
                    lock, through scheduled and direct runs, around
                    read-backs, and after CTRL apply and clear soft repair
sched_end           End reports of a pass, a fail, a late pass, the scheduler
                    abort in mid-run, in the take cycle and around the
                    natural end, CTRL abort, the lock, and a controller reset
                    (no report)
sched_own           Refused writes while owned, accepted writes, and the
                    ownership falling in a run
sched_collide       Register requests, aborts, an injection and the fuse hold
                    in the cycle of a take
abort_ack           CTRL and scheduler aborts 3 to 20 cycles after the start of
                    a run on collars 0 to 15, each followed by a run on other
                    collars against the reference (no late pass, LATE_MASK 0),
                    and a repair run after such an abort, with its APPLY
                    (seeds 212 and 213)
==================  ===========================================================

Cases memsel to abort_ack drive MEM_SEL and the scheduler port (1.10
and 1.11). The cases above them run with MEM_SEL at its reset value and the
scheduler inputs held low. A monitor records every take, end report and
done rise, and fails a case on a report without done, or on start ready
high while locked, while held or in the cycle after a take. A collar left
out of a run is compared before and after it, in its nine read-back words
from RB_STATUS to RB_FIRST_BITS, every word of its SRAM model and its count
of SRAM accesses.

March C- on 4,096 words, with the 4,096×72 collar on the bus, measured
41,005 cycles from the start write to done, including the collar reports
(case marchc, printed as ``MARCHC_CYCLES``). The target is 41,060 cycles.
The delayed report of case verdict_late is made by a testbench force on the
collar's return line.
