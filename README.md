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

This is not yet release 1.0. A release also passes `make pnr` and coverage
at its targets, and neither has been completed (see Known issues).

## Build and test

The test command is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang, Verible), elaboration (Yosys
`read_slang`, no latch, loop, undriven or multiply driven net), the
SymbiYosys proofs, every test suite, the coverage report and 32 of the
mutants, and ends with the line `N passed, N failed`. Every suite but the
quadrant memory bench (`test-mem`, `perf-march`) is built with coverage, and
those runs count as the test run. The memory bench runs without coverage in
CI because it simulates about 30 cycles a second with it, against 700
without, and the March unit bench covers the same RTL. The proof results and
the whole coverage report are printed in the log, and each suite's output is
kept in `build/logs/`. The suites start longest first, four side by side.
`make ci CI_COVERAGE=0` runs every suite without coverage and skips the
report. A mutant is killed by a
failing test or the cycle watchdog. The make variables of each CI row select
the test that kills it where its suite can select one, and the C++ objects
that a mutation leaves unchanged are compiled once per bench and shared by
the copies (`dv/mutants/objcache.py`). A survivor counts only if Yosys proves
it equivalent (`equiv_induct`, or ABC `dprove` on a miter of the two designs
when that does not close). A row listed in `dv/mutants/proofs.tsv` is proved
instead in two parts: a SymbiYosys proof that the real design keeps an
assumption on the module's inputs, and ABC `dprove` of the module against
the mutant under that assumption (`doc/formal.rst`, section 3).
`dv/mutants/waivers.tsv` lists the waived rows with their reasons.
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
| `coverage` | All suites of `test` built with coverage, then the coverage report; `make ci` runs it without the memory bench |
| `perf-net`, `perf-march` | Network utilization and March C- timing, also run by `make test` |
| `perf-ict`, `ra-check`, `scan-long` | Long statistical and performance runs, outside CI (seeded subsets of the first two, 200 cases and 1,000 maps, run in `ict-ci` and `test-ra`) |
| `synth` | ASAP7 synthesis and slow-corner timing, outside CI |
| `pnr`, `pnr-report` | ASAP7 layout by the OpenROAD flow, and its figures, outside CI |
| `gls` | Gate-level simulation of the synthesized netlists, outside CI |
| `model` | Murphi models of the REGACC crossing and the root ordering, outside CI |
| `formal` | SymbiYosys proofs of buffers, router, register bus, REGACC crossing, response sink, fetch, collar repair and the interconnect table clear (`doc/formal.rst`); run by `make ci` |

## Coverage

`make coverage` builds every suite of `make test` once with Verilator line
coverage, which also counts both arms of every branch, and `--coverage-user`
for the cover points. It runs them, merges the data files with
`verilator_coverage` into `build/cov/coverage.dat` and checks the result with
`dv/cov/cov_report.py`. The suites print their usual PASS and FAIL lines, so
`make ci` uses this run as the test run and the tests are built only once.
Coverage is switched off in testbench code by `dv/cov/kd_cov.vlt`.
`make cov-report` reads the data files already made, and
`python3 dv/cov/cov_report.py --build build/cov --unhit <suites>` also lists
every point never hit.

The report prints one PASS or FAIL line for the line and for the branch
coverage of every `rtl/` subfolder and of the total, against a target of 90%,
and one line per cover point with its name and hit count. A missing data file,
unit or cover point, a cover point never hit, an unparsed line of the merged
data and an exclusion that matches nothing are failures. Every exclusion is a
line of `dv/cov/exclusions.txt` with its reason. The 16 rules there exclude 16
points, each the default arm of a case statement over a state or select that
names every value the register can take. The OpenOCD session carries no
coverage data because its script starts the simulator with no data-file
argument.

The cover points are modules in `dv/cov/` bound into the RTL, so no bench
carries coverage code. They are listed in the following table.

| File | Bound into | Cover points |
|---|---|---|
| `kd_cov_tap.sv` | `kd_tap` | Every instruction and an undefined code, locked and unlocked, at Capture-DR |
| `kd_cov_top.sv` | `kd_top` | Functional reset, power-on reset, TRST and Test-Logic-Reset, each alone during traffic |
| `kd_cov_net.sv` | `kd_net_root` | Every packet type, fetched and inline, and every destination mode inline and every one but `DEST_MASK` fetched (fetch stops at a `DEST_MASK` descriptor) |
| `kd_cov_rsp.sv` | `kd_rsp_sink` | A response packet |
| `kd_cov_ep.sv` | `kd_scan_ep_parse` | Chain count E of 1, 2, 31, 32, 33, 63 and 64, chain length L of 1, 31, 32, 33, 1,000 and 65,535, at the start of a SHIFT |
| `kd_cov_march.sv` | `kd_mbist_ctrl` | Address order by operation by background of every March operation |
| `kd_cov_collar.sv` | `kd_mem_collar` | Read latency 1 to 3 and every depth, width and spare class |
| `kd_cov_collar_repair.sv` | `kd_collar_repair` | A spare row and a spare column retired |
| `kd_cov_ra.sv` | `kd_ra` | No fail, must-repair row, must-repair column, final allocation, unrepairable, table overflow, a spare not free at the start, a repair found with a retired spare |
| `kd_cov_ict.sv` | `kd_ict` | N of 2 and 512, S of 0 and 16, both dominances, both open levels, a pass, a short under each dominance, an open, a short with an open, an unclassified net, G = 1, too many faults, unrepairable, abort |

### Measured coverage

The figures below come from the data of every suite of `make test` except
`test-mem` and `openocd`. Each suite was run on its own with
`make COVERAGE=1 BUILD=build/cov <suite>`, and the data were merged with
`make cov-report`. The memory bench simulates about 30 cycles a second with
coverage, so its 13 tests had not finished when the figures were taken.
`perf-march`, on the same bench, is included. The report therefore fails on
the missing `test-mem` data files until that suite has run. Verilator counts
one line point per block of statements, so the counts are blocks rather than
source lines. The figures by unit are given in the following table.

| Unit | Lines | Branches |
|---|---|---|
| `rtl/common` | 95.2% (20 of 21) | 97.1% (33 of 34) |
| `rtl/ep` | 100.0% (117 of 117) | 95.5% (149 of 156) |
| `rtl/fuse` | 96.3% (130 of 135) | 92.6% (187 of 202) |
| `rtl/ict` | 99.1% (115 of 116) | 98.9% (184 of 186) |
| `rtl/mbist` | 98.9% (263 of 266) | 99.0% (287 of 290) |
| `rtl/net` | 100.0% (107 of 107) | 100.0% (148 of 148) |
| `rtl/proc` | 99.4% (169 of 170) | 98.0% (241 of 246) |
| `rtl/regbus` | 100.0% (40 of 40) | 100.0% (58 of 58) |
| `rtl/tap` | 100.0% (36 of 36) | 100.0% (40 of 40) |
| `rtl/top` | 100.0% (1 of 1) | no branch points |
| Total | 98.9% (998 of 1,009) | 97.6% (1,327 of 1,360) |

Of the 173 cover points, 171 were hit. Each is printed by name with its hit
count in the report, and the following table sums them by module or
covergroup.

| Module or covergroup | Points | Hit | Fewest hits |
|---|---|---|---|
| `kd_cov_collar` | 13 | 12 | 0 |
| `kd_cov_collar_repair` | 2 | 2 | 1 |
| `cg_ep_shift` | 13 | 13 | 7 |
| `cg_ict_start` | 8 | 8 | 14 |
| `kd_cov_ict` | 11 | 11 | 1 |
| `cg_march` | 59 | 59 | 1,023 |
| `cg_net_req` | 25 | 25 | 18 |
| `kd_cov_ra` | 8 | 8 | 2 |
| `kd_cov_rsp` | 1 | 1 | 2,494 |
| `cg_tap_ir` | 29 | 29 | 1 |
| `kd_cov_top` | 4 | 3 | 0 |

The point that gives `kd_cov_collar` its 0, `kd_cov_collar.c_depth_not_pow2`,
was hit afterwards by case `odd_depth` of `test-mbist`, run on its own with
`make COVERAGE=1 BUILD=build/cov test-mbist MBIST_TESTS= MBIST_DEEP_TESTS=odd_depth:21`
(45,000 hits, all on the 3,000-word collar). The merged report was not rerun
after that case was added.

### Cost of coverage

The build and run time of each suite, with and without coverage, is given in
the following table. The times were taken on the shared 8-core machine with a
load average between 12 and 19. The whole-quadrant suites were not rerun
without coverage.

| Suite | With coverage (s) | Without coverage (s) |
|---|---|---|
| `ctl-test` | 232 | 238 |
| `test-proc` | 216 | 226 |
| `test-fuse` | 99 | 91 |
| `test-ra` | 216 | 258 |
| `test-mbist` (24 cases with, 25 without) | 500 | 371 |
| `test-far` | 125 | 81 |
| `test-hub` | 157 | 205 |
| `ict-ci` | 1,235 | 985 |
| `test-top-ctl` | 798 | not run |
| `test-lock` | 165 | not run |
| `test-ict-top` | 1,118 | not run |
| `test-scan` | 328 | not run |
| `perf-net` (bench already built) | 40 | not run |
| Memory bench build | 1,510 | not run |
| `perf-march` (bench already built) | 1,010 | not run |
| `test-mem` | not finished | not run |

The eight unit suites took 2,780 s with coverage and 2,455 s without it,
about 13% more, with single suites from 23% faster to 54% slower as the load
changed. The memory bench ran `perf-march` at about 30 cycles a second with coverage,
against the 80 a second given under Known issues without it, so that bench
may be up to 2.5 times slower with coverage, but the two were not measured
side by side. A CI that reports coverage must build the suites with it
anyway, and one build with coverage costs less than a test run followed by a
coverage run (2,780 s against 5,235 s for the unit suites), so `make ci`
builds them once with coverage and counts those runs as the tests. Note that
`test-mem` with coverage may not end within the hour that `run_suites.py`
allows a suite until the memory bench is faster.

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

The runs made on this revision are listed in the following table. Times are
wall-clock on the shared machine while a layout was running.

| Target | Test | Netlist | Seeds | Result | Time, memory |
|---|---|---|---|---|---|
| `gls-xcheck` (Icarus) | From X, every control output known in each of the 8,000 cycles after reset, and the functional reset released | kd_top from `make synth`, 168,670 cells | 1, 2 | PASS | 8 and 10 min per seed, 1.7 GB |
| `gls-top` (Icarus) | `kd_gls_top`, 56 and 58 checks in 7,891 and 6,819 cycles | kd_top from `make synth`, 168,670 cells | 1, 2 | PASS | 9 and 7 min per seed, 1.7 GB |
| `gls-units` (Verilator) | tb_kd_scan_ep | kd_scan_ep, 20,924 cells, synthesized by its layout run | 1, 2 | PASS | 2 min with both seeds, 0.4 GB |
| `gls-units` (Verilator) | tb_kd_net_router, router 1 | kd_net_router, synthesized by its layout run | 1 | PASS on an earlier revision with the PDK flop models, not rerun | |
| `gls-units` for the other laid-out units | | | | Not run, no layout netlist | |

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
| ict-clear (kd_ict at package sizes) | prove | induction | abc pdr | 28 to 47 (loaded machine) | PASS |

### Suite times

The mutant and interconnect suites were timed before and after their
speed-ups on the shared machine, which was also running a layout and other
builds, so the times are higher than those of the last CI run. The mutant
runs used two jobs, to keep to two simulations at a time.

| Suite | Last CI run | Before, loaded machine | After, loaded machine |
|---|---|---|---|
| `mutants-ci` | 1,071 s | Stopped after 38 minutes with 20 of 32 rows done, two of them (M033, M035) over the 900 s limit of a row, then 10 minutes for 12 of the other rows | 1,130 s, all 32 rows pass |
| `ict-ci` | 475 s | 1,274 s for the optimized build alone, then 3 s for the CI cases | 91 s for build and run |

Every row has the verdict that the earlier runner gave it, except M033 and
M035, which are now killed within their time, and M057, which is now proved
equivalent. The earlier run of M036 was stopped after two of its tests had
failed and before its verdict. `test-ict-top` and `test-top-ctl` were not
changed, and a whole `make ci` was not run after these changes.

## Known issues

- Verilator 5.052 gives each of the 128 collars of the quadrant memory bench
  its own copy of the clocked collar code, about 400 MB of C++ in 12 classes
  (one per geometry, each holding one copy per instance). It names the
  sampled values of the collar's concurrent assertions after the instance
  and writes the instance path into each assertion message, so equal
  instances cannot share code. Hierarchical verilation of the collar does
  not help, because this version compiles parameterized hierarchical blocks
  into the top model again. The per-cycle code is therefore built at `-O1`,
  which takes the bench from 85 to about 700 cycles a second (`mem_spare_joint`,
  seed 1, 5,377 cycles in 62.9 s at `-O0` and 7.6 s at `-O1` on the shared
  machine). perf puts over 90% of the time in the collar code and under 3%
  in the SRAM models and reference. `make test-mem` now takes about 5
  minutes and `make perf-march` 58 to 92 s, against 1,500 to 2,900 s and
  about 400 s before. The build from Verilog took 20 minutes, against 13 at
  `-O0`. At `-O2` the same run took 8.1 s against 10.1 s at `-O1` side by
  side, but the per-cycle code took 20 minutes to compile against 12, so the
  bench stays at `-O1`.
- The full-depth March of the 16,384×144 geometry runs in `make test` on the
  March unit bench (`test-mbist`, case `full_depth`, about a million cycles in
  one minute). The quadrant case `mem_full_depth` passes (164,945 cycles,
  315 s) but stays in `make test-mem-full`, outside CI, to keep the memory
  suite short.
- No layout has finished. The kd_net_router run was stopped in its first
  detailed-routing pass, and the other runs were not started, so timing
  after routing, hold and the router DRC count are not measured for any
  block (see Layout under Measured results).
- Coverage was measured on every suite but `test-mem`, whose run with
  coverage had not finished (see Measured coverage).
- A clean-clone `make ci` took 57 minutes on 8 cores before the formal
  proofs and the new tests were added. Its time with them and with the
  speed-ups of the mutant, interconnect and scan suites (see Suite times
  under Measured results) was not measured. The whole-quadrant suites
  `test-ict-top` and `test-top-ctl` were not made faster.
- The router and fetch proofs are bounded to 12 cycles. In 12 cycles the
  fetch cannot have 16 bursts in flight, so the burst limit is not reached,
  and the router proof shows order and framing but not that every selected
  flit is delivered.
- The REGACC proof assumes that the lock never clears once set. A lock that
  rose in Capture-DR and cleared before Update-DR would let a second access
  start while one is in flight. The lock clears only at power-on reset, so
  this cannot happen in the block.
- Rows M023 and M054 of the mutant table survive and are waived with
  reasons in `dv/mutants/waivers.tsv`.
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
