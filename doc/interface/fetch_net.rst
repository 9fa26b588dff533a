=================================================
Pattern fetch, network root and response sink
=================================================

The hub side of the scan data path sits in ``kd_net_hub`` inside ``kd_top``.
Pattern fetch (``kd_pfetch``) reads pattern data over AXI4 and presents one
packet per descriptor. The network root (``kd_net_root``) builds the two
header flits, takes packets from pattern fetch, from the processor's inline
sends and from the BIST scheduler (``kd_bist_sched``), and replicates each
packet to the routers that serve its destinations. The response sink
(``kd_rsp_sink``) takes every packet of the response ring, holds the NET
register block and passes the answers to the scheduler's READs on to it.
Widths, types and codes are in ``kd_pkg`` and ``kd_net_pkg``. Everything
runs on ``i_clk``.

1. Ports
========

The ports of ``kd_net_hub`` are given in the following table. ``i_rst_n``
is the synchronized functional reset from ``kd_top``.

=====================  ===  ==========================  =======================
Port                   Dir  Type                        Description
=====================  ===  ==========================  =======================
i_clk                  in   logic                       Clock
i_rst_n                in   logic                       Functional reset
i_lock                 in   logic                       Effective lock
i_reg_req              in   reg_req_t                   Shared request
i_fetch_reg_valid      in   logic                       FETCH block request
o_fetch_reg_rsp_valid  out  logic                       FETCH block answer
o_fetch_reg_rsp        out  reg_rsp_t
i_net_reg_valid        in   logic                       NET block request
o_net_reg_rsp_valid    out  logic                       NET block answer
o_net_reg_rsp          out  reg_rsp_t
i_desc_valid           in   logic                       Descriptor from ENQ
o_desc_ready           out  logic
i_desc                 in   fetch_desc_t
o_fetch_idle           out  logic                       Fetch idle (section 2.7)
o_fetch_error          out  logic                       Read or format error
                                                        held
i_inl_req_valid        in   logic                       Inline header request
o_inl_req_ready        out  logic
i_inl_req              in   pkt_req_t
i_inl_valid            in   logic                       Inline payload words
o_inl_ready            out  logic
i_inl_data             in   logic [31:0]
i_inl_last             in   logic                       Final payload word
i_sch_run              in   logic                       Scheduler RUN pulse
                                                        (section 3.5)
i_sch_req_valid        in   logic                       Scheduler header request
o_sch_req_ready        out  logic
i_sch_req              in   pkt_req_t
i_sch_valid            in   logic                       Scheduler payload words
o_sch_ready            out  logic
i_sch_data             in   logic [31:0]
i_sch_last             in   logic                       Final payload word
o_arvalid              out  logic                       AXI4 read address
i_arready              in   logic
o_arid                 out  logic [AXI_ID_W-1:0]
o_araddr               out  logic [AXI_ADDR_W-1:0]
o_arlen                out  logic [7:0]
o_arsize               out  logic [2:0]
o_arburst              out  logic [1:0]
o_arcache              out  logic [3:0]
o_arprot               out  logic [2:0]
i_rvalid               in   logic                       AXI4 read data
o_rready               out  logic
i_rid                  in   logic [AXI_ID_W-1:0]
i_rdata                in   logic [AXI_DATA_W-1:0]
i_rresp                in   logic [1:0]
i_rlast                in   logic
o_net_valid            out  logic [3:0]                 Links to routers 0-3
i_net_ready            in   logic [3:0]
o_net_flit             out  flit_t [3:0]
i_ring_valid           in   logic                       Response ring input
o_ring_ready           out  logic
i_ring_flit            in   flit_t
i_sync_tag             in   logic [SYNC_TAG_W-1:0]      Tag of the current sync
i_sync_tag_load        in   logic                       Load tag, clear matches
o_ans_match            out  logic [31:0]                Answer with tag seen
o_ans_fail             out  logic [31:0]                Fail bit of that answer
o_sch_ans_valid        out  logic                       Scheduler answer pulse
                                                        (section 4.5)
o_sch_ans_ep           out  logic [4:0]                 Its endpoint
o_sch_ans_tag          out  logic [31:0]                Its TAG word
o_sch_ans_status       out  logic [31:0]                Its STATUS word
o_sch_ans_lb_status    out  logic [LB_ST_W-1:0]         Its LB_STATUS bits
o_irq_fetch_error      out  logic                       Event pulse
o_irq_rsp_overflow     out  logic                       Event pulse
=====================  ===  ==========================  =======================

The register bus shares ``i_reg_req`` between both blocks. At most one of
``i_fetch_reg_valid`` and ``i_net_reg_valid`` is high in a cycle. Each block
decodes address bits 7:0.

2. Pattern fetch
================

2.1 Descriptors
---------------

A descriptor (``fetch_desc_t``) holds a 40-bit byte address, a length in
32-bit words and a ``pkt_spec_t``. It is accepted when ``i_desc_valid`` and
``o_desc_ready`` are both high at a rising edge. ``o_desc_ready`` is high
while the eight-entry descriptor queue has room, the fetch is in the run
state and ``i_lock`` is low. It is low during reset and in the first cycle
after it.

The address must be 4-byte aligned. Bits 1:0 are ignored. The payload is the
``length`` words starting at the address, in increasing address order, word
``i`` at byte address ``addr + 4i``. Each 32-bit word is taken from its lane
of the 128-bit beat (byte address bits 3:2 select the lane, lane 0 in
``rdata[31:0]``). The words before the address in the first beat and the
words after the last word in the last beat are read and discarded. A
descriptor therefore reads ``ceil((addr[3:2] + length) / 4)`` beats. A
descriptor of length zero reads nothing and still sends its two header
flits.

A descriptor carries no destination mask, so its destination mode must be
``DEST_UNICAST``, ``DEST_GROUP`` or ``DEST_BROADCAST``. A descriptor with
``DEST_MASK`` is a format error (section 2.5).

2.2 AXI4 reads
--------------

Every read has the attributes of the following table.

=========  ==================================================================
Signal     Value
=========  ==================================================================
ARID       0
ARSIZE     ``3'b100`` (16 bytes)
ARBURST    INCR
ARCACHE    ``4'b0010``
ARPROT     ``3'b000``
ARADDR     16-byte aligned
ARLEN      0 to 15
=========  ==================================================================

A descriptor is split into bursts in address order. Each burst is the
smallest of 16 beats, the beats left in the descriptor and the beats left to
the next 4 KB boundary, so no burst crosses a 4 KB boundary. At most 16
bursts are outstanding. A burst counts as outstanding from the cycle its
ARVALID rises until its RLAST beat. The next descriptor's first burst
follows the current descriptor's last burst without waiting for its data, so
reads of consecutive descriptors overlap.

The pattern buffer holds 256 beats. A burst is issued only when its beats
are free in the buffer. The space is reserved when ARVALID rises and freed
as each beat is read out towards the root. ``o_rready`` is high from the
first rising edge after reset, and the fetch never stalls the read data
channel. RID is not checked. Read data beats that arrive while no burst is
outstanding are discarded.

2.3 Packets to the root
-----------------------

Each descriptor becomes one packet. The fetch presents a header request
(``pkt_req_t`` with the descriptor's ``spec`` and ``length``, mask zero) and
then the payload words, at most one word per cycle. The root takes fetch
requests in descriptor order. The 128-to-32 unpacking sustains one word per
cycle, so consecutive descriptors reach the root without a gap.

2.4 Read errors
---------------

A beat whose RRESP is not OKAY is a read error. At the error the fetch:

* ends the packet in progress, if any, with an abort flit. The packet in
  progress is the one whose request the root has accepted and whose last
  payload word it has not yet taken. A word already presented is sent first,
  and the abort flit follows at once, without waiting for read data. The
  aborted packet is the one being sent when the error arrives, which may be
  an earlier descriptor than the one that read the failing beat. An error
  that arrives between packets (no request accepted, or the last word of
  the accepted packet already taken) sends no abort flit, because no packet
  is open. The pattern still stops with status as below, and the endpoints
  record no abort.
* withdraws every request not yet accepted and flushes the descriptor queue
  and the pattern buffer, so no later descriptor produces a packet.
* enters the drain state. An ARVALID already raised is held until ARREADY,
  as AXI4 requires. Every outstanding burst is received to its RLAST beat
  and its data is discarded. Errors on these beats are ignored.
* captures the byte address of the failing beat (16-byte aligned) and its
  RRESP in ``FETCH_ERR_ADDR_LO``, ``FETCH_ERR_ADDR_HI`` and ``FETCH_STATUS``.
  Only the first error is kept until it is cleared.
* pulses ``o_irq_fetch_error`` for one cycle and raises ``o_fetch_error``.

A read error and a lock abort in the same cycle set both READ_ERROR and
LOCK_ABORT. When nothing is outstanding and the abort flit has been taken,
the fetch enters the halt state. In the drain and halt states
``o_desc_ready`` is low. Writing 1 to ``FETCH_CTRL`` bit 0 in the halt state
clears the error and returns to the run state. The same write in the drain
state answers error and changes nothing. In the run state bit 0 has no
effect. ``o_fetch_error`` is high from the cycle after the error beat until
the clear.

2.5 Format errors
-----------------

A descriptor accepted with destination mode ``DEST_MASK`` is not queued and
reads nothing. At the rising edge that accepts it, the fetch stops the
pattern exactly as for a read error (section 2.4), with the following
differences:

* it sets ``FORMAT_ERROR`` (``FETCH_STATUS`` bit 6) instead of
  ``READ_ERROR`` and leaves the RRESP field at 0.
* it captures the descriptor's byte address, bits 1:0 zero, in
  ``FETCH_ERR_ADDR_LO`` and ``FETCH_ERR_ADDR_HI``.

It pulses ``o_irq_fetch_error`` and raises ``o_fetch_error`` as a read error
does, and the descriptor counts in ``ACCEPTED``. A format error and a read
error at the same edge set both bits, and the address and RRESP are those of
the failing beat. The clear of section 2.4 clears ``FORMAT_ERROR`` too.

2.6 Lock
--------

While ``i_lock`` is high ``o_desc_ready`` is low. When ``i_lock`` is high in
the run state and the fetch is not idle, the fetch aborts exactly as for a
read error, except that it sets ``LOCK_ABORT`` instead of ``READ_ERROR``,
captures no address, raises neither ``o_fetch_error`` nor
``o_irq_fetch_error``, and still needs the clear to return to the run
state. A lock while the fetch is idle aborts nothing and sets nothing.

2.7 Idle
--------

``o_fetch_idle`` is high when the descriptor queue is empty, no descriptor is
being read or unpacked, no request is waiting for the root, the last word
(or abort flit) of every fetched packet has been taken by the root, and the
fetch is not draining. A descriptor accepted at an edge makes
``o_fetch_idle`` low in the next cycle. ``o_fetch_idle`` is high in the halt
state.

2.8 FETCH registers
-------------------

The FETCH block registers are given in the following table. Reads of
``FETCH_CTRL`` return 0. Every write writes all 32 bits (``wstrb`` is
ignored). Unmapped offsets, offsets not word aligned and writes to RO
registers answer error. Every access is answered in the cycle after the
request.

======  ==============  ======  =====  ========================================
Offset  Name            Access  Reset  Fields
======  ==============  ======  =====  ========================================
0x00    STATUS          RO      0x8    Bit 0 READ_ERROR, bit 1 LOCK_ABORT,
                                       bit 2 DRAINING, bit 3 IDLE
                                       (``o_fetch_idle``), bits 5:4 RRESP of
                                       the failing beat, bit 6 FORMAT_ERROR
0x04    ERR_ADDR_LO     RO      0      Error address bits 31:0
0x08    ERR_ADDR_HI     RO      0      Bits 7:0 error address bits 39:32
0x0C    CTRL            WO      0      Bit 0 clear READ_ERROR, LOCK_ABORT,
                                       FORMAT_ERROR and the error address
                                       (halt state only), bit 1 clear both
                                       counters
0x10    LEVEL           RO      0      Bits 3:0 descriptors queued, bits 12:8
                                       bursts outstanding, bits 24:16 buffer
                                       beats reserved
0x14    ACCEPTED        RO      0      Descriptors accepted, wraps
0x18    COMPLETED       RO      0      Packets whose last payload word (or
                                       whose request, for length zero) the
                                       root took without abort, wraps
======  ==============  ======  =====  ========================================

A counter increment and a clear in the same cycle leave the counter at 0.

3. Network root
===============

3.1 Header build
----------------

The root accepts one request at a time and sends the packet's flits in
order: the header flit, the mask flit, then the payload words taken from the
same source until the source marks one last. Flit 0 is a ``pkt_hdr_t``. Its
fields are given in the following table.

===========  ================================================================
Field        Value
===========  ================================================================
ptype        ``ptype_sel`` mapped: CONFIG, SHIFT, CAPTURE, READ
kind_s/e/m   ``spec.kind_s``, ``spec.kind_e``, ``spec.kind_m``
capture      ``spec.capture``
flags        ``{1'b0, spec.flags}``
length       The request's length
===========  ================================================================

Payload words are taken from a source only after its request has been
accepted. Flit 1 is the destination mask. ``DEST_UNICAST`` sets bit
``dest_id``. ``DEST_GROUP`` takes group register ``dest_id[3:0]`` as it is in
the cycle the request is accepted. ``DEST_BROADCAST`` sets all 32 bits.
``DEST_MASK`` takes the request's ``mask`` field. Only inline requests use
``DEST_MASK``, because pattern fetch stops at a descriptor with that mode
(section 2.5). A packet of
length zero has ``last`` on its mask flit. The source must mark exactly the
``length``-th payload word last. Payload flits pass unchanged.

3.2 Arbitration and order
-------------------------

The root takes one request at a time from three sources: the BIST
scheduler, pattern fetch and inline sends. Packets are never interleaved.
The root is between packets in a cycle when it has loaded the last flit of
the previous packet into its central stage (the last payload word, the mask
flit of a packet of length zero, or an abort flit) and the central stage is
free, that is empty or passing its flit to the router buffers at the next
edge. In a cycle in which the root is between packets, ``i_lock`` is low and
the first cycle after reset is over, at most one request is taken, by the
rules of the following table in priority order.

========  =========  ========================================================
Priority  Source     Taken when
========  =========  ========================================================
1         Scheduler  ``i_sch_req_valid`` is high, the drain flag (3.5) is
                     low and ``i_sch_run`` is low
2         Fetch      No scheduler request is taken and the fetch request is
                     valid
3         Inline     No scheduler request is taken, ``i_inl_req_valid`` is
                     high, no fetch request is valid and pattern fetch is
                     idle (``o_fetch_idle``)
========  =========  ========================================================

A request is taken at the rising edge that ends that cycle, and its ready
(``o_sch_req_ready``, the fetch ready or ``o_inl_req_ready``) is high in
that cycle only. The header flit of the next packet can follow the previous
packet's last flit in the next cycle. A descriptor accepted in the same
cycle as an inline request is sent after the inline packet.

When all three sources are valid at a packet boundary with the drain flag
low, the scheduler's packet is sent first and fetch's next. The inline
packet waits until pattern fetch is idle. A scheduler that presents a new
request at every boundary holds off the other two sources for as long as it
does so. While the drain flag is high the scheduler's request waits, and
fetch and inline requests are taken as if it were absent.

3.3 Replication
---------------

Router ``r`` receives a packet when any of mask bits ``8r`` to ``8r+7`` is
set, and receives every flit of it. A flit leaves the root's central stage
only when the buffer of every selected router has room, so every router sees
the same flit sequence for the packets it receives. Each router output has a
five-entry FIFO (``ROOT_OBUF_DEPTH``, the round trip plus one) and a
registered link stage of two entries. A slow router therefore stalls the
others only when its buffer is full, and replication sustains one flit per
cycle when the routers are ready. A packet with mask zero is taken from its
source and sent nowhere. The outputs follow the link protocol of the
interface specification (registered valid and flit).

3.4 Lock and abort
------------------

While ``i_lock`` is high the root accepts no request and takes and discards
every word presented on its three payload inputs. When ``i_lock`` rises during a
packet, the root finishes the two header flits if they have started and then
sends one abort flit (``abort`` and ``last`` set, data zero) in place of the
remaining payload. A packet whose last flit has already entered the central
stage completes normally. An abort flit from pattern fetch ends the packet
the same way and is passed on. The lock does not change the drain flag
(3.5).

3.5 Drain after RUN
-------------------

The scheduler pulses ``i_sch_run`` for one cycle when it accepts a RUN
command. Packets requested before RUN can hold the configuration of the
batch's endpoints (seed, pattern count, expected signature), so they must
reach the endpoints before any packet of the batch. The root therefore keeps
a drain flag, which changes at each rising edge as given in the following
table. The first row that applies decides.

=============================================  =============================
Condition in the cycle before the edge         Drain flag after the edge
=============================================  =============================
``i_sch_run`` high                             Set
Flag set, ``i_sch_run`` low, ``o_fetch_idle``  Cleared
high, ``i_inl_req_valid`` low and no fetch or
inline packet open at the root
Any other                                      Unchanged
=============================================  =============================

A fetch or inline packet is open at the root from the cycle after the edge
that takes its request through the cycle whose edge takes its last flit
(the last payload word, the mask flit for a packet of length zero, or an
abort flit). An open scheduler packet does not hold the flag. While the
flag is set, and in a cycle with ``i_sch_run`` high, no scheduler request is
taken. A scheduler packet already taken is sent to its end.

For a run pulse in cycle ``t`` the flag is set in cycle ``t+1``. With
pattern fetch idle and no inline request or open packet in cycle ``t+1``,
the flag is clear in cycle ``t+2``, and a scheduler request can be taken at
the edge that ends cycle ``t+2``. When the last flit of a fetch packet is
taken at the edge that ends cycle ``u`` and the other conditions hold in
cycle ``u+1``, the flag clears at the edge that ends cycle ``u+1``. The
root cannot tell a descriptor or inline send issued after RUN from an
earlier one, so these delay the batch too.

3.6 Scheduler mark
------------------

Bit 31 (``SCHED_TAG_BIT``) of a READ's tag word marks a READ sent by the
scheduler, and the sink passes only answers with this bit set to the
scheduler (4.5). So that no other source can imitate the mark, the root
sends bit 31 of every payload word of a READ packet (``ptype_sel``
``PSEL_READ``) from pattern fetch or an inline send as zero. The other bits,
the header flits, packets of the other types and every packet from the
scheduler pass unchanged. A well-formed READ has one payload word, its tag,
and an endpoint answers with that tag in its TAG word.

4. Response sink
================

4.1 Ring input
--------------

``o_ring_ready`` is high from the first rising edge after reset, and the sink
takes a flit in every cycle that ``i_ring_valid`` is high. Nothing in the
sink can stall the ring.

A ring packet is well formed when its header is a ``resp_hdr_t`` with type
``PKT_RESP``, its length is at least 2, exactly ``length`` words follow the
header, the last of them carries ``last`` and no flit carries ``abort``.
Other packets are malformed. A malformed packet ends at its first flit with
``last`` or ``abort``. It is discarded and counted in ``BAD_COUNT``, and it
changes no summary.

4.2 Response FIFO
-----------------

The response FIFO holds 512 words in a ``kd_ram_1r1w`` RAM. A broadcast
READ to all 32 endpoints brings 384 words (32 packets of a header and 11
words), so it fits whole with room for 128 more words. A well-formed packet
is stored whole (the
header flit, then its words) when ``length + 1`` is at most the free space
when its header arrives. Otherwise it is dropped whole, ``DROP_COUNT`` is
incremented and ``o_irq_rsp_overflow`` pulses for one cycle when the packet
ends (at the edge that updates the summaries, section 4.3). Software that
never reads ``RSP_DATA`` therefore loses whole packets only, each counted.
Words of a packet
become readable only when its last flit has arrived, so ``RSP_LEVEL`` and
``RSP_DATA`` never show a partial packet. A register request sampled two or
more rising edges after the edge that takes the packet's last flit from the
ring sees the packet. The free space used for the decision is that of the
cycle after the header flit is taken. Reading ``RSP_DATA`` returns the oldest
word and removes it. The FIFO is one queue for every master, so two masters
reading at once split the words between them in bus order. Reading
``RSP_DATA`` while ``RSP_LEVEL`` is zero returns zero with error.

4.3 Summaries and sync
----------------------

When a well-formed packet from endpoint ``e`` ends, whether stored or
dropped, the sink sets ``ANSWERED[e]`` and writes ``FAIL[e]`` with STATUS
bit 0 of the packet. ``i_sync_tag_load`` loads ``i_sync_tag`` and clears
``o_ans_match`` and ``o_ans_fail``. When a well-formed packet from endpoint
``e`` ends and its TAG word equals the zero-extended current tag, the sink
sets ``o_ans_match[e]`` and writes ``o_ans_fail[e]`` with STATUS bit 0. In
a cycle with both a load and such a packet end, the load wins and the
packet's match is lost. The summaries, ``o_ans_match`` and ``o_ans_fail``
change at the rising edge that follows the edge taking the packet's last
flit from the ring. A sync tag has bit 31 clear, so an answer to a
scheduler READ never matches it.

4.4 NET registers
-----------------

The NET block registers are given in the following table. Every write
writes all 32 bits (``wstrb`` is ignored). Unmapped offsets, offsets not
word aligned and writes to RO registers answer error. Reads of
``SUM_CLEAR`` return 0. ``RSP_DATA`` reads are answered two cycles after the
request, every other access in the cycle after it.

======  ==============  ======  =====  ========================================
Offset  Name            Access  Reset  Fields
======  ==============  ======  =====  ========================================
0x00    GROUP0          RW      0      Destination mask of group 0; GROUP n
                                       is at 0x00 + 4n, n = 0 to 15
0x40    ANSWERED        RO      0      Bit e: endpoint e answered
0x44    FAIL            RO      0      Bit e: STATUS bit 0 of endpoint e's
                                       latest answer
0x48    SUM_CLEAR       WO      0      Bit e = 1 clears ANSWERED[e] and
                                       FAIL[e]
0x4C    RSP_LEVEL       RO      0      Bits 9:0 readable words
0x50    RSP_DATA        RO      0      Oldest word, read removes it
0x54    DROP_COUNT      RW      0      Packets dropped for space,
                                       saturating; a write sets it to zero
0x58    BAD_COUNT       RW      0      Malformed packets, saturating; a write
                                       sets it to zero
0x5C    SYNC_TAG        RO      0      Bits 15:0 current tag
0x60    ANS_MATCH       RO      0      ``o_ans_match``
0x64    ANS_FAIL        RO      0      ``o_ans_fail``
======  ==============  ======  =====  ========================================

A summary update and a ``SUM_CLEAR`` bit for the same endpoint in the same
cycle leave the summary updated. A count increment and a write in the same
cycle leave the count at zero.

4.5 Scheduler answers
---------------------

When a well-formed packet ends whose TAG word (word 0) has bit 31 set, the
sink passes it to the scheduler, whether the packet is stored or dropped.
``o_sch_ans_valid`` rises at the edge that updates the summaries (4.3) and
is high for one cycle, the first cycle in which ``ANSWERED`` shows the
answer. For a dropped packet this is the cycle in which
``o_irq_rsp_overflow`` pulses. The outputs of the following table are valid
while ``o_sch_ans_valid`` is high and hold their values until the next
pulse.

=====================  ======================================================
Output                 Value
=====================  ======================================================
o_sch_ans_ep           Endpoint id of the header flit
o_sch_ans_tag          Word 0 (TAG)
o_sch_ans_status       Word 1 (STATUS)
o_sch_ans_lb_status    Bits 6:0 of word 8 (LB_STATUS), zero when the length
                       is below 9
=====================  ======================================================

Every such packet gives exactly one pulse, and a malformed packet or one
with TAG bit 31 clear gives none. A packet takes at least three ring flits,
so two pulses are at least three cycles apart. The answer is stored in the
response FIFO, counted in the summaries and dropped for space exactly as
any other.

5. Reset
========

``i_rst_n`` resets every queue, counter, status and summary, the group
registers, the response FIFO, the drain flag and the scheduler answer
outputs. The reset is synchronous. From the first rising edge with
``i_rst_n`` low until it is released ``o_desc_ready``, ``o_inl_req_ready``,
``o_inl_ready``, ``o_sch_req_ready``, ``o_sch_ready``, ``o_rready``,
``o_ring_ready``, ``o_arvalid`` and ``o_net_valid`` are low. They stay low
in the first cycle after reset (the readies are flop outputs released by the
first rising edge), so a descriptor, an inline or scheduler request or a
ring flit presented in that cycle is taken at the second rising edge. A register request in the first cycle
after reset is answered normally. The TCK domain's reset does not reach
this block. A functional reset with AXI reads
outstanding must reset the AXI interconnect too, because read data of a
burst issued before the reset that arrives after a new burst has been
issued would be taken as the new burst's data.

6. Verification
===============

The unit tests are run from the repository root by ``make test-hub``
(``dv/unit/hub/hub.mk``). It builds one Verilator binary with assertions on
and random initial values, and runs every test on seeds 1 and 2, printing
PASS or FAIL per run. ``HUB_SEEDS`` and ``HUB_TESTS`` select other seeds and
tests. ``make hub-lint`` runs Verilator ``-Wall`` and slang on the RTL. The tests are listed in the following table.

=======  ====================================================================
Test     Checks
=======  ====================================================================
regs     Reset values, unmapped and unaligned offsets, writes to RO
         registers, group registers, one answer per request
fetch    60 random descriptors (unaligned starts, 4 KB crossings, length 0,
         every destination mode) against the reference packets on four
         routers with random ready; counters and idle afterwards
order    Inline sends after fetched packets (DR-5), directed on an idle hub
         and random
mask     Unicast, group, broadcast, explicit and zero masks from both
         sources, routers ready 20% to 100%
error    Read error in a chosen beat: abort flit, drain, halt, status,
         failing address, one event, refusal, clear while draining, recovery.
         Read error between packets: no abort flit, status and event
format   Descriptor with ``DEST_MASK`` alone and behind a packet in progress:
         no packet from it, abort flit for the open packet, FORMAT_ERROR,
         address, one event, halt, clear and recovery
lock     Lock during fetch and during an inline packet: abort flit,
         LOCK_ABORT, refusal of requests, recovery
sink     Whole-packet store and drop (DR-6), a broadcast READ of 32
         answers stored whole, malformed packets, counts, overflow events,
         summaries, per-endpoint clear, tag matching, and reads racing the
         ring
reset    Reset in mid-traffic, then a register read, a descriptor and a ring
         packet in the first cycle after it
perf     Broadcast of six descriptors of 6,000 words (64 chains of 1,000
         flops, S, E and M), latency 200 plus or minus 20 cycles, ARREADY
         50%, RVALID 60%, routers always ready
sched    Scheduler packets (start and stop CONFIG, marked READs) beside
         fetch and inline traffic: no scheduler take while the drain flag
         of a RUN is set, the take two cycles after RUN when nothing is
         open, scheduler ahead of an inline request, the mark rule, and
         every packet requested by the RUN cycle ahead of the batch, in six
         directed phases and a random phase with router stalls
=======  ====================================================================

The AXI4 slave model checks ARLEN, ARSIZE, ARBURST, ARID, alignment, the
4 KB rule, at most 16 outstanding bursts, an address held until ARREADY and
RREADY in every cycle. The router models check that a presented flit is
held until taken. Outside ``sched`` the bench holds the scheduler inputs
inactive, and its reference packets follow the mark rule of section 3.6.

The bench sees the hub only at its ports and through the FETCH and NET
registers, so it runs unchanged on the synthesis netlist (``make
gls-units``). Two cases need the root at a chosen point, and the bench finds
that point from the flits the routers have taken. The root holds at most
eight flits for one router: the central stage, the output FIFO and the link
stage (section 3.3).

* In the error test between packets, router 0 takes nothing and packet A is
  eight flits long. Once ``o_fetch_idle`` shows that the root has taken A's
  last word, the root has no room for B's header, so B's failing first beat
  arrives between packets. A flit of B at router 0 fails the test.
* In the lock test, the lock rises when router 0 has taken a packet's header
  and more than eight of its flits are still owed, so the root has not taken
  its last word. That packet must be the first one cut, and it must end
  with an abort flit.

6.1 Measured results
--------------------

Utilization is the number of payload flits taken on the router 0 link
divided by the cycles from its first flit to its last. The measured results
are given in the following table.

===========================================  ==================  ==============
Figure                                       Value               Make target
===========================================  ==================  ==============
Root payload utilization, perf test,         99.36%, 99.38%,     ``hub.mk test``
seeds 1, 2, 3                                99.44%
Most bursts outstanding, perf test           16                  ``hub.mk test``
===========================================  ==================  ==============
