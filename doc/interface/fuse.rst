Fuse controller
===============

The fuse controller ``kd_fuse_ctrl`` sequences the digital interface of an
eFuse macro of ``FUSE_WORDS`` 32-bit words. It reads the lifecycle state and
the repair blocks at boot, broadcasts the fused repair to the collars over the
March op buses, releases ``o_func_rst_n``, and appends new repair blocks on
command. Its formats and registers are in ``kd_fuse_pkg``.

10.F.1 Macro interface
----------------------

The macro pins are given in the following table.

==============  ======  ======================================================
Port            Dir     Description
==============  ======  ======================================================
o_fuse_addr     out     Word address, stable while read or program is high
o_fuse_bit      out     Bit within the word for programming
o_fuse_read     out     High for ``T_READ`` cycles; data is sampled in the
                        last of them
o_fuse_prog     out     High for ``T_PULSE`` cycles to program one bit to 1
i_fuse_rdata    in      Read data, valid after the macro's access time
==============  ======  ======================================================

Read and program are never high together. After a read the controller leaves
one idle cycle. After a program pulse it leaves ``T_RECOVER`` idle cycles
before the next read or pulse. A blank fuse reads 0 and programming sets a bit
to 1, once.

A reset ends a read or a pulse at once, because the strobes are gated by it.
The controller enters its recovery at every functional or power-on reset, so
after the release it leaves 8 idle cycles (the default of ``T_RECOVER``)
before its first read or pulse, whatever ``T_RECOVER`` held before the reset.
A pulse or read that a reset cuts is therefore followed by the cycles in reset
and then at least 8 idle cycles. A cut pulse may leave its fuse blown or
blank.

10.F.2 Fuse map
---------------

Words 0 to 3 hold four copies of the lifecycle word. A consistent blank
lifecycle (all four copies ``LC_BLANK``, 0) reads as unlocked. Any other value,
or copies that differ, reads as locked. The lifecycle lock command programs
every copy to ``LC_LOCKED`` (all ones).
It then reads the four copies back and reports the result to the lock logic
as the boot does. LIFECYCLE bit 2 takes the new result, and bits 0 and 1
keep those of the boot. A die whose copies now read as locked is therefore
locked when the command ends.

Words 4 to 511 hold the repair region, a sequence of blocks starting at
word 4. A block is a header word, ``ceil(bits/32)`` payload words and a CRC
word. A header of zero ends the region. The header is given in the following
table.

=======  ========  ===========================================================
Bits     Field     Meaning
=======  ========  ===========================================================
31:24    marker    ``BLOCK_MARKER`` (0xB5), or ``VOID_MARKER`` (0xFF) for a
                   void block
23:16    records   Number of records, for software
15:0     bits      Payload length in bits
=======  ========  ===========================================================

A void block is a block that a program command abandoned after an error
(10.F.4). The command raises its marker from 0xB5 to 0xFF by programming
bits 30, 27 and 25 and leaves the records and bits fields as written, so a
void block has the extent of the block it replaces. Its payload and CRC words
hold whatever was programmed before the error. The controller writes no other
marker.

The CRC word is the CRC-32 of IEEE 802.3 (reflected polynomial 0xEDB88320,
initial value all ones, final inversion) over the header and payload words,
each word fed least significant bit first. Payload bits after ``bits`` are
zero and are covered by the CRC.

The payload is a bit stream, least significant bit of the first payload word
first. It holds records one after another. A record is a 7-bit memory id
(bits 6:5 the March controller, bits 4:0 the collar), a 3-bit entry count,
and that many entries. An entry is ``is_col`` (1 bit), the spare index
(2 bits), ``retired`` (1 bit), and, when not retired, the target: a 14-bit
row for a spare row or an 8-bit data bit for a spare column.

10.F.3 Boot
-----------

The boot starts one cycle after the functional reset is released, and its
first read waits for the recovery that follows the reset (10.F.1).
``o_fuse_read`` first rises in the tenth cycle in which the synchronized
reset is high, which is the twelfth cycle in which ``i_rst_n`` and
``i_por_n`` are both high at the ports. It reads
the four lifecycle copies and reports the result to the lock logic (see the
lock section of the control path). It then walks the repair region block by
block. For each block it reads the header, the payload and the CRC word and
checks the CRC. A block with a good CRC is read a second time and decoded.
Each entry becomes one ``MCMD_SET_SPARE`` on the op bus of its controller,
with origin ``ORIGIN_FUSE`` and state ``SPARE_USED`` or ``SPARE_RETIRED``.
Blocks are applied in order, so a later entry for a spare overrides an
earlier one.

A block that fails its CRC is skipped. It sets the sticky CRC error (STATUS
bit 2) and pulses ``o_irq_crc``, and the walk continues with the next block.

Every header other than zero is classed by its marker, as given in the
following table. A damaged block is a block whose marker has gained ones in
the field.

============  ================================  ===========================================
Class         Marker                            Boot action
============  ================================  ===========================================
Block         0xB5                              CRC checked, then applied or skipped
Void          0xFF                              Skipped by its length, with no CRC check,
                                                no apply and no error
Damaged       Any other value holding every     Skipped by its length with no CRC check.
              one of 0xB5                       Sticky CRC error and ``o_irq_crc``
Wrong marker  Any value lacking a one of 0xB5   Sticky region error (STATUS bit 3)
                                                and ``o_irq_crc``.
                                                The walk ends with the region closed
============  ================================  ===========================================

A header of any class whose length runs past the end of the region, that is
whose block would end after word 511, also sets the sticky region error and
the interrupt and ends the walk with the region closed. The length is
compared in full, for every value of the bits field up to 65,535 (2,048
payload words). No block can be appended after a closed region, and
NEXT_FREE then reads 512. Otherwise NEXT_FREE is the word after the last
block, void or not.

BLOCKS counts blocks and damaged blocks as found, blocks with a good CRC as
applied, blocks with a bad CRC and damaged blocks as failed, and void blocks
in a field of their own. A header that closes the region is not counted.
Because the void marking programs three marker bits, one bit that changes in
the field never turns a block into a void block. A block that gains a one reads as damaged and keeps the sticky CRC
error, and a block that loses one of its marker ones reads as a wrong marker.

When the walk ends, ``o_boot_done`` rises, and ``o_func_rst_n`` is released
one cycle later. The op-bus commands wait for each controller's injection
port, which is ready while no March runs. The boot does not depend on the
lock and runs on a locked die.

10.F.4 Programming
------------------

The program command appends one block with every soft change. It is refused,
with an error answer and a status code, while locked, while ``i_prog_block``
is high (10.F.6), while the boot or an earlier command runs, while a boot CRC
or region error is sticky, and when fewer than three words remain. The code
is that of the first reason in this order. Otherwise the controller:

1. Reads every spare word (``RB_SPARE_ROW0`` to ``RB_SPARE_COL1``) of every
   collar, controller 0 collar 0 first. A collar that gives no answer within
   ``RB_TIMEOUT`` cycles is absent. A spare whose ``dirty`` bit is set and
   whose state is not free is a change. It counts the payload bits.
2. Ends with code ``PROG_NOTHING`` when there is no change, or
   ``PROG_ERR_FULL`` when the block does not fit.
3. Programs the header, then walks the collars again and programs the
   records of the changed spares (retirements of fused spares included), the
   zero fill and the CRC word. Only the bits that are 1 are pulsed.
4. Reads the block back and checks the header and the CRC (``PROG_ERR_VERIFY``
   on a mismatch).
5. Walks the collars a third time and sends ``MCMD_SET_SPARE`` with origin
   ``ORIGIN_FUSE`` for each changed spare, which clears its dirty bit.

A change between the walks that alters the length ends the command with
``PROG_ERR_CHANGED``. This is checked while the records are written, when
they run past the length in the header, and again before the zero fill, when
they fall short of it. March runs must not be started while a
program command runs. The command ends with ``o_irq_program``.

A command that ends with ``PROG_ERR_CHANGED`` or ``PROG_ERR_VERIFY`` has
programmed part or all of its block and committed none of it. Before it ends,
it voids the block. It programs bits 30, 27 and 25 of the header, so the
marker reads 0xFF, and reads the header back. When the marker read back holds
every one of 0xB5 and its bits field equals the length the command wrote,
NEXT_FREE moves past the block's planned extent (the header,
``ceil(bits/32)`` payload words and the CRC word). That is where the next
boot looks for the next block. Otherwise NEXT_FREE is set to 512, so every
later command is refused with ``PROG_ERR_FULL`` until a boot has walked the
region again. A command that ends with ``PROG_NOTHING`` or ``PROG_ERR_FULL``
programs nothing and leaves NEXT_FREE unchanged.

The spares named by a void block keep their dirty bits, because the third
walk never ran, so the next command records them again, and no boot applies
the void block. A damaged block or a block with a bad CRC may read whole at a
later boot and be applied, so programming stays refused while the sticky CRC
error is set, and no spare that such a block names is reused (design review
DR-3).

The void marking recovers from one fuse bit that does not blow in the payload,
the CRC word or the records field, and from any change between the walks.
These cases remain:

* A void bit (30, 27 or 25) that does not blow leaves a damaged block. Every
  later boot skips it by its length and sets the sticky CRC error, which
  refuses programming and forces every March pass bit low. Blocks appended
  after it are applied.
* A bit of the header's bits field that does not blow sets NEXT_FREE to 512.
  The next boot skips the void block by the shorter length it reads and takes
  a word inside the block as the next header. A zero word ends the region
  there, and any other word is classed by its marker as above.
* A one of 0xB5 in the header that does not blow sets NEXT_FREE to 512, and
  every later boot ends at the header with a region error.
* A functional reset during a command leaves its block as far as it was
  programmed, with marker 0xB5, and every later boot finds a bad CRC there.

10.F.5 Registers
----------------

The registers are given in the following table. Offsets are within
``BLOCK_FUSE``.

======  ===========  ======  ========  ========================================
Offset  Name         Access  Reset     Fields
======  ===========  ======  ========  ========================================
0x00    CTRL         WO      0         Bit 0 program, bit 1 lifecycle lock,
                                       bit 2 clear program status
0x04    STATUS       RO      0         Bit 0 boot done, 1 boot busy, 2 CRC
                                       error, 3 region error, 4 program busy,
                                       5 program done, 6 program error,
                                       11:8 ``prog_code_e``
0x08    BOOT_CYCLES  RO      0         Cycles from reset release to boot done
0x0C    BLOCKS       RO      0         7:0 found, 15:8 applied, 23:16 failed,
                                       31:24 void
0x10    NEXT_FREE    RO      4         Word where the next block goes
0x14    T_READ       RW      4         7:0 read cycles (0 acts as 1)
0x18    T_PULSE      RW      64        15:0 program pulse cycles (0 acts as 1)
0x1C    T_RECOVER    RW      8         15:0 recovery cycles (0 acts as 1)
0x20    ARRAY_ADDR   RW      0         8:0 window address, one per master
0x24    ARRAY_DATA   RO      \-        Reads the addressed word, then
                                       increments that master's address
0x28    LIFECYCLE    RO      0         Bit 0 read, 1 consistent, 2 unlocked
0x2C    PROG_BITS    RO      0         Payload bits of the last command
======  ===========  ======  ========  ========================================

The codes of ``prog_code_e`` are given in the following table.

====  ================  =====================================================
Code  Name              Meaning
====  ================  =====================================================
0     PROG_OK           Command completed
1     PROG_ERR_LOCKED   Refused, locked
2     PROG_ERR_CRC      Refused, boot CRC or region error sticky
3     PROG_ERR_FULL     Refused, or ended, because the block does not fit
4     PROG_ERR_VERIFY   Read-back of the block differs
5     PROG_ERR_BUSY     Refused, boot or an earlier command running
6     PROG_NOTHING      No change to program
7     PROG_ERR_CHANGED  A change between the walks altered the length
8     PROG_ERR_BLOCKED  Refused, ``i_prog_block`` high
====  ================  =====================================================

Writes to the timing registers and reads of ARRAY_DATA answer error while the
boot or a command runs. The timing registers return to their defaults at
functional reset, so the boot always runs with the defaults. A CTRL write
with more than one command bit set performs the lowest one.

10.F.6 Busy and program block
-----------------------------

The controller exchanges two signals with the BIST scheduler
``kd_bist_sched``, given in the following table.

============  ======  ========================================================
Port          Dir     Description
============  ======  ========================================================
o_busy        out     The boot or a command runs
i_prog_block  in      A batch with a March job runs; the program command is
                      refused
============  ======  ========================================================

``o_busy`` is high from the first i_clk edge of a reset while ``i_rst_n``
is low, from reset release until the
cycle before ``o_boot_done`` rises, and from the cycle after a program or
lifecycle lock command is accepted until the cycle before its
``o_irq_program`` pulse. A read of ARRAY_DATA does not raise it. Every
op-bus command of the fuse controller is sent while it is high. The March
controllers take it as ``i_hold``: they refuse CTRL start, apply and clear
soft repair and hold their scheduler start ready low while it is high. The
scheduler starts no March job while it is high.

While ``i_prog_block`` is high, a program command answers error with
``PROG_ERR_BLOCKED``, unless locked. The lifecycle lock command, the timing
registers and the ARRAY_DATA window are not affected, and a command already
running continues. A program command accepted in a cycle makes ``o_busy``
high from the next cycle, so a March start can meet it only in the cycle of
its acceptance. Such a run goes first, and the command's read-backs wait at
the injection port, which is not ready during a run, until it ends.
