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
AXI4 <-------------------------------| pattern fetch, 16 bursts, 256 x 128 buffer   |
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

## Build and test

The test command is:

```
make ci
```

It runs lint (Verilator `-Wall`, slang, Verible), elaboration (Yosys
`read_slang`, no latch, loop, undriven or multiply driven net), every test
suite and 32 of the mutants, and ends with the line `N passed, N failed`. A
mutant is killed by a failing test or the cycle watchdog; a survivor counts
only if Yosys proves it equivalent (`equiv_induct`), and `dv/mutants/waivers.tsv`
lists the one waived row with its reason.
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
| `perf-net`, `perf-march`, `perf-ict`, `ra-check`, `scan-long` | Long statistical and performance runs, outside CI |
| `synth` | ASAP7 synthesis and slow-corner timing, outside CI |
| `model` | Murphi models of the REGACC crossing and the root ordering, outside CI |

## Measured results

The figures below were measured on this repository. Each names the make
target that produced it.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Root output cycles carrying payload, broadcast to 32 endpoints, 64 chains of 1,000 flops, AXI latency 200 ± 50 with random ready | at least 90% | 99.89% (99.32% including the CONFIG packet and first fetch latency) | `perf-net` |
| March C- on 32 memories of 4,096×72, start write to done, analyser verdicts included | at most 41,060 cycles | 41,017 cycles to the interrupt | `perf-march` |
| Interconnect diagnosis, 2,000 seeded cases on 512 lanes | at least 99% exact, vectors never above p + K + G | 100% exact, no bound violation | `perf-ict` |
| Analyser against the NumPy exhaustive solver, 20,000 seeded maps | no disagreement | 0 disagreements, verdict 28 cycles after the March | `ra-check` |
| Longest chain, L = 65,535 | passes | passes, 200,851 cycles | `scan-long` |

Synthesis and timing at the ASAP7 slow corner with a 2,604 ps clock
(`make synth`) gave the following. This is timing after synthesis, with
ideal clocks and no wire parasitics; layout was not run. kd_top was rerun
on the final RTL (`make synth SYNTH_RUNS=kd_top:kd_top:`); the far tops were
measured on RTL that has not changed since.

| Top | Cells | Area (µm²) | Worst slack (ps) |
|---|---|---|---|
| kd_top | 159,854 | 38,870.9 (16,700 in RAM macros) | +1,437.0 |
| kd_net_router | 11,047 | 1,606.6 | +1,487.8 |
| kd_scan_ep | 20,537 | 2,848.9 | +1,322.2 |
| kd_mem_collar 4,096×72 | 27,965 | 3,688.0 | +1,114.9 |
| kd_mem_collar 16,384×144 | 33,393 | 4,395.6 | +1,060.4 |

## Known issues

- The memory bench tests analyse, spare_retire, fuse_program and the five
  mem_ tests of the new repair rules (joint re-analysis, CLEAR_SOFT,
  final pass, verdict timeout) expect the March controller and collar RTL
  that implements those rules, and fail until it lands. They have not
  been run. mem_full_depth runs only in `test-mem-full`, outside CI,
  because the bench simulates about 80 cycles a second.
- The TAP loads a new instruction at the rising TCK edge that leaves
  Update-IR, half a TCK later than the falling edge that 1149.1 specifies.
- After Test-Logic-Reset, TRST or a functional reset, a REGACC host must
  resynchronize with reads of ID until done is 1 (`doc/interface/control.rst`
  4.4). The capture does not report whether an access is in flight.
- A collar retires and moves a faulty spare at APPLY, after the analyser's
  choice. It can call a memory unrepairable where a joint choice would have
  fitted. A retirement marks the spare soft, so a later CLEAR_SOFT undoes a
  retirement of a fused spare.
- In repair-and-retest mode, a failing final pass still applies its
  allocation, so the repair register holds an allocation that no pass has
  checked. The controller's fail status is set.
- The March controller waits a fixed 52 cycles for the analyser verdicts
  instead of watching the collars' done bits.
- The analyser's repair record depends on the order of the failing reads.
  The verdict and the spare count do not.
- A broadcast READ to all 32 endpoints brings 288 response words, more than
  the 256-word response FIFO holds; the last answers are dropped whole and
  counted. Software reads the answers in two halves.
- A fetched packet with destination mode DEST_MASK is discarded by the root;
  the mode is for inline sends only.
- A read error that arrives while the root is between packets sends no abort
  flit, so the endpoints do not record an abort.
- On a processor abort or a fetch error, an inline SEND or NSYNC packet in
  progress is completed before the processor stops. Only lock withdraws it at
  once.
- Timing figures are after synthesis only. Layout (`make pnr`) was not run,
  and hold was not checked.
- Four rows of the mutant table survive and have no killing test yet:
  M021 (the response sink's malformed-packet flag, whose BAD_COUNT no test
  checks), M047 (a reset value in the analyser's bit list), and M057 and M058
  (reset values in the interconnect table). M057 and M058 are in the CI
  subset and are listed in `dv/known_issues.txt`, so CI reports them as known
  failures. Rows M023 and M054 are waived with reasons in
  `dv/mutants/waivers.tsv`.
- Coverage and formal targets are not built. The interconnect engine's unit
  reference model was written by its designer; the whole-quadrant
  interconnect tests use an independent model.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL by unit, with the file lists `rtl/<top>.f` of the four shipped tops |
| `dv/` | Unit testbenches (`dv/unit/`), quadrant testbenches (`dv/tb*`, `dv/tests/`), models, reference packages, mutants |
| `doc/` | Specification, design review, test plan, model report |
| `syn/` | Synthesis configuration, constraints and report reader |
| `model/` | Murphi models |
| `sw/` | Register header |
