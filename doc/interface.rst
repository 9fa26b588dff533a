==========================================
Kinabalu-DFT Interface Specification
==========================================

.. contents::
   :depth: 2

1. Design
=========

Kinabalu-DFT is the in-system test, diagnosis and repair subsystem of one
quadrant of an accelerator die. One build is instantiated four times per die.
The RTL ships four top modules:

* ``kd_top`` is the quadrant hub. It holds the TAP, the register bus with the
  APB4 slave, interrupts and the lifecycle lock, the test processor with its
  program SRAM, the external TAP master, four internal chain ports, pattern
  fetch, the network root and response sink, four March controllers, the fuse
  controller, the interconnect test engine and the power-budgeted BIST
  scheduler.
* ``kd_net_router`` has one network input and eight outputs. Four sit in a
  quadrant, router ``r`` serving endpoints ``8r`` to ``8r+7``.
* ``kd_scan_ep`` sits beside each of the 32 cores and drives up to 64 scan
  chains.
* ``kd_mem_collar`` sits beside each SRAM, 32 per March controller.

Every width, type and code named in this document is defined in the package
``kd_pkg`` (``rtl/pkg/kd_pkg.sv``). Unit-specific register offsets are in the
unit packages beside it.

The resident test processor follows the resident boundary-scan controller of
*O teste de cartas de circuito impresso com BST: arquitectura de um controlador
residente, e geração automática do programa de teste* (section 6.3, the
instruction set) and *Auto-teste de sistemas electrónicos com BST* (section 4,
the dedicated processor). The interconnect engine implements the adaptive
algorithm A2 of the same thesis (section 4.4.2.6).

2. Clocks and resets
====================

The clocks are listed in the following table.

=========  ============  ====================================================
Clock      Frequency     Domain
=========  ============  ====================================================
i_clk      384 MHz       Everything except the TAP. Routers, endpoints and
                         collars run on the same clock.
i_tck      up to 48 MHz  TAP state machine, instruction and data registers,
                         boundary register controls. Asynchronous to i_clk.
=========  ============  ====================================================

The resets are listed in the following table.

==========  =================================================================
Reset       Effect
==========  =================================================================
i_por_n     Power-on reset. Resets both domains, including the lock state.
i_rst_n     Functional reset of the i_clk domain. It does not reset the
            TAP, and it does not reset the lock state (see 6.3).
i_trst_n    Resets the TCK domain only, as does Test-Logic-Reset reached by
            five TMS highs.
==========  =================================================================

Each top passes ``i_rst_n`` (with ``i_por_n`` in ``kd_top``) through its
own ``kd_rst_sync``, which asserts asynchronously and releases on the second
i_clk edge. Every i_clk flop resets synchronously from that output, so i_clk
must run during reset. A reset pulse of any length is seen, because the
synchronizer output falls at once and stays low for at least two i_clk
edges. Only two processes reset asynchronously, both in the TCK domain:
the TAP's flops on TRST or power-on reset, because 1149.1 defines TRST as
asynchronous and TCK may be stopped, and the TCK copy of the lock, which is
set from the registered i_clk lock while TCK may be stopped. The REGACC
toggles on the TCK side reset asynchronously with the i_clk side for the
same reason.

Control state resets: state machines, valid bits, pointers, counters,
sticky status and configuration. Data storage whose every read is qualified
by reset control state has no reset, because a reset on wide data costs area
and reset fan-out and changes nothing that is seen. This covers FIFO and
skid buffer storage, the RAM wrappers' arrays and read and hold registers,
the collar's read data pipeline, the endpoint's bit buffers, compare
operands, compare pipeline data and response word, the router's staged
flit, the processor's shift and stream data words and the interconnect
table's entry arrays. Each such register is read only under a valid bit, a
count, a pointer or a state that is reset, so its value after reset is never
seen at a port. A register that could be read before it is written keeps its
reset, with the reason at its process.

The RAM wrappers (``kd_ram_1p`` and ``kd_ram_1r1w``) take ``i_rst_n`` for
the read flag of the macro path only. After reset their stored words are
unchanged and their read data is undefined until the first read.

A reset of the TCK domain alone returns the boundary controls to functional
mode and drops an unfinished REGACC access from the TAP's view. Programs,
packets, March runs and interconnect runs continue, and their results stay
readable. A functional reset alone leaves the TAP state, the instruction and
the boundary controls unchanged, so a board in EXTEST stays in EXTEST.

Every crossing between the domains passes through ``kd_sync``. The crossings
are:

* REGACC request and acknowledge toggles (held data is stable while a toggle
  is in flight, so it crosses unsynchronized as quasi-static data).
* BIST_STATUS bits. Each pass bit is one registered i_clk bit, so a pass is
  never derived from separately synchronized done and fail bits.
* The lock into the TCK domain. The TCK copy is set asynchronously by the
  registered i_clk lock and released through ``kd_sync``, so locking takes
  effect without TCK edges.
* Sync inputs, the external TAP master's TDO and the die-to-die receive lanes
  (i_clk domain, asynchronous sources).

The far tops (routers, endpoints and collars) take the same functional reset
as ``kd_top`` (``i_rst_n`` combined with ``i_por_n``), not ``o_func_rst_n``.
The collars must be out of reset while the fuse controller broadcasts the
repair at boot; ``o_func_rst_n`` releases the cores and memories of the
quadrant afterwards.

No port accepts a transfer while the logic behind it is in reset. During
functional reset APB answers nothing (``o_pready`` low) and every network and
ring ready is low. Because the flops reset at an edge, the handshake outputs
of ``kd_top`` (``o_pready``, ``o_arvalid``, ``o_rready``, ``o_net_valid`` and
``o_ring_ready``) are gated by the synchronizer output and fall as soon as
reset asserts. So do ``o_d2d_test_en``, ``o_d2d_tx`` and
``o_d2d_remap_valid``, so the die-to-die lanes return to the mission path at
once, and the eFuse strobes ``o_fuse_read`` and ``o_fuse_prog``, so a reset
cuts a read or a program pulse (fuse section 10.F.1). In ``kd_scan_ep`` the scan enable, shift enable, capture enable and
scan-in outputs are gated by its own synchronizer output in the same way.
Every other output takes its reset value at the first i_clk edge of reset.

2.1 Crossing constraints
------------------------

The synthesis and layout constraint files (``syn/kd.sdc`` and
``syn/pnr/kd_pnr.sdc``) time the paths between i_clk and TCK rather than
declaring the clocks asynchronous. A held word must be stable when its
receiver loads it. The receiver loads it two of its own clock edges after the
first synchronizer stage samples the toggle, so a word that settles within
one period of the receiving clock is stable in time, however fast the toggle
arrives. The exceptions are listed in the following table. The first seven
apply only to a top that has both clocks. The last four apply to every top
with the port they name. The die-to-die receive lanes are ports of ``kd_top``
and of the ``kd_ict`` unit layout, and the sync inputs and the external TAP
master's TDO are ports of ``kd_top`` and of the ``kd_proc_top`` unit layout.

=======================  ==================  ==================================================
Paths                    Exception           Reason
=======================  ==================  ==================================================
REGACC request word,     maximum 2,604 ps    The word is loaded half a TCK period before its
TCK to i_clk                                 toggle flips and settles before the bridge loads
                                             it.
REGACC answer word,      maximum 20,833 ps   The word is loaded with its toggle and settles
i_clk to TCK                                 before the host view loads it, one TCK edge after
                                             the toggle leaves the synchronizer.
BIST_STATUS first        maximum 2,604 ps    The bits of one i_clk edge reach the first stages
stages, i_clk to TCK                         of ``u_bist_sync`` within one i_clk period of each
                                             other, so a done and pass pair that resolves
                                             apart at one TCK edge is whole at the next
                                             (control path specification, section 3.7).
Other paths, TCK to      maximum 2,604 ps    A crossing path added later is timed.
i_clk
Other paths, i_clk to    maximum 20,833 ps   The ``i_instance`` strap into IDCODE and the
TCK                                          asynchronous set of the TCK lock copy settle
                                             within one TCK period.
Both directions          minimum 0 ps        Hold between unrelated clocks depends on the path
                                             alone.
Toggle synchronizer      false path          From the other clock into the first stage of
inputs                                       ``u_req_sync`` and ``u_ack_sync``. The first
                                             stage may go metastable, and the second gives it
                                             one period to resolve.
TRST                     false path, no      From ``i_trst_n``. TRST comes from the board with
                         input delay         no clock of ours, asserts the TCK resets
                                             asynchronously and is released through
                                             ``kd_rst_sync``.
Die-to-die receive       false path          From ``i_d2d_rx`` into the first stage of
lanes                                        ``u_rx_sync``. The lanes come from the other die
                                             with no clock of ours. Timed as i_clk inputs, they
                                             took chains of hold buffers that congested the
                                             routing beside their pins.
Sync inputs              false path          From ``i_sync`` into the first stage of
                                             ``u_sync_in``. The inputs come from outside the
                                             quadrant with no clock of ours.
External TAP master TDO  false path          From ``i_xtdo`` into the first stage of
                                             ``u_tdo_sync``. TDO has no fixed phase to i_clk.
                                             The board round trip is budgeted in i_clk cycles
                                             by the master's sample cycle (test processor
                                             specification, section 5.2), not by an input
                                             delay.
=======================  ==================  ==================================================

In the ``kd_tap`` unit layout, which has TCK only, the BIST_STATUS inputs
have no input delay and a maximum of 1,302 ps (half the 2,604 ps bound) from
the ports to the first stages. The other half is left to the output flops of
``kd_glb_regs`` and the route between the units.

OpenSTA does not accept ``-datapath_only``. The maximum and minimum delays
are written with ``-ignore_clock_latency``, which measures from the launching
clock pin and leaves out clock skew, to the same effect. Besides the bounds
on the named paths, a bound is set on each clock pair, so a crossing path
added later is timed and cannot pass unnoticed. The false paths and the
named bounds select flops by name in the flat netlist
(``u_tap.u_ack_sync.stage_r[0]``, for example), and the constraint file stops
with an error when a pattern matches nothing. The three asynchronous data
inputs keep their i_clk input delays. Each feeds only the first stage of its
synchronizer, so after the false path no path from them is timed.

``make synth`` writes ``crossings.rpt`` beside each run's timing reports.
It sorts every timed path between the clocks into five bounded sections
(request word, answer word, BIST status, instance strap, lock set) and gives
the worst slack of each. For each of the two toggle synchronizers it gives
the first-stage flops, their sources on the other clock and the slack from
the first stage to the second, which is the time left to resolve. For each
asynchronous input that the top has (TRST included), it gives the
first-stage flops, how many of them the port reaches, the number of paths
still timed from the port and the slack from the first stage to the second.
The run fails when a section matches nothing, a path between the clocks
belongs to no section, is timed by clock edges rather than a bound or has a
slack above its section's bound (so a looser bound times it), a first stage
has a timed path from the other clock, or an asynchronous input has a timed
path or reaches no first-stage flop. Recovery and removal are checked for
this report only, so the lock set and TRST are seen in it and not in the
run's worst slack. ``make synth-sta`` repeats the timing and the report on
the netlists of the last run.

3. Top-level ports
==================

3.1 kd_top
----------

The port list is ``rtl/top/kd_top.sv``. Groups are described in the sections
of their units. Bit vectors indexed by controller, collar, router or lane use
the package constants.

3.2 kd_net_router
-----------------

The router ports are given in the following table.

==============  ======  ================  ====================================
Port            Dir     Type              Description
==============  ======  ================  ====================================
i_clk           in      logic             Clock
i_rst_n         in      logic             Functional reset
i_router_id     in      logic [1:0]       Strap, selects mask byte
i_valid         in      logic             Input link
o_ready         out     logic             Input link
i_flit          in      flit_t            Input link
o_valid         out     logic [7:0]       Output links, one per endpoint
i_ready         in      logic [7:0]       Output links
o_flit          out     flit_t [7:0]      Output links
==============  ======  ================  ====================================

3.3 kd_scan_ep
--------------

The endpoint ports are given in the following table.

==============  ======  ================  ====================================
Port            Dir     Type              Description
==============  ======  ================  ====================================
i_clk           in      logic             Clock
i_rst_n         in      logic             Functional reset
i_lock          in      logic             Lock wire from kd_top
i_ep_id         in      logic [4:0]       Strap, endpoint number
i_valid         in      logic             Stimulus link from the router
o_ready         out     logic
i_flit          in      flit_t
i_ring_valid    in      logic             Ring from the previous endpoint
o_ring_ready    out     logic
i_ring_flit     in      flit_t
o_ring_valid    out     logic             Ring to the next endpoint or hub
i_ring_ready    in      logic
o_ring_flit     out     flit_t
o_scan_en       out     logic             Scan enable to the core
o_shift_en      out     logic             One shift at this edge
o_cap_en        out     logic             Capture-clock enable
o_scan_in       out     logic [63:0]      Chain inputs, chain c on bit c
i_scan_out      in      logic [63:0]      Chain outputs (position 0)
==============  ======  ================  ====================================

Endpoint 0 has its ring input tied off (valid low). Endpoint ``i`` feeds
endpoint ``i+1`` and endpoint 31 feeds ``kd_top``.

3.4 kd_mem_collar
-----------------

Parameters are ``DEPTH`` (64 to 16,384), ``WIDTH`` (8 to 144), ``RD_LAT``
(1 to 3), ``SPARE_ROWS`` (0 to 4) and ``SPARE_COLS`` (0 to 2). ``AW`` is
``$clog2(DEPTH)``. The ports are given in the following table.

==============  ======  ===============================  =====================
Port            Dir     Type                             Description
==============  ======  ===============================  =====================
i_clk           in      logic                            Clock
i_rst_n         in      logic                            Functional reset
i_lock          in      logic                            Lock wire
i_collar_id     in      logic [4:0]                      Strap, position on
                                                         the op bus
i_mop           in      mop_t                            Op bus
o_fail          out     logic                            Fail return
o_rb_valid      out     logic                            Read-back return
o_rb_data       out     logic [7:0]                      Read-back return
i_func_en       in      logic                            Functional port
i_func_we       in      logic
i_func_addr     in      logic [AW-1:0]
i_func_wdata    in      logic [WIDTH-1:0]
o_func_rdata    out     logic [WIDTH-1:0]
o_sram_en       out     logic                            SRAM port
o_sram_we       out     logic
o_sram_addr     out     logic [AW-1:0]
o_sram_wdata    out     logic [WIDTH-1:0]
i_sram_rdata    in      logic [WIDTH-1:0]                Valid RD_LAT cycles
                                                         after the read
o_srow_en       out     logic [3:0]                      Spare-row selects
o_srow_addr     out     logic [3:0][AW-1:0]              Row each spare row
                                                         replaces
o_scol_en       out     logic [1:0]                      Spare-column selects
o_scol_bit      out     logic [1:0][7:0]                 Bit each spare
                                                         column replaces
==============  ======  ===============================  =====================

A spare row ``i`` with ``o_srow_en[i]`` high replaces every access to row
``o_srow_addr[i]``. A spare column ``j`` with ``o_scol_en[j]`` high replaces
data bit ``o_scol_bit[j]`` of every word. A retired or free spare has its
enable low. Spares beyond ``SPARE_ROWS`` and ``SPARE_COLS`` are held disabled.

4. Network
==========

4.1 Link protocol
-----------------

A link carries ``valid``, ``ready`` and a ``flit_t`` (32-bit ``data``,
``last`` and ``abort``). A flit is transferred at a rising edge where valid
and ready are both high. A sender holds a presented flit stable until it is
taken. Valid and flit are flop outputs of the sender, and ready is a flop
output of the receiver, so a hop is registered at both ends. A receiving
buffer holds at least ``LINK_ROUND_TRIP + 1`` entries and lowers ready while
its free space is below ``LINK_ROUND_TRIP``. Writing into a full buffer is an
assertion failure. Every hop sustains one flit per cycle.

4.2 Packets
-----------

A stimulus packet is two header flits followed by ``length`` payload words.
The first header flit is a ``pkt_hdr_t``; the second is the 32-bit
destination mask, bit ``e`` for endpoint ``e``. ``last`` is set on the final
flit. A packet with ``length`` zero ends at the mask flit.

The first header flit is laid out as in the following table.

=======  ========  ==========================================================
Bits     Field     Meaning
=======  ========  ==========================================================
31:28    ptype     ``PKT_CONFIG`` 1, ``PKT_SHIFT`` 2, ``PKT_CAPTURE`` 3,
                   ``PKT_READ`` 4
27       kind_s    SHIFT carries stimulus
26       kind_e    SHIFT carries expected values
25       kind_m    SHIFT carries a compare mask
24       capture   SHIFT is followed by a capture
23:20    flags     Bit 23 zero, bits 22:20 the ``flags`` of the
                   ``pkt_spec_t``. Bit 20 is ``CMASK``, read only by a
                   SHIFT in the endpoint's compressed mode. Endpoints
                   ignore the other flags
19:0     length    Payload words
=======  ========  ==========================================================

The payload of each packet type is described in the following table.

==========  ==================================================================
Type        Payload
==========  ==================================================================
CONFIG      Pairs of words: register index (``ep_reg_e``), then data.
SHIFT       The present kinds interleaved word by word in the order S, E, M.
            Each kind is ``L`` slices of ``E`` bits packed densely, least
            significant bit first, bit ``c`` of a slice for chain ``c``,
            padded with zeros to a whole word. Each kind therefore has
            ``ceil(E*L/32)`` words, and length is that times the kind count.
            In the endpoint's compressed mode the payload is two chain-mask
            words when ``CMASK`` is set, then ``W + L`` slices of the
            present fields S (``CI`` bits), E (8 bits) and M (8 bits) in
            that order, packed densely, least significant bit first and
            padded with zeros to a whole word. Length is then ``2*CMASK +
            ceil((W+L)*SW/32)``, with ``SW`` the slice width.
CAPTURE     None. Runs one capture sequence.
READ        One word, the tag. Requests a response packet.
==========  ==================================================================

The network root in ``kd_top`` sends packets from three sources: pattern
fetch, the processor's inline sends and the BIST scheduler. Bit 31 of a
READ's tag (``SCHED_TAG_BIT``) marks a READ of the scheduler. The root
clears it in READs from pattern fetch and inline sends, so only the
scheduler's READs carry it. Priority between the sources, the scheduler's
wait after RUN and the mark are given in the Pattern Fetch, Network Root
and Response Sink specification, section 3.

Slice ``k`` lands at chain position ``k``, where position 0 is next to scan
out. Slice 0 is therefore shifted in first, and the unload bit taken at the
``k``-th shift is the value that was captured at position ``k``. A SHIFT
with E present compares unload slice ``k`` with expected slice ``k``; with M
present a mask bit of 1 includes the bit in the compare, and without M every
bit is included. A SHIFT whose length differs from the value above sets the
format error; its payload is consumed and ignored. A flit with ``abort`` ends
the packet at every receiver, whether or not ``last`` is set; the endpoint sets its abort error and discards
the partial pattern. The compressed mode, its generator, compactor and
tables are given in the Network Router and Scan Endpoint specification,
section 3.

4.3 Response ring
-----------------

An endpoint answers each READ addressed to it with one header flit
(``resp_hdr_t``: type ``PKT_RESP`` (8) in bits 31:28, endpoint id in bits
27:23, bits 22:20 zero, length ``RESP_WORDS`` in bits 19:0) followed by the
words of the following table.

=====  ============  =========================================================
Word   Name          Content
=====  ============  =========================================================
0      TAG           The READ's tag word. Bit 31 is set only in answers
                     to the scheduler's READs
1      STATUS        Bit 0 any fail (a chain or output fail, or the LBIST
                     fail), bit 1 format error, bit 2 abort error,
                     bit 3 logs taken in the compressed mode, bits 15:8
                     snapshots merged (saturating)
2      PATTERNS      Patterns compared since the counter was reset
3      FIRST_PAT     Pattern number of the first failing pattern
4      FIRST_LOC     Bit 31 valid, bits 21:16 chain, bits 15:0 slice. In
                     the compressed mode bits 18:16 hold the output and
                     bits 15:0 the shift index
5      FAIL_COUNT    Failing bits, saturating at all ones
6      CHAIN_LO      Sticky per-chain fails, chains 31:0. In the
                     compressed mode bits 7:0 are per-output fails and
                     bits 31:8 are zero
7      CHAIN_HI      Sticky per-chain fails, chains 63:32. Zero in the
                     compressed mode
8      LB_STATUS     Logic BIST status: bit 0 done, 1 aborted, 2 pass, 3
                     fail, 4 refused, 5 busy error, 6 continue allowed
9      LB_PATTERNS   Logic BIST pattern total
10     LB_MISR       Logic BIST signature register
=====  ============  =========================================================

The snapshot is taken at the READ's place in the stimulus stream, after every
earlier packet to this endpoint has been compared. A newer READ replaces a
snapshot not yet sent and increments the merge count. ``RESP_WORDS`` is 11. The logic BIST
words, and the holding of a READ during a segment, are given in the Network
Router and Scan Endpoint specification, section 4.

5. Register bus
===============

5.1 Transactions
----------------

Three masters reach the registers: APB (``MASTER_APB``), the TAP's REGACC
instruction (``MASTER_TAP``) and the test processor (``MASTER_PROC``). A
round-robin arbiter grants one transaction at a time. A granted request is a
one-cycle pulse with a ``reg_req_t``. The target answers exactly once, one or
more cycles later, with a ``reg_rsp_t``. The bus issues no new request before
the answer. An unmapped address, a lock refusal, a write to a read-only
register or a write to a busy unit answers with ``error`` set.

Each indirect window has one address register per master. The master of a
request selects which address register an address or data access uses and
advances, so two hosts loading or reading the same window never disturb each
other.

5.2 Blocks
----------

Address bits 15:8 select a block (``reg_block_e``) and bits 7:0 the register
within it. All registers are 32 bits, word aligned. The blocks are given in
the following table.

=========  ======  ===========================================================
Base       Block   Contents
=========  ======  ===========================================================
0x0000     GLOBAL  ID, instance, lock, BIST pass, interrupts
0x0100     PROC    Test processor control, program and capture windows
0x0200     FETCH   Pattern fetch status and error address
0x0300     NET     Group registers, response summary and FIFO window
0x0400     MBIST0  March controller 0 (controllers 1 to 3 at 0x0500 to 0x0700)
0x0800     FUSE    Fuse controller, boot and program
0x0900     ICT     Interconnect test engine
0x0A00     SCHED   Power-budgeted BIST scheduler
=========  ======  ===========================================================

5.3 Global registers
--------------------

The global registers are given in the following table.

======  ===========  ======  =======  ========================================
Offset  Name         Access  Reset    Fields
======  ===========  ======  =======  ========================================
0x00    ID           RO      IDCODE   The IDCODE value
0x04    INSTANCE     RO      strap    Bits 1:0 instance
0x08    LOCK         RW1S    0x5      Bit 0 effective lock (RO), bit 1
                                      software lock (write 1 to set), bit 2
                                      fuse lock (RO)
0x0C    BIST_PASS    RO      0        ``bist_status_t``
0x10    IRQ_STATUS   RW1C    0        One bit per ``irq_cause_e``
0x14    IRQ_ENABLE   RW      0        One bit per ``irq_cause_e``
0x18    IRQ_RAW      RO      0        Unmasked sticky causes, same as
                                      IRQ_STATUS
======  ===========  ======  =======  ========================================

``o_irq`` is high when any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set and the
block is unlocked.

The interrupt causes (``irq_cause_e``) are given in the following table.
Each is a one-cycle event that sets its bit of ``IRQ_STATUS``.

=====  ==================  ===================================================
Bit    Cause               Event
=====  ==================  ===================================================
0      PROC_HALT           The test processor halts
1      PROC_ERROR          The test processor stops with an error
2      FETCH_ERROR         Pattern fetch read or format error
3      RSP_OVERFLOW        A response packet is dropped for space
4-7    MBIST_DONE0-3       March controller 0 to 3 finishes a run
8-11   MBIST_FAIL0-3       March controller 0 to 3 finishes a failed run
12     FUSE_CRC            Fuse boot error (block CRC or header)
13     FUSE_PROGRAM        Fuse program command ended
14     ICT_DONE            Interconnect test finished
15     SCHED_DONE          A scheduler batch ended
16     SCHED_ERROR         A scheduler job timed out or was lost, or a
                           pending job was skipped at the batch end
=====  ==================  ===================================================

6. Lock
=======

6.1 Sources
-----------

The effective lock is the OR of two bits in the i_clk domain. The fuse lock
resets to 1 by ``i_por_n``; a lifecycle read at boot that is consistent and
unlocked clears it, and one that is locked, inconsistent or unreadable sets
it. The software lock resets to 0 by ``i_por_n`` and is set by writing 1 to
``LOCK`` bit 1; nothing but power-on reset clears it. Neither bit is reset by
``i_rst_n``. Only the first lifecycle read after power-on reset can clear
the fuse lock; a read after a functional reset can set it but never clears
it.

6.2 Effect
----------

While locked:

* The TAP decodes every instruction except IDCODE, BYPASS and BIST_STATUS as
  BYPASS. Boundary mode and high-Z controls are held functional, and
  Update-DR does not reach the boundary register.
* The register bus answers error to every address except GLOBAL ID, LOCK and
  BIST_PASS.
* ``o_irq`` is masked. Interrupt status still records causes.
* ``o_lock`` is high. Endpoints hold scan enable, shift enable and capture
  enable low; collars hold their test multiplexer on the functional port;
  the interconnect engine drives ``o_d2d_test_en`` low.
* Asserting lock aborts the processor, pattern fetch, the network root, every
  March run and the interconnect engine, and ends a scheduler batch. Boot
  repair still runs.

6.3 Reset behaviour
-------------------

The TCK copy of the lock is set asynchronously from the registered i_clk
lock, so it takes effect with TCK stopped, and is released through two TCK
edges. A functional reset does not relock an unlocked die, so a board in
EXTEST stays in EXTEST across it.

7. TAP
======

7.1 Instructions
----------------

The instruction register is five bits. Capture-IR loads ``00001``.
Test-Logic-Reset loads IDCODE. The codes are given in the following table;
every other code selects BYPASS.

=============  ======  ==================  ===================================
Instruction    Code    Data register       Boundary controls
=============  ======  ==================  ===================================
EXTEST         0x00    Boundary            mode 1
SAMPLE         0x01    Boundary            mode 0
IDCODE         0x02    IDCODE (32)         mode 0
CLAMP          0x03    BYPASS (1)          mode 1
HIGHZ          0x04    BYPASS (1)          mode 0, highz 1
REGACC         0x08    REGACC (49)         mode 0
BIST_STATUS    0x09    BIST_STATUS (16)    mode 0
BYPASS         0x1F    BYPASS (1)          mode 0
=============  ======  ==================  ===================================

``o_bsr_capture``, ``o_bsr_shift`` and ``o_bsr_update`` are high in
Capture-DR, Shift-DR and Update-DR while EXTEST or SAMPLE is current.
``o_bsr_tdi`` carries TDI to the boundary register and ``i_bsr_tdo`` returns
its last cell. ``o_tdo`` changes on the falling edge of TCK. ``o_tdo_en`` is
high in Shift-DR and Shift-IR only.

7.2 IDCODE
----------

IDCODE is ``{IDCODE_VERSION, IDCODE_PART_HIGH, instance[1:0],
manufacturer[10:0], 1}``, with the manufacturer field a parameter of
``kd_top`` (``IDCODE_MFR_DEFAULT`` by default).

7.3 REGACC
----------

REGACC is 49 bits, shifted least significant bit first. At Update-DR the
register holds ``{wdata[31:0], addr[15:0], write}`` and starts an access. At
Capture-DR it loads ``{rdata[31:0], 13'b0, busy, overrun, error, done}`` for
the last access: done is set once its answer has arrived, error is the bus
error, and overrun is set when the access was started before the previous one
had finished (the new access is then dropped). Busy is set when an access is
in flight, so the Update-DR of the same scan will be dropped.
Test-Logic-Reset drops the TAP's view of a pending access and never starts
one.

7.4 BIST_STATUS
---------------

BIST_STATUS is 16 bits with the ``bist_status_t`` layout, the same as the
BIST_PASS register. ``mbist_pass[c]`` is high only when controller ``c`` has
finished with no fail and no fuse boot error is sticky, so a boot repair
error reads as a fail while locked.

The fields of ``bist_status_t`` are given in the following table.

=====  ==============  =======================================================
Bits   Field           Meaning
=====  ==============  =======================================================
3:0    mbist_done      March controller ``c`` has finished a run (bit ``c``)
7:4    mbist_pass      Controller ``c`` has passed (bit ``4+c``)
8      ict_done        The interconnect engine has finished a run
9      ict_pass        The interconnect run has passed
10     fuse_boot_done  The fuse boot has ended
11     fuse_boot_ok    The fuse boot has ended with no CRC or region error
15:12  \-              Zero
=====  ==============  =======================================================

8. Test processor instruction set
=================================

An instruction word has the opcode in bits 31:26, register fields ``ra``
(25:23), ``rb`` (22:20) and ``rc`` (19:17), and a 16-bit immediate (15:0) or a
20-bit immediate (19:0). Some instructions are followed by data words in
program memory. The encodings are given in the following table.

==========  ======  ==========================================================
Mnemonic    Opcode  Operation
==========  ======  ==========================================================
NOP         0x00    None
HALT        0x01    Halt with code imm16
JMP         0x02    PC = imm16[12:0]
CALL        0x03    Push PC+1, PC = imm16[12:0]; eight deep
RET         0x04    Pop PC
JFS         0x05    If flag imm20[19:16] set, PC = imm16[12:0]
JFC         0x06    If flag imm20[19:16] clear, PC = imm16[12:0]
LOOPI       0x07    Start a loop of imm20 iterations, four deep; a count of
                    zero runs the body once
LOOPR       0x08    Start a loop of R[ra] iterations
ENDL        0x09    Decrement the innermost loop; repeat or pop
FSEL        0x0A    Select flag imm16[3:0]
FSET        0x0B    Flags |= imm16
FCLR        0x0C    Flags &= ~imm16
LDI         0x0D    R[ra] = zero-extended imm16
LUI         0x0E    R[ra][31:16] = imm16
ADDI        0x0F    R[ra] = R[ra] + sign-extended imm16
MOV         0x10    R[ra] = R[rb]
JRZ         0x11    If R[ra] == 0, PC = imm16[12:0]
JRNZ        0x12    If R[ra] != 0, PC = imm16[12:0]
RWR         0x13    Register write: address imm16, data R[rb]
RRD         0x14    Register read: R[ra] = bus read of imm16
RWAIT       0x15    Poll imm16 until (data & R[rb]) == R[ra], at most R[rc]
                    cycles; timeout sets the selected flag
SYNCO       0x16    Sync outputs: bits imm16[7:4] select, imm16[3:0] values
SYNCW       0x17    Wait until sync input imm16[1:0] equals imm16[4], at most
                    R[rc] cycles; timeout sets the selected flag
WAITI       0x18    Wait imm20 cycles
WAITR       0x19    Wait R[ra] cycles
RUNCLK      0x1A    R[ra] clocks on target imm16[6:4] (``shift_target_e``)
XCFG        0x1B    External master: divide R[ra][8:0], TDO sample delay
                    R[ra][24:16] cycles after the launching falling edge
                    (0 selects one cycle before the next falling edge)
XTRST       0x1C    Pulse external TRST low for imm16 TCK periods
XTMS        0x1D    Clock imm16[4:0]+1 TMS bits from the next program word,
                    least significant first, TDI low
SHIFT       0x1E    Shift R[ra] bits on target imm16[6:4]; imm16 bit 0
                    compare, bit 1 capture into the buffer, bit 2 raise TMS
                    on the last bit (external target)
ENQ         0x1F    Enqueue a fetch descriptor: address {R[rb][7:0], R[ra]},
                    length R[rc], ``pkt_spec_t`` imm16; ``DEST_MASK``
                    is for inline sends only, and a descriptor that uses
                    it stops the pattern with a fetch format error
SEND        0x20    Inline packet: ``pkt_spec_t`` imm16, length R[ra],
                    payload from the following program words
NSYNC       0x21    Sync with endpoint mask R[ra]: send READ, wait up to R[rc]
                    cycles for every answer; a fail or timeout sets the
                    selected flag
==========  ======  ==========================================================

SHIFT takes its data from the following program words. Without compare there
are ``ceil(n/32)`` stimulus words. With compare, each 32-bit chunk is a
stimulus word, an expected word and a mask word, in that order. Bit ``i`` of
chunk ``j`` is shift ``32j+i``. The first masked-in mismatch sets the
selected flag. The unit sections give timing, error codes and registers.

The target field imm16[6:4] of SHIFT and RUNCLK is a ``shift_target_e``.
``TARGET_EXT`` (0) selects the external TAP master, and ``TARGET_CHAIN0`` to
``TARGET_CHAIN3`` (1 to 4) select chain ports 0 to 3.

The ``pkt_spec_t`` immediate of ENQ and SEND is laid out as in the following
table.

=====  =========  ============================================================
Bits   Field      Meaning
=====  =========  ============================================================
15:14  dest_mode  ``dest_mode_e``: ``DEST_UNICAST`` 0, ``DEST_GROUP`` 1,
                  ``DEST_BROADCAST`` 2, ``DEST_MASK`` 3
13:9   dest_id    Endpoint of a unicast, or group register (bits 12:9) of a
                  group send
8:7    ptype_sel  ``pkt_type_sel_e``: ``PSEL_CONFIG`` 0, ``PSEL_SHIFT`` 1,
                  ``PSEL_CAPTURE`` 2, ``PSEL_READ`` 3
6      kind_s     Copied to header bit 27
5      kind_e     Copied to header bit 26
4      kind_m     Copied to header bit 25
3      capture    Copied to header bit 24
2:0    flags      Copied to header bits 22:20
=====  =========  ============================================================

9. March op bus
===============

Each March controller drives one ``mop_t`` op bus to its 32 collars. The bus
is registered at the controller output and at every collar input. Commands
(``mcmd_e``) are given in the following table.

====  ==========  =============================================================
Code  Command     Meaning
====  ==========  =============================================================
0     NOP         None
1     WRITE       Write the background pattern at ``addr``, inverted if
                  ``invert``, in every collar whose depth exceeds ``addr``
2     READ        Read and compare against the same pattern
3     RUN_START   Start of a pass: clear fail state; ``arg[1:0]`` is the mode
                  (``mbist_mode_e``), and ``arg[2]`` is set on every pass after
                  the first of a run
4     RUN_END     End of a run: the analyser computes its final allocation
5     APPLY       Merge the analyser's result into the repair register as soft
                  repair
6     SET_SPARE   Set one spare of collar ``collar`` (``set_spare_arg_t`` in
                  ``arg``, row or column in ``addr``)
7     READBACK    Collar ``collar`` returns read-back word ``arg[3:0]``
                  (``rb_index_e``)
8     CLEAR_SOFT  Return every soft-repaired spare to free
9     ABORT       End a run at once; collars return to functional
====  ==========  =============================================================

The 43 bits of ``mop_t`` are laid out as in the following table.

=====  ======  ===============================================================
Bits   Field   Meaning
=====  ======  ===============================================================
42:39  cmd     ``mcmd_e``
38     bcast   The command applies to every collar
37:33  collar  The collar the command applies to when ``bcast`` is 0
32:19  addr    Word address of WRITE and READ, target of SET_SPARE
18:17  bg      ``background_e`` (March section 2.3)
16     invert  Invert the background pattern
15:0   arg     Argument of RUN_START, SET_SPARE and READBACK (March
               section 2.5)
=====  ======  ===============================================================

A collar raises ``o_fail`` exactly ``MOP_FAIL_DELAY`` cycles after a READ
arrives at its input register when any compared bit differs. The same line
carries the collar's acknowledge of RUN_START and its report at the end of a
pass, at the cycles given in the March section (``doc/interface/mbist.rst``). A READBACK
answer is four bytes, least significant first, on four consecutive cycles
with ``o_rb_valid`` high, starting at most ``MOP_RB_DELAY_MAX`` cycles after
the command arrives. Collars not addressed hold ``o_rb_valid`` and
``o_rb_data`` at zero, so ``kd_top`` ORs the returns.

10. Units
=========

The sections below specify each unit's registers, timing and errors.
The unit sections are these:

* Control path: TAP, register bus, APB, global registers and lock
  (``doc/interface/control.rst``)
* Test processor (``doc/interface/proc.rst``)
* Pattern fetch, network root and response sink
  (``doc/interface/fetch_net.rst``)
* Network router and scan endpoint (``doc/interface/router_endpoint.rst``)
* March controller and memory collar (``doc/interface/mbist.rst``)
* Redundancy analyser (``doc/interface/ra.rst``)
* Fuse controller (``doc/interface/fuse.rst``)
* Interconnect test engine (``doc/interface/ict.rst``)
* Power-budgeted BIST scheduler (``doc/interface/sched.rst``)
