=========
Test plan
=========

.. contents::
   :depth: 2

1. Control path at the top level
================================

1.1 Testbench
-------------

The top-level testbench ``kd_tb_top`` chains four ``kd_top`` instances on one
TAP chain with instance straps 0 to 3. TDI enters instance 0 and TDO leaves
instance 3. Each instance sits in ``kd_tb_quad`` with its own models. The
control-path tests drive instance 0 and stop the ``i_clk`` of the others when
a test does not need them, which leaves those TAPs locked and in BYPASS.

The models are listed in the following table.

=========================  ==================================================
Model                      Behaviour
=========================  ==================================================
``kd_jtag_bfm``            JTAG master. TCK period chosen per seed between
                           20.84 and 80.84 ns, TMS and TDI driven at the
                           falling edge, TDO read before the rising edge.
                           TRST, five-TMS reset, state navigation, IR and DR
                           scans of the whole chain or of one device with the
                           others in BYPASS.
``kd_apb_bfm``             APB4 master with PSTRB and PPROT, returning
                           PSLVERR and the wait-state count, with a PREADY
                           timeout.
``kd_xtap_chain``          Two board devices (IR of 4 and 6 bits, IDCODE,
                           BYPASS, user registers of 37 and 20 bits) behind a
                           programmable TDO board delay.
``kd_chain_model``         Internal chain of programmable length. It shifts
                           at an edge with scan enable and clock enable, and
                           captures with clock enable alone by inverting a
                           fixed per-position pattern.
``kd_sync_responder``      Mirrors each sync output on its sync input after a
                           programmable delay, or never.
``kd_bsr_model``           Pad-ring boundary register of 24 cells.
``kd_fuse_array_model``    Plain eFuse array. Blank by default, which reads as
                           an unlocked lifecycle.
``kd_asm_pkg``             One function per instruction of the instruction
                           set, and the SHIFT data words.
``kd_ref_pkg``             Reference model: TAP state machine, IDCODE, REGACC
                           packing, lock decode, global registers, the board
                           devices one TCK period at a time, and an
                           instruction-level model of the test processor.
=========================  ==================================================

Network, March, fuse-program and die-to-die ports are tied off in this
version (``KD_TB_SCAN``, ``KD_TB_MBIST``, ``KD_TB_AXI`` and ``KD_TB_D2D``
select the full models once they exist). The die-to-die receive lanes read
the transmit lanes.

1.2 Tests
---------

Every test takes ``+test=<name>`` and ``+seed=<n>``, has a cycle watchdog,
compares against the reference model and prints one PASS or FAIL line. The
tests are listed in the following table.

=====================  ======================================================
Test                   Checks
=====================  ======================================================
tap_walk               Random TMS walk over all 32 transitions of the 16
                       states. After every edge the TDO, TDO enable and
                       boundary control pins of all four instances match the
                       TAP model. Capture-IR reads 00001 from each instance.
tap_idcode             IDCODE of all four instances after TRST and after five
                       TMS highs from random states. The four are distinct.
tap_bypass             One bit per device in BYPASS. Undefined codes decode
                       as BYPASS.
tap_boundary           Mode and high-Z in EXTEST, SAMPLE, CLAMP, HIGHZ,
                       BYPASS, IDCODE, BIST_STATUS and an undefined code.
                       Boundary capture, shift and update counts and data
                       register lengths. EXTEST survives a functional reset.
                       TLR and TRST return the controls to functional.
tap_update_ir_edge     TCK driven half a cycle at a time. Mode and high-Z
                       keep their values after the rising edge into
                       Update-IR and take the new instruction at its falling
                       edge, over EXTEST, CLAMP, HIGHZ, BYPASS and random
                       codes. Test-Logic-Reset clears them at its falling
                       edge and TRST with TCK still. The boundary update
                       stage loads at the falling edge in Update-DR. A
                       REGACC write lands with TCK stopped low in Update-DR
                       and not with TCK stopped high before it.
regacc_rw              40 random REGACC accesses to global and processor
                       registers, including errors, against the model, then
                       cross-checked through APB.
regacc_overrun         A command scanned while the previous access is in
                       flight is dropped with overrun, also when the scan
                       waits in Pause-DR until the access has finished. Its
                       capture shows busy 1.
regacc_tlr             TLR and TRST after an odd number of accesses and right
                       after the Update-DR of a program-window write. The
                       window address shows each write ran exactly once; the
                       host view after the reset is clear (DR-4).
regacc_inflight_tlr    A window write held in flight by stopping the i_clk
                       of instance 0. Across TLR and TRST the capture shows
                       busy 1 with the host view clear, then busy 0 with
                       done 0 once the clock runs again, and the write ran
                       once. During a functional reset the capture shows
                       busy 1, and a command whose capture fell in the reset
                       is dropped with overrun after it.
tlr_resync             The host rule after TLR with no resynchronizing
                       reads. Write A is held in flight across TLR, write B
                       is repeated until its capture shows busy 0, then
                       write C. Each runs once and no dropped scan reaches
                       the bus.
prog_load              Program loaded half by APB and half by REGACC through
                       per-master windows, read back by the other master, run
                       against the model. Writes while running answer error.
proc_flow              Arithmetic, moves, loops nested four deep, calls eight
                       deep, flags, conditional jumps, waits, bus reads and
                       writes, RWAIT match and timeout, NSYNC with an empty
                       endpoint mask and the sync tag.
proc_errors            Call and loop overflow and underflow, illegal opcode
                       and target, bus errors, running off the end, data
                       words past the end. STATUS, ERR_PC and the error
                       interrupt cause.
proc_sync              SYNCO pins, SYNCW match and timeout into the flag.
xtap_div8              External master at divider 8 with a 14 ns board delay
                       (67 % of TCK): IR and user-register shift-compare,
                       misses only under the mask, RUNCLK, IDCODE capture,
                       TCK phases and the board devices' final state (DR-10).
xtap_div256            As above at divider 256 with a 600 ns board delay
                       (90 % of TCK).
xtap_late_sample       A sample point two cycles after the falling edge reads
                       the previous bit through a 14 ns delay; the default
                       point reads it right.
chain_shift            Four chain ports of lengths 1, 31 to 33, 33 and 64 to
                       200: load, capture, unload-compare, a miss under the
                       mask and misses outside it, shift and capture counts.
shift_abort            A 64-bit SHIFT with compare and capture, masked in on
                       bit 31 only with that bit expected inverted, stopped
                       by a CTRL ABORT seen with bit 31 or one cycle later on
                       a chain port, and in TCK period 31 or the first cycle
                       of period 32 at divider 8. One capture word of unload
                       bits 0 to 31, the flag set, STATUS, ERR_PC, and the
                       shift or TCK count that places the abort.
apb_errors             Wait states (5 for a global register, 3 for a bus
                       refusal, 0 for a local refusal), unmapped blocks and
                       offsets, misaligned addresses, PPROT[2], writes to
                       read-only registers, byte strobes.
irq                    Cause set by HALT and by an error, IRQ_RAW, W1C,
                       enable and disable, ``o_irq``.
lock                   A locked lifecycle keeps the part locked: APB reaches
                       only ID, LOCK and BIST_PASS, the TAP decodes all but
                       IDCODE, BYPASS and BIST_STATUS as BYPASS with the
                       controls functional. A lifecycle read after a
                       functional reset does not unlock. A software lock
                       aborts a running chain shift and drops EXTEST.
reset_func             Functional reset amid an APB transfer, a chain shift
                       and a REGACC access; a transfer set up in the release
                       cycle; reset values; program words kept.
reset_tap              TRST and TLR while the processor runs, REGACC right
                       after TRST, TRST in the middle of a REGACC shift.
reset_por              Power-on reset of one instance alone: relock, TAP back
                       on IDCODE while the others keep BYPASS, ID readable in
                       the release cycle, unlock by the lifecycle read.
=====================  ======================================================

ENQ, SEND and NSYNC with a nonempty endpoint mask need the network models and
are left to the network tests. The REGACC latency figure and the round-robin
order of the register bus are measured by the control-path unit tests only.

1.3 Running
-----------

``make test-top-ctl`` builds the testbench once with Verilator and runs every
test with seed 1 from a random initial state. ``TOPCTL_SEEDS`` lists more
seeds and ``TOPCTL_INIT=0`` starts from zeros.

1.4 Results
-----------

``make test-top-ctl TOPCTL_SEEDS="1 2 3"`` was run against the integrated
``kd_top`` from a random initial state, and seed 1 also from a zero initial
state (``TOPCTL_INIT=0``). The suite takes about 25 s for three seeds after a
build of about 6 min. Eighteen tests pass with every seed. The three failures
are given in the following table.

==============  ==============================================================
Test            Failure
==============  ==============================================================
regacc_overrun  A command scanned while the previous access is in flight
                (its capture reads done 0) is executed instead of dropped,
                and overrun stays 0.
prog_load       Follows from the above. The host sequence repeats a command
                whose capture read done 0, the hub executes both, and each
                program word written by REGACC lands twice.
regacc_tlr      Follows from the same fault through the repeated command. The
                window writes cut by TLR and by TRST each ran exactly once,
                and the host view after each reset was clear.
==============  ==============================================================

1.5 Open questions on the specification
---------------------------------------

* The worked IDCODE values of the control-path section (``0x12D4814B`` for
  instance 0) do not follow the field layout given beside them, which yields
  ``0x14B5014B``. The tests check the layout.
* Five TMS highs from Shift-DR or Pause-DR pass Update-DR. With REGACC in
  effect that Update-DR starts an access by the rules, although the
  specification says Test-Logic-Reset never starts one. A host that resets a
  TAP left in Shift-DR can therefore start an access with partly shifted
  data. The intended outcome is not stated.
* The sync outputs are not among the pins that return to idle when a run is
  aborted. Whether ``o_sync`` keeps its value after a lock abort is not
  stated.
* Lock is lifted only by the first lifecycle read after power-on reset. The
  tests unlock the part by booting from a blank fuse model; there is no other
  way, and none is asked for.

2. Compressed scan mode at the top level
========================================

2.1 Testbench
-------------

The quadrant scan testbench ``kd_scan_tb`` holds ``kd_top``, four routers and
32 endpoints, each with a core model of 64 chains. Patterns reach the
endpoints as the processor program sends them: inline CONFIG, READ and
CAPTURE packets, and SHIFT packets fetched over AXI from descriptors whose
``imm16`` bit 0 becomes ``CMASK``. The expected values of every compressed
SHIFT come from ``kd_comp_ref_pkg`` and the endpoint reference of the
testbench, never from the design. Every READ answer, the chain state before
every capture and the final chain state of every core are compared with the
reference.

The parts added for the compressed mode are given in the following table.

=========================  ==================================================
Part                       Behaviour
=========================  ==================================================
Unknown sources            Chosen flops of a core capture an unknown value
                           at every capture pulse. The core model draws the
                           value from the test seed, and the second run of a
                           program inverts every draw. The reference marks
                           each bit known or unknown through stuck-at and
                           launch-off-capture captures and reports any
                           compared compacted bit with an unknown input.
Pattern generator          Blocks chains that carry unknowns by the chain
                           mask or clears the M bits of the outputs they
                           reach, and clears further M bits at random.
                           Warm-up E and M fields are random.
Link cut                   The relay in front of an endpoint sets ``last``
                           on a chosen flit and drops the rest of the
                           packet, which makes a framing error.
Cut SHIFTs                 After an abort, framing error, lock or reset the
                           reference takes the shift count of each core and
                           applies exactly those shifts, so the next pattern
                           compares against the chains as they were left.
Reset monitor              Scan, shift and capture enables and scan-in are
                           low at every edge in reset, and every endpoint
                           ready is low from the second edge. The hub's
                           ``o_pready``, ``o_arvalid``, ``o_rready``,
                           ``o_net_valid`` and ``o_ring_ready`` are low at
                           every edge in reset, and every router input
                           ready from the second edge.
=========================  ==================================================

Routers and endpoints take ``i_rst_n`` combined with ``i_por_n``, as the
interface specification requires, and the link relays and the root monitor
are reset with them.

2.2 Tests
---------

Each test runs from a random initial state with a seed, a cycle watchdog and
one PASS or FAIL line. Tests with unknowns run their program twice with
opposite draws and must pass both runs. The tests are listed in the
following table.

=================  ==========================================================
Test               Checks
=================  ==========================================================
comp_bcast         Broadcast to 32 endpoints with unknowns blocked or
                   masked, defects in about ten cores, random ``CI``, ``W``
                   and capture mode, every kind set including none, a
                   CAPTURE packet, and random link stalls.
comp_mode          A mode change between packets clears the logs and keeps
                   the pattern counter, a same-mode write with a new ``CI``
                   and ``W`` clears nothing, illegal CONFIG words are
                   ignored, a broadcast READ right before a mode change keeps
                   its snapshot, and an inline SHIFT right after each write
                   uses the new length.
comp_mixed         Even endpoints compressed and odd ones uncompressed.
                   Broadcast SHIFTs in either format are taken by one half
                   and refused with a format error by the other, and group
                   SHIFTs serve each half in its own mode.
comp_sizes         One endpoint for each combination of ``E`` at 1 and 64,
                   ``L`` at 1 and 1,000, ``CI`` at 1 and 8 and ``W`` at 0
                   and 63, two of each, unknowns in half of them.
comp_axi_err       AXI read error inside a compressed packet. The cut
                   pattern logs nothing and sets the abort error.
comp_frame         Framing errors in the chain-mask words, in the warm-up and
                   in the shifts, each at a few endpoints of a broadcast.
comp_lock          Software lock in the middle of a compressed SHIFT. No
                   shift or capture from the edge after the lock rises,
                   then power-on reset and new patterns.
comp_reset_func    Functional reset alone in the middle of a compressed
                   SHIFT, with a START set up in the release cycle.
comp_reset_por     Power-on reset alone in the middle of a compressed SHIFT.
                   A START set up in the release cycle is refused.
comp_reset_tap     TRST and Test-Logic-Reset during compressed SHIFTs, with
                   an IDCODE scan right after each TRST.
comp_encode        Three patterns encoded by ``dv/comp/kd_comp_encode.py``
                   from 640 care bits each. Every care bit is at its chain
                   position at the capture of every endpoint.
perf_comp_short    The throughput case of 2.4 with three patterns.
=================  ==========================================================

2.3 Running
-----------

``make -f dv/tb_scan/scan.mk test-scan`` runs the uncompressed and compressed
tests with seed 1, and ``SCAN_SEEDS`` lists more seeds. ``make -f
dv/tb_scan/scan.mk perf-comp`` runs the throughput case with twelve patterns
and prints ``SHIFT_UTIL``.

2.4 Results
-----------

The throughput case broadcasts compressed patterns with ``CI`` = 4, ``W`` =
8, S, E and M and a chain mask to 32 endpoints of 64 chains of 1,000, fed by
AXI at a latency of 200 ± 50 cycles with ARREADY at 50% and RVALID at 60%.
The figure is the lowest over the 32 endpoints of the shift cycles divided
by the cycles from their first shift to their last. Every test of 2.2
passed with seeds 1 to 8, and the uncompressed tests of ``test-scan`` still
pass with seeds 1 and 2. The measured figure is given in the following
table.

=========================================  ==========  ==========  ==========
Measurement                                Target      Result      Target run
=========================================  ==========  ==========  ==========
Endpoint shift cycles, twelve patterns     at least    97.8%       perf-comp
                                           90%
=========================================  ==========  ==========  ==========

2.5 Open questions on the specification
---------------------------------------

* The throughput target does not say whether the 90% holds for each
  endpoint or for the endpoints together. The test applies it to the lowest
  endpoint.
* The throughput target does not give ``W``. The test uses 8, the value of
  the encoding target.
* A lock abort sets the endpoint's abort error, but only power-on reset
  unlocks a quadrant and it clears the logs, so the bit cannot be read at
  the top level by a READ after the lock. The compressed-mode test checks
  the chain state instead. The logic BIST lock test reads the bit in the
  answer of a READ held over the segment, which the abort sends.

3. Logic BIST
=============

3.1 Testbenches
---------------

Logic BIST is tested on its own endpoint bench ``tb_kd_scan_ep_lbist``,
which shares the harness, core model and packet tasks of the other two
endpoint benches, and on the quadrant bench of section 2. Both take their
expected values from ``kd_lbist_ref_pkg``, written from the endpoint
specification, section 4. The model types the MISR, the segment sequence,
the saved PRPG state and the refusals from that section and uses only
``kd_comp_ref_pkg`` (itself typed from the specification) for the
generator, phase shifter and compactor. Each bench extends the model's core
class with its own core model's capture function.

Every wait of the endpoint bench and the compressed-mode bench goes through
the harness's ``wait_step``, which ends the run with the name of the wait
when it passes 1,000,000 cycles, well before the cycle watchdog. The logic
BIST bench bounds its own waits at 2,000,000 cycles in the same way.

``make lbist-ref`` runs the model alone on the worked example of section
4.6 and checks every PRPG state, chain input, unload bit, compacted byte
and MISR value, the saved state 0x5AAD745A, the signature 0x0098F1FF and the
22-cycle length. ``make lbist-example`` computes the same example from the
specification in Python and checks that the document holds its figures.

The endpoint bench checks ``o_shift_en``, ``o_scan_en``, ``o_cap_en`` and
``o_scan_in`` in every cycle of every segment, and every word of every
answer. The delay from the input port to the parser is not visible at the
ports, so each segment's cycle 0 is placed two cycles before its first
shift, and a second start into an idle endpoint must find cycle 0 in the
same place. The core model checks the whole chain state at every capture.

3.2 Tests
---------

The endpoint bench's cases are given in the following table. Each runs with
a seed, a cycle watchdog and one PASS or FAIL line.

==============  ===============================================================
Case            Checks
==============  ===============================================================
lbist_config    Reset values, legal and illegal LB_COUNT and LB_CTRL words,
                every refusal of 4.7 (locked, seed zero, P zero, continue
                after reset, after an abort and after a refusal), a start as
                the registered lock rises, PASS, FAIL, CONT and REFUSED,
                CHAINS and LENGTH written in the start's packet, a
                continue with other CHAINS and LENGTH, a refused start after
                a completed segment (CONT cleared, DONE, MISR, pattern total
                and an earlier format error kept) and a continue with
                LB_SEED zero.
lbist_sig       Signatures and pins over every E in {1, 2, 31, 32, 33, 63,
                64} with every L in {1, 2, 31, 32, 33, 1000} at P of 1 to 3,
                P = 100 on a subset and P = 65,535 once, random D and G,
                and runs of one to three segments that must equal one
                segment of the same total P. Capture mode and session mask
                take turns over consecutive runs, so every E, L and P of 1
                to 3 meets all four pairs.
lbist_busy      Three segments. In the first, SHIFTs of a wrong length,
                with framing errors and with an abort, and CAPTUREs with
                and without payload, set the busy and abort errors and no
                format error. In the second, a CONFIG of odd length holding
                a stop is ignored whole with the format error only. In the
                third, pairs of every register and illegal pairs set the
                busy and format errors. ``o_ready`` stays high throughout,
                nothing takes effect, and packets to other endpoints and a
                broadcast SHIFT are included.
lbist_read      A held READ answered at the segment end, a newer READ
                replacing it with the merge count, busy errors of later
                packets in the snapshot, a READ before and after a stop, a
                READ taken in the end cycle and answered in its place, and
                READs cut by an abort or a framing error, which are not
                held.
lbist_stop      Stops in a load, in a capture sequence and at its first
                cycle, just before a capture, at and after the last shift,
                one cycle before the segment end, in the end cycle, between
                the two launch-off-capture pulses and while idle. The
                parser's wait, the end-time bound in every case (from a held
                READ or a READ right behind the stop), the MISR and pattern
                total, and the refused continue.
lbist_lock      The lock in a load, around a capture pulse, at the last
                shift and in cycle 0, and a stop and the lock in one cycle.
                Pins gated in the cycle the lock rises and over the whole
                lock, the abort error, and the segment end within four
                cycles in every case (from a held READ or a READ as the lock
                rises).
lbist_reset     A functional reset in a load and in a capture sequence, then
                a start, a continue (refused) or a SHIFT first. The core
                outputs must be low in reset.
lbist_logs      Start clears the logs and keeps the pattern counter; a
                failing compare sets STATUS bit 0 and FAIL; CTRL clear and a
                mode change clear them; CONT survives; a continue after a
                compressed SHIFT between segments equals one segment.
lbist_detect    1,000 single capture faults a seed (stuck at 0 or 1, or
                inverted) in chains that are not blocked. Every fault that
                the model shows changes the compacted unload stream must
                change the signature.
lbist_unknown   Unknown capture bits only in blocked chains, the first of
                a case in a blocked chain below E. Two runs with opposite
                draws must give the model's signature, and a case in which
                no unknown bit reaches the unload fails.
==============  ===============================================================

The quadrant bench records every answer word at the hub's ring input and
the cycle in which each endpoint's own answer header leaves its ring
output. Every held answer must leave after its segment end. The quadrant
tests are given in the following table.

================  =============================================================
Test              Checks
================  =============================================================
lbist_bcast       One broadcast CONFIG starts a segment on all 32 endpoints.
                  An inline READ and then a tagged broadcast READ are held,
                  the second replacing the first, and the 32 answers carry
                  the model's signatures.
lbist_subset      A segment on a group of endpoints while SHIFT packets serve
                  the others. Packets to running endpoints are consumed with
                  the busy error, and a broadcast SHIFT takes effect at the
                  others only.
lbist_stop        A stop in a segment, in a packet that also writes DEAD,
                  which must take effect after the segment end, so the
                  CAPTURE right behind it runs with the new D. A CHAINS write
                  and SHIFTs follow and take full effect. The segment keeps
                  its sequence until the cycle after the stop enters, no
                  shift comes more than 34 cycles after that, and no capture
                  sequence but the CAPTURE's begins after the stop is taken.
                  The parser's wait is bounded as in the endpoint
                  specification: it takes the flit after the stop pair
                  within C + 6 cycles and then one flit a cycle as they
                  arrive, so the CAPTURE's sequence must begin within
                  C + 10 cycles of the cycle the stop pair is taken, or later
                  only as far as its flits arrived later, else the test
                  fails with "stop wait". The cycle the stop is taken is its
                  port cycle plus the port-to-parser latency, measured on a
                  CAPTURE sent to the idle endpoints before the segment.
                  The stop packet and the CAPTURE are fetched as two
                  descriptors, which reach the root without a gap, so the
                  CAPTURE's flits wait in the input FIFO while the parser
                  waits.
lbist_lock        The software lock in a segment gates the pins in the cycle
                  it rises, and the sequence is kept up to the lock. The held
                  READ is answered at the abort with ABORTED and the abort
                  error, compared at the hub's ring input because power-on
                  reset clears the response FIFO. After power-on reset a
                  continue is refused and a new segment passes.
lbist_reset       A functional reset in a segment, with the sequence kept
                  until the reset and no answer at the hub before it, then a
                  program started by an APB write in the first cycle after
                  the reset, whose continue is refused, whose READ shows
                  REFUSED alone with LB_PATTERNS and LB_MISR zero, and whose
                  new segment passes.
lbist_por         Power-on reset alone in a segment, with the sequence kept
                  until the reset and the held READ never answered. The APB
                  START in the first cycle after the reset is refused
                  because the quadrant relocks, and an IDCODE scan leaves
                  Test-Logic-Reset at the first TCK edge that follows TMS.
                  Once the lifecycle read has unlocked the quadrant, the
                  program runs as in lbist_reset.
lbist_trst        TRST alone in a segment of 32 patterns. Before it a REGACC
                  read of ID is shown answered by the next capture, and a
                  second read leaves its answer in the host view. After the
                  reset
                  an IDCODE scan leaves Test-Logic-Reset at the first TCK
                  edge that follows TMS, an APB read starts in the first
                  i_clk cycle after the reset ends and finds the processor
                  running, the next REGACC capture shows the host view
                  cleared, and a REGACC read finds the processor running.
                  The reset and these accesses fall inside every endpoint's
                  segment, which must keep its whole sequence, and the held
                  READ must be answered after the segment end with the
                  model's words, PASS at every core without defects.
lbist_tlr         As lbist_trst, with five TMS highs from Run-Test/Idle in
                  place of TRST.
lbist_continue    A compressed SHIFT between two segments, and a continue
                  that gives the one-segment signature.
lbist_field       The field-use program: three idle slots signalled on a sync
                  input, one segment in each by broadcast CONFIG (a start and
                  two continues), a wait for the 32 answers after each, the
                  final signatures against the model, and SHIFTs to the
                  endpoints outside the LBIST set with their compares, which
                  must shift during every segment.
perf_lbist        32 endpoints started by one broadcast CONFIG, 64 chains of
                  1,000, P = 100, D = 2. Each segment end, bounded by the
                  departure of its held answer, must come within
                  (P+1)L + P(C+4) + 64 = 101,964 cycles of its start pair,
                  and all 32 answers must reach the response FIFO within
                  512 cycles of the last end.
================  =============================================================

3.3 Running
-----------

``make test-ep-lbist`` runs the endpoint cases on ``FAR_SEEDS``, and
``make lbist-sig``, ``lbist-detect`` and ``lbist-unknown`` run one case
each. ``make lbist-ci``, run by ``make ci``, runs the model check and every
endpoint case on seed 3. ``make -f dv/tb_scan/scan.mk scan-lbist`` runs
the quadrant tests and ``lbist-field`` the field-use program on three
seeds, and ``perf-lbist`` the time target on ``PERF_LBIST_SEEDS`` (seed 1
unless set). ``test-scan`` runs short forms of each.

3.4 Results of the quadrant scan bench
--------------------------------------

The full scan bench was built as CI builds it, with coverage, and every
``test-scan`` case was run on seed 1 by ``make COVERAGE=1 BUILD=build/cov
test-scan``. The build took 14 minutes 44 seconds of wall time, 918 s of
user and 22 s of system CPU time and a peak resident set of 10,039,104 KB
(9.6 GiB) on the shared machine. All 32 cases passed in 7 minutes 45
seconds, with the cycle counts given in the following table.

================  =======  ================  =======
Case              Cycles   Case              Cycles
================  =======  ================  =======
matrix            61,734   comp_reset_tap    17,716
deliver           7,076    comp_encode       9,568
axi_err           16,527   perf_comp_short   8,475
fetch_dest_mask   13,501   lbist_bcast       10,544
rsp_drop          11,307   lbist_subset      15,160
bcast_read        6,041    lbist_stop        27,166
inline_read       11,121   lbist_lock        21,568
tlr               7,362    lbist_reset       18,910
format            6,017    lbist_por         19,530
comp_bcast        14,468   lbist_trst        22,442
comp_mode         18,207   lbist_tlr         22,463
comp_mixed        8,383    lbist_continue    17,101
comp_sizes        117,886  lbist_field       32,677
comp_axi_err      11,872   perf_lbist_short  10,413
comp_frame        6,754
comp_lock         12,559
comp_reset_func   10,661
comp_reset_por    11,200
================  =======  ================  =======

The logic BIST reset cases and lbist_stop were also run on seeds 2 and 3
on the same build. Every run passed, with the cycle counts given in the
following table.

============  =======  =======  =======
Case          Seed 1   Seed 2   Seed 3
============  =======  =======  =======
lbist_por     19,530   20,253   19,053
lbist_trst    22,442   22,022   22,187
lbist_tlr     22,463   22,052   22,198
lbist_stop    27,166   25,623   25,548
lbist_reset   18,910   19,631   18,431
============  =======  =======  =======

An earlier run of every case failed lbist_trst and lbist_tlr, whose first
REGACC scan after the boot missed the two TCK edges that the TAP holds in
Test-Logic-Reset after power-on reset (control path specification, section
3.1), so the Capture-IR check failed. The bench now clocks those edges
first.

Each check was run once against a deliberate fault in the bench, which was
then removed. The lbist_stop faults were run on a build whose dispatcher
held lbist_stop alone. The faults and the checks that caught them are given
in the following table.

==================================  ============  ===========================
Fault                               Case          Failing check
==================================  ============  ===========================
Routers and endpoints kept out of   lbist_por     32 answers at the hub
power-on reset                                    after the reset, none
                                                  expected
Functional reset held with TRST     lbist_trst    PROC_STATUS idle right
                                                  after TRST, segments cut
Five TMS highs left out             lbist_tlr     IDCODE after the reset,
                                                  REGACC capture with done 1
Stop wait bound cut to x + 1        lbist_stop    stop wait at all 32
                                                  endpoints, seeds 1 to 3
Stop wait bound cut by 7 cycles     lbist_stop    stop wait at all 32
                                                  endpoints, seed 1
``o_pready`` high in reset          lbist_reset   hub handshake output high
                                                  in reset
Router readies checked from the     lbist_reset   router input ready high in
first edge of reset                               reset
==================================  ============  ===========================

In lbist_stop the stop packet and the CAPTURE behind it are fetched as two
descriptors. They reach the root without a gap (Pattern fetch, network
root and response sink, section 2.3), so the CAPTURE's two flits are in the
input FIFO while the parser waits after the stop. On seeds 1 to 3 the
CAPTURE began at most 10 cycles after the stop pair was taken and at least
6 cycles after its mask flit reached the parser, so its start was set by
the wait. That puts the parser's wait at 6 cycles or less, against C + 6
with C of 6, 5 and 3. No capture sequence was running at the stop on these
seeds, and a bound cut by 6 cycles still passed on seed 1, so a wait longer
than the RTL's by up to C cycles outside a capture sequence is not caught.
With the CAPTURE sent inline, as the case was built before, it arrived
after the wait had ended, began 1 cycle after its mask flit reached the
parser, and the case passed with the bound cut to x + 1.

4. Engine ports of the BIST scheduler
=====================================

4.1 Testbenches
---------------

The March controller, the interconnect engine and the fuse controller are
tested at their scheduler ports on their own unit benches, with the
testbench in the place of ``kd_bist_sched``. The March bench
(``kd_mbist_tb``) keeps its five RTL collars and SRAM models. Its monitor
records the start ready, the injection ready and the op-bus command of every
cycle, and lists the takes, the end reports with their results and the
cycles in which done rises. A case fails when an end report comes in a cycle
in which done does not rise with the done event, and when the start ready
is high while locked, while held or from the second cycle of a reset on, or
in the cycle after a take. The interconnect bench has the same monitor, with
the cycles in which ``o_d2d_test_en`` rises in place of the op bus.

A collar left out of a run is compared before and after it. The comparison
covers the nine read-back words from RB_STATUS to RB_FIRST_BITS (fail state,
analyser verdict, spare words and first fail), every word of its SRAM model
including the spare rows and columns, and its count of SRAM accesses, which
must not move. Faults are planted in such collars before the run, so a run
that reached one would change its read-back words, the log, FAIL_MASK and
LATE_MASK. The selected collars are checked against the March reference
model run on the selected memories only, and each must see every operation
of every pass at its own depth. The op-bus record of a run must show the
commands of the memory select section of the March specification, and the
length of a run on a mask of *s* collars is compared with the same run on
all collars.

4.2 Tests
---------

The March cases are given in the following table.

==============  ==============================================================
Case            Checks
==============  ==============================================================
memsel          An analysis on every collar with random faults (MEM_SEL at
                its reset value, the commands and cycles as before), a CTRL
                apply, new faults everywhere, then the same analysis on a
                random mask written to MEM_SEL. Algorithm, depth, background
                and mask come from the seed.
memsel_sched    The same with the mask loaded by a scheduled start, and one
                end report with the run's result.
memsel_repair   A two-pass repair run on every collar, an analysis that
                leaves every analyser with an unmerged verdict, then a
                two-pass repair run on collars 1 and 2 and random collars
                above the bench. APPLY reaches only the selected collars and
                the run takes 1 + 3(*s* - 1) cycles more. Odd seeds start it
                through the scheduler port, even seeds through CTRL.
memsel_zero     MEM_SEL reset value and read-back, a CTRL start with MEM_SEL
                zero refused with nothing issued, a MEM_SEL write in a run
                refused, a scheduled start with an empty mask in March and
                analysis modes (ABORT, NOP, the sweeps, RUN_END, a pass one
                cycle after the full mask in March mode and 28 cycles before
                it in analysis mode, no collar touched), and MEM_SEL after a
                controller reset.
sched_ready     Start ready after a controller reset, while idle with valid
                low, under the fuse hold and the lock (a held valid is taken
                in the cycle either falls), through a scheduled run and a
                direct run (the queued start is taken in the cycle after
                done), around a register read-back and an injected READBACK,
                and after CTRL apply and clear soft repair.
sched_end       Pass, fail, a fault in an unselected collar only, a late
                pass, the scheduler abort in mid-run (ABORT two cycles and
                done three cycles later), in the take cycle (only the ABORT
                reaches the collars) and from five cycles before the natural
                end to one after it, CTRL abort and the lock in a scheduled
                run, the scheduler abort in a direct run and while idle, and
                a controller reset in a scheduled run (no report).
sched_own       While owned, CTRL start, abort, apply and clear soft repair
                (with and without clear log) and RB_SEL answer error and
                change neither the op bus, STATUS, RB_SEL, RB_DATA nor the
                spares. MODE, MEM_SEL, LOG_POP and clear log alone are
                accepted. A CTRL abort of an owned run is refused, the run
                reports when the ownership falls in it, and CTRL abort is
                accepted again. Without ownership the same writes act.
sched_collide   A take with a request in the same cycle: CTRL start (owned
                and not), apply, clear soft repair, RB_SEL, owned CTRL
                abort, MODE, MEM_SEL, UCODE0 and DEPTH writes, LOG_POP,
                clear log, and STATUS and MEM_SEL reads. Then CTRL abort and
                the scheduler abort in the take cycle, an injection waiting
                in the take cycle, and the fuse hold rising in the cycle
                after the take with a fuse READBACK waiting.
==============  ==============================================================

The interconnect cases run in two processes, given in the following table.

==============  ======================  ======================================
Test            Cases                   Checks
==============  ======================  ======================================
sched_port      ict-sched-ready         Start ready after reset, under the
                                        lock (a held valid taken as it falls),
                                        through a scheduled run and behind a
                                        direct run
                ict-sched-end           Clean, failing and random scheduled
                                        runs against the model, too many
                                        faulty nets reported as a fail at
                                        done, and a direct run of the same
                                        length with no report
                ict-sched-abort         Scheduler abort in mid-run, in the
                                        take cycle and from four cycles before
                                        the natural end to one after it, CTRL
                                        abort, the lock in mid-run and in the
                                        cycle after the take, the lock in the
                                        cycle before done in a direct and a
                                        scheduled run, scheduler aborts
                                        outside a scheduled run, and a reset
                                        in a scheduled run
sched_own       ict-sched-own           CTRL start and abort refused while
                                        owned (idle and busy), other
                                        registers accepted, ownership falling
                                        in a run, and a direct run when not
                                        owned
                ict-sched-collide       Requests in the take cycle: CTRL start
                                        (owned and not), owned CTRL abort,
                                        CONFIG and SETTLE writes, RES_DATA,
                                        RES_AUX and LANE_DATA reads, STATUS
                                        and CONFIG reads, a RES_ADDR write,
                                        and CTRL abort not owned
==============  ======================  ======================================

The fuse cases are prog_block (the program command refused with
``PROG_ERR_BLOCKED`` and no fuse read, pulse, op-bus command or interrupt,
``PROG_ERR_LOCKED`` when also locked, the timing registers, ARRAY_DATA and
the lifecycle lock unaffected, and a command accepted before the block rises
programming its block) and prog_block_crc (``PROG_ERR_BLOCKED`` ahead of a
sticky boot CRC error, then ``PROG_ERR_CRC`` once unblocked).

The boot and program results of the cases boot_overrun, prog_changed,
prog_void and boot_void are compared with a reference walk of the fuse image
(``boot_walk`` in ``kd_fuse_ref_pkg``, also used by the quadrant fuse cases). boot_overrun boots headers whose
length runs past the region, including lengths of 1,024 and 2,048 words and
one behind a good block, and one that ends exactly at word 511. prog_changed
adds a spare between the program command's walks and, in a second command,
drops one, and checks that NEXT_FREE moves past the planned block and that a
retry programs its block there. prog_void ends one command with
``PROG_ERR_VERIFY`` through a weak payload bit and another with
``PROG_ERR_CHANGED``, and checks the void header, NEXT_FREE, a boot with no
error and a later command that succeeds and is applied at the next boot. It
also covers a weak bit in the header's bits field (NEXT_FREE 512 and
``PROG_ERR_FULL`` until a boot) and a weak void bit (a damaged block, a boot
CRC error and ``PROG_ERR_CRC``). boot_void boots a block, two void blocks, a
damaged block and a block, then the same with a wrong marker after them.

reset_recover places a functional reset of one to four cycles at every cycle
of a boot read and its idle cycle, of a payload pulse of a program command
and its recovery, and of a lifecycle lock pulse and its recovery. A reset at
one cycle of the first header pulse and of its recovery leaves a blank region
or a header of one bit. T_PULSE is 32 and T_RECOVER is set below or above its
default before each command. The eFuse model requires 8 idle cycles between
the release and the next access, and the bench checks every strobe width and
``o_busy``. Each boot is compared with the reference walk of the image that
the reset left, together with BOOT_CYCLES, LIFECYCLE and the timing registers
at their defaults.

4.3 Running
-----------

``make test-mbist`` runs the March cases on the seeds listed in
``MBIST_TESTS`` (memsel on 201 and 202, memsel_sched on 203 and 204,
memsel_repair on 205 and 206, and the other cases on 207 to 211).
``make ict-ci`` runs sched_port and sched_own on ``ICT_SEED`` and
``make test-fuse`` runs the fuse cases on seeds 1 and 7.

4.4 Results
-----------

The new cases were run on the unit benches built from this revision, each
on the seeds of 4.3, together with the earlier March cases on their seeds
(random on 101 to 103 only) and ``make ict-ci`` with ``ICT_SEED`` 1. The
earlier cases still pass, and March C- still takes 41,005 cycles with
MEM_SEL at its reset value. The fuse cases and the March cases memsel,
memsel_sched, memsel_repair, sched_end, sched_own and sched_collide pass, as
do ict-sched-ready, ict-sched-end, ict-sched-own and ict-sched-collide.
ict-sched-abort first failed on seed 1 in cycle 26,498, where a scheduled
abort two cycles before done, on a failing run, left STATUS at 0x24
(aborted and fail). A scheduled run now drops fail when it is aborted, and
the case passes with ``ICT_SEED`` 1 and 5. A direct run keeps fail there, as
the release RTL did, and the interconnect specification now says so. In
analysis mode memsel_zero found the empty-mask run ending 28 cycles before
the full-mask run (cycle 5,502), where the memory select section gave one
cycle after it. That holds in March mode only. The section now gives the end
for each mode, and the case checks it. The remaining failures are given in
the following table. They are design or
specification faults, and the cases stay in the suites as known issues.

=================  ===========================================================
Case               Failure
=================  ===========================================================
memsel_zero        A scheduled start with an empty mask in March mode sets
(seed 207, cycle   the analyser done bit (RB_STATUS bit 1) of collar 0, whose
2128)              depth equals DEPTH, from 0x100200 to 0x100202, although no
                   collar is in test and a RUN_END out of test must have no
                   effect. The bit is the analyser verdict of the March-mode
                   run before, which the collar finishes in every mode. With
                   collar 0 read six times more before the record, the bit
                   rises between cycles 784 and 799, after that run's done
                   in cycle 761, and the March-mode check passes.
=================  ===========================================================

4.5 Open questions on the specification
---------------------------------------

* The start ready of both engines is a register with a synchronous reset,
  so it can be high in the first cycle in which ``i_rst_n`` is low. The
  specifications do not say what a take in that cycle means. The scheduler
  shares the reset, so the benches check the ready only from the second
  cycle of a reset on.
* How long a read-back counts as in flight is not given to the cycle. The
  March bench requires the start ready low from the cycle after the RB_SEL
  write or the injected READBACK up to its answer, and high again within two
  cycles of it. On this revision it is high in the cycle after the answer.
* The injection port accepts a command in the cycle in which done rises.
  The bench accepts that, because the run has issued its last command by
  then.

5. BIST scheduler
=================

5.1 Testbench
-------------

The scheduler is tested on its own bench ``kd_sched_tb`` (``dv/unit/sched``)
against ``kd_sched_ref_pkg``, a reference model written from the scheduler
specification without the RTL package's tables. The model is stepped once a
cycle from what the bench sees at the scheduler's ports (engine ready
signals, end reports, root takes and answers) and predicts every output in
every cycle, including every register answer, so each start and each result
is checked in the cycle it happens. After every batch the bench reads back
all registers of all 16 jobs and compares them with the model.

The bench holds four March controller models and an interconnect model with
random duration, result and ready, engines that never answer, end reports in
the cycle of a timeout or an ABORT, late reports after a job is lost and
reports from engines no job holds. A root model takes the third source's
requests and words with random delays after a stream of packets requested
before RUN. 32 endpoint models behind a sink-tap model answer the
scheduler's READs with segments of random length, refusal, a busy error
from a segment begun before RUN, a fail, an abort on stop, or no answer.
A monitor adds up the weights of the running engines and endpoint segments
seen at the ports, fails when the sum exceeds BUDGET, and checks that taken
starts are at least max(3, STAGGER) cycles apart.

The directed cases of events that meet run with fixed delays and place each
event in the cycle that the meeting needs: an engine's report, an endpoint's
answer pulse or an engine's start ready is set to a chosen cycle, and a
register request or the lock is driven in a chosen cycle. Each case checks
from the port events that the meeting took place in that cycle, and its log
prints every port event with its cycle (``TRACE``) and one ``MEET`` line per
meeting. For the stop time the root and endpoint models answer a stop packet
as late as the stop time of the scheduler specification (section 5.4)
allows, with a capture sequence of 767 cycles. Every endpoint of the mask
sends the answer to its held start READ and then the one to the stop READ,
and the 2N answers reach the sink 12 cycles apart. Because an endpoint's
counted answer always comes before the answer to its stop READ, the last
counted answer is the (2N-1)th, 1,608 cycles after the stop request for 32
endpoints, which is 12 cycles inside the bound of 1,620. A reset can be
applied to the scheduler alone, with the engine and endpoint models running
on.

5.2 Cases
---------

The cases are given in the following table. Meetings are those of the
scheduler specification, section 9.

=================  ============================================================
Case               Checks
=================  ============================================================
basic              One job of each kind, passed
results            Every result of every kind, the logic BIST error result of
                   a refused and of a busy endpoint (BS-1)
refuse             Jobs refused at RUN: illegal kind or target, weight above
                   BUDGET, empty mask
stagger            STAGGER of 0, 1, 3, 4, 37 and 1,023 between taken starts,
                   and 1,024 refused
barrier            A barrier job held until every job above it has ended
stop_on_fail       The batch stopped by a failing job, pending jobs skipped
sof_abort_lock     A stop-on-fail job ended by ABORT and by the lock
release_idle       RELEASE with no held charge during a batch
release_held       RELEASE of a lost March job beside a running logic BIST job
lost               A job lost at its second timeout, its charge held into the
                   next batch and released by a late report (BS-4)
abort              ABORT with jobs pending, running and stopping
lock               The lock in mid-batch, RUN refused while locked
reset              A functional reset in mid-batch, a register access in the
                   first cycle after it
regs               Reset values, illegal writes, writes refused during a batch
meet               Meetings of a report with a timeout, a second timeout and
                   ABORT on March and interconnect jobs, of a timeout, a batch
                   end and a late report with ABORT or RUN, stray reports and
                   answers
meet_lock_end      A March report, an interconnect report while stopping and
                   a logic BIST last answer in the lock cycle end ABORTED, a
                   pending job is skipped, a stop-on-fail job sets STATUS bit
                   2, and ``o_irq_done`` pulses in the next cycle
meet_lock_write    Table writes in the lock cycle: an ended entry is written
                   and reads IDLE with cleared start and end cycles, while a
                   held entry and a write during a batch answer error
meet_sof_take      A start taken in the cycle of a stop-on-fail job's failing
                   report runs, as does one taken a cycle earlier. One made
                   ready a cycle later is withdrawn and skipped
meet_timeouts      Five jobs of every kind time out in one cycle, both abort
                   pulses follow in the next, and the three stop packets go
                   in job order
meet_stop_wait     A logic BIST start issued in the first cycle of another
                   job's waiting stop goes first, and so does one issued a
                   cycle earlier. One eligible a cycle later follows the stop
meet_release_late  RELEASE in the cycle of a lost March job's late report and
                   in the answer cycle of a lost logic BIST job's late answer:
                   released once, still LOST, LOAD zero, and the engine or
                   endpoint serves the next batch
meet_answer        A logic BIST last answer a cycle before, in and a cycle
                   after the timeout cycle, the second timeout cycle and the
                   ABORT cycle, with no stop packet where the answer wins
stop_timeout       STOP_TIMEOUT reset value, writes, a refused zero and writes
                   refused during a batch. ABORT of jobs with timeout zero
                   whose endpoints or controller never answer ends them LOST
                   at STOP_TIMEOUT and ends the batch. A nonzero own timeout
                   wins, an abort report three cycles after its pulse ends
                   ABORTED with STOP_TIMEOUT 3 and LOST with 2, and the
                   default of 4,096 applies after reset
stop_time          A logic BIST job on 32 endpoints, stopped with the network
                   answering as late as the stop time allows. With a timeout
                   of 1,620 (the bound) or 1,608 (the model's stop time) it
                   ends TIMED_OUT, with 1,607 LOST. Through STOP_TIMEOUT after
                   ABORT, 1,620 ends ABORTED and 1,607 LOST
run_release        RUN with RELEASE while two entries hold charges: they stay
                   LOST with their start and end cycles and batch number, the
                   released controller and endpoint serve the batch's jobs,
                   and the next RUN arms the entries
engine_flags       Continue and compare on March and interconnect jobs are
                   stored and read back, and change no start or result
first_cycle        A RUN, a STATUS read or a STOP_TIMEOUT read, a March and
                   an interconnect report and an answer pulse, all in the
                   first cycle after a reset of the scheduler alone and after
                   the lock, and an answer pulse in the last cycle of the
                   reset or the lock
fuse               A March job held by the fuse controller's busy
random             Seeded batches of every kind and result
=================  ============================================================

5.3 Running
-----------

``make test-sched`` runs every directed case on its own seed and four random
seeds of 100 batches. ``make sched-schedule`` runs ten seeds (201 to 210) of
100 batches. A quarter of the random batches set STOP_TIMEOUT to a random
value from 3 to 800, and the others to its reset value. A random batch that
still runs 60,000 cycles after its RUN is aborted, and it must then end
within its longest second timeout and 6,000 more cycles, or the case fails.
Resets of the TCK domain have no port on this bench and are tested on the
quadrant bench (section 6).

5.4 Results
-----------

The latest runs are given in the following table. They were made on the
RTL with STOP_TIMEOUT, on a shared machine, and the CPU times are user
seconds. The before figures are those of the bench without the later cases,
run just before or after the after figures at the same machine load.

======================  ======================================================
Run                     Result
======================  ======================================================
``test-sched``          32 of 32 cases pass, with their 32 ``-job-batch``
                        lines. 19.5 CPU-seconds against 20.4 for the 20 cases
                        before, at a load of about 14, and 34.5 against 34.1
                        at a load of about 20. The build took 196
                        CPU-seconds against 146 at a load of about 20, and
                        177 at 15. With every test in one process it took
                        281
``sched-schedule``      10 of 10 seeds pass, 1,000 batches with 5,480 starts
                        and 6,901 job ends: 3,029 passed, 856 failed, 143
                        aborted, 505 error, 779 timed out, 142 lost and 1,447
                        skipped. 58.1 CPU-seconds. Seeds 301 to 324 of 100
                        batches and seeds 31 to 35 of every later directed
                        case pass too
Checks that can fail    In a copy of the bench with every expectation of the
                        twelve later cases inverted, 303 of 303 executed
                        checks failed. A copy of the model without the
                        second timeout of STOP_TIMEOUT disagreed with the RTL
                        in ``stop_timeout`` in the cycle of the first loss.
                        With the limit after ABORT set to zero, the random
                        cases failed on all four seeds of ``test-sched``
                        (one to four batches each), so that check runs there
======================  ======================================================

6. BIST scheduler at quadrant level
===================================

6.1 Testbench
-------------

The quadrant scheduler testbench ``kd_sched_top_tb`` holds ``kd_top`` with
every engine that a batch can name. It reuses the models of the other
quadrant benches by instantiation, as given in the following table.

=========================  ==================================================
Part                       Behaviour
=========================  ==================================================
Network                    Four routers, 32 endpoints and a core model of 64
                           chains behind each, on the response ring
Ring relay                 One relay between the last endpoint and the hub.
                           A test can hold it, so the answers of stopped
                           endpoints stay on the ring past a second timeout
Ring gates                 A test can close the ring output of any
                           endpoint, which holds back its answers and those
                           of every endpoint before it on the ring
Memories                   128 collars with SRAM models (``kd_mem_slot``).
                           Even memories are 64×8 with two spare rows and
                           one spare column, odd ones 128×16 with four and
                           two, read latency 1 and 2
eFuse and package          The eFuse macro model with blank fuses, and the
                           die-to-die package model with optional shorts
Hosts                      APB and JTAG masters, the AXI memory with a
                           settable latency, and processor programs built
                           with ``kd_asm_pkg``
Endpoint mirrors           ``ep_ref`` of the scan reference package per
                           endpoint, which gives each segment's signature
Scheduler model            ``kd_sched_ref`` stepped every cycle
Budget monitor             Engine activity at the ports, charged per job
                           from the starts seen at the ports
=========================  ==================================================

Because the handshakes between the scheduler and its engines are inside
``kd_top``, the reference model is fed from the scheduler's own input ports
through hierarchical references. These references feed the model only. No
check compares the model with the scheduler's outputs. The checks compare
the model with the registers read over APB and with the pins of the
quadrant.

The budget monitor works from the ports and from the job table that the
test wrote, never from the model or the scheduler's registers. It samples
every cycle at the falling edge. An engine is active in a cycle when its op
bus carries a WRITE or READ (under the lock as well), when
``o_d2d_test_en`` is high, or when an endpoint's core sees its shift or
capture enable. Each active engine is charged with the weight of the job
whose start the monitor saw at that engine's port, as given in the
following table.

===================  ===========================  ===========================
Engine               Start seen                   Job charged until
===================  ===========================  ===========================
March controller     Start handshake at the       The controller's end report
``k``                scheduler port, with
                     ``o_mb_mem_sel``. The job
                     is the lightest entry for
                     ``k`` and that mask not yet
                     started in the batch
Interconnect engine  Start handshake, with        The engine's end report
                     ``o_d2d_test_en`` rising
                     three cycles later. The job
                     is the lightest interconnect
                     entry not yet started
Endpoint ``e``       A start CONFIG packet to     The endpoint's answer with
                     ``e`` at the root's output,  that tag at the hub's ring
                     then the tag of the          input
                     scheduler READ behind it,
                     which names the job
===================  ===========================  ===========================

A start with no handshake, or with no scheduler READ behind it, is a direct
run, which a test must declare and which carries no weight. Activity on an
engine with no start seen, or after its end, is an error. A job stays
charged for five cycles after its engines were last active, which bridges
capture and element gaps. The hold can never reach a job admitted on the
charge that an end released: that job is picked from the cycle after the
end at the earliest, offered two cycles later (``SCH_PICK_DELAY``) and
active no sooner than three cycles after its take (the first WRITE after
RUN_START, or the test drive), while an engine ends no earlier than its last
active cycle. So the sum never exceeds what a correct scheduler holds, and
it must not exceed BUDGET in any cycle of any test. Activity seen before
the tag of its start is checked when the tag arrives.

The monitor cannot tell which of several entries of one kind, controller
and mask a handshake started, and charges the lightest (the result line
counts such ambiguous starts). It charges nothing for a lost job whose
engine has gone quiet, although the scheduler holds its charge, for an
engine that idles more than five cycles inside a run (between repair
passes), or for a direct run.

The monitor also checks that every March take puts RUN_START (all collars
selected) or ABORT (a partial selection) on its op bus two cycles later and
that the test drive rises three cycles after every interconnect take,
unless an abort pulse comes in the take cycle or the next. Consecutive
takes of a batch, counted from the handshakes and from the root's takes of
the scheduler's start CONFIG requests, must be at least ``max(3,
STAGGER)`` cycles apart, and no start request may be offered in a cycle in
which the scheduler's ``i_lock`` is high.

After each batch the testbench reads every entry's JOB_STATE, JOB_START
and JOB_END and the registers STATUS to CYCLE, and compares them with the
model. The JOB_START values of the jobs started in the batch must be at
least ``max(3, STAGGER)`` apart. The batch number fields of JOB_STATE and
STATUS are compared on a result line of their own (``-job-batch``), so a
known difference there does not hide the rest of a case.

6.2 Tests
---------

Every test takes ``+TEST=<name>`` and ``+SEED=<n>``, boots the quadrant
from power-on reset, has a cycle watchdog and prints one PASS or FAIL line,
plus the ``-job-batch`` line. The tests are given in the following table.

=============  ===============================================================
Test           Checks
=============  ===============================================================
mixed_proc     A processor program sends the endpoint CONFIG packets, writes
               the table (two March jobs, one interconnect job, two logic
               BIST jobs, one with a barrier), BUDGET, STAGGER and RUN, and
               waits with RWAIT on STATUS. Every job passes, both logic BIST
               jobs answer with the mirrors' signatures, and the engines
               show no fail.
config_fetch   The program enqueues the CONFIG descriptors of a new seed and
               pattern count through pattern fetch, at 200 cycles of AXI
               latency, and writes RUN right after. The endpoints answer with
               the new signature and pattern count.
timeout        Interconnect, March and logic BIST jobs that time out end
               TIMED_OUT. The interconnect engine and the controller show
               aborted, the endpoints answer ABORTED, and no engine is
               active for 2,000 cycles after the batch.
refuse_busy    An endpoint set with LB_COUNT zero refuses the start, and one
               running a segment begun before RUN marks it busy. Both jobs
               end ERROR, with REFUSED and BUSY in the answers.
own_block      During a batch that names controller 1 and the interconnect
               engine, RB_SEL and CTRL abort of controller 1, interconnect
               CTRL abort and the fuse program command answer error. RB_SEL
               and RB_DATA keep their values, the fuse code is
               PROG_ERR_BLOCKED and no fuse bit is programmed.
abort          ABORT at a random point of a batch of five jobs. The batch
               ends ABORTED and no engine is active afterwards.
lock           The software lock in mid-batch, once STATUS, STATES_LO,
               COUNT_A, COUNT_B and LOAD show two jobs running and one
               pending. No master reaches the scheduler while locked, and
               power-on reset, the only way out of the lock, also resets
               the scheduler, so the end of the batch is checked at the
               ports. ``o_irq_done`` pulses once, in the cycle after the
               first locked cycle, scheduler accesses and RUN answer error,
               no engine is active, ``o_irq`` stays low, and BIST_PASS shows
               controller 2 done without a pass and the interconnect engine
               not done. After power-on reset the first access answers error
               (locked until the boot), and STATUS, STATES_LO and COUNT_B
               read zero.
reset_func     A functional reset in mid-batch, then an access in the first
               cycle after it. STATUS, STATES_LO and LOAD read zero, no
               batch done event is recorded, the engines stop, and a new
               batch passes.
reset_por      The same with power-on reset. The first access answers error,
               because the fuse lock is set until the boot.
reset_tap      TRST and then five TMS highs in mid-batch, each followed by an
               access that shows the batch running. The batch ends with the
               model's results, every job passed.
mem_sel        Two direct and two scheduled March runs in repair mode with
               random masks and stuck-at faults in random memories. FAIL_MASK
               equals the selected faulty memories, every log entry lies in
               the selection, every selected memory is written, and every
               unselected memory keeps its words, its write count and its
               collar's status and spare read-backs.
lost           A logic BIST job whose stop answers are held on the ring is
               lost, and its charge is held into the next batch, where a
               second logic BIST job waits until the late answer releases
               it. A second lost job is released by RELEASE, and its late
               answer changes nothing. Two March jobs with timeouts of one
               and two cycles and an interconnect job with a timeout of one
               cycle are lost and released by their engines' late reports,
               and a second job on each engine starts only after the
               report. Last, a RUN write is placed in the cycle of the late
               report of a lost March job, so the job holds its charge in
               the RUN cycle and stays LOST, out of the new batch.
schedule       Seeded random batches of two to nine jobs of every kind, with
               random weights, timeouts, barriers, stop-on-fail flags,
               STAGGER values including 0 and 1,023, failing interconnect
               runs and random ABORTs, each compared with the model.
failures       Three batches. The first runs at STAGGER 1,023, written as
               that number after a write of 1,024 answered error, with an
               interconnect job over a short or an open in the package
               model, a March job over stuck-at cells in some of its
               selected memories, and a clean March job. The first two end
               FAILED, FAIL_MASK equals the faulty memories, and the monitor
               checks both start gaps. In the second, a failing March job
               with stop on fail skips an interconnect job and a logic BIST
               job that did not fit beside it, and the interconnect engine's
               STATUS is unchanged. In the
               third, ABORT meets a running interconnect job, which ends
               ABORTED, while a second interconnect job waiting for the
               engine is skipped.
meet           Events of the specification's table of events in one cycle,
               each placed exactly and checked from JOB_START and JOB_END or
               from the ports. A start taken in the end cycle of a failing
               stop-on-fail job (STAGGER set to that job's measured length)
               starts and passes while the pending job is skipped. Two logic
               BIST jobs and a March job time out in one cycle, all end
               TIMED_OUT, and the stop READs leave the root in job order. A
               logic BIST start issued in the cycle after another job's
               timeout goes to the root ahead of that job's stop. A last
               answer in the cycle of the job's own timeout, measured in a
               first batch, passes the job with no stop sent. A last answer
               in the cycle of an ABORT passes the job in an ABORTED batch.
               RELEASE in the answer cycle of a lost job's late answer
               releases the charge once (LOAD zero, COUNT_B one lost). The
               two writes are placed by measuring, up to four tries each.
release_next   A logic BIST job is lost with its answers held on the ring.
               In the next batch, at STAGGER 1,023 written as that number, a
               March job runs beside the held charge, an interconnect job is
               taken exactly 1,023 cycles after it, and RELEASE frees the
               lost job's endpoints. Job 0, which needs them, still waits
               until the March job has ended and the stagger allows, and
               LOAD falls from 90 to 50 at RELEASE.
no_hang        STOP_TIMEOUT reads 4,096 after reset and refuses zero. A
               logic BIST job with timeout zero on endpoints 0 to 3, whose
               endpoint 0 never answers (its ring output closed), is stopped
               by ABORT. It ends LOST exactly 4,096 cycles after the root
               takes its stop request, the batch ends ABORTED with the
               charge held, and the late answer, once the ring opens,
               releases it.
stop_time      A logic BIST job on all 32 endpoints, with dead cycles of 20
               (a capture sequence of 41 cycles), stopped by a timeout of
               exactly the specified stop time of 41 + 85 + 24 × 32 = 894
               cycles, ends TIMED_OUT, and the stop time measured at the
               ports is within it.
perf           The concurrency target (6.3).
=============  ===============================================================

Two events of that table cannot be reached at quadrant level. A table
write under the lock never reaches the scheduler, because the register bus
refuses the block while locked and after the boot only a bus write raises
the lock. An end report under the lock can happen, but its outcome cannot
be read, because no master reaches the scheduler while locked and the
power-on reset that unlocks the quadrant resets the scheduler. Both are
left to the unit bench.

The abort of a March or interconnect run ends it within three cycles of the
abort pulse, so such a job is lost only with a timeout of one cycle
(interconnect) or one or two cycles (March), which the specification allows.
Its late report then follows at once, one cycle after the batch end at the
latest, and its charge reaches a later batch only when the RUN write lands
in the report cycle itself. Longer holds are tested with logic BIST jobs,
whose answers the ``lost`` test delays on the ring.

6.3 Concurrency target
----------------------

The ``perf`` test runs four March C- jobs (one per controller, every memory
selected, DEPTH 128), the interconnect test on 512 lanes and logic BIST on
32 endpoints (64 chains of 1,000, P = 100), with weights 100, 150 and 400.
The first batch has a budget of half the total weight. It must end within
the schedule of the model from the job durations read from JOB_START and
JOB_END, plus 64 cycles per job. The second has the total weight as budget
and must end within the longest job plus 64 cycles per job. The batch
length is read from CYCLE.

6.4 Running
-----------

``make test-sched-top`` runs the CI subset, one seed per test and four
random batches in ``schedule``. ``make perf-sched`` runs the concurrency
target and ``make sched-top-long`` runs ``schedule`` on five seeds of 30
batches. The bench is built under the machine's lock for quadrant builds.
Built with ``COVERAGE=1`` it binds ``kd_cov_sched``, whose cover points are
taken from a copy of the reference model stepped at the scheduler's ports.

6.5 Results
-----------

The latest run of each target is given in the following table. The
``test-sched-top`` row comes from a plain build (no coverage) of this
revision, with the cases run one after another on six cores of a shared
machine. The bench's earlier revision, with its own 14 cases, was built and
run the same way as a reference. The other rows were not run again on this
revision.

=====================  =====================================================
Run                    Result
=====================  =====================================================
``test-sched-top``     18 of 18 cases pass, and their 16 ``-job-batch``
                       lines pass (``lock`` and ``no_hang`` print none), in
                       156,306 cycles. The cases took 359 CPU-seconds and
                       the build 1,527, against 276 and 1,502 for the
                       earlier 14 cases in 114,287 cycles. The build was
                       measured one commit earlier, before the two-line
                       change of ``meet``, because the machine ran out of
                       memory during the last build's timed run. The four
                       new cases run 34,774 cycles. In ``meet`` the ABORT
                       met the last answer and RELEASE the late answer each
                       on the second try, in ``lost`` the RUN write met the
                       late report on its second try, and in ``stop_time``
                       the stop time measured at the ports was 797 of 894
                       cycles. The monitor's largest load was 106
                       (``schedule``), and it met five ambiguous starts
                       there
Fit mutant             The fit compare of job 0 without the job's weight,
                       applied to a copy of this revision and built with
                       ``--no-assert``, so that only the testbench can see
                       it. ``release_next`` fails in its budget monitor at
                       cycle 3,446 (load 110 against BUDGET 100, job 0
                       started beside the March job as soon as RELEASE freed
                       its endpoints). Of the 17 other cases 16 pass,
                       because job 0 starts first in each of their batches,
                       and ``meet``, an earlier version, failed on its own
                       expectation (below)
Cover points           30 of 30 points of ``kd_cov_sched`` hit by the
                       earlier 14 cases (coverage build of the earlier
                       revision)
``perf-sched``         Budget 475 of 950: 104,894 cycles, bound 105,274.
                       Budget 950: 101,625 cycles, bound 101,990, on an
                       earlier revision of the bench and of the monitor
``schedule`` 101-103   Pass with 30 batches each on the earlier revision.
                       Seeds 104 and 105 were not run
=====================  =====================================================

The first version of ``meet`` gave its stopped job a timeout of 38 cycles,
below the 134-cycle stop time of its two endpoints, so the job was lost as
the specification requires and the case failed on its own expectation of
TIMED_OUT. The case now uses a timeout of 158 cycles.

7. Aborts, fuse regions and crossings
=====================================

7.1 Cases
---------

Each case below reaches a fault in which an abort left state that the next
run read, an abort discarded work that had already happened, a fuse length
or NEXT_FREE was wrong, a failed program command left the region unusable,
a fuse read followed a pulse cut by a reset before the recovery, or a
crossing sampled a pair of bits, or a reset and an edge, apart. Each
failed on the RTL before its fix and passes on the current RTL. The unit
cases come from the units' own benches and the quadrant cases were written
from the specification at the ports of ``kd_top``. They are given in the
following table.

=====================  ====================  ====================================================
Target                 Case                  Checks
=====================  ====================  ====================================================
``ict-ci``             abort_cmp,            CTRL and scheduler aborts 1 to 8 cycles before the
                       toomany_last          end of a run, and too-many stops on the last lanes,
                                             each followed by a run with a short, against the
                                             reference model
``test-ict-top``       abort_compare_end     An abort from L - 8 to L - 1 of a measured run at
                                             N = 16 and 17, then a short: STATUS 0x6, COUNTS,
                                             window and remap
``test-mbist``         abort_ack             Aborts 3 to 20 cycles after a start on half the
                                             collars, then runs on the others and two repair
                                             runs (seeds 212 and 213)
``test-mem``           mem_abort_partial     The same at the quadrant: STATUS 0x2, LATE_MASK 0,
                                             and every APPLY of a repair run
``test-proc``          abort_send,           ABORT, fetch error and lock at the SEND's execute
                       abort_chunk           cycle and one and two cycles later, and aborts at
                                             the last bit of a chunk on a chain port and at
                                             divider 8
``test-scan``          send_stop             The whole SEND on every link after an ABORT or read
                                             error seen at fetch + 3 and + 4, none at fetch + 2
``test-top-ctl``       shift_abort           One capture word and flag 2 after an ABORT at bit 31
``test-fuse``          boot_overrun,         Full length check, NEXT_FREE after
                       prog_changed,         ``PROG_ERR_CHANGED``, the void marking, a boot of
                       prog_void,            void and damaged blocks, and STATUS polled through
                       boot_void,            the end of a command
                       status_poll
``test-lock``          fuse_len_overrun,     The same at the quadrant, with a weak eFuse bit,
                       fuse_changed_retry,   a collar reset between the walks, BIST_PASS and the
                       fuse_void_recover     TAP's BIST_STATUS after each boot
``test-fuse``          reset_recover         See 4.2: resets of 1 to 4 cycles over boot reads,
                                             program and lock pulses and their recovery
``test-lock``          fuse_reset_recover,   ``i_rst_n`` of 1 to 4 cycles, and ``i_por_n``, at
                       fuse_por_recover      the first, middle and last cycles of a payload
                                             pulse and each recovery cycle: strobe widths, 8
                                             idle cycles after the release, and the boot of the
                                             partial block
``formal``             fuse-port             The macro timing rules of the fuse port across any
                                             reset, by induction (formal proofs, 2.7)
``ctl-regbus``         bist_pass             ``o_bist_status`` watched every cycle while the
                                             inputs change every one to three cycles: a done
                                             bit of 1 has its pass bit held the cycle before and
                                             after
``ctl-xing``           bist_cross,           See 7.2
                       reset_edge
=====================  ====================  ====================================================

7.2 Crossing model
------------------

A two-state simulation cannot show a flop that samples a changing input, so
the crossing cases run the TAP bench on a Yosys netlist of ``kd_tap`` made at
build time (``dv/unit/ctl/kd_tap_window.ys``), in which every flop is
replaced by ``kd_flop_window``. That model samples its D input at a random
time within a window before the clock edge, chosen per flop and per edge, so
the bits of one word, or a reset and the data it clears, can resolve apart
at one edge. ``bist_cross`` uses a window of 2,604 ps, the bound that the
constraints put on the paths into the BIST_STATUS first stages, and changes
the pairs at random times against TCK. ``reset_edge`` places TRST or the
functional reset 1 to 16 ps before a TCK edge in every state of a REGACC
access and checks that every register-bus access is a whole command the host
offered, that every capture showing busy 0 shows the right answer, and that
TRST at the request edge both sent and dropped an access. Seeds 1 to 3
failed on the RTL before the fix in all three ways. The REGACC Murphi model
(model report, section 2) covers the same crossing at the level of its
rules, and the regbus case covers the i_clk side of the BIST_STATUS pairs,
which the netlist bench drives directly.
