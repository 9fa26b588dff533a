========================================
Power-budgeted BIST scheduler
========================================

The BIST scheduler ``kd_bist_sched`` sits inside ``kd_top`` and runs a batch
of up to 16 BIST jobs concurrently under a power budget. A job is a March
run on one of the four March controllers, a run of the interconnect engine,
or a logic BIST segment on a set of scan endpoints. Software writes a job
table, a budget and a stagger, and writes RUN. The scheduler then starts each
job when its weight fits under the budget beside the jobs already running,
watches each job to its end, stops jobs that overrun their timeout, and
reports a result per job. It owns register block ``BLOCK_SCHED`` (10). The
job table is 16 entries of flops and the scheduler uses no RAM. Widths,
offsets and codes are in ``kd_sched_pkg``.

Every number that verification needs is collected in section 10.

1. Ports
========

The ports are given in the following table. Every handshake is valid/ready
and is taken at a rising edge at which both are high. Every pulse is one
cycle long.

==================  ===  ======================  ==============================
Port                Dir  Type                    Description
==================  ===  ======================  ==============================
i_clk               in   logic                   Clock
i_rst_n             in   logic                   Functional reset
i_lock              in   logic                   Effective lock
i_reg_valid         in   logic                   Register request (pulse)
i_reg_req           in   reg_req_t               Register request
o_reg_rsp_valid     out  logic                   Register answer
o_reg_rsp           out  reg_rsp_t               Register answer
o_mb_start_valid    out  logic [3:0]             Start request to March
                                                 controller ``k``
i_mb_start_ready    in   logic [3:0]             Controller ``k`` takes a
                                                 start
o_mb_mem_sel        out  logic [31:0]            Memory-select mask, valid
                                                 with any start request bit
o_mb_abort          out  logic [3:0]             Abort pulse to controller
                                                 ``k``
i_mb_end            in   logic [3:0]             End report pulse of a run
                                                 the scheduler started
i_mb_end_result     in   eng_end_e [3:0]         Its result
o_mb_own            out  logic [3:0]             The running batch names
                                                 controller ``k``
o_ict_start_valid   out  logic                   Start request to the
                                                 interconnect engine
i_ict_start_ready   in   logic                   The engine takes a start
o_ict_abort         out  logic                   Abort pulse
i_ict_end           in   logic                   End report pulse
i_ict_end_result    in   eng_end_e               Its result
o_ict_own           out  logic                   The running batch names the
                                                 engine
i_fuse_busy         in   logic                   Fuse controller busy
o_fuse_prog_block   out  logic                   The fuse program command
                                                 must answer error
o_net_run           out  logic                   RUN accepted (pulse), starts
                                                 the root's drain
o_net_req_valid     out  logic                   Packet request to the root's
                                                 third source
i_net_req_ready     in   logic                   The root takes the request
o_net_req           out  pkt_req_t               The request
o_net_valid         out  logic                   Payload word valid
i_net_ready         in   logic                   The root takes the word
o_net_data          out  logic [31:0]            Payload word
o_net_last          out  logic                   Last payload word
i_ans_valid         in   logic                   Sink tap: an answer with
                                                 ``SCHED_TAG_BIT`` set ended
i_ans_ep            in   logic [4:0]             Its endpoint
i_ans_tag           in   logic [31:0]            Its TAG word
i_ans_status        in   logic [31:0]            Its STATUS word (not used)
i_ans_lb_status     in   logic [6:0]             Its LB_STATUS bits
o_irq_done          out  logic                   Batch done event
o_irq_error         out  logic                   Job error event
==================  ===  ======================  ==============================

``o_mb_start_valid``, ``o_ict_start_valid`` and ``o_net_req_valid`` are
flops ANDed with ``NOT i_lock``, so no start is offered in a cycle in which
``i_lock`` is high. Every other output is a flop or a function of flops
only. At most one of ``o_mb_start_valid``, ``o_ict_start_valid`` and a
start request on ``o_net_req_valid`` is high in any cycle.

The March controllers, the interconnect engine, the fuse controller and the
root's third source are specified in their own sections. The scheduler
relies on these properties of them:

* A controller or engine takes a start only when it can run it, and reports
  every end of a run it took from the scheduler, passed, failed or aborted,
  with one end pulse. It never reports a run it did not take from the
  scheduler.
* An abort pulse is taken in the cycle it is high. It aborts a run started
  by the scheduler and is ignored otherwise.
* The root takes the scheduler's requests only after the drain that
  ``o_net_run`` starts, and takes payload words only of a packet whose
  request it has taken. While ``i_lock`` is high it takes no request and
  takes and discards every payload word presented.
* The sink tap pulses ``i_ans_valid`` for every well-formed answer whose TAG
  word has ``SCHED_TAG_BIT`` set, at most once per cycle.

2. Registers
============

2.1 Register map
----------------

The registers are given in the following table. Every access is answered in
the cycle after its request. A read returns the state of the request cycle
and has no side effect. A write takes effect at the edge that ends the
request cycle, so the next cycle sees it. Byte strobes are ignored, so every
write writes the whole register. A write to a read-only register, a read of
CTRL, an access to an offset not in the table, and the writes listed in 2.5
answer error and change nothing.

======  ============  ======  ======  ========================================
Offset  Name          Access  Reset   Fields
======  ============  ======  ======  ========================================
0x00    CTRL          WO      \-      Bit 0 RUN, bit 1 ABORT, bit 2 RELEASE
                                      (2.2)
0x04    STATUS        RO      0       Bits 1:0 batch state (table below), bit
                                      2 stopped on fail, bit 3 job error, bit
                                      4 charge held, bits 15:8 batch number
0x08    COUNT_A       RO      0       Jobs in result passed (bits 4:0), failed
                                      (12:8), aborted (20:16), error (28:24)
0x0C    COUNT_B       RO      0       Jobs in result timed out (bits 4:0),
                                      lost (12:8), skipped (20:16), refused
                                      (28:24)
0x10    BUDGET        RW      0       Bits 15:0 power budget
0x14    STAGGER       RW      0       Bits 9:0 minimum cycles between taken
                                      starts, 0 to 1,023
0x18    LOAD          RO      0       Bits 15:0 charged weight (3.4)
0x1C    PEAK          RO      0       Bits 15:0 largest LOAD of the batch
0x20    CYCLE         RO      0       Batch cycle counter (3.2)
0x24    STATES_LO     RO      0       Job state codes of jobs 0 to 7, job
                                      ``j`` in bits ``4j+3:4j``
0x28    STATES_HI     RO      0       Job state codes of jobs 8 to 15, job
                                      ``j`` in bits ``4(j-8)+3:4(j-8)``
0x30    JOB_SEL       RW      0       Bits 3:0 selected job, one register per
                                      register master
0x34    JOB_CTRL      RW      0       Kind, target and flags of the selected
                                      job (2.4)
0x38    JOB_MASK      RW      0       Memory-select or endpoint mask of the
                                      selected job
0x3C    JOB_WEIGHT    RW      0       Bits 15:0 weight of the selected job
0x40    JOB_TIMEOUT   RW      0       Timeout of the selected job in cycles,
                                      zero for none
0x44    JOB_STATE     RO      0       Bits 3:0 state code, bit 4 lost charge
                                      held, bits 15:8 batch number of its
                                      last start
0x48    JOB_START     RO      0       Batch cycle of the selected job's start
0x4C    JOB_END       RO      0       Batch cycle of the selected job's end
0x50    STOP_TIMEOUT  RW      0x1000  Second timeout of a stopped job whose
                                      own timeout is zero, in cycles (5.2)
======  ============  ======  ======  ========================================

Bits not named in a read-only register read as zero. The batch state codes
of STATUS bits 1:0 (``sched_batch_e``) are given in the following table.

====  ========  ===============================================================
Code  Name      Meaning
====  ========  ===============================================================
0     IDLE      No batch since reset
1     RUNNING   A batch runs
2     DONE      The last batch ended (3.5)
3     ABORTED   The last batch ended after an ABORT or the lock
====  ========  ===============================================================

STATUS bit 2 is set when a stop-on-fail job ended with a result other than
passed (6.2). Bit 3 is set by every job error event (8). Bit 4 is set while
any job holds a lost charge (5.3). RUN clears bits 2 and 3. The batch number
counts accepted RUN writes, goes from 255 to 0, and is the one in the READ
tags of section 4.2.

2.2 CTRL
--------

CTRL is written with a command in bits 2:0. Bits 31:3 must be zero. The
commands are given in the following table.

====  =======  ==============================================================
Bit   Name     Effect
====  =======  ==============================================================
0     RUN      Starts a batch (3.1). Answers error while a batch runs or
               while ``i_lock`` is high
1     ABORT    Stops the running batch (6.1). Ignored when no batch runs
2     RELEASE  Releases every lost charge (5.3), whether or not a batch runs
====  =======  ==============================================================

A write with RUN and ABORT both set answers error and does nothing. RELEASE
may be combined with either. With RUN it takes effect in the same edge, so
the batch starts with the released load, and the released engines and
endpoints are free to the jobs of the batch. An entry whose charge that
write releases is not armed by its RUN, because it held the charge in the
RUN cycle (3.1). It stays LOST, with its start and end cycles and batch
number, and is armed by the next RUN.

2.3 Result counts
-----------------

COUNT_A and COUNT_B count the table entries whose state code, as JOB_STATE
would read it in the request cycle, equals each result. Each count is 0 to
16. A lost job from an earlier batch whose charge is still held keeps state
lost, so it is counted as lost in every later batch until its table entry
is written.

2.4 Job table
-------------

The job table has 16 entries (``SCHED_JOBS``). Entry ``j`` is reached
through the window registers JOB_CTRL to JOB_END after writing ``j`` to
JOB_SEL. Each register master (APB, TAP, processor) has its own JOB_SEL, and
the window uses the JOB_SEL of the master of each request, so hosts never
disturb each other. JOB_SEL does not advance. A write to JOB_SEL with bits
31:4 nonzero answers error.

The JOB_CTRL fields are given in the following table. A write with any other
bit set answers error and changes nothing.

=====  ============  =========================================================
Bits   Field         Meaning
=====  ============  =========================================================
2:0    kind          ``sched_kind_e`` (table below)
5:4    target        March controller ``k`` (March job); must be 0 for the
                     other kinds
8      continue      Logic BIST: 0 start, 1 continue
9      compare       Logic BIST: compare the signature at the segment end
12     barrier       Hold the job until every job above it has ended
13     stop_on_fail  End the batch early when this job does not pass
=====  ============  =========================================================

The job kinds are given in the following table. The scheduler stores any
kind and target. An illegal one refuses the job at RUN (3.1).

====  =====  ===================================================  ===========
Code  Kind   Target and mask                                      Engine
====  =====  ===================================================  ===========
0     NONE   The entry is empty                                   \-
1     MARCH  ``target`` is controller ``k``. ``mask`` is the      Controller
             memory-select mask loaded into its MEM_SEL           ``k``
2     ICT    ``target`` 0. ``mask`` is stored and not used        Interconnect
                                                                  engine
3     LBIST  ``target`` 0. ``mask`` is the endpoint mask, bit     Endpoints of
             ``e`` for endpoint ``e``                             the mask
4-7   \-     Illegal                                              \-
====  =====  ===================================================  ===========

Continue and compare are used by LBIST jobs only. On a MARCH or ICT job
they are stored and read back like every other field, and have no effect.
They refuse neither the JOB_CTRL write nor the job at RUN. The weight is the
job's
power in the units of BUDGET. The timeout is in cycles of ``i_clk``, and
zero means no timeout. Every field resets to zero, so after reset every
entry is empty.

The job state codes (``sched_job_state_e``) are given in the following
table. A job in one of codes 8 to 15 has ended, and the code is its result.

====  =========  ==============================================================
Code  Name       Meaning
====  =========  ==============================================================
0     EMPTY      Kind NONE. Read whatever the stored state
1     IDLE       Written or reset, not armed by a RUN since
2     PENDING    Armed, not started
3     RUNNING    Started
4     STOPPING   Stopped by a timeout or ABORT, waiting for the engine's end
8     PASSED     The engine reported a pass
9     FAILED     The engine reported a fail
10    ABORTED    Aborted by ABORT, the lock, or an abort the engine reported
11    ERROR      Logic BIST: an endpoint refused the start, was busy, or
                 answered with no segment result (4.3)
12    TIMED_OUT  Stopped by its timeout, and the engine reported its end
13    LOST       The engine did not report within the second timeout (5.2)
14    SKIPPED    Never started, because the batch was aborted, stopped on
                 fail or ended (3.5)
15    REFUSED    Not armed at RUN (3.1)
====  =========  ==============================================================

Codes 5 to 7 are never used. JOB_START reads the batch cycle (3.2) of the
cycle in which the job's start was taken, and zero when the job has not been
started since it was last written or armed. JOB_END reads the batch cycle of
the cycle in which the job ended, and zero when it has not ended (codes 0 to
4) or was refused. JOB_STATE bits 15:8 read the batch number in which the
job was last started, and zero when it has not been started since reset.
Unlike the start and end cycles, they are not cleared by a table write or a
RUN. A lost job keeps these values from its own batch.
Because the batch number goes from 255 to 0, a job started in batch 0 reads
zero in bits 15:8, as if it had not been started.

A write to any of JOB_CTRL, JOB_MASK, JOB_WEIGHT and JOB_TIMEOUT sets the
state of the entry to IDLE and clears its start and end cycles, whatever
field it writes.

2.5 Writes that answer error
----------------------------

The writes that answer error and change nothing, besides those of 2.1, are
given in the following table.

===========================  ==================================================
Write                        Answers error when
===========================  ==================================================
CTRL                         Bits 31:3 nonzero, RUN and ABORT both set, RUN
                             while a batch runs, RUN while ``i_lock`` is high
BUDGET                       A batch runs, bits 31:16 nonzero, or the value is
                             below LOAD
STAGGER                      A batch runs, or bits 31:10 nonzero
JOB_SEL                      Bits 31:4 nonzero
JOB_CTRL                     A batch runs, the entry holds a lost charge, or
                             a bit outside the fields of 2.4 is set
JOB_MASK, JOB_TIMEOUT        A batch runs, or the entry holds a lost charge
JOB_WEIGHT                   A batch runs, the entry holds a lost charge, or
                             bits 31:16 nonzero
STOP_TIMEOUT                 A batch runs, or the value is zero
Any register                 The request's master is not one of the three
                             register masters (reads answer error too)
===========================  ==================================================

Reads are allowed at any time. The register bus gives one transaction at a
time, and issues the next request no earlier than the cycle after an answer.
A RUN and a table write from two masters therefore never meet in one cycle,
and the later sees the earlier one's effect: a table write after an accepted
RUN answers error, and a RUN after a table write runs the written table.
No request can arrive in the cycle in which a RUN is taken, because the RUN
is still unanswered then.

2.6 Register header
-------------------

The C header ``sw/kd_regs.h`` is generated from the RTL packages and gives
software and testbenches every address, field and code of this block. Each
name is ``KD_`` followed by the package name. The scheduler's names are
given in the following table.

===================================  =========================================
Names                                Content
===================================  =========================================
``KD_SCH_CTRL`` to                   Register addresses (block base plus
``KD_SCH_STOP_TIMEOUT``              offset)
``KD_SCH_CTRL_*_BIT``,               CTRL command bits and width
``KD_SCH_CTRL_W``
``KD_SCH_ST_*``                      STATUS field positions, and
                                     ``KD_SCH_ST_BATCH_W`` the batch state
                                     width
``KD_SCH_COUNT_W``,                  COUNT_A and COUNT_B: result count ``i``
``KD_SCH_COUNT_STRIDE``              of the register in bits from
                                     ``i * STRIDE``, ``W`` bits wide
``KD_SCH_STATE_W``,                  STATES_LO and STATES_HI: job ``j`` in
``KD_SCH_STATES_PER_WORD``           bits from ``(j % PER_WORD) * STATE_W``
``KD_SCH_JC_*``, ``KD_SCH_KIND_W``,  JOB_CTRL field positions and widths,
``KD_SCH_TARGET_W``                  and ``KD_SCH_JC_FIELDS`` the mask of
                                     its legal bits (0x3337)
``KD_SCH_JS_*``                      JOB_STATE field positions
``KD_SCH_WEIGHT_W``,                 Widths of weight, BUDGET, LOAD, PEAK,
``KD_SCH_STAGGER_W``,                STAGGER, timeouts, CYCLE and batch
``KD_SCH_TIMEOUT_W``,                number
``KD_SCH_CYCLE_W``,
``KD_SCH_BATCH_W``
``KD_SCHED_JOBS``,                   Job table entries and JOB_SEL width
``KD_SCHED_JOB_W``
``KD_SCH_STOP_TIMEOUT_RESET``        Reset value of STOP_TIMEOUT
``KD_SCHED_TAG_BIT``,                READ tag fields (4.2)
``KD_SCH_TAG_*``
``KD_KIND_*``, ``KD_JOB_*``,         Job kinds, job state codes and batch
``KD_BATCH_*``                       state codes
===================================  =========================================

The other constants of section 10 are in the header under their own names.

3. Batch
========

3.1 RUN
-------

A RUN write accepted in cycle ``r`` (its request cycle) acts at the edge
that ends cycle ``r``:

* The batch state becomes RUNNING, the batch number increments, CYCLE and
  the STATUS stop and error bits clear, and the stagger restarts, so the
  first start of the batch has no stagger constraint.
* Every entry of kind NONE and every entry holding a lost charge is left as
  it is. Every other entry becomes PENDING, or REFUSED when any of the rules
  below holds. Start and end cycles of these entries clear.
* ``o_net_run`` pulses in cycle ``r + 1``, the cycle of the answer.

A job is refused when its kind is 4 to 7, its kind is ICT or LBIST with a
nonzero target, its weight exceeds BUDGET, or its kind is MARCH or LBIST
with a zero mask. A refused job never starts and is not part of the batch.
The other jobs run. A RUN with no job to arm starts a batch that ends in
cycle ``r + 1`` (3.5).

3.2 Batch cycle counter
-----------------------

CYCLE is 32 bits and saturates at all ones. It is zero in cycle ``r + 1``
after a RUN accepted in cycle ``r``, and increments at every edge that ends
a cycle in which the batch state is RUNNING. In cycle ``t`` of a running
batch it therefore reads ``t - r - 1``. It holds after the batch ends and
clears at the next RUN. The batch cycle of an event in cycle ``t`` is the
value of CYCLE in cycle ``t``.

3.3 Admission
-------------

Admission runs as a two-stage pipeline. In each cycle ``t`` the first stage
evaluates every entry against the state of cycle ``t`` and registers a
vector of eligible jobs. In cycle ``t + 1`` the second stage picks the first
eligible job of that vector in table order (lowest index) and registers its
start request, which is therefore offered from cycle ``t + 2``. This fixed
delay of two cycles (``SCH_PICK_DELAY``) keeps the 16 fit compares and the
priority pick in separate stages.

Job ``j`` is eligible in cycle ``t`` when every condition of the following
table holds in cycle ``t``.

================  ============================================================
Condition         Holds when
================  ============================================================
Batch open        The batch state is RUNNING, no ABORT has been accepted and
                  no stop-on-fail job has failed in this batch
Pending           Job ``j`` is PENDING
Fit               LOAD + weight of ``j`` <= BUDGET, compared at 17 bits
Engine free       MARCH: no job on controller ``k`` is running, stopping or
                  holding a lost charge. ICT: no ICT job is running, stopping
                  or holding a lost charge. LBIST: the job's mask shares no
                  endpoint with the mask of any LBIST job running, stopping
                  or holding a lost charge
Fuse idle         MARCH only: ``i_fuse_busy`` is low in cycle ``t``
Packet builder    LBIST only: the packet builder is idle and no stop packet
                  waits (4.2)
Barrier           The barrier flag of ``j`` is clear, or no job above ``j``
                  (index below ``j``) is PENDING, RUNNING or STOPPING
No start offered  No start request is offered in cycle ``t``
================  ============================================================

Let ``f(t)`` be the first eligible job in cycle ``t``. Its start request is
offered from cycle ``u = t + 2`` when all of the following hold:

* no start request is offered in cycle ``t + 1``;
* the batch is open in cycle ``t + 1``, ``i_lock`` is low in it, and no
  ABORT is accepted and no stop-on-fail job fails in it;
* ``u >= s + STAGGER``, where ``s`` is the cycle in which the last start of
  this batch was taken. There is no such constraint before the first start
  of a batch.

When the stagger condition fails, the pick is dropped, and the pipeline picks
again from the state of the next cycle, so the request is offered in the
first cycle ``u`` for which ``f(u - 2)`` exists and the conditions above hold
for cycle ``u - 1``. It is offered for ``f(u - 2)``.

A start can be taken only in a cycle in which its request is offered. Because
a pick is made only from a cycle with no request offered, and issued only if
none is offered in the next cycle either, no start is taken between the
cycle in which the pick reads LOAD and the cycle in which its request
appears. LOAD can only fall in that time, because only a taken start adds a
charge, and BUDGET cannot change during a batch. A job therefore never starts
unless it fits with the LOAD of the cycle in which its start is taken. The
same holds for its engine and its endpoints. The rule also spaces taken
starts at least three cycles apart, whatever STAGGER, and leaves the budget
to decide which job goes first: a later light job can start ahead of an
earlier heavy one that does not fit yet.

An offered start request is held until it is taken, except that it is
withdrawn when ``i_lock`` is high (the output is gated in that cycle), and
from the cycle after an ABORT is accepted or a stop-on-fail job fails in a
cycle in which it is not taken. A withdrawn job becomes SKIPPED. The
``i_fuse_busy`` input is sampled only by the first stage, so a March request
once offered waits for the controller's handshake alone.

A start is taken as given in the following table. In the take cycle ``s``
the job's weight is charged, so LOAD includes it from cycle ``s + 1``, its
state becomes RUNNING, its start cycle and batch number are recorded, and
its timeout starts (5.1).

======  ======================================================================
Kind    Start taken in the cycle in which
======  ======================================================================
MARCH   ``o_mb_start_valid[k]`` and ``i_mb_start_ready[k]`` are high.
        ``o_mb_mem_sel`` carries the job's mask while the request is offered
ICT     ``o_ict_start_valid`` and ``i_ict_start_ready`` are high
LBIST   ``o_net_req_valid`` and ``i_net_req_ready`` are high for the job's
        start CONFIG request (4.2)
======  ======================================================================

Consecutive taken starts of a batch are at least ``max(3, STAGGER)`` cycles
apart.

3.4 Load and peak
-----------------

A job is charged from the edge that ends its take cycle until the edge that
ends the cycle in which it ends, or, when it is lost, until its charge is
released (5.3). LOAD in cycle ``t`` is the sum of the weights of the jobs
charged in cycle ``t``. Because a charged entry cannot be written, its
weight is fixed while it is charged. LOAD never exceeds BUDGET: a start is
taken only when it fits, BUDGET changes only while no batch runs, and a
BUDGET write below LOAD answers error.

PEAK is the largest value of LOAD in the cycles from ``r + 1`` to the batch
end cycle, where ``r`` is the RUN cycle. It reads zero before the first RUN
and holds after the batch ends.

3.5 Batch end
-------------

The batch ends in the first cycle ``e`` in which the batch state is RUNNING,
``i_lock`` is low, and all of the following hold:

* no job is RUNNING or STOPPING;
* no start request is offered and the packet builder is idle;
* no PENDING job could start: for every PENDING job ``j``, LOAD + weight of
  ``j`` exceeds BUDGET, or its engine or one of its endpoints is held (by a
  lost job, the only charged jobs left), or its barrier flag is set and a
  job above it is PENDING.

The fuse controller and the stagger never end a batch, because they only
delay a start. At the edge that ends cycle ``e`` every PENDING job becomes
SKIPPED with end cycle ``e`` and the batch state becomes DONE, or ABORTED
when an ABORT was accepted in the batch. ``o_irq_done`` pulses in cycle
``e + 1``. When at least one job was skipped at the batch end,
``o_irq_error`` also pulses in cycle ``e + 1``, because those jobs were held
by a lost charge. A batch that is stopped on fail or aborted has skipped its
pending jobs already, and ends when its running and stopping jobs have
ended.

3.6 Ownership
-------------

``o_mb_own[k]`` is high while the batch state is RUNNING and an entry of
kind MARCH with target ``k`` is not REFUSED. ``o_ict_own`` is the same for
kind ICT. ``o_fuse_prog_block`` is the OR of ``o_mb_own``. The outputs
follow the state of the cycle, so they rise in cycle ``r + 1`` and fall in
cycle ``e + 1``. A direct register write that these outputs refuse is
specified in the engine's own section.

4. Jobs
=======

4.1 March and interconnect jobs
-------------------------------

A March job on controller ``k`` starts through ``o_mb_start_valid[k]``,
with its mask on ``o_mb_mem_sel``. The controller's MODE, PASSES, DEPTH,
BG, NELEM and microcode are written beforehand, as for a direct start. An
interconnect job starts through ``o_ict_start_valid`` with the engine's
registers written beforehand.

The job ends at an end report of its engine (``i_mb_end[k]`` or
``i_ict_end``) in a cycle after its take cycle, while it is RUNNING or
STOPPING. A report in the take cycle itself belongs to no job and is
ignored. So is a report from an engine that no job holds. A report ends the
job at the edge that ends the report cycle, and the job's charge is released
there. Its result is given in the following table.

===============================  ============================================
Job state in the report cycle    Result
===============================  ============================================
RUNNING, ``ENG_PASS``            PASSED
RUNNING, ``ENG_FAIL``            FAILED
RUNNING, ``ENG_ABORTED``         ABORTED
STOPPING after a timeout         TIMED_OUT, whatever the report
STOPPING after ABORT             ABORTED, whatever the report
===============================  ============================================

4.2 Logic BIST jobs
-------------------

The scheduler is the third source of the network root. It builds one packet
at a time in a packet builder. For a start the builder sends a CONFIG packet
and then a READ packet. For a stop it sends a stop CONFIG packet and then a
READ packet. Every request has ``spec.dest_mode`` = ``DEST_MASK``,
``dest_id`` 0, ``kind_s``, ``kind_e``, ``kind_m``, ``capture`` and
``flags`` zero, and ``mask`` equal to the job's mask. The packets are given
in the following table. Register indices are ``ep_reg_e`` and control bits
are those of ``kd_pkg``.

============  =========  ======  ==============================================
Packet        ptype_sel  length  Payload words in order
============  =========  ======  ==============================================
Start CONFIG  CONFIG     4       ``EP_REG_CTRL`` (0x4); 0x1 (clear logs);
                                 ``EP_REG_LB_CTRL`` (0xB); start 0x1 or
                                 continue 0x2, with compare 0x4 ORed in
Stop CONFIG   CONFIG     2       ``EP_REG_LB_CTRL`` (0xB); stop 0x8
READ          READ       1       The tag word (table below)
============  =========  ======  ==============================================

The clear pair precedes the control pair in the same packet, so an endpoint
answer showing done can only come from the segment that this job began. The
READ is held by each endpoint and answered at the segment end. The READ tag
word is given in the following table. The scheduler never sends a packet to
an endpoint outside the job's mask.

=====  ========  ==============================================================
Bits   Field     Value
=====  ========  ==============================================================
31     mark      1 (``SCHED_TAG_BIT``)
30:16  \-        0
15:8   batch     The batch number of the job's start
7:5    \-        0
4      stop      0 for the start READ, 1 for the stop READ
3:0    job       Job index
=====  ========  ==============================================================

The builder states and their timing are given in the following table. Each
state lasts until its word or request is taken.

===============  ==============================================================
State            Output
===============  ==============================================================
IDLE             Nothing
CONFIG request   ``o_net_req_valid`` with the start or stop CONFIG request
CONFIG payload   ``o_net_valid`` with the next CONFIG word, ``o_net_last`` on
                 the final one
READ request     ``o_net_req_valid`` with the READ request
READ payload     ``o_net_valid`` and ``o_net_last`` with the tag word
===============  ==============================================================

Each state after IDLE begins in the cycle after the previous one's last
word or request is taken, and the builder is IDLE again from the cycle after
the tag word is taken. In a cycle in which the builder is IDLE the admission
pipeline's LBIST start goes first: when the second stage issues an LBIST
start it enters the CONFIG request state for it. Otherwise, when one or
more stop packets wait, it enters the CONFIG request state for the waiting
stop of the lowest job index. A stop waits from the edge at which its job
becomes STOPPING until the builder takes it up. It stops waiting when its
job ends first. Once taken up, a stop packet and its READ are sent even if
the job ends meanwhile.

Answers are tracked per endpoint. At the take of job ``j``'s start CONFIG
request every endpoint of its mask becomes pending. An answer pulse on
``i_ans_valid`` in cycle ``x`` is registered and checked in cycle ``x + 1``,
its answer cycle. It counts for job ``j`` (tag bits 3:0) when, in the answer
cycle, job ``j`` is an LBIST job that is RUNNING, STOPPING or holding a lost
charge, its batch number equals tag bits 15:8, bit ``i_ans_ep`` of its mask
is set and that endpoint is pending. A counted answer clears the endpoint's
pending bit at the edge that ends the answer cycle and records the
endpoint's outcome. Every other answer is ignored: a second answer of an
endpoint, an answer of another job or batch, and tag bits 30:16, 7:4 are not
checked. When the answer cycle's counted answer clears the last pending
endpoint of the job, the job ends at the edge that ends the answer cycle,
and this is its end cycle.

4.3 Logic BIST result
---------------------

The outcome of each answering endpoint is given by its LB_STATUS bits in
the following table, the first matching row applying.

========================================================  ===========
LB_STATUS                                                 Outcome
========================================================  ===========
REFUSED (bit 4) or BUSY (bit 5) set                       error
ABORTED (bit 1) set                                       aborted
DONE (bit 0) set, compare asked, PASS (bit 2) clear       failed
DONE set                                                  passed
Otherwise (no segment result)                             error
========================================================  ===========

A RUNNING job's result is ERROR when any endpoint's outcome was error, else
ABORTED when any was aborted, else FAILED when any failed, else PASSED. A
STOPPING job's result is TIMED_OUT or ABORTED by its stop, as in 4.1. An
endpoint counts as passed only when it shows done, pass where compare was
asked, and neither refused nor busy.

Software must not send packets to an endpoint of a running LBIST job. The
endpoint marks them busy errors, and a READ would replace the scheduler's
held READ and leave the job to its timeout.

5. Timeouts, stops and lost jobs
================================

5.1 Timeout
-----------

A job with timeout ``T`` of 1 or more that was taken in cycle ``s`` times
out in cycle ``s + T`` when it is still RUNNING then and its engine does not
end it in that cycle. At the edge that ends cycle ``s + T`` it becomes
STOPPING and its stop begins:

* A March or interconnect job gets one abort pulse on ``o_mb_abort[k]`` or
  ``o_ict_abort`` in cycle ``s + T + 1``. The stop reaches the engine in that
  cycle.
* An LBIST job's stop packet waits for the builder (4.2). The stop reaches
  the endpoints in the cycle in which the root takes the stop CONFIG request.

A job with timeout zero never times out. Only ABORT stops it, and after
that stop it is lost when its engine does not end it within STOP_TIMEOUT
(5.2).

5.2 Second timeout and lost jobs
--------------------------------

A STOPPING job whose stop reached its engine in cycle ``a`` is lost in cycle
``a + S`` when it is still STOPPING then and its engine does not end it in
that cycle. ``S`` is the job's own timeout when it is nonzero, and the value
of STOP_TIMEOUT otherwise, for every job kind. A stop by ABORT therefore has
the same second timeout as a stop by the timeout. Before its stop reaches
the engine a STOPPING job is never lost. At the edge that ends cycle
``a + S`` the job ends with result LOST and its end cycle is ``a + S``. Its
charge stays held, together with its March controller, the interconnect
engine or its endpoints, and ``o_irq_error`` pulses in cycle ``a + S + 1``.

STOP_TIMEOUT is 32 bits wide. Its reset value (``SCH_STOP_TIMEOUT_RESET``,
section 10) covers the stop time of 5.4 for every mask and capture sequence.
A write of zero answers error and leaves the register unchanged, so every
stopped job ends or is lost in a bounded time and a batch always ends after
ABORT. A write while a batch runs answers error, so every stop of a batch
uses the same value. The second timeout applies to March and interconnect
jobs with timeout zero as well, because an engine that fails to report its
abort would otherwise hold the batch open. The March controller reports an
abort three cycles after the abort pulse, and the interconnect engine two
cycles after it, or three when the abort meets the cycle in which its start
is taken (March controller and interconnect engine specifications,
scheduled runs), so any STOP_TIMEOUT of 3 or more lets them end ABORTED.

5.3 Held charges
----------------

A lost job holds its charge across the end of its batch and into later
batches, because its engine may still be running. It is not armed by a RUN,
its entry cannot be written, and it keeps state LOST, its start and end
cycles and its batch number. The charge is released at the edge that ends
the cycle of any of these events:

* A late report: an end report of its March controller or of the
  interconnect engine, or, for an LBIST job, the counted answer of its last
  pending endpoint (4.2). The result stays LOST.
* A RELEASE write, which releases every held charge.
* A cycle in which ``i_lock`` is high (7.1).

Software that has stopped an engine by other means, for example a reset of
the core, releases the charge with RELEASE. It must release only once the
engine has ended: a March or interconnect report that arrives after the
release is taken as the end of the job that holds the engine then. A late
LBIST answer cannot be misread that way, because its tag names the job and
its batch.

5.4 Stop time of a logic BIST job
---------------------------------

The stop time of an LBIST job is the number of cycles from cycle ``a``, in
which the root takes its stop CONFIG request, to the answer cycle (4.2) of
the last answer that the job counts. It holds under these conditions:

* no other packet is ahead of the stop packet in the root's output buffers,
  the routers or the endpoints' input buffers, and every endpoint takes one
  flit per cycle;
* the ring carries no answer other than those to this job's READs, and
  ``i_lock`` stays low;
* every endpoint of the mask runs the segment that the job started, or has
  ended it, and stops as the Network Router and Scan Endpoint
  specification gives (section 4.8).

Each endpoint then sends up to two answers: one for the held start READ at
its segment end, and one for the stop READ that follows the stop CONFIG
packet. The stop time is the sum of the steps of the following table, for
``N`` endpoints in the mask and a capture sequence of ``C`` cycles
(``2D + 1`` or ``2D + G + 2``, Network Router and Scan Endpoint
specification, section 4.3).

=================================================================  ============
Step                                                               Cycles
=================================================================  ============
Root take to the stop pair's data word taken at every endpoint:    12
three cycles through the root, four through the router with one
more for the header, one into the endpoint's input buffer, and
flit 3 of the packet
Stop pair to the stop READ's tag word taken: segment end and the   ``C + 8``
parser's wait of at most ``C + 6`` cycles, then the READ's header
and mask flits
Tag word to the answer's header on the endpoint's ring output      2
Ring: up to 31 endpoints passed at 2 cycles each                   62
Answers: ``2N`` packets of 12 flits through the hub's ring input   ``24N - 1``
Last flit taken by the sink to the answer cycle                    2
=================================================================  ============

The stop time is therefore at most ``C + 85 + 24N`` cycles. The largest
case, 32 endpoints with launch-off-capture, ``D`` = 255 and ``G`` = 255
(``C`` = 767), gives 1,620 cycles. An LBIST job whose second timeout ``S``
(5.2) is at least its stop time ends TIMED_OUT, or ABORTED when ABORT
stopped it, and is never lost when the conditions above hold. A packet
ahead of the stop in the network or another job's answers on the ring add
their own flits to the stop time, so software that sends packets during a
batch should raise the second timeout to match.

6. ABORT and stop on fail
=========================

6.1 ABORT
---------

An ABORT accepted in cycle ``x`` while a batch runs acts at the edge that
ends cycle ``x``. Every PENDING job becomes SKIPPED with end cycle ``x``, a
start request offered in cycle ``x`` and not taken in it is withdrawn, and
no further start is requested. Every RUNNING job becomes STOPPING and is
stopped as for a timeout: the abort pulses are in cycle ``x + 1``, and LBIST
stop packets wait for the builder. A job whose start is taken in cycle ``x``
starts and is stopped in the same way. A job that is STOPPING already keeps
its stop. The batch ends when no job is RUNNING or STOPPING and the builder
is idle (3.5), with state ABORTED.

6.2 Stop on fail
----------------

When a job with the stop-on-fail flag ends in cycle ``x`` with any result
other than PASSED (FAILED, ABORTED, ERROR, TIMED_OUT or LOST), the batch is
stopped on fail at the edge that ends cycle ``x``: STATUS bit 2 sets, every
PENDING job becomes SKIPPED with end cycle ``x``, an offered start request
not taken in cycle ``x`` is withdrawn, and no further start is requested.
Running and stopping jobs finish normally. A job whose start is taken in
cycle ``x`` starts and runs. The batch ends as in 3.5 with state DONE.

7. Lock and resets
==================

7.1 Lock
--------

The lock aborts every engine by its lock wire. In a cycle in which
``i_lock`` is high, the start request outputs are low, and at the edge that
ends the cycle:

* a running batch ends at once with state ABORTED. Every RUNNING or STOPPING
  job ends ABORTED, even when its engine reports in that cycle, and every
  PENDING job becomes SKIPPED, all with end cycle equal to that cycle. A
  stop-on-fail job among those that end ABORTED sets STATUS bit 2 (6.2).
  ``o_irq_done`` pulses in the next cycle;
* every held charge is released and every endpoint stops being pending;
* the packet builder drops a request not yet taken and every waiting stop.
  A packet whose request the root has taken is completed to its last
  payload word, which the root takes and discards while locked, and no READ
  follows it.

While ``i_lock`` is high RUN answers error. The register bus refuses every
access to this block while locked, so the block sees RUN while locked only
from a master the bus lets through.

7.2 Resets
----------

The scheduler runs in ``i_clk`` and is reset by the functional reset
``i_rst_n``, which ``kd_top`` combines with power-on reset. A functional or
power-on reset empties the job table (every field zero, every state IDLE,
so every entry reads EMPTY), ends a batch without any interrupt, releases
every charge, clears every pending endpoint, returns the builder to IDLE,
and returns every register to its reset value, the batch number included.
During reset no register request is answered, every valid and pulse output
is low from the first edge of reset, and every input is ignored. An engine
that a reset leaves running is no longer charged, so software that resets
the scheduler alone must not start a batch before the engines it started
have ended.

A reset of the TCK domain alone (TRST or Test-Logic-Reset) does nothing to
the scheduler, because no part of it is in the TCK domain. Batches, charges
and results continue as they are.

7.3 First cycle after a reset or the lock
-----------------------------------------

The scheduler sees one reset, so a functional reset and a power-on reset act
alike. The scheduler has no ready output: the handshakes it takes part in
are its own requests, which are low during reset. What arrives in the first
cycle after a reset, or in the first cycle in which ``i_lock`` is low again,
is given in the following table.

==================================  ==========================================
Input in the first cycle            Outcome
==================================  ==========================================
Register request after a reset      Taken and answered in the next cycle
                                    with the reset values, as at any other
                                    time. A RUN is accepted
Register request after the lock     As after a reset, with the values the
                                    lock left (7.1)
End report of a March controller    Ignored, because no job holds an engine
or the interconnect engine, after   after a reset or the lock (4.1)
a reset or the lock
Answer pulse on ``i_ans_valid``,    Registered and checked in the next cycle,
after a reset or the lock           and ignored, because no endpoint is
                                    pending (4.2)
==================================  ==========================================

An answer pulse in the last cycle of reset is lost with the reset. One in
the last locked cycle is checked in the first cycle after the lock and is
ignored in the same way.

8. Interrupts
=============

The two event outputs are flops that pulse in the cycle after their cause,
one pulse per cycle whatever the number of causes. The events are given in
the following table.

=============  ================================================================
Output         Cause in cycle ``t``
=============  ================================================================
o_irq_done     The batch ends (3.5, 6, 7.1)
o_irq_error    A job ends TIMED_OUT, a job is lost (5.2), or a job is skipped
               at the batch end (3.5)
=============  ================================================================

Each error event also sets STATUS bit 3. The global registers make both
pulses sticky causes ``IRQ_SCHED_DONE`` and ``IRQ_SCHED_ERROR``. The
processor waits for a batch with its register wait instruction on STATUS.

9. Events that meet
===================

Several events can meet on one job, engine or register in one cycle. Their
outcomes are given in the following table. Where two events of one row are
in different cycles, each takes effect in its own cycle.

==========================================  ==================================
Events in one cycle                         Outcome
==========================================  ==================================
End report and timeout of the same job      The report ends the job with the
                                            result of 4.1 or 4.3. No stop
End report and second timeout               The report ends the job TIMED_OUT
                                            or ABORTED by its stop. Not lost
End report and ABORT                        The report ends the job with its
                                            own result (RUNNING row of 4.1).
                                            No abort pulse to its engine
End report and ``i_lock`` high              ABORTED (7.1)
Table write and ``i_lock`` high             The entry is written and becomes
                                            IDLE with its start and end
                                            cycles cleared (2.4), as without
                                            the lock
Timeout of a RUNNING job and ABORT          The job becomes STOPPING by its
                                            timeout (5.1), not by the ABORT.
                                            It ends TIMED_OUT at its engine's
                                            report, or LOST at its second
                                            timeout, and either end raises
                                            the job error event (8)
Start taken and ABORT                       The job starts, then stops as in
                                            6.1
Batch end and ABORT                         The batch ends ABORTED. Its
                                            pending jobs are skipped at the
                                            batch end (3.5), with the error
                                            event
Start taken and a stop-on-fail job          The job starts and runs (6.2)
failing
Start request and ``i_lock`` high           Not offered, so never taken.
                                            The job is SKIPPED
Late report or last answer of a lost        The charge is released. The
job                                         result stays LOST
RUN and a late report or last answer of a   The charge is released at the RUN
lost job                                    edge. The job held its charge in
                                            the RUN cycle, so it is not armed
                                            and stays LOST
End report from an engine that no job       Ignored
holds, or in a job's take cycle
Answer with a tag of another job or batch,  Ignored
or from an endpoint not pending for it
RELEASE and a late report                   The charge is released once
RUN and RELEASE in one write, an entry      The charge is released at the RUN
holding a lost charge                       edge. The entry is not armed and
                                            stays LOST (2.2)
Two end reports on different engines, or    Each acts on its own job
a report and an answer
Several jobs timing out                     Each stops. Their stop packets
                                            go in job order
LBIST start issued while a stop waits       The start goes first (4.2)
RUN and a table write from two masters      Never in one cycle (2.5)
Register request in the RUN cycle           Impossible. The next request
                                            sees the batch running
BUDGET write below LOAD                     Error, BUDGET unchanged
==========================================  ==================================

10. Constants
=============

The constants are given in the following table.

==========================  =====  ===========================================
Name                        Value  Meaning
==========================  =====  ===========================================
``SCHED_JOBS``              16     Job table entries
``SCH_PICK_DELAY``          2      Cycles from the eligibility cycle ``t`` to
                                   the first cycle a start request is offered
``SCH_MIN_SPACING``         3      Minimum cycles between taken starts
``SCH_STAGGER_MAX``         1,023  Largest STAGGER
``SCH_STOP_TIMEOUT_RESET``  4,096  Reset value of STOP_TIMEOUT (5.2)
``SCH_WEIGHT_W``            16     Weight, BUDGET, LOAD and PEAK width
``SCH_TIMEOUT_W``           32     Timeout, STOP_TIMEOUT and CYCLE width
``SCH_BATCH_W``             8      Batch number width
``SCH_START_LEN``           4      Start CONFIG payload words
``SCH_STOP_LEN``            2      Stop CONFIG payload words
``SCH_READ_LEN``            1      READ payload words
==========================  =====  ===========================================

11. Verification
================

The reference model and the unit testbench of the scheduler are written from
this section alone. The formal proof of the budget covers the two
invariants of 3.3 and 3.4, and is described in the formal proofs document,
section 2.6.
