================
Measured Results
================

.. contents::
   :depth: 2

1. Revisions
============

Every figure below was measured on this repository by the make target named
with it. The figures come from six states of the RTL, and each table or
row says which one it was measured on:

* The release RTL is that of revision ``c5026a5`` ("Run every case of the far
  benches through one make function..."). Release 1.0 was made from it, and
  the later revisions of the release changed only the README and the light
  build of the far and hub benches for mutant runs. Every run of ``make pnr``
  passed on the release RTL.
* The logic BIST revision (``50a8426``) adds logic BIST to the endpoint.
  Two changes followed it before the scheduler, and the rows that depend on
  them say so: the endpoint parser's kind functions were rewritten to return
  once, and the asynchronous inputs were declared in the constraint files.
* The scheduler revision adds power-budgeted BIST scheduling. Its RTL is
  that of revision ``d16fe44``, on which the two-core CI run, the coverage and
  the mutant subset were measured. A few scheduler figures were taken on
  earlier commits of that work, as their rows say.
* The closure revision differs from ``d16fe44`` in the collar, which gives the analyser its finish pulse only outside March mode,
  the eFuse read and program strobes, which are gated by the reset, and the
  scheduler, which gained STOP_TIMEOUT and writes its held-charge release
  and its pick multiplexer once. Figures measured on it are marked closure:
  the kd_scan_ep layout, the gate-level runs of section 8 so marked, the
  synthesis of kd_bist_sched, ``sched-schedule`` and the CI runs of section
  3.5.
* The fixes revision mends the port defects of the abort, fuse boot and
  program, and TCK crossing paths. Its runs are given in sections 3.5, 6
  and 7.4 and the fixes tables of section 8.
* The fuse recovery revision, the current code, puts the fuse port into its
  recovery at every reset, so a read never follows a pulse that a reset cut
  before the default recovery. Its runs are the kd_fuse_ctrl layout of
  section 7.5, the kd_top synthesis of section 6, the gate-level runs of
  section 8 so marked and the CI run of section 3.5.

1.1 Release
-----------

The release's main figures are given in the following table with the make
targets that measured them.

+-------------------------------------+-------------------------------------------------------+----------------------+
| Figure                              | Result                                                | Make target          |
+=====================================+=======================================================+======================+
| Test command on a clean clone       | 518 passed, 4 failed; the four mutant rows that timed | ``ci`` (``.ci/run``) |
|                                     | out were killed after the build fix                   |                      |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Layout at 2,604 ps, WC and BC, 14   | every run routed, no DRC, no negative slack           | ``pnr``              |
| runs                                |                                                       |                      |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Synthesis of kd_top at 2,604 ps     | +1,379.2 ps                                           | ``synth``            |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Root output cycles carrying payload | 99.89% (target 90%)                                   | ``perf-net``         |
+-------------------------------------+-------------------------------------------------------+----------------------+
| March C- on 32 memories of 4,096×72 | 41,003 cycles (limit 41,060)                          | ``perf-march``       |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Interconnect diagnosis, 2,000 cases | 100% exact (target 99%)                               | ``perf-ict``         |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Compressed shift rate, 32 endpoints | 97.8% (target 90%)                                    | ``perf-comp``        |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Line and branch coverage            | 99.0% and 98.0% (target 90%), 189 of 189 cover points | ``ci``               |
|                                     |                                                       | (``cov-report``)     |
+-------------------------------------+-------------------------------------------------------+----------------------+
| Mutants of the CI subset            | 36 of 36 killed or proved (32 in the last CI run, the | ``mutants-ci``       |
|                                     | four endpoint rows in a rerun after the build fix)    |                      |
+-------------------------------------+-------------------------------------------------------+----------------------+

1.2 Logic BIST
--------------

Logic BIST changes the endpoint (``rtl/ep``), the endpoint codes and the
answer length in the packages, and the register header. No other RTL file
changed, and the package values that the other units read keep their
values. The synthesis, layout and gate-level figures of those units,
measured on the release RTL, are therefore those of their RTL in the logic
BIST revision too, and they were not measured again. kd_scan_ep was
synthesized, laid out and simulated at gate level again with logic BIST.
The figures of the logic BIST revision are given in the following table.

+----------------------------------------+--------------------------------------------------------+------------------+
| Figure                                 | Result                                                 | Make target      |
+========================================+========================================================+==================+
| Test command on a clean clone          | 568 passed, 0 failed, 60 minutes on 8 cores, 264       | ``ci``           |
|                                        | CPU-minutes, before the CI run was fitted to two cores | (``.ci/run``)    |
+----------------------------------------+--------------------------------------------------------+------------------+
| Layout of kd_scan_ep with logic BIST   | every net routed, no DRC, slacks +711.9 and +61.6 ps   | ``pnr``          |
| at 2,604 ps, WC and BC                 | (WC), +1,383.7 and +28.1 ps (BC)                       |                  |
+----------------------------------------+--------------------------------------------------------+------------------+
| Logic BIST segment time, 32 endpoints, | 101,608 cycles (limit 101,964), 32 answers 385 cycles  | ``perf-lbist``   |
| P = 100, L = 1,000                     | after the last end (limit 512)                         |                  |
+----------------------------------------+--------------------------------------------------------+------------------+
| Logic BIST detection, 1,000 single     | every fault that changes the compacted unload changes  | ``lbist-detect`` |
| capture faults                         | the signature, seeds 1 to 4                            |                  |
+----------------------------------------+--------------------------------------------------------+------------------+
| Line and branch coverage, before the   | 99.0% and 98.0% (target 90%), ``rtl/ep`` 100.0% and    | ``ci``           |
| scheduler                              | 98.8%, 209 of 209 cover points                         | (``cov-report``) |
+----------------------------------------+--------------------------------------------------------+------------------+
| Mutants of the CI subset, before the   | 40 of 40 killed or proved (38 killed, 2 proved), every | ``mutants-ci``,  |
| scheduler                              | one of the 13 logic BIST rows killed in its own run    | ``mutants``      |
+----------------------------------------+--------------------------------------------------------+------------------+

1.3 Power-budgeted scheduling
-----------------------------

The scheduler adds ``rtl/sched`` and changes the network root and response
sink (``rtl/net``), the March controller, the interconnect engine, the fuse
controller, the register bus, the global registers and ``kd_top``. kd_top,
kd_bist_sched and every changed unit were synthesized and laid out again,
and the netlists of kd_bist_sched and the changed units were simulated at
gate level (sections 7 and 8). The scheduler's figures and those of this
revision are given in the following table.

+----------------------------------+---------------------------------+-----------------------------------------------+
| Figure                           | Result                          | Make target                                   |
+==================================+=================================+===============================================+
| Test command on a clean clone,   | 693 passed, 0 failed, in 26     | ``ci`` (``.ci/run``)                          |
| four cores (``taskset -c 0-3``), | minutes 59 s                    |                                               |
| revision ``3da54b9``, whose RTL  |                                 |                                               |
| is that of ``d16fe44``           |                                 |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Test command on a clean clone,   | 690 passed, 3 failed, in 55     | ``ci`` (``.ci/run``)                          |
| two cores (``taskset -c 0,1``),  | minutes 56 s and 108.6          |                                               |
| revision ``d16fe44``             | CPU-minutes (limit 100          |                                               |
|                                  | minutes). The three were mutant |                                               |
|                                  | rows whose lines had moved,     |                                               |
|                                  | killed after the next commit    |                                               |
|                                  | moved them (section 3.2)        |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Line and branch coverage, every  | 98.9% of lines (1,280 of        | ``ci`` (``cov-report``)                       |
| suite but the memory bench       | 1,294), 98.2% of branches       |                                               |
|                                  | (1,685 of 1,716), 239 of 239    |                                               |
|                                  | cover points, revision          |                                               |
|                                  | ``d16fe44``                     |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Mutants of the CI subset         | 37 rows, 34 killed or proved in | ``mutants-ci``                                |
|                                  | the CI run (M050 and M096       |                                               |
|                                  | proved), and the three stale    |                                               |
|                                  | rows killed after their lines   |                                               |
|                                  | were moved                      |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Layouts of kd_bist_sched and the | 7 of 7 routed, no DRC, no       | ``pnr``                                       |
| changed units                    | negative slack at WC and BC     |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Schedule, 1,000 seeded batches   | every start cycle, end cycle,   | ``sched-schedule``                            |
| at unit level (seeds 201 to 210) | result and register answer      |                                               |
|                                  | equal to the reference model,   |                                               |
|                                  | 5,531 starts and 6,702 job ends |                                               |
|                                  | of every result                 |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Budget and start spacing, every  | the load computed from the      | ``test-sched``, ``sched-schedule``            |
| unit case and batch              | engines' ports never above      |                                               |
|                                  | BUDGET, taken starts at least   |                                               |
|                                  | max(3, STAGGER) cycles apart    |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Budget proof: a job starts only  | proved by induction at 4 jobs,  | ``formal`` (sched-budget, sched-pkt,          |
| when it fits, and LOAD equals    | the sum bound at 16 jobs        | sched-sum)                                    |
| the sum of charged weights       |                                 |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Synthesis of kd_bist_sched alone | 33,085 cells, +612.2 ps         | ``synth``                                     |
| at 2,604 ps, slow corner         |                                 | (``SYNTH_RUNS=kd_bist_sched:kd_bist_sched:``) |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Synthesis of kd_top with the     | 190,673 cells, +887.6 ps        | ``synth``                                     |
| scheduler at 2,604 ps, slow      | (156,766 cells and +1,379.2 ps  |                                               |
| corner                           | before), worst path from the    |                                               |
|                                  | packet builder's answer job     |                                               |
|                                  | register to the load register   |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| March memory select, direct and  | only the selected memories      | ``test-mbist`` (memsel, memsel_sched,         |
| scheduled, random masks, unit    | tested, content, read-back      | memsel_repair)                                |
| bench with RTL collars           | words and repair of the others  |                                               |
|                                  | unchanged                       |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Mutants of the scheduler (M087   | 10 killed by unit benches, M096 | ``mutants-ci``, ``mutants``                   |
| to M092), the March controller's | proved equivalent, M098 killed  |                                               |
| scheduler port and MEM_SEL (M093 | by the quadrant scheduler bench |                                               |
| to M095), the root (M096, M098)  | (``config_fetch``, 913          |                                               |
| and the sink's tap (M097)        | CPU-seconds with its build)     |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Quadrant scheduler cases: a      | 14 of 14 pass with the budget   | ``test-sched-top``                            |
| batch run by a processor         | monitor at the quadrant's ports |                                               |
| program, configuration fetched   | in every case, and the suite    |                                               |
| just before RUN, timeouts,       | alone hits 30 of 30 scheduler   |                                               |
| refused and busy starts,         | cover points, on the scheduler  |                                               |
| refusals during a batch, ABORT,  | RTL (coverage build). Section   |                                               |
| lock, each reset alone, memory   | 10.19 gives what the monitor    |                                               |
| select, lost charges (logic      | can and cannot catch            |                                               |
| BIST, and March and interconnect |                                 |                                               |
| jobs with timeouts of one and    |                                 |                                               |
| two cycles), failed, skipped and |                                 |                                               |
| aborted engine jobs at STAGGER   |                                 |                                               |
| 1,023, random batches            |                                 |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+
| Concurrency: four March C- jobs, | with a budget of 475 of 950,    | ``perf-sched``, on the quadrant bench before  |
| the interconnect test on 512     | 104,894 cycles (bound 105,274), | the scheduler's last RTL fixes                |
| lanes and logic BIST on 32       | and with 950, 101,625 cycles    |                                               |
| endpoints (64 chains of 1,000, P | (bound 101,990)                 |                                               |
| = 100)                           |                                 |                                               |
+----------------------------------+---------------------------------+-----------------------------------------------+

2. Targets and Performance
==========================

The targets of the requirements and of the later features are given in the
following table with their measured figures. The logic BIST rows, and the
rows that name a later revision, were measured on the logic BIST revision
or later. The other rows were measured on the release RTL. The scheduler
changed the network root, the March controller, the interconnect engine and
the register bus, and these rows were not measured again on its RTL, apart
from the two-core CI run of ``d16fe44``, in which ``perf-net`` and ``perf-march``
passed their checks against the targets (at least 90% and at most 41,060
cycles), but its figures are not recorded here.

+---------------------------------+----------------------+-------------------------------------+---------------------+
| Figure                          | Target               | Measured                            | Make target         |
+=================================+======================+=====================================+=====================+
| Root output cycles carrying     | at least 90%         | 99.89% (99.32% including the CONFIG | ``perf-net``        |
| payload, broadcast to 32        |                      | packet and first fetch latency), on |                     |
| endpoints, 64 chains of 1,000   |                      | the release RTL and on the logic    |                     |
| flops, AXI latency 200 ± 50     |                      | BIST revision                       |                     |
| with random ready               |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| March C- on 32 memories of      | at most 41,060       | 41,003 cycles to the interrupt      | ``perf-march``      |
| 4,096×72, start write to done,  | cycles               |                                     |                     |
| collar reports included         |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Interconnect diagnosis, 2,000   | at least 99% exact,  | 100% exact, no bound violation      | ``perf-ict``        |
| seeded cases on 512 lanes       | vectors never above  |                                     |                     |
|                                 | p + K + G            |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Analyser against the NumPy      | no disagreement      | 0 disagreements on seeds 1, 2 and 3 | ``ra-check``        |
| exhaustive solver, 20,000       |                      | (1,660 to 1,739 maps with retired   |                     |
| seeded maps, some with retired  |                      | spares each)                        |                     |
| spares                          |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Longest chain, L = 65,535       | passes               | passes, 201,857 cycles on the logic | ``scan-long``       |
|                                 |                      | BIST revision and 200,851 on the    |                     |
|                                 |                      | release RTL, with every packet,     |                     |
|                                 |                      | shift and capture in the same cycle |                     |
|                                 |                      | in both (phase trace, ``+phases``). |                     |
|                                 |                      | The 1,006 cycles are the three      |                     |
|                                 |                      | words that logic BIST adds to each  |                     |
|                                 |                      | answer, in the two end-of-run READ  |                     |
|                                 |                      | checks of 16 answers: 2 × 432       |                     |
|                                 |                      | cycles of APB reads (48 more        |                     |
|                                 |                      | RSP_DATA reads at 9 cycles), 2 × 48 |                     |
|                                 |                      | cycles of ring transfer, and 2 × 23 |                     |
|                                 |                      | cycles by which the bench's         |                     |
|                                 |                      | PROC_STATUS poll, every 71 cycles,  |                     |
|                                 |                      | sees the later halt                 |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| A2 on the eleven-net example of | the example's 12     | every drive and response of the 12  | ``ict-ci``          |
| the boundary-scan controller    | vectors and          | vectors as in the example,          | (``ict-thesis``)    |
| thesis (section 4.4.2.6),       | diagnosis            | diagnosis exact                     |                     |
| shorts {1,5}, {2,6} and {7,10}  |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| OpenOCD over remote_bitbang to  | enumerates four TAPs | passes                              | ``openocd``         |
| four chained quadrants          | with their IDCODEs   |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Compressed generator, chain     | equal bit for bit    | 471,056 shifts of 7,056 SHIFTs      | ``comp-gen``        |
| inputs against the reference    |                      | equal, on the release RTL and on    |                     |
| for every CI of 1 to 8 and W of |                      | the logic BIST revision             |                     |
| 0, 1 and 63, every E and L pair |                      |                                     |                     |
| of the endpoint bench, seeds 1  |                      |                                     |                     |
| and 2                           |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Encoding, CI = 4, W = 8, 64     | at least 99% encode, | 1,000 of 1,000 encode, and 40       | ``comp-encode``     |
| chains of 1,000, 1% care bits,  | every care bit at    | simulated with 25,600 of 25,600     |                     |
| 1,000 seeded patterns           | its chain position   | care bits in place (W = 0 gives 646 |                     |
|                                 |                      | of 1,000), on the release RTL and   |                     |
|                                 |                      | on the logic BIST revision          |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Compressed broadcast to 32      | every endpoint       | 97.8% at the lowest endpoint, on    | ``perf-comp``       |
| endpoints, CI = 4, W = 8, E, M  | shifts on at least   | the release RTL and on the logic    |                     |
| and chain mask, 64 chains of    | 90% of the cycles    | BIST revision                       |                     |
| 1,000, AXI latency 200 ± 50     | from its first shift |                                     |                     |
| with random ready               | to its last          |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Detection: every set of one to  | all flagged, no      | 43,744 of 43,744 sets flagged, no   | ``comp-detect``     |
| three erroneous chains in a     | false fail, aliasing | false fail in 304 patterns with     |                     |
| shift, unknowns blocked or      | cases not flagged as | unknowns, 296 of 296 single bits    |                     |
| masked with two opposite draws, | stated               | flagged, and both aliasing cases    |                     |
| a single erroneous bit beside   |                      | give no fail (logic BIST revision,  |                     |
| them, and the two aliasing      |                      | seeds 1 and 2). The release RTL     |                     |
| cases of the specification      |                      | gave 309 and 291 of 291 with the    |                     |
|                                 |                      | bench of then                       |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Logic BIST signature and pins   | equal bit for bit,   | equal, seeds 1 to 6 (the chains of  | ``lbist-sig``       |
| against the reference, every E  | split segments equal | 65,535 on seeds 1 to 3)             |                     |
| of 1, 2, 31, 32, 33, 63, 64     | one segment          |                                     |                     |
| with every L of 1, 2, 31, 32,   |                      |                                     |                     |
| 33, 1,000 at P of 1 to 3, P of  |                      |                                     |                     |
| 100 and 65,535, one pattern on  |                      |                                     |                     |
| two chains of 65,535, both      |                      |                                     |                     |
| capture modes, with and without |                      |                                     |                     |
| a session mask, one to three    |                      |                                     |                     |
| segments                        |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Logic BIST detection, 1,000     | every fault that     | 919 of 919, 910 of 910, 930 of 930  | ``lbist-detect``    |
| seeded single capture faults in | changes the          | and 921 of 921 on seeds 1 to 4      |                     |
| unblocked chains                | compacted unload     |                                     |                     |
|                                 | changes the          |                                     |                     |
|                                 | signature            |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Logic BIST unknowns only in     | same signature,      | 60 of 60 on seed 4, and on seeds 1  | ``lbist-unknown``   |
| blocked chains, two opposite    | equal to the         | to 3 before the unknowns were moved |                     |
| draws                           | reference            | into blocked chains below E         |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Logic BIST time, 32 endpoints   | each segment within  | 101,608 cycles at the worst         | ``perf-lbist``      |
| started by one broadcast        | (P+1)L + P(C+4) + 64 | endpoint, its end taken as its held |                     |
| CONFIG, 64 chains of 1,000, P = | = 101,964 cycles,    | answer's departure, and 385 cycles, |                     |
| 100, D = 2 (C = 5)              | and 32 answers       | seeds 6 to 8                        |                     |
|                                 | within 32 × 12 + 128 |                                     |                     |
|                                 | = 512 cycles of the  |                                     |                     |
|                                 | last end             |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Logic BIST field use, three     | final signatures     | passes, seeds 6 to 8                | ``lbist-field``     |
| idle slots on a sync input, a   | equal the reference, |                                     |                     |
| start and two continues by      | SHIFT compares       |                                     |                     |
| broadcast CONFIG, SHIFTs to the | correct, the other   |                                     |                     |
| other endpoints                 | endpoints shifting   |                                     |                     |
|                                 | in every segment     |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Line and branch coverage, every | at least 90% each    | 98.9% of lines, 98.2% of branches,  | ``ci``              |
| suite but the memory bench      |                      | 239 of 239 cover points hit,        | (``cov-report``)    |
|                                 |                      | revision ``d16fe44``                |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Line and branch coverage of     | at least 90% each    | 100.0% of lines (193 of 193),       | ``test-far``,       |
| ``rtl/ep``, the endpoint suites |                      | 100.0% of branches (248 of 248), 49 | ``comp-ci``,        |
| only, after the parser's kind   |                      | of 49 endpoint cover points,        | ``lbist-ci`` with   |
| functions were made to return   |                      | endpoint RTL after the rewrite,     | ``COVERAGE=1``      |
| once                            |                      | which the scheduler did not change  |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Line and branch coverage, every | at least 90% each    | 98.9% of lines, 97.6% of branches,  | ``coverage``        |
| suite with the memory bench,    |                      | 173 of 173 cover points hit         |                     |
| before the compressed mode      |                      |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| SymbiYosys proofs and cover     | every proof passes,  | 20 of 20                            | ``formal``          |
| runs                            | every cover reached  |                                     |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Mutants of the CI subset        | killed or proved     | 37 of 37 (35 killed, M050 and M096  | ``mutants-ci``,     |
|                                 | equivalent, at most  | proved), three of them in a rerun   | ``mutants-regress`` |
|                                 | two waived           | after their lines were moved        |                     |
|                                 |                      | (section 3.2). The 10 rows moved to |                     |
|                                 |                      | ``make regress`` gave 10 of 10 (9   |                     |
|                                 |                      | killed, M057 proved) before the     |                     |
|                                 |                      | scheduler. M023 and M054 are waived |                     |
|                                 |                      | outside the subset                  |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Synthesis of kd_top at 2,604    | no negative slack    | +887.6 ps with the BIST scheduler,  | ``synth``           |
| ps, slow corner                 |                      | scheduler revision, its worst path  |                     |
|                                 |                      | inside the scheduler, and +1,379.2  |                     |
|                                 |                      | ps on the release RTL and before    |                     |
|                                 |                      | the scheduler                       |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+
| Layout at 2,604 ps, WC and BC   | every net routed, no | 14 of 14 runs pass on the release   | ``pnr``             |
|                                 | DRC, no negative     | RTL, and kd_scan_ep with logic BIST |                     |
|                                 | slack                | and kd_bist_sched with the six      |                     |
|                                 |                      | units it changed pass on the        |                     |
|                                 |                      | scheduler revision                  |                     |
+---------------------------------+----------------------+-------------------------------------+---------------------+

3. Test Runs
============

3.1 Test Command
----------------

``make ci`` runs lint, elaboration, the SymbiYosys proofs, every test suite,
the coverage report and 37 of the mutants, and ends with the line
``N passed, N failed``. Every suite but the quadrant memory bench (``test-mem``,
``perf-march``) is built with coverage, and those runs count as the test run.
The memory bench is built once, without coverage, because the March unit
bench covers the same RTL. The whole ``make coverage``, which builds it with
coverage, found no point that only the memory bench hits (section 4.3).

The mutant subset starts first, then the other suites longest first and the
short checks last. The runner takes the number of cores from the ones it may
run on, so ``taskset`` limits it. It runs four suites side by side on eight
cores and three on two, and two mutant rows at a time on up to four cores.
Most bench builds run two compiler jobs, and the endpoint and fuse benches
take theirs from ``JOBS``, which defaults to ``nproc`` and so also follows
``taskset``. ``SUITE_JOBS``, ``MUTANT_JOBS`` and ``JOBS`` override the three. Each
suite's line in the log gives its wall time and the CPU time (user and
system) of all its processes, build included, and the last lines give the
totals. ``BIG_BUILD_PREFIX`` is put before every whole-quadrant bench build,
so a shared machine can hold them to one at a time with a lock.

The build flags that keep the run short are the following:

* In the March unit bench every case starts in an initial process of its
  own, because Verilator inlines the test tasks into the process that calls
  them, and gcc at ``-Os`` spent over 11 CPU-minutes on the one 18 MB
  coroutine that held them all. Its deep build holds only the two cases that
  need its collars, and its per-cycle code is compiled at ``-O1``.
* The TAP, register bus, test processor, fuse and analyser unit benches run
  for seconds and are compiled at ``-O0``.
* Verilator's run-time library is compiled once for each set of flags and
  shared by all benches (``dv/vlt_rtcache.py``, as Verilator's ``OBJCACHE``).
* The C++ objects and precompiled headers that a mutation leaves unchanged
  are compiled once per bench and shared by the mutant copies
  (``dv/mutants/objcache.py``).

3.2 Suite Times
---------------

The CI run was measured on a fresh clone of revision ``d16fe44``, with HOME
set to an empty folder, as ``taskset -c 0,1 bash .ci/run`` under
``/usr/bin/time -v`` on two cores of the shared 8-core machine, while a layout
ran on cores 4 to 7. ``BIG_BUILD_PREFIX`` held each whole-quadrant bench build
until the machine had 3 GB of free memory, or 10.5 GB for the scan bench.
The scan build waited 50 s for it and the others did not wait. The run ended
after 55 minutes 56 s of wall time (the limit is 100 minutes), with 108.6
CPU-minutes (6,328 s user and 188 s system) and a peak resident set of
9.6 GiB, in the scan bench build. It printed 690 passed, 3 failed.

The three failures were mutant rows M035, M041 and M046, which reported
their line gone, because the out-of-line metacomments in the collar and
analyser functions had moved the lines of their old text. The next commit
moved them to their new lines, with M038, M047 and M048, whose lines had
also moved, and the six rows were run again on that revision. All six were
killed, in 341 CPU-seconds. The March unit bench's ``memsel_zero`` case failed
in that run and was counted as a known failure twice (its verdict line and
the bench's own FAIL line). The collar fix that followed it is described in
section 10.1.

The suites of the run are given in the following table, as the runner
printed them. Three suites run side by side on two cores, so each wall time
includes the time the suite shared the cores with the others. The CPU time
is that of all the suite's processes, build included.

+------------------------------+----------------------------------------------------------------+----------+---------+
| Suite                        | Cases passed                                                   | Wall (s) | CPU (s) |
+==============================+================================================================+==========+=========+
| ``mutants-ci`` (no coverage) | 34 of 37 rows (the three stale rows above) and the subset      | 1,210    | 1,217   |
|                              | check                                                          |          |         |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-scan``                | 32 of 32                                                       | 2,294    | 1,237   |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-mem`` (no coverage)   | 13 of 13                                                       | 1,703    | 933     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-sched-top``           | 27 of 27                                                       | 1,212    | 890     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-mbist``               | 37 of 39 (the two known failures of ``memsel_zero``)           | 474      | 324     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-ict-top``             | 9 of 9                                                         | 271      | 257     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-top-ctl``             | 24 of 24                                                       | 396      | 251     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-far``                 | 30 of 30                                                       | 385      | 236     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``formal``                   | 20 of 20                                                       | 229      | 230     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-lock``                | 14 of 14                                                       | 211      | 132     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``lbist-ci``                 | 11 of 11                                                       | 169      | 123     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``ict-ci``                   | 16 of 16                                                       | 179      | 110     |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``openocd``                  | 2 of 2                                                         | 147      | 93      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-sched``               | 40 of 40                                                       | 109      | 82      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-hub``                 | 24 of 24                                                       | 92       | 65      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``ctl-test``                 | 2 of 2                                                         | 94       | 60      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-ra``                  | 3 of 3                                                         | 98       | 60      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``perf-march`` (no coverage) | 1 of 1                                                         | 86       | 45      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``comp-ci``                  | 4 of 4                                                         | 86       | 42      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-proc``                | 23 of 23                                                       | 60       | 37      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``comp-tables``              | 6 of 6                                                         | 56       | 35      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``test-fuse``                | 18 of 18                                                       | 40       | 21      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``perf-net``                 | 1 of 1                                                         | 29       | 21      |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``elab``                     | 6 of 6                                                         | 13       | 9       |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``lint``                     | 9 of 9                                                         | 8        | 4       |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``cov-report``               | 281 of 281                                                     | 2        | 2       |
+------------------------------+----------------------------------------------------------------+----------+---------+
| ``lbist-example``            | 2 of 2                                                         | 0        | 0       |
+------------------------------+----------------------------------------------------------------+----------+---------+
| Total                        | 690 of 693                                                     | 3,355    | 6,516   |
+------------------------------+----------------------------------------------------------------+----------+---------+

Before the CI run was fitted to two cores, a clean-clone run took 264
CPU-minutes. The build changes that brought it down were measured on the
loaded machine, one build at a time, and the main ones are given in the
following table in CPU-seconds. The before figures of the two quadrant
suites come instead from a two-core CI run of an earlier revision, in which
three suites shared the two cores. Every quadrant bench of the table keeps
every case it ran before.

+-------------------------------------------------------------------------------------+--------+-------+
| Build or run                                                                        | Before | After |
+=====================================================================================+========+=======+
| March unit bench build with coverage, one initial process per case                  | 2,796  | 386   |
+-------------------------------------------------------------------------------------+--------+-------+
| Endpoint bench build with coverage, ``-O0`` in place of ``-O1``                     | 349    | 56    |
+-------------------------------------------------------------------------------------+--------+-------+
| ``test-top-ctl``, one build, the cases run one process each                         | 787    | 356   |
+-------------------------------------------------------------------------------------+--------+-------+
| ``test-ict-top``, the same                                                          | 969    | 271   |
+-------------------------------------------------------------------------------------+--------+-------+
| ``test-proc``, ``ctl-test``, ``test-ra``, ``test-fuse`` builds at ``-O0``           | 725    | 315   |
+-------------------------------------------------------------------------------------+--------+-------+
| The 30 older rows of the mutant subset, one killing test per row and shared objects | 1,819  | 1,510 |
+-------------------------------------------------------------------------------------+--------+-------+

3.3 Regression
--------------

``make regress`` was last run on the revision that fitted CI to two cores,
before the BIST scheduler, on cores 2 to 7 with ``JOBS=3``, one suite at a
time. It ran every suite but ``test-mem-full`` and the scan bench group
(``scan-lbist``, ``lbist-field``, ``perf-lbist``, ``perf-comp``, ``scan-long``), whose
figures are those of section 2, and every case passed in 35 minutes of wall
time and 40 CPU-minutes. The suites are given in the following table. It was
not run again with the scheduler. Of the scheduler's long targets,
``sched-schedule`` and ``perf-sched`` were run on their own (sections 1.3 and
2), and ``sched-top-long`` has not been run.

+------------------------------------------------------------+----------------------------------+----------+---------+
| Suite                                                      | Cases passed                     | Wall (s) | CPU (s) |
+============================================================+==================================+==========+=========+
| ``mutants-regress``                                        | 10 of 10 (9 killed, M057 proved) | 848      | 816     |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``test-ep-lbist`` (with the ``-O1`` build)                 | 20 of 20                         | 523      | 748     |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``comp-gen`` (with the ``-O1`` build)                      | 2 of 2                           | 337      | 440     |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``perf-ict``                                               | 1 of 1                           | 264      | 262     |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``ra-check``                                               | 1 of 1                           | 76       | 67      |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``comp-encode``                                            | 3 of 3                           | 53       | 53      |
+------------------------------------------------------------+----------------------------------+----------+---------+
| ``lbist-sig``, ``lbist-detect``, ``lbist-unknown``,        | 8 of 8                           | 15       | 15      |
| ``comp-detect``                                            |                                  |          |         |
+------------------------------------------------------------+----------------------------------+----------+---------+

3.4 Targets of the Benches
--------------------------

The targets below run parts of the benches, and the long ones among them
run in ``make regress``. They are listed in the following table.

+----------------------------------+---------------------------------------------------------------------------------+
| Target                           | Runs                                                                            |
+==================================+=================================================================================+
| ``test-sched``,                  | BIST scheduler unit bench: directed cases and four seeds of 100 random batches, |
| ``sched-schedule``               | and the schedule target on ten seeds of 100 batches (in ``make regress``).      |
|                                  | Every output is compared with the reference model in every cycle, and a monitor |
|                                  | checks the budget and the start spacing from the engines' ports                 |
+----------------------------------+---------------------------------------------------------------------------------+
| ``test-sched-top``,              | BIST scheduler on the whole quadrant: a seeded case of each plan item, the      |
| ``perf-sched``,                  | concurrency target, and five seeds of 30 random batches. Every job's start, end |
| ``sched-top-long``               | and result is compared with the reference model (test plan, section 6)          |
+----------------------------------+---------------------------------------------------------------------------------+
| ``comp-tables``                  | Checks of the scan compression tables against the specification, primitivity    |
|                                  | and encoding rate, also run by ``make test``                                    |
+----------------------------------+---------------------------------------------------------------------------------+
| ``comp-gen``, ``comp-encode``,   | Compressed-mode generator, encoding and detection targets on the endpoint       |
| ``comp-detect``                  | bench. ``comp-ci`` runs a seeded subset of each in ``make test``                |
+----------------------------------+---------------------------------------------------------------------------------+
| ``perf-comp``                    | Shift rate of compressed patterns broadcast to 32 endpoints. A shorter case     |
|                                  | runs in ``test-scan``                                                           |
+----------------------------------+---------------------------------------------------------------------------------+
| ``test-ep-lbist``,               | Logic BIST endpoint bench, its signature, detection and unknowns targets, and   |
| ``lbist-sig``, ``lbist-detect``, | the reference model on the specification's worked example. ``lbist-ci`` runs    |
| ``lbist-unknown``, ``lbist-ref`` | every case on one seed in ``make test``                                         |
+----------------------------------+---------------------------------------------------------------------------------+
| ``lbist-example``                | The worked example of the endpoint specification, section 4.6, computed from    |
|                                  | the document, also run by ``make test``                                         |
+----------------------------------+---------------------------------------------------------------------------------+
| ``scan-lbist``, ``perf-lbist``,  | Logic BIST quadrant tests, the segment and answer time target, and the          |
| ``lbist-field``                  | field-use program on three seeds. Short forms run in ``test-scan``              |
+----------------------------------+---------------------------------------------------------------------------------+
| ``perf-ict``, ``ra-check``,      | Long statistical and performance runs. Seeded subsets of the first two, 200     |
| ``scan-long``                    | cases and 1,000 maps, run in ``ict-ci`` and ``test-ra``                         |
+----------------------------------+---------------------------------------------------------------------------------+
| ``test-mem-full``                | The quadrant full-depth March case ``mem_full_depth``                           |
+----------------------------------+---------------------------------------------------------------------------------+
| ``equiv-mbist``                  | Sequential equivalence of the March controller, with the scheduler idle and     |
|                                  | MEM_SEL all ones, with its single-module form (section 9.2)                     |
+----------------------------------+---------------------------------------------------------------------------------+
| ``equiv-ep-parse``               | Sequential equivalence of the endpoint parser with its form before the kind     |
|                                  | functions returned once (section 9.2)                                           |
+----------------------------------+---------------------------------------------------------------------------------+

3.5 CI Headroom Measurement
---------------------------

The fuse recovery revision was run on a fresh clone with an empty HOME, as
``taskset -c 0-3 bash .ci/run``, with one gate-level build on the other
cores. The first run printed 758 passed, 1 failed: the quadrant scheduler
cover point ``c_lbist_skipped`` was not reached, because its only hits had
come from a random batch of ``schedule`` whose timing moved with the boot.
The stop-on-fail batch of ``failures`` now skips a pending logic BIST job,
which reaches it. The second run (``6421545``) took 28 minutes 51 s of wall
time and 6,452 CPU-seconds in the suites, and printed 759 passed, 0 failed,
with coverage at 99.2% of lines and 98.6% of branches and 239 of 239 cover
points. After it, only an exact check of the boot's first read cycle in
``reset_recover`` and documents changed, and ``test-fuse`` passed 30 of 30
on the final tree. No two-core run of this revision was made.

The fixes revision was run the same way on a fresh clone with an empty HOME,
as ``taskset -c 0-3 bash .ci/run`` beside a kd_ict layout on the other
cores. It took 27 minutes 14 s of wall time, 97 minutes 45 s of user and 4
minutes 52 s of system time in all, 6,156 CPU-seconds in the suites, and
printed 753 passed, 0 failed. No two-core run of this revision was made.

The CI run of revision ``c3c1246`` was measured on a fresh clone with HOME
set to an empty folder, as ``taskset -c 0,1 bash .ci/run`` under
``/usr/bin/time -v``, on the 8-core machine of this revision while a layout
and several testbench builds ran on the other cores. It took 1 hour 54
minutes 8 s of wall time and 13,471 CPU-seconds (13,132 s user and 339 s
system), with a peak resident set of 10,096,156 KB in the scan bench build,
and printed 693 passed, 0 failed, with the two known failures of that
revision. This is the before figure of this section. The earlier figure of
section 3.2 (108.6 CPU-minutes) came from another machine.

The same measurement of revision ``f08481c`` (scan bench one process per
case, mutant copies sharing objects, cheaper killing cases, faster proof
solvers, and the scheduler closure's new cases) was made on the same
machine as ``taskset -c 0-3 bash .ci/run``, on four cores, because a
two-core run would not have ended before this revision was handed over.
Its CPU time is comparable with the before figure, its wall time is not.
Five mutant rows of that run reported their lines gone, because the
scheduler and fuse changes had moved them; they were moved to their new
lines in the next commits and killed there (M049 49, M087 156, M088 114,
M089 15, M090 20 CPU-seconds). The suites are given in the following table.

.. list-table:: Suites of the two CI runs, CPU-seconds
   :header-rows: 1

   * - Suite
     - Before, cases passed
     - Before, CPU (s)
     - After, cases passed
     - After, CPU (s)
   * - `test-scan`
     - 32 of 32
     - 2,544
     - 32 of 32
     - 1,521
   * - `mutants-ci`
     - 38 of 38
     - 2,251
     - 33 of 38
     - 1,689
   * - `test-sched-top`
     - 27 of 27
     - 1,980
     - 34 of 34
     - 2,122
   * - `test-mem`
     - 13 of 13
     - 1,724
     - 14 of 14
     - 1,926
   * - `test-mbist`
     - 37 of 39
     - 640
     - 38 of 38
     - 649
   * - `formal`
     - 20 of 20
     - 636
     - 20 of 20
     - 225
   * - `test-top-ctl`
     - 24 of 24
     - 516
     - 24 of 24
     - 605
   * - `test-ict-top`
     - 9 of 9
     - 511
     - 9 of 9
     - 518
   * - `test-far`
     - 30 of 30
     - 462
     - 30 of 30
     - 512
   * - `lbist-ci`
     - 11 of 11
     - 305
     - 11 of 11
     - 280
   * - `test-lock`
     - 14 of 14
     - 281
     - 14 of 14
     - 298
   * - `ict-ci`
     - 16 of 16
     - 251
     - 16 of 16
     - 248
   * - `openocd`
     - 2 of 2
     - 213
     - 2 of 2
     - 185
   * - `test-sched`
     - 40 of 40
     - 173
     - 64 of 64
     - 194
   * - `ctl-test`
     - 2 of 2
     - 159
     - 2 of 2
     - 166
   * - `test-ra`
     - 3 of 3
     - 136
     - 3 of 3
     - 121
   * - `test-hub`
     - 24 of 24
     - 135
     - 26 of 26
     - 235
   * - `perf-march`
     - 1 of 1
     - 112
     - 1 of 1
     - 99
   * - `test-proc`
     - 23 of 23
     - 109
     - 23 of 23
     - 129
   * - `comp-ci`
     - 4 of 4
     - 93
     - 4 of 4
     - 112
   * - `comp-tables`
     - 6 of 6
     - 92
     - 6 of 6
     - 67
   * - `perf-net`
     - 1 of 1
     - 67
     - 1 of 1
     - 49
   * - `test-fuse`
     - 18 of 18
     - 40
     - 18 of 18
     - 37
   * - `elab`
     - 6 of 6
     - 20
     - 6 of 6
     - 18
   * - `lint`
     - 9 of 9
     - 14
     - 9 of 9
     - 7
   * - `cov-report`
     - 281 of 281
     - 7
     - 281 of 281
     - 6
   * - `lbist-example`
     - 2 of 2
     - 0
     - 2 of 2
     - 0

The run of ``f08481c`` took 1 hour 12 minutes 54 s of wall time on four
cores and 12,016 CPU-seconds (11,699 s user and 318 s system), with a peak
resident set of 2,596,804 KB, against 10,096,156 KB before, and printed 723
passed, 5 failed: the five mutant rows above. Coverage was 98.9% of lines
(1,293 of 1,308) and 98.3% of branches (1,702 of 1,732). With the five
moved rows the run comes to about 12,370 CPU-seconds, 8% below the 13,471
of ``c3c1246``, so the one-third cut of the CI budget is not reached by this
revision. The scan bench fell by 40% and the proofs by 65%, while the
memory, hub and scheduler benches gained cases. Whole-quadrant builds per
case for the memory and scheduler benches were measured but are not on
main.

4. Coverage
===========

4.1 Method
----------

``make coverage`` builds every suite of ``make test`` once with Verilator line
coverage, which also counts both arms of every branch, and ``--coverage-user``
for the cover points. It runs them, merges the data files with
``verilator_coverage`` into ``build/cov/coverage.dat`` and checks the result with
``dv/cov/cov_report.py``. The suites print their usual PASS and FAIL lines, so
``make ci`` uses this run as the test run and the tests are built only once.
Coverage is switched off in testbench code by ``dv/cov/kd_cov.vlt``, and in
the collar RTL of the quadrant scheduler bench by
``dv/cov/kd_cov_sched_top.vlt``, because the March unit bench measures that
RTL. ``make cov-report`` reads the data files already made, and
``python3 dv/cov/cov_report.py --build build/cov --unhit <suites>`` also lists
every point never hit. ``make ci CI_COVERAGE=0`` runs every suite without
coverage and skips the report.

The report prints one PASS or FAIL line for the line and for the branch
coverage of every ``rtl/`` subfolder and of the total, against a target of
90%, and one line per cover point with its name and hit count. A missing
data file, unit or cover point, a cover point never hit, an unparsed line of
the merged data and an exclusion that matches nothing are failures. Every
exclusion is a line of ``dv/cov/exclusions.txt`` with its reason. The 17 rules
there exclude 17 points, each the default arm of a case statement over a
state or select that names every value the select can take where the case
is reached. The OpenOCD session carries no coverage data because its script
starts the simulator with no data-file argument, and ``comp-tables`` is a
Python check that simulates no RTL.

4.2 Cover Points
----------------

The cover points are modules in ``dv/cov/`` bound into the RTL, so no bench
carries coverage code. The one exception is bound into the compressed
endpoint bench, because an unknown value exists only in the core model. The
cover points are listed in the following table.

+-----------------------------+------------------------+-------------------------------------------------------------+
| File                        | Bound into             | Cover points                                                |
+=============================+========================+=============================================================+
| ``kd_cov_tap.sv``           | ``kd_tap``             | Every instruction and an undefined code, locked and         |
|                             |                        | unlocked, at Capture-DR                                     |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_top.sv``           | ``kd_top``             | Functional reset, power-on reset, TRST and                  |
|                             |                        | Test-Logic-Reset, each alone during traffic                 |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_net.sv``           | ``kd_net_root``        | Every packet type, fetched and inline, and every            |
|                             |                        | destination mode inline and every one but ``DEST_MASK``     |
|                             |                        | fetched (fetch stops at a ``DEST_MASK`` descriptor)         |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_rsp.sv``           | ``kd_rsp_sink``        | A response packet                                           |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_ep.sv``            | ``kd_scan_ep``         | Chain count E of 1, 2, 31, 32, 33, 63 and 64, chain length  |
|                             |                        | L of 1, 31, 32, 33, 1,000 and 65,535, at the start of a     |
|                             |                        | SHIFT; CI of 1 to 8, W of 0 and 63, and the chain mask      |
|                             |                        | present and absent at the start of a compressed SHIFT; a    |
|                             |                        | change of mode each way                                     |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_ep_lbist.sv``      | ``kd_scan_ep``         | E of 1 and 64, L of 1 and 65,535 and P of 1 and 65,535 at   |
|                             |                        | an accepted start; a start, a continue, an end with and     |
|                             |                        | without compare, a stop and a lock abort; each refusal      |
|                             |                        | (locked, seed zero, P zero, continue not allowed); a busy   |
|                             |                        | SHIFT, CAPTURE and CONFIG; a held READ replaced by a newer  |
|                             |                        | one                                                         |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_ep_unknown.sv``    | ``tb_kd_scan_ep_comp`` | Unknown unload bits blocked by the chain mask and masked by |
|                             |                        | M bits, read from the core model's unknown flags            |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_march.sv``         | ``kd_mbist_ctrl``      | Address order by operation by background of every March     |
|                             |                        | operation                                                   |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_collar.sv``        | ``kd_mem_collar``      | Read latency 1 to 3 and every depth, width and spare class  |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_collar_repair.sv`` | ``kd_collar_repair``   | A spare row and a spare column retired                      |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_ra.sv``            | ``kd_ra``              | No fail, must-repair row, must-repair column, final         |
|                             |                        | allocation, unrepairable, table overflow, a spare not free  |
|                             |                        | at the start, a repair found with a retired spare           |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_sched.sv``         | ``kd_top``, in the     | Every result of March, interconnect and logic BIST jobs     |
|                             | quadrant scheduler     | (skipped included, and error and lost for logic BIST), a    |
|                             | bench                  | refused start, a barrier take, stop on fail, STAGGER of 0   |
|                             |                        | and of its maximum, a charge carried into a batch, a        |
|                             |                        | release by a late report and by a write, and ABORT, lock,   |
|                             |                        | functional reset, power-on reset, TRST and Test-Logic-Reset |
|                             |                        | in a batch                                                  |
+-----------------------------+------------------------+-------------------------------------------------------------+
| ``kd_cov_ict.sv``           | ``kd_ict``             | N of 2 and 512, S of 0 and 16, both dominances, both open   |
|                             |                        | levels, a pass, a short under each dominance, an open, a    |
|                             |                        | short with an open, an unclassified net, G = 1, too many    |
|                             |                        | faults, unrepairable, abort                                 |
+-----------------------------+------------------------+-------------------------------------------------------------+

4.3 Measured Coverage
---------------------

Two runs give the figures below. The whole ``make coverage``, which builds
every suite of ``make test`` with coverage, the quadrant memory bench
included, ran once on an earlier revision, before the compressed mode (and
before the fetch proof parameters and the router's simulation-only delivery
checks, which change no synthesized logic). The clean-clone ``make ci`` run of
revision ``d16fe44`` builds every suite but the memory bench with coverage,
and includes the compressed mode, logic BIST, the router's delivery checks,
the restructured interconnect table and the BIST scheduler. ``openocd`` and
``comp-tables`` carry no data. Verilator counts one line point per block of
statements, so the counts are blocks rather than source lines. The figures
by unit are given in the following table.

+----------------+------------------------+------------------------+------------------------+------------------------+
| Unit           | Lines, whole ``make    | Branches, whole ``make | Lines, ``make ci``     | Branches, ``make ci``  |
|                | coverage``             | coverage``             |                        |                        |
+================+========================+========================+========================+========================+
| ``rtl/common`` | 95.7% (22 of 23)       | 97.1% (33 of 34)       | 95.7% (22 of 23)       | 97.1% (33 of 34)       |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/ep``     | 100.0% (117 of 117)    | 95.5% (149 of 156)     | 100.0% (193 of 193)    | 100.0% (248 of 248)    |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/fuse``   | 96.3% (130 of 135)     | 92.6% (187 of 202)     | 96.3% (131 of 136)     | 92.6% (187 of 202)     |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/ict``    | 99.2% (117 of 118)     | 98.9% (186 of 188)     | 99.2% (121 of 122)     | 98.9% (188 of 190)     |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/mbist``  | 98.9% (263 of 266)     | 99.0% (289 of 292)     | 99.3% (278 of 280)     | 99.4% (316 of 318)     |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/net``    | 100.0% (107 of 107)    | 100.0% (148 of 148)    | 100.0% (133 of 133)    | 100.0% (190 of 190)    |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/proc``   | 99.4% (169 of 170)     | 98.0% (241 of 246)     | 99.4% (169 of 170)     | 98.0% (241 of 246)     |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/sched``  | not present            | not present            | 97.5% (155 of 159)     | 96.8% (184 of 190)     |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/regbus`` | 100.0% (40 of 40)      | 100.0% (58 of 58)      | 100.0% (40 of 40)      | 100.0% (58 of 58)      |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/tap``    | 100.0% (36 of 36)      | 100.0% (40 of 40)      | 100.0% (36 of 36)      | 100.0% (40 of 40)      |
+----------------+------------------------+------------------------+------------------------+------------------------+
| ``rtl/top``    | 100.0% (1 of 1)        | no branch points       | 100.0% (1 of 1)        | no branch points       |
+----------------+------------------------+------------------------+------------------------+------------------------+
| Total          | 98.9% (1,002 of 1,013) | 97.6% (1,331 of 1,364) | 98.9% (1,280 of 1,294) | 98.2% (1,685 of 1,716) |
+----------------+------------------------+------------------------+------------------------+------------------------+

The ``make ci`` run hit every branch point of ``rtl/ep``, after the endpoint
parser's kind functions were made to assign a result and return once.
Before, three arms that ended in ``return`` were left unhit, because
Verilator 5.052 does not count their hits. The parser is proved equal to
its earlier form (section 9.2).

The memory bench hit no line or branch point that the other suites missed,
because the March unit bench runs the same collar and controller RTL. The
whole ``make coverage`` took 35 minutes at ``JOBS=4`` on the 8-core machine (86
CPU-minutes), of which the memory bench took 33 minutes with its build.
Built with coverage, the memory bench ran March at about 250 cycles a
second (14,414 cycles in 57 s).

All 239 cover points were hit in the ``make ci`` run of revision ``d16fe44``.
Each is printed by name with its hit count in the report, and the sums by
module or covergroup are given in the following table. The whole
``make coverage`` run, made before the compressed mode, hit all 173 points it
then had.

+--------------------------+--------+-----+-------------+
| Module or covergroup     | Points | Hit | Fewest hits |
+==========================+========+=====+=============+
| ``kd_cov_collar``        | 13     | 13  | 384         |
+--------------------------+--------+-----+-------------+
| ``kd_cov_collar_repair`` | 2      | 2   | 1           |
+--------------------------+--------+-----+-------------+
| ``cg_ep_shift``          | 13     | 13  | 8           |
+--------------------------+--------+-----+-------------+
| ``cg_ep_comp_shift``     | 12     | 12  | 1,429       |
+--------------------------+--------+-----+-------------+
| ``kd_cov_ep``            | 2      | 2   | 129         |
+--------------------------+--------+-----+-------------+
| ``cg_lb_start``          | 6      | 6   | 1           |
+--------------------------+--------+-----+-------------+
| ``kd_cov_ep_lbist``      | 14     | 14  | 1           |
+--------------------------+--------+-----+-------------+
| ``kd_cov_ep_unknown``    | 2      | 2   | 540         |
+--------------------------+--------+-----+-------------+
| ``cg_ict_start``         | 8      | 8   | 14          |
+--------------------------+--------+-----+-------------+
| ``kd_cov_ict``           | 11     | 11  | 1           |
+--------------------------+--------+-----+-------------+
| ``cg_march``             | 59     | 59  | 2,046       |
+--------------------------+--------+-----+-------------+
| ``cg_net_req``           | 25     | 25  | 25          |
+--------------------------+--------+-----+-------------+
| ``kd_cov_ra``            | 8      | 8   | 2           |
+--------------------------+--------+-----+-------------+
| ``kd_cov_rsp``           | 1      | 1   | 4,085       |
+--------------------------+--------+-----+-------------+
| ``kd_cov_sched``         | 30     | 30  | 1           |
+--------------------------+--------+-----+-------------+
| ``cg_tap_ir``            | 29     | 29  | 1           |
+--------------------------+--------+-----+-------------+
| ``kd_cov_top``           | 4      | 4   | 3           |
+--------------------------+--------+-----+-------------+

5. Mutants
==========

The planted bugs of ``dv/mutants/mutants.tsv`` are applied to copies of the
RTL, six to thirteen per unit. A mutant is killed by a failing test or the
cycle watchdog. The make variables of each CI row select the test that kills
it where its suite can select one. Each row's line gives its wall time and
the CPU time of its build, tests and proofs, and ``MUTANT_SPLIT=1`` runs each
row's suite a second time in its built copy to give the tests' part. Rows are
drawn by ``dv/mutants/draw_mutants.py``, and the rows of a change to a unit
that already has rows (M093 to M098) only from the lines changed after the
revision given with ``--since``. Rows M099 and M100 are written by hand,
because no operator of the list reaches their lines. M100 puts the fuse port
into idle at reset instead of into its recovery.

The CI subset (``make mutants-ci``) holds two control and two data rows of
every unit, the four compressed-mode rows, the March start handshake row
M095, the root rows M096 and M098, the sink's tap row M097 and the fuse port
row M100, less the ten rows of ``make mutants-regress``. That is 39 rows, 22
of them in control logic, from every unit. ``make mutants-regress`` runs M025, M026, M030, M065 to M068,
M076 and M077, which each build an endpoint bench of their own, and M057,
which is proved in context. The results of both are given in sections 1
and 2.

6. Synthesis and Timing
=======================

6.1 Synthesis
-------------

Synthesis and timing at the ASAP7 slow corner with a 2,604 ps clock
(``make synth``) are timing after synthesis, with ideal clocks and no wire
parasitics. kd_top, kd_ict and kd_scan_ep in the compressed mode were
synthesized on the release RTL, and kd_scan_ep again with logic BIST. kd_top
was synthesized again after the asynchronous inputs of section 6.2 were
declared, and gave the same cells, area and worst slack in 693 s. With the
BIST scheduler it was synthesized once more, in 1,051 s on the shared
machine. Its worst path runs from the packet builder's answer job register
(``u_sched.u_pkt.o_ans_done_job``) to the load register of the admission block
(``u_sched.u_admit.o_load``), the path on which the scheduler's next charges
were already moved off the register decode.

kd_scan_ep was synthesized again after the parser's kind functions were
rewritten to return once (section 9.2). Its logic is proved unchanged, but
synthesis maps it to another netlist, whose worst path runs from the
``i_ep_id`` input to a bit buffer word. The commit before the rewrite,
synthesized again by the same flow, gave the logic BIST row exactly, so the
difference comes from the rewrite. kd_net_router and the collars were
synthesized on the revision in which the data registers lost their reset,
before the compressed mode, and not again since.

kd_top was synthesized again with the abort, fuse and crossing fixes
(``make synth SYNTH_RUNS=kd_top:kd_top:``, 426 s) and with the fuse port's
recovery at reset (427 s). Its worst path is still the scheduler's answer
job register to its load register.

The results are given in the following table. The columns headed before
give the revision in which every data register had a synchronous reset. For
kd_top with the scheduler they give the row below it, the revision without
the scheduler, and for kd_top with the fixes and with the fuse recovery
the row below each. For
kd_scan_ep with logic BIST they give the revision that the
logic BIST work started from, which already sent the 11-word answer, and for
the rewritten kind functions the row above.

+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| Top                      | Cells   | Area (µm²)        | Worst slack (ps) | Cells before | Worst slack before (ps) |
+==========================+=========+===================+==================+==============+=========================+
| kd_top with the fuse     | 191,634 | 43,110.8 (17,250  | +919.0           | 190,813      | +873.8                  |
| port's reset recovery    |         | in 18 RAM macros) |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_top with the abort,   | 190,813 | 43,041.2 (17,250  | +873.8           | 190,673      | +887.6                  |
| fuse and crossing fixes  |         | in 18 RAM macros) |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_top with the BIST     | 190,673 | 42,938.0 (17,250  | +887.6           | 156,766      | +1,379.2                |
| scheduler                |         | in 18 RAM macros) |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_top before the        | 156,766 | 38,608.0 (17,250  | +1,379.2         | 186,647      | +1,352.9                |
| scheduler                |         | in 18 RAM macros) |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_ict                   | 43,481  | 7,042.3 (1,100 in | +1,392.3         |              |                         |
|                          |         | 4 RAM macros)     |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_scan_ep (compressed   | 24,274  | 3,282.4           | +1,237.8         | 23,528       | +1,308.2                |
| mode)                    |         |                   |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_scan_ep with logic    | 26,415  | 3,610.2           | +1,296.5         | 23,968       | +1,209.6                |
| BIST                     |         |                   |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_scan_ep, kind         | 26,428  | 3,616.1           | +1,217.4         | 26,415       | +1,296.5                |
| functions returning once |         |                   |                  |              |                         |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_net_router            | 11,355  | 1,610.3           | +1,528.1         | 12,834       | +1,506.7                |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_mem_collar 4,096×72   | 29,030  | 3,738.5           | +1,247.6         | 29,229       | +1,208.4                |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+
| kd_mem_collar 16,384×144 | 34,580  | 4,449.5           | +1,166.2         | 34,527       | +1,121.8                |
+--------------------------+---------+-------------------+------------------+--------------+-------------------------+

6.2 Clock Crossings
-------------------

The paths between i_clk and TCK are bounded by one period of the receiving
clock, without clock latency, and false paths remain only into the first
stage of each synchronizer (interface specification, section 2). OpenSTA
has no ``-datapath_only``, so the bound is a
``set_max_delay -ignore_clock_latency`` on the clock pair, which also times
any crossing added later. The sync inputs (``i_sync``), the external TAP
master's TDO (``i_xtdo``) and the die-to-die receive lanes (``i_d2d_rx``) come
from outside i_clk, and both constraint files declare them asynchronous into
the first stage of their synchronizers. Before that change the sync inputs
and TDO were timed as i_clk inputs. ``make synth`` writes ``crossings.rpt`` for
each run and fails a run when a synchronizer pattern matches nothing, a
crossing path belongs to no listed section, or a path from an asynchronous
input is still timed. ``make synth-sta`` repeats the timing and the crossing
report on the last netlists.

The REGACC request word, the BIST status pairs and TRST are constrained as
the crossing fixes require. The request word is loaded half a TCK period
before its toggle and is bounded by one i_clk period. The BIST status paths
into the first stages of ``u_bist_sync`` are bounded by one i_clk period, so
the bits of a pair reach them within that time of each other, instead of
being false paths. TRST is asynchronous and a false path, and it enters only
the TCK reset synchronizer. The kd_top crossings of the synthesis of the
fuse recovery revision are given in the following table, as
``crossings.rpt`` gives them.

+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Crossing                      | Direction     | Constraint                 | Paths | Worst slack (ps)              |
|                               |               |                            | or    |                               |
|                               |               |                            | flops |                               |
+===============================+===============+============================+=======+===============================+
| REGACC request word           | TCK to i_clk  | max 2,604 ps               | 49    | +2,453.4                      |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| REGACC answer word            | i_clk to TCK  | max 20,833 ps              | 33    | +20,536.1                     |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| BIST status pairs into        | i_clk to TCK  | max 2,604 ps               | 12    | +2,465.0                      |
| ``u_bist_sync``               |               |                            |       |                               |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Instance strap into IDCODE    | i_clk to TCK  | max 20,833 ps              | 2     | +20,224.1                     |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Lock set into the TCK lock    | i_clk to TCK  | max 20,833 ps              | 2     | +20,266.5                     |
| copy                          |               |                            |       |                               |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Request toggle,               | TCK to i_clk  | false into the first stage | 1     | +2,458.3 (first to second     |
| ``u_req_sync``                |               |                            |       | stage)                        |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Answer toggle, ``u_ack_sync`` | i_clk to TCK  | false into the first stage | 1     | +20,703.8                     |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Die-to-die receive lanes,     | pins to i_clk | false into the first stage | 528   | +2,458.3 (first to second     |
| ``u_rx_sync``                 |               |                            |       | stage)                        |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| Sync inputs, ``u_sync_in``    | pins to i_clk | false into the first stage | 4     | +2,458.3 (first to second     |
|                               |               |                            |       | stage)                        |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| External TAP master TDO,      | pins to i_clk | false into the first stage | 1     | +2,458.3 (first to second     |
| ``u_tdo_sync``                |               |                            |       | stage)                        |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+
| TRST into ``u_tap_rst_sync``  | pin to TCK    | false                      | 1     | +20,703.8 (first to second    |
|                               |               |                            |       | stage)                        |
+-------------------------------+---------------+----------------------------+-------+-------------------------------+

No layout run has both clocks, so the exceptions between i_clk and TCK are
checked only in the synthesis of kd_top. In the kd_tap layout the BIST
status inputs have no input delay and are bounded by half an i_clk period
to the first stages, and TRST is a false path. kd_proc_top was laid out
again in this revision with the sync inputs and TDO declared asynchronous
(section 7.3).

7. Layout
=========

7.1 Flow
--------

``make pnr`` runs the OpenROAD flow scripts on ASAP7 from one configuration
(``syn/pnr/config.mk``) and one constraint file (``syn/pnr/kd_pnr.sdc``), with
the top name as a parameter. i_clk is constrained at 2,604 ps and TCK at
20,833 ps. Every port has separate minimum and maximum input or output
delays, resets included. Setup and hold are checked at the slow (WC) and the
fast (BC) corner after routing, with extracted parasitics.
``syn/pnr/read_pnr.py`` prints the figures and one PASS or FAIL line per run
and target. ``PNR_RUNS`` selects runs, and ``make pnr-report`` reads the reports
of runs already made.

kd_top synthesizes to about 190,000 cells, more than the 40,000 up to which a
block is laid out whole, so it is laid out unit by unit: kd_tap,
kd_apb_slave, kd_tap_bridge, kd_regbus and kd_glb_regs (the TAP with the
register bus and global registers), kd_fuse_ctrl, kd_mbist_ctrl (one March
controller), kd_ict, kd_bist_sched, kd_net_hub, and kd_proc_top with its
program SRAM. kd_net_router, kd_scan_ep and both collar sizes are laid out
whole, and so is kd_ict at 42,505 cells. Each run is made with
``make pnr PNR_RUNS=<run>:<top>:<parameters>`` as listed in ``syn/pnr/pnr.mk``.

The minimum output delay is a fixed -40 ps on both clocks (the receiving
flop's hold time and the clock skew to it). The first kd_apb_slave and
kd_tap_bridge runs used -5% of the period (-130 ps on i_clk), which asks
every output for 130 ps of hold delay, and both stopped in clock tree
synthesis when hold repair reached the resizer's buffer limit.

7.2 Runs
--------

The runs that finished are given in the following table, as `make
pnr-report` prints them. Slacks are in ps. Every run that finished has every
net routed, no router DRC violation and no negative setup or hold slack at
either corner. The RTL column gives the release RTL, the logic BIST
revision, which differs from it only in kd_scan_ep, or the scheduler
revision. Wall times of the scheduler runs were taken on the shared machine
beside testbench builds and a second layout, so they are longer than the
release runs'. The kd_scan_ep run of the logic BIST revision was made before
the parser's kind functions were rewritten to return once, and the run
marked closure was made on the RTL of this revision, whose endpoint is that
of the scheduler revision. It ran beside a two-core CI run and testbench
builds on the other cores and peaked at 9.1 GB.
kd_net_router was laid out before its simulation-only delivery assertions
were added, which synthesis does not read, so its netlist is that of the
release.

+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| Run                        | Cells  | Area (µm²) | WC setup | WC hold | BC setup | BC hold | Wall     | RTL        |
|                            |        |            |          |         |          |         | time (s) |            |
+============================+========+============+==========+=========+==========+=========+==========+============+
| kd_tap                     | 1,543  | 199.5      | +5,927.1 | +63.2   | +6,104.1 | +28.5   | 721      | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_apb_slave               | 577    | 73.7       | +1,218.8 | +79.9   | +1,412.2 | +47.7   | 589      | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_tap_bridge              | 393    | 61.0       | +1,758.1 | +62.8   | +1,949.4 | +49.1   | 626      | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_regbus                  | 1,321  | 159.0      | +1,276.2 | +48.2   | +1,441.0 | +49.0   | 1,006    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_regbus with block 10    | 1,361  | 161.7      | +1,261.1 | +91.2   | +1,429.3 | +46.3   | 2,390    | scheduler  |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_glb_regs                | 430    | 55.7       | +1,746.1 | +62.0   | +1,947.1 | +52.7   | 618      | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_glb_regs with the       | 468    | 60.8       | +1,790.5 | +60.4   | +1,961.7 | +51.5   | 1,672    | scheduler  |
| scheduler causes           |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_fuse_ctrl               | 6,780  | 926.3      | +1,195.0 | +57.9   | +1,654.4 | +48.0   | 2,205    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_fuse_ctrl with the      | 6,687  | 922.2      | +1,174.1 | +39.5   | +1,657.2 | +49.3   | 2,799    | scheduler  |
| program block              |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_proc_top (55%           | 16,961 | 16,386.2   | +1,199.0 | +71.3   | +1,649.3 | +38.9   | 2,122    | release    |
| utilization)               |        | (6 macros) |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_mbist_ctrl (split)      | 15,663 | 2,247.1    | +1,259.1 | +52.3   | +1,719.5 | +38.7   | 1,862    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_mbist_ctrl with MEM_SEL | 16,482 | 2,337.3    | +1,180.7 | +59.2   | +1,391.0 | +43.2   | 2,684    | scheduler  |
| and the scheduler port     |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_net_router              | 11,195 | 1,656.7    | +1,222.2 | +47.8   | +1,719.3 | +27.0   | 2,328    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_scan_ep (compressed     | 23,734 | 3,351.5    | +699.4   | +60.7   | +1,354.4 | +26.2   | 4,085    | release    |
| mode)                      |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_scan_ep with logic BIST | 25,669 | 3,684.2    | +711.9   | +61.6   | +1,383.7 | +28.1   | 5,178    | logic BIST |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_scan_ep with the parser | 25,684 | 3,687.4    | +697.4   | +60.3   | +1,390.4 | +26.1   | 10,160   | closure    |
| rewritten to return once   |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_ict (restructured, 40%  | 42,505 | 7,207.6 (4 | +602.1   | +69.6   | +1,071.0 | +3.0    | 3,598    | release    |
| utilization)               |        | macros)    |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_ict with the scheduler  | 43,170 | 7,245.4 (4 | +627.7   | +75.7   | +1,110.8 | +7.5    | 3,432    | scheduler  |
| port                       |        | macros)    |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_net_hub (30%            | 29,110 | 6,013.3 (8 | +978.9   | +61.3   | +1,293.5 | +23.4   | 3,604    | release    |
| utilization)               |        | macros)    |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_net_hub with the        | 30,213 | 6,145.6 (8 | +961.3   | +66.2   | +1,263.0 | +15.5   | 2,164    | scheduler  |
| scheduler source and the   |        | macros)    |          |         |          |         |          |            |
| answer tap                 |        |            |          |         |          |         |          |            |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_bist_sched              | 30,313 | 4,113.1    | +283.8   | +63.5   | +1,331.0 | +36.2   | 9,914    | scheduler  |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_mem_collar 16,384×144   | 33,889 | 4,496.5    | +453.8   | +62.9   | +1,302.3 | +28.3   | 6,994    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+
| kd_mem_collar 4,096×72     | 27,415 | 3,701.9    | +685.7   | +58.6   | +1,363.4 | +27.8   | 5,193    | release    |
+----------------------------+--------+------------+----------+---------+----------+---------+----------+------------+

Every run has figures on the release RTL. kd_scan_ep, kd_bist_sched and the
units that the scheduler changed have figures on a later revision too. The
kd_mem_collar 4,096×72 run gave the same cells, area and slacks as its run on
the revision before the release. kd_ict's fast-corner hold slack of +3.0 ps
is on a write data pin of its code RAM macro.

``make pnr-report`` also gives the peak memory of each run's largest flow
step, and the worst paths are those of the flow's timing report. The peaks
and paths are given in the following table.

+-------------------------+-------------+----------------------------------------------------------------------------+
| Run                     | Peak memory | Step and notes                                                             |
|                         | (GB)        |                                                                            |
+=========================+=============+============================================================================+
| kd_bist_sched           | 11.2        | detailed routing. The worst WC setup path, +283.8 ps, ends at an end-cycle |
|                         |             | register of the job block, and the BC setup path at the load register      |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_net_hub with the     | 12.7        | detailed routing. The worst setup path at both corners ends at the         |
| scheduler               |             | ``o_sch_ready`` output. Its first run was stopped by the kernel's          |
|                         |             | out-of-memory killer in detailed routing at 12.5 GB, beside a CI run and a |
|                         |             | second layout                                                              |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_ict with the         | 15.2        | detailed routing                                                           |
| scheduler port          |             |                                                                            |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_scan_ep, release RTL | 9.0         | detailed routing                                                           |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_net_hub, release RTL | 12.3        | detailed routing                                                           |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_ict, release RTL     | 15.5        | detailed routing                                                           |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_mem_collar           | 12.3        | detailed routing. The first run was stopped by the out-of-memory killer in |
| 16,384×144              |             | the second pass of detailed routing, at 12.3 GB, while a testbench compile |
|                         |             | of 7.0 GB shared the machine. The second run, with the compilers marked as |
|                         |             | the first to be stopped, finished, and its wall time includes that load    |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_mem_collar 4,096×72  | 10.8        | detailed routing                                                           |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_scan_ep with logic   | 9.9         | in a run beside several testbench builds. Its worst WC setup path ends at  |
| BIST                    |             | the fail count register of its logs                                        |
+-------------------------+-------------+----------------------------------------------------------------------------+
| kd_proc_top             | near 10     | detailed routing at 55% utilization. The first run at the default 40% was  |
|                         |             | killed for memory at 40% of its first detailed-routing pass (10.7 GB)      |
|                         |             | while a CI run shared the machine                                          |
+-------------------------+-------------+----------------------------------------------------------------------------+

The die of kd_proc_top is mostly the program RAM tiles, so it is laid out at
55% utilization (``PNR_UTIL_kd_proc_top`` in ``syn/pnr/pnr.mk``).

7.3 Routing of the Interconnect Engine
--------------------------------------

The first layouts of kd_ict failed global routing (GRT-0116, total overflow
5,103, at most 12 horizontal and 21 vertical, at 30% utilization). A global
route of that RTL (the flow's ``grt`` stage, 176 by 176 µm die) was read for
the cause. Every overflowing GCell lay in the top 22 µm of the die, between
x = 0 and 88 µm, where the pin placer had put 608 pins (475 of ``i_d2d_rx``
and 132 of ``o_d2d_tx``) with the receive synchronizers beside them. Hold
repair had added 10,297 buffers after clock tree synthesis, 8,586 of them in
that band and 9,174 on the paths from the ``i_d2d_rx`` pins to the first
synchronizer stage, about 17 a lane. The lanes were timed as i_clk inputs
with a 130 ps minimum input delay, while the clock reached the synchronizers
about 330 ps after the clock pin. 90% of the nets through the overflowing
GCells were these receive nets. The group table, with 61% of the instances,
did not overflow, but it held the densest wiring of the placement: per-class
arrays written at any class index, a key compared with all 64 entries and
reduced in one cycle, and several 64-to-1 read multiplexers per field. The
regions are given in the following table.

+--------------------+--------+----------+-------------------------------------+-------------------------------------+
| Region (µm)        | GCells | Overflow | Cells found there                   | Structure                           |
+====================+========+==========+=====================================+=====================================+
| x 0-22, y 154-176  | 453    | 1,132    | hold buffers on ``i_d2d_rx``,       | 528 receive lanes into ``kd_sync``, |
|                    |        |          | ``u_rx_sync``                       | timed as i_clk inputs               |
+--------------------+--------+----------+-------------------------------------+-------------------------------------+
| x 22-44, y 154-176 | 484    | 1,621    | the same                            | the same                            |
+--------------------+--------+----------+-------------------------------------+-------------------------------------+
| x 44-66, y 154-176 | 408    | 1,483    | the same, ``o_d2d_tx`` pins         | the same                            |
+--------------------+--------+----------+-------------------------------------+-------------------------------------+
| x 66-88, y 154-176 | 334    | 867      | the same, ``o_d2d_tx`` pins         | the same                            |
+--------------------+--------+----------+-------------------------------------+-------------------------------------+
| rest of the die    |        | 0        | ``u_seq.u_table``                   | per-class arrays, all-entry         |
|                    |        |          |                                     | compare, wide read multiplexers     |
+--------------------+--------+----------+-------------------------------------+-------------------------------------+

Two changes followed. Both constraint files declare the receive lanes
asynchronous into the first synchronizer stage, which removes the hold
chains. The table keeps each field behind one read port shared by its passes
and the result window, groups the faulty lanes by refining one response bit
per sweep (12 sweeps of one entry a cycle), and keeps member counts, class
sizes and short numbers in one per-class array with one index a cycle. Each
bank of 32 lanes picks its bit before the second pick stage, and the capture
register also assembles the first-set vector. The engine's results, window
reads, vector counts and diagnoses are unchanged. A run takes ``11*(nets+3)``
more cycles for the grouping (interconnect specification, section 7), and
the mean run of ``perf-ict`` rose from 2,151 to 2,271 cycles. The synthesis of
kd_ict alone (``make synth SYNTH_RUNS=kd_ict:kd_ict:``) is given in the
following table. The worst path is ``i_lock`` to ``o_d2d_tx`` in both.

+-------------------------------------------+----------+----------+
| kd_ict                                    | Before   | After    |
+===========================================+==========+==========+
| Cells                                     | 57,476   | 43,481   |
+-------------------------------------------+----------+----------+
| Flops                                     | 8,904    | 7,253    |
+-------------------------------------------+----------+----------+
| Area (µm², with 1,100 in four RAM macros) | 8,843.1  | 7,042.3  |
+-------------------------------------------+----------+----------+
| Worst slack (ps)                          | +1,394.9 | +1,392.3 |
+-------------------------------------------+----------+----------+
| Worst register-to-register slack (ps)     | +1,826.5 | +1,651.4 |
+-------------------------------------------+----------+----------+

After the changes, kd_ict's global route at 40% utilization ended with no
overflow, and its layout passed (section 7.2).

7.4 Runs of the Abort, Fuse and Crossing Fixes
----------------------------------------------

Every unit that the abort, fuse and crossing fixes changed was laid out
again from the same configuration and constraint file, on this machine with
one or two layouts at a time beside testbench builds. The 4,096×72 collar,
which the analyser finish fix of the closure revision had changed, was laid
out again as well. The runs are given in the following table, as ``make
pnr-report`` prints them. Slacks are in ps.

========================  ======  ==========  ========  =======  ========  =======  =====  ====
Run                       Cells   Area (µm²)  WC setup  WC hold  BC setup  BC hold  Wall   Peak
                                                                                    (s)    (GB)
========================  ======  ==========  ========  =======  ========  =======  =====  ====
kd_tap                    1,495   201.5       +1,254.5  +59.5    +1,279.4  +26.4    237    1.9
kd_tap_bridge             423     62.5        +1,842.7  +63.8    +1,971.1  +49.7    155    1.4
kd_glb_regs               533     71.2        +1,764.9  +64.8    +1,945.3  +45.4    173    1.5
kd_fuse_ctrl              6,746   930.9       +1,170.8  +35.3    +1,449.5  +44.5    761    3.5
kd_mbist_ctrl             16,566  2,349.9     +1,204.2  +44.6    +1,393.7  +35.6    1,114  6.2
kd_proc_top, 6 macros     17,840  16,458.0    +1,120.6  +98.1    +1,612.6  +11.0    1,657  10.4
kd_ict, margin 15 ps      41,791  7,192.1     +624.1    +59.1    +1,076.1  -3.6     3,346  14.8
kd_ict, margin 30 ps      42,007  7,207.9     +604.1    +84.9    +1,065.3  +8.4     3,986  14.7
kd_mem_collar 4,096×72    27,123  3,669.8     +608.4    +61.1    +1,374.5  +28.8    2,808  10.3
========================  ======  ==========  ========  =======  ========  =======  =====  ====

Every run has every net routed and no router DRC violation. The first kd_ict
run ended with -3.6 ps of hold slack at the fast corner on a write address
pin of its code RAM macro, where the release run had +3.0 ps on the same kind
of pin. Hold is repaired before routing on estimated parasitics, so kd_ict
now repairs to a margin of 30 ps (``PNR_HOLD_kd_ict`` in
``syn/pnr/pnr.mk``), and its second run passes at both corners with +8.4 ps
of fast-corner hold on a write data pin of the same macro. The kd_tap setup slack is lower than on
the release RTL because its BIST status inputs are now bounded to half an
i_clk period. kd_glb_regs was laid out twice, because the first run had a
duplicate TAP pass register that synthesis merged under another name; the
table gives the second run.

7.5 Runs of the Fuse Recovery Revision
--------------------------------------

kd_fuse_ctrl was laid out again with the fuse port's recovery at reset
(``make pnr PNR_RUNS=kd_fuse_ctrl:kd_fuse_ctrl:``), on RTL whose
``kd_fuse_port`` differs from the present one only in its comments and in
the assertion block that synthesis leaves out. A Yosys equivalence check
(``equiv_make``, ``equiv_induct``) of the two ports found them equal. The
run is given in the following table. Slacks are in ps.

========================  ======  ==========  ========  =======  ========  =======  =====  ====
Run                       Cells   Area (µm²)  WC setup  WC hold  BC setup  BC hold  Wall   Peak
                                                                                    (s)    (GB)
========================  ======  ==========  ========  =======  ========  =======  =====  ====
kd_fuse_ctrl              6,839   931.1       +1,143.6  +38.6    +1,468.4  +47.0    649    3.5
========================  ======  ==========  ========  =======  ========  =======  =====  ====

Every net is routed and the router reports no DRC violation. It passed at the
first attempt, so no ECO or metal change was made. No other unit changed.

8. Gate-level Simulation
========================

``make gls`` simulates netlists from synthesis with the PDK's standard-cell
models and the fakeram models in ``dv/gls/``, at zero delay (the specify
blocks of the cells are not used). The RAM models drive X on the read port
in every cycle that follows no read. Verilator builds use the flop models in
``dv/gls/kd_gls_asap7_seq.v`` in place of the PDK's sequential cells, whose
UDPs let a flop take a value written at the same clock edge under Verilator.
Icarus simulates the PDK cells correctly and keeps them.

The kd_top netlist runs in Icarus under the top-level test ``kd_gls_top``. It
starts from X and reset, reads IDCODE and the Capture-IR value over JTAG,
waits for the fuse lifecycle read to unlock the quadrant and reads ID and
INSTANCE over APB. IRQ_ENABLE is then written over each port and read over
the other, and a processor program is loaded over APB and started. Its
STATUS, registers and register-bus accesses are checked against values
worked out from the specification. A watchdog stops the test at 40,000
cycles. The control-path bench is not used at gate level (section 10.6).

Each target prints one PASS or FAIL line per run and exits nonzero when a run
fails. A run fails on a nonzero simulator exit, a FAIL or ERROR line, a
simulator error or a log with no PASS line, and a missing netlist or a
failed build fails the target. ``make gls`` runs all three targets and fails
if one of them failed. With no netlist present, each of the three targets
printed its FAIL line and exited nonzero.

The unit runs use the synthesis netlist of each layout run (``1_2_yosys.v``),
not the routed one, and start their flops at zero rather than from random
values. The interconnect, hub, scheduler, fuse and register bus benches see
the netlist only at its ports and registers, as they see the RTL. The
register bus bench takes one netlist at a time and keeps the APB slave and
the other of kd_regbus and kd_glb_regs in RTL. The hub runs of the table
predate the hub bench's ``sched`` case, so the root's third source was
present in those netlists but not driven there. The March unit bench keeps
its collars in RTL around the controller netlist.

The collar has no bench of its own, so the two collar layouts run in the
layout build of the March unit bench (``KD_MBIST_LAYOUT``). It has the seven
collars of the deep build and every case, and collar 1 has the read latency
of the 4,096x72 layout. The rule takes the geometry of each run from its
entry in ``PNR_ALL`` and renames the netlist's module to kd_mem_collar_gate
in a copy under the build folder. Every collar of that geometry then takes
the netlist, and the controller and the other collars stay RTL. A case
fails when no collar has the geometry. ``GLS_PNR_RES`` points the rule at
the results folder of another layout run.

The runs made are listed in the following table. Times are wall-clock on the
shared machine while a layout was running.

+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| Target         | Test                         | Netlist                       | Seeds | Result | Time, memory      |
+================+==============================+===============================+=======+========+===================+
| ``gls-xcheck`` | From X, every control output | kd_top from ``make synth``    | 1     | PASS   | 39 min for both   |
| (Icarus)       | known in each of the 8,000   | with the data-path resets     |       |        | runs on a loaded  |
|                | cycles after reset, and the  | taken off, before the March   |       |        | machine           |
|                | functional reset released    | controller split, 169,412     |       |        |                   |
|                |                              | cells                         |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-top``    | ``kd_gls_top``, 56 checks in | the same netlist              | 1     | PASS   |                   |
| (Icarus)       | 7,891 cycles                 |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_net_router, router 1,  | kd_net_router of the release, | 1, 2  | PASS   | 0.2 s each after  |
| (Verilator)    | random stalls and throughput | synthesized by its layout run |       |        | a 33 s build      |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_proc_tb: flow,            | kd_proc_top of the release,   | 1, 2  | PASS,  | under 0.1 s each  |
| (Verilator)    | pc_overflow, chain, net,     | synthesized by its layout run |       | 10 of  | after a 2.5 min   |
|                | ext_div8                     |                               |       | 10     | build             |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_mbist_tb with RTL         | kd_mbist_ctrl of the release, | 1, 2  | PASS,  | up to 9 s each    |
| (Verilator)    | collars: marchc (41,005      | synthesized by its layout run |       | 6 of 6 | after a 2.75 min  |
|                | cycles), repair, regs        |                               |       |        | build             |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_scan_ep, every case of | kd_scan_ep of the release     | 1, 2  | PASS   | 6 to 7 s each     |
| (Verilator)    | the uncompressed bench       | with the compressed mode,     |       |        |                   |
|                |                              | synthesized by its layout run |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_scan_ep, every case of | kd_scan_ep of the logic BIST  | 1, 2  | PASS   | 7 to 9 s each     |
| (Verilator)    | the uncompressed bench       | revision, synthesized by its  |       |        |                   |
|                |                              | layout run                    |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_scan_ep_lbist, its ten | the same netlist              | 1, 2  | PASS,  | up to 2 s each    |
| (Verilator)    | cases with ``+quick=1``      |                               |       | 20 of  | after a 14 min    |
|                | (``kd_scan_ep-lbist``)       |                               |       | 20     | build             |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_ict_tb: thesis, regs,     | kd_ict of the release,        | 1, 2  | PASS,  | up to 13 s each   |
| (Verilator)    | directed, spare, unrep,      | restructured, synthesized by  |       | 22 of  |                   |
|                | toomany, abort, reset,       | its layout run                |       | 22     |                   |
|                | reset_first, and random and  |                               |       |        |                   |
|                | perf with 20 cases each      |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_net_hub: regs, fetch,  | kd_net_hub before             | 1, 2  | PASS,  | up to 96 s each   |
| (Verilator)    | order, mask, error, format,  | power-budgeted scheduling,    |       | 24 of  | (rsp_len_wrap,    |
|                | lock, sink, rsp_bad_count,   | synthesized by its layout     |       | 24     | 1,048,638 cycles) |
|                | rsp_len_wrap, reset, perf    | run, 24,750 cells             |       |        | after a 12 min    |
|                |                              |                               |       |        | build, 0.8 GB     |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_sched_tb, reference model | kd_bist_sched of the          | 1, 2  | PASS,  | directed cases up |
| (Verilator)    | compared on every port in    | scheduler revision,           |       | 34 of  | to 2 s each,      |
|                | every cycle: the 16 directed | synthesized by its layout     |       | 34     | random 39 s       |
|                | cases of ``test-sched`` and  | run, 33,085 cells             |       |        | (252,870 cycles)  |
|                | random with 100 batches      |                               |       |        | and 100 s         |
|                |                              |                               |       |        | (440,507 cycles), |
|                |                              |                               |       |        | after a 2.7 min   |
|                |                              |                               |       |        | build at ``-O0``  |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_mbist_tb with RTL         | kd_mbist_ctrl of the          | 1, 2  | PASS,  | up to 9 s each    |
| (Verilator)    | collars: marchc (41,005      | scheduler revision with       |       | 20 of  | (repair) after a  |
|                | cycles), repair, regs,       | memory select and the         |       | 20     | 16.5 min build    |
|                | memsel, memsel_sched,        | scheduler ports, synthesized  |       |        |                   |
|                | memsel_repair, sched_ready,  | by its layout run, 16,538     |       |        |                   |
|                | sched_end, sched_own,        | cells                         |       |        |                   |
|                | sched_collide                |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_fuse with the eFuse       | kd_fuse_ctrl of the scheduler | 1, 2  | PASS,  | under 2 s each    |
| (Verilator)    | model: boot_apply, boot_crc, | revision, synthesized by its  |       | 18 of  | after a 3 min     |
|                | lifecycle, program, lc_lock, | layout run, 7,006 cells       |       | 18     | build             |
|                | lc_lock_fail, regs,          |                               |       |        |                   |
|                | prog_block, prog_block_crc   |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_regbus, its one        | kd_regbus of the scheduler    | 1, 2  | PASS,  | under 1 s each    |
| (Verilator)    | sequence (power-on lock,     | revision, synthesized by its  |       | 2 of 2 | after a 1 min     |
|                | wait states, errors,         | layout run, 823 cells         |       |        | build             |
|                | traffic, round robin,        |                               |       |        |                   |
|                | interrupts, BIST status,     |                               |       |        |                   |
|                | lock and reset, APB reset),  |                               |       |        |                   |
|                | with kd_glb_regs and the APB |                               |       |        |                   |
|                | slave in RTL                 |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_regbus, the same       | kd_glb_regs of the scheduler  | 1, 2  | PASS,  | 1 s each after a  |
| (Verilator)    | sequence, with kd_regbus and | revision, synthesized by its  |       | 2 of 2 | 2 min build       |
|                | the APB slave in RTL         | layout run, 393 cells         |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | tb_kd_net_hub: regs, fetch,  | kd_net_hub of the scheduler   | 1, 2  | PASS,  | up to 18 s each   |
| (Verilator)    | order, mask, error, format,  | revision with the root's      |       | 24 of  | (rsp_len_wrap,    |
|                | lock, sink, rsp_bad_count,   | third source and the sink's   |       | 24     | 1,048,638 cycles) |
|                | rsp_len_wrap, reset, perf    | tap, synthesized by its       |       |        |                   |
|                |                              | layout run (the layout itself |       |        |                   |
|                |                              | is in section 7.2)            |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+
| ``gls-units``  | kd_ict_tb: thesis, regs,     | kd_ict of the scheduler       | 1, 2  | PASS,  | up to 5 s each    |
| (Verilator)    | directed, spare, unrep,      | revision with the scheduler   |       | 26 of  |                   |
|                | toomany, abort, reset,       | port, from the synthesis step |       | 26     |                   |
|                | reset_first, random and perf | of the layout flow alone,     |       |        |                   |
|                | with 20 cases each,          | 43,450 cells                  |       |        |                   |
|                | sched_port, sched_own        |                               |       |        |                   |
+----------------+------------------------------+-------------------------------+-------+--------+-------------------+

.. list-table:: Gate-level runs of the closure revision
   :header-rows: 1

   * - Target
     - Test
     - Netlist
     - Seeds
     - Result
   * - ``gls-units`` (Verilator)
     - tb_kd_scan_ep, every case of the uncompressed bench, and
       tb_kd_scan_ep_lbist, its ten cases with ``+quick=1``
     - kd_scan_ep of the closure revision, with the parser rewritten to
       return once, synthesized by its layout run
     - 1, 2
     - PASS, 22 of 22
   * - ``gls-units`` (Verilator)
     - kd_mbist_tb, layout build: marchc, march_a, march_y, march_col,
       march_col_runs, repair, final_pass, spare_joint, unrep_joint,
       clear_soft_retire, verdict_late, lock, regs, reset, random, memsel,
       memsel_sched, memsel_repair, memsel_zero, sched_end, sched_own,
       sched_collide, full_depth, odd_depth
     - kd_mem_collar 4,096×72 with the analyser finish fix as collar 1,
       from the synthesis step of the layout flow alone, 28,578 cells
     - 1, 2
     - PASS, 48 of 48, every case ending in the same cycle as with the RTL
       collar, up to 166 s (full_depth, 983,910 cycles) after a 19 min build
   * - ``gls-units`` (Verilator)
     - the same cases
     - kd_mem_collar 16,384×144 with the fix as collar 5, from the
       synthesis step alone, 34,170 cells
     - 1, 2
     - PASS, 48 of 48, every case ending in the same cycle as with the RTL
       collar, up to 106 s after a 16 min build

The collar netlists were synthesized in a build folder of their own by the
layout flow's ``synth`` target with the configuration of ``make pnr``. A
second synthesis of the 4,096×72 collar from a copy of the sources at
another path gave the same netlist once the source paths written into it
were removed. The 4,096×72 run was made once more on a copy of its netlist
in which the XOR2 cell that compares bit 5 of the read data had been
changed to AND2: 40 of the 48 runs failed, marchc at cycle 41,091 (log
entry 8 at address 0, expected 5). A second copy, in which the OAI21 cell
that gates the analyser's finish pulse with the mode had been changed to an
inverter of the pulse alone, behaves as the collar did before the fix. It
passed all 48 runs and memsel_zero on seeds 201 to 240, because no case of
the March unit bench reads the analyser's done bit after a March pass.
Neither changed netlist is kept.

The scheduler bench was also run once on a copy of the kd_bist_sched netlist
in which one AND2 cell of the LOAD adder had been changed to OR2, to show
that its comparison sees the netlist. ``basic`` failed at cycle 2,071
(``o_ict_start_valid`` 0, model 1), ``meet`` passed, and ``random`` was stopped
after 335 s with no result. The changed netlist is not kept.

The gate-level runs of this revision use the synthesis netlists of the
layout runs of section 7.4 and of ``make synth`` for kd_top, and are given
in the following table. The unit fuse and processor lists now include the
new fuse cases and ``abort_send`` and ``abort_chunk``. The TAP bench reads
the TAP's state and instruction registers by name, so the kd_tap netlist is
simulated only inside the kd_top netlist, and the bridge's netlist runs
under the TAP bench with the TAP in RTL.

=================  ===================================  =====  ==================
Target             Netlist and tests                    Seeds  Result
=================  ===================================  =====  ==================
``gls-top``        kd_top, ``kd_gls_top``               1      PASS, 56 checks in
                                                               7,891 cycles
``gls-xcheck``     kd_top from X, every control output  1      PASS
                   known after reset
``gls-units``      kd_fuse_ctrl, 14 cases               1, 2   28 of 28 PASS
``gls-units``      kd_proc_top, 7 cases                 1, 2   14 of 14 PASS
``gls-units``      kd_mbist_ctrl, 10 cases              1, 2   20 of 20 PASS
``gls-units``      kd_tap_bridge, tb_kd_tap             1, 2   2 of 2 PASS
``gls-units``      kd_glb_regs, tb_kd_regbus            1, 2   2 of 2 PASS
``gls-units``      kd_ict, 15 cases                     1, 2   30 of 30 PASS
=================  ===================================  =====  ==================

The gate-level runs of the fuse recovery revision use the kd_fuse_ctrl
netlist of the layout run of section 7.5 and the kd_top netlist of its
synthesis, and are given in the following table. The fuse list now includes
``reset_recover``.

=================  ===================================  =====  ==================
Target             Netlist and tests                    Seeds  Result
=================  ===================================  =====  ==================
``gls-top``        kd_top, ``kd_gls_top``               1      PASS, 56 checks in
                                                               7,891 cycles
``gls-xcheck``     kd_top from X, every control output  1      PASS
                   known after reset
``gls-units``      kd_fuse_ctrl, 15 cases               1, 2   30 of 30 PASS
=================  ===================================  =====  ==================

9. Formal Proofs
================

9.1 Proofs
----------

``make formal`` (run by ``make ci``) gave the following on the shared machine
while other builds ran. An undecided or failing proof, and a cover run with a
cover statement not reached, is a FAIL line, and each proof stops at 600 s.
The proofs and their harnesses are described in the formal proofs document.

+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| Proof                                                | Mode  | Depth                | Engine       | Time | Result |
|                                                      |       |                      |              | (s)  |        |
+======================================================+=======+======================+==============+======+========+
| fifo-d1, fifo-d3                                     | prove | induction            | abc pdr      | 1, 1 | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| skid                                                 | prove | induction            | abc pdr      | 1    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| net-router, order and framing (2 of 8 outputs        | prove | k-induction, depth 3 | smtbmc yices | 30   | PASS   |
| selectable, two tracked flits)                       |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| net-router-bound, delivery within 31 cycles, ready   | prove | k-induction, depth 3 | smtbmc yices | 33   | PASS   |
| gaps of one cycle                                    |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| net-router-gap3, delivery within 57 cycles, ready    | prove | k-induction, depth 3 | smtbmc yices | 57   | PASS   |
| gaps of three cycles                                 |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| net-router-cover, shared output, full input and      | cover | 30 cycles            | smtbmc yices | 7    | PASS   |
| output buffers                                       |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| regbus                                               | prove | induction            | abc pdr      | 5    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| regacc (kd_tap and kd_tap_bridge, two free clocks)   | prove | induction            | abc pdr      | 20   | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| rsp-sink                                             | prove | k-induction, depth 3 | smtbmc yices | 1    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| pfetch, burst limit and credit bound at 16 bursts    | prove | k-induction, depth 4 | smtbmc yices | 3    | PASS   |
| and 256 entries                                      |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| pfetch-cover, 16 bursts in flight, credit limit, no  | cover | 24 cycles            | smtbmc yices | 8    | PASS   |
| free entry                                           |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| pfetch-small, the same at 4 bursts and 32 entries    | prove | k-induction, depth 4 | smtbmc yices | 2    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| pfetch-small-cover, every entry written and unread   | cover | 45 cycles            | smtbmc yices | 14   | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| collar-repair                                        | prove | induction            | abc pdr      | 1    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| ict-clear (kd_ict at package sizes)                  | prove | induction            | abc pdr      | 12   | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| sched-pkt, the scheduler packet builder's start      | prove | induction            | smtbmc yices | 1    | PASS   |
| offer                                                |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| sched-sum, load sum bound at 16 jobs                 | prove | induction            | smtbmc yices | 76   | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| sched-sum-small, the same at 4 jobs                  | prove | induction            | smtbmc yices | 3    | PASS   |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+
| sched-budget, fit at every start and LOAD as the sum | prove | induction            | smtbmc yices | 10   | PASS   |
| of charged weights, 4 jobs                           |       |                      |              |      |        |
+------------------------------------------------------+-------+----------------------+--------------+------+--------+

The reduced fetch sizes are the parameters ``MAX_OUTSTANDING`` and
``BUFFER_DEPTH`` of ``kd_pfetch``, whose defaults are the shipped 16 bursts and
256 entries (section 10.4).

The four scheduler rows come from a run of all 20 proofs on the scheduler
revision, which passed every proof in 6 minutes 24 seconds. The budget proof
runs at 4 jobs on the scheduler's register, job and admission blocks, with
the packet builder's guarantees and the load sum bound (at 16 jobs too)
proved on their own (formal proofs document, section 2.6).

9.2 Equivalence Checks
----------------------

``make equiv-mbist`` (outside CI) proved the March controller, split into
``kd_mbist_ctrl`` with its register, verdict, fail log and read-back blocks,
equal to its single-module form at the commit before the split. A miter of
the two flattened designs goes to ABC ``dprove``, whose induction closed it in
45 s (formal proofs document, section 4.1). The controller has since gained
the scheduler's ports and MEM_SEL. The target now places it in a formal
wrapper that holds the scheduler inputs idle and keeps the register bus off
MEM_SEL. A lemma on the acknowledge mask of the verdict block is proved on
the wrapper by ABC ``pdr`` and assumed in the miter, where ``scorr -c`` reduced
the output to a constant. The whole target passed in 451 s on the loaded
shared machine, and it found each of two differences planted in the
scheduler logic in frame 1 or 2. MEM_SEL values other than all ones and
scheduled runs are left to ``test-mbist`` and ``test-sched-top``.

``make equiv-ep-parse`` (outside CI) proves the endpoint parser
``kd_scan_ep_parse`` equal to its form before its kind functions were
rewritten to return once, in the same way. ABC ``dprove`` closed the miter of
449 flops in 3 s, and found the difference in frame 2 or 3 for each of two
deliberate faults in the new functions (formal proofs document, section
4.2). Every result measured on the endpoint RTL before the rewrite therefore
holds for the rewritten parser. The gate netlist is not the same (section 6.1), so
the layout and gate-level figures of kd_scan_ep with logic BIST belong to
the netlist before the rewrite.

10. Known Issues
================

The README lists each known issue in one line. This section gives the
detail that each one needs.

10.1 Collar Analyser Finish
---------------------------

This issue is closed. The empty-mask case of the March unit bench
(``memsel_zero``) found the analyser done bit (RB_STATUS bit 1) of collar 0
changed across a scheduled run with an empty mask, which does not reach the
collar. The bit came from the March-mode run before it, because the collar
gave its analyser the finish pulse in every mode, where the collar section of
the March specification gives it only outside March mode. The verdict was
ready about 30 cycles after that run's done, and the bench read collar 0
first, before it was ready. The collar now gives the finish pulse only
outside March mode. On the current code, the March unit bench built without
coverage (``make test-mbist`` with ``MBIST_TESTS`` set to ``memsel_zero:207``,
``memsel:201``, ``memsel_sched:203`` and ``memsel_repair:205``, and no deep cases)
passed 4 of 4 in 325 CPU-seconds, build included.

10.2 Logic BIST Stop Wait
-------------------------

The stop wait check of ``lbist_stop`` fetches the stop packet and the CAPTURE
behind it back to back, so the CAPTURE waits in the input FIFO and its start
is set by the parser's wait. The check failed at every endpoint with the
bound cut to one cycle (seeds 1 to 3) or by 7 cycles (seed 1). It holds the
general bound of C + 6 cycles only. On seeds 1 to 3 no capture sequence was
running at the stop and the parser waited 6 cycles with C of 3 to 6, so a
wait too long by up to C cycles outside a capture sequence would not be
caught here (a bound cut by 6 cycles still passed on seed 1).

10.3 First Start After Reset
----------------------------

The first start after a functional reset reaches cycle 0 of its segment one
cycle later than a start into an idle endpoint, because the parser holds its
first header for the settle count after reset. The endpoint specification
does not fix the delay from the input port to the parser, so the endpoint
bench places each segment's cycle 0 by its first shift.

10.4 Fetch Proof Size
---------------------

The fetch proof reaches a pattern buffer full of unread beats only at the
reduced size of 32 entries. At the shipped 256 entries that state needs about
280 cycles from reset, beyond the cover search.

10.5 Quadrant Bench Builds
--------------------------

Closed for the scan bench. Its testbench process compiled to one C++
coroutine of 68 MB, because Verilator inlines every test task into the
initial process. One compiler process built it, which took 28 minutes and
10.1 GB at most on the shared machine at ``-O0``, so a CI machine needed
about 10.5 GB free for that build. Each case now starts in an initial
process of its own (``dv/tb/kd_test_case.svh``), so the bench compiles to
one coroutine per case: its coverage build took 507 CPU-seconds with every compile
below 1.1 GB (1,055,620 KB at most), and the suite fell from 2,544 to
1,521 CPU-seconds in the CI runs of section 3.2. The figures below are
those of the single-process bench. The coverage build of the current bench, as CI builds it, took 15
minutes of wall time, 940 CPU-seconds and a peak resident set of 10,039,104
KB (9.6 GiB). With only the logic BIST reset cases and ``long`` in the test
dispatcher the same bench built in 2 minutes and 1.9 GB, so a build per group
of cases is a way out. ``-fno-inline-funcs`` would split it but is refused for
tasks that read module variables.

The quadrant memory bench simulates about 700 cycles a second, and its build
(976 CPU-seconds, per-cycle code at ``-O1``) is three quarters of its suite.
Its 128 collars share 12 model classes, one per geometry, but Verilator
5.052 still writes the clocked code of each collar instance as functions of
its own, about 3 MB of C++ each and 392 of the model's 408 MB. The copies
differ only in names: the temporaries of every inlined function call are
numbered per call site, the sampled values of the concurrent assertions and
the DFG temporaries are named after the instance, and each assertion message
holds the instance path, so the functions are never merged. On eight collars
of one geometry, ``--no-assert`` leaves the C++ at 29 MB against 30 MB, and
``-fno-inline-funcs`` brings it to 13 MB but cannot build the testbench, whose
tasks read module variables. Verilator 5.052 refuses ``no_inline`` for single
functions in a configuration file, and a hierarchical build with the collar
as a ``hier_block`` still inlined the collar into its parent.

A ``no_inline_task`` metacomment in each function of the collar RTL now keeps
those functions out of line. The logic is unchanged, and the synthesized
4,096×72 collar netlist is identical apart from its source-line attributes.
The effect is given in the following table, with the CPU times on a machine
busy with other builds.

+----------------------------------------+------------------+---------------------------------+
| Measure                                | Before           | After                           |
+========================================+==================+=================================+
| C++ of eight collars of one geometry   | 31.1 MB          | 14.2 MB                         |
+----------------------------------------+------------------+---------------------------------+
| Compile of that collar code            | 48 CPU-seconds   | 28 CPU-seconds                  |
+----------------------------------------+------------------+---------------------------------+
| Run of 400,000 cycles on eight collars | 19.8 CPU-seconds | 14.6 CPU-seconds                |
+----------------------------------------+------------------+---------------------------------+
| C++ of the whole bench                 | 408 MB           | 199 MB (169 MB of collar code)  |
+----------------------------------------+------------------+---------------------------------+
| Build of the whole bench               | 976 CPU-seconds  | 955 CPU-seconds, 1.9 GB at most |
+----------------------------------------+------------------+---------------------------------+
| The 13 cases of ``test-mem``           | 229 CPU-seconds  | 227 CPU-seconds                 |
+----------------------------------------+------------------+---------------------------------+
| ``perf-march`` (41,223 cycles)         | 60 CPU-seconds   | 57 CPU-seconds                  |
+----------------------------------------+------------------+---------------------------------+

The whole bench therefore runs no faster. Its largest file is now the
testbench process (10.6 MB at ``-O1``). Each collar still has clocked code of
its own, because its assertion messages hold the instance path and its DFG
temporaries are named per instance. The quadrant full-depth case
``mem_full_depth`` (164,945 cycles, 315 s) runs only in ``make test-mem-full``,
which ``make regress`` runs. The same 16,384×144 geometry runs at full depth in
``make test`` on the March unit bench (``full_depth``).

10.6 Gate-level Runs of kd_top
------------------------------

The kd_top netlist runs use Icarus and the short top-level test ``kd_gls_top``.
The control-path bench holds four kd_top instances and needs Verilator, whose
front end was stopped after 25 minutes on the flat netlist, at 10.6 GB and
before it had written any C++. Its inline pass grows faster than the square
of the cell count in one module (28 s for 10,000 inverters, 175 s for
20,000).

10.7 Router Delivery Bound
--------------------------

The router delivery bound is proved for outputs that hold ready low for at
most one or three cycles in a row. With free stalls the router proof shows
order and at most one delivery of each flit, not delivery itself.

10.8 REGACC Proof and the Lock
------------------------------

The REGACC proof assumes that the lock never clears once set. A lock that
rose in Capture-DR and cleared before Update-DR would let a second access
start while one is in flight. The lock clears only at power-on reset, so this
cannot happen in the block.

10.9 Compressed Abort Bit
-------------------------

The compressed mode's abort error bit, set by a lock abort, cannot be read at
quadrant level, because only power-on reset unlocks and it clears the logs.
The quadrant lock test checks the chain state instead, and the endpoint bench
reads the bit.

10.10 Endpoint Netlist
----------------------

Closed. The kd_scan_ep layout and gate-level runs of the logic BIST
revision used the netlist before the parser's kind functions were rewritten
to return once. The rewritten RTL, proved equal (section 9.2), was laid out
on the closure revision (section 7.2, +697.4 ps WC setup) and its netlist
passes the uncompressed endpoint bench and the logic BIST bench at gate
level (section 8).

10.11 Fail Count Saturation
---------------------------

The saturation of the endpoint's fail count is hit only by the 6-bit build of
the endpoint bench (``fail_sat`` in ``make test-far``), because the shipped
32-bit count needs 2^32 failing bits.

10.12 Waived Mutants
--------------------

Rows M023 and M054 of the mutant table survive and are waived with reasons in
``dv/mutants/waivers.tsv``.

10.13 Repair Record Order
-------------------------

The analyser's repair record depends on the order of the failing reads. The
verdict and the spare count do not.

10.14 Processor Abort
---------------------

On a processor abort or a fetch error, an inline SEND or NSYNC packet in
progress is completed before the processor stops. Only lock withdraws it at
once.

10.15 Interconnect Reference Model
----------------------------------

The interconnect engine's unit reference model was written by its designer.
The whole-quadrant interconnect tests use an independent model.

10.16 Lost March and Interconnect Jobs
--------------------------------------

At quadrant level a March or interconnect job can be lost only with a
timeout of one or two cycles, because an abort ends either run within three
cycles, and its late report comes at most one cycle after the batch end. Its
charge therefore reaches the next batch only for the RUN cycle, which the
quadrant ``lost`` case reaches by placing the RUN write in the report cycle. At
quadrant level a RELEASE write and a longer hold are tested with logic BIST
jobs only. For March and interconnect jobs they are tested at unit level.

10.17 Root Mutant Row M098
--------------------------

Closed. The hub bench's ``sched`` case drives the root's scheduler source
(fetch and network specification, section 6), and kills M098 (the root's
drain after RUN) in 81 CPU-seconds with its light build, against 913 for the
quadrant scheduler bench. M098 is now in the CI subset beside M096, which
stays proved equivalent with the new case too. The sink's tap row M097 is in
the CI subset.

10.18 Mutant Row M091
---------------------

Mutant row M091 is killed only by the packet builder's own assertion
(``a_pending_owned``), not by the scheduler bench's reference model.

10.19 Budget Monitor
--------------------

The quadrant scheduler bench's budget monitor now works from the engines'
ports and the table that the test wrote, independently of the reference
model. A March op bus carrying a WRITE or READ (under the lock too), the
interconnect test drive and each endpoint's shift and capture enables are
charged with the weight of the job whose start the monitor saw at that
engine's port: the March handshake with its memory select, the interconnect
handshake, or the start CONFIG packet at the root's output with the tag of
the READ behind it. The sum is checked against BUDGET in every cycle of
every case, ``refuse_busy`` and ``lock`` included, and ``lock`` reads the
scheduler's own registers. What the ports cannot show is left out: among
several table entries of one kind, target and mask the monitor charges the
lightest, a job stays charged for 5 cycles after its engine's last
activity, and neither a lost job whose engine has gone quiet nor a direct
run is charged. Its sum is therefore a lower bound of what a correct
scheduler holds.

10.20 Scheduler Meetings Without a Case
---------------------------------------

Closed. The meetings that had no directed case (an end report or a table
write with the lock high, a start taken while a stop-on-fail job fails,
several timeouts in one cycle, a logic BIST start while a stop waits,
RELEASE in the cycle of a late report, and a logic BIST last answer in a
timeout or ABORT cycle) each have a unit case (``meet_*`` in ``make
test-sched``) that places its events in the cycle the specification names
and prints each event's cycle, and the quadrant case ``meet`` of ``make
test-sched-top`` reaches the ones the quadrant allows (test plan, sections 5
and 6).

10.21 Long Runs Not Repeated
----------------------------

``make regress`` was not run again with the scheduler or on the closure
revision (section 3.3), and ``sched-top-long`` has not been run.
``perf-sched`` was measured before the scheduler's last RTL fixes. Of the
scheduler's long runs, only ``sched-schedule`` was run on the closure
revision: 10 seeds of 100 batches, every start, end and result equal to the
reference model, 5,480 starts and 6,901 job ends. A run of ``perf-sched``
and ``sched-top-long`` was started and stopped during its build, because it
shared the machine's memory with the CI measurement and a layout.

10.22 Budget Proof Size
-----------------------

The scheduler's budget proof runs at 4 jobs. The sum of the weights is proved
at 16 jobs on its own, and the harness reads the RTL's load sum, eligibility
and request registers by name.

10.23 Logic BIST Stop Time
--------------------------

The scheduler specification (section 5.4) bounds the stop time of a logic
BIST job by ``C + 85 + 24N`` cycles, 1,620 for 32 endpoints and ``C`` =
767. An endpoint's counted answer always comes before its answer to the
stop READ, so the last answer that a job counts is the second last on the
ring, and the unit bench's network model, which places answers at the worst
case of the specification's steps, reaches at most 1,608 cycles. A timeout
of 1,607 ends LOST and one of 1,608 or 1,620 ends TIMED_OUT (``stop_time``
in ``make test-sched``). The bound therefore holds with 12 cycles of slack,
and a design that took up to 12 cycles longer would not be caught there.
A sweep of the ABORT cycle over two segments, in a bench kept outside the
repository (scheduler, hub, four routers and 32 endpoints), gave at most
1,528 cycles in 515 trials.
