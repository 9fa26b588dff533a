==============
Test processor
==============

The test processor is a multi-cycle, in-order controller that runs test
programs from an 8K×32 one-port program SRAM. It follows the resident
boundary-scan controller of *O teste de cartas de circuito impresso com BST:
arquitectura de um controlador residente, e geração automática do programa de
teste* (section 6.3, the instruction set): shifts with stimulus, expected and
mask words interleaved, a counted clock burst, sync lines with timeout, error
flags with conditional jumps. It drives an external TAP master, four internal
chain ports, the register bus as ``MASTER_PROC``, pattern fetch and the
network root. The wrapper is ``kd_proc_top``. Every signal is in the
``i_clk`` domain; ``i_xtdo`` and ``i_sync`` are asynchronous and pass through
``kd_sync``. Instruction encodings are those of section 8 of the shared
specification. Register offsets and unit codes are in ``kd_proc_pkg``.

1. Ports
========

The ports of ``kd_proc_top`` are listed in the following table.

==================  ======  ====================  ==================================
Port                Dir     Type                  Meaning
==================  ======  ====================  ==================================
i_clk               in      logic                 384 MHz clock
i_rst_n             in      logic                 Reset, asynchronous assert,
                                                  synchronous release (done by
                                                  the caller)
i_lock              in      logic                 Effective lock
i_reg_valid         in      logic                 Register request for BLOCK_PROC
i_reg_req           in      reg_req_t             Request
o_reg_rsp_valid     out     logic                 Answer pulse
o_reg_rsp           out     reg_rsp_t             Answer
o_bus_valid         out     logic                 Master request, held until
                                                  granted
o_bus_req           out     reg_req_t             Master request, stable while
                                                  o_bus_valid is high
i_bus_grant         in      logic                 Request taken (one cycle)
i_bus_rsp_valid     in      logic                 Answer pulse
i_bus_rsp           in      reg_rsp_t             Answer
o_xtck              out     logic                 External TCK
o_xtms              out     logic                 External TMS
o_xtdi              out     logic                 External TDI
o_xtrst_n           out     logic                 External TRST, active low
i_xtdo              in      logic                 External TDO (asynchronous)
o_chain_si          out     [NUM_CHAIN_PORTS]     Chain scan in
o_chain_se          out     [NUM_CHAIN_PORTS]     Chain scan enable
o_chain_ce          out     [NUM_CHAIN_PORTS]     Chain clock enable
i_chain_so          in      [NUM_CHAIN_PORTS]     Chain scan out
o_sync              out     [NUM_SYNC]            Sync outputs
i_sync              in      [NUM_SYNC]            Sync inputs (asynchronous)
o_desc_valid        out     logic                 Fetch descriptor valid
i_desc_ready        in      logic                 Fetch descriptor ready
o_desc              out     fetch_desc_t          Fetch descriptor
i_fetch_idle        in      logic                 Pattern fetch idle (not used
                                                  inside, see 7.2)
i_fetch_error       in      logic                 Pattern fetch error, level
o_inl_req_valid     out     logic                 Inline request valid
i_inl_req_ready     in      logic                 Inline request ready
o_inl_req           out     pkt_req_t             Inline request
o_inl_valid         out     logic                 Inline payload valid
i_inl_ready         in      logic                 Inline payload ready
o_inl_data          out     [DATA_W]              Inline payload word
o_inl_last          out     logic                 Last payload word
o_sync_tag          out     [SYNC_TAG_W]          Current sync tag
o_sync_tag_load     out     logic                 New tag, one-cycle pulse
i_ans_match         in      [NUM_EPS]             Endpoints answered the tag
i_ans_fail          in      [NUM_EPS]             Endpoints answered with a fail
o_irq_halt          out     logic                 HALT reached, one-cycle pulse
o_irq_error         out     logic                 Error stop, one-cycle pulse
o_running           out     logic                 STATUS is RUNNING
==================  ======  ====================  ==================================

Valid/ready channels transfer at a rising edge where both are high. The
processor holds a presented transfer stable until it is taken, except where
7.3 says it is withdrawn.

2. Registers
============

Registers sit in ``BLOCK_PROC`` (base 0x0100) and are decoded on address bits
7:0. Every register answers one cycle after its request, except PROG_DATA
and CAP_DATA reads, which answer two cycles after. ``wstrb`` is ignored: a
write replaces the whole register. Reserved bits read 0 and ignore writes.
An unmapped offset, a write to a read-only register and a window access by
master value 3 answer error and change nothing. "RWS" registers are writable
only while STATUS is not RUNNING; a write while RUNNING answers error and
changes nothing. Reads never change state except the window auto-increment.
The registers are listed in the following table.

======  =========  ======  ===========  =========================================
Offset  Name       Access  Reset        Fields
======  =========  ======  ===========  =========================================
0x00    CTRL       RW      0            Bit 0 START (write 1, reads 0), bit 1
                                        ABORT (write 1, reads 0), bits 28:16
                                        START_PC
0x04    STATUS     RO      0            Bits 2:0 state (``proc_status_e``:
                                        IDLE 0, RUNNING 1, HALTED 2, ERROR
                                        3), bits 7:4 error code
                                        (``proc_error_e``, 3.4), bits 31:16
                                        halt code
0x08    ERR_PC     RO      0            Bits 13:0 address of the failing
                                        instruction
0x0C    PC         RO      0            Bits 13:0 address of the current
                                        instruction
0x10    FLAGS      RWS     0            Bits 15:0 error flags
0x14    FSEL       RWS     0            Bits 3:0 selected flag
0x18    DEPTH      RO      0            Bits 2:0 loop depth (0 to 4), bits
                                        11:8 call depth (0 to 8)
0x1C    XCFG       RWS     0x0007_0008  Bits 8:0 TCK divider, bits 24:16 TDO
                                        sample cycle; reads the effective
                                        values (5.1)
0x20    PROG_ADDR  RW      0            Bits 12:0 program window address, one
                                        per master
0x24    PROG_DATA  RWS     \-           Program word at PROG_ADDR; each access
                                        increments PROG_ADDR modulo 8192
0x28    CAP_ADDR   RW      0            Bits 7:0 capture window address, one
                                        per master
0x2C    CAP_DATA   RO      \-           Capture word at CAP_ADDR; each read
                                        increments CAP_ADDR modulo 256
0x30    CAP_WPTR   RWS     0            Bits 7:0 next capture buffer word
0x34    SYNC_TAG   RO      0            Bits 15:0 current sync tag
0x38    SYNC       RO      0            Bits 3:0 ``o_sync``, bits 7:4
                                        synchronized ``i_sync``
0x40    GPR0       RWS     0            R[0]; GPRn is at 0x40 + 4n, n = 0..7
======  =========  ======  ===========  =========================================

A PROG_DATA read or write while RUNNING answers error and leaves PROG_ADDR
unchanged, because the running program owns the SRAM port. CAP_DATA reads
are allowed at any time. A read of the word that a SHIFT writes in the same
cycle returns the old word. PROG_ADDR and CAP_ADDR are kept per master
(``reg_req_t.master``), so an access by one master never moves another
master's position.

A CTRL write is handled as follows:

* START and ABORT both set: error, nothing changes.
* START set while RUNNING or while ``i_lock`` is high: error, nothing changes.
* START set otherwise: START_PC is written and a run starts at START_PC.
* ABORT set while RUNNING: START_PC is written and the run is aborted (7.3).
* ABORT set while not RUNNING, or neither bit set: START_PC is written.

A start sets STATUS to RUNNING with error code and halt code zero, sets PC to
START_PC and empties the call and loop stacks. It keeps R[0..7], FLAGS,
FSEL, XCFG, CAP_WPTR and the sync tag, so software can preset them. STATUS
reads RUNNING in every read issued after the START answer. The processor's
own register instructions reach this block like any other master.

3. Execution
============

3.1 Timing
----------

Each instruction is fetched in one cycle, decoded in the next (register
operands are read here) and executed in the third. An instruction of the
simple class takes exactly 3 cycles from its fetch to the next fetch. The
time of each class is given in the following table; "fetch" is the fetch
cycle of the instruction.

=================================  ==========================================
Instructions                       Time
=================================  ==========================================
NOP, JMP, CALL, RET, JFS, JFC,     3 cycles from fetch to the next fetch,
LOOPI, LOOPR, ENDL, FSEL, FSET,    taken or not
FCLR, LDI, LUI, ADDI, MOV, JRZ,
JRNZ, SYNCO, XCFG
WAITI, WAITR                       3 + N cycles, N = imm20 or R[ra]
SYNCW                              3 + number of tests (3.5)
RWR, RRD, RWAIT                    Next fetch in the cycle after the last
                                   answer (4)
ENQ                                Next fetch in the cycle after the
                                   transfer
SEND                               Next fetch 2 cycles after the last
                                   transfer (request or payload word)
NSYNC                              Next fetch in the cycle after the test
                                   that ends the wait
SHIFT, XTMS, RUNCLK, XTRST         Given in 6.4
=================================  ==========================================

In this table the execute cycle is cycle 2 when the fetch is cycle 0. PC
reads the address of the instruction in progress, and of the last
instruction when stopped. The register writes of an instruction are visible
to the next one. A register or flag change is visible in the register
block from the cycle after the cycle that makes it.

3.2 Flow and stacks
-------------------

A PC is 14 bits wide internally. A fetch from address 8192 (a program that
runs off the end) stops with ``PERR_PC_OVERFLOW`` and ERR_PC 8192. An
instruction whose data words would extend past address 8191 (SHIFT, XTMS,
SEND) stops with ``PERR_PC_OVERFLOW`` and its own address in ERR_PC before
any of its effects. CALL pushes the address of the next instruction onto an
eight-entry stack. A CALL with eight entries stops with ``PERR_STACK_OVER``;
a RET with none stops with ``PERR_STACK_UNDER``.

LOOPI and LOOPR push a loop entry of a start address (the next instruction)
and a count of ``max(N, 1)`` iterations, N being imm20 or the 32-bit R[ra].
ENDL decrements the innermost count. If iterations remain it jumps to the
start address; otherwise it pops the entry and falls through. A fifth
nested loop stops with ``PERR_LOOP_OVER``; ENDL with no loop stops with
``PERR_LOOP_UNDER``. The loop and call stacks are independent.

An opcode above 0x21 stops with ``PERR_ILLEGAL``, as does SHIFT or RUNCLK
with a target above ``TARGET_CHAIN3``. Fields that an instruction does not
use are ignored. ADDI wraps modulo 2^32. LUI keeps bits 15:0 of R[ra].

3.3 Flags
---------

The 16 flags are sticky. FSEL selects one (imm16[3:0]). FSET ORs imm16 into
the flags and FCLR clears the bits set in imm16. The selected flag is set
by a masked shift-compare mismatch, a SYNCW, RWAIT or NSYNC timeout and an
NSYNC fail. Nothing else clears a flag; a start keeps them. JFS and JFC test
flag imm20[19:16] and jump to imm16[12:0].

3.4 Halt and errors
-------------------

HALT sets STATUS to HALTED with halt code imm16 and pulses ``o_irq_halt``
for one cycle. An error sets STATUS to ERROR with the error code, sets ERR_PC
and pulses ``o_irq_error`` for one cycle. ``o_running`` falls and the pulse
is high in the first cycle in which STATUS reads the new state. ERR_PC keeps
its value until the next error; HALT and START leave it unchanged. The error codes are given in the following table.

====  ==================  ====================================================
Code  Name                Cause
====  ==================  ====================================================
0     PERR_NONE           No error
1     PERR_ILLEGAL        Undefined opcode or target
2     PERR_STACK_OVER     CALL with a full stack
3     PERR_STACK_UNDER    RET with an empty stack
4     PERR_LOOP_OVER      LOOPI or LOOPR with four loops open
5     PERR_LOOP_UNDER     ENDL with no loop open
6     PERR_REGBUS         RWR, RRD or RWAIT answered with error
7     PERR_FETCH          ``i_fetch_error`` high while running
8     PERR_LOCK           ``i_lock`` high while running
9     PERR_PC_OVERFLOW    Fetch or data words past address 8191
10    PERR_ABORT          CTRL ABORT while running
====  ==================  ====================================================

3.5 Waits and timeouts
----------------------

WAITI and WAITR add N cycles after execute; N = 0 adds none. SYNCW tests the
synchronized input ``imm16[1:0]`` against ``imm16[4]`` once per cycle,
starting in the cycle after execute, with a count C = R[rc]. A test that
matches ends the wait. A test that fails with C = 0 ends it with a timeout
and sets the selected flag; otherwise C is decremented. SYNCW therefore
makes at most R[rc] + 1 tests. SYNCO sets ``o_sync[i]`` to imm16[i] for
every i with imm16[4+i] set, from the cycle after execute. Each ``i_sync``
bit passes a two-flop ``kd_sync``, so a level is seen two or three cycles
after it changes.

4. Register-bus master
======================

4.1 Transactions
----------------

RWR, RRD and RWAIT make requests with ``master`` ``MASTER_PROC``, address
imm16, ``wstrb`` all ones. RWR writes R[rb]. ``o_bus_valid`` rises in the
cycle after execute and stays high up to and including the cycle of
``i_bus_grant``; ``o_bus_req`` is stable meanwhile. The answer ends the
instruction. An answer with ``error`` stops the run with ``PERR_REGBUS``
(RRD then leaves R[ra] unchanged). RRD writes the read data to R[ra].

4.2 RWAIT
---------

RWAIT reads imm16 repeatedly. A cycle counter starts at zero in the execute
cycle and counts every cycle. When an answer arrives and ``(rdata & R[rb])
== R[ra]``, RWAIT ends. When it does not match and the counter exceeds
R[rc], RWAIT ends and sets the selected flag. Otherwise the next read is
raised in the following cycle. At least one read is always made.

5. External TAP master
======================

5.1 Configuration
-----------------

XCFG and the XCFG register take a divider field d (bits 8:0) and a sample
field s (bits 24:16). The effective divider is D = d with bit 0 cleared,
raised to 8 when below 8 and lowered to 256 when above 256; so odd values
round down and 0 to 7 give 8. The effective sample cycle is S = D - 1 when
s is 0 or s is at least D, and S = s otherwise. Both registers read back D
and S. The reset values are D = 8 and S = 7.

5.2 TCK periods
---------------

Every external operation is a sequence of TCK periods of D cycles. Cycles of
a period are numbered 0 to D-1. ``o_xtck`` is low in cycles 0 to D/2-1 and
high in cycles D/2 to D-1. ``o_xtms`` and ``o_xtdi`` take the period's
values at the start of cycle 0, which is the clock edge of the falling TCK
edge that ends the previous period. The rising edge is at the start of cycle
D/2. Periods of one instruction follow each other without gaps. After the
last period ``o_xtck`` falls and stays low, ``o_xtms`` and ``o_xtdi`` keep
their last values, and ``o_xtrst_n`` is high. At reset ``o_xtck`` is 0,
``o_xtms`` 1, ``o_xtdi`` 1 and ``o_xtrst_n`` 1.

The TDO bit of a period is the value that the first synchronizer flop takes
at the clock edge that ends cycle S-2 of the period, which is S-1 clock
periods after the period's falling edge. The board round trip (``o_xtck``
to the device's TDO to ``i_xtdo``) must therefore be below S-1 clock
periods less setup. At D = 8 and the default S = 7 it is 6 periods, 15.6
ns of the 20.8 ns TCK period. With S = 1 the sample is taken at the clock
edge of the falling TCK edge itself and returns the previous bit.

5.3 Operations
--------------

The external operations are given in the following table.

============  ==============================================================
Instruction   Periods
============  ==============================================================
SHIFT         n = R[ra] periods. Period k drives TDI = stimulus bit k and
              TMS = 1 only for k = n-1 with the exit option, else 0. TDO of
              period k is unload bit k.
XTMS          imm16[4:0]+1 periods. Period k drives TMS = bit k of the next
              program word and TDI = 0.
RUNCLK        n = R[ra] periods with TMS = 0 and TDI = 0.
XTRST         ``o_xtms`` goes to 1 and ``o_xtrst_n`` to 0 together, TCK stays
              low, ``o_xtrst_n`` returns to 1 after max(imm16, 1)·D cycles,
              and the instruction ends D cycles later.
============  ==============================================================

An operation with n = 0 drives nothing and reads no data words.

6. Shift engine and chain ports
===============================

6.1 Data words
--------------

SHIFT reads its data from the words after the instruction. Without the
compare option it has ceil(n/32) stimulus words; with it, each 32-bit chunk
is a stimulus, an expected and a mask word, in that order. Bit i of chunk j
is shift 32j+i. The next instruction follows the last data word. With the
compare option, unload bit k is compared when its mask bit is 1, and a
difference from the expected bit sets the selected flag. Without the option
nothing is compared.

6.2 Capture buffer
------------------

With the capture option each chunk writes one word of unload bits to the
capture buffer (256×32) at CAP_WPTR, which then increments modulo 256. Bit i
of the word is unload bit 32j+i; bits past the end of a short last chunk are
0. Older words are overwritten when the pointer wraps. A start does not move
CAP_WPTR. An abort writes no partial word.

6.3 Chain ports
---------------

Chain port p is target ``TARGET_CHAIN0 + p``. The chain's flops load at a
rising edge of ``i_clk`` where ``o_chain_ce[p]`` is high: they shift one
place towards scan out, taking ``o_chain_si[p]``, when ``o_chain_se[p]`` is
high, and capture their functional data otherwise. ``i_chain_so[p]`` is the
flop at position 0, next to scan out, and must come straight from a flop in
the ``i_clk`` domain. A SHIFT of n bits drives n cycles with ``o_chain_se``
and ``o_chain_ce`` high and ``o_chain_si`` = stimulus bit k in the k-th of
them. Unload bit k is ``i_chain_so[p]`` in that same cycle, before the
shift. RUNCLK drives n cycles with ``o_chain_ce`` high and ``o_chain_se``
low. Outside these cycles ``o_chain_se``, ``o_chain_ce`` and ``o_chain_si``
are 0. XTMS and XTRST have no chain target.

6.4 Timing and rates
--------------------

A chain port shifts one bit per cycle within an instruction, with no gap
between chunks, with or without compare. The external target shifts one bit
per TCK period, and the periods of one instruction follow each other with no
gap, at every divider. The first bit (the first shift or capture-enable
cycle on a chain port, cycle 0 of the first TCK period on the external
target) comes a fixed number of cycles after the execute cycle, as given in
the following table.

==================================  ========================================
Instruction                         First bit after execute
==================================  ========================================
SHIFT with compare                  9 cycles
SHIFT without compare, XTMS         7 cycles
RUNCLK                              2 cycles
XTRST                               ``o_xtrst_n`` falls 1 cycle after
==================================  ========================================

On a chain port the next instruction is fetched 4 cycles after the last
shift cycle of a SHIFT and 2 cycles after the last capture-enable cycle of a
RUNCLK. A chain SHIFT of n bits therefore takes n + 14 cycles from fetch to
the next fetch with compare and n + 12 without, and RUNCLK takes N + 5. On
the external target the next instruction is fetched 2 cycles after the last
cycle of the last TCK period of an XTMS or RUNCLK, and 2 to 4 cycles after
that of a SHIFT (4 when the sample cycle S is D - 1, the default, 3 when S
is D - 2, and 2 otherwise). An XTRST ends with the D
cycles of 5.3 and is followed by the next
fetch 2 cycles later. The chain figures, the first XTMS period and the
wait times of 3.1 are measured by ``make test-proc`` (tests
``chain_rate``, ``ext_ops`` and ``sync_wait``); the external end figures
are derived from the design, not measured.

7. Network instructions
=======================

7.1 ENQ
-------

ENQ presents ``o_desc`` with ``addr = {R[rb][7:0], R[ra]}``, ``length =
R[rc][19:0]`` and ``spec = imm16``, from the cycle after execute until
``i_desc_ready``. The instruction ends at the transfer.

7.2 SEND and NSYNC
------------------

SEND presents ``o_inl_req`` with ``spec = imm16``, ``length = R[ra][19:0]``
and ``mask = R[rb]`` until taken. Then it presents the ``length`` words
that follow the instruction on ``o_inl_data`` in order, ``o_inl_last`` on
the last. Length zero sends no payload. The next instruction follows the
last payload word. The network root orders inline sends behind pattern
fetch; the processor only follows the handshakes.

NSYNC increments the sync tag. The new tag appears on ``o_sync_tag`` with a
one-cycle ``o_sync_tag_load`` pulse in the cycle after execute. From the
next cycle it presents a request with ``dest_mode = DEST_MASK``,
``ptype_sel = PSEL_READ``, every other spec field 0, length 1 and mask M =
R[ra], then one payload word holding the tag in bits 15:0 with
``o_inl_last`` set. After the word is taken it tests once per cycle, with a
count C = R[rc] as in SYNCW, whether ``(i_ans_match & M) == M``. The wait
ends at a matching test or at the timeout. The selected flag is set on a
timeout, or when ``i_ans_fail & M`` is nonzero in the last test. imm16 is
ignored. M = 0 ends at the first test without a flag.

7.3 Stopping a run
------------------

A run stops at once on HALT and on every error raised by an instruction. It
is aborted by CTRL ABORT (``PERR_ABORT``), by ``i_lock`` high
(``PERR_LOCK``) and by ``i_fetch_error`` high (``PERR_FETCH``). These levels
are sampled in every running cycle; when several arrive together the code
is LOCK, then FETCH, then ABORT, and the first cause is kept. An abort
fetches no further instruction and ends the instruction in progress as
follows:

* WAITI, WAITR, SYNCW, NSYNC answer wait and RWAIT between reads end at
  once, without setting a flag.
* A register-bus transaction in progress completes; its answer is
  discarded.
* SHIFT, XTMS and RUNCLK on the external target end at the end of the
  current TCK period; on a chain port at once. XTRST raises ``o_xtrst_n`` at
  once. Unsent bits and partial capture words are discarded. Every bit that
  has shifted is still compared, and a chunk whose bits have all shifted
  writes its capture word.
* ENQ withdraws ``o_desc_valid``.
* SEND and NSYNC complete their request and payload on ABORT and FETCH.
  Under LOCK they withdraw ``o_inl_req_valid`` and ``o_inl_valid`` at once,
  because lock aborts the root as well.

An abort is seen in the cycle after its cause. An instruction that has not
reached its execute cycle by then is not executed. An instruction whose
execute cycle is the cycle in which the abort is seen is not executed. A
chain shift or TCK period under way in that cycle still completes. STATUS
then becomes
ERROR, with ERR_PC the address of the instruction in progress (the one
about to be fetched when none is). Pins return to their idle values of 5.2
and 6.3. An abort while STATUS is not RUNNING has no effect.

8. Reset
========

``i_rst_n`` resets every register of the unit: STATUS IDLE, PC, ERR_PC,
codes, FLAGS, FSEL, R[0..7], stacks, CAP_WPTR, window addresses, the sync
tag, ``o_sync`` and all valids to 0, XCFG to D = 8 and S = 7, and the pins to
the values of 5.2 and 6.3. The program SRAM and capture buffer keep their
contents. The unit has one clock domain. No request is answered while
``i_rst_n`` is low.

9. Verification
===============

The unit tests run under Verilator 5.052 with ``--binary --timing --assert``
and random initial state, by ``make test-proc`` from the repository root
(the fragment is ``dv/unit/proc/proc.mk``; ``SEED=n`` selects the seed). Each
test is one simulation with its own seed and cycle watchdog, and prints one
PASS or FAIL line. The testbench has a register-bus master model, an
assembler written as functions (``kd_proc_asm_pkg``), a 1149.1 device model
with a 77-bit data register and a TDO delay line in clock cycles, clock
enabled chain models whose capture inverts every flop, a register-bus target
model with random grant and answer delays, and models of the fetch queue,
the inline channels and the endpoint answers with random ready. Expected
values come from these models and from this specification. The tests are
listed in the following table.

===========  =================================================================
Test         Checks
===========  =================================================================
flow         LDI, LUI, ADDI, MOV, JMP, JRZ, JRNZ, JFS, JFC, FSEL, FSET, FCLR,
             CALL, RET, NOP, HALT code, PC, events, restart keeping state
loops        Four nested loops (3×2×4×1 iterations), count 0 runs once,
             fifth loop and ENDL without loop, DEPTH
calls        Call depth 8, ninth call, RET with empty stack, ERR_PC
illegal      Opcodes 0x22, 0x2A, 0x3F, SHIFT target 5, RUNCLK target 7
pc_overflow  Fetch at 8192, SHIFT and XTMS data past 8191
regbus       RWR, RRD, RWAIT match, timeout and its exact boundary, bus error
sync_wait    SYNCO, SYNCW match and timeout, WAITI and WAITR cycle counts
ext_div8     IR and 77-bit DR shift-compare at D = 8, TDO delay 5 cycles,
             capture buffer, mismatch only under mask, XTRST, RUNCLK
ext_div10    The same at D = 10, TDO delay 7 cycles
ext_div256   The same at D = 256, TDO delay 250 cycles
ext_default  XTMS at the reset divider, XCFG reset value
ext_early    S = 3 with a 5-cycle delay miscompares, S = 7 does not
ext_ops      XCFG clamping, XTRST 0, 32-bit XTMS, RUNCLK 0, period spacing
chain        Chain shift-compare, capture, RUNCLK captures, lengths 1, 32,
             33, 64 and 100, mismatch only under mask
chain_rate   1000-bit chain shifts without gaps, instruction times of 6.4
net          ENQ fields, SEND request and payload order with last, length 0
nsync        Tags, READ request fields, answers, fail, timeout, empty mask
abort        CTRL ABORT in a wait, ENQ withdrawal, SEND completion, external
             shift stopped at a period end, fetch error, CTRL rules
lock         Lock in a chain shift and in SEND, START refused while locked
regs         Register map, read-only and unmapped errors, per-master windows,
             busy errors while running, XCFG and window wrap
reset        Functional reset in a run, pin values in reset, access in the
             first cycle after reset, program kept
random_flow  20 random programs of register, flag, loop, call and
             conditional instructions against an instruction-level reference
             model, with the cycle count of 3.1 checked exactly
abort_more   Aborts in SYNCW, RWAIT (transaction completes), XTRST and the
             NSYNC wait, fetch error in SEND (packet completes)
abort_send   Abort, fetch error and lock seen in the execute cycle of a SEND
             and in the two cycles after it, pattern fetch idle and busy
abort_chunk  Abort seen as bit 31 of a 64-bit compare and capture SHIFT
             shifts and one cycle later on a chain port, and in every cycle
             of TCK period 31 and the first of period 32 at D = 8
===========  =================================================================

All 25 tests pass at seeds 1 to 7 and 11 to 13.
