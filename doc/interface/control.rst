==============================================================
Control path: TAP, register bus, APB, global registers, lock
==============================================================

.. contents::
   :depth: 2

This section specifies the control path of ``kd_top``: the IEEE 1149.1 TAP,
the crossing of TAP register accesses into the i_clk domain, the register
bus, the APB4 slave, the global registers and the lock state. It refines
sections 2, 5, 6 and 7 of ``doc/interface.rst``. Where a rule here is more
precise than the shared sections, this section is the one to verify against.

1. Modules
==========

1.1 Partition
-------------

The control path is five modules, listed in the following table.

=================  =========  ===================================================
Module             Domain     Function
=================  =========  ===================================================
``kd_tap``         TCK        State machine, instruction register, data
                              registers, TDO, boundary controls, TCK copy of
                              the lock, TCK side of the REGACC crossing,
                              BIST_STATUS synchronizers
``kd_tap_bridge``  i_clk      i_clk side of the REGACC crossing, register-bus
                              master ``MASTER_TAP``
``kd_regbus``      i_clk      Arbiter, block decoder, lock filter, response
                              return
``kd_apb_slave``   i_clk      APB4 slave, register-bus master ``MASTER_APB``
``kd_glb_regs``    i_clk      Global registers, interrupts, lock sources,
                              BIST pass summary
=================  =========  ===================================================

Package ``kd_ctl_pkg`` (``rtl/pkg/kd_ctl_pkg.sv``) holds the widths and
helper functions of these modules. Source files are ``rtl/tap/*.sv`` and
``rtl/regbus/*.sv``.

1.2 Resets seen by the modules
------------------------------

``kd_top`` provides two i_clk resets: ``rst_n``, the release of
``i_rst_n & i_por_n`` synchronized to i_clk, and ``por_rst_n``, the release of
``i_por_n`` synchronized to i_clk. ``kd_tap`` receives the raw ``i_trst_n``,
``i_por_n`` and ``i_rst_n`` pins and builds its two TCK resets itself, as
given in the following table.

=============  ==========================  =====================================
Reset          Source                      Flops reset
=============  ==========================  =====================================
tap_rst_n      ``i_trst_n & i_por_n``,     State machine, instruction register,
               release synchronized to     data registers, TDO flops, boundary
               TCK                         controls, BIST_STATUS synchronizers,
                                           REGACC host view and its
                                           synchronizers
xing_rst_n     ``i_rst_n & i_por_n``,      REGACC request toggle and request
               release synchronized to     word. The host view sees it through
               TCK                         a synchronizer (section 2.2).
(both)         ``tap_rst_n & xing_rst_n``  REGACC arm flag
rst_n          ``kd_top``                  ``kd_tap_bridge``, ``kd_regbus``,
                                           ``kd_apb_slave``, ``kd_glb_regs``
                                           except the lock flops
por_rst_n      ``kd_top``                  Fuse lock, software lock, first
                                           lifecycle flag, ``o_lock``
=============  ==========================  =====================================

Every reset asserts asynchronously and is released at the second rising
edge of its clock after its source rises.

1.3 kd_tap ports
----------------

``kd_tap`` has one parameter, ``MFR_ID`` (``logic [10:0]``, default
``IDCODE_MFR_DEFAULT``). Its ports are given in the following table.

==============  ====  ============================  =================================
Port            Dir   Type                          Description
==============  ====  ============================  =================================
i_tck           in    logic                         TCK
i_trst_n        in    logic                         TRST pin, asynchronous
i_por_n         in    logic                         Power-on reset pin, asynchronous
i_rst_n         in    logic                         Functional reset pin,
                                                    asynchronous
i_instance      in    logic [1:0]                   Instance strap
i_tms           in    logic                         TMS
i_tdi           in    logic                         TDI
o_tdo           out   logic                         TDO, falling-edge flop
o_tdo_en        out   logic                         TDO enable, falling-edge flop
o_bsr_capture   out   logic                         Boundary capture enable
o_bsr_shift     out   logic                         Boundary shift enable
o_bsr_update    out   logic                         Boundary update enable
o_bsr_mode      out   logic                         Boundary test mode
o_bsr_highz     out   logic                         Boundary outputs high-Z
o_bsr_tdi       out   logic                         Scan input of the boundary
                                                    register
i_bsr_tdo       in    logic                         Last cell of the boundary
                                                    register
i_lock          in    logic                         ``o_lock`` of ``kd_glb_regs``
                                                    (i_clk flop)
i_bist_status   in    bist_status_t                 ``o_bist_status`` of
                                                    ``kd_glb_regs`` (i_clk flops)
o_req_tgl       out   logic                         REGACC request toggle
o_req_word      out   logic [48:0]                  REGACC held request word
i_ack_tgl       in    logic                         REGACC acknowledge toggle
i_ack_rsp       in    reg_rsp_t                     REGACC held answer
==============  ====  ============================  =================================

1.4 kd_tap_bridge ports
-----------------------

``kd_tap_bridge`` has the ports of the following table.

==============  ====  ============================  =================================
Port            Dir   Type                          Description
==============  ====  ============================  =================================
i_clk           in    logic                         Clock
i_rst_n         in    logic                         ``rst_n``
i_req_tgl       in    logic                         From ``kd_tap`` (TCK domain)
i_req_word      in    logic [48:0]                  From ``kd_tap``, quasi-static
o_ack_tgl       out   logic                         To ``kd_tap``
o_ack_rsp       out   reg_rsp_t                     To ``kd_tap``, quasi-static
o_m_valid       out   logic                         Register-bus master request
o_m_req         out   reg_req_t
i_m_grant       in    logic
i_m_rsp_valid   in    logic
i_m_rsp         in    reg_rsp_t
==============  ====  ============================  =================================

1.5 kd_regbus ports
-------------------

``kd_regbus`` has the ports of the following table. Master ``m`` is index
``m`` of ``reg_master_e``; block ``b`` is index ``b`` of ``reg_block_e``
(``NUM_BLOCKS`` is 11).

================  ====  ====================================  ==========================
Port              Dir   Type                                  Description
================  ====  ====================================  ==========================
i_clk             in    logic                                 Clock
i_rst_n           in    logic                                 ``rst_n``
i_lock            in    logic                                 ``o_lock``
i_m_valid         in    logic [2:0]                           Request, held until
                                                              granted
i_m_req           in    reg_req_t [2:0]                       Request, stable while
                                                              valid
o_m_grant         out   logic [2:0]                           Request taken this cycle
o_m_rsp_valid     out   logic [2:0]                           One-cycle answer pulse
o_m_rsp           out   reg_rsp_t                             Answer, shared
o_blk_valid       out   logic [10:0]                          One-cycle request pulse
o_blk_req         out   reg_req_t                             Request, shared
i_blk_rsp_valid   in    logic [10:0]                          One-cycle answer pulse
i_blk_rsp         in    reg_rsp_t [10:0]                      Answers
================  ====  ====================================  ==========================

1.6 kd_apb_slave ports
----------------------

``kd_apb_slave`` has the ports of the following table.

==============  ====  ============================  =================================
Port            Dir   Type                          Description
==============  ====  ============================  =================================
i_clk           in    logic                         Clock
i_rst_n         in    logic                         ``rst_n``
i_psel          in    logic                         APB4
i_penable       in    logic
i_pwrite        in    logic
i_paddr         in    logic [15:0]
i_pwdata        in    logic [31:0]
i_pstrb         in    logic [3:0]
i_pprot         in    logic [2:0]
o_pready        out   logic                         Flop output
o_prdata        out   logic [31:0]                  Flop output
o_pslverr       out   logic                         Flop output
o_m_valid       out   logic                         Register-bus master request
o_m_req         out   reg_req_t
i_m_grant       in    logic
i_m_rsp_valid   in    logic
i_m_rsp         in    reg_rsp_t
==============  ====  ============================  =================================

1.7 kd_glb_regs ports
---------------------

``kd_glb_regs`` has one parameter, ``MFR_ID`` (as ``kd_tap``). Its ports are
given in the following table.

==================  ====  ============================  =============================
Port                Dir   Type                          Description
==================  ====  ============================  =============================
i_clk               in    logic                         Clock
i_rst_n             in    logic                         ``rst_n``
i_por_rst_n         in    logic                         ``por_rst_n``
i_instance          in    logic [1:0]                   Instance strap
i_reg_valid         in    logic                         Register-bus target
i_reg_req           in    reg_req_t
o_reg_rsp_valid     out   logic
o_reg_rsp           out   reg_rsp_t
i_irq_event         in    logic [16:0]                  One-cycle cause pulses, bit
                                                        per ``irq_cause_e``
o_irq               out   logic                         Interrupt, flop output
i_lc_valid          in    logic                         One-cycle lifecycle result
i_lc_unlocked       in    logic                         Result is consistent and
                                                        unlocked
o_lock              out   logic                         Effective lock, flop output
i_mbist_done        in    logic [3:0]                   Per March controller
i_mbist_fail        in    logic [3:0]
i_ict_done          in    logic                         Interconnect engine
i_ict_fail          in    logic
i_fuse_boot_done    in    logic                         Fuse boot
i_fuse_boot_error   in    logic                         Sticky boot CRC or region
                                                        error
o_bist_status       out   bist_status_t                 Flop outputs, to ``kd_tap``
==================  ====  ============================  =============================

2. Clock domains and resets
===========================

2.1 Crossings
-------------

The control path has five crossings. Each passes through ``kd_sync``.

* REGACC request toggle, TCK to i_clk (two stages in ``kd_tap_bridge``).
  The 49-bit request word is loaded half a TCK period before the toggle flips
  and held until the acknowledge, so it crosses as quasi-static data.
* REGACC acknowledge toggle, i_clk to TCK (two stages in ``kd_tap``). The
  33-bit answer is loaded with the toggle and held until the next answer, so
  it crosses as quasi-static data.
* BIST_STATUS, 16 bits, i_clk to TCK (two stages in ``kd_tap``). Every bit is
  one i_clk flop in ``kd_glb_regs``. The paths into the first stages are
  bounded to one i_clk period (2,604 ps), for the reason given in 3.7.
* Lock, i_clk to TCK (``kd_sync`` with reset value 1 in ``kd_tap``). Its
  asynchronous reset input is driven low by the i_clk lock flop, so the TCK
  copy sets with no TCK edge and clears two rising TCK edges after the i_clk
  lock falls.
* Reset releases (``kd_rst_sync``).

Within the TCK domain, the REGACC host view sees the request toggle and
``xing_rst_n`` through ``kd_sync`` as well (section 4.2), because both change
asynchronously when a functional reset asserts.

2.2 Reset of one domain alone
-----------------------------

The effect of each reset alone is given in the following table.

=====================  ===========================================================
Reset                  Effect
=====================  ===========================================================
TRST (``i_trst_n``     TAP in Test-Logic-Reset, instruction IDCODE, boundary
low)                   controls functional, ``o_tdo_en`` low, BIST_STATUS
                       synchronizers cleared. The REGACC host view (pending,
                       done, error, overrun, rdata) is cleared. An access
                       already sent to i_clk completes there; its answer is
                       discarded. An armed access is disarmed, so a TRST at
                       the falling edge in Update-DR sends the access whole
                       or not at all. The REGACC toggles and held words keep
                       their values. Nothing in the i_clk domain changes.
Test-Logic-Reset       As TRST, taking effect at the rising edge that enters
by TMS                 Test-Logic-Reset. BIST_STATUS synchronizers keep
                       running.
Functional reset       The i_clk side of the control path returns to its reset
(``i_rst_n`` low)      state: arbiter idle, APB ``o_pready`` low, IRQ_STATUS,
                       IRQ_ENABLE, BIST_PASS, ``o_irq`` and ``o_bist_status``
                       zero. Fuse lock, software lock, first-lifecycle flag
                       and ``o_lock`` keep their values. The TAP state,
                       instruction and boundary controls keep their values. The
                       REGACC crossing is reset on both sides: toggles and
                       request word zero, an armed access disarmed, the host
                       view cleared through its synchronizer. The held
                       answer in ``kd_tap_bridge`` keeps its value. An
                       access in flight is lost; if the register bus had
                       already taken it, its effect on the target stands.
Power-on reset         Everything above, and the fuse lock is set, the
(``i_por_n`` low)      software lock cleared, the first-lifecycle flag set and
                       ``o_lock`` set.
=====================  ===========================================================

The REGACC request toggle and request word reset asynchronously, so a
functional reset clears them with TCK stopped and no access starts. They
leave reset at the second rising TCK edge after the reset pins are released.

The REGACC host view sees the functional reset through the two-stage
synchronizer ``u_live_sync``, whose output ``xing_live`` falls at the second
rising TCK edge after ``xing_rst_n`` falls (the third if the fall lands in the
first stage's sampling window) and rises at the second rising TCK edge after
``xing_rst_n`` rises. While ``xing_live`` is low the host view is cleared at
every rising edge, the capture-busy flag is held set and busy reads 1. A
capture before ``xing_live`` falls shows the host view as it was before the
reset, whole. An Update-DR whose capture showed busy 1 starts nothing.

3. TAP
======

3.1 State machine
-----------------

The state machine is the 16-state machine of IEEE 1149.1, encoded as
``tap_state_e``. It advances at each rising edge of TCK on the value of TMS.
While ``tap_rst_n`` is low it is held in Test-Logic-Reset; the first two
rising TCK edges after ``i_trst_n`` and ``i_por_n`` are both high leave it in
Test-Logic-Reset whatever TMS is, and the third edge follows TMS. Five rising
edges with TMS high reach Test-Logic-Reset from any state.

3.2 Edge timing
---------------

The TAP follows the edges of IEEE 1149.1. The state machine, the shift
registers and the boundary capture, shift and update enables change at the
rising edge of TCK. The instruction register, the boundary mode and high-Z
flops, the REGACC request and the TDO pair change at the falling edge. The
rules are given in the following table. "At Capture-DR" means at the rising
edge that leaves Capture-DR, and likewise for the other states. "Falling
edge in Update-IR" means the falling edge while the state is Update-IR.

================  ===============================================================
Event             Action
================  ===============================================================
Enter             REGACC host view clears, at the rising edge that enters the
Test-Logic-Reset  state.
Falling edge in   Instruction becomes IDCODE, boundary mode and high-Z go low.
Test-Logic-Reset  Repeated at every falling edge while in the state.
At Capture-IR     IR shift register loads ``IR_CAPTURE_VALUE`` (``00001``).
In Shift-IR       At each rising edge in Shift-IR (including the one leaving
                  it), the IR shift register shifts right: TDI enters bit 4.
Falling edge in   The instruction register loads the IR shift register. The
Update-IR         boundary mode and high-Z flops load their values for the new
                  instruction at the same edge.
At Capture-DR     The selected data register loads its capture value.
In Shift-DR       At each rising edge in Shift-DR, the selected data register
                  shifts right: TDI enters its most significant bit.
Enter Update-DR   REGACC loads the request word and arms its access when the
                  capture-busy flag is clear (section 4).
Falling edge in   REGACC flips the request toggle when its access is armed
Update-DR         (section 4). The boundary register loads its update stage
                  while ``o_bsr_update`` is high.
At Update-DR      REGACC host view records the start or the overrun
                  (section 4).
Every falling     ``o_tdo`` loads bit 0 of the IR shift register in Shift-IR,
                  bit 0 of the selected data register in Shift-DR, and 0 in
                  any other state. ``o_tdo_en`` loads 1 in Shift-IR and
                  Shift-DR and 0 in any other state.
================  ===============================================================

The first bit out of a scan is therefore the captured bit 0, presented at
the falling edge after the rising edge that enters Shift-IR or Shift-DR. A
host samples TDO at the next rising edge, as IEEE 1149.1 requires. A new
instruction drives ``o_bsr_mode`` and ``o_bsr_highz`` from the falling edge
in Update-IR, half a TCK period before the state machine leaves Update-IR.
TRST sets the instruction to IDCODE and clears mode and high-Z
asynchronously.

3.3 Instructions and lock decode
--------------------------------

The instruction register holds the raw five-bit code. The instruction in
effect is decoded from it and the TCK copy of the lock at every moment. An
undefined code decodes as BYPASS. While the TCK lock is set, every code
except IDCODE, BYPASS and BIST_STATUS decodes as BYPASS. The raw code is
kept, so an instruction loaded while locked takes effect when the lock
clears. The instructions in effect are given in the following table.

=============  ======  ====================  ====  =====  ======================
Instruction    Code    Data register         mode  highz  capture/shift/update
=============  ======  ====================  ====  =====  ======================
EXTEST         0x00    Boundary (external)   1     0      yes
SAMPLE         0x01    Boundary (external)   0     0      yes
IDCODE         0x02    IDCODE (32)           0     0      no
CLAMP          0x03    BYPASS (1)            1     0      no
HIGHZ          0x04    BYPASS (1)            0     1      no
REGACC         0x08    REGACC (49)           0     0      no
BIST_STATUS    0x09    BIST_STATUS (16)      0     0      no
BYPASS         0x1F    BYPASS (1)            0     0      no
=============  ======  ====================  ====  =====  ======================

3.4 Boundary register controls
------------------------------

The boundary register sits outside ``kd_top``. Its controls are as follows.

* ``o_bsr_capture``, ``o_bsr_shift`` and ``o_bsr_update`` are high while the
  state is Capture-DR, Shift-DR and Update-DR respectively and EXTEST or
  SAMPLE is in effect. Each is a rising-edge flop of the state and
  instruction, gated low by the TCK lock. The boundary register is
  expected to load its update stage at the falling edge of TCK while
  ``o_bsr_update`` is high, which is the falling edge in Update-DR.
* ``o_bsr_mode`` is high while EXTEST or CLAMP is in effect. ``o_bsr_highz``
  is high while HIGHZ is in effect. Both are falling-edge flops loaded in
  Update-IR and cleared in Test-Logic-Reset, gated low by the TCK lock.
* ``o_bsr_tdi`` is ``i_tdi``. In Shift-DR with EXTEST or SAMPLE in effect,
  ``o_tdo`` takes ``i_bsr_tdo`` at each falling edge.

The lock gate is combinational after the flops, so when the i_clk lock rises
the boundary mode, high-Z and update controls fall within gate delays, with
TCK running or stopped. Functional reset does not change these controls.

3.5 IDCODE
----------

IDCODE is 32 bits. Capture-DR loads
``{IDCODE_VERSION[3:0], IDCODE_PART_HIGH[13:0], i_instance[1:0], MFR_ID[10:0], 1'b1}``.
With the defaults and instance ``i`` this is ``0x14B5_014B | (i << 12)``. Four
instances on one chain therefore read ``0x14B5014B``, ``0x14B5114B``,
``0x14B5214B`` and ``0x14B5314B``.

3.6 BYPASS
----------

BYPASS is one bit. Capture-DR loads 0. A DR scan of ``n`` bits through a
device in BYPASS returns a 0 followed by the first ``n - 1`` TDI bits.

3.7 BIST_STATUS
---------------

BIST_STATUS is 16 bits with the ``bist_status_t`` layout. Capture-DR loads
the synchronized copy of ``o_bist_status`` with each done bit qualified by its
pair. Each bit crosses through its own two-stage synchronizer. The pairs are
(``mbist_done[c]``, ``mbist_pass[c]``) for each March controller,
(``ict_done``, ``ict_pass``) and (``fuse_boot_done``, ``fuse_boot_ok``). The
synchronized copy also passes one more TCK flop, and a done bit is captured
as 1 only when its pair read the same at two successive rising edges:

``done = sync.done & dly.done & (sync.pass == dly.pass)``

Pass bits and the reserved bits are captured as synchronized. A pass bit is
valid only when its done bit is 1. A pass bit that changes while its done
bit stays 1 makes the done bit read 0 at one capture.

On the i_clk side a done bit of ``o_bist_status`` never changes within one
cycle of a change of its pass bit (7.4), and the constraints bound the paths
into the first stages to one i_clk period, far less than a TCK period. A
first stage that samples a pair while it changes therefore reads done 0 or
the whole pair, and the pair check above holds a done bit back for one more
edge after any change. A capture that reads a done bit as 1 reads the pass
bit that belonged to it, for a rising done (a run that ends) as for a falling
done (a new start, or a functional reset that clears a finished run), however
close together the changes of a pair come.

The synchronizers move on TCK edges only. A change of ``o_bist_status`` is
seen by a Capture-DR whose capturing edge is at least the fifth rising TCK
edge after the change (two synchronizer edges, one edge of margin for
metastability, the pair check, then the capture). From Run-Test/Idle, two TCK
cycles in Run-Test/Idle after the change are enough, because the capturing
edge is the third edge of a DR scan. A falling done bit is seen one edge
sooner.

The i_clk rules that produce the bits are in section 7.4.

4. REGACC
=========

4.1 Data register
-----------------

REGACC is 49 bits, shifted least significant bit first. The Update-DR view is
given in the following table.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
0        write      1 write, 0 read
16:1     addr       Register-bus address
48:17    wdata      Write data (ignored on a read)
=======  =========  ==========================================================

The Capture-DR view is given in the following table.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
0        done       The last started access has its answer
1        error      Answer's error bit (valid when done)
2        overrun    The last Update-DR was dropped (see 4.3)
3        busy       The Update-DR of this scan will be dropped (see 4.2)
16:4     zero       Zero
48:17    rdata      Answer's rdata (valid when done; zero for writes and
                    errors)
=======  =========  ==========================================================

Every REGACC access is a register-bus request from ``MASTER_TAP`` with
``wstrb`` all ones.

4.2 Host view and busy flag
---------------------------

The TCK side keeps two kinds of state:

* In flight: the synchronized copy of the request toggle differs from the
  synchronized acknowledge toggle. Both copies are two-stage ``kd_sync``
  instances clocked by TCK. An access is in flight from the second rising
  edge after the falling edge in its Update-DR until its acknowledge reaches
  TCK, whatever the host view says.
* Host view: pending, done, error, overrun and rdata.

Busy is high when an access is in flight, when pending is set, or while
``xing_live`` is low (section 2.2). Busy covers pending because the
acknowledge reaches the in-flight flag one edge before it sets done, and
pending is set before the in-flight flag rises. Capture-DR reports busy and
keeps a copy of it, the capture-busy flag, which decides the Update-DR of the
same scan.

Every bit that Capture-DR loads, busy included, comes from TCK flops that
change only at rising TCK edges. A functional reset reaches them only through
synchronizers. TRST and power-on reset clear them at once, but also clear the
data register and the state machine, so no capture loaded during such a
reset is shifted out. A capture therefore shows a whole answer or busy 1,
whatever the timing of a reset against TCK.

4.3 Rules
---------

The rules are applied at TCK edges, in this order.

1. At Capture-DR with REGACC in effect, the data register loads
   ``{rdata, 13'b0, busy, overrun, error, done}`` and the capture-busy flag
   loads busy.
2. At the rising edge that enters Update-DR with REGACC in effect and the
   capture-busy flag clear, the request word is loaded from the data register
   and the access is armed. At the falling edge in Update-DR an armed access
   starts: the request toggle flips. At the rising edge that leaves Update-DR,
   pending is set and done, error, overrun and rdata clear.
3. At Update-DR with REGACC in effect and the capture-busy flag set, nothing
   is sent. At the rising edge that leaves Update-DR overrun is set, and done,
   error and rdata keep their values.
4. When the acknowledge toggle edge reaches TCK and pending is set, done
   is set, error and rdata load the answer and pending clears. When pending is
   clear the answer is discarded.
5. On entering Test-Logic-Reset (by TMS or TRST), pending, done, error,
   overrun, rdata and the capture-busy flag clear. The in-flight flag, the
   toggles and the held words are not touched.
6. While the host view is in reset (TRST, or ``xing_live`` low after a
   functional reset) the capture-busy flag is held set and the host view is
   cleared.
7. TRST, power-on reset and a functional reset disarm an armed access at
   once.

Consequences:

* The command of a scan is taken if and only if the scan's own capture shows
  busy 0. A scan whose capture shows busy 1 never starts an access, even if
  the access in flight finishes before its Update-DR.
* After a command of its own and no reset, a capture shows done equal to
  the inverse of busy.
* An Update-DR after Test-Logic-Reset while the dropped access is still in
  flight sets overrun and starts nothing. Test-Logic-Reset never replays an
  access: the i_clk side acts only on a toggle edge, and Test-Logic-Reset
  does not touch the toggles. Note that five TMS highs taken from Shift-DR or
  Pause-DR pass through Update-DR, which offers the partly shifted register as
  a command as 1149.1 defines. A host resets from Run-Test/Idle or with TRST
  to avoid it.
* After Test-Logic-Reset the answer of a dropped access never appears as
  done.
* The request toggle is the one flop that decides whether an access is
  sent, from the arm flag alone, and the word it sends was loaded half a TCK
  period before. TRST at the falling edge in Update-DR leaves the toggle old
  or new, a functional reset there resets both sides of the crossing, and
  any reset at the rising edge that enters Update-DR leaves the access
  disarmed. An access is therefore sent whole or not at all.
* A capture while ``xing_live`` is low shows busy 1, so its scan starts
  nothing. An Update-DR while ``xing_live`` is low sets nothing in the host
  view. An Update-DR after that time whose capture fell in it is dropped and
  sets overrun.
* While the TCK lock is set REGACC decodes as BYPASS: no capture, no access.

4.4 Host sequence and latency
-----------------------------

Every DR scan passes Update-DR, so every REGACC scan offers a command. The
recommended sequence is:

1. Scan the command. Its Update-DR starts the access.
2. Stay in Run-Test/Idle for at least 8 TCK cycles.
3. Scan the next command, or a read of ``0x0000`` (GLOBAL ID, no side
   effect) when there is none. If the capture shows busy 1, this scan's
   command is dropped (the next capture shows overrun 1), so the host repeats
   step 3 with the same command. If it shows busy 0, this scan's command is
   taken, and done tells what became of the previous command. With done 1,
   error and rdata are its answer. With done 0, its answer was lost to a
   Test-Logic-Reset, TRST or functional reset, and its effect on the target
   may or may not have happened.

After Test-Logic-Reset, TRST or a functional reset the host needs no
resynchronizing reads. It selects REGACC again and continues with step 3,
repeating its next command while the capture shows busy 1. A host that
needs the outcome of a command lost to a reset reads the target again. This
rule comes from the REGACC model (``make model``; see the model document)
and is exercised by the ``regacc_busy_tlr`` test of ``ctl-tap`` and the
``tlr_resync`` case of the quadrant tests.

With TCK at 48 MHz, an idle register bus and a target answering one cycle
after its request, done is set within 8 TCK cycles of Run-Test/Idle after the
Update-DR (make target ``ctl-tap``, test ``regacc_latency``). The request
toggle flips at the falling edge in Update-DR. The i_clk side takes 3 cycles
from the toggle to the bus request, the bus takes 4 cycles plus the target
latency, and the acknowledge takes 3 TCK edges to reach the host view.

The acknowledge moves on TCK edges only. An answer is seen by a Capture-DR
whose capturing edge is at least the fifth rising TCK edge after the i_clk
edge that loaded the answer (two synchronizer edges, one edge of margin for
metastability, one edge to load the host view, then the capture). After a
wait with TCK stopped, two TCK cycles in Run-Test/Idle before the scan are
enough.

4.5 i_clk side
--------------

``kd_tap_bridge`` keeps the last request toggle it served. When the
synchronized request toggle differs, it registers the request word into a
``reg_req_t`` (master ``MASTER_TAP``, ``wstrb`` ``4'hF``), raises
``o_m_valid`` until ``i_m_grant``, waits for ``i_m_rsp_valid``, then loads
``o_ack_rsp`` and flips ``o_ack_tgl`` at the same edge. It serves one access
at a time. It never starts an access without a toggle edge. ``o_ack_rsp`` has
no reset and changes only with an answer. A functional reset returns
``o_ack_tgl`` to 0 and leaves ``o_ack_rsp`` as it was, so an edge that the TCK
side sees from the reset loads a whole word while busy reads 1.

5. Register bus
===============

5.1 Master handshake
--------------------

A master raises ``i_m_valid[m]`` with a stable ``i_m_req[m]`` and holds both
until ``o_m_grant[m]`` is high in a cycle. The request is taken at that
rising edge; the master lowers valid (or presents a different request) after
it. ``o_m_grant`` is combinational from ``i_m_valid`` and the bus state.
Exactly one ``o_m_rsp_valid[m]`` pulse with ``o_m_rsp`` follows each grant,
two or more cycles later. The ``master`` field of the request a block sees
is the granted index, whatever the master drove.

5.2 Arbitration
---------------

The bus holds one transaction at a time. It grants only when idle, and it is
idle from the cycle after the ``o_m_rsp_valid`` pulse. Arbitration is
round-robin over the three masters: the master granted last has the lowest
priority, and the others follow in index order after it (APB 0, TAP 1,
PROC 2, wrapping). After reset the order is APB, TAP, PROC. With all three
requesting continuously, grants cycle APB, TAP, PROC, APB, and so on.

5.3 Timing
----------

A mapped, allowed request granted in cycle ``g`` runs as follows.

==========  ==================================================================
Cycle       Action
==========  ==================================================================
g           ``o_m_grant[m]`` high; the request is registered
g+1         Decode: block select, alignment and lock check registered
g+2         ``o_blk_valid[b]`` high for one cycle with ``o_blk_req``
g+2+L       Block answers (``L >= 1``); answer registered
g+3+L       ``o_m_rsp_valid[m]`` high with ``o_m_rsp``
g+4+L       Bus idle; a new grant is possible
==========  ==================================================================

A refused request (5.4) is answered by the bus itself: ``o_m_rsp_valid[m]``
is high in cycle ``g+2`` with ``error`` 1 and ``rdata`` 0, and no
``o_blk_valid`` pulse is issued.

A master that raises ``i_m_valid[m]`` in cycle ``t`` is granted by cycle
``t+8+2L`` and sees its ``o_m_rsp_valid[m]`` pulse by cycle ``t+11+3L``,
where ``L`` is the longest block latency among the transactions involved,
because round-robin lets at most two other grants in ahead of it.

5.4 Decode and refusal
----------------------

Address bits 15:8 select block ``b`` of ``reg_block_e`` (values 0 to 10).
The bus refuses, with error, a request whose

* bits 15:8 exceed 10 (unmapped block),
* bits 1:0 are not zero (misaligned), or
* ``i_lock`` is high in the decode cycle and the address is not ``0x0000``
  (ID), ``0x0008`` (LOCK) or ``0x000C`` (BIST_PASS).

Reads and writes are treated alike. While locked the SCHED block is
unreachable, as is every block other than GLOBAL. A request already passed
to a block completes normally when the lock rises. Offsets within a block are decoded
by the block (bits 7:0); an unmapped offset answers error there.

A block answers each ``o_blk_valid`` pulse exactly once, one or more cycles
later. An answer from a block not selected, or a second answer, is ignored
and fails an assertion.

6. APB4 slave
=============

6.1 Transfer
------------

``kd_apb_slave`` follows APB4. It takes a transfer in the cycle PSEL is high
while it is idle (normally the setup cycle; a transfer whose setup cycle fell
in reset is taken in its access cycle). It keeps PREADY low until the answer
is ready, then raises PREADY for exactly one cycle with PRDATA and PSLVERR.
PREADY, PRDATA and PSLVERR are flop outputs, and PRDATA and PSLVERR are zero
whenever PREADY is low. PRDATA is the answer's rdata on a read and zero on a
write or an error. PSTRB is passed as ``wstrb``; a read
passes ``wstrb`` zero. Registers apply byte strobes as section 7 states.

6.2 Errors
----------

The slave answers PSLVERR without a register-bus access when

* ``PADDR[1:0]`` is not zero (misaligned), or
* ``PPROT[2]`` is 1 (instruction access).

PPROT[0] (privileged) and PPROT[1] (non-secure) are not checked. An error
from the register bus (unmapped block or offset, lock refusal, write to a
read-only register, write to a busy unit) answers PSLVERR.

6.3 Wait states
---------------

A locally refused transfer has zero wait states: PREADY is high in the first
access cycle. A transfer through the register bus with setup in cycle ``s``
presents its request in cycle ``s+1``; with no contention it is granted in
cycle ``s+1``, and PREADY is high in cycle ``g+4+L`` (``L`` the block
latency), that is ``4+L`` wait states. A GLOBAL register (``L`` = 1)
therefore has 5 wait states and a bus-refused transfer 3 (make target
``ctl-regbus``, test ``apb_wait_states``).

6.4 Reset
---------

While ``rst_n`` is low PREADY is low, no request is issued and a transfer in
progress is lost; the APB master keeps waiting. A transfer whose access
phase is under way when the reset ends is taken in the first cycle after it
and completes normally.

7. Global registers
===================

7.1 Access rules
----------------

``kd_glb_regs`` answers each request one cycle after its ``i_reg_valid``
pulse. Only bits 7:0 are decoded. An unmapped offset (including a misaligned
one) answers error. A write to a read-only register answers error and
changes nothing. An error answer and a write answer carry rdata zero. Byte
strobes apply to every writable field.

7.2 Register table
------------------

The global registers are given in the following table.

======  ===========  ======  ==========  ==========================================
Offset  Name         Access  Reset       Fields
======  ===========  ======  ==========  ==========================================
0x00    ID           RO      IDCODE      The IDCODE value of 3.5
0x04    INSTANCE     RO      strap       Bits 1:0 ``i_instance``, others 0
0x08    LOCK         RW1S    0x5 (POR)   Bit 0 effective lock (RO), bit 1 software
                                         lock (write 1 with ``wstrb[0]`` to set),
                                         bit 2 fuse lock (RO), others 0
0x0C    BIST_PASS    RO      0           ``bist_status_t``, bits 31:16 zero
0x10    IRQ_STATUS   RW1C    0           Bits 16:0 sticky causes
                                         (``irq_cause_e``); write 1 clears
0x14    IRQ_ENABLE   RW      0           Bits 16:0 enables
0x18    IRQ_RAW      RO      0           Bits 16:0 equal IRQ_STATUS
======  ===========  ======  ==========  ==========================================

LOCK resets only on power-on reset; its read value after a functional reset
is the value before it.

7.3 Interrupts
--------------

``i_irq_event[k]`` high in a cycle sets IRQ_STATUS bit ``k`` at the end of
that cycle. A write of 1 to bit ``k`` clears it unless ``i_irq_event[k]`` is
high in the cycle the write takes effect; then the event wins and the bit
stays set. A write that clears applies at the edge where the answer is
registered (the cycle of ``i_reg_valid``). ``o_irq`` is a flop loaded with
``|(IRQ_STATUS & IRQ_ENABLE) & ~o_lock`` as registered values, so it follows
a change of status, enable or lock one cycle later. Lock masks ``o_irq`` but
not IRQ_STATUS.

7.4 BIST pass summary
---------------------

BIST_PASS is a flop loaded every cycle from the inputs as follows:

* ``mbist_done[c] = i_mbist_done[c]``
* ``mbist_pass[c] = i_mbist_done[c] & ~i_mbist_fail[c] & ~i_fuse_boot_error``
* ``ict_done = i_ict_done``, ``ict_pass = i_ict_done & ~i_ict_fail``
* ``fuse_boot_done = i_fuse_boot_done``,
  ``fuse_boot_ok = i_fuse_boot_done & ~i_fuse_boot_error``
* ``reserved`` zero.

A pass bit is computed in one i_clk flop, so the TAP never sees a pass built
from separately synchronized done and fail.

``o_bist_status`` gives the TAP the same pairs in flops of their own. Its
pass bits are BIST_PASS's one cycle later. Its done bit of a pair is 1 in
cycle *c* only when BIST_PASS showed done 1 and one pass value for that pair
in cycles *c* - 2 to *c*, so a done bit that reads 1 has a pass bit that
holds from cycle *c* - 1 to *c* + 1. A done bit therefore rises at least two
cycles after BIST_PASS and falls in the cycle that BIST_PASS changes.
The sticky boot CRC or region error forces every March pass bit low. A void
block, which a failed fuse program command leaves behind, is skipped at boot
without an error (fuse controller 10.F.3), so it does not force them.
The pass bits are readable while locked.

8. Lock
=======

8.1 Sources
-----------

The lock state is three flops reset only by ``por_rst_n``, given in the
following table.

================  =====  ======================================================
Flop              Reset  Rule
================  =====  ======================================================
fuse lock         1      At an ``i_lc_valid`` pulse: cleared if
                         ``i_lc_unlocked`` is 1 and the first-lifecycle flag
                         is set; set if ``i_lc_unlocked`` is 0; unchanged
                         otherwise.
first-lifecycle   1      Cleared by the first ``i_lc_valid`` pulse.
software lock     0      Set by a write to LOCK with ``wdata[1]`` and
                         ``wstrb[0]`` high. Nothing else clears it.
================  =====  ======================================================

Only the first lifecycle result after power-on reset can clear the fuse
lock. A result after a functional reset can set it but never clears it.
The fuse controller gives a lifecycle result at boot and at the end of each
lifecycle lock command, which reads the copies back and reports them like
the boot, so a die whose copies now read as locked is locked when the
command ends.

8.2 Effective lock
------------------

``o_lock`` is a flop loaded with the next values of the fuse lock and the
software lock ORed, so it changes at the same edge as its source; it resets
to 1 by ``por_rst_n``. A write to LOCK that sets the software lock raises
``o_lock`` at the edge where the answer is registered; every request decoded
by the bus after that edge is filtered.

8.3 TCK copy
------------

The TCK copy of the lock is set asynchronously while ``o_lock`` is high or
``tap_rst_n`` is low, and clears at the second rising TCK edge after both
are released. It gates the instruction decode (3.3) and the boundary
controls (3.4) at once.

8.4 Effects
-----------

The effects inside the control path are:

* TAP: decode to BYPASS (3.3), boundary mode, high-Z, capture, shift and
  update held low (3.4).
* Register bus: refusal of every address except ID, LOCK, BIST_PASS (5.4).
* ``o_irq`` masked (7.3).

``o_lock`` goes to the rest of ``kd_top`` and to the endpoints and collars.

9. Unit tests
=============

The unit tests are in ``dv/unit/ctl``. ``make -f dv/unit/ctl/ctl.mk
ctl-test`` builds and runs both with Verilator (``--binary --timing
--assert``) and prints one PASS or FAIL line per test. Each test takes a seed
(``SEED=n``, default 1) and has a cycle watchdog.

``ctl-tap`` (``tb_kd_tap``: ``kd_tap``, ``kd_tap_bridge`` and a register-bus
target model with random grant and answer latency) checks the walk through
all 16 states with the state-dependent outputs, IR capture, IDCODE after TRST
and after TMS reset, BYPASS length, the instruction decode table and boundary
controls, the falling-edge update of the instruction seen on boundary mode
and high-Z (``update_ir_edge``), REGACC writes and reads against a model,
overrun, Test-Logic-Reset amid REGACC traffic without replay or stale done, a
command dropped because its capture saw an access in flight that ended before
its update, the busy bit read across a Test-Logic-Reset with an access in
flight (``regacc_busy_tlr``), REGACC latency, lock decode to BYPASS, a lock
raised with TCK stopped, BIST_STATUS ordering and functional reset of the
crossing alone.

``ctl-regbus`` (``tb_kd_regbus``: ``kd_apb_slave``, ``kd_regbus``,
``kd_glb_regs``, two register-bus master models and ten block models)
checks random traffic from three contending masters against a model,
round-robin order, PSLVERR on unmapped, misaligned, PPROT[2] and locked
accesses, wait states, global register behaviour, interrupt set and clear
collision, lifecycle lock rules and lock bits surviving functional reset.
