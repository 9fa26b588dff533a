# Kinabalu-DFT

Kinabalu-DFT is the in-system test, diagnosis and repair subsystem of one
quadrant of a chiplet accelerator die. One build is instantiated four times
per die, daisy-chained on the package test chain and reachable from the
management controller over APB. The RTL is hand-written SystemVerilog. The
ports and registers are specified in `doc/interface.rst` and the unit
sections under `doc/interface/`.

## Block diagram

```
            TCK domain                        i_clk domain (384 MHz)
       +-----------------+  REGACC   +----------------------------------------------+
JTAG ->| TAP, IR, DRs,   |--toggle-->| register bus: APB, TAP and processor masters  |
       | boundary ctrl   |<-toggle---| global registers, interrupts, lock           |
       +-----------------+           |                                              |
APB4 ------------------------------->| test processor, 8K x 32 program SRAM         |
                                     |   external TAP master, 4 chain ports, sync   |
AXI4 <-------------------------------| pattern fetch, 16 bursts, 256 x 128 buffer  |
                                     | network root  ---------> 4 x kd_net_router --+--> 32 x kd_scan_ep
                                     | response sink <--------- response ring <-----+--- (64 chains each)
                                     | 4 x March controller ===== op buses ========+==> 128 x kd_mem_collar
                                     | fuse controller <-> eFuse macro              |    (analyser, repair)
d2d lanes <------------------------->| interconnect engine, A2, 528 lanes, remap   |
                                     +----------------------------------------------+
```

## Features

- IEEE 1149.1 TAP with IDCODE (instance strap), BYPASS, SAMPLE/PRELOAD,
  EXTEST, CLAMP, HIGHZ, REGACC and BIST_STATUS. The TCK crossing neither
  replays nor loses an access across Test-Logic-Reset.
- Register bus with three masters, an APB4 slave with PSTRB, PPROT and
  PSLVERR, interrupts, and a lifecycle lock held in both clock domains.
- Test processor with 8K×32 program memory, four nested loops, an
  eight-deep call stack, 16 error flags, register access, sync pins, an
  external TAP master (TCK = clk/8 to clk/256, programmable TDO sample point)
  and four internal chain ports.
- AXI4 pattern fetch, a packet network with unicast, group and broadcast
  delivery, 32 scan endpoints of up to 64 chains of 1 to 65,535 flops, and a
  response ring.
- Four March controllers over 128 collars with redundancy analysis,
  repair-and-retest, and fuse-backed repair with CRC-32 records.
- A2 interconnect diagnosis over 2 to 512 lanes plus 16 spares, with
  spare-lane remap.
- Scan compression at every endpoint, selected by CONFIG: a 32-bit ring
  generator with 1 to 8 injectors and 0 to 63 warm-up cycles feeding 64
  chains through a phase shifter, and an X-tolerant 64-to-8 XOR compactor
  with a per-pattern chain mask and per-output compare masks. The
  uncompressed mode is unchanged and remains the diagnosis mode.
- Logic BIST at every endpoint for field test in idle slots: the
  compression generator as a pattern generator, a session chain mask, the
  compactor and a 32-bit MISR, P of 1 to 65,535 patterns in one or more
  segments whose signature equals one segment's, a compare with an expected
  signature, and READs held until a segment ends. The network never waits
  for a segment (endpoint specification, section 4).
- Power-budgeted BIST scheduling in register block 10: a table of up to 16
  March, interconnect and logic BIST jobs run as one batch under a power
  budget, with a stagger between starts, barriers, stop on fail, timeouts
  with a stop and a second timeout, charges of lost jobs held across
  batches, and a result, start cycle and end cycle per job. The March
  controllers select their memories (MEM_SEL), the engines take scheduled
  starts by handshake and report every end, and the network root takes the
  scheduler as a third source once the packets requested before RUN have
  left (scheduler specification, `doc/interface/sched.rst`).

Every unit is in RTL and wired into `kd_top`. No output is held inactive.

Release 1.0 is the revision tagged `release-1.0`. Its RTL is that of the
revision "Run every case of the far benches through one make function..."
(c5026a5), called the release RTL below, and the later revisions of the
release changed only this README and the light build of the far and hub
benches for mutant runs. Every run of `make pnr` passed on the release RTL.
The release's main figures are given in the following table with the make
targets that measured them.

| Figure | Result | Make target |
|---|---|---|
| Test command on a clean clone | 518 passed, 4 failed; the four mutant rows that timed out were killed after the build fix (Suite times) | `ci` (`.ci/run`) |
| Layout at 2,604 ps, WC and BC, 14 runs | every run routed, no DRC, no negative slack | `pnr` |
| Synthesis of kd_top at 2,604 ps | +1,379.2 ps | `synth` |
| Root output cycles carrying payload | 99.89% (target 90%) | `perf-net` |
| March C- on 32 memories of 4,096×72 | 41,003 cycles (limit 41,060) | `perf-march` |
| Interconnect diagnosis, 2,000 cases | 100% exact (target 99%) | `perf-ict` |
| Compressed shift rate, 32 endpoints | 97.8% (target 90%) | `perf-comp` |
| Line and branch coverage | 99.0% and 98.0% (target 90%), 189 of 189 cover points | `ci` (`cov-report`) |
| Mutants of the CI subset | 36 of 36 killed or proved (32 in the last CI run, the four endpoint rows in a rerun after the build fix) | `mutants-ci` |

Logic BIST was added after the release. It changes the endpoint
(`rtl/ep`), the endpoint codes and the answer length in the packages, and
the register header. No other RTL file changed, and the package values that
the other units read keep their values, so the synthesis, layout and
gate-level figures of those units, measured on the release RTL, are those
of their RTL in this revision too. They were not measured again. kd_scan_ep
was synthesized, laid out and simulated at gate level again with logic
BIST. The figures of the logic BIST revision are given in the following table.

| Figure | Result | Make target |
|---|---|---|
| Test command on a clean clone | 568 passed, 0 failed, 60 minutes on 8 cores, 264 CPU-minutes, before the CI run was fitted to two cores | `ci` (`.ci/run`) |
| Layout of kd_scan_ep with logic BIST at 2,604 ps, WC and BC | every net routed, no DRC, slacks +711.9 and +61.6 ps (WC), +1,383.7 and +28.1 ps (BC) | `pnr` |
| Logic BIST segment time, 32 endpoints, P = 100, L = 1,000 | 101,608 cycles (limit 101,964), 32 answers 385 cycles after the last end (limit 512) | `perf-lbist` |
| Logic BIST detection, 1,000 single capture faults | every fault that changes the compacted unload changes the signature, seeds 1 to 4 | `lbist-detect` |
| Line and branch coverage, before the scheduler | 99.0% and 98.0% (target 90%), `rtl/ep` 100.0% and 98.8%, 209 of 209 cover points | `ci` (`cov-report`) |
| Mutants of the CI subset, before the scheduler | 40 of 40 killed or proved (38 killed, 2 proved); every one of the 13 logic BIST rows killed in its own run | `mutants-ci`, `mutants` |

Power-budgeted BIST scheduling followed. It adds `rtl/sched` and changes
the network root and response sink (`rtl/net`), the March controller, the
interconnect engine, the fuse controller, the register bus, the global
registers and `kd_top`. kd_top, kd_bist_sched and every changed unit were
synthesized and laid out again, and
the netlists of kd_bist_sched and the changed units were simulated at gate
level (Layout, Gate-level simulation). The scheduler's figures and those of
this revision are given in the following table.

| Figure | Result | Make target |
|---|---|---|
| Test command on a clean clone, four cores (`taskset -c 0-3`), this revision's code | 693 passed, 0 failed, in 26 minutes 59 s | `ci` (`.ci/run`) |
| Test command on a clean clone, two cores (`taskset -c 0,1`), revision `d16fe44` | 690 passed, 3 failed, in 55 minutes 56 s and 108.6 CPU-minutes (limit 100 minutes); the three were mutant rows whose lines had moved, killed after the next commit moved them (Suite times) | `ci` (`.ci/run`) |
| Line and branch coverage, every suite but the memory bench | 98.9% of lines (1,280 of 1,294), 98.2% of branches (1,685 of 1,716), 239 of 239 cover points, revision `d16fe44` | `ci` (`cov-report`) |
| Mutants of the CI subset | 37 rows, 34 killed or proved in the CI run (M050 and M096 proved), and the three stale rows killed after their lines were moved | `mutants-ci` |
| Layouts of kd_bist_sched and the changed units | 7 of 7 routed, no DRC, no negative slack at WC and BC | `pnr` |
| Schedule, 1,000 seeded batches at unit level (seeds 201 to 210) | every start cycle, end cycle, result and register answer equal to the reference model; 5,531 starts and 6,702 job ends of every result | `sched-schedule` |
| Budget and start spacing, every unit case and batch | the load computed from the engines' ports never above BUDGET, taken starts at least max(3, STAGGER) cycles apart | `test-sched`, `sched-schedule` |
| Budget proof: a job starts only when it fits, LOAD equals the sum of charged weights | proved by induction at 4 jobs, the sum bound at 16 jobs | `formal` (sched-budget, sched-pkt, sched-sum) |
| Synthesis of kd_bist_sched alone at 2,604 ps, slow corner | 33,085 cells, +612.2 ps | `synth` (`SYNTH_RUNS=kd_bist_sched:kd_bist_sched:`) |
| Synthesis of kd_top with the scheduler at 2,604 ps, slow corner | 190,673 cells, +887.6 ps (156,766 cells and +1,379.2 ps before), worst path from the packet builder's answer job register to the load register | `synth` |
| March memory select, direct and scheduled, random masks, unit bench with RTL collars | only the selected memories tested; content, read-back words and repair of the others unchanged | `test-mbist` (memsel, memsel_sched, memsel_repair) |
| Mutants of the scheduler (M087 to M092), the March controller's scheduler port and MEM_SEL (M093 to M095), the root (M096, M098) and the sink's tap (M097) | 10 killed by unit benches, M096 proved equivalent, M098 killed by the quadrant scheduler bench (`config_fetch`, 913 CPU-seconds with its build) | `mutants-ci`, `mutants` |
| Quadrant scheduler cases: a batch run by a processor program, configuration fetched just before RUN, timeouts, refused and busy starts, refusals during a batch, ABORT, lock, each reset alone, memory select, lost charges (logic BIST, and March and interconnect jobs with timeouts of one and two cycles), failed, skipped and aborted engine jobs at STAGGER 1,023, random batches | 14 of 14 pass with the budget monitor at the quadrant's ports in every case, and the suite alone hits 30 of 30 scheduler cover points, this revision (coverage build) | `test-sched-top` |
| Concurrency: four March C- jobs, the interconnect test on 512 lanes and logic BIST on 32 endpoints (64 chains of 1,000, P = 100) | with a budget of 475 of 950, 104,894 cycles (bound 105,274); with 950, 101,625 cycles (bound 101,990) | `perf-sched`, on the quadrant bench before the scheduler's last RTL fixes |

## Build and test

The test command is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang, Verible), elaboration (Yosys
`read_slang`, no latch, loop, undriven or multiply driven net), the
SymbiYosys proofs, every test suite, the coverage report and 37 of the
mutants, and ends with the line `N passed, N failed`. Every suite but the
quadrant memory bench (`test-mem`, `perf-march`) is built with coverage, and
those runs count as the test run. The memory bench is built once, without
coverage, because the March unit bench covers the same RTL. The whole `make
coverage`, which builds it with coverage, found no point that only the
memory bench hits (Measured coverage). The proof results and
the whole coverage report are printed in the log, and each suite's output is
kept in `build/logs/`.

The mutant subset starts first, then the other suites longest first and the
short checks last. The runner takes the number of cores from the ones it
may run on (so `taskset` limits it) and runs four suites side by side on
eight cores and three on two, and two mutant rows at a time on up to four
cores. Most bench builds run two compiler jobs, and the endpoint and fuse
benches take theirs from `JOBS`, which defaults to `nproc` and so also
follows `taskset`. `SUITE_JOBS`, `MUTANT_JOBS` and `JOBS` override the
three. Each
suite's line in the log gives its wall time and the CPU time (user and
system) of all its processes, build included, and the last lines give the
totals. `BIG_BUILD_PREFIX` is put before every whole-quadrant bench build,
so a shared machine can hold them to one at a time with a lock.
`make ci CI_COVERAGE=0` runs every suite without coverage and skips the
report. In the March unit bench every case starts in an initial process of
its own, because Verilator inlines the test tasks into the process that
calls them, and gcc at `-Os` spent over 11 CPU-minutes on the one 18 MB
coroutine that held them all. Its deep build holds only the two cases that
need its collars, and its per-cycle code is compiled at `-O1`. The TAP,
register bus, test processor, fuse and analyser unit benches run for
seconds and are compiled at `-O0`. The TAP, register bus and test processor
benches are verilated without gate wire elimination (`-fno-gate`), which
took 30 of the 34 s that Verilator spent on the processor bench and 37 of
the 41 s on the TAP bench, and gives the same C++ size and the same coverage
points hit. Verilator's run-time library is compiled
once for each set of flags and shared by all benches (`dv/vlt_rtcache.py`,
as Verilator's `OBJCACHE`). A mutant is killed by a
failing test or the cycle watchdog. The make variables of each CI row select
the test that kills it where its suite can select one, and the C++ objects
and precompiled headers that a mutation leaves unchanged are compiled once
per bench and shared by the copies (`dv/mutants/objcache.py`). For that
the cache compiles each source of Verilator's group files on its own, and
mutant builds run without Verilator's DFG pass, whose numbered temporaries
change the model's class headers with most mutations, and without gate wire
elimination, as the TAP and processor benches are. Each row's
line gives its wall time and the CPU time of its build, tests and proofs,
and `MUTANT_SPLIT=1` runs each row's suite a second time in its built copy
to give the tests' part. A survivor counts only if Yosys proves
it equivalent (`equiv_induct`, or ABC `dprove` on a miter of the two designs
when that does not close). A row listed in `dv/mutants/proofs.tsv` is proved
instead in two parts: a SymbiYosys proof that the real design keeps an
assumption on the module's inputs, and ABC `dprove` of the module against
the mutant under that assumption (`doc/formal.rst`, section 3).
`dv/mutants/waivers.tsv` lists the waived rows with their reasons.
Rows are drawn by `dv/mutants/draw_mutants.py`, and the rows of a change to
a unit that already has rows (M093 to M098) only from the lines changed
after the revision given with `--since`.
`.ci/run` installs what is missing and runs it. The tools are Verilator 5,
Yosys with `read_slang`, slang, Verible, Python 3 with NumPy, and OpenOCD.

The main make targets are listed in the following table.

| Target | Runs |
|---|---|
| `lint`, `elab` | Lint and elaboration of the four shipped tops |
| `test` | All suites below, ending with `N passed, N failed` |
| `ctl-test`, `test-proc`, `test-hub`, `test-far`, `test-mbist`, `test-ra`, `test-fuse`, `ict-ci` | Unit testbenches |
| `test-sched`, `sched-schedule` | BIST scheduler unit bench: directed cases and four seeds of 100 random batches, and the schedule target on ten seeds of 100 batches (in `make regress`). Every output is compared with the reference model in every cycle, and a monitor checks the budget and the start spacing from the engines' ports |
| `test-top-ctl`, `test-scan`, `test-mem`, `test-ict-top`, `test-lock` | Whole-quadrant tests |
| `openocd` | OpenOCD over remote_bitbang to four chained quadrants |
| `comp-tables` | Checks of the scan compression tables against the specification, primitivity and encoding rate, also run by `make test` |
| `comp-gen`, `comp-encode`, `comp-detect` | Compressed-mode generator, encoding and detection targets on the endpoint bench; `comp-ci` runs a seeded subset of each in `make test` |
| `perf-comp` | Shift rate of compressed patterns broadcast to 32 endpoints; a shorter case runs in `test-scan` |
| `test-ep-lbist`, `lbist-sig`, `lbist-detect`, `lbist-unknown`, `lbist-ref` | Logic BIST endpoint bench, its signature, detection and unknowns targets, and the reference model on the specification's worked example; `lbist-ci` runs every case on one seed in `make test` |
| `test-sched-top`, `perf-sched`, `sched-top-long` | BIST scheduler on the whole quadrant: a seeded case of each plan item, the concurrency target, and five seeds of 30 random batches; every job's start, end and result is compared with the reference model (test plan, section 6) |
| `lbist-example` | The worked example of the endpoint specification, section 4.6, computed from the document, also run by `make test` |
| `scan-lbist`, `perf-lbist`, `lbist-field` | Logic BIST quadrant tests, the segment and answer time target, and the field-use program on three seeds; short forms run in `test-scan` |
| `mutants` | The planted-bug table `dv/mutants/mutants.tsv`, deliberate test bugs applied to copies of the RTL, six to thirteen per unit |
| `mutants-ci` | Two control and two data rows of every unit, the four compressed-mode rows, the March start handshake row M095, the root row M096 and the sink's tap row M097, less the ten rows of `mutants-regress`: 37 rows, 20 in control logic, every unit; run by `make ci` |
| `mutants-regress` | M025, M026, M030, M065 to M068, M076 and M077, which each build an endpoint bench of their own, and M057, proved in context; run by `make regress` |
| `regress` | The full runs whose seeded subsets are in CI: `mutants-regress`, `perf-ict`, `ra-check`, `test-mem-full`, `sched-schedule`, `perf-sched`, `sched-top-long`, `scan-lbist`, `lbist-field`, `perf-lbist`, `perf-comp`, `scan-long`, `test-ep-lbist` on seeds 1 and 2, `lbist-sig`, `lbist-detect`, `lbist-unknown`, `comp-gen`, `comp-detect` and `comp-encode`, without coverage, in `build/regress`, the endpoint benches at `-O1` |
| `coverage` | All suites of `test` built with coverage, then the coverage report; `make ci` runs it without the memory bench |
| `perf-net`, `perf-march` | Network utilization and March C- timing, also run by `make test` |
| `perf-ict`, `ra-check`, `scan-long` | Long statistical and performance runs, outside CI (seeded subsets of the first two, 200 cases and 1,000 maps, run in `ict-ci` and `test-ra`) |
| `synth` | ASAP7 synthesis and slow-corner timing, outside CI |
| `pnr`, `pnr-report` | ASAP7 layout by the OpenROAD flow, and its figures, outside CI |
| `gls` | Gate-level simulation of the synthesized netlists, outside CI |
| `model` | Murphi models of the REGACC crossing and the root ordering, outside CI |
| `formal` | SymbiYosys proofs of buffers, router, register bus, REGACC crossing, response sink, fetch, collar repair, the interconnect table clear and the scheduler budget (`doc/formal.rst`); run by `make ci` |
| `equiv-mbist` | Sequential equivalence of the March controller, with the scheduler idle and MEM_SEL all ones, with its single-module form (`doc/formal.rst`, section 4.1), outside CI |
| `equiv-ep-parse` | Sequential equivalence of the endpoint parser with its form before the kind functions returned once (`doc/formal.rst`, section 4.2), outside CI |
| `synth-sta` | Timing and crossing report of the last synthesized netlists again, outside CI |

## Coverage

`make coverage` builds every suite of `make test` once with Verilator line
coverage, which also counts both arms of every branch, and `--coverage-user`
for the cover points. It runs them, merges the data files with
`verilator_coverage` into `build/cov/coverage.dat` and checks the result with
`dv/cov/cov_report.py`. The suites print their usual PASS and FAIL lines, so
`make ci` uses this run as the test run and the tests are built only once.
Coverage is switched off in testbench code by `dv/cov/kd_cov.vlt`, and in
the collar RTL of the quadrant scheduler bench by `dv/cov/kd_cov_sched_top.vlt`,
because the March unit bench measures that RTL.
`make cov-report` reads the data files already made, and
`python3 dv/cov/cov_report.py --build build/cov --unhit <suites>` also lists
every point never hit.

The report prints one PASS or FAIL line for the line and for the branch
coverage of every `rtl/` subfolder and of the total, against a target of 90%,
and one line per cover point with its name and hit count. A missing data file,
unit or cover point, a cover point never hit, an unparsed line of the merged
data and an exclusion that matches nothing are failures. Every exclusion is a
line of `dv/cov/exclusions.txt` with its reason. The 17 rules there exclude 17
points, each the default arm of a case statement over a state or select that
names every value the select can take where the case is reached. The OpenOCD session carries no
coverage data because its script starts the simulator with no data-file
argument, and `comp-tables` is a Python check that simulates no RTL.

The cover points are modules in `dv/cov/` bound into the RTL, so no bench
carries coverage code. The one exception is bound into the compressed
endpoint bench, because an unknown value exists only in the core model. They are listed in the following table.

| File | Bound into | Cover points |
|---|---|---|
| `kd_cov_tap.sv` | `kd_tap` | Every instruction and an undefined code, locked and unlocked, at Capture-DR |
| `kd_cov_top.sv` | `kd_top` | Functional reset, power-on reset, TRST and Test-Logic-Reset, each alone during traffic |
| `kd_cov_net.sv` | `kd_net_root` | Every packet type, fetched and inline, and every destination mode inline and every one but `DEST_MASK` fetched (fetch stops at a `DEST_MASK` descriptor) |
| `kd_cov_rsp.sv` | `kd_rsp_sink` | A response packet |
| `kd_cov_ep.sv` | `kd_scan_ep` | Chain count E of 1, 2, 31, 32, 33, 63 and 64, chain length L of 1, 31, 32, 33, 1,000 and 65,535, at the start of a SHIFT; CI of 1 to 8, W of 0 and 63, and the chain mask present and absent at the start of a compressed SHIFT; a change of mode each way |
| `kd_cov_ep_lbist.sv` | `kd_scan_ep` | E of 1 and 64, L of 1 and 65,535 and P of 1 and 65,535 at an accepted start; a start, a continue, an end with and without compare, a stop and a lock abort; each refusal (locked, seed zero, P zero, continue not allowed); a busy SHIFT, CAPTURE and CONFIG; a held READ replaced by a newer one |
| `kd_cov_ep_unknown.sv` | `tb_kd_scan_ep_comp` | Unknown unload bits blocked by the chain mask and masked by M bits, read from the core model's unknown flags |
| `kd_cov_march.sv` | `kd_mbist_ctrl` | Address order by operation by background of every March operation |
| `kd_cov_collar.sv` | `kd_mem_collar` | Read latency 1 to 3 and every depth, width and spare class |
| `kd_cov_collar_repair.sv` | `kd_collar_repair` | A spare row and a spare column retired |
| `kd_cov_ra.sv` | `kd_ra` | No fail, must-repair row, must-repair column, final allocation, unrepairable, table overflow, a spare not free at the start, a repair found with a retired spare |
| `kd_cov_sched.sv` | `kd_top`, in the quadrant scheduler bench | Every result of March, interconnect and logic BIST jobs (skipped included, and error and lost for logic BIST), a refused start, a barrier take, stop on fail, STAGGER of 0 and of its maximum, a charge carried into a batch, a release by a late report and by a write, and ABORT, lock, functional reset, power-on reset, TRST and Test-Logic-Reset in a batch |
| `kd_cov_ict.sv` | `kd_ict` | N of 2 and 512, S of 0 and 16, both dominances, both open levels, a pass, a short under each dominance, an open, a short with an open, an unclassified net, G = 1, too many faults, unrepairable, abort |

### Measured coverage

Two runs give the figures below. The whole `make coverage`, which builds
every suite of `make test` with coverage, the quadrant memory bench
included, ran once on an earlier revision, before the compressed mode (and
before the fetch proof parameters and the router's simulation-only delivery
checks, which change no synthesized logic). The clean-clone `make ci` run of
revision `d16fe44`, whose code is this revision's, builds every suite but the memory bench with coverage, and
includes the compressed mode, logic BIST, the router's delivery checks and
the restructured interconnect table and the BIST scheduler. `openocd`
and `comp-tables` carry no data. Verilator counts one line point per block
of statements, so the counts are blocks rather than source lines. The
figures by unit are given in the following table.

| Unit | Lines, whole `make coverage` | Branches, whole `make coverage` | Lines, `make ci` | Branches, `make ci` |
|---|---|---|---|---|
| `rtl/common` | 95.7% (22 of 23) | 97.1% (33 of 34) | 95.7% (22 of 23) | 97.1% (33 of 34) |
| `rtl/ep` | 100.0% (117 of 117) | 95.5% (149 of 156) | 100.0% (193 of 193) | 100.0% (248 of 248) |
| `rtl/fuse` | 96.3% (130 of 135) | 92.6% (187 of 202) | 96.3% (131 of 136) | 92.6% (187 of 202) |
| `rtl/ict` | 99.2% (117 of 118) | 98.9% (186 of 188) | 99.2% (121 of 122) | 98.9% (188 of 190) |
| `rtl/mbist` | 98.9% (263 of 266) | 99.0% (289 of 292) | 99.3% (278 of 280) | 99.4% (316 of 318) |
| `rtl/net` | 100.0% (107 of 107) | 100.0% (148 of 148) | 100.0% (133 of 133) | 100.0% (190 of 190) |
| `rtl/proc` | 99.4% (169 of 170) | 98.0% (241 of 246) | 99.4% (169 of 170) | 98.0% (241 of 246) |
| `rtl/sched` | not present | not present | 97.5% (155 of 159) | 96.8% (184 of 190) |
| `rtl/regbus` | 100.0% (40 of 40) | 100.0% (58 of 58) | 100.0% (40 of 40) | 100.0% (58 of 58) |
| `rtl/tap` | 100.0% (36 of 36) | 100.0% (40 of 40) | 100.0% (36 of 36) | 100.0% (40 of 40) |
| `rtl/top` | 100.0% (1 of 1) | no branch points | 100.0% (1 of 1) | no branch points |
| Total | 98.9% (1,002 of 1,013) | 97.6% (1,331 of 1,364) | 98.9% (1,280 of 1,294) | 98.2% (1,685 of 1,716) |

The `make ci` run hit every branch point of `rtl/ep`, after the endpoint
parser's kind functions were made to assign a result and return once.
Before, three arms that ended in `return` were left unhit, because
Verilator 5.052 does not count their hits. The parser is proved equal to
its earlier form (Formal proofs).

The memory bench hit no line or branch point that the other suites
missed, because the March unit bench runs the same collar and controller
RTL. The
whole `make coverage` took 35 minutes at `JOBS=4` on the 8-core machine
(86 CPU-minutes), of which the memory bench took 33 minutes with its build.
Built with coverage, the memory bench ran March at about 250 cycles a
second (14,414 cycles in 57 s).

All 239 cover points were hit in the `make ci` run of revision `d16fe44`. Each
is printed by name with its hit count in the report, and the following
table sums them by module or covergroup. The whole `make coverage` run,
made before the compressed mode, hit all 173 points it then had.

| Module or covergroup | Points | Hit | Fewest hits |
|---|---|---|---|
| `kd_cov_collar` | 13 | 13 | 384 |
| `kd_cov_collar_repair` | 2 | 2 | 1 |
| `cg_ep_shift` | 13 | 13 | 8 |
| `cg_ep_comp_shift` | 12 | 12 | 1,429 |
| `kd_cov_ep` | 2 | 2 | 129 |
| `cg_lb_start` | 6 | 6 | 1 |
| `kd_cov_ep_lbist` | 14 | 14 | 1 |
| `kd_cov_ep_unknown` | 2 | 2 | 540 |
| `cg_ict_start` | 8 | 8 | 14 |
| `kd_cov_ict` | 11 | 11 | 1 |
| `cg_march` | 59 | 59 | 2,046 |
| `cg_net_req` | 25 | 25 | 25 |
| `kd_cov_ra` | 8 | 8 | 2 |
| `kd_cov_rsp` | 1 | 1 | 4,085 |
| `kd_cov_sched` | 30 | 30 | 1 |
| `cg_tap_ir` | 29 | 29 | 1 |
| `kd_cov_top` | 4 | 4 | 3 |

## Measured results

The figures below were measured on this repository. Each names the make
target that produced it. The logic BIST rows, and the rows that say so,
were measured on this revision.
The other rows were measured on the release RTL, and the units they
exercise have the same RTL in this revision.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Root output cycles carrying payload, broadcast to 32 endpoints, 64 chains of 1,000 flops, AXI latency 200 ± 50 with random ready | at least 90% | 99.89% (99.32% including the CONFIG packet and first fetch latency), on the release RTL and on this revision | `perf-net` |
| March C- on 32 memories of 4,096×72, start write to done, collar reports included | at most 41,060 cycles | 41,003 cycles to the interrupt | `perf-march` |
| Interconnect diagnosis, 2,000 seeded cases on 512 lanes | at least 99% exact, vectors never above p + K + G | 100% exact, no bound violation | `perf-ict` |
| Analyser against the NumPy exhaustive solver, 20,000 seeded maps, some with retired spares | no disagreement | 0 disagreements on seeds 1, 2 and 3 (1,660 to 1,739 maps with retired spares each) | `ra-check` |
| Longest chain, L = 65,535 | passes | passes, 201,857 cycles on this revision and 200,851 on the release RTL, with every packet, shift and capture in the same cycle in both (phase trace, `+phases`). The 1,006 cycles are the three words that logic BIST adds to each answer, in the two end-of-run READ checks of 16 answers: 2 × 432 cycles of APB reads (48 more RSP_DATA reads at 9 cycles), 2 × 48 cycles of ring transfer, and 2 × 23 cycles by which the bench's PROC_STATUS poll, every 71 cycles, sees the later halt | `scan-long` |
| A2 on the eleven-net example of the boundary-scan controller thesis (section 4.4.2.6), shorts {1,5}, {2,6} and {7,10} | the example's 12 vectors and diagnosis | every drive and response of the 12 vectors as in the example, diagnosis exact | `ict-ci` (`ict-thesis`) |
| OpenOCD over remote_bitbang to four chained quadrants | enumerates four TAPs with their IDCODEs | passes | `openocd` |
| Compressed generator, chain inputs against the reference for every CI of 1 to 8 and W of 0, 1 and 63, every E and L pair of the endpoint bench, seeds 1 and 2 | equal bit for bit | 471,056 shifts of 7,056 SHIFTs equal, on the release RTL and on this revision | `comp-gen` |
| Encoding, CI = 4, W = 8, 64 chains of 1,000, 1% care bits, 1,000 seeded patterns | at least 99% encode, every care bit at its chain position | 1,000 of 1,000 encode; 40 simulated with 25,600 of 25,600 care bits in place (W = 0 gives 646 of 1,000), on the release RTL and on this revision | `comp-encode` |
| Compressed broadcast to 32 endpoints, CI = 4, W = 8, E, M and chain mask, 64 chains of 1,000, AXI latency 200 ± 50 with random ready | every endpoint shifts on at least 90% of the cycles from its first shift to its last | 97.8% at the lowest endpoint, on the release RTL and on this revision | `perf-comp` |
| Logic BIST signature and pins against the reference, every E of 1, 2, 31, 32, 33, 63, 64 with every L of 1, 2, 31, 32, 33, 1,000 at P of 1 to 3, P of 100 and 65,535, one pattern on two chains of 65,535, both capture modes, with and without a session mask, one to three segments | equal bit for bit, split segments equal one segment | equal, seeds 1 to 6 (the chains of 65,535 on seeds 1 to 3) | `lbist-sig` |
| Logic BIST detection, 1,000 seeded single capture faults in unblocked chains | every fault that changes the compacted unload changes the signature | 919 of 919, 910 of 910, 930 of 930 and 921 of 921 on seeds 1 to 4 | `lbist-detect` |
| Logic BIST unknowns only in blocked chains, two opposite draws | same signature, equal to the reference | 60 of 60 on seed 4, and on seeds 1 to 3 before the unknowns were moved into blocked chains below E | `lbist-unknown` |
| Logic BIST time, 32 endpoints started by one broadcast CONFIG, 64 chains of 1,000, P = 100, D = 2 (C = 5) | each segment within (P+1)L + P(C+4) + 64 = 101,964 cycles; 32 answers within 32 x 12 + 128 = 512 cycles of the last end | 101,608 cycles at the worst endpoint, its end taken as its held answer's departure; 385 cycles; seeds 6 to 8 | `perf-lbist` |
| Logic BIST field use, three idle slots on a sync input, a start and two continues by broadcast CONFIG, SHIFTs to the other endpoints | final signatures equal the reference, SHIFT compares correct, the other endpoints shifting in every segment | passes, seeds 6 to 8 | `lbist-field` |
| Detection: every set of one to three erroneous chains in a shift, unknowns blocked or masked with two opposite draws, a single erroneous bit beside them, and the two aliasing cases of the specification | all flagged, no false fail, aliasing cases not flagged as stated | 43,744 of 43,744 sets flagged; no false fail in 304 patterns with unknowns; 296 of 296 single bits flagged; both aliasing cases give no fail (this revision, seeds 1 and 2; the release RTL gave 309 and 291 of 291 with the bench of then) | `comp-detect` |
| Line and branch coverage, every suite but the memory bench | at least 90% each | 98.9% of lines, 98.2% of branches, 239 of 239 cover points hit, this revision's code (`d16fe44`) | `ci` (`cov-report`) |
| Line and branch coverage of `rtl/ep`, the endpoint suites only, after the parser's kind functions were made to return once | at least 90% each | 100.0% of lines (193 of 193), 100.0% of branches (248 of 248), 49 of 49 endpoint cover points, this revision | `test-far`, `comp-ci`, `lbist-ci` with `COVERAGE=1` |
| Line and branch coverage, every suite with the memory bench, before the compressed mode | at least 90% each | 98.9% of lines, 97.6% of branches, 173 of 173 cover points hit | `coverage` |
| SymbiYosys proofs and cover runs | every proof passes, every cover reached | 20 of 20 | `formal` |
| Mutants of the CI subset | killed or proved equivalent, at most two waived | 37 of 37 (35 killed, M050 and M096 proved), three of them in a rerun after their lines were moved (Suite times); the 10 rows moved to `make regress` 10 of 10 (9 killed, M057 proved) before the scheduler; M023 and M054 waived outside the subset | `mutants-ci`, `mutants-regress` |
| Synthesis of kd_top at 2,604 ps, slow corner | no negative slack | +887.6 ps with the BIST scheduler, this revision, its worst path inside the scheduler; +1,379.2 ps on the release RTL and before the scheduler | `synth` |
| Layout at 2,604 ps, WC and BC | every net routed, no DRC, no negative slack | 14 of 14 runs pass on the release RTL, kd_scan_ep with logic BIST, and kd_bist_sched and the six units it changed on this revision | `pnr` |

Synthesis and timing at the ASAP7 slow corner with a 2,604 ps clock (`make
synth`) gave the following. This is timing after synthesis, with ideal
clocks and no wire parasitics. kd_top, kd_ict and kd_scan_ep in the
compressed mode were synthesized on the release RTL, and kd_scan_ep again
with logic BIST. kd_top was synthesized again on this revision, after the
asynchronous inputs below were declared, and gave the same cells, area and
worst slack in 693 s. With the BIST scheduler it was synthesized once more,
in 1,051 s on the shared machine. Its worst path runs from the packet
builder's answer job register (`u_sched.u_pkt.o_ans_done_job`) to the load
register of the admission block (`u_sched.u_admit.o_load`), the path on
which the scheduler's next charges were already moved off the register
decode. The row before it gives the revision without the scheduler. kd_scan_ep was synthesized again after the parser's
kind functions were rewritten to return once (Formal proofs). Its logic is
proved unchanged, but synthesis maps it to another netlist, whose worst
path runs from the `i_ep_id` input to a bit buffer word. The commit before
the rewrite, synthesized again by the same flow, gave the logic BIST row
exactly, so the difference comes from the rewrite. kd_net_router and the
collars were synthesized on the revision in which the data registers lost
their reset, before the compressed mode, and not again since. The columns
before give the revision in which every data register had a synchronous
reset. For kd_scan_ep with logic BIST they give the revision that the logic
BIST work started from, which already sent the 11-word answer, and for the
rewritten kind functions the row above.

| Top | Cells | Area (µm²) | Worst slack (ps) | Cells before | Worst slack before (ps) |
|---|---|---|---|---|---|
| kd_top with the BIST scheduler | 190,673 | 42,938.0 (17,250 in 18 RAM macros) | +887.6 | 156,766 | +1,379.2 |
| kd_top before the scheduler | 156,766 | 38,608.0 (17,250 in 18 RAM macros) | +1,379.2 | 186,647 | +1,352.9 |
| kd_ict | 43,481 | 7,042.3 (1,100 in 4 RAM macros) | +1,392.3 | | |
| kd_scan_ep (compressed mode) | 24,274 | 3,282.4 | +1,237.8 | 23,528 | +1,308.2 |
| kd_scan_ep with logic BIST | 26,415 | 3,610.2 | +1,296.5 | 23,968 | +1,209.6 |
| kd_scan_ep, kind functions returning once | 26,428 | 3,616.1 | +1,217.4 | 26,415 | +1,296.5 |
| kd_net_router | 11,355 | 1,610.3 | +1,528.1 | 12,834 | +1,506.7 |
| kd_mem_collar 4,096×72 | 29,030 | 3,738.5 | +1,247.6 | 29,229 | +1,208.4 |
| kd_mem_collar 16,384×144 | 34,580 | 4,449.5 | +1,166.2 | 34,527 | +1,121.8 |

The paths between i_clk and TCK are bounded by one period of the receiving
clock, without clock latency, and false paths remain only into the first
stage of each synchronizer (interface specification, section 2). OpenSTA
has no `-datapath_only`, so the bound is a `set_max_delay
-ignore_clock_latency` on the clock pair, which also times any crossing
added later. The sync inputs (`i_sync`), the external TAP master's TDO
(`i_xtdo`) and the die-to-die receive lanes (`i_d2d_rx`) come from outside
i_clk, and both constraint files declare them asynchronous into the first
stage of their synchronizers. Until this revision the sync inputs and TDO
were timed as i_clk inputs. `make synth` writes `crossings.rpt` for each
run and fails a run when a synchronizer pattern matches nothing, a crossing
path belongs to no listed section, or a path from an asynchronous input is
still timed. `make synth-sta` repeats the timing and the crossing report on
the last netlists.

The kd_top crossings of this revision are given in the following table. The
first seven rows have the same figures as on the release RTL. On the same
netlist, the constraints of before leave 8 timed paths from `i_sync` and 2
from `i_xtdo` (setup and hold of each bit), which the report fails, and give
the same worst slack of +1,379.2 ps.

| Crossing | Direction | Constraint | Paths or flops | Worst slack (ps) |
|---|---|---|---|---|
| REGACC request word | TCK to i_clk | max 2,604 ps | 49 | +2,445.0 |
| REGACC answer word | i_clk to TCK | max 20,833 ps | 33 | +20,482.9 |
| Instance strap into IDCODE | i_clk to TCK | max 20,833 ps | 2 | +20,224.2 |
| Lock set into the TCK lock copy | i_clk to TCK | max 20,833 ps | 2 | +20,519.9 |
| Request toggle, `u_req_sync` | TCK to i_clk | false into the first stage | 1 | +2,458.3 (first to second stage) |
| Answer toggle, `u_ack_sync` | i_clk to TCK | false into the first stage | 1 | +20,703.8 |
| BIST status, `u_bist_sync` | i_clk to TCK | false into the first stage | 12 | +20,703.8 |
| Die-to-die receive lanes, `u_rx_sync` | pins to i_clk | false into the first stage | 528 | +2,458.3 (first to second stage) |
| Sync inputs, `u_sync_in` | pins to i_clk | false into the first stage | 4 | +2,458.3 (first to second stage) |
| External TAP master TDO, `u_tdo_sync` | pins to i_clk | false into the first stage | 1 | +2,458.3 (first to second stage) |

No layout run has both clocks, so the exceptions between i_clk and TCK are
checked only in the synthesis of kd_top. The sync inputs and TDO are ports
of the kd_proc_top layout. It was laid out on the release RTL with both
timed as i_clk inputs, which checks every path that the new constraints
check and more, so its figures stand, and it was not laid out again. Timing
of its synthesis netlist (`make synth SYNTH_RUNS=kd_proc_top:kd_proc_top:`,
16,868 cells) with the layout constraint file applies both exceptions,
leaves no timed path from the two ports and gives +1,367.7 ps, as the
constraints of before do.

### Layout

`make pnr` runs the OpenROAD flow scripts on ASAP7 from one configuration
(`syn/pnr/config.mk`) and one constraint file (`syn/pnr/kd_pnr.sdc`), with
the top name as a parameter. i_clk is constrained at 2,604 ps and TCK at
20,833 ps. Every port has separate minimum and maximum input or output
delays, resets included. Setup and hold are checked at the slow (WC) and
the fast (BC) corner after routing, with extracted parasitics.
`syn/pnr/read_pnr.py` prints the figures and one PASS or FAIL line per run
and target. `PNR_RUNS` selects runs, and `make pnr-report` reads the reports
of runs already made.

kd_top synthesizes to about 190,000 cells, more than the 40,000 up to which
a block is laid out whole, so it is laid out unit by unit: kd_tap,
kd_apb_slave, kd_tap_bridge, kd_regbus and kd_glb_regs (the TAP with the
register bus and global registers), kd_fuse_ctrl, kd_mbist_ctrl (one March
controller), kd_ict, kd_bist_sched, kd_net_hub, and kd_proc_top with its
program SRAM.
kd_net_router, kd_scan_ep and both collar sizes are laid out whole, and so
is kd_ict at 42,505 cells. Each run
is made with `make pnr PNR_RUNS=<run>:<top>:<parameters>` as listed in
`syn/pnr/pnr.mk`, and `make pnr-report` prints the figures below.

The minimum output delay is a fixed -40 ps on both clocks (the receiving
flop's hold time and the clock skew to it). The first kd_apb_slave and
kd_tap_bridge runs used -5% of the period (-130 ps on i_clk), which asks
every output for 130 ps of hold delay, and both stopped in clock tree
synthesis when hold repair reached the resizer's buffer limit.

The runs that finished are given in the following table. Slacks are in ps.
Every run that finished has every net routed, no router DRC violation and
no negative setup or hold slack at either corner. The RTL column says
whether the run used the release RTL, the logic BIST revision, which
differs from it only in kd_scan_ep, or the RTL of power-budgeted scheduling
(scheduler), which is this revision's. Wall times of the scheduler runs were
taken on the shared machine beside testbench builds and a second layout, so
they are longer than the release runs'. The kd_scan_ep run of this revision was made before the
parser's kind functions were rewritten to return once (Known issues).
kd_net_router was laid out before its simulation-only delivery assertions
were added, which synthesis does not read, so its netlist is that of the
release.

| Run | Cells | Area (µm²) | WC setup | WC hold | BC setup | BC hold | Wall time (s) | RTL |
|---|---|---|---|---|---|---|---|---|
| kd_tap | 1,543 | 199.5 | +5,927.1 | +63.2 | +6,104.1 | +28.5 | 721 | release |
| kd_apb_slave | 577 | 73.7 | +1,218.8 | +79.9 | +1,412.2 | +47.7 | 589 | release |
| kd_tap_bridge | 393 | 61.0 | +1,758.1 | +62.8 | +1,949.4 | +49.1 | 626 | release |
| kd_regbus | 1,321 | 159.0 | +1,276.2 | +48.2 | +1,441.0 | +49.0 | 1,006 | release |
| kd_regbus with block 10 | 1,361 | 161.7 | +1,261.1 | +91.2 | +1,429.3 | +46.3 | 2,390 | scheduler |
| kd_glb_regs | 430 | 55.7 | +1,746.1 | +62.0 | +1,947.1 | +52.7 | 618 | release |
| kd_glb_regs with the scheduler causes | 468 | 60.8 | +1,790.5 | +60.4 | +1,961.7 | +51.5 | 1,672 | scheduler |
| kd_fuse_ctrl | 6,780 | 926.3 | +1,195.0 | +57.9 | +1,654.4 | +48.0 | 2,205 | release |
| kd_fuse_ctrl with the program block | 6,687 | 922.2 | +1,174.1 | +39.5 | +1,657.2 | +49.3 | 2,799 | scheduler |
| kd_proc_top (55% utilization) | 16,961 | 16,386.2 (6 macros) | +1,199.0 | +71.3 | +1,649.3 | +38.9 | 2,122 | release |
| kd_mbist_ctrl (split) | 15,663 | 2,247.1 | +1,259.1 | +52.3 | +1,719.5 | +38.7 | 1,862 | release |
| kd_mbist_ctrl with MEM_SEL and the scheduler port | 16,482 | 2,337.3 | +1,180.7 | +59.2 | +1,391.0 | +43.2 | 2,684 | scheduler |
| kd_net_router | 11,195 | 1,656.7 | +1,222.2 | +47.8 | +1,719.3 | +27.0 | 2,328 | release |
| kd_scan_ep (compressed mode) | 23,734 | 3,351.5 | +699.4 | +60.7 | +1,354.4 | +26.2 | 4,085 | release |
| kd_scan_ep with logic BIST | 25,669 | 3,684.2 | +711.9 | +61.6 | +1,383.7 | +28.1 | 5,178 | logic BIST |
| kd_ict (restructured, 40% utilization) | 42,505 | 7,207.6 (4 macros) | +602.1 | +69.6 | +1,071.0 | +3.0 | 3,598 | release |
| kd_ict with the scheduler port | 43,170 | 7,245.4 (4 macros) | +627.7 | +75.7 | +1,110.8 | +7.5 | 3,432 | scheduler |
| kd_net_hub (30% utilization) | 29,110 | 6,013.3 (8 macros) | +978.9 | +61.3 | +1,293.5 | +23.4 | 3,604 | release |
| kd_net_hub with the scheduler source and the answer tap | 30,213 | 6,145.6 (8 macros) | +961.3 | +66.2 | +1,263.0 | +15.5 | 2,164 | scheduler |
| kd_bist_sched | 30,313 | 4,113.1 | +283.8 | +63.5 | +1,331.0 | +36.2 | 9,914 | scheduler |
| kd_mem_collar 16,384×144 | 33,889 | 4,496.5 | +453.8 | +62.9 | +1,302.3 | +28.3 | 6,994 | release |
| kd_mem_collar 4,096×72 | 27,415 | 3,701.9 | +685.7 | +58.6 | +1,363.4 | +27.8 | 5,193 | release |

`make pnr-report` also gives the peak memory of each run's largest flow
step. kd_bist_sched peaked at 11.2 GB in detailed routing. Its worst
WC setup path, +283.8 ps, ends at an end-cycle register of the job block,
and its BC setup path at the load register. kd_net_hub with the scheduler peaked at 12.7 GB in detailed routing, and its worst setup path at both corners ends at the `o_sch_ready` output. Its first run was stopped by the kernel's out-of-memory killer in detailed routing at 12.5 GB, beside a CI run and a second layout. On the release RTL kd_scan_ep peaked at 9.0 GB, kd_net_hub at 12.3 GB,
kd_ict at 15.5 GB, kd_mem_collar 16,384×144 at 12.3 GB and kd_mem_collar
4,096×72 at 10.8 GB, each in detailed routing. kd_scan_ep with logic BIST
peaked at 9.9 GB, in a run beside several testbench builds, and its worst
WC setup path ends at the fail count register of its logs. The
first kd_mem_collar 16,384×144 run was stopped by the kernel's
out-of-memory killer in the second pass of detailed routing, at 12.3 GB,
while a testbench compile of 7.0 GB shared the machine. The second run,
with the compilers marked as the first to be stopped, finished; its wall
time includes that load. kd_ict's fast-corner hold slack of +3.0 ps is on a
write data pin of its code RAM macro.

kd_proc_top's first run at the default 40% utilization was killed for
memory at 40% of its first detailed-routing pass (10.7 GB) while a CI run
shared the machine. Its die is mostly the program RAM tiles, so it is now
laid out at 55% (`PNR_UTIL_kd_proc_top` in `syn/pnr/pnr.mk`), where its
detailed routing peaked near 10 GB and finished.

The first layouts of kd_ict failed global routing (GRT-0116, total
overflow 5,103, at most 12 horizontal and 21 vertical, at 30%
utilization). A global route of that RTL (the flow's `grt` stage, 176 by
176 µm die) was read for the cause. Every overflowing GCell lay in the top
22 µm of the die, between x = 0 and 88 µm, where the pin placer had put
608 pins (475 of `i_d2d_rx` and 132 of `o_d2d_tx`) with the receive
synchronizers beside them. Hold repair had added 10,297 buffers after clock
tree synthesis, 8,586 of them in that band and 9,174 on the paths from the
`i_d2d_rx` pins to the first synchronizer stage, about 17 a lane. The lanes
were timed as i_clk inputs with a 130 ps minimum input delay, while the
clock reached the synchronizers about 330 ps after the clock pin. 90% of the
nets through the overflowing GCells were these receive nets. The group
table, with 61% of the instances, did not overflow, but it held the densest
wiring of the placement: per-class arrays written at any class index, a key
compared with all 64 entries and reduced in one cycle, and several 64-to-1
read multiplexers per field. The regions are given in the following table.

| Region (µm) | GCells | Overflow | Cells found there | Structure |
|---|---|---|---|---|
| x 0-22, y 154-176 | 453 | 1,132 | hold buffers on `i_d2d_rx`, `u_rx_sync` | 528 receive lanes into `kd_sync`, timed as i_clk inputs |
| x 22-44, y 154-176 | 484 | 1,621 | the same | the same |
| x 44-66, y 154-176 | 408 | 1,483 | the same, `o_d2d_tx` pins | the same |
| x 66-88, y 154-176 | 334 | 867 | the same, `o_d2d_tx` pins | the same |
| rest of the die | | 0 | `u_seq.u_table` | per-class arrays, all-entry compare, wide read multiplexers |

Two changes followed. Both constraint files declare the receive lanes
asynchronous into the first synchronizer stage, which removes the hold
chains. The table keeps each field behind one read port shared by its
passes and the result window, groups the faulty lanes by refining one
response bit per sweep (12 sweeps of one entry a cycle), and keeps member
counts, class sizes and short numbers in one per-class array with one index
a cycle. Each bank of 32 lanes picks its bit before the second pick stage,
and the capture register also assembles the first-set vector. The engine's
results, window reads, vector counts and diagnoses are unchanged. A run
takes `11*(nets+3)` more cycles for the grouping (interconnect
specification, section 7), and the mean run of `perf-ict` rose from 2,151
to 2,271 cycles. The synthesis of kd_ict alone (`make synth
SYNTH_RUNS=kd_ict:kd_ict:`) is given in the following table. The worst
path is `i_lock` to `o_d2d_tx` in both.

| kd_ict | Before | After |
|---|---|---|
| Cells | 57,476 | 43,481 |
| Flops | 8,904 | 7,253 |
| Area (µm², with 1,100 in four RAM macros) | 8,843.1 | 7,042.3 |
| Worst slack (ps) | +1,394.9 | +1,392.3 |
| Worst register-to-register slack (ps) | +1,826.5 | +1,651.4 |

After the changes, kd_ict's global route at 40% utilization ended with no
overflow, and its layout passed (table above).

Every run has figures on the release RTL. kd_scan_ep, kd_bist_sched and
the units that the scheduler changed have figures on this revision too.
kd_ict with the scheduler port peaked at 15.2 GB in detailed routing. The kd_mem_collar 4,096×72 run gave the same cells, area and
slacks as its run on the revision before the release.

### Gate-level simulation

`make gls` simulates netlists from synthesis with the PDK's standard-cell
models and the fakeram models in `dv/gls/`, at zero delay (the specify
blocks of the cells are not used). The RAM models drive X on the read port
in every cycle that follows no read. Verilator builds use the flop models in
`dv/gls/kd_gls_asap7_seq.v` in place of the PDK's sequential cells, whose
UDPs let a flop take a value written at the same clock edge under Verilator.
Icarus simulates the PDK cells correctly and keeps them.

The kd_top netlist runs in Icarus under the top-level test `kd_gls_top`. It
starts from X and reset, reads IDCODE and the Capture-IR value over JTAG,
waits for the fuse lifecycle read to unlock the quadrant and reads ID and
INSTANCE over APB. IRQ_ENABLE is then written over each port and read over
the other, and a processor program is loaded over APB and started. Its
STATUS, registers and register-bus accesses are checked against values
worked out from the specification. A watchdog stops the test at 40,000
cycles.

The control-path bench is not used at gate level. It holds four kd_top
instances and needs Verilator, whose front end was stopped after 25 minutes
on the flat netlist, at 10.6 GB and before it had written any C++. Its
inline pass grows faster than the square of the cell count in one module
(28 s for 10,000 inverters, 175 s for 20,000).

Each target prints one PASS or FAIL line per run and exits nonzero when a
run fails. A run fails on a nonzero simulator exit, a FAIL or ERROR line, a
simulator error or a log with no PASS line, and a missing netlist or a
failed build fails the target. `make gls` runs all three targets and fails
if one of them failed. With no netlist present, each of the three targets
printed its FAIL line and exited nonzero.

The runs made are listed in the following table. Times are
wall-clock on the shared machine while a layout was running.

| Target | Test | Netlist | Seeds | Result | Time, memory |
|---|---|---|---|---|---|
| `gls-xcheck` (Icarus) | From X, every control output known in each of the 8,000 cycles after reset, and the functional reset released | kd_top from `make synth` with the data-path resets taken off, before the March controller split, 169,412 cells | 1 | PASS | 39 min for both runs on a loaded machine |
| `gls-top` (Icarus) | `kd_gls_top`, 56 checks in 7,891 cycles | the same netlist | 1 | PASS | |
| `gls-units` (Verilator) | tb_kd_net_router, router 1, random stalls and throughput | kd_net_router of the release, synthesized by its layout run | 1, 2 | PASS | 0.2 s each after a 33 s build |
| `gls-units` (Verilator) | kd_proc_tb: flow, pc_overflow, chain, net, ext_div8 | kd_proc_top of the release, synthesized by its layout run | 1, 2 | PASS, 10 of 10 | under 0.1 s each after a 2.5 min build |
| `gls-units` (Verilator) | kd_mbist_tb with RTL collars: marchc (41,005 cycles), repair, regs | kd_mbist_ctrl of the release, synthesized by its layout run | 1, 2 | PASS, 6 of 6 | up to 9 s each after a 2.75 min build |
| `gls-units` (Verilator) | tb_kd_scan_ep, every case of the uncompressed bench | kd_scan_ep of the release with the compressed mode, synthesized by its layout run | 1, 2 | PASS | 6 to 7 s each |
| `gls-units` (Verilator) | tb_kd_scan_ep, every case of the uncompressed bench | kd_scan_ep of this revision with logic BIST, synthesized by its layout run | 1, 2 | PASS | 7 to 9 s each |
| `gls-units` (Verilator) | tb_kd_scan_ep_lbist, its ten cases with `+quick=1` (`kd_scan_ep-lbist`) | the same netlist | 1, 2 | PASS, 20 of 20 | up to 2 s each after a 14 min build |
| `gls-units` (Verilator) | kd_ict_tb: thesis, regs, directed, spare, unrep, toomany, abort, reset, reset_first, and random and perf with 20 cases each | kd_ict of the release, restructured, synthesized by its layout run | 1, 2 | PASS, 22 of 22 | up to 13 s each |
| `gls-units` (Verilator) | tb_kd_net_hub: regs, fetch, order, mask, error, format, lock, sink, rsp_bad_count, rsp_len_wrap, reset, perf | kd_net_hub before power-budgeted scheduling, synthesized by its layout run, 24,750 cells | 1, 2 | PASS, 24 of 24 | up to 96 s each (rsp_len_wrap, 1,048,638 cycles) after a 12 min build, 0.8 GB |
| `gls-units` (Verilator) | kd_sched_tb, reference model compared on every port in every cycle: the 16 directed cases of `test-sched` and random with 100 batches | kd_bist_sched of this revision with power-budgeted scheduling, synthesized by its layout run, 33,085 cells | 1, 2 | PASS, 34 of 34 | directed cases up to 2 s each, random 39 s (252,870 cycles) and 100 s (440,507 cycles), after a 2.7 min build at `-O0` |
| `gls-units` (Verilator) | kd_mbist_tb with RTL collars: marchc (41,005 cycles), repair, regs, memsel, memsel_sched, memsel_repair, sched_ready, sched_end, sched_own, sched_collide | kd_mbist_ctrl of this revision with memory select and the scheduler ports, synthesized by its layout run, 16,538 cells | 1, 2 | PASS, 20 of 20 | up to 9 s each (repair) after a 16.5 min build |
| `gls-units` (Verilator) | tb_fuse with the eFuse model: boot_apply, boot_crc, lifecycle, program, lc_lock, lc_lock_fail, regs, prog_block, prog_block_crc | kd_fuse_ctrl of this revision, synthesized by its layout run, 7,006 cells | 1, 2 | PASS, 18 of 18 | under 2 s each after a 3 min build |
| `gls-units` (Verilator) | tb_kd_regbus, its one sequence (power-on lock, wait states, errors, traffic, round robin, interrupts, BIST status, lock and reset, APB reset), with kd_glb_regs and the APB slave in RTL | kd_regbus of this revision, synthesized by its layout run, 823 cells | 1, 2 | PASS, 2 of 2 | under 1 s each after a 1 min build |
| `gls-units` (Verilator) | tb_kd_regbus, the same sequence, with kd_regbus and the APB slave in RTL | kd_glb_regs of this revision, synthesized by its layout run, 393 cells | 1, 2 | PASS, 2 of 2 | 1 s each after a 2 min build |
| `gls-units` (Verilator) | tb_kd_net_hub: regs, fetch, order, mask, error, format, lock, sink, rsp_bad_count, rsp_len_wrap, reset, perf | kd_net_hub of this revision with the root's third source and the sink's tap, synthesized by its layout run (the layout itself is listed under Layout) | 1, 2 | PASS, 24 of 24 | up to 18 s each (rsp_len_wrap, 1,048,638 cycles) |
| `gls-units` (Verilator) | kd_ict_tb: thesis, regs, directed, spare, unrep, toomany, abort, reset, reset_first, random and perf with 20 cases each, sched_port, sched_own | kd_ict of this revision with the scheduler port, from the synthesis step of the layout flow alone, 43,450 cells | 1, 2 | PASS, 26 of 26 | up to 5 s each |

The hub bench ties the scheduler's inputs low, so the root's third source
and the sink's tap are present in the hub netlist but not driven there. The
collar layouts have no `gls-units` run,
because the collar has no bench of its own. The March unit bench keeps its
collars in RTL around the controller netlist.

The unit runs use the synthesis netlist of each layout run (`1_2_yosys.v`),
not the routed one, and start their flops at zero rather than from random
values. The interconnect, hub, scheduler, fuse and register bus benches see
the netlist only at its ports and registers, as they see the RTL. The register
bus bench takes one netlist at a time and keeps the APB slave and the other
of kd_regbus and kd_glb_regs in RTL.

The scheduler bench was also run once on a copy of the kd_bist_sched netlist
in which one AND2 cell of the LOAD adder had been changed to OR2, to show
that its comparison sees the netlist. `basic` failed at cycle 2,071
(`o_ict_start_valid` 0, model 1), `meet` passed, and `random` was stopped
after 335 s with no result. The changed netlist is not kept.

### Formal proofs

`make formal` (`doc/formal.rst`, run by `make ci`) gave the following on two
cores of the shared machine while other builds ran, in 257 CPU-seconds
(624 with yices for every SMT proof). An undecided or failing proof, and a
cover run with a cover statement not reached, is a FAIL line, and each proof
stops at 600 s.

| Proof | Mode | Depth | Engine | CPU (s) | Result |
|---|---|---|---|---|---|
| fifo-d1, fifo-d3 | prove | induction | abc pdr | 1, 2 | PASS |
| skid | prove | induction | abc pdr | 1 | PASS |
| net-router, order and framing (2 of 8 outputs selectable, two tracked flits) | prove | k-induction, depth 3 | smtbmc bitwuzla | 16 | PASS |
| net-router-bound, delivery within 31 cycles, ready gaps of one cycle | prove | k-induction, depth 3 | smtbmc bitwuzla | 15 | PASS |
| net-router-gap3, delivery within 57 cycles, ready gaps of three cycles | prove | k-induction, depth 3 | smtbmc bitwuzla | 14 | PASS |
| net-router-cover, shared output, full input and output buffers | cover | 30 cycles | smtbmc yices | 14 | PASS |
| regbus | prove | induction | abc pdr | 11 | PASS |
| regacc (kd_tap and kd_tap_bridge, two free clocks) | prove | induction | abc pdr | 39 | PASS |
| rsp-sink | prove | k-induction, depth 3 | smtbmc yices | 3 | PASS |
| pfetch, burst limit and credit bound at 16 bursts and 256 entries | prove | k-induction, depth 4 | smtbmc yices | 4 | PASS |
| pfetch-cover, 16 bursts in flight, credit limit, no free entry | cover | 24 cycles | smtbmc yices | 15 | PASS |
| pfetch-small, the same at 4 bursts and 32 entries | prove | k-induction, depth 4 | smtbmc yices | 2 | PASS |
| pfetch-small-cover, every entry written and unread | cover | 45 cycles | smtbmc yices | 32 | PASS |
| collar-repair | prove | induction | abc pdr | 1 | PASS |
| ict-clear (kd_ict at package sizes) | prove | induction | abc pdr | 34 | PASS |
| sched-pkt, the scheduler packet builder's start offer | prove | induction | smtbmc yices | 1 | PASS |
| sched-sum, load sum bound at 16 jobs | prove | induction | smtbmc boolector | 13 | PASS |
| sched-sum-small, the same at 4 jobs | prove | induction | smtbmc boolector | 5 | PASS |
| sched-budget, fit at every start and LOAD as the sum of charged weights, 4 jobs | prove | induction | smtbmc yices | 32 | PASS |

The reduced fetch sizes are the parameters `MAX_OUTSTANDING` and
`BUFFER_DEPTH` of `kd_pfetch`, whose defaults are the shipped 16 bursts and
256 entries. A buffer full of unread beats at the shipped depth needs about
280 cycles from reset, beyond a cover search, so that state is covered at
the reduced sizes.

The budget proof runs at 4 jobs on the scheduler's register, job and
admission blocks, with the packet builder's guarantees and the load sum
bound (at 16 jobs too) proved on their own (`doc/formal.rst`, section 2.6).

`make equiv-mbist` (outside CI) proved the March controller, split into
`kd_mbist_ctrl` with its register, verdict, fail log and read-back blocks,
equal to its single-module form at the commit before the split. A miter of
the two flattened designs goes to ABC `dprove`, whose induction closed it
in 45 s (`doc/formal.rst`, section 4.1). The controller has since gained
the scheduler's ports and MEM_SEL. The target now places it in a formal
wrapper that holds the scheduler inputs idle and keeps the register bus off
MEM_SEL. A lemma on the acknowledge mask of the verdict block is proved on
the wrapper by ABC `pdr` and assumed in the miter, where `scorr -c` reduced
the output to a constant. The whole target passed in 451 s on the loaded
shared machine, and it found each of two differences planted in the
scheduler logic in frame 1 or 2. MEM_SEL values other than all ones and
scheduled runs are left to `test-mbist` and `test-sched-top`.

`make equiv-ep-parse` (outside CI) proves the endpoint parser
`kd_scan_ep_parse` equal to its form before its kind functions were
rewritten to return once, in the same way. ABC `dprove` closed the miter of
449 flops in 3 s, and found the difference in frame 2 or 3 for each of two
deliberate faults in the new functions (`doc/formal.rst`, section 4.2).
Every result measured on the endpoint RTL before the rewrite therefore
holds for this revision. The gate netlist is not the same (Measured
results), so the layout and gate-level figures of kd_scan_ep with
logic BIST belong to the netlist before the rewrite.

### Suite times

The CI run was measured on a fresh clone of revision `d16fe44`, with HOME
set to an empty folder, as `taskset -c 0,1 bash .ci/run` under
`/usr/bin/time -v` on two cores of the shared 8-core machine, while a
layout ran on cores 4 to 7. `BIG_BUILD_PREFIX` held each whole-quadrant
bench build until the machine had 3 GB of free memory, or 10.5 GB for the
scan bench. The scan build waited 50 s for it and the others did not wait.
The run ended after 55 minutes 56 s of wall time (the limit is 100
minutes), with 108.6 CPU-minutes (6,328 s user and 188 s system) and a peak
resident set of 9.6 GiB, in the scan bench build. It printed 690 passed, 3
failed.

The three failures were mutant rows M035, M041 and M046, which reported
their line gone, because the out-of-line metacomments in the collar and
analyser functions had moved the lines of their old text. The next commit
moved them to their new lines, with M038, M047 and M048, whose lines had
also moved, and the six rows were run again on that revision. All six were
killed, in 341 CPU-seconds. The two known failures of
`dv/known_issues.txt` (Known issues) were counted as known.

The suites of the run are given in the following table, as the runner
printed them. Three suites run side by side on two cores, so each wall time
includes the time the suite shared the cores with the others. The CPU time
is that of all the suite's processes, build included.

| Suite | Cases passed | Wall (s) | CPU (s) |
|---|---|---|---|
| `mutants-ci` (no coverage) | 34 of 37 rows (the three stale rows above) and the subset check | 1,210 | 1,217 |
| `test-scan` | 32 of 32 | 2,294 | 1,237 |
| `test-mem` (no coverage) | 13 of 13 | 1,703 | 933 |
| `test-sched-top` | 27 of 27 | 1,212 | 890 |
| `test-mbist` | 37 of 39 (the two known failures) | 474 | 324 |
| `test-ict-top` | 9 of 9 | 271 | 257 |
| `test-top-ctl` | 24 of 24 | 396 | 251 |
| `test-far` | 30 of 30 | 385 | 236 |
| `formal` | 20 of 20 | 229 | 230 |
| `test-lock` | 14 of 14 | 211 | 132 |
| `lbist-ci` | 11 of 11 | 169 | 123 |
| `ict-ci` | 16 of 16 | 179 | 110 |
| `openocd` | 2 of 2 | 147 | 93 |
| `test-sched` | 40 of 40 | 109 | 82 |
| `test-hub` | 24 of 24 | 92 | 65 |
| `ctl-test` | 2 of 2 | 94 | 60 |
| `test-ra` | 3 of 3 | 98 | 60 |
| `perf-march` (no coverage) | 1 of 1 | 86 | 45 |
| `comp-ci` | 4 of 4 | 86 | 42 |
| `test-proc` | 23 of 23 | 60 | 37 |
| `comp-tables` | 6 of 6 | 56 | 35 |
| `test-fuse` | 18 of 18 | 40 | 21 |
| `perf-net` | 1 of 1 | 29 | 21 |
| `elab` | 6 of 6 | 13 | 9 |
| `lint` | 9 of 9 | 8 | 4 |
| `cov-report` | 281 of 281 | 2 | 2 |
| `lbist-example` | 2 of 2 | 0 | 0 |
| Total | 690 of 693 | 3,355 | 6,516 |

Before the CI run was fitted to two cores, a clean-clone run took 264
CPU-minutes. The build changes that brought it down were measured on the
loaded machine, one build at a time, and the main ones are given in the
following table in CPU-seconds. The before figures of the two quadrant
suites come instead from a two-core CI run of an earlier revision, in which
three suites shared the two cores. Every quadrant bench of the table keeps
every case it ran before.

| Build or run | Before | After |
|---|---|---|
| March unit bench build with coverage, one initial process per case | 2,796 | 386 |
| Endpoint bench build with coverage, `-O0` in place of `-O1` | 349 | 56 |
| `test-top-ctl`, one build, the cases run one process each | 787 | 356 |
| `test-ict-top`, the same | 969 | 271 |
| `test-proc`, `ctl-test`, `test-ra`, `test-fuse` builds at `-O0` | 725 | 315 |
| The 30 older rows of the mutant subset, one killing test per row and shared objects | 1,819 | 1,510 |

The mutant subset and the proofs were measured again on this revision, each
alone on two cores (`taskset -c 4,5`) of the loaded machine, and are given
in the following table in CPU-seconds. The mutant figures are the sums of
the rows' own figures, two rows at a time. In the first run the kernel
stopped the builds of M042 and M087 for want of memory, so the before figure
counts little for either. M042 was reported not built, and M087 was counted
killed by the scheduler bench's FAIL line for its own failed build, which
the runner now takes as no kill. Every other row was killed or proved
equivalent in both runs, and all 37 in the second.

| Build or run | Before | After |
|---|---|---|
| The 37 rows of `mutants-ci`, group sources compiled one by one, no DFG or gate pass, seven cheaper killing cases | 2,199 | 1,353 |
| `make formal`, the fastest SMT solver for each proof | 624 | 257 |

`make regress` was last run on the revision that fitted CI to two cores,
before the BIST scheduler, on cores 2 to 7 with `JOBS=3`, one suite at a
time. It ran every suite but `test-mem-full` and the scan bench group
(`scan-lbist`, `lbist-field`, `perf-lbist`, `perf-comp`, `scan-long`),
whose figures are those of the Measured results, and every case passed in
35 minutes of wall time and 40 CPU-minutes, as given in the following
table. It was not run again with the scheduler. Of the scheduler's long
targets, `sched-schedule` and `perf-sched` were run on their own (Measured
results), and `sched-top-long` has not been run.

| Suite | Cases passed | Wall (s) | CPU (s) |
|---|---|---|---|
| `mutants-regress` | 10 of 10 (9 killed, M057 proved) | 848 | 816 |
| `test-ep-lbist` (with the `-O1` build) | 20 of 20 | 523 | 748 |
| `comp-gen` (with the `-O1` build) | 2 of 2 | 337 | 440 |
| `perf-ict` | 1 of 1 | 264 | 262 |
| `ra-check` | 1 of 1 | 76 | 67 |
| `comp-encode` | 3 of 3 | 53 | 53 |
| `lbist-sig`, `lbist-detect`, `lbist-unknown`, `comp-detect` | 8 of 8 | 15 | 15 |

## Known issues

- The empty-mask case of the March unit bench (`memsel_zero`) finds the
  analyser done bit (RB_STATUS bit 1) of collar 0 changed across a
  scheduled run with an empty mask. That run does not reach the collar. The
  bit comes from the March-mode run before it, because the collar gives its
  analyser the finish pulse in every mode, where the collar section of the
  March specification gives it only outside March mode. The verdict is
  ready about 30 cycles after that run's done, and the bench reads collar 0
  first, before it is ready. The fix belongs in the collar, which is left
  unchanged here.
- The stop wait check of `lbist_stop` fetches the stop packet and the
  CAPTURE behind it back to back, so the CAPTURE waits in the input FIFO
  and its start is set by the parser's wait. The check failed at every
  endpoint with the bound cut to one cycle (seeds 1 to 3) or by 7 cycles
  (seed 1). It holds the general bound of C + 6 cycles only. On seeds 1 to
  3 no capture sequence was running at the stop and the parser waited 6
  cycles with C of 3 to 6, so a wait too long by up to C cycles outside a
  capture sequence would not be caught here (a bound cut by 6 cycles still
  passed on seed 1).
- The first start after a functional reset reaches cycle 0 of its segment
  one cycle later than a start into an idle endpoint, because the parser
  holds its first header for the settle count after reset. The endpoint
  specification does not fix the delay from the input port to the parser,
  so the endpoint bench places each segment's cycle 0 by its first shift.
- The quadrant scan bench's testbench process compiles to one C++
  coroutine of 68 MB, because Verilator inlines every test task into the
  initial process. One compiler process builds it, which took 28 minutes
  and 10.1 GB at most on the shared machine at `-O0`, so a CI machine must
  have about 10.5 GB free for that build. The coverage build of the
  current bench, as CI builds it, took 15 minutes of wall time, 940
  CPU-seconds and a peak resident set of 10,039,104 KB (9.6 GiB). With only the logic BIST reset
  cases and `long` in the test dispatcher the same bench built in 2 minutes
  and 1.9 GB, so a build per group of cases is a way out.
  `-fno-inline-funcs` would split it but is refused for tasks that read
  module variables.
- The fetch proof reaches a pattern buffer full of unread beats only at the
  reduced size of 32 entries. At 256 entries that state needs about 280
  cycles from reset, beyond the cover search.
- The quadrant memory bench simulates about 700 cycles a second, and its
  build (976 CPU-seconds, per-cycle code at `-O1`) is three quarters of its
  suite. Its 128 collars share 12 model classes, one per geometry, but
  Verilator 5.052 still writes the clocked code of each collar instance as
  functions of its own, about 3 MB of C++ each and 392 of the model's 408
  MB. The copies differ only in names: the temporaries of every inlined
  function call are numbered per call site, the sampled values of the
  concurrent assertions and the DFG temporaries are named after the
  instance, and each assertion message holds the instance path, so the
  functions are never merged. On eight collars of one geometry,
  `--no-assert` leaves the C++ at 29 MB against 30 MB, and
  `-fno-inline-funcs` brings it to 13 MB but cannot build the testbench,
  whose tasks read module variables. Verilator 5.052 refuses `no_inline` for
  single functions in a configuration file, and a hierarchical build with
  the collar as a `hier_block` still inlined the collar into its parent. A
  `no_inline_task` metacomment in each function of the collar RTL now keeps
  those functions out of line. The logic is unchanged, and the synthesized
  4,096×72 collar netlist is identical apart from its source-line
  attributes. On eight collars of one geometry the C++ fell from 31.1 MB to
  14.2 MB, the compile of the collar code from 48 to 28 CPU-seconds, and a
  run of 400,000 cycles from 19.8 to 14.6 CPU-seconds. On the whole bench
  the C++ fell from 408 MB to 199 MB (169 MB of collar code), but its build
  still took 955 CPU-seconds and 1.9 GB at most, on a machine busy with
  other builds, against 976 CPU-seconds before. Its largest file is now the
  testbench process (10.6 MB at `-O1`). The 13 cases took 227 CPU-seconds
  and `perf-march` 57 (41,223 cycles), against 229 and 60 before, so the
  whole bench runs no faster. Each collar still has clocked code of its own,
  because its assertion messages hold the instance path and its DFG
  temporaries are named per instance. The quadrant full-depth case
  `mem_full_depth` (164,945 cycles, 315 s) runs only in
  `make test-mem-full`, which `make regress` runs. The same 16,384×144 geometry
  runs at full depth in `make test` on the March unit bench (`full_depth`).
- kd_top netlist gate-level runs use Icarus and a short top-level test
  (`kd_gls_top`), because Verilator's front end does not finish on the flat
  netlist.
- The router delivery bound is proved for outputs that hold ready low for
  at most one or three cycles in a row. With free stalls the router proof
  shows order and at most one delivery of each flit, not delivery itself.
- The REGACC proof assumes that the lock never clears once set. A lock that
  rose in Capture-DR and cleared before Update-DR would let a second access
  start while one is in flight. The lock clears only at power-on reset, so
  this cannot happen in the block.
- The compressed mode's abort error bit, set by a lock abort, cannot be read
  at quadrant level, because only power-on reset unlocks and it clears the
  logs. The quadrant lock test checks the chain state instead, and the
  endpoint bench reads the bit.
- The kd_scan_ep layout and gate-level runs used the netlist before the
  parser's kind functions were rewritten to return once. The rewritten RTL
  is proved equal and was synthesized (+1,217.4 ps), but it was not laid out
  or simulated at gate level.
- The saturation of the endpoint's fail count is hit only by the 6-bit
  build of the endpoint bench (`fail_sat` in `make test-far`), because the
  shipped 32-bit count needs 2^32 failing bits.
- Rows M023 and M054 of the mutant table survive and are waived with
  reasons in `dv/mutants/waivers.tsv`.
- The analyser's repair record depends on the order of the failing reads.
  The verdict and the spare count do not.
- On a processor abort or a fetch error, an inline SEND or NSYNC packet in
  progress is completed before the processor stops. Only lock withdraws it at
  once.
- The interconnect engine's unit reference model was written by its
  designer; the whole-quadrant interconnect tests use an independent model.
- At quadrant level a March or interconnect job can be lost only with a
  timeout of one or two cycles, because an abort ends either run within
  three cycles, and its late report comes at most one cycle after the batch
  end. Its charge therefore reaches the next batch only for the RUN cycle,
  which the quadrant `lost` case reaches by placing the RUN write in the
  report cycle. At quadrant level a RELEASE write and a longer hold are
  tested with logic BIST jobs only, and for March and interconnect jobs
  at unit level.
- Mutant row M098 (the root's drain after RUN) can be killed only by the
  quadrant scheduler bench, because the hub bench ties the scheduler inputs
  low, so it runs in `make mutants` and not in the CI subset. The CI
  subset's root row, M096, is proved equivalent, so no CI row tests the
  root's third source. The sink's tap row M097 is in the CI subset.
- Mutant row M091 is killed only by the packet builder's own assertion
  (`a_pending_owned`), not by the scheduler bench's reference model.
- The quadrant scheduler bench's budget monitor charges port activity only
  to jobs that the reference model holds charged, so its over-budget check
  cannot fail while the model keeps LOAD within BUDGET. Only its checks of
  activity with no charged job test the design, and in `refuse_busy` the
  monitor is held off for the whole batch. March operations under the lock
  are not counted, so `lock` would not see a controller that kept running,
  and it checks the model's state rather than the scheduler's registers.
  The monitor must be rewritten to sum the weights of the jobs whose
  engines are active at the ports, independently of the model.
- Seven meetings of the scheduler specification have no directed case:
  an end report or a table write with the lock high, a start taken while a
  stop-on-fail job fails, several timeouts in one cycle, a logic BIST start
  while a stop waits, RELEASE in the cycle of a late report, and a logic
  BIST last answer in a timeout or ABORT cycle.
- `make regress` was not run again with the scheduler, and
  `sched-top-long` has not been run. `perf-sched` was measured before the
  scheduler's last RTL fixes.
- The scheduler's budget proof runs at 4 jobs. The sum of the weights is
  proved at 16 jobs on its own, and the harness reads the RTL's load sum,
  eligibility and request registers by name.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `rtl/<top>.f` of the four shipped tops |
| `dv/` | Unit testbenches (`dv/unit/`), quadrant testbenches (`dv/tb*`, `dv/tests/`), gate-level simulation (`dv/gls/`), models, reference packages, the compression table generator and GF(2) encoder (`dv/comp/`), mutants |
| `doc/` | Specification, design review, test plan, model report |
| `syn/` | Synthesis and layout configuration (`syn/pnr/`), constraints and report readers |
| `model/` | Murphi models |
| `sw/` | Register header |
