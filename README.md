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

Every unit is in RTL and wired into `kd_top`. No output is held inactive.

This is not yet release 1.0. A release also passes `make pnr`, coverage at
its targets and a gate-level run of a top-level test, and none of these has
been completed (see Known issues).

## Build and test

The test command is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang, Verible), elaboration (Yosys
`read_slang`, no latch, loop, undriven or multiply driven net), the
SymbiYosys proofs, every test suite and 32 of the mutants, and ends with the
line `N passed, N failed`. A
mutant is killed by a failing test or the cycle watchdog; a survivor counts
only if Yosys proves it equivalent (`equiv_induct`, or ABC `dprove` on a miter
of the two designs when that does not close), and `dv/mutants/waivers.tsv`
lists the waived rows with their reasons.
`.ci/run` installs what is missing and runs it. The tools are Verilator 5,
Yosys with `read_slang`, slang, Verible, Python 3 with NumPy, and OpenOCD.

The main make targets are listed in the following table.

| Target | Runs |
|---|---|
| `lint`, `elab` | Lint and elaboration of the four shipped tops |
| `test` | All suites below, ending with `N passed, N failed` |
| `ctl-test`, `test-proc`, `test-hub`, `test-far`, `test-mbist`, `test-ra`, `test-fuse`, `ict-ci` | Unit testbenches |
| `test-top-ctl`, `test-scan`, `test-mem`, `test-ict-top`, `test-lock` | Whole-quadrant tests |
| `openocd` | OpenOCD over remote_bitbang to four chained quadrants |
| `mutants` | The planted-bug table `dv/mutants/mutants.tsv`, deliberate test bugs applied to copies of the RTL, eight per unit |
| `mutants-ci` | Two control and two data rows of every unit, 32 in all; run by `make ci` |
| `coverage` | All suites of `test` built with coverage, then the coverage report |
| `perf-net`, `perf-march` | Network utilization and March C- timing, also run by `make test` |
| `perf-ict`, `ra-check`, `scan-long` | Long statistical and performance runs, outside CI (seeded subsets of the first two run in `ict-ci` and `test-ra`) |
| `synth` | ASAP7 synthesis and slow-corner timing, outside CI |
| `pnr`, `pnr-report` | ASAP7 layout by the OpenROAD flow, and its figures, outside CI |
| `gls` | Gate-level simulation of the synthesized netlists, outside CI |
| `model` | Murphi models of the REGACC crossing and the root ordering, outside CI |
| `formal` | SymbiYosys proofs of buffers, router, register bus, REGACC crossing, response sink, fetch and collar repair (`doc/formal.rst`); run by `make ci` |

## Coverage

`make coverage` builds every suite of `make test` once with Verilator line
coverage, which also counts both arms of every branch, and `--coverage-user`
for the cover points. It runs them, merges the data files with
`verilator_coverage` into `build/cov/coverage.dat` and checks the result with
`dv/cov/cov_report.py`. The suites print their usual PASS and FAIL lines, so
`make ci CI_COVERAGE=1` uses this run as the test run and the tests are built
only once. Coverage is switched off in testbench code by `dv/cov/kd_cov.vlt`.

The report prints one PASS or FAIL line for the line and for the branch
coverage of every `rtl/` subfolder and of the total, against a target of 90%,
and one line per cover point with its hit count. A missing data file, unit or
cover point, an unparsed line of the merged data and an exclusion that matches
nothing are failures. Every exclusion is a line of `dv/cov/exclusions.txt`
with its reason. The OpenOCD session carries no coverage data because its
script starts the simulator with no data-file argument.

The cover points are modules in `dv/cov/` bound into the RTL, so no bench
carries coverage code. They are listed in the following table.

| File | Bound into | Cover points |
|---|---|---|
| `kd_cov_tap.sv` | `kd_tap` | Every instruction and an undefined code, locked and unlocked, at Capture-DR |
| `kd_cov_top.sv` | `kd_top` | Functional reset, power-on reset, TRST and Test-Logic-Reset, each alone during traffic |
| `kd_cov_net.sv` | `kd_net_root` | Every packet type and destination mode, fetched and inline |
| `kd_cov_rsp.sv` | `kd_rsp_sink` | A response packet |
| `kd_cov_ep.sv` | `kd_scan_ep_parse` | Chain count E of 1, 2, 31, 32, 33, 63 and 64, chain length L of 1, 31, 32, 33, 1,000 and 65,535, at the start of a SHIFT |
| `kd_cov_march.sv` | `kd_mbist_ctrl` | Address order by operation by background of every March operation |
| `kd_cov_collar.sv` | `kd_mem_collar` | Read latency 1 to 3 and every depth, width and spare class |
| `kd_cov_collar_repair.sv` | `kd_collar_repair` | A spare row and a spare column retired |
| `kd_cov_ra.sv` | `kd_ra` | No fail, must-repair row, must-repair column, final allocation, unrepairable, table overflow, a spare not free at the start |
| `kd_cov_ict.sv` | `kd_ict` | N of 2 and 512, S of 0 and 16, both dominances, a pass, a short under each dominance, an open, a short with an open, an unclassified net, G = 1, too many faults, unrepairable, abort |

Only the control-path unit suite (`ctl-test`) has been run with coverage so
far. It gave 96.0% of lines (72 of 75) and 100% of branches (96 of 96) over
`rtl/tap`, `rtl/regbus` and `rtl/common`, and hit all 29 TAP cover points. The other suites
were not run with coverage, so the total figures, the figures of the other
units and the hit counts of the other cover points are not yet measured, and
`make ci` still runs the suites without coverage by default.

## Measured results

The figures below were measured on this repository. Each names the make
target that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Root output cycles carrying payload, broadcast to 32 endpoints, 64 chains of 1,000 flops, AXI latency 200 ± 50 with random ready | at least 90% | 99.89% (99.32% including the CONFIG packet and first fetch latency) | `perf-net` |
| March C- on 32 memories of 4,096×72, start write to done, collar reports included | at most 41,060 cycles | 41,003 cycles to the interrupt | `perf-march` |
| Interconnect diagnosis, 2,000 seeded cases on 512 lanes | at least 99% exact, vectors never above p + K + G | 100% exact, no bound violation | `perf-ict` |
| Analyser against the NumPy exhaustive solver, 20,000 seeded maps, some with retired spares | no disagreement | 0 disagreements on seeds 1, 2 and 3 (1,660 to 1,739 maps with retired spares each) | `ra-check` |
| Longest chain, L = 65,535 | passes | passes, 200,851 cycles | `scan-long` |

Synthesis and timing at the ASAP7 slow corner with a 2,604 ps clock
(`make synth`) gave the following. This is timing after synthesis, with
ideal clocks and no wire parasitics. kd_top and kd_scan_ep were rerun after
the resets were made synchronous
(`make synth SYNTH_RUNS="kd_top:kd_top: kd_scan_ep:kd_scan_ep:"`). The router
and collar rows are from the RTL before that change and were not rerun. None
of the rows includes the later reset of the data-path registers, the FIFO
storage and the RAM wrappers' read registers, and synthesis has not been
rerun since.

| Top | Cells | Area (µm²) | Worst slack (ps) | RTL |
|---|---|---|---|---|
| kd_top | 165,592 | 39,313.5 (16,700 in RAM macros) | +1,447.7 | synchronous reset |
| kd_scan_ep | 20,974 | 2,855.8 | +1,277.5 | synchronous reset |
| kd_net_router | 11,047 | 1,606.6 | +1,487.8 | before the change |
| kd_mem_collar 4,096×72 | 27,965 | 3,688.0 | +1,114.9 | before the change |
| kd_mem_collar 16,384×144 | 33,393 | 4,395.6 | +1,060.4 | before the change |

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

kd_top synthesizes to about 166,000 cells, more than the 40,000 up to which a
block is laid out whole, so it is laid out unit by unit: kd_tap,
kd_apb_slave, kd_tap_bridge, kd_regbus and kd_glb_regs (the TAP with the
register bus and global registers), kd_fuse_ctrl, kd_mbist_ctrl (one March
controller), kd_ict, kd_net_hub, and kd_proc_top with its program SRAM.
kd_net_router, kd_scan_ep and both collar sizes are laid out whole. The
layout ran on the RTL with synchronous resets, before the data-path
registers gained theirs.

The state of each run is given below. Only one
layout was started, on a machine shared with other builds, and its detailed
routing had not finished. Each run is made with
`make pnr PNR_RUNS=<run>:<top>:<parameters>` as listed in `syn/pnr/pnr.mk`.

| Run | State | Best figure |
|---|---|---|
| kd_net_router | Stopped in the first detailed-routing pass, after 53 minutes | After global route: 1,676 µm², worst setup slack +1,026.0 ps, no setup or hold violation at either corner |
| kd_scan_ep | Not run | |
| kd_tap, kd_apb_slave, kd_tap_bridge, kd_regbus, kd_glb_regs | Not run | |
| kd_fuse_ctrl, kd_mbist_ctrl, kd_ict, kd_net_hub, kd_proc_top | Not run | |
| kd_mem_collar 4,096×72 and 16,384×144 | Not run | |

### Gate-level simulation

`make gls` simulates netlists from synthesis with the PDK's standard-cell
models and the fakeram models in `dv/gls/`. The RAM models drive X on the
read port in every cycle that follows no read. The runs made are listed in
the following table.

| Test | Netlist | Result |
|---|---|---|
| `gls-units`, tb_kd_net_router, seed 1, router 1 | kd_net_router, synthesized by its layout run | PASS |
| `gls-xcheck` in Icarus, seed 1, from X, every control output known in each of the 8,000 cycles after reset and the functional reset released | kd_top from `make synth` | PASS |
| `gls-top`, control-path test `proc_flow` in Verilator | kd_top from `make synth` | Not run, the Verilator build ran out of memory on the shared machine |
| `gls-units` for the other laid-out units | | Not run, no layout |

### Formal proofs

`make formal` (`doc/formal.rst`, run by `make ci`) gave the following on a
lightly loaded machine. An undecided or failing proof is a FAIL line, and
each proof stops at 600 s.

| Proof | Mode | Depth | Engine | Time (s) | Result |
|---|---|---|---|---|---|
| fifo-d1, fifo-d3 | prove | induction | abc pdr | 1, 2 | PASS |
| skid | prove | induction | abc pdr | 1 | PASS |
| net-router (2 of 8 outputs selectable) | bmc | bounded to 12 cycles | abc bmc3 | 4 | PASS |
| regbus | prove | induction | abc pdr | 7 | PASS |
| regacc (kd_tap and kd_tap_bridge, two free clocks) | prove | induction | abc pdr | 38 | PASS |
| rsp-sink | prove | k-induction, depth 3 | smtbmc yices | 2 | PASS |
| pfetch | bmc | bounded to 12 cycles | abc bmc3 | 9 | PASS |
| collar-repair | prove | induction | abc pdr | 1 | PASS |

## Known issues

- The whole-quadrant memory bench simulates about 80 cycles a second. A
  profile puts the cost in the RTL, not in the SRAM models: Verilator writes
  its own copy of the collar code for each of the 128 collars, about 400 MB
  of C++ compiled at `-O0`. The full-depth March of the 16,384×144 memory
  (`mem_full_depth`) therefore runs only in `make test-mem-full`, outside
  CI, and has not been run.
- No layout has finished. The kd_net_router run was stopped in its first
  detailed-routing pass, and the other runs were not started, so timing
  after routing, hold and the router DRC count are not measured for any
  block (see Layout under Measured results).
- The kd_top netlist has not been run under a top-level test (`gls-top`).
- Coverage was measured on the control-path unit suite only. `make ci` does
  not run coverage, and the total figures and the hit counts of most cover
  points are not measured.
- A clean-clone `make ci` took 57 minutes on 8 cores before the formal
  proofs and the new tests were added. Its time with them, four suites side
  by side and the scan bench built at `-O0` was not measured, and the bench
  and mutant speed-ups that would bring it near half an hour are not done.
- The router and fetch proofs are bounded to 12 cycles. In 12 cycles the
  fetch cannot have 16 bursts in flight, so the burst limit is not reached,
  and the router proof shows order and framing but not that every selected
  flit is delivered.
- The REGACC proof assumes that the lock never clears once set. A lock that
  rose in Capture-DR and cleared before Update-DR would let a second access
  start while one is in flight. The lock clears only at power-on reset, so
  this cannot happen in the block.
- Mutant M057 (the reset value of `grouped_r` in the interconnect table)
  survives and is in the CI subset, listed in `dv/known_issues.txt`. Every
  run start clears the table and `grouped_r` before the first entry, so no
  port of the engine sees the reset value, but the proof runs on the table
  alone, which accepts entries without a clear, and ABC finds a difference
  there in nine cycles. The test `reset_first` of the interconnect unit
  bench, run by `ict-ci`, reads the results in the first cycles after each
  reset and passes. M058 is proved equivalent by the
  sequential proof. Rows M023 and M054 are waived with reasons in
  `dv/mutants/waivers.tsv`.
- The synthesis figures of kd_top and kd_scan_ep were measured on the
  synchronous-reset RTL before the 512-word response FIFO, the repair
  changes and the shared link receiver, and those of the router and the
  collars before the change to synchronous reset.
- The analyser's repair record depends on the order of the failing reads.
  The verdict and the spare count do not.
- On a processor abort or a fetch error, an inline SEND or NSYNC packet in
  progress is completed before the processor stops. Only lock withdraws it at
  once.
- The interconnect engine's unit reference model was written by its
  designer; the whole-quadrant interconnect tests use an independent model.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `rtl/<top>.f` of the four shipped tops |
| `dv/` | Unit testbenches (`dv/unit/`), quadrant testbenches (`dv/tb*`, `dv/tests/`), gate-level simulation (`dv/gls/`), models, reference packages, mutants |
| `doc/` | Specification, design review, test plan, model report |
| `syn/` | Synthesis and layout configuration (`syn/pnr/`), constraints and report readers |
| `model/` | Murphi models |
| `sw/` | Register header |
