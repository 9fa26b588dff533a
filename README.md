# Kinabalu-DFT

Kinabalu-DFT is the in-system test, diagnosis and repair subsystem of one
quadrant of a chiplet accelerator die. One build is instantiated four times
per die, daisy-chained on the package test chain and reachable from the
management controller over APB. The RTL is hand-written SystemVerilog. The
ports and registers are specified in the interface specification
(`doc/interface.rst` and the unit sections under `doc/interface/`), and the
measurements are given in full in the results document (`doc/results.rst`).

## Block diagram

```
            TCK domain                        i_clk domain (384 MHz)
       +-----------------+  REGACC   +---------------------------------------------------+
JTAG ->| TAP, IR, DRs,   |--toggle-->| register bus: APB, TAP and processor masters      |
       | boundary ctrl   |<-toggle---| global registers, interrupts, lock                |
       +-----------------+           |   | block 10                                      |
APB4 ------------------------------->| BIST scheduler, 16 jobs, power budget, stagger    |
                                     |   | starts, ends                                  |
                                     |   |  test processor, 8K x 32 program SRAM         |
                                     |   |    external TAP master, 4 chain ports, sync   |
AXI4 <-------------------------------|   |  pattern fetch, 16 bursts, 256 x 128 buffer   |
                                     |   +> network root ---------> 4 x kd_net_router ---+--> 32 x kd_scan_ep
                                     |   |  response sink <-------- response ring <------+--- (64 chains each)
                                     |   +> 4 x March controller ===== op buses =========+==> 128 x kd_mem_collar
                                     |   |  fuse controller <-> eFuse macro              |    (analyser, repair)
d2d lanes <------------------------->|   +> interconnect engine, A2, 528 lanes, remap    |
                                     +---------------------------------------------------+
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
  left (scheduler specification).

Every unit is in RTL and wired into `kd_top`. No output is held inactive.

## Build and test

The test command is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang, Verible), elaboration (Yosys
`read_slang`, no latch, loop, undriven or multiply driven net), the
SymbiYosys proofs, every test suite, the coverage report and the CI subset
of 38 mutants, and ends with the line `N passed, N failed`. Every suite but
the quadrant memory bench is built with coverage, and those runs count as
the test run. `.ci/run` installs what is missing and runs `make ci`. The
tools are Verilator 5, Yosys with `read_slang`, slang, Verible, Python 3
with NumPy, and OpenOCD.

The runner takes the number of cores from the ones it may run on, so
`taskset` limits it. `SUITE_JOBS`, `MUTANT_JOBS` and `JOBS` override the
suites run side by side, the mutant rows run side by side and the compiler
jobs. `BIG_BUILD_PREFIX` is put before every whole-quadrant bench build, so
a shared machine can hold them to one at a time with a lock (the quadrant
scheduler bench's coverage build, the largest, needs about 3.3 GB). `make ci CI_COVERAGE=0` runs every suite without
coverage. The log gives one line per suite with its wall and CPU time, the
proof results and the whole coverage report, and each suite's output is kept
in `build/logs/`. The runner and the build flags are described in section 3 of the results document.

The main make targets are listed in the following table.

| Target | Runs |
|---|---|
| `lint`, `elab` | Lint and elaboration of the four shipped tops |
| `test` | All suites below, ending with `N passed, N failed` |
| `ctl-test`, `test-proc`, `test-hub`, `test-far`, `test-mbist`, `test-ra`, `test-fuse`, `ict-ci` | Unit testbenches |
| `test-sched` | BIST scheduler unit bench: directed cases and four seeds of 100 random batches. Every output is compared with the reference model in every cycle, and a monitor checks the budget and the start spacing from the engines' ports |
| `test-top-ctl`, `test-scan`, `test-mem`, `test-ict-top`, `test-lock`, `test-sched-top` | Whole-quadrant tests. `test-sched-top` runs a seeded case of each scheduler plan item and compares every job's start, end and result with the reference model (test plan, section 6) |
| `openocd` | OpenOCD over remote_bitbang to four chained quadrants |
| `comp-tables`, `lbist-example` | Checks of the scan compression tables against the specification, and the worked example of the endpoint specification, section 4.6, computed from the document |
| `comp-ci`, `lbist-ci` | Seeded subsets of the compressed-mode and logic BIST endpoint targets |
| `perf-net`, `perf-march` | Network utilization and March C- timing |
| `formal` | SymbiYosys proofs of buffers, router, register bus, REGACC crossing, response sink, fetch, collar repair, the interconnect table clear, the scheduler budget and the fuse port timing (formal proofs document) |
| `mutants-ci` | The CI subset of the planted-bug table: 39 rows, 22 in control logic, every unit |
| `coverage`, `cov-report` | Every suite of `test` built with coverage, then the report, and the report alone on data already made |

The long runs stay outside CI and are listed in the following table.

| Target | Runs |
|---|---|
| `regress` | The full runs whose seeded subsets are in CI, without coverage, in `build/regress`, the endpoint benches at `-O1`: `mutants-regress`, `perf-ict`, `ra-check`, `test-mem-full`, `sched-schedule`, `perf-sched`, `sched-top-long`, `scan-lbist`, `lbist-field`, `perf-lbist`, `perf-comp`, `scan-long`, `test-ep-lbist` on seeds 1 and 2, `lbist-sig`, `lbist-detect`, `lbist-unknown`, `comp-gen`, `comp-detect` and `comp-encode` |
| `mutants` | Every row of the planted-bug table `dv/mutants/mutants.tsv`, six to thirteen per unit |
| `mutants-regress` | M025, M026, M030, M065 to M068, M076 and M077, which each build an endpoint bench of their own, and M057, proved in context |
| `synth`, `synth-sta` | ASAP7 synthesis and slow-corner timing with the crossing report, and the timing of the last netlists again |
| `pnr`, `pnr-report` | ASAP7 layout by the OpenROAD flow, and its figures |
| `gls` | Gate-level simulation of the synthesized netlists (`gls-xcheck`, `gls-top`, `gls-units`) |
| `model` | Murphi models of the REGACC crossing and the root ordering |
| `equiv-mbist`, `equiv-ep-parse` | Sequential equivalence of the March controller and the endpoint parser with their earlier forms |

A mutant is applied to a copy of the RTL and is killed by a failing test or
the cycle watchdog. A survivor counts only if Yosys proves it equivalent
(`equiv_induct`, or ABC `dprove` on a miter of the two designs when that
does not close). A row listed in `dv/mutants/proofs.tsv` is proved instead
in two parts: a SymbiYosys proof that the real design keeps an assumption on
the module's inputs, and ABC `dprove` of the module against the mutant under
that assumption (formal proofs document, section 3).
`dv/mutants/waivers.tsv` lists the waived rows with their reasons.

## Measured results

The current figure of each target is given in the following table with the
make target that measured it and the section of the results document that
gives its detail. The release RTL is that of revision `c5026a5`, the logic
BIST revision is `50a8426`, and the scheduler revision's RTL is that of
`d16fe44`. The scheduler closure revision differs from `d16fe44` in the
collar's analyser finish, the eFuse strobes gated by the reset, and the
scheduler's STOP_TIMEOUT register and clean-up (results document, section
1). The fixes revision differs from the closure revision in state that an
abort left behind in the interconnect engine and the March controller, the
processor's SEND and capture word under an abort, the fuse boot's length
check, NEXT_FREE and void blocks after a failed program command, the fuse
program busy bit, and the TCK crossings of BIST_STATUS and REGACC with their
constraints. The fuse recovery revision, the current code, differs from the
fixes revision in the fuse port, which enters its recovery at every reset, so
a pulse or read that a reset cuts is followed by the default recovery before
the next access.

| Figure | Target | Current figure | RTL | Make target | Results section |
|---|---|---|---|---|---|
| Root output cycles carrying payload, broadcast to 32 endpoints | at least 90% | 99.89% | release, logic BIST, passes on `d16fe44` | `perf-net` | 2 |
| March C- on 32 memories of 4,096×72 | at most 41,060 cycles | 41,003 cycles | release, passes on `d16fe44` | `perf-march` | 2 |
| Interconnect diagnosis, 2,000 seeded cases on 512 lanes | at least 99% exact | 100% exact, no vector bound violation | release | `perf-ict` | 2 |
| Analyser against the NumPy solver, 20,000 maps | no disagreement | 0 on seeds 1 to 3 | release | `ra-check` | 2 |
| A2 on the eleven-net example | the example's 12 vectors and diagnosis | every response equal, diagnosis exact | release | `ict-ci` | 2 |
| Compressed encoding, 1% care bits | at least 99% encode | 1,000 of 1,000 | release, logic BIST | `comp-encode` | 2 |
| Compressed shift rate, 32 endpoints | at least 90% | 97.8% | release, logic BIST | `perf-comp` | 2 |
| Compressed detection, one to three erroneous chains | all flagged, no false fail | 43,744 of 43,744, no false fail | logic BIST | `comp-detect` | 2 |
| Logic BIST segment time, P = 100, L = 1,000 | at most 101,964 cycles | 101,608 cycles | logic BIST | `perf-lbist` | 2 |
| Logic BIST answers of 32 endpoints | within 512 cycles of the last end | 385 cycles | logic BIST | `perf-lbist` | 2 |
| Logic BIST signature and detection | equal to the reference, every unload change detected | equal on seeds 1 to 6, every fault detected on seeds 1 to 4 | logic BIST | `lbist-sig`, `lbist-detect` | 2 |
| Scheduler schedule, 1,000 seeded batches | equal to the reference model | equal, budget and spacing never broken, 5,480 starts and 6,901 ends | closure | `sched-schedule` | 1.3 |
| Scheduler budget proof | proved | proved at 4 jobs, sum bound at 16 | scheduler | `formal` | 9.1 |
| Concurrency, budget 475 of 950 | at most 105,274 cycles | 104,894 cycles | scheduler, before its last fixes | `perf-sched` | 1.3 |
| Quadrant scheduler cases, with the budget monitor charged from the engines' ports | pass, and a budget overrun caught | 18 of 18; the fit compare without job 0's weight (M099, assertions off) fails `release_next` at load 110 of 100 | closure | `test-sched-top` | 1.3, test plan 6.5 |
| Line and branch coverage | at least 90% each | 99.2% and 98.6%, 239 of 239 cover points | fuse recovery | `ci` (`cov-report`) | 3.5, 4.3 |
| Mutants of the CI subset | killed or proved, at most two waived | 39 of 39 (37 killed, 2 proved) | fuse recovery | `mutants-ci` | 1.3, 3.2, 5 |
| Synthesis of kd_top at 2,604 ps | no negative slack | +919.0 ps, 191,634 cells, every crossing bounded or declared | fuse recovery | `synth` | 6.1, 6.2 |
| Synthesis of kd_bist_sched at 2,604 ps | no negative slack | +690.2 ps, 33,470 cells | closure | `synth` (`SYNTH_RUNS=kd_bist_sched:kd_bist_sched:`) | 6.1 |
| Layout at 2,604 ps, WC and BC | routed, no DRC, no negative slack | kd_fuse_ctrl with the fuse recovery passes (+1,143.6/+38.6 ps WC, +1,468.4/+47.0 ps BC). Every unit the fixes changed passes: kd_tap, kd_tap_bridge, kd_glb_regs, kd_mbist_ctrl, kd_proc_top, kd_ict (second run, hold margin 30 ps; the first ended at -3.6 ps BC hold) and kd_mem_collar 4,096×72; the other runs of the table stand | release, logic BIST, scheduler, closure, fixes, fuse recovery | `pnr` | 7.2, 7.4, 7.5 |
| Gate-level simulation | pass | Fuse recovery revision: `gls-top` and `gls-xcheck` on kd_top, and 30 of 30 unit runs on the kd_fuse_ctrl netlist. Fixes revision: 68 of 68 unit runs on the kd_ict, kd_proc_top, kd_mbist_ctrl, kd_tap_bridge and kd_glb_regs netlists; earlier runs 21 of 21 | release, logic BIST, scheduler, closure, fixes, fuse recovery | `gls` | 8 |
| CI time on two cores | under 120 minutes, 100 with headroom | The fuse recovery revision, clean clone on this machine, four cores (`taskset -c 0-3`): 28 minutes 51 seconds, 6,452 CPU-seconds in the suites, 759 passed, 0 failed; a two-core run was not made. The fixes revision, four cores beside a layout: 27 minutes 14 seconds, 6,156 CPU-seconds, 753 passed. `c3c1246` on this machine, two cores: 1 hour 54 minutes, 13,471 CPU-seconds (a miss). `f08481c`, four cores: 1 hour 13 minutes, 12,016 CPU-seconds, about 12,370 with the five mutant rows moved after it, peak 2.6 GB against 10.1 GB | fuse recovery, fixes, `c3c1246`, `f08481c` | `ci` (`.ci/run`) | 3.2, 3.5 |

## Known issues

Each known issue is given in one line with its reason, and the results
document, section 10, gives the detail. The runner reports the test cases
listed in `dv/known_issues.txt` as known failures and does not count them as
failures.

- The `lbist_stop` stop wait check holds only the bound of C + 6 cycles, because the CAPTURE behind the stop packet waits in the input FIFO (10.2).
- The first start after a functional reset is one cycle later than into an idle endpoint, because the parser holds its first header for the settle count (10.3).
- The fetch proof reaches a full pattern buffer only at 32 entries, because at 256 the state is beyond the cover search (10.4).
- The quadrant memory bench runs at about 700 cycles a second, because Verilator writes each collar's clocked code apart, so `mem_full_depth` runs only in `make regress` (10.5).
- kd_top gate-level runs use Icarus and a short top-level test, because Verilator's front end does not finish on the flat netlist (10.6).
- The router delivery bound is proved only for ready gaps of up to one or three cycles, because free stalls allow no bound (10.7).
- The REGACC proof assumes that the lock never clears once set, because the lock clears only at power-on reset (10.8).
- The compressed abort error bit cannot be read at quadrant level, because only power-on reset unlocks and it clears the logs (10.9).
- The fail count saturation is hit only by a 6-bit build of the endpoint bench, because the shipped count needs 2^32 failing bits (10.11).
- Mutant rows M023 and M054 survive and are waived, with the reasons in `dv/mutants/waivers.tsv` (10.12).
- The analyser's repair record depends on the order of the failing reads, although its verdict and spare count do not (10.13).
- A processor abort or fetch error completes an inline SEND or NSYNC in progress, because only lock withdraws it at once (10.14).
- A lock whose cause arrives in the cycle in which a SEND is checked raises the processor's inline request for one cycle before it is withdrawn, because the check sees the lock one cycle late; the root turns a packet under lock into an abort, and no test covers the case.
- The interconnect quadrant bench stops at 1 ns on seeds 2 and 3 with a random initial state, because `a_sum_fits` and `a_vectors_bound` fire before the first reset reaches their units; CI runs seed 1.
- The layout constraints give `i_por_n` and `i_rst_n` i_clk input delays into the TCK reset synchronizers too, which times their assertion as a synchronous path; it is safe, because both synchronizers assert asynchronously, but it is not the asynchronous treatment that TRST has.
- The interconnect engine's unit reference model was written by its designer, so only the quadrant interconnect tests check the engine against an independent model (10.15).
- Lost March and interconnect jobs are reached at quadrant level only with timeouts of one or two cycles, because an abort ends either run within three cycles (10.16).
- Mutant row M091 is killed only by the packet builder's own assertion, not by the bench's reference model (10.18).
- `make regress`, `perf-sched` and `sched-top-long` were not run on this revision, because the layouts and the CI measurement held the machine, so their figures predate it; only `sched-schedule` was run again (10.21).
- The kd_mem_collar 16,384×144 layout was not made again with the analyser finish fix, because the machine's layout time went to the units that this revision changed; its netlist passes at gate level, and the 4,096×72 collar was laid out again (7.4, 8).
- The kd_bist_sched layout predates the STOP_TIMEOUT register, because it was not laid out again; kd_bist_sched was synthesized (+690.2 ps) (7.2).
- The collar gate-level runs cannot see the analyser finish in March mode, because no March unit bench case reads the analyser's done bit after a March pass; the quadrant memory bench checks it in RTL (`mem_march_analyser`) (8).
- The logic BIST stop time of 1,620 cycles is checked only to within 12 cycles, because the last counted answer always comes before the last stop answer, so the unit bench reaches at most 1,608 (10.23).
- The quadrant budget monitor charges the lightest of several table entries of one kind, target and mask, holds a charge 5 cycles after its engine's last activity, and charges no lost job whose engine has gone quiet and no direct run, because the ports do not show more (10.19).
- CI does not yet fit a slow two-core machine with headroom, because the clean-clone run of this machine took 1 hour 54 minutes on two cores and the cuts so far save about 8% of its CPU time (3.5).
- Mutant row M099, the fit compare without job 0's weight, has not been run by the mutant runner, because its build was stopped for memory; the quadrant budget monitor catches it on a copy built with `--no-assert` (test plan, 6.5).
- The scheduler's budget proof runs at 4 jobs, with only the weight sum proved at 16, and its harness reads RTL registers by name (10.22).

## Layout of the repository

The folders of the repository are listed in the following table.

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `rtl/<top>.f` of the four shipped tops |
| `dv/` | Unit testbenches (`dv/unit/`), quadrant testbenches (`dv/tb*`, `dv/tests/`), gate-level simulation (`dv/gls/`), models, reference packages, the compression table generator and GF(2) encoder (`dv/comp/`), mutants |
| `doc/` | Specification, design review, test plan, formal proofs, model report, measured results |
| `syn/` | Synthesis and layout configuration (`syn/pnr/`), constraints and report readers |
| `model/` | Murphi models |
| `sw/` | Register header |
