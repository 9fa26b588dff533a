========================================
Redundancy analyser
========================================

The redundancy analyser ``kd_ra`` sits inside every memory collar. It takes
the failing reads of one March run, one per cycle at full rate, assigns spare
rows and columns on the fly where a repair has no other choice, and keeps the
remaining fails in a 16-entry table. After the run it searches every column
choice of the table exhaustively and returns a repair record or an
unrepairable flag. Rows are word addresses and columns are data bits.

Widths and codes are in ``kd_pkg`` (``MAX_SPARE_ROWS``, ``MAX_SPARE_COLS``,
``MEM_BIT_W``, ``RA_TABLE_DEPTH``) and in ``kd_ra_pkg`` beside it.

1. Interface
============

1.1 Parameters
--------------

The parameters are given in the following table.

==============  =======  ========  ==========================================
Parameter       Default  Range     Meaning
==============  =======  ========  ==========================================
WIDTH           72       8..144    Data bits (columns)
AW              12       6..14     Address bits (rows)
SPARE_ROWS      4        0..4      Spare rows of the instance
SPARE_COLS      2        0..2      Spare columns of the instance
==============  =======  ========  ==========================================

1.2 Ports
---------

The ports are given in the following table.

==============  ======  ===============================  ========================
Port            Dir     Type                             Description
==============  ======  ===============================  ========================
i_clk           in      logic                            Clock
i_rst_n         in      logic                            Functional reset
i_clear         in      logic                            New analysis (pulse)
i_row_free      in      logic [3:0]                      Spare rows the analysis
                                                         may use
i_col_free      in      logic [1:0]                      Spare columns the
                                                         analysis may use
i_fail_valid    in      logic                            One failing read
i_fail_row      in      logic [AW-1:0]                   Its word address
i_fail_bits     in      logic [WIDTH-1:0]                Its failing bits,
                                                         1 = failed
i_finish        in      logic                            End of the March (pulse)
o_done          out     logic                            Verdict ready (level)
o_unrepairable  out     logic                            Verdict
o_row_use       out     logic [3:0]                      Spare rows chosen
o_row_addr      out     logic [3:0][AW-1:0]              Row each chosen spare
                                                         row replaces
o_col_use       out     logic [1:0]                      Spare columns chosen
o_col_bit       out     logic [1:0][7:0]                 Bit each chosen spare
                                                         column replaces
==============  ======  ===============================  ========================

The widths 4, 2 and 8 are ``MAX_SPARE_ROWS``, ``MAX_SPARE_COLS`` and
``MEM_BIT_W``. Spare *p* of the vectors is spare row or column *p* of the
memory.

The port has no ready. The analyser accepts a failing read in every cycle
without limit on the run length.

1.3 Handshake and timing
------------------------

``i_clear`` is a one-cycle pulse. It discards every fail in flight, empties
the analyser and samples ``i_row_free`` and ``i_col_free``. Bits at or above
``SPARE_ROWS`` and ``SPARE_COLS`` are ignored. A failing read presented in
the cycle of ``i_clear`` is dropped. ``o_done`` falls in the cycle after
``i_clear``.

A failing read is taken in every cycle where ``i_fail_valid`` is high.
``i_fail_bits`` must be nonzero then. A read with no failing bit is ignored
and flagged by an assertion.

``i_finish`` is a one-cycle pulse after the last failing read of the run. A
failing read in the cycle of ``i_finish`` still belongs to the run. Failing
reads after ``i_finish`` and a second ``i_finish`` are ignored until the next
``i_clear``.

When ``i_finish`` is high in cycle 0, ``o_done`` is high from cycle 28
(``RA_LATENCY``) on, whatever the map. It holds until the next ``i_clear``.
The bound given by the architecture is 40 cycles. An ``i_clear`` in the same
cycle as ``i_finish`` wins, and the finish is ignored. The outputs other than
``o_done`` are zero while ``o_done`` is low. When ``o_unrepairable`` is high,
``o_row_use``, ``o_row_addr``, ``o_col_use`` and ``o_col_bit`` are zero.

1.4 Reset
---------

``i_rst_n`` asserts asynchronously and is released synchronously. Reset
empties the analyser like ``i_clear`` with no free spare. ``o_done`` is low
after reset until a ``i_finish`` has been analysed. The analyser has one
clock domain, so there is no reset of one domain alone.

2. Algorithm
============

2.1 Notation
------------

*R* and *C* are the numbers of free spare rows and columns sampled at
``i_clear`` (*R* ≤ 4, *C* ≤ 2). *F* is the set of distinct failing cells
(row, bit) seen so far. A cell that fails on several reads of the same row is
one cell. *R* and *C* stay fixed for the whole run. They are not lowered as
spares are taken. *MR* is the set of rows given a spare row on the fly and *MC*
the set of bits given a spare column on the fly. The table holds the cells of *F* in
no row of *MR* and no column of *MC*, each once.

For a row *r* not in *MR*, *n(r)* is the number of table entries in row *r*.
For a column *c* not in *MC*, *m(c)* is the number of table entries in column
*c*. These are the only counts the analyser keeps. They are derived from the
table, so the state is bounded by the table, four spare-row addresses and two
spare-column bits.

2.2 Processing one failing read
-------------------------------

A failing read of row *r* with failing bits *B* is processed as follows, in
this order, completely before the next read.

#. When *r* is in *MR*, the read is dropped.
#. The bits of *B* in *MC* are dropped. The bits whose cell is already in the
   table are dropped. The remaining bits are the new cells of the read.
#. **Must-repair row.** When *n(r)* plus the number of new cells exceeds
   *C*, row *r* takes a spare row. Its table entries are removed and the read
   ends. When no free spare row is left the map is unrepairable.
#. **Must-repair column.** Otherwise each new cell in column *c*, in
   increasing order of *c*, is examined. When *m(c)* + 1 exceeds *R*, column
   *c* takes a spare column and every table entry in column *c* is removed.
   When no free spare column is left the map is unrepairable.
#. **Table.** Each remaining new cell is inserted in the table, lower *c*
   first. The slots free before the read are used in increasing order. Slots
   freed by steps 3 and 4 of the same read are free from the next read on. A
   cell with no slot is a **table overflow** and the map is unrepairable.

A read of a row not in *MR* with more than four failing bits always takes a
spare row at step 3, because at most two of its bits lie in *MC* and *C* is at
most 2. This is why the analyser needs only the first four failing bits of a
read and a count saturated at five. Step 4 examines at most two cells, because at step 3
*n(r)* plus the new cells is at most *C*.

Spares are assigned by index. A row of step 3 takes the lowest-numbered free
spare row not yet chosen, and a column of step 4 the lowest-numbered free
spare column not yet chosen.

Once the map is unrepairable, later reads change nothing. The verdict is
given at the normal time.

2.3 Final allocation
--------------------

After ``i_finish`` the table holds *T* with *R'* = *R* − \|\ *MR*\ \| spare
rows and *C'* = *C* − \|\ *MC*\ \| spare columns left. A *choice* is a set of
at most *C'* table columns, named by table slots. The choices, in their
order, are:

#. Choice 0, no column.
#. The column of slot *a*, for every valid slot *a*, in increasing *a*
   (at most 16 choices).
#. The columns of slots *a* and *b*, *a* < *b*, for every pair of valid slots
   holding different columns, in increasing (*a*, *b*) (at most 120 choices).

A choice covers the table entries in its columns. The rows it needs are the
distinct rows of the entries it does not cover. A choice is feasible when it
needs at most *R'* rows. Its cost is its number of columns plus the number of
rows it needs.

The analyser picks the feasible choice of lowest cost and, among those of
equal cost, the one with fewer columns, then the first one in the order
above. When no
choice is feasible the map is unrepairable.

The chosen columns take the lowest-numbered free spare columns not chosen in
2.2, slot *a* first. The needed rows, in increasing order of the lowest table
slot holding each row, take the lowest-numbered free spare rows not chosen in
2.2.

The record is the spare rows of *MR*, the spare columns of *MC* and the spares
of the choice. It covers every cell of *F*. Its number of spares is the
smallest of any repair of *F* with *R* rows and *C* columns (2.4).

2.4 Exactness
-------------

Every decision of 2.2 is forced. Suppose every repair of the cells seen so far
contains *MR* and *MC*. A repair uses at most *C* − \|\ *MC*\ \| columns
outside *MC*. When *n(r)* plus the new cells of row *r* exceeds *C*, row *r*
has more cells outside *MC* than those columns can cover, so every repair
contains row *r*. The same argument with *R* shows every repair contains a
column of step 4. By induction every repair of *F* contains *MR* and *MC*, so
a must-repair spare with none left free proves the map unrepairable.

The table never overflows on a repairable map. After each read every row not
in *MR* has *n(r)* ≤ *C* and every column not in *MC* has *m(c)* ≤ *R*,
because a count only grows at steps 3 to 5 and is checked there, and a
removal only lowers counts. A repair of the cells seen so far covers the table
with at most *R* − \|\ *MR*\ \| further rows of at most *C* entries each and
at most *C* − \|\ *MC*\ \| further columns of at most *R* entries each. So a
repairable prefix leaves at most (*R* − \|\ *MR*\ \|)·*C* + (*C* − \|\ *MC*\ \|)·*R*
≤ 2·*R*·*C* ≤ 16 table entries. Step 5 finds no slot in two cases. Without a
column taken by the read, the table after the read would hold 17 entries.
With a column taken, the table held 16 entries before the read, which needs
*R* = 4, *C* = 2 and no spare taken yet, and after the read it holds at least
16 − 4 + 1 = 13 entries against room for 4·2 + 1·4 = 12. A table overflow
therefore happens only when the fails seen so far, and so *F*, cannot be
repaired. The overflow rule never declares a repairable map unrepairable,
and the verdict does not depend on the order of the reads.

The final allocation is exhaustive. A column outside the table covers nothing
in *T*, so column sets drawn from the table's columns are every useful
choice, and for a given column set the needed rows are the fewest possible.
Because every repair contains *MR* and *MC*, the map is repairable exactly
when a choice is feasible, and the chosen record uses the fewest spares.

The record itself depends on the order of the reads, because a cell counted
in a row before a column reaches its limit can move a decision from a column
to a row. The verdict and the number of spares do not.

2.5 Retired spares
------------------

A retired spare is never free, so it is absent from *R* and *C*. When a spare
chosen in a run fails in the retest, the collar retires it, releases the
other spares chosen in the run and tests the memory again (see the APPLY
rules of the March controller and collar specification). The rows and columns
that the retired spare replaced fail like any others in that pass, so their
cells are in *F*, and the search of 2.3 chooses among every good free spare
at once. The verdict is unrepairable only when no allocation of the good free
spares covers every cell of *F*. Cells under spares that stay in use (fused
repair and soft repair of earlier runs) never reach the analyser.

3. Implementation
=================

3.1 Pipeline
------------

The analyser is the pipeline given in the following table. Each stage is one
cycle.

=======  ====================================================================
Stage    Work
=======  ====================================================================
S0       Input register: row, bits, finish marker
S1       Bit list, first half: per-nibble counts and bit lists, merged over
         half the levels of a binary tree
S2       Bit list, second half: saturated count (0 to 4, 5 = five or more)
         and the first four failing bits
S3       Lookup: the read's row and four bits compared against the 16 table
         entries, the spare rows and the spare columns. The read in commit
         is compared too.
S4       Commit: the rules of 2.2 and the table update
=======  ====================================================================

The lookup results of a read are one commit old when the read reaches
commit. Commit corrects them with the previous commit's changes. Removed slots
are masked with the current valid bits. Slots written by the previous read
take the result of the direct comparison of the two reads. A spare row or
column taken by the previous read takes the same comparison. Back-to-back
reads of one row and of one column are therefore exact.

3.2 Final allocation
--------------------

The finish marker follows the last read through the pipeline. The cycle
after it commits, the table is frozen and the analyser registers the 16×16
sets of slot pairs with equal rows and with equal columns. The next cycle
marks, for every slot, whether it is the lowest slot of its row. Sixteen
evaluation cycles follow. Cycle *a* evaluates the single choice of slot *a*
and the pairs (*a*, *b*) for every *b* > *a*, sixteen lanes in parallel, and
cycle 0 also evaluates choice 0 in a seventeenth lane. A lane masks the
covered slots and counts, over the lowest slot of each row, the rows with an
uncovered entry (a 16-bit population count). Two reduction stages keep the
best choice by the order of 2.3. Because cycle *a* holds only choices above
those of earlier cycles, a later cycle replaces the best choice only with a
lower (cost, columns) pair. The record takes three more cycles. The needed
rows are listed by the same first-four bit list as stage S1 and S2, and the
spare indices are assigned.

3.3 State
---------

The state of the analyser is given in the following table. Nothing else is
kept between reads, so the state does not grow with the run length, the
number of reads of a row or the number of failing rows of a column.

============================  ===============================================
State                         Size
============================  ===============================================
Free spares, R and C          4 + 2 + 3 + 2 bits
Fail table                    16 × (valid, row, bit) = 16 × (1 + AW + 8) bits
Spare rows taken on the fly   4 × (used, row)
Spare columns taken on the    2 × (used, bit)
fly
Unrepairable flag             1 bit
Previous commit's changes     4 inserted lanes with their slots, row taken,
                              4 columns taken
Final allocation              2 × 16×16 equal-row and equal-column bits,
                              16 lowest-slot bits, best choice
============================  ===============================================

3.4 Latency
-----------

The latency is given in the following table, in cycles after the cycle of
``i_finish``.

===============================  ========
Step                             Cycles
===============================  ========
Stages S0 to S4                  5
Equal-row and equal-column sets  1
Lowest slot of each row          1
Sixteen evaluation cycles        16
Two reduction stages             2
Record                           3
Total (``RA_LATENCY``)           28
===============================  ========

The testbench measures the latency on every map (3.5).

3.5 Verification
----------------

The directed testbench (``make ra-directed``) checks 22 records derived by
hand from 2.2 and 2.3, and that ``o_done`` is low after reset. The cases are no fail, a single fail, a must-repair row
accumulated over reads of one cell each, a must-repair column met again in
the next cycle, a read after a row was taken, zero free spares, a must-repair
row with no spare row, a table overflow, exactly two columns and four rows
(16 table entries), one cell more, a map decided by the final allocation alone,
reads of four and five bits over taken columns, reads after ``i_finish``, a
clear in mid-run and during the final allocation, reset during the final
allocation, and a read in the first cycle after reset.

The bit list of stages S1 and S2 has its own testbench (``make
ra-bitlist``, 39 bits). Under random reads, flushes and resets in mid-traffic
it checks every count and listed bit against the read two cycles earlier, and
that the output is valid exactly when a read entered two cycles before with
no flush or reset since, including the first two cycles after every reset.

The map cross-check streams seeded maps into ``kd_ra`` and compares every
result with an exhaustive solver written from this section in NumPy. The
solver enumerates every set of at most *C* columns among the failing columns
with the rows each set leaves, and it is itself compared with a search over
every row and column subset on the maps with at most ten failing rows and ten
failing columns. A map disagrees when the verdicts differ, or the record uses
a spare that is not free, puts one row or bit on two spares, leaves a cell
uncovered or uses more than the fewest spares, or the latency exceeds 40
cycles. The testbench also checks coverage and latency itself.

The maps are split over four builds (WIDTH × AW, SPARE_ROWS, SPARE_COLS):
72 × 12, 4, 2 (half), 144 × 14, 4, 2, 8 × 6, 4, 2 and 39 × 9, 3, 1. Map kinds
cycle through sparse fails, must-repair rows, must-repair columns, exactly the
free spares, a full 16-entry table, overflow, zero free spares, one wide row,
dense blocks, empty maps, hazard maps and retired maps. Hazard maps interleave
one- and two-cell reads of a few rows back to back, so a read often meets a
row or column that the read before it has just given a spare. In 40% of the
other maps the free masks exclude some spares. The stream reads every failing
row in one to five ascending or descending passes, a cell fails on at least
one pass, 15% of the reads repeat at once and 70% follow the previous read
with no gap. The testbench adds a clear in mid-run (2%), a read after
``i_finish`` (5%) and a finish in the cycle of the last read (10%).

Retired maps model the retest of 2.5. One spare row is retired, sometimes two
and now and then all, and in half of the maps spare columns too. A quarter of
the other spares are held by kept repair. The map holds the cells of the rows
and bits that the retired spares had replaced, mostly one each, and in 40% of
the maps cells drawn like another kind against the spares left. The solver is
given the same retired spares, a record that uses a retired spare is a
disagreement, and the check fails when no retired map ran.

The results with seed 1 are given in the following table. ``make test-ra``
runs ra-directed, ra-bitlist and ra-check-ci.

===========  ======  ============  =============  ===============  ========
Target       Maps    Unrepairable  Disagreements  Retired maps     Latency
                                                  (unrepairable)
===========  ======  ============  =============  ===============  ========
ra-check-ci  1,000   464           0              74 (40)          28
ra-check     20,000  9,952         0              1,660 (940)      28
===========  ======  ============  =============  ===============  ========

The latency is the largest over the maps, in cycles, and every map took 28.
``make ra-check RA_SEED=2`` and ``RA_SEED=3`` gave 10,078 and 10,053
unrepairable maps out of 20,000, of which 1,005 of 1,715 and 1,058 of 1,739
retired maps, with no disagreement.
