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
from reset and says nothing beyond it.

2. Proofs
=========

2.1 Properties
--------------

The proofs and their properties are listed in the following table.

===============  ====================  ===========================================
Proof            Module and size       Properties
===============  ====================  ===========================================
fifo-d1          ``kd_fifo``, depth 1  Every word leaves once and in order
fifo-d3          ``kd_fifo``, depth 3  (words carry their sequence number), no
                                       write when full, counts match the contents
skid             ``kd_skid``           As for the FIFO, at most two words held,
                                       ready low only when both are held
net-router       ``kd_net_router``,    Every output delivers only the flits of
                 router 0, outputs 0   the packets that select it, each once, in
                 and 1 selectable      arrival order and without a gap, with
                                       ``last``, ``abort`` and data unchanged,
                                       and headers only after their mask
regbus           ``kd_regbus``, block  One grant at a time and only when idle,
                 latency 1 or 2        one answer per grant to its owner, grant
                                       within ``8+2L`` and answer within
                                       ``11+3L`` cycles of raising valid
regacc           ``kd_tap`` and        No access replayed or lost across
                 ``kd_tap_bridge``,    Test-Logic-Reset or TRST, at most one in
                 TCK and i_clk free    flight, the bus request equals the word
                                       of the Update-DR that started it
rsp-sink         ``kd_rsp_sink``       The FIFO level grows only by whole good
                                       packets that fit, and DROP_COUNT equals
                                       the good packets that did not fit
pfetch           ``kd_pfetch``         At most 16 bursts offered or in flight,
                                       buffer credits never above the buffer,
                                       beats owed by AXI never above the credits
                                       reserved for them
collar-repair    ``kd_collar_repair``, A retired spare never matches an address
                 2 rows, 2 columns     (row enable low, column one-hot vector
                                       zero from the next cycle)
ict-clear        ``kd_ict``, package   After every reset the sequencer clears the
                 sizes (528 lanes,     faulty-lane table before it adds the first
                 64 table entries)     entry
===============  ====================  ===========================================

2.2 Assumptions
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
* net-router: one reset at the start; the input holds a refused flit; the
  mask selects outputs 0 and 1 only, which still makes two outputs contend.
  The proof is bounded, so it shows no loss only for flits that an output
  delivers after them. That every selected flit is delivered is left to the
  router tests.
* pfetch: the AXI slave returns each burst with the length it was given, in
  order. Descriptors are shorter than 4,096 words and below address
  ``0x10000``. The pattern buffer read data is a free input, because no
  control decision depends on it. The proof is bounded, and within its bound
  fewer than 16 bursts can be issued, so it checks the credit rules but does
  not reach the burst limit. The limit rests on the burst queue, whose depth
  is 16, and on the FIFO proof.
* rsp-sink: the response FIFO depth is the package value, because the depth
  is not a module parameter. The proof closes by induction, so the depth
  does not change its run time. The RAM read data is a free input.
* ict-clear: none beyond the first reset. Reset, lock, the register bus and
  the receive lanes are free afterwards, so a reset or an abort in the middle
  of a run and a start right after reset are covered. Registers without a
  reset start from any value. The proof needs the sequencer to be idle with
  its compare stages empty while the clear is owed, and asserts that as well.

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
   breaks the assumption.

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
sizes, 528 lanes and 64 table entries. On the shared machine the row's two
proofs took about 4 minutes together. The same miter reports a difference
in eight cycles for a mutant that sets ``grouped_r`` on a clear, and the
driver proof fails when the sequencer's clear at start is removed.

4. Equivalence checks
=====================

4.1 March controller
--------------------

``kd_mbist_ctrl`` is built from the run controller and five blocks: the
sequencer ``kd_mbist_ctrl_seq``, the register block ``kd_mbist_ctrl_regs``,
the verdict collection ``kd_mbist_ctrl_verdict``, the fail mask and log
``kd_mbist_ctrl_log`` and the read-back ``kd_mbist_ctrl_rb``. Until the split,
all but the sequencer were one module. ``make equiv-mbist`` proves that the
split left the behaviour at the controller ports unchanged. It runs on its
own, outside ``make formal`` and CI.

The check reads ``kd_mbist_ctrl.sv`` and ``kd_mbist_ctrl_seq.sv`` of the last
commit before the split (``EQUIV_MBIST_REV``) with ``git show``, so it needs a
clone with history. Both forms are elaborated by Yosys ``read_slang`` at the
package sizes with ``SYNTHESIS`` defined, flattened and joined in a miter
(``miter -equiv -flatten``). ABC ``dprove -F 2`` then proves the miter output
constant, as the mutant runner does for survivors. Every input is free in
every cycle, reset included, and every flop of both copies starts at zero, so
the proof covers every input sequence that begins with a reset. Only
"Networks are equivalent" prints PASS. A difference, an undecided proof, a
tool error or a time-out (15 minutes for Yosys, 30 for ABC) prints FAIL.

The storage array of the fail log FIFO has no reset. The proof assumes that
it starts equal in both copies, at zero. Its initial content cannot reach a
port, because ``MB_LOG_TAG`` and ``MB_LOG_MASK`` read as zero until the
FIFO's reset count holds an entry, and every other register of the
controller is reset.

The result on the shared machine is given in the following table.

=================  ======  =========  =======================================  =====
Miter              Flops   AND nodes  Result                                   Time
=================  ======  =========  =======================================  =====
kd_mbist_ctrl,     5,736   51,721     Equivalent. Latch correspondence and     45 s
old and new                           1-step induction reduce the miter to
                                      a constant
=================  ======  =========  =======================================  =====

The check was also run against two deliberate faults in the new RTL. With
the log overflow count decremented instead of incremented, dprove found the
difference in frame 420, after the log fills, in about 4 minutes. With the
answer condition of the register block changed from AND to OR, it found the
difference in frame 1.

5. Running
==========

``make formal`` runs every proof with ``formal/run_formal.py`` and prints one
``PASS <name>`` or ``FAIL <name>`` line each, after a line with the mode,
depth, engine, time and sby status. A proof passes only when sby reports
PASS. A failure, an induction that does not close, an error or a time-out
is a FAIL. Work folders and logs go to ``build/formal/``. Names of proofs
can be given to run a subset, for example ``make formal FORMAL_PROOFS=regbus``.
