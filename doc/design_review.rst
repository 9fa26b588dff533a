=============================
Kinabalu-DFT Design Review
=============================

1. Method
=========

The plan was reviewed before any RTL by reviewers who read only the
requirements and the plan. They worked concrete cases through it and reported
only faults they could show. A second review of the plan found six further
cases (R-1 to R-6). A review of the memory BIST and repair RTL found four
more (R-7 to R-10). A code review of the whole block before release found
three (R-11 to R-13), a review of the scan compression plan five more
(DC-1 to DC-5), a review of the logic BIST plan five (LB-1 to LB-5), and a
review of the BIST scheduling plan five (BS-1 to BS-5). Tests at the
ports of the quadrant found one more in the fuse controller (DR-3a). Each finding below has its failing case, its severity,
the fix now in the specification and the test that covers it.

2. Findings
===========

The findings are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 8 32 30 24

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - Serious
     - Two opens on different lanes share one response and were reported as a short. A lone short whose codes OR to all ones looked like an open.
     - A lane with a constant response over every vector is an open. With one group the single G vector drives nothing.
     - ``make ict-ci`` (ict-thesis, ict-random)
   * - DR-2
     - Serious
     - A locked part was open from reset release to the lifecycle read.
     - Lock resets to locked in both domains and clears only after a consistent unlocked read.
     - ``make test-lock`` (locked_reset, lc_inconsistent)
   * - DR-3
     - Serious
     - A retired spare came back at the next boot. A skipped block's spare was reused.
     - Records name each spare by index with its state. Later entries override. Programming is refused while a CRC error is sticky.
     - ``make test-fuse`` (fuse_program, fuse_boot_crc)
   * - DR-3a
     - Serious
     - One failed program command (a fuse bit that did not blow, or a spare that changed between the walks) left a block that failed its CRC at every boot. The sticky CRC error then refused every later program command and forced every March pass bit low.
     - The command voids the block it abandons by raising its marker from 0xB5 to 0xFF, and the boot skips a void block without an error. A marker that gained ones is a damaged block and keeps the sticky CRC error, so DR-3 holds.
     - ``make test-fuse`` (fuse_prog_void, fuse_boot_void)
   * - DR-4
     - Serious
     - Test-Logic-Reset flipped the TCK-side toggle and replayed the last REGACC write.
     - Toggles and held words are reset by functional or power-on reset only. The request toggle flips from an arm flag that TRST and the functional reset clear at once, with its word loaded half a TCK period earlier, so a reset at any edge sends an access whole or not at all. The host view sees the functional reset and the toggles only through synchronizers, so a capture shows a whole answer or busy.
     - ``make ctl-test`` (tb_kd_tap, tb_kd_tap_xing reset_edge on a ``kd_tap`` netlist whose flops sample in a random window), ``make formal`` (regacc), ``make test-lock`` (dr4_tlr), ``make test-top-ctl`` (regacc_tlr)
   * - DR-5
     - Serious
     - An inline READ overtook the last fetched pattern.
     - An inline send waits until fetch is idle.
     - ``make test-hub`` (order)
   * - DR-6
     - Serious
     - A full response FIFO stored cut packets.
     - Whole packets only, drops counted.
     - ``make test-hub`` (sink)
   * - DR-7
     - Serious
     - Registered hops ran at half rate or lost flits in flight.
     - Buffers of the round trip plus one, ready low below the round trip.
     - ``make test-far`` (router, endpoint), ``make test-hub`` (perf)
   * - DR-8
     - Serious
     - A 64-beat buffer limited fetch to four bursts in flight.
     - A 256×128 buffer with space reserved per burst.
     - ``make test-hub`` (perf, 16 bursts in flight)
   * - DR-9
     - Serious
     - Serial final allocation overran the March C- budget.
     - Several choices per cycle, verdict within 40 cycles.
     - ``make test-ra`` (verdict 28 cycles after the March)
   * - DR-10
     - Serious
     - The external master sampled TDO too early at /8 with a real board delay.
     - Programmable TDO sample point.
     - ``make test-proc`` (ext_early, ext_div8), ``make test-top-ctl`` (xtap_late_sample)
   * - DR-11
     - Lesser
     - A lock raised an interrupt that could not be cleared.
     - Lock masks ``o_irq``.
     - ``make test-lock`` (lock checker)
   * - DR-12
     - Lesser
     - BIST_STATUS done and fail crossed apart.
     - The global registers never change a done bit of the TAP's copy within one i_clk cycle of a change of its pass bit, the paths into the first stages are bounded to one i_clk period, and the TAP shows a done bit only when its pair read the same at two successive TCK edges, so a rising and a falling done both show their own pass bit; see R-4.
     - ``make ctl-test`` (tb_kd_regbus bist_pass pair order, tb_kd_tap BIST_STATUS, tb_kd_tap_xing bist_cross on a ``kd_tap`` netlist whose flops sample in a random window)
   * - DR-13
     - Lesser
     - ``i_rst_n`` reset the TAP.
     - The TAP is reset by TRST or power-on reset only.
     - ``make test-lock`` (r5_func_reset)
   * - DR-14
     - Lesser
     - A READ answer built late could be emptied by a later log clear.
     - Snapshot at the READ's place in the stream.
     - ``make test-far`` (endpoint READ placement)
   * - DR-15
     - Lesser
     - After a read error the processor kept enqueuing.
     - Fetch refuses descriptors until cleared, and the processor halts.
     - ``make test-hub`` (error), ``make test-proc`` (abort)
   * - R-1
     - Serious
     - On a locked die a fuse CRC error at boot was invisible: the interrupt is masked, status is refused, and the pass bits did not show it.
     - A sticky boot repair error forces every March pass bit to fail in BIST_STATUS and BIST_PASS.
     - ``make test-lock`` (r1_crc)
   * - R-2
     - Serious
     - A software lock written during boot was cleared by the unlocked lifecycle read.
     - Two bits, fuse lock and software lock; the effective lock is their OR.
     - ``make test-lock`` (r2_boot_lock)
   * - R-3
     - Serious
     - A lock set with TCK stopped left the boundary in test mode.
     - The TCK copy of the lock is set asynchronously and released through the synchronizer. Boundary controls are gated by it.
     - ``make test-lock`` (r3_tck_stopped), ``make ctl-test`` (tb_kd_tap)
   * - R-4
     - Serious
     - Done and fail synchronized apart could show a pass for a failed memory.
     - One glitch-free registered pass bit per controller crosses as the verdict.
     - ``make ctl-test`` (tb_kd_tap BIST_STATUS). Metastability itself cannot be simulated.
   * - R-5
     - Serious
     - A functional reset relocked an unlocked die and dropped EXTEST.
     - The lock state is reset by power-on only. A lifecycle read after a functional reset can only set it.
     - ``make test-lock`` (r5_func_reset, swlock_resets)
   * - R-6
     - Serious
     - Masters sharing a window corrupted each other's accesses.
     - One address register per master in every window.
     - ``make test-lock`` (r6_window)
   * - R-7
     - Serious
     - The analyser covered a row with one failing bit by a spare row, and the retest found a fault in that spare. No spare row was left, so the collar's move called the memory unrepairable although a free spare column covered the bit.
     - APPLY retires a blamed spare and frees the other spares chosen in the run. The next pass tests and analyses again with the good spares left, so the allocation is chosen jointly.
     - ``make test-mbist`` (spare_joint, unrep_joint, repair), ``make test-ra`` (retired maps), ``make test-mem`` (mem_spare_joint, mem_unrepairable_joint)
   * - R-8
     - Serious
     - A fused spare row failed in the field and was retired. CLEAR_SOFT returned it to use.
     - CLEAR_SOFT frees only used spares of origin soft. A retirement ends only at a collar reset or when SET_SPARE writes the spare from the fuse records.
     - ``make test-mbist`` (clear_soft_retire, repair), ``make test-mem`` (mem_clear_soft_retire)
   * - R-9
     - Serious
     - A failing final pass of repair-and-retest applied its allocation, which no pass had checked, and the fuse program command could burn it.
     - The final pass applies nothing. Soft repair reads back dirty only after a later pass with no fail, and the program command burns only dirty spares.
     - ``make test-mbist`` (final_pass), ``make test-mem`` (mem_final_pass)
   * - R-10
     - Serious
     - The controller waited a fixed 52 cycles for the analysers, so a verdict still missing then was read as final and a stuck collar raised no error.
     - Collars acknowledge RUN_START and report the end of each pass on their fail line. The controller waits for every report up to 52 cycles after RUN_END, and a late pass ends the run with STATUS late and the fail event.
     - ``make test-mbist`` (verdict_late, reset), ``make test-mem`` (mem_verdict_timeout), ``make perf-march``
   * - R-11
     - Lesser
     - Wide data registers (FIFO and skid storage, RAM read and hold registers, the collar read pipeline, endpoint, router, processor and interconnect table data) carried a synchronous reset that no read could see, at about 17,000 cells of kd_top.
     - Control state resets. Data storage whose every read is qualified by reset control state has none, and the RAM wrappers reset only their macro read flag.
     - ``make gls-xcheck`` (kd_top netlist from X, every control output known after reset), the reset tests of ``make test`` (reset_func, reset_por, reset_tap, reset_trst, ict_top_func_reset, hub-reset, ict-reset, mbist_reset and the endpoint and processor reset cases), ``make synth``
   * - R-12
     - Serious
     - Both constraint files declared i_clk and TCK asynchronous, so the held REGACC words, the instance strap and the lock set had no bound, and a layout could skew a held word past the synchronized toggle that qualifies it.
     - Every path between the clocks is bounded by one period of the receiving clock without clock latency. False paths remain only into the first stage of each synchronizer, and the constraints stop when a synchronizer pattern matches nothing.
     - ``make synth`` (``crossings.rpt`` of kd_top, a run fails on a crossing path outside every listed section)
   * - R-13
     - Lesser
     - The pattern fetch proof was bounded to 12 cycles, in which 16 bursts cannot be in flight, so the burst limit and the buffer credit bound were never reached. The router proof showed order and framing but not that every selected output receives every flit.
     - Fetch is proved by k-induction at the shipped sizes and at 4 bursts and 32 entries, with cover runs that reach the burst limit, the credit limit and a full buffer. The router is proved by k-induction with two tracked flits: each is delivered once to every selected output, in order, and within ``5 + 13(G+1)`` cycles while no output holds ready low for more than ``G`` cycles.
     - ``make formal`` (pfetch, pfetch-cover, pfetch-small, pfetch-small-cover, net-router, net-router-bound, net-router-gap3, net-router-cover), ``make test-far`` (router delivery assertions)
   * - DC-1
     - Serious
     - Compressed fails on output 3 and a later uncompressed fail on chain 17 merged into one log, read as chains 3 and 17 in the uncompressed mode.
     - A CONFIG register write that changes the mode clears the logs as CTRL clear logs does. STATUS bit 3 gives the mode.
     - ``make test-far`` (comp_logs, comp_config, comp_mix), ``make test-scan`` (comp_mode)
   * - DC-2
     - Serious
     - Four failing chains whose compactor columns XOR to zero, or two whose difference falls on masked outputs, give no fail, against the per-chain fail invariant.
     - The invariant holds on compacted bits in the compressed mode and per chain in the uncompressed mode. The specification states what compaction guarantees and what aliases.
     - ``make comp-tables`` (compactor), ``make comp-detect`` (ALIAS, DETECT-ALL, DETECT-X), ``make test-far`` (comp_detect)
   * - DC-3
     - Serious
     - A randomly drawn unknown value cannot show that no unknown reaches a compared bit. Two leaked unknowns drawn equal cancel.
     - The reference model tracks known and unknown unload bits and asserts that no compared compacted bit has an unknown input. Each pattern runs twice with opposite draws.
     - ``make test-far`` (comp_unknown), ``make comp-detect`` (UNKNOWN, SINGLE), ``make test-scan`` (comp_bcast)
   * - DC-4
     - Serious
     - An encoder reading the package passed while software encoding from the documented tables loaded wrong values.
     - The tables are written in the specification. The reference model types them from it, and the package's generated block is checked against it.
     - ``make comp-tables`` (package and specification tables), ``make comp-gen`` (reference typed from the specification), ``make comp-encode``
   * - DC-5
     - Lesser
     - With ``W`` = 63 and ``L`` = 65,535 the payload slice number of a late fail overflowed 16 bits and lay ``W`` away from the chain position.
     - The first fail records the shift index, which is the chain position. The chain mask applies to its own SHIFT's unload.
     - ``make test-far`` (comp_logs, first fail at shift 65,500 with ``W`` = 63)
   * - LB-1
     - Serious
     - A program that starts a segment and waits on a tagged READ got every answer at once with a clear status, long before the segments ended. An untagged answer at the segment end never matched the wait's tag and, with the early answers, overflowed the response FIFO.
     - There is no unsolicited answer. A READ taken during a segment is held and answered with the snapshot of the segment end, and a newer READ replaces a held one.
     - ``make test-ep-lbist`` (lbist_read), ``make test-scan`` (lbist_bcast, lbist-field)
   * - LB-2
     - Serious
     - Scan fails left in the logs made a passing segment read as failed in the hub's fail summary, and a failed segment's verdict made later clean diagnosis READs read as failed.
     - LBIST is a mode of the logs. Start clears them as a change of mode does, and a failing compare is a fail of the logs that CTRL clear, a change of mode or the next start clears.
     - ``make test-ep-lbist`` (lbist_logs)
   * - LB-3
     - Lesser
     - 32 segments ending together send 384 answer flits over the one ring link into the hub, so the last answer arrived hundreds of cycles after its segment ended, beyond the time target's 64 cycles.
     - The time target applies at each endpoint's segment end. The arrival of all 32 answers in an empty FIFO is bounded separately by 32 x 12 + 128 cycles.
     - ``make perf-lbist``
   * - LB-4
     - Serious
     - A compressed SHIFT between two idle slots cleared the shared generator, so the continued segment ran all-zero patterns and a good core failed. The signature also depended on how P was split.
     - LBIST keeps its own PRPG state, saved at the start of each segment's last load, and continue loads it. A split test gives the signature of one segment of the same total P.
     - ``make lbist-sig``, ``make test-ep-lbist`` (lbist_logs), ``make test-scan`` (lbist_continue, lbist-field)
   * - LB-5
     - Serious
     - Diagnosis SHIFTs sent after a stop met the segment still winding down or in a capture sequence, and were consumed with a busy error or not depending on timing.
     - Under the packet-order rule a stop is treated as a CAPTURE is. The parser starts nothing after the stop pair until shifting has ended and a capture sequence in progress has finished with scan enable high.
     - ``make test-ep-lbist`` (lbist_stop), ``make test-scan`` (lbist_stop)
   * - BS-1
     - Serious
     - A logic BIST job passed although its segment never ran: a refused start left the done and pass of the previous segment, and an endpoint busy with a segment begun before RUN answered with that segment's pass.
     - The scheduler's CONFIG packet holds a CTRL clear pair before the control pair. An endpoint counts as passed only with done, pass where compare was asked, and neither refused nor busy. Refused or busy ends the job with the error result.
     - ``make test-sched`` (results, random), ``make sched-schedule``
   * - BS-2
     - Serious
     - The scheduler's start, with priority at the root, overtook CONFIG packets still in pattern fetch, so the endpoints ran the previous seed and P.
     - After RUN the root takes nothing from the scheduler until every packet requested before RUN has been taken. Its priority applies only after that.
     - ``make model`` (root-order-sched), ``make model-mutants`` (its two seeded faults), ``make test-sched`` (root model with a stream before RUN), ``make test-sched-top`` (config_fetch, the real root's wait after RUN)
   * - BS-3
     - Serious
     - An aborted interconnect job never reported its end, so its weight stayed charged, ABORT always waited out the second timeout, and a job without timeout kept the batch open.
     - Every engine reports every end of a run the scheduler started, aborted included. A job ends only on a report after its own start, and a direct abort of a named engine answers error.
     - ``make ict-ci`` (sched_port, sched_own), ``make test-mbist`` (sched_end), ``make test-sched`` (lost, meet, random)
   * - BS-4
     - Serious
     - A lost job's charge blocked a pending job forever, or was dropped at the batch end while its endpoints still shifted, so a new batch exceeded the budget.
     - A batch ends when nothing runs or stops and no pending job can start, the rest ending as skipped. A lost job's charge and engine stay held across batches until a late report or a RELEASE write. The second timeout counts from the stop's arrival.
     - ``make test-sched`` (lost, release_held, release_idle, random), ``make sched-schedule``
   * - BS-5
     - Serious
     - A scheduled March start met a controller busy with a read-back, a fuse injection or a direct run, was dropped, and the job passed on the previous run's done or was lost.
     - Starts use a handshake taken only when the engine is ready. During a batch, direct CTRL start, abort, apply, clear soft repair and RB_SEL of a named engine answer error, and so does the fuse program command while a batch with a March job runs.
     - ``make test-mbist`` (sched_ready, sched_own, sched_collide), ``make test-fuse`` (prog_block), ``make test-sched`` (fuse, stagger), ``make sched-schedule`` (start spacing of every batch), ``make test-sched-top`` (failures, and release_next with STAGGER written as 1,023)
