==============
Formal proofs
==============

.. contents::
   :depth: 2

1. Design
=========

The proofs cover the properties that random simulation reaches least often:
ordering, loss and duplication in buffers, one owner at a time, and answers
within a bound. Each proof has its own harness module in ``formal/`` that
instantiates the RTL at the smallest size where requests collide, drives it
from free inputs under stated assumptions, and checks it with immediate
assertions. The harness observes ports where it can and reads internal
signals by hierarchical name only where a proof by induction needs them.

Yosys reads the RTL with ``read_slang`` and ``SYNTHESIS`` defined, so the
modules' own assertion blocks are left out of the proofs. Each proved
property is also written as a concurrent assertion at the end of its RTL
module, so Verilator checks it in every simulation with assertions on.

A proof by induction (``mode prove``) holds for every reachable state. A
bounded proof (``mode bmc``) holds for every input sequence up to its depth
from reset and says nothing beyond it. Where SMT k-induction is used, the
harness asserts the invariants that make the step inductive, and these are
proved along with the property. A cover run (``mode cover``) searches from
reset for a trace to each cover statement of its harness, and shows that the
limits a proof is about are reached with its sizes and assumptions.

2. Proofs
=========

2.1 Properties
--------------

The proofs and their properties are listed in the following table.

==================  =====================  ========================================
Proof               Module and size        Properties
==================  =====================  ========================================
fifo-d1             ``kd_fifo``, depth 1   Every word leaves once and in order
fifo-d3             ``kd_fifo``, depth 3   (words carry their sequence number), no
                                           write when full, counts match the
                                           contents
skid                ``kd_skid``            As for the FIFO, at most two words
                                           held, ready low only when both are held
net-router          ``kd_net_router``,     Every flit leaves only the outputs its
                    router 0, outputs 0    packet selects, at most once each,
                    and 1 selectable,      unchanged, after every earlier flit for
                    shipped buffer depths  that output, and a header only once its
                                           mask flit is taken. Outputs stall freely
net-router-bound    As net-router          With no output ready low for more than
                                           one cycle in a row, every selected
                                           output delivers the flit at most 31
                                           cycles after it is taken
net-router-gap3     As net-router          As net-router-bound with gaps of up to
                                           three cycles, at most 57 cycles
net-router-cover    As net-router          Cover run, see section 2.5
regbus              ``kd_regbus``, block   One grant at a time and only when idle,
                    latency 1 or 2         one answer per grant to its owner,
                                           grant within ``8+2L`` and answer within
                                           ``11+3L`` cycles of raising valid
regacc              ``kd_tap`` and         No access replayed or lost across
                    ``kd_tap_bridge``,     Test-Logic-Reset or TRST, at most one
                    TCK and i_clk free     in flight, the bus request equals the
                                           word of the Update-DR that started it
rsp-sink            ``kd_rsp_sink``        The FIFO level grows only by whole good
                                           packets that fit, DROP_COUNT equals the
                                           good packets that did not fit, and the
                                           scheduler tap pulses once for each good
                                           packet whose TAG has bit 31 set, with
                                           its endpoint, TAG, STATUS and LB_STATUS
pfetch              ``kd_pfetch``,         At most 16 bursts offered or in flight,
                    16 bursts, 256-entry   a burst issued only when the buffer has
                    buffer (shipped)       credits for all its beats, beats owed
                                           by AXI never above the credits reserved
                                           for them, no buffer write without a
                                           reserved entry, RREADY high after reset
pfetch-cover        As pfetch              Cover run, see section 2.5
pfetch-small        ``kd_pfetch``,         As pfetch
                    4 bursts, 32-entry
                    buffer
pfetch-small-cover  As pfetch-small        Cover run, see section 2.5
collar-repair       ``kd_collar_repair``,  A retired spare never matches an
                    2 rows, 2 columns      address (row enable low, column
                                           one-hot vector zero from the next cycle)
ict-clear           ``kd_ict``, package    After every reset the sequencer clears
                    sizes (528 lanes,      the faulty-lane table before it adds
                    64 table entries)      the first entry
sched-pkt           Scheduler packet       A logic BIST start is taken only while
                    builder, 16 jobs       its request is offered and the lock is
                                           low. A start request is offered only
                                           in the cycle after an issue, or after
                                           a cycle in which it was offered and
                                           neither taken nor locked
sched-sum           Load sum bound,        When no term of the load sum exceeds
                    16 jobs                the job's charged term plus the weight
                                           taken, the load sum is at most the
                                           charged sum plus the weight taken
sched-sum-small     As sched-sum, 4 jobs   As sched-sum
sched-budget        Scheduler registers,   A start is taken only when LOAD plus
                    job states and         the job's weight is within BUDGET,
                    admission, 4 jobs      LOAD equals the sum of the charged
                                           weights, and LOAD never exceeds BUDGET
fuse-port           ``kd_fuse_port``,      Read and program never high together
                    package widths,        or in reset, address and bit stable
                    timing inputs free     while a strobe is high, each strobe of
                                           the last command taken and high for
                                           its length unless a reset cuts it, one
                                           idle cycle after a read, the recovery
                                           after a pulse, and at least
                                           ``T_RECOVER_DEFAULT`` idle cycles after
                                           every reset release. See section 2.7
==================  =====================  ========================================

The reduced fetch sizes are set through the ``MAX_OUTSTANDING`` and
``BUFFER_DEPTH`` parameters of ``kd_pfetch``, whose defaults are the shipped
values. The buffer depth must be a power of two of at least 16 entries.

2.2 Runs
--------

The runs of ``make formal`` on this revision are listed in the following
table. ``make formal`` prints the CPU time of each proof, the user and
system time of sby and every process it started. The run was pinned to two
cores of the shared 8-core machine while other builds were running.

==================  =======  =====================  =================  =======
Proof               Mode     Depth                  Engine             CPU (s)
==================  =======  =====================  =================  =======
fifo-d1             prove    induction              abc pdr            1
fifo-d3             prove    induction              abc pdr            2
skid                prove    induction              abc pdr            1
net-router          prove    k-induction, depth 3   smtbmc bitwuzla    16
net-router-bound    prove    k-induction, depth 3   smtbmc bitwuzla    15
net-router-gap3     prove    k-induction, depth 3   smtbmc bitwuzla    14
net-router-cover    cover    30 cycles              smtbmc yices       14
regbus              prove    induction              abc pdr            11
regacc              prove    induction              abc pdr            39
rsp-sink            prove    k-induction, depth 3   smtbmc yices       3
pfetch              prove    k-induction, depth 4   smtbmc yices       4
pfetch-cover        cover    24 cycles              smtbmc yices       15
pfetch-small        prove    k-induction, depth 4   smtbmc yices       2
pfetch-small-cover  cover    45 cycles              smtbmc yices       32
collar-repair       prove    induction              abc pdr            1
ict-clear           prove    induction              abc pdr            34
sched-pkt           prove    induction              smtbmc yices       1
sched-sum           prove    induction              smtbmc boolector   13
sched-sum-small     prove    induction              smtbmc boolector   5
sched-budget        prove    induction              smtbmc yices       32
fuse-port           prove    k-induction, depth 12  smtbmc yices       1
==================  =======  =====================  =================  =======

The whole run took 257 CPU-seconds. fuse-port was added after that run and
was measured on its own with ``make formal FORMAL_PROOFS=fuse-port``, not
pinned, while a layout and a synthesis were running. Each SMT proof uses the solver that was
fastest on it among yices, Boolector and Bitwuzla, each run on the same
harness, depth and task. The solver decides the same queries, so the choice
changes the run time only. The alternatives measured in the same conditions
are given in the following table in CPU-seconds.

==================  =====  =========  ========
Proof               yices  Boolector  Bitwuzla
==================  =====  =========  ========
net-router          88     50         11
net-router-bound    78     74         20
net-router-gap3     132    73         19
net-router-cover    15     22         70
pfetch              5      16         4
pfetch-cover        14     24         88
pfetch-small-cover  26     94         173
sched-sum           137    7          94
sched-sum-small     5      3          11
sched-budget        17     20         28
fuse-port           1      1          2
==================  =====  =========  ========

With yices for every SMT proof the same run took 624 CPU-seconds.

2.3 Assumptions
---------------

Every harness starts with reset held low and keeps each handshake rule of
the specification that its inputs must obey. The further assumptions are
these:

* regbus: masters hold valid and the request until granted and wait for the
  answer before the next request; a block answers its pulse once within
  ``L`` cycles, ``L`` at most 2.
* regacc: TCK, i_clk, TRST and TMS are free; the functional reset is applied
  once at the start; the register bus grants only a valid request and
  answers only a granted one. The lock is high at reset, may clear once and
  never clears after it has set again, which is all that the lock sources
  allow. Without that assumption the proof fails: a lock that sets during
  Capture-DR and clears before Update-DR leaves the capture-busy flag clear,
  and the Update-DR starts a second access while one is in flight.
* net-router: one reset at the start, and the input holds a refused flit.
  The mask selects outputs 0 and 1 only, which still makes two outputs
  contend, and the other six outputs are checked to stay empty. For the
  bound proofs, no selected output holds ready low for more than one cycle
  in a row (three for net-router-gap3) while the tracked flit is owed.
  Before that, outputs stall freely.
* pfetch: the AXI slave answers only bursts it has taken. It may spread the
  beats it owes over its open bursts in any way that gives each open burst
  at least one beat and closes the last one with the last owed beat, so a
  slave that keeps to each burst length is one case. Descriptors, register
  accesses, lock, AXI ready and the root side are free. The pattern buffer
  read data is a free input, because no control decision depends on it.
* rsp-sink: the response FIFO depth is the package value, because the depth
  is not a module parameter. The proof closes by induction, so the depth
  does not change its run time. The RAM read data is a free input.
* ict-clear: none beyond the first reset. Reset, lock, the register bus and
  the receive lanes are free afterwards, so a reset or an abort in the middle
  of a run and a start right after reset are covered. Registers without a
  reset start from any value. The proof needs the sequencer to be idle with
  its compare stages empty while the clear is owed, and asserts that as well.
* fuse-port: none beyond the first reset. The reset, the command, the three
  timing inputs and the read data are free in every cycle afterwards, so
  resets of one cycle, resets during a read, a pulse or a recovery, and
  timing that changes during a command are covered.

2.4 Router delivery
-------------------

The router harness marks two flits of its choice with data bits that the
router never reads, the second taken after the first. Because the choice is
free, what is proved for the two holds for every pair of flits. The harness
also writes into each flit its position in the packet and its packet's
select, so the invariants can follow the framing through the input buffer
and the stage. The order proof shows that a marked flit appears only on the
outputs its packet selects, at most once on each and unchanged, and that on
a shared output the first marked flit leaves before the second. The bound
proofs add that each selected output delivers it, which together gives every
flit exactly once and in order.

The bound proofs count the cycles the first marked flit has been owed, from
the cycle after it is taken (for a header, after its mask flit is taken).
The harness computes an upper bound on the cycles still needed from the
flits ahead of it, the output occupancy and each output's run of low ready,
and proves that this bound falls by at least one every cycle. With a ready
gap of at most ``G`` cycles the flit leaves every selected output at most
``5 + 13(G+1)`` cycles after the cycle it is taken in. The bound allows one
cycle to enter the input buffer, one stage cycle for each of the three flits
that can be ahead on the input side and for the flit itself, six deliveries
on a full output to make room, and seven deliveries on its output path up to
and including its own, each within ``G+1`` cycles.

``kd_net_router`` carries the same checks for simulation. It counts the
flits owed to each output from the input framing, follows one flit at a
time, and asserts ``a_deliver_owed``, ``a_deliver_in_order`` and
``a_deliver_bound`` (gap of one cycle, 31 cycles). The router unit test has a
phase in which no output holds ready low for two cycles in a row, and its
longest delivery there is 19 cycles after the take. ``kd_pfetch`` asserts
``a_owed_within_credit`` from its own AXI handshakes.

2.5 Covers
----------

A cover run passes only when every cover statement of its harness is
reached. The cover statements and the first step at which each was reached
are listed in the following table.

==================  ================================================  ======
Run                 Cover statement                                   Step
==================  ================================================  ======
pfetch-cover        16 bursts offered or in flight                    21
pfetch-cover        A burst held back by the burst limit alone        21
pfetch-cover        A burst held back by buffer credits alone         21
pfetch-cover        No free buffer entry                              21
pfetch-cover        A buffer write with no free entry                 21
pfetch-small-cover  The five above, at 4 bursts and 32 entries        7 to 10
pfetch-small-cover  Every buffer entry written and unread             41
net-router-cover    Both marked flits delivered on a shared output    10
net-router-cover    The first marked flit delivered on both outputs   11
net-router-cover    The first owed while the input buffer holds its   16
                    limit of three flits
net-router-cover    The first owed while the output 0 FIFO is full    14
net-router-cover    The first owed for 12 cycles                      24
==================  ================================================  ======

A buffer full of unread beats at the shipped depth needs about 280 cycles
from reset. A cover run at the shipped sizes reached only step 97 in 11
minutes, so that state is covered at the reduced sizes. A cover search at
depth 50 found the first marked flit owed for 18 cycles, 19 cycles after its
take, in 3 minutes, and a search for 22 cycles did not finish in 10 minutes.

2.6 Scheduler budget
--------------------

The budget of ``kd_bist_sched`` is proved on the submodules that hold it:
``kd_bist_sched_regs``, ``kd_bist_sched_jobs`` and ``kd_bist_sched_admit``,
joined as in ``kd_bist_sched`` by the harness
``formal/kd_sched_budget_formal.sv``. The timer and the packet builder are
cut, so their outputs are free inputs of the harness. Register requests,
lock, resets after the first, engine ready and end reports, fuse busy and
every builder output not named below are free in every cycle, with no
register bus rule. The properties are those of 2.1. The harness asserts
these invariants with them, and the induction proves them all:

* Each job's term of the previous cycle's load sum (``term_r``) is its
  weight when it is charged and zero otherwise, LOAD is the sum of these
  terms, and that sum fits in 16 bits. Together with the property this
  states that LOAD is the sum of the charged weights.
* A job charged in the next cycle is charged now or taken now, so each term
  of the load sum is at most the job's present term plus the weight taken.
* The next charges that the load sum reads, which ``kd_bist_sched_jobs``
  forms from the job states and engine events without its RUN, table write
  and ABORT branches, equal those of its next-state logic. This rests on two
  further invariants: a held charge belongs to a lost job, and only a
  running batch has pending, running or stopping jobs.
* An offered start belongs to a job of the table that fits, in a running
  batch, and at most one of the March, interconnect and logic BIST starts is
  offered.
* A job in the registered eligible vector of an open batch still fits and
  could still start, so the batch cannot end between the pick and the
  request.

The harness relies on three facts that other proofs provide. They are
listed in the following table.

=================================================  ===========================
Assumption of sched-budget                         Proved by
=================================================  ===========================
The builder's start is taken only while its        sched-pkt, on
request is offered and ``i_lock`` is low           ``kd_bist_sched_pkt`` with
                                                   every input free
The builder offers a start request only in the     sched-pkt
cycle after an LBIST issue, or after a cycle in
which it was offered, not taken and not locked,
and never in the cycle after a reset
When no term of the load sum exceeds the job's     sched-sum-small (4 jobs),
present term plus the weight taken, the load sum   and sched-sum at 16 jobs
is at most the sum of the present terms plus the
weight taken
=================================================  ===========================

The timer needs no assumption. An expiry only moves a running job to
STOPPING or a stopping one to LOST, and both stay charged.

A single solver query over a 16-term sum does not finish, even for the bare
statement that a subset of the weights sums to no more than the whole set.
The sum bound harness ``formal/kd_sched_sum_formal.sv`` therefore adds one
term per cycle. Its operands are registers that keep their first value,
which is free, and stage ``k`` holds the sum of the first ``k`` terms from
cycle ``k`` on, so each induction step covers one addition. The stages add
the terms in the order and width of the load sum in ``kd_bist_sched_admit``,
and the harness of sched-budget forms its sums the same way. That the last
stage equals the load sum rests on this construction and is not itself
proved.

sched-budget runs at 4 jobs. Every invariant above concerns one job, the
offered request or a prefix of the table, and the number of jobs enters the
argument only through the sum bound, which sched-sum proves at 16 jobs. The
job index stays 4 bits wide, so indices beyond the table are covered. The
weights and BUDGET keep their 16 bits. The same harness at 16 jobs had no
result after 10 minutes. Earlier harnesses on the whole ``kd_bist_sched``,
at 16 and 4 jobs, had no result either with ``abc pdr`` (20 minutes) or
with k-induction (10 to 15 minutes).

The four proofs are one-step inductions (``depth 1``), and their runs are
given in 2.2.

The properties are also concurrent assertions of ``kd_bist_sched`` and
``kd_bist_sched_admit`` (``a_load_is_sum``, ``a_load_le_budget``,
``a_take_fits``), checked in every simulation with assertions on.

2.7 Fuse port timing
--------------------

The harness ``formal/kd_fuse_port_formal.sv`` checks the macro interface
rules of the fuse controller specification, section 10.F.1, at the pins of
``kd_fuse_port``. It observes ``o_fuse_read`` and ``o_fuse_prog`` after
their reset gating, as the macro sees them, so a reset ends a read or a
pulse in the cycle it is asserted. The timing inputs need no tie to their
defaults during or after a reset, because the port takes its recovery at
reset from the constant ``T_RECOVER_DEFAULT`` and not from ``i_t_recover``.

The lengths used by the properties are given in the following table. A
value of 0 acts as 1 in each of them.

==============  ======================  =================================
Length          Value                   Sampled in
==============  ======================  =================================
Read            ``i_t_read``            The cycle the command is taken
Pulse           ``i_t_pulse``           The cycle the command is taken
Recovery        ``i_t_recover``         The last cycle of the pulse
Reset recovery  ``T_RECOVER_DEFAULT``   Constant, 8 cycles
==============  ======================  =================================

The harness counts the idle cycles still owed before a strobe may rise. A
read that falls with the reset high owes one cycle and a pulse that falls
with the reset high owes its recovery. Every cycle with the reset low sets
the count to ``T_RECOVER_DEFAULT``, and the count falls by one in each idle
cycle with the reset high. The cycles in reset therefore do not count
towards the recovery, which is the stronger of the two possible readings.
A read or pulse cut by a reset, and a recovery that a reset interrupts, are
followed by the cycles in reset and then by at least 8 idle cycles,
whatever ``i_t_recover`` held before. The port leaves 9, because it spends
one idle cycle before it takes the next command. A strobe that falls with
the reset high must have been high for exactly its length.

The induction reads the port's ``state_r`` and ``count_r`` by hierarchical
name and compares the state by code. The harness asserts that the count
equals the strobe cycles left, or the idle cycles owed during a recovery,
and that the command's address, bit and length are held until its strobe
rises. With these invariants the induction closes in one step. The depth is
12, so that the base case runs through a reset and the whole default
recovery after it, and a port that breaks a rule there fails with a
counterexample rather than with an undecided induction. Without the
invariants, ``abc pdr`` had no result after 10 minutes.

Seven differences planted in scratch copies of the present port each made the
proof fail with a counterexample of at most 12 steps: a reset recovery of 7
cycles, a recovery one cycle short, a read one cycle short, a read strobe
held through the gap cycle, a recovery loaded from ``i_t_pulse``, a program
strobe not gated by the reset, and a pulse length of 0 not raised to 1.

For simulation, ``kd_fuse_port`` asserts exclusivity, address stability and
at least ``T_RECOVER_DEFAULT`` idle cycles with the reset high before the
first strobe after a reset (``a_read_prog_exclusive``, ``a_addr_stable_read``,
``a_addr_stable_prog``, ``a_recover_after_reset``). The eFuse macro model of
the testbench checks the idle cycle after a read and the recovery after every
pulse, counting cycles in reset as idle. The strobe lengths have no
concurrent assertion.

3. Mutant proofs
================

A mutant that no test kills counts only if it is proved equivalent to the
design (see the mutant runner in the project README). Most survivors are
proved on their own module. A reset value that the module's driver always
overwrites before it can be seen cannot be proved that way, because the
module alone accepts inputs that its driver never produces. Such a row is
listed with two proofs in ``dv/mutants/proofs.tsv``, and it counts only when
both close:

1. The driver proof, a SymbiYosys proof from section 2, shows that the real
   design keeps an assumption on the module's inputs. It is run on the
   original RTL and on the mutated copy.
2. A miter harness compares every output of the module with those of the
   mutated module under that assumption, and ABC ``dprove`` must report the
   miter equivalent. The harness stops comparing from the first cycle that
   breaks the assumption. It connects both copies by ``.*``, so a port
   added to the module stops the elaboration, and the proof fails, until
   the harness declares that port. The compare must then name it too.

Together the two parts show that no input of the whole design makes the
mutant visible. Both copies in the miter start with all storage at zero, as
in the runner's other sequential proofs.

The rows proved this way are listed in the following table.

======  ==================================  ============  ====================================
Row     Mutation                            Driver proof  Assumption of the miter
======  ==================================  ============  ====================================
M057    ``kd_ict_table``, reset value of    ict-clear     After a reset, no entry is added
        ``grouped_r`` 0 to 1                              before the first clear
======  ==================================  ============  ====================================

The M057 miter (``dv/mutants/kd_ict_table_miter.sv``) runs at the package
sizes, 528 lanes and 64 table entries, and compares all 16 outputs of the
table. On the table before its entries moved behind one read port per field,
the row's two proofs took about 4 minutes together. On the present table
``dv/mutants/run_mutants.py M057`` reported the row survived and proved
equivalent in 845 s on a loaded machine, which includes the row's test and
both driver proofs. The miter alone took 494 s, 307 s of it in ``dprove``.

3.1 Negative checks
-------------------

The negative checks show that each part of the M057 proof fails when the
design really differs. Each difference below was planted in a copy of
``kd_ict_table`` in a scratch folder outside the project, renamed
``kd_ict_table_gate`` as the runner does, and put through the runner's own
Yosys script and ``dprove -F 2`` with its 1,200 s limit. The copy without a
change was run as well, as a control. The group word and the read-port
select of the remap pass are parts of the table that the restructuring
changed. Two of the differences show at an output only after a group pass
on two entries, about 70 cycles from reset. For those two ``dprove`` gave
no answer within its limit, so the proof failed without a counterexample.
ABC ``bmc3`` on the same miters reached only 16 cycles in 5,400 s. Instead,
a directed Verilator simulation of the miter with the same copy (two
entries, a group pass, a clear and two new entries, with window reads
between, and a clear before the first entry as the assumption requires)
showed the miter output rising in the cycle given, and staying low with the
unchanged copy. The three other differences were found within three cycles
of the all-zero start, where the environment is free until the first reset.

The results on the shared machine are given in the following table. Times
include the Yosys elaboration, with other builds running.

=============================  ====================  ==========================  ============
Planted difference             Seen at               ``dprove`` (time)           Simulation
=============================  ====================  ==========================  ============
None (the table against        none                  Equivalent (191 s)          stays low
itself)
M057, reset value of           none                  Equivalent (494 s)
``grouped_r`` 0 to 1
``grouped_r`` set to 1 on a    ``o_rd_entry`` group  No answer in 1,200 s        cycle 73
clear                          and member fields
Group word written as member   ``o_rd_entry`` group  No answer in 1,200 s        cycle 68
then group                     and member fields
Remap pass reads the entry     ``o_remap_lane``      Not equivalent, frame 3
at the pass index, not at                            (153 s)
the spare count
Spare taken when its index     ``o_remap_valid``     Not equivalent, frame 3
equals ``i_s``                                       (152 s)
Window entry valid when its    ``o_rd_valid``        Not equivalent, frame 1
index equals the count                               (150 s)
=============================  ====================  ==========================  ============

The driver proof was run on a copy of the RTL in which the sequencer no
longer clears the table at start (``tb_clear`` held low in the idle state,
so only an abort clears it). ``abc pdr`` found an assertion of the ict-clear
harness violated in frame 3, and the proof failed. SymbiYosys reported it as
ERROR rather than FAIL, because converting the trace (``yosys-witness``)
stopped on an internal assertion, and the runner counts either as a failure.

4. Equivalence checks
=====================

4.1 March controller
--------------------

``kd_mbist_ctrl`` is built from the run controller and five blocks: the
sequencer ``kd_mbist_ctrl_seq``, the register block ``kd_mbist_ctrl_regs``,
the verdict collection ``kd_mbist_ctrl_verdict``, the fail mask and log
``kd_mbist_ctrl_log`` and the read-back ``kd_mbist_ctrl_rb``. Until the split,
all but the sequencer were one module. Since then the controller has gained
MEM_SEL and the scheduler port (March specification, sections 1.10 and
1.11). ``make equiv-mbist`` proves that with the scheduler idle and MEM_SEL
all ones the present controller behaves at its ports as the single-module
form did. It runs on its own, outside ``make formal`` and CI.

The check reads ``kd_mbist_ctrl.sv`` and ``kd_mbist_ctrl_seq.sv`` of the last
commit before the split (``EQUIV_MBIST_REV``) with ``git show``, so it needs a
clone with history. The present controller is placed in the formal wrapper
``formal/kd_mbist_ctrl_idle.sv``, which has the port list of the old form
and handles the scheduler ports as given in the following table.

=======================  ==========  ==========================================
Port                     Wrapper     Reason
=======================  ==========  ==========================================
``i_sched_start_valid``  0           No scheduled start is requested
``i_sched_mem_sel``      all ones    Read only when a start is taken
``i_sched_abort``        0           No scheduled abort
``i_sched_own``          0           No batch owns the controller
``o_sched_start_ready``  open        Not in the old form, left out of the
``o_sched_end``                      compare
``o_sched_end_result``
=======================  ==========  ==========================================

The wrapper keeps the register bus away from MEM_SEL with a multiplexer on
the address. When the offset is 0x80 it sets address bit 0, so the request
meets an unaligned offset that both forms answer with error, and MEM_SEL
keeps its reset value. For every request sequence that never addresses
0x80 the address passes unchanged.

Both forms are elaborated by Yosys ``read_slang`` at the package sizes with
``SYNTHESIS`` defined, flattened and joined in a miter (``miter -equiv
-flatten``). Every input is free in every cycle, reset included. Every flop
of both forms starts at zero except MEM_SEL, which starts at its reset value
of all ones, because from zero the present form would refuse a CTRL start
written before the first reset. The proof therefore covers every input
sequence that begins with a reset.

The verdict block now ORs the acknowledge mask over the RUN_START slots of
a pass, where the old form loaded it from its one slot. The two agree
because the mask is clear whenever a RUN_START slot reaches the verdict
block. That holds in every reachable state, but induction on the miter
starts from states with any tag queue content, so it fails there, and every
flop that depends on the mask fails with it. The check is therefore made in
two steps:

1. On the wrapper alone, ABC ``pdr`` proves that the acknowledge mask is
   zero whenever the last tag of the queue carries RUN_START.
2. The wrapper assumes the same property in the miter, where Yosys writes
   it as an AIGER constraint. ABC ``scorr -c`` computes the signal
   correspondence under the constraint, which on this revision reduces the
   miter output to a constant. ``fold`` and ``dprove -F 2`` then finish the
   proof.

The assumption removes no behaviour, because step 1 holds for every state
that the wrapper reaches from the same start with the same free inputs. The
lemma reads ``fail_tag`` and ``u_verdict.acked_r`` by hierarchical name, so
a rename of either stops the elaboration and the check fails. Only a proved
lemma and "Networks are equivalent", or "UNSATISFIABLE" when the folded
miter has no flops left, print PASS. A difference, an undecided proof, a
tool error or a time-out (15 minutes for each Yosys run and for PDR, 30 for
the miter) prints FAIL.

The storage array of the fail log FIFO has no reset. The proof assumes that
it starts equal in both forms, at zero. Its initial content cannot reach a
port, because ``MB_LOG_TAG`` and ``MB_LOG_MASK`` read as zero until the
FIFO's reset count holds an entry, and every other register of the
controller is reset.

The results on the shared machine, under a load of about 30 on eight cores,
are given in the following table. Times include the Yosys elaboration.

==========================  ======  =========  ===========================  ========
Proof                       Flops   AND nodes  Result                       Time
==========================  ======  =========  ===========================  ========
Split controller against    5,736   51,721     Equivalent. Latch            45 s
the old form, before the                       correspondence and 1-step
scheduler port                                 induction reduce the miter
                                               to a constant
Acknowledge lemma on the    443     7,490      Proved by PDR, invariant of  21 s
present controller                             659 clauses
Present controller,         5,833   54,133     Equivalent. Signal           430 s
scheduler idle, against                        correspondence under the
the old form                                   lemma leaves no flop in the
                                               cone of the miter output
==========================  ======  =========  ===========================  ========

Without the lemma, ``dprove -F 2`` left the miter undecided after 410 s.
Its induction kept 5,631 flops, and PDR stopped at its time limit in frame
16.

Against the split alone, before the scheduler port, the check found two
deliberate faults: the log overflow count decremented instead of
incremented (frame 420, after the log fills, in about 4 minutes) and the
answer condition of the register block changed from AND to OR (frame 1).
The present check was run against two differences planted in scratch copies
of the present RTL, both in logic added for the scheduler. The results are
given in the following table.

========================================  ============================  ========
Planted difference                        Result                        Time
========================================  ============================  ========
Injection ready cut by the scheduler's    Not equivalent, frame 2       604 s
start ready flop instead of a take
RB_SEL write refused when the controller  Not equivalent, frame 1       358 s
is not owned
========================================  ============================  ========

The check says nothing about MEM_SEL values other than all ones or about
scheduled runs. Those are covered by simulation. On the March unit bench
(``make test-mbist``) cases memsel, memsel_sched, memsel_repair and
memsel_zero drive MEM_SEL, and memsel_sched and sched_ready to
sched_collide drive the scheduler port. On the quadrant scheduler bench
(``make test-sched-top``) case mem_sel runs partial selections started
directly and by the scheduler, and cases abort, lock, own_block and the
three reset cases run scheduled March jobs through aborts, the lock,
ownership and resets. The scheduler unit bench (``make test-sched``)
replaces the engines by models, so it does not exercise the controller.

4.2 Endpoint parser
-------------------

The kind functions of ``kd_scan_ep_parse`` (``first_kind`` and
``next_kind``) assign a result in their arms and return once at the end.
Before, each arm returned, and Verilator 5.052 does not count the hits of an
if arm that ends in ``return``. ``make equiv-ep-parse`` proves that the
rewrite left the behaviour at the parser ports unchanged. It runs on its own,
outside ``make formal`` and CI, and needs a clone with history.

The check reads ``kd_scan_ep_parse.sv`` of the last commit before the
rewrite (``EQUIV_EP_PARSE_REV``) with ``git show`` and builds the miter as in
section 4.1, with the current packages for both forms. ABC ``dprove -F 2``
proves the miter output constant. Every input is free in every cycle, reset
included, and every flop of both copies starts at zero. The chain mask
register ``block_r`` has no reset, so the proof assumes that it starts equal
in both copies. Every SHIFT clears it before its compares read it.

The result on the shared machine is given in the following table.

=================  ======  =========  =======================================  =====
Miter              Flops   AND nodes  Result                                   Time
=================  ======  =========  =======================================  =====
kd_scan_ep_parse,  449     10,061     Equivalent. Latch correspondence and     3 s
old and new                           induction reduce the miter to a
                                      constant
=================  ======  =========  =======================================  =====

The check was also run against two deliberate faults in the new RTL. With
the found flag left out of ``next_kind``, so that the last present kind wins
over the first, dprove found the difference in frame 3. With the two tests
of ``first_kind`` in the other order, so that the expected kind takes
priority over the stimulus kind, it found the difference in frame 2.

The proof covers the parser's behaviour at its ports, so every result
measured on the RTL of ``kd_scan_ep`` before the rewrite holds for it.
Synthesis builds a different gate netlist from the rewritten functions, so
the cells, area and slacks of a synthesized or laid-out ``kd_scan_ep`` are
those of the netlist on which they were measured.

5. Running
==========

``make formal`` runs every proof with ``formal/run_formal.py`` and prints one
``PASS <name>`` or ``FAIL <name>`` line each, after a line with the mode,
depth, engine, time and sby status. A proof passes only when sby reports
PASS. A failure, an induction that does not close, an error or a time-out
is a FAIL, and so is a cover run in which a cover statement of the design is
not reached. The runner counts the cover statements in the model that sby
builds, so a cover that is never reached cannot pass unnoticed. Work
folders and logs go to ``build/formal/``. Names of proofs can be given to
run a subset, for example ``make formal FORMAL_PROOFS=regbus``.
