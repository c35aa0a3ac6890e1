=====================================
Damson-DPI Interface Specification
=====================================

.. sectnum::

Damson-DPI scans the payload of one Ethernet port for literal signatures of 2
to 64 bytes. Payload enters on an AXI4-Stream slave and leaves unchanged on an
AXI4-Stream master, and every packet is followed on the output by one report
record that lists the signatures found in it. Signature records live in DRAM
and are read through one read-only AXI4 master per DRAM channel, two in the
large and layout builds and one in the small build. An AXI4-Lite slave holds
the registers, counters and one interrupt. One clock (``clk``) and one
active-low asynchronous reset (``rst_n``) drive the whole block.

This document states everything that can be seen at the ports. All multi-byte
fields in memory and on the streams are little-endian, and byte 0 of a beat is
``tdata[7:0]``.

Builds
======

Every limit is fixed per build. The table lists the figures that can be seen
at the ports.

==================================== ============ ============ ============
Figure                               Large        Small        Layout
==================================== ============ ============ ============
Stream bytes per beat                32           8            4
Suffix classes                       8            8            2
Class lengths (bytes)                2 3 4 5 6 8  2 3 4 5 6 8  2 4
                                     12 16        12 16
Filter segment bits                  4,096        4,096        256
Tracked flows                        4,096        1,024        16
Buckets x slots                      4,096 x 16   4,096 x 16   64 x 4
Extension rows                       1,024        1,024        16
Largest packet (bytes)               9,216        9,216        1,024
Packet tags (packets in flight)      512          128          16
DRAM channels                        2            1            2
Record fills in flight per channel   64           16           4
Wait-list entries per channel        32           8            4
Tracker entries                      128          32           8
Reorder entries                      512          128          16
Beats awaiting candidates            64           32           16
Held-segment lines of 64 bytes       2,048        1,024        64
Held-segment descriptors             256          64           8
Record cache lines                   1,024        256          16
Hole entries                         64           16           4
==================================== ============ ============ ============

The wrapper modules ``dmsn_top_large``, ``dmsn_top_small`` and
``dmsn_top_layout`` carry the build in their name and are compiled with the
file lists ``rtl/dmsn_large.f``, ``rtl/dmsn_small.f`` and ``rtl/dmsn_layout.f``.

Ports
=====

The table lists the ports. ``B`` is the stream width in bytes. The
``m_axi1_*`` ports of channel 1 are present in ``dmsn_top_large`` and
``dmsn_top_layout`` and absent in ``dmsn_top_small``, which has one channel.

======================= ====== ========= ==========================================
Port                    Dir    Width     Meaning
======================= ====== ========= ==========================================
clk                     in     1         Clock
rst_n                   in     1         Asynchronous active-low reset
s_axis_tdata            in     8B        Payload in
s_axis_tkeep            in     B         Byte enables
s_axis_tlast            in     1         Last beat of a packet
s_axis_tuser            in     66        Input sideband (section 3.1)
s_axis_tvalid           in     1
s_axis_tready           out    1
m_axis_tdata            out    8B        Payload then report out
m_axis_tkeep            out    B
m_axis_tlast            out    1         Last beat of the report
m_axis_tuser            out    67        Output sideband (section 5.1)
m_axis_tvalid           out    1
m_axis_tready           in     1
m_axi_arid              out    7         Channel 0 read ID
m_axi_araddr            out    64
m_axi_arlen             out    8
m_axi_arsize            out    3         Always 5 (32 bytes)
m_axi_arburst           out    2         Always INCR
m_axi_arcache           out    4         Always 0b0011
m_axi_arprot            out    3         Always 0
m_axi_arvalid           out    1
m_axi_arready           in     1
m_axi_rid               in     7
m_axi_rdata             in     256
m_axi_rresp             in     2
m_axi_rlast             in     1
m_axi_rvalid            in     1
m_axi_rready            out    1
m_axi1_arid             out    6         Channel 1 read ID
m_axi1_araddr           out    64
m_axi1_arlen            out    8
m_axi1_arsize           out    3         Always 5 (32 bytes)
m_axi1_arburst          out    2         Always INCR
m_axi1_arcache          out    4         Always 0b0011
m_axi1_arprot           out    3         Always 0
m_axi1_arvalid          out    1
m_axi1_arready          in     1
m_axi1_rid              in     6
m_axi1_rdata            in     256
m_axi1_rresp            in     2
m_axi1_rlast            in     1
m_axi1_rvalid           in     1
m_axi1_rready           out    1
s_axil_aw*, w*, b*      in/out 12, 32     AXI4-Lite write channels (address, data)
s_axil_ar*, r*          in/out 12, 32     AXI4-Lite read channels (address, data)
irq                     out    1         Level interrupt
======================= ====== ========= ==========================================

Every AXI4 master issues reads only and serves its own DRAM channel
(section 8.3). A record fill reads one whole record on its channel under an ID
below the build's record fills in flight per channel, and an ID is used again
on that channel only after the last beat of its read has returned, so no more
fills than that are outstanding on a channel at once. Descriptor ring reads
use ID 127 on channel 0, and channel 1 carries fills only. Responses may
return in any order across IDs, and ``m_axi_rready`` and ``m_axi1_rready`` are
held high outside reset, so a channel's read data never waits on the block.

Port timing
-----------

The block is timed for a ``clk`` of 400 MHz, a period of 2,500 ps. Delays at
the block boundary are measured from the rising edge of ``clk`` at the
block's clock pin. The table gives the input and output delays outside the
block that every port is timed against.

===================================== ============= ======== ========
Ports                                 Delay         Maximum  Minimum
===================================== ============= ======== ========
Every input but ``clk`` and ``rst_n`` Input delay   500 ps   50 ps
Every output                          Output delay  500 ps   -50 ps
``rst_n``                             Not timed
===================================== ============= ======== ========

An input arrives at most 500 ps after the edge, and the rest of the period
is left for the block's path from the port and its setup. An input changes
no earlier than 50 ps after the edge, and the block's hold at its inputs
relies on that. An output must be valid 500 ps before the next edge, so the
block delivers it within 2,000 ps of the edge. The output delay of -50 ps
requires every output to change no earlier than 50 ps after the edge. The
output minimum matches the input minimum, so two blocks, or two units of the
block, wired port to port meet hold between them. ``rst_n`` asserts
asynchronously and feeds only the block's reset synchronizer, so no path
from it is timed.

Input Stream
============

Input sideband
--------------

The table gives the ``s_axis_tuser`` fields.

========== ======= ==========================================================
Bits       Field   Meaning
========== ======= ==========================================================
15:0       flow    Flow index, below the build's tracked flows
47:16      seq     TCP sequence number of the segment's first payload byte
48         stream  The segment belongs to a tracked TCP stream
64:49      groups  Rule-group mask, bit n enables rule group n
65         eos     End of segment, asserted with ``tlast``
========== ======= ==========================================================

Flow, seq, stream and groups are sampled on a packet's first beat. A packet is
one segment.

Beat rules
----------

Every beat but the last must have all ``tkeep`` bits set. The last beat must
have ``tkeep`` set from bit 0 upward with no hole, and may have none set. The
bytes taken from a packet, in order, are its payload. The table gives what
each fault does. Every fault is counted in PROTOCOL_FAULTS once per beat
(a flow out of range on the packet's first beat only) and raises the
PROTOCOL_FAULT interrupt cause. A fault never stalls the input and
never changes how other packets are scanned.

============================================ ===============================================
Fault                                        Effect
============================================ ===============================================
A beat before the last has a ``tkeep`` bit   The beat contributes no bytes
clear
The last beat's ``tkeep`` has a hole         Bytes from the first clear bit on are dropped
flow, seq, stream or groups differ from the  The first beat's values are used
first beat
``eos`` differs from ``tlast``               ``eos`` is ignored
stream set with flow at or above the build's The packet is scanned as if stream were clear
tracked flows
============================================ ===============================================

Oversize packets
----------------

A packet whose payload exceeds the largest packet of the build is cut there.
Its remaining beats are accepted and dropped, the packet counts once in
OVERSIZE_PACKETS, its report carries the oversize flag, and only the bytes
before the cut are scanned and sent on. An oversize stream packet leaves its
flow context invalid.

Flow context and carried bytes
------------------------------

Each tracked flow has a context holding a valid bit, the expected sequence
number and up to 63 carried bytes (the last bytes of the flow's stream). A
packet is handled by its stream bit, flow index and context as follows.

=================================== ============== ========== ==================================
Case                                Carried bytes  Gap flag   Context after the packet
=================================== ============== ========== ==================================
stream clear (or flow out of range) 0              0          Unchanged
Context invalid                     0              0          Started from this packet
Context valid, seq = expected       min(63, kept)  0          Continued
Context valid, seq /= expected      0              1          Started from this packet
=================================== ============== ========== ==================================

When a context is started or continued from a packet of length ``n`` taking
sequence number ``s``, the expected sequence becomes ``s + n`` modulo 2^32
and the carried bytes become the last 63 bytes of the old carried bytes
(none when the context is started) followed by the payload, fewer when the
stream is shorter. A packet of zero bytes that continues a context keeps
its carried bytes, and one that starts it leaves none. A packet cut for
oversize leaves the context invalid. A sequence gap counts in SEQUENCE_GAPS.
Back-to-back packets of one flow always see the context left by the packet
before them.

The carried bytes take part in matching as if they directly preceded the
payload, so a signature may start in an earlier segment and end in this one.

This table holds with reassembly off. With reassembly on, segments are
classed as given in section TCP Reassembly.

TCP Reassembly
==============

With reassembly on, a stream segment that arrives ahead of its flow's
expected sequence is held in an on-chip buffer until the missing bytes have
been scanned. It then enters the scanner in sequence with its carried bytes,
so a signature split across the hole is found as if the segments had arrived
in order. Reassembly covers reordering upstream of the block, over
microseconds. It does not cover a loss, because the segments after a lost
one are held and the sender retransmits only after its own timeout. A loss
therefore ends in a timeout flush, and HOLD_LIMIT should be set to the
expected reordering depth.

Reassembly is off after reset and is turned on by CTRL.REASSEMBLY. While it
is off the block behaves as described in the rest of this document, and the
buffer holds nothing.

Classing
--------

A segment is a packet with the stream bit set and a flow below the build's
tracked flows. Each segment that arrives at ``s_axis`` is classed when its
first beat is accepted, by its sequence number ``s``, its TCP end ``e`` and
the expected sequence ``x`` of its flow context, all modulo 2^32. The TCP end
is ``s`` plus every byte of the segment, those after an oversize cut
included. The segment is ahead of ``x`` by ``s - x`` and behind by
``x - s``, each taken modulo 2^32. A distance from 1 to HOLD_WINDOW is
within the window. A segment has zero bytes when its first beat is its last
and carries no byte. The table gives the outcome of each case with
reassembly on.

======================================== =============================== ================================
Case                                     Scan                            Context after the segment
======================================== =============================== ================================
``s = x``                                Carried bytes, no gap flag      Continued to ``e``
Ahead within the window, held            Later, at its release           Unchanged until the release
Ahead within the window, refused, flow   No carry, gap flag              Started at ``e``
holds nothing
Ahead by any distance below 2^31, not    Joins a flush of the flow       Unchanged until the release
held, flow holds segments
Behind within the window, ``e`` at or    No carry, gap flag              Unchanged
before ``x``
Behind within the window, ``e`` after    No carry, gap flag              Started at ``e``
``x``
Zero bytes, ``s`` not ``x``              No carry, gap flag              Unchanged
Flow holds nothing and ``s`` outside     As with reassembly off          As with reassembly off
the window, or context invalid
Behind outside the window                As with reassembly off          As with reassembly off
======================================== =============================== ================================

The zero-byte row applies at any distance from the expected sequence of a
valid context. A segment cut for oversize leaves the context invalid in the
rows that start or continue it, and unchanged in the rows that leave it
unchanged.

A segment of a flow whose held segments are being released joins the end of
that release whatever its class, unless it has zero bytes. "Started at
``e``" means the context is valid with expected sequence ``e``, as when a
packet starts a context with reassembly off. With reassembly on, the
expected sequence of a valid context therefore moves backward only when a
segment behind it by more than HOLD_WINDOW restarts it, and a duplicate, a
keepalive or an overlapping retransmission never pulls it back. A segment of zero bytes is never held and never joins.

A segment that leaves the buffer is classed again when it enters the
scanner, by this table while reassembly is on and by the table of section 3.4
once it is off. It is never held again and never joins.

Holding
-------

A segment ahead of ``x`` within the window is held when all of the
following are true:

* the flow holds nothing, or ``s`` equals the TCP end of the flow's last
  held segment (even when that segment was cut for oversize),
* the flow has a hole entry, or a free hole entry exists,
* the buffer has room for the segment and the reserve.

A held segment takes no packet tag, history line, collector credit or
reorder slot, and nothing leaves the output for it until it is released.
Tags, history lines and payload offsets are assigned after the hold
decision, so a held segment leaves no gap in them. Each flow has at most one
hole.

The buffer keeps each held segment as a descriptor and a chain of 64-byte
lines. A segment of ``n`` kept bytes takes ``ceil(n / 64)`` lines. While a
segment is being received its length is not yet known, so it is charged a
largest packet of lines until its last beat, and the lines it did not use
are then returned.

The hold decision is taken three cycles after a first beat is accepted, and
a release decision four cycles after the last beat of the segment that
triggers it. While a segment of a flow that holds segments is between these
points (from the third cycle after its first beat is accepted through the
fourth cycle after its last beat is accepted), ``s_axis_tready`` is low at
packet boundaries, so no segment is
accepted between the trigger of a release and its decision. A flush by
timeout or by turning reassembly off can still meet a segment that has been
accepted and not yet decided, and while reassembly is active the input
withholds at least two cycles after every last beat (see Timing, Rate
match), so at most one such segment exists. It
joins the flush when it belongs to the flushed flow. The reserve is
therefore one largest packet of lines and one descriptor, and a segment is
held only while, before it is taken, at least two largest packets of lines
(288 lines in the large and small builds, 32 in the layout build) and two
descriptors are free. A join always finds room.

Release
-------

After each segment of a flow that holds segments has been scanned, the
flow's context is compared with the start of the held bytes (the sequence
number of the first held segment).

* When the expected sequence equals the start, the hole is filled and the
  held segments are released in sequence.
* When the expected sequence has passed the start (it is ahead of the start
  by 1 to 2^31 - 1), or the context is invalid, the held segments are
  released as a flush.
* Otherwise, for example after a partial fill, nothing is released.

A segment of a flow that holds segments which is ahead of ``x`` but not held
(a second hole, outside the window, or no room) starts a flush of the flow
and joins its end, so it is never scanned ahead of the segments that arrived
before it. A hole entry is flushed when more than HOLD_LIMIT cycles have
passed since the hold that created it. Turning reassembly off flushes every
entry, including one created in the cycle of that register write.

Released segments enter the scanner at the next packet boundary, ahead of
new input, one beat a cycle, in the order in which they were held, joiners
last. ``s_axis_tready`` is low at a packet boundary while any release is
pending or in progress, and a packet in progress on ``s_axis`` is finished
first. The input never waits on account of a flow that holds nothing, and
waits for a segment of a flow that holds segments only until its release
decision.

A release becomes pending in the fifth cycle after the last beat of the
scanned segment that decided it was accepted, in the fourth cycle after the
first beat of a refused segment that starts a flush, and in the cycle after
a timeout or a CTRL write flushes an entry. A segment whose first beat is
accepted before the release becomes pending is accepted before the decision.
It joins the release when it belongs to the same flow, and is scanned ahead
of the release otherwise. Because the input waits for the release decision
of a segment of a flow that holds segments, such a segment can only meet a
flush by timeout or by a CTRL write. When releases of several flows are pending at once (a
timeout of several entries, or reassembly turned off), the order of the
flows is free and each flow's segments keep their order.

Packet state
------------

A segment that leaves the buffer takes CUR_GEN, FIRST_MATCH and the filter
map when it enters the scanner, like any packet, so a SWAP or a commit never
waits for a held segment. It keeps the sideband (flow, sequence number,
rule-group mask) of its first beat at the port, and its report header
carries the held flag. The packet order on the output is the order of entry
into the scanner, and the latency figures count from the cycle a segment
enters the scanner.

PACKETS_IN, BYTES_IN, OVERSIZE_PACKETS, PROTOCOL_FAULTS and INPUT_STALLS
count at the port, once for each segment, held or not. SEQUENCE_GAPS counts
packets with the gap flag when they are scanned. A held segment longer than
the largest packet is cut at the port, keeps its first bytes up to the
largest packet, and is released with the oversize flag. Its TCP end is that
of the whole segment, so the next contiguous segment can still be held. As
any cut packet, it leaves its flow context invalid when it is scanned, so
the flow's later held segments are scanned without carry.

Limits
------

The table gives what happens at each limit of the buffer.

=============================== ===============================================
Limit                           Outcome
=============================== ===============================================
Lines or descriptors below the  The segment is refused: scanned at once with the
admission level                 gap flag when its flow holds nothing, joining a
                                flush of its flow otherwise. REFUSED_HOLDS
                                counts it.
No free hole entry              As above, for a flow that holds nothing.
Second hole in one flow         The segment is refused and joins a flush of the
                                flow.
Ahead by more than HOLD_WINDOW  Scanned as with reassembly off when the flow
                                holds nothing, joining a flush otherwise.
HOLD_LIMIT                      The flush of the entry is decided between
                                HOLD_LIMIT + 1 and HOLD_LIMIT + HOLE_ENTRIES + 8
                                cycles after the hold decision that created it,
                                or within HOLE_ENTRIES + 8 cycles after accepting
                                a write that lowers HOLD_LIMIT below the cycles
                                already passed.
Reassembly turned off           Every entry is flushed. Later segments are
                                classed as with reassembly off.
Reset                           Every held segment is discarded.
Oversize held segment           Held cut at the largest packet, released with
                                the oversize flag.
Zero-byte segment               Never held, never joins.
=============================== ===============================================


Output Stream
=============

Output sideband
---------------

``m_axis_tuser`` repeats the packet's input sideband as sampled on its first
beat, with ``eos`` set only on the last payload beat and bit 66 (report) set
on every report beat.

Packet and report
-----------------

Packets leave in the order they entered. A packet leaves as its payload beats
followed by its report. Payload beats carry the payload bytes in order, all
bytes valid except on the last payload beat, which carries ``eos``. A packet of
zero bytes sends its report only. The report is a 16-byte header and then one
4-byte entry per reported match, packed from byte 0 of the first report beat;
``tkeep`` of the last report beat covers only the bytes used, and ``tlast``
marks it. A report of up to four matches fits one large-build beat.

The table gives the report header.

========= ============= ====================================================
Bits      Field         Meaning
========= ============= ====================================================
4:0       count         Matches listed (0 to 16)
8         overflow      More matches existed than are listed
9         gap           The packet followed a sequence gap
10        scan_error    A record could not be read, was malformed, failed
                        its parity check in the cache twice, or a bucket
                        chain was longer than CHAIN_LIMIT
11        oversize      The packet was cut at the largest packet
12        held          The packet was released from the reassembly
                        buffer
13        policed       Hits of the packet were dropped by policing
29:16     length        Payload bytes sent
63:30     reserved      Zero
127:64    generation    The packet's generation
========= ============= ====================================================

The table gives a report entry.

========= ============= ====================================================
Bits      Field         Meaning
========= ============= ====================================================
15:0      signature     Signature ID from the record
29:16     end           Offset in the segment of the match's last byte
31:30     reserved      Zero
========= ============= ====================================================

Entries are in ascending end offset. The order of entries with equal end
offsets is free. A report lists at most 16 matches, the first 16 in that
order, and sets overflow when more existed. In first-match mode a report lists
at most one match, the first in that order, and sets overflow when more
existed.

Matching
========

Signatures and classes
----------------------

A signature of length ``l`` is placed in one suffix class whose length ``L``
is at most ``l``. Software chooses the class. A key of ``L`` bytes occurs in
random payload at about ``256^-L`` per position, and every such occurrence
reads a record, so line rate needs the 2-byte class to hold only signatures
of 2 bytes, and every other signature to go to the least loaded class of 3
bytes or more that fits it. The class key is the
case-folded last ``L`` bytes of the signature. Folding maps bytes 0x41 to 0x5A onto 0x61 to 0x7A and leaves every
other byte alone.

Match rule
----------

A record R reports a match ending at payload byte ``e`` (0-based offset in the
segment) of packet P when all of the following hold. Let ``s = e - l + 1`` be
its start and ``k`` the packet's carried bytes.

1. The ``l`` bytes ending at ``e`` (carried bytes before the payload) equal
   R's signature exactly, or after folding both sides when R is
   case-insensitive.
2. ``s >= -k``, so the match lies within the carried bytes and payload.
3. When ``s < 0``, R's offset and depth are both 0. Otherwise
   ``s >= offset``, and ``e < offset + depth`` unless depth is 0.
4. Bit ``group`` of P's rule-group mask is set.
5. ``add_gen <= g < delete_gen`` on 64 bits, where ``g`` is P's generation.
6. R is linked in its bucket's chain within the first CHAIN_LIMIT extension
   rows (section 8.2).

The host links each record in one slot at a time. A record linked in
several slots is read and reported once for each. A malformed record
contributes no match and sets the packet's scan-error flag when it is read.
A record whose read returns an AXI error response contributes no match and
sets the flag. A bucket chain longer than CHAIN_LIMIT extension rows sets the
flag for every candidate that reaches its end, and records beyond the limit
are never compared.

The filter stage and the bucket table only decide which records are read.
The flag is raised only for records and chains that a candidate reaches, and a
candidate is raised for window ``(e, L)`` when all eight filter bits of the
window's key are set in the class's filter (section 7.4). A window reaching
before the carried bytes never raises a candidate.

Hashes
======

Filter hash
-----------

Eight keyed H3 hashes of 12 bits are defined over a window of ``L`` folded
bytes. Let ``w[0]`` be the window's last byte and ``w[d]`` the byte ``d``
before it. Each distance ``d`` has an 8-by-8 key matrix ``K[d]`` over GF(2)
(section 7.3), and the keyed byte ``y[d] = K[d] w[d]`` has bit ``r`` equal to
the parity of row ``r`` of ``K[d]`` ANDed with ``w[d]`` (bit ``c`` of a byte
is column ``c``). Hash ``j`` is the XOR, for every distance ``d < L`` and
every bit ``b`` set in ``y[d]``, of the constant ``FILTER_MATRIX[j][d][b]``.
The filter uses the low ``HASH_BITS`` bits (12 in the large and small builds,
8 in the layout build) as the bit index into segment ``j`` of the class's
physical filter.

There are two key banks, A and B. A filter of family A is set and probed
with the hashes of bank A, and a filter of family B with those of bank B. The
zero key gives ``K[d]`` the identity for every distance, and the hashes are
then those of release 1.0.

Bucket hash and fingerprints
----------------------------

The 22-bit bucket hash of a class ``c`` key is ``CLASS_CONSTANT[c]`` XORed,
for every distance ``d < L`` and bit ``b`` set in ``w[d]``, with
``BUCKET_MATRIX[d][b]``. The bucket is the low ``BUCKET_BITS`` bits (12, or 6
in the layout build) of the hash over the folded key. The folded fingerprint
is bits 21:12 of the hash over the folded key, and the exact fingerprint is
bits 21:12 of the hash over the key with its case kept.

The bucket hash and the fingerprints are never keyed.

The constants live in ``rtl/dmsn_hash_pkg.sv`` and ``include/dmsn_hash_table.h``,
both written by ``scripts/gen_hash_tables.py`` from a fixed seed.
``FILTER_MATRIX[j][d][b]`` is ``dmsn_filter_matrix[j][d][b]``,
``BUCKET_MATRIX[d][b]`` is ``dmsn_bucket_matrix[d][b]`` and
``CLASS_CONSTANT[c]`` is ``dmsn_class_constant[c]``.

Key format
----------

A key has one 56-bit entry per distance, 0 to 15, in two 32-bit words
(section 11.1). ``K[d]`` is the product ``L U`` over GF(2) of a unit
lower-triangular matrix ``L`` and a unit upper-triangular matrix ``U``, so
every key matrix is invertible. The table gives where their entries lie.
Bits 31:28 of both words are ignored.

======================= ================= ====================================
Word                    Bits              Entry
======================= ================= ====================================
low, ``KEY + 8d``       ``r(r-1)/2 + c``  ``L[r][c]`` for ``r > c``
high, ``KEY + 8d + 4``  ``c(c-1)/2 + r``  ``U[r][c]`` for ``r < c``
======================= ================= ====================================

The diagonal entries of both matrices are 1 and the rest are 0. Distances at
or beyond the longest class length (16, or 4 in the layout build) are stored
and never used.

Filters
-------

The block holds one physical filter per class plus one spare (nine in the
large and small builds, three in the layout build). Each has eight segments of
``2^HASH_BITS`` bits. After reset class ``c`` uses physical filter ``c`` and
the last filter is the spare. A key is in a filter when bit ``H_j(key)`` of
segment ``j``, hashed with the filter's family, is set for all eight ``j``.
Every bit of a word that fails its parity check reads as set (section Parity
and Scrub).

Each filter has a family bit (0 for A, 1 for B) and a holds-bits flag. The
flag is set by the first set that the engine issues to the filter, also one
that fails with PARITY and writes nothing, and cleared when a clear of the
filter completes. After reset every filter is family A
and holds no bits. Only REBUILD changes a family, and only the spare's while
it holds no bits, so the bits of a filter are always set with the family that
probes them.

A bank is in use while a filter of its family holds bits, or while the engine
executes an ADD or INSERT that sets bits in a filter of its family, or would
if it passed its checks (from the cycle the descriptor is taken from the
prefetch buffer until it completes or fails). Which banks a descriptor with
a class not in the build puts in use is free. Right after reset neither bank
is in use.

Signature Table
===============

Records
-------

The signature table is an array of 128-byte records addressed by a 16-bit
record index ``r``. In the one-channel build record ``r`` lies at
``TABLE_BASE + 128 r``. In the two-channel builds the records are interleaved
by bit 0 of the index. Record ``r`` lies in channel ``c = r[0]`` at
``TABLE_BASE_c + 128 (r >> 1)``, where ``TABLE_BASE_0`` is TABLE_BASE and
``TABLE_BASE_1`` is TABLE_BASE1, so each channel holds every other record in
a table of its own. For example, records 6 and 7 lie at ``TABLE_BASE + 384``
and ``TABLE_BASE1 + 384``. The table gives the record layout.

======= ====================================================================
Bytes   Field
======= ====================================================================
0-7     add_gen: generation the record was added in
8-15    delete_gen: generation it was deleted in, all ones while live
16-17   signature ID, reported in the match entry
18      length ``l``, 2 to 64
19      class index (0 to classes - 1), class length at most ``l``
20      flags, bit 0 set for case-insensitive
21      rule group, 0 to 15
22-23   offset
24-25   depth, 0 for no limit
26-31   reserved, zero
32-95   signature, right-aligned: byte ``i`` of the signature is at
        ``96 - l + i``, so its last byte is at byte 95
96-127  reserved, zero
======= ====================================================================

A record is malformed when its length is outside 2 to 64, its class index is
not below the build's classes, its class length exceeds its length, or its
rule group exceeds 15. A record of another class than the candidate's is
skipped without error, so nested signatures in different classes report once
each.

Bucket table
------------

The bucket table is held on chip and written only by the command engine. It
has one row per bucket followed by the extension rows. A row holds the slots
and a link to the next extension row. A slot names a record and holds the
fingerprint that a candidate must agree with: the folded fingerprint for a
case-insensitive record and the exact one for a case-sensitive record. The
tables give the row and slot layout as stored, slot 0 in the low bits.

========================= ====================================================
Row field (low to high)   Meaning
========================= ====================================================
slot[0] .. slot[S-1]      28 bits each
next                      Absolute row index of the next extension row
next_valid                1 when ``next`` is in use
========================= ====================================================

============ ======================================================
Slot bits    Field
============ ======================================================
15:0         record index
25:16        fingerprint
26           case-insensitive
27           valid
============ ======================================================

Row ``b`` below the bucket count is bucket ``b``'s home row. Extension row
``x`` is row ``buckets + x``. A candidate reads its home row and follows
``next`` through at most CHAIN_LIMIT extension rows, and reads every record
whose slot is valid and whose fingerprint agrees (the folded one for a
case-insensitive slot, the exact one otherwise).

DRAM channels
-------------

Each channel has its own AXI4 master and its own record fills in flight, and
its reads never wait for the other channel. A record fill uses the channel of
its record (section 8.1), and descriptor ring reads use channel 0 only. A
lookup that misses while every fill of its channel is in use waits on that
channel's wait list, in order, and is looked up again when the channel frees
a fill. Lookups that meet the other channel's records go on meanwhile.

The block orders nothing across channels. Before it posts a descriptor that
uses records, the host must see its writes of those records complete in both
channels.

A fill whose read returns an error response on any beat completes every
lookup waiting for it with the scan error (section 6.2). The other channel's
fills are unaffected. Each channel counts its own reads, beats and error
responses (section 11.2), and both raise the one DRAM_ERROR cause.

A channel that holds its ``arready`` low, or stops returning read data,
delays only the candidates that need its records. The other channel keeps
serving its candidates until the reorder buffer or the tracker is full
behind the oldest candidate that waits for the stalled channel, and the
input then waits as for any full buffer. When the stalled channel moves again
every candidate completes, and no match is lost or reported twice.

Command Ring
============

The host writes records and the descriptor ring in DRAM, then advances
RING_PRODUCER. The engine reads descriptors in order on channel 0 from
``RING_BASE + 64 (index mod 2^RING_SIZE)``, executes each, and advances
RING_CONSUMER when a descriptor completes. The ring is empty when consumer and
producer are equal (both 16-bit, wrapping). The engine runs only while
CTRL.ENGINE_ENABLE is set and the initialization sweep is done.

Descriptor layout
-----------------

The table gives the 64-byte descriptor.

======= ================================================================
Bytes   Field
======= ================================================================
0       opcode
1       flags: bit 0 commit, bit 1 case-insensitive, bit 2 new row,
        bit 3 row unlink, bit 4 family B
2       class index
3       reserved
4-5     record index
6-7     row: 0xFFFF for the home bucket row, else an extension row number
8-9     expected head: an extension row number, 0xFFFF for none
10-15   reserved
16-23   generation (used when commit is set)
24-47   reserved
48-63   suffix bytes with their case, right-aligned: the class key's last
        byte is byte 63, and the ``L`` bytes at 64 - L to 63 are used
======= ================================================================

Opcodes
-------

The table lists the opcodes. Every opcode computes the bucket and fingerprint
from class, case flag and suffix when it uses them. A descriptor with the
commit flag checks its generation before it acts, and publishes it as CUR_GEN
when it completes.

====== ========= ===========================================================
Code   Name      Action
====== ========= ===========================================================
0      NOP       Nothing (commits when the flag is set)
1      ADD       Invalidate the record's cached line, link the record, then
                 set its eight filter bits (in the spare filter too while
                 its class is rebuilding)
2      DELETE    Invalidate the record's cached line
3      UNLINK    Clear the record's slot, or with row unlink, remove an
                 extension row from its chain
4      REBUILD   Give the spare filter the family named by flag 4, once it
                 holds no bits, and mark the class as rebuilding
5      INSERT    Set the key's bits in the spare filter only
6      SWAP      Give the rebuilding class the spare filter, make its old
                 filter the spare and start clearing it
====== ========= ===========================================================

ADD links the record as the row field says. With row 0xFFFF it takes the
lowest free slot of the home row. With an extension row number and the new
row flag, the engine checks that the home row's link equals the expected head
(0xFFFF when it has none), writes the new extension row with the record in
slot 0 and the old link as its next, and then points the home row at it. With
an extension row number and no new row flag it takes the lowest free slot of
that row. UNLINK without row unlink clears the slot of the named row (0xFFFF
for the home row) that holds the record index. UNLINK with row unlink removes
extension row ``row`` from the chain: the predecessor is the expected head
(0xFFFF for the home row), whose link must point at ``row``, and the
predecessor's link becomes the removed row's link.

Every filter write uses the family of the filter it writes. ADD sets its
bits in the class's filter with that filter's family and, while its class is
rebuilding, in the spare with the spare's family. INSERT sets its bits in the
spare with the spare's family.

REBUILD starts a clear of the spare when the spare holds bits, and completes
only when the spare holds none. It then gives the spare the family of flag 4.
A REBUILD naming the family of the live filters is an ordinary rebuild.

SWAP publishes the new filter map to ingress and completes only when no beat
that carries the old map can still reach the filter read. The class's old
filter then becomes the spare, and when it holds bits its clear starts in
the background as SWAP completes. A clear takes one cycle per word of a
filter segment (128, or 8 in the layout build, section Parity and Scrub),
plus one cycle for each set or repair of another filter in the meantime,
which goes ahead without waiting. Descriptors after a
SWAP run only once it completes, so an ADD after a SWAP sets bits in the
class's new filter. Every ADD costs 32 engine cycles at most, also right after
a REBUILD or a SWAP.

The engine keeps one in-use bit per extension row, all clear after reset. ADD
with new row sets the bit of its row when it completes, and UNLINK with row
unlink clears it when it completes.

Failures
--------

A failing descriptor stops the engine before any of its effects, leaves
RING_CONSUMER at it, sets STATUS.ERROR, counts in DESCRIPTORS_FAILED and
raises the DESCRIPTOR_FAILED cause. Writing CTRL.ENGINE_RESTART clears the
error and fetches the descriptor at RING_CONSUMER again. When a descriptor
has several faults, the code reported is the first of RING_READ, OPCODE,
FLAGS, GENERATION, CLASS, ROW, REBUILD, HEAD, FULL, NOT_FOUND and PARITY.
PARITY is found only after the descriptor has acted, and its effects are
given in section Parity and Scrub. The table lists the error codes.

====== ============== ==========================================================
Code   Name           Cause
====== ============== ==========================================================
1      OPCODE         Opcode above 6
2      HEAD           Expected head differs from the row's link
3      GENERATION     Commit generation not above CUR_GEN, or all ones
4      RING_READ      The descriptor read returned an error response
5      FULL           No free slot in the row
6      NOT_FOUND      No slot of the row holds the record index
7      CLASS          Class index not below the build's classes
8      REBUILD        REBUILD while a rebuild is active, or INSERT or SWAP
                      for a class that is not rebuilding
9      FLAGS          A flag that the opcode does not take, as listed below
10     ROW            A row or expected-head number that names no row of the
                      build, as listed below
11     PARITY         A filter set of an ADD or INSERT found both shadows of
                      a filter word failing parity
====== ============== ==========================================================

The engine checks every field that an opcode uses against the build, so a
descriptor can never write outside the filters or the bucket table. The
fields that an opcode does not use, and the reserved bytes, are ignored. The
checks are the following.

* CLASS applies to ADD, UNLINK, REBUILD, INSERT and SWAP.
* FLAGS applies to every opcode. It fails a descriptor with a flag bit of 5
  to 7 set, with new row on an opcode other than ADD or with row 0xFFFF,
  with row unlink on an opcode other than UNLINK or with row 0xFFFF, or with
  family B on an opcode other than REBUILD.
* ROW applies to ADD and UNLINK. It fails a descriptor whose row is neither
  0xFFFF nor below the build's extension rows, or, for ADD with new row and
  UNLINK with row unlink, whose expected head is neither 0xFFFF nor below the
  build's extension rows. It also fails an ADD with new row whose row is in
  use, and an UNLINK with row unlink whose row is not in use. A failing
  descriptor leaves the bucket table and the in-use bits unchanged, except
  one that fails with PARITY. Such an ADD has linked its record, and an ADD
  with new row has also marked its row in use, so that the host can unlink
  it.

Generations and Updates
=======================

Generations are 64-bit. A packet takes CUR_GEN and the filter map when its
first beat is accepted. CUR_GEN is 0 after reset. A record is live for a
packet of generation ``g`` when ``add_gen <= g < delete_gen``.

The host adds a signature by writing its record with delete_gen all ones and
posting ADD with commit and generation ``G``, which becomes the record's
add_gen. It deletes one by writing delete_gen ``G`` into the record and
posting DELETE with commit ``G``. Packets older than ``G`` still report the
record and newer ones do not. When OLDEST_GEN reaches ``G`` the host posts
UNLINK with commit ``G2``, and may reuse the record's memory or extension row
once OLDEST_GEN reaches ``G2``. OLDEST_GEN is the generation of the oldest
packet in the block, or CUR_GEN when the block is empty.

A rebuild runs REBUILD, an INSERT for every live key of the class, then SWAP.
A rebuild may leave out only signatures whose delete was committed before the
SWAP was posted.

Key rotation
------------

Key rotation makes the filter hashes depend on a secret key, so that payload
cannot be built to collide with loaded keys. The host rotates from the bank
in use (say A) to the other bank while traffic runs, as follows.

1. Read KEY_STATUS and check that bank B is not in use.
2. Write the new key into the 32 words of bank B. Every write must return
   OKAY.
3. For each class ``c``, post REBUILD ``c`` with family B, an INSERT for every
   live key of ``c``, and SWAP ``c``. ADD, DELETE and UNLINK may be posted
   between them as usual.
4. After the last SWAP, bank A is free once the last retired filter has been
   cleared, and KEY_STATUS shows it not in use.

No true occurrence is missed during a rotation, because every filter is
probed with the family its bits were set with. Rotation defends only against
chosen hash collisions. Payload that repeats a loaded class key (for example
a run of zero bytes against a signature ending in six zero bytes) hits that
filter truly under every key, and every such position becomes a candidate
that the comparator rejects.

Registers
=========

Register map
------------

The registers are 32 bits wide. The table lists them. Access RO ignores
writes, W1C clears the bits written as 1, and WO reads as 0. An access to an
address not listed returns SLVERR. Write strobes select the bytes written.
A write is accepted in the cycle in which the later of its address and data
transfers completes, or, if the response of the previous write is still
waiting for ``s_axil_bready`` then, in the cycle in which that response is
accepted.

A write to a key word of a bank in use returns SLVERR and changes nothing. An
accepted key write flushes the descriptor prefetch buffer, so every descriptor
not yet taken for execution is fetched again and hashed with the new key.

======= ================== ====== ============ ========================================
Offset  Name               Access Reset        Fields
======= ================== ====== ============ ========================================
0x000   ID                 RO     0x444D534E
0x004   BUILD              RO     build        7:0 bytes per beat, 11:8 classes,
                                               31:16 tracker entries
0x008   CTRL               RW     0x21         0 SCAN_ENABLE, 1 FIRST_MATCH,
                                               2 ENGINE_ENABLE, 3 ENGINE_RESTART
                                               (write 1, reads 0), 4 REASSEMBLY,
                                               5 SCRUB_ENABLE
0x00C   STATUS             RO     0            0 INIT_DONE, 3:2 engine state
                                               (0 idle, 1 running, 2 waiting,
                                               3 stopped), 7:4 ERROR
0x010   INT_STATUS         W1C    0            One bit per cause (section 11.3)
0x014   INT_ENABLE         RW     0            One bit per cause
0x018   TABLE_BASE_LO      RW     0            Record table address, low word
0x01C   TABLE_BASE_HI      RW     0
0x020   RING_BASE_LO       RW     0            Ring address, low word
0x024   RING_BASE_HI       RW     0
0x028   RING_SIZE          RW     0            4:0 log2 of the ring's entries
0x02C   RING_PRODUCER      RW     0            15:0
0x030   RING_CONSUMER      RO     0            15:0
0x034   CHAIN_LIMIT        RW     4            7:0 extension rows walked at most
0x038   DRAIN_GEN_LO       RW     0xFFFFFFFF
0x03C   DRAIN_GEN_HI       RW     0xFFFFFFFF
0x040   CUR_GEN_LO         RO     0
0x044   CUR_GEN_HI         RO     0
0x048   OLDEST_GEN_LO      RO     0
0x04C   OLDEST_GEN_HI      RO     0
0x050   FILTER_MAP         RO     0x76543210   Physical filter of class c in 4c+3:4c
0x054   SNAPSHOT           WO     0            Write 1 to copy every counter
0x058   VERSION            RO     release      15:8 major, 7:0 minor release
0x05C   KEY_STATUS         RO     0            1:0 bank in use (bit 0 A, bit 1 B),
                                               4+f family of filter f (1 for B),
                                               16+f filter f holds bits
0x060   HOLD_WINDOW        RW     0xFFFF       30:0 largest distance ahead that is
                                               held, in bytes (bit 31 reads 0)
0x064   HOLD_LIMIT         RW     4096         31:0 cycles a hole entry may hold
                                               segments before it is flushed
0x068   REASSEMBLY_STATUS  RO     0            15:0 lines in use, 24:16
                                               descriptors in use, 31:25 hole
                                               entries in use
0x06C   PARITY_LOG         W1C    0            15:0 location, 17:16 kind (0 ON_USE,
                                               1 BY_SCRUB, 2 HARD, 3 ON_SET),
                                               19:18 array (0 FILTER, 1 SHADOW,
                                               2 CACHE_TAG, 3 CACHE_DATA),
                                               30 OVERFLOW, 31 VALID (write 1
                                               clears the register)
0x070   TABLE_BASE1_LO     RW     0            Channel 1 record table address,
                                               low word
0x074   TABLE_BASE1_HI     RW     0
0x078   CACHE_RETIRED      RO     0            15:0 set and way of the latest
                                               retired way, 31:16 ways retired
                                               since reset
0x07C   POLICE_ENABLE      RW     0            15:0 policing on, one bit per
                                               rule group
0x100   counters           RO     0            Counter n below 32 at 0x100 + 8n
                                               (low word) and 0x104 + 8n (high
                                               word)
0x200   KEY_A              WO     0            Bank A, distance d at 0x200 + 8d
                                               (low word) and 0x204 + 8d (high)
0x280   KEY_B              WO     0            Bank B, distance d at 0x280 + 8d
                                               (low word) and 0x284 + 8d (high)
0x300   counters           RO     0            Counter n from 32 at
                                               0x300 + 8(n - 32) (low word) and
                                               0x304 + 8(n - 32) (high word)
0x400   POLICE_GROUP       RW     0            Group g at 0x400 + 4g: 15:0 RATE,
                                               candidates per 256 payload bytes
                                               with 8 fraction bits, 23:16
                                               BURST, whole candidates
======= ================== ====== ============ ========================================

VERSION reads 0x0106 in release 1.6. A CTRL write applies to packets whose
first beat is accepted two or more cycles after the write is accepted, and
clearing REASSEMBLY flushes every hole entry. Lines in use count the lines
of held segments and those charged to a segment being received. Lines,
descriptors and hole entries stay in use until the segments that hold them
have left the buffer, and a segment that joins a flush holds a descriptor
and lines as a held segment does. STATUS shows the engine waiting while a
SWAP waits for its map change and drain, and running while any other
descriptor executes, a REBUILD waiting for the spare's clear included. FILTER_MAP resets to 0x10 in the layout build. A 64-bit register pair is read
low word first: reading CUR_GEN_LO or OLDEST_GEN_LO holds the high word for
the next read of the pair's high word.

Each record fill reads both words of its channel's table base when the
channel's AXI master takes the fill's request, ahead of its address transfer.
A write of TABLE_BASE or TABLE_BASE1 therefore applies to the fills taken
after it, and a fill taken before it reads the old address. The host must
change the bases only while the block is idle or before STATUS.INIT_DONE is
set. In the one-channel build TABLE_BASE1_LO and TABLE_BASE1_HI read 0 and
ignore writes. CACHE_RETIRED gives the line as ``{set, way}``, the way in bits
1:0 and the set above it (section 14.9).

Counters
--------

Every counter is 64 bits and counts from reset. Reads return the values
copied by the last SNAPSHOT write, so all counters read together are
consistent. Counters 32 to 34 stay 0 in the one-channel build. The table
lists them.

==== ====================== ===================================================
n    Counter                Counts
==== ====================== ===================================================
0    PACKETS_IN             Packets accepted
1    BYTES_IN               Payload bytes taken, up to an oversize cut
2    PACKETS_OUT            Reports sent
3    BYTES_OUT              Payload bytes sent
4    CANDIDATES             Filter hits passed to verification
5    BUCKET_HITS            Candidates with at least one agreeing slot
6    RECORDS_FETCHED        Record lookups
7    CACHE_HITS             Record lookups that hit the cache
8    CACHE_MISSES           Record lookups that missed
9    DRAM_READS             Channel 0 read requests, ring reads included
10   DRAM_ERRORS            Channel 0 read beats with an error response
11   MATCHES                Matches listed in reports
12   REPORT_OVERFLOWS       Reports with the overflow flag
13   SEQUENCE_GAPS          Packets with the gap flag
14   SCAN_ERRORS            Candidates ending with a scan error
15   OVERSIZE_PACKETS       Packets cut at the largest packet
16   PROTOCOL_FAULTS        Input beats with a fault
17   DESCRIPTORS_DONE       Descriptors completed
18   DESCRIPTORS_FAILED     Descriptor failures
19   INPUT_STALLS           Cycles with ``s_axis_tvalid`` high and
                            ``s_axis_tready`` low
20   HELD_SEGMENTS          Segments held in the reassembly buffer
21   RELEASED_SEGMENTS      Segments that left the buffer in a release
                            after a filled hole, counted at scanner entry
22   FLUSHED_SEGMENTS       Segments that left the buffer in a flush
                            (joiners included), counted at scanner entry
23   REFUSED_HOLDS          Segments ahead within the window that were
                            not held, and segments ahead of the expected
                            sequence and not held while their flow holds
                            segments (a second hole, beyond HOLD_WINDOW or
                            no room), which start a flush. A segment of zero
                            bytes, or one that joins a release already
                            pending, is not counted
24   PROBE_PARITY           Cycles with a probe read failing parity
25   FILTER_REPAIRS         Filter segments written by a repair
26   FILTER_HARD            Filter parity errors that could not be repaired
27   CACHE_TAG_PARITY       Lookup lanes and scrub reads that find a tag
                            entry failing parity
28   CACHE_DATA_PARITY      Hits and scrub reads that find a data word
                            failing parity
29   FILTER_SCRUBS          Filter scrub passes completed
30   CACHE_SCRUBS           Cache scrub passes completed
31   DRAM_BEATS             Channel 0 read beats
32   DRAM1_READS            Channel 1 read requests
33   DRAM1_BEATS            Channel 1 read beats
34   DRAM1_ERRORS           Channel 1 read beats with an error response
35   CACHE_RETIRED          Cache ways retired
36   POLICED_PACKETS        Packets with the POLICED flag
37+g DROPPED_g              Hits dropped in packets charged to rule group
                            ``g`` (0 to 15)
==== ====================== ===================================================

Each record lookup counts once in CACHE_HITS or CACHE_MISSES. A lookup that
merges onto a fill in flight or waits on a wait list counts as a miss, so
without parity failures the two add up to RECORDS_FETCHED.

Interrupts
----------

A cause sets its INT_STATUS bit, and ``irq`` is high while any INT_STATUS bit
is set with its INT_ENABLE bit. The table lists the causes.

==== ===================== ================================================
Bit  Cause                 Set when
==== ===================== ================================================
0    SCAN_ERROR            A candidate ends with a scan error
1    DESCRIPTOR_FAILED     A descriptor fails
2    DRAIN_REACHED         OLDEST_GEN >= DRAIN_GEN (set again while true)
3    PROTOCOL_FAULT        An input beat has a fault
4    DRAM_ERROR            A read response of either channel carries an
                           error
5    PARITY_CORRECTED      A parity error is corrected by a repair or an
                           invalidation
6    PARITY_HARD           A parity error cannot be corrected
==== ===================== ================================================

Reset and Initialization
========================

``rst_n`` asserts asynchronously and releases synchronously inside the block.
A reset discards every packet, candidate, fetch and descriptor in flight,
every segment held for reassembly, and returns every register to its reset
value. Both key banks return to the zero
key, every filter to family A with no bits, and every extension row to not in
use. While ``rst_n`` is low no port
accepts a transfer: ``s_axis_tready``, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``m_axi_arvalid`` and ``m_axi1_arvalid`` are low and
``m_axis_tvalid`` is low.
The DRAM slave must be reset with the block, as AXI requires.

Inside the block the reset ends three rising clock edges after ``rst_n``
rises, and every port is idle until then. RAM contents are not reset. After
reset an initialization sweep clears the filters, the bucket table, the flow
contexts and the cache. It writes every filter word with its parity and
invalidates every cache tag entry with its parity.
The register port accepts accesses from the first cycle after the reset ends, and register writes made during the sweep are stored
and take effect when it ends. ``s_axis_tready`` stays low and the command
engine stays idle until STATUS.INIT_DONE is set, at most 6,000 cycles after
reset.

Where Requests Meet
===================

The table gives the outcome wherever two requests meet on one address or
resource.

=================================== ========================================================
Meeting                             Outcome
=================================== ========================================================
Register write and packets in       FIRST_MATCH, CUR_GEN and the filter map are sampled
flight                              per packet when its first beat is accepted. Clearing
                                    SCAN_ENABLE stops new packets and lets one in progress
                                    finish. CHAIN_LIMIT applies to candidates that start
                                    their walk after the write, and the order with
                                    candidates in flight is free. A write of TABLE_BASE
                                    or TABLE_BASE1 applies to the fills taken after it
                                    (section 11.1).
Policing register write and         POLICE_ENABLE and POLICE_GROUP are sampled per packet
packets in flight                   when its first beat is accepted (a released segment
                                    when its first beat enters the scanner). A write
                                    applies to every packet whose first beat is accepted
                                    two or more cycles after the write is accepted, which
                                    includes every packet accepted after the write's
                                    response, and to none accepted earlier (section 16.2).
Descriptor and packets in flight    A commit applies to packets whose first beat is
                                    accepted after CUR_GEN changes. Filter bits and links
                                    of an ADD are in place before its commit.
Invalidation, fill and lookup of    A lookup accepted before the invalidation may be served
one record line                     by the old line or by a fill already in flight. A
                                    lookup accepted after it is served by a fill issued
                                    after it. A fill in flight at the invalidation is never
                                    installed.
Two misses on one record line       A lookup that misses while a fill of the line is in
                                    flight waits for that fill and reads nothing itself,
                                    unless the line was invalidated after the fill began
                                    or the fill has received an error response, in which
                                    case the lookup starts a fill of its own.
                                    At most one read of a line is outstanding at a time,
                                    apart from fills made stale by an invalidation.
Two lookups of one uncached line    The second lookup, on the other lane or in the next
together or back to back            cycle, waits for the first one's fill. The line is read
                                    once and installed in one way.
Lookup and the start of its fill's  A lookup that merges onto a fill in the cycle in which
install                             the fill's install starts is served by that fill, with
                                    its other waiters, and reads nothing itself.
Invalidation and the start of a     The fill is not installed, and the lookups waiting for
fill's install                      it are served with its data. A lookup accepted after
                                    the invalidation is served by a fill issued after it.
Miss on a channel whose fills are   The lookup waits at the tail of the channel's wait
all in use                          list, and a new miss on a channel whose wait list is
                                    not empty waits behind it. When the channel frees a
                                    fill, the head of its wait list is looked up again and
                                    then hits, waits for a fill of its line or starts one.
                                    New lookups are taken only while each channel's wait
                                    list has room for every lane in S1 of that channel and
                                    for every new lane, whatever its channel, so lookups of
                                    the other channel and hits go on meanwhile. A lookup
                                    retried after a failing hit never waits on the list.
                                    It enters when its channel has a free fill, and a queued
                                    retry holds back re-entries and new lookups.
Fills of both channels completing   Fills are installed one at a time in the order of
                                    their last beats, channel 0 first when both channels
                                    return a last beat in one cycle.
Ring read and a fill on channel 0   They take channel 0's read requests in turn, so each
                                    waits at most one grant of the other.
Record writes in two channels and   The block orders nothing across channels. The host
the descriptor that uses them       posts the descriptor only after it has seen its record
                                    writes complete in both channels.
A stalled channel and the other     The other channel serves its candidates until the
channel                             reorder buffer or the tracker is full behind the oldest
                                    candidate that waits for the stalled channel (section
                                    8.3).
Flow-context read and its pending   The later packet always sees the context written by the
write                               earlier one, however close they are.
Bucket update and lookup            A row is written whole, and a lookup sees it entirely
                                    before or after the write.
SWAP and a packet boundary          A packet whose first beat is accepted after the map
                                    changes uses the new map. A packet in progress keeps the
                                    old one.
Key write and a descriptor in       A descriptor taken for execution before the write keeps
execution or prefetch               its hashes. If it sets bits in a filter of the written
                                    bank, or would if it passed its checks, the bank is in
                                    use and the write is refused. Every descriptor behind
                                    it is fetched and hashed again after an accepted write.
Key write and REBUILD in one cycle  The spare holds no bits when REBUILD gives it a family,
                                    so the bank is not put in use and the write is
                                    accepted. The INSERTs after the REBUILD are hashed
                                    with the new key.
Key write and the end of a clear    When the clear that frees a bank completes in the
in one cycle                        cycle of the write, whether the write is accepted or
                                    refused is free.
Key write during the                Accepted, because every filter is empty. The key is
initialization sweep                in force when the sweep ends.
Hold decision and a timeout flush   The segment leaves in the flush, after the flow's
of one flow                         other held segments. Whether it counts in
                                    HELD_SEGMENTS as well as FLUSHED_SEGMENTS is free.
Reassembly register write and       A write that sets REASSEMBLY applies to segments whose
segments in flight                  first beat is accepted two or more cycles after the
                                    write is accepted, and to none accepted earlier. A write
                                    to HOLD_WINDOW applies to segments whose first beat is
                                    accepted one cycle before the write is accepted or
                                    later, and to none accepted earlier. A released segment
                                    is classed again with the HOLD_WINDOW in force when its
                                    first beat enters the scanner. A write to HOLD_LIMIT
                                    applies to segments whose first beat is accepted after
                                    the write is accepted, and to the hole entries already
                                    held. A segment in flight at the write that turns
                                    reassembly off is classed with reassembly on or off. If
                                    it would be held, it is either scanned as with
                                    reassembly off or held and flushed at once, which differ
                                    only in the held flag and the counters.
Release and a CTRL write            A release in progress finishes. Turning
                                    reassembly off flushes the other entries, and
                                    each flow keeps its order.
SWAP or commit and a release        A released segment takes the map and CUR_GEN when
                                    its first beat enters the scanner. The SWAP
                                    completes after the released packet in progress,
                                    as after any packet in progress.
Two matches at one end offset       Their order in the report is free.
Two nested classes at one position  Each compares only records of its own class.
Repair and a set of one filter      Both go through the write pipeline in order, and the
word                                later takes the newer data forwarded from the earlier,
                                    so the word keeps the set bit and the repaired data.
Set or repair and a probe of the    The probe reads the old word. A failing old word reads
word in one cycle                   as set, and only its count and log entry are left out.
                                    The scrub never meets a probe, because it reads the
                                    copies only in cycles without a probe read.
Scrub read and a set or repair of   The scrub reads the old word. A failure found this way
the word in one cycle               is repaired, counted and logged as any other, and the
                                    repair takes the newer data of the set.
Scrub and a background clear        The filter is not repaired while it is cleared. The
                                    scrub waits at the word and visits it again when the
                                    clear ends. A clear that starts while a repair of its
                                    filter is in the pipeline writes after it.
Repair and REBUILD or SWAP          A repair writes a physical filter whatever the map
                                    and changes no family or holds-bits flag, so REBUILD
                                    and SWAP act as without it. The clear that SWAP
                                    starts is ordered after the repair.
Scrub and a key rotation            The scrub and repairs use no key and put no bank in
                                    use, so a key write is accepted or refused as without
                                    them, and a family flag changes only by REBUILD.
Cache parity invalidation and an    Both take the same arbitration, in either order, and
ADD or DELETE invalidation of one   both leave the line invalid. A later lookup misses and
line                                fetches the record again.
Cache parity invalidation and a     As for a command invalidation (row Invalidation, fill
lookup or fill of one line          and lookup of one record line). A retried lookup
                                    enters after the invalidation, so it is served by a
                                    fill issued after it.
Cache scrub and a lookup, fill or   The scrub takes only cycles without a tag-stage
invalidation of one line            operation and never reads a line in the cycle in which
                                    it is written. A lookup that hits the pointer's line
                                    is the line's visit.
Reset during a repair               The repair is lost. RAM contents are not reset, and the
                                    initialization sweep writes every filter word with its
                                    parity and invalidates every cache tag entry, so no
                                    half-written word remains.
Access in the first cycle after     PARITY_LOG reads 0 and CTRL reads 0x21. No probe,
reset                               lookup, set or scrub reads a filter or cache word
                                    before the sweep has written it. A write that clears
                                    SCRUB_ENABLE during the sweep takes effect when the
                                    sweep ends, so no scrub starts.
Write of 1 to PARITY_LOG bit 31     The event is logged with VALID set and OVERFLOW
and an event in one cycle           clear. With events of both units in that cycle,
                                    the cache event is logged and OVERFLOW is set.
Filter and cache events in one      The cache event is logged and OVERFLOW is set.
cycle
=================================== ========================================================

Parity and Scrub
================

The Bloom filters and the record cache carry even parity. A word is checked
whenever it is read, and a background scrub reads the words that traffic
leaves alone. A failing filter word is written again from one of its two
shadow copies, and a failing cache line is invalidated and fetched again. An
upset in one bit of a word can therefore add candidates or DRAM reads, but
never removes a match. Checks on use are always made, and the scrubs run
while CTRL.SCRUB_ENABLE is set.

Protected arrays
----------------

The table lists the protected arrays.

=================== ========================================= =====================================
Array               Word and parity                           Checked
=================== ========================================= =====================================
Filter read copies  32 data bits and one parity bit           By every probe read and by the scrub
Filter shadows A    32 data bits and one parity bit           By every set and repair and by the
and B                                                         scrub
Cache tags          One parity bit over a tag entry and its   By every lookup of the set and by
                    valid bit                                 the scrub
Cache data          One parity bit per 64-bit word of the     By every lookup that hits and by
                    96 kept bytes, 12 bits a line             the scrub
=================== ========================================= =====================================

The bucket table, the payload history, the reorder buffer, the flow contexts,
the reassembly buffer, the cache landing buffers, the fill tables, the wait
lists and the FIFOs carry no parity. Two flipped bits in one word are not
detected.

Word formats
------------

A filter segment is held as words of 32 bits, 128 words in the large and
small builds and 8 in the layout build. Bit index ``i`` of a segment lies in
word ``i[HASH_BITS-1:5]`` at bit ``i[4:0]``. A stored word has 33 bits, the
data in bits 31:0 and the parity in bit 32, chosen so that the XOR of all 33
bits is 0. Zero data has parity 0.

Every segment of every physical filter is kept in its read copies, which
serve the probes, and in two shadow copies A and B, which serve the write
path. Every write of a word writes the same 33 bits, with parity computed
from the new data, into both shadows and every read copy. The initialization
sweep, sets, clears and repairs all write this way.

A cache line holds 12 parity bits beside its 96 kept bytes in both read
copies of the data RAM. Bit ``j`` is the even parity of data word ``j``,
record bytes ``8j`` to ``8j + 7``, and all 12 are written at every install.
Each tag entry has one parity bit, the XOR of the tag and its valid bit,
which is written whenever the entry is written: at an install, an
invalidation, the initialization sweep and a parity invalidation.

Filter checks on use
--------------------

Every probe read checks its word. A failing word reads as set in every bit,
so the probe can only become a candidate. This holds in every cycle, also in
a cycle in which the same word is written, because a read that meets a
write returns the old word. The check adds no stage to the probe path, and
the latency from hash to collector is unchanged.

PROBE_PARITY counts cycles. It steps by one in each cycle in which at least
one probe read of the beat fails in a segment that is not written in that
cycle. A failure in a segment written in the cycle of the read still reads
as set, but is neither counted nor logged. A probe does not name the word
it read, so its log entry gives word 0. A probe failure raises no cause and
starts no repair. The scrub finds, repairs and logs the word when it reaches
it.

Filter scrub
------------

The filter scrub runs while CTRL.SCRUB_ENABLE is set, as it is after reset,
from the second cycle after STATUS.INIT_DONE is set. Both scrubs take the
enable through one more register stage, so a CTRL write stops or starts
them one cycle later than it applies to packets. One pointer names the word
address that the scrub reads in every filter and segment.

An idle read cycle is a cycle in which no probe reads the filters, because
the Bloom read stage holds no beat or holds a beat with no byte to probe (for
example a beat after an oversize cut). In an idle read cycle every read port
of every copy of every physical filter, the spare included, reads the
pointer word. In every cycle in which the write path takes no set or
repair, shadows A and B of every segment read the pointer word. A word is
visited when one copy read and one shadow read of it have returned. The
visit marks every segment in which a copy or a shadow failed.

When a visit marks no segment, the pointer moves on to the next word.
Otherwise every filter with marked segments gets one repair, which writes
all of its marked segments at once, and the word is then visited again. The
pointer moves on once a visit finds no failure other than hard errors
already reported at this word. A pass ends when the pointer wraps from the
last word to word 0, and FILTER_SCRUBS counts it. A pass takes at least one
idle read cycle per word when nothing fails, and every word found failing
adds the cycles of its repair and of its next visit.

A filter is never repaired while it is being cleared. When a visit marks a
segment of a filter under a background clear, the pointer waits at the word
until the clear ends and then visits it again.

Clearing SCRUB_ENABLE stops both scrubs at their pointers once a repair or
invalidation already started is done, and setting it again continues from
there.

Repairs and hard errors
-----------------------

A repair takes the write pipeline like a set and is ordered with sets and
clears. It enters the pipeline only in a cycle in which no set is taken. For
each marked segment it reads shadows A and B, and takes A when A passes,
else B when B passes. Newer data of a set or repair still in the pipeline
wins over the shadow read, as for a set. The word is then written with fresh
parity into both shadows and every copy. A repair changes neither the family
nor the holds-bits flag of its filter.

A segment is a hard error, and nothing is written to it, when both of its
shadows fail, or when it fails again in the visit right after its own
repair. Probes of the word keep reading it as set wherever a copy fails.
The scrub moves on, and the next pass finds and reports the word again.

Sets
----

Every set reads shadows A and B of all eight segments in the cycle it is
taken. For each segment it takes the newer data forwarded from a set or
repair still in the pipeline, else shadow A when A passes, else shadow B
when B passes, so a set never writes data from a failed word. Because the
set then writes both shadows and every copy, it also corrects a single
failed shadow or copy of the words it sets. Such a correction is not counted
or logged.

A set that finds both shadows of a segment failed, with no forwarded data,
writes nothing in any of the eight segments and is a hard error. The ADD or
INSERT that issued it completes after its last set and fails with error
PARITY (section Failures). The failure comes after the descriptor's other
effects, so an ADD has already linked its record and invalidated its cached
line, and these stay. Its commit is not published. Before ENGINE_RESTART the
host must replace the descriptor in the ring (for example by a NOP), because
an ADD executed again would link its record a second time.

The filter named in PARITY_LOG lacks the key and must be retired. When no
rebuild is active, the host posts REBUILD for the class, an INSERT for every
live key of the class with the new key included, and SWAP, which makes the
failed filter the spare and clears it. The commit of the failed ADD can be
carried by that SWAP. When the class is already rebuilding and the failed
filter is its live filter, the rebuild in progress retires it, and its
INSERTs must include the new key. When the failed filter is the spare of the
rebuild in progress, the rebuild is finished with SWAP and the class is
rebuilt once more at once, and the new key can be missed until that second
SWAP.

Record cache
------------

Every lookup checks the tag entries of all four ways of its set. A way whose
entry fails does not hit, and is invalidated in that cycle (valid bit
cleared, parity written).

A lookup that hits checks the 12 data words it reads. On a failure its
result is discarded and nothing reaches the comparator for it. The line is
invalidated through the same path as a command invalidation, so fills of
the record in flight become stale, and the lookup enters the cache again
after the invalidation, ahead of new lookups. It then misses and is compared
against the fill, so a match is still reported, one DRAM latency later. When
the retried lookup hits and fails again, the line is invalidated again and
the lookup goes to the comparator with an error. Its candidate then ends
with the scan-error flag (report header bit 10), counts in SCAN_ERRORS and
raises SCAN_ERROR, the record contributes no match, and nothing waits. A way
whose data fails again after a refill is retired (section 14.9).

The cache scrub keeps a pointer over every line (set and way). Lines whose
valid bit is clear are skipped, one a cycle. In a cycle in which the cache's
tag stage carries no lookup, replay or invalidation, while SCRUB_ENABLE is
set and STATUS.INIT_DONE is set, the valid line at the pointer has its tag
entry and both data copies read and checked, and the pointer moves on. The
scrub reads nothing while a repair of a failed line waits in the retry
queue, and after a lookup's visit moves the pointer into another set it
takes one cycle to load that set's tag entries. A lookup that hits the line
at the pointer counts as its visit and also moves the pointer on. A failing tag entry invalidates its way, and a failing
data word invalidates the line through the invalidation path. The scrub
never takes a cycle from a lookup and never reads a line in the cycle in
which it is written. A pass ends when the pointer wraps from the last line
to the first, and CACHE_SCRUBS counts it.

Counts, causes and log
----------------------

The table gives what every event counts, which interrupt cause it raises and
what it writes into PARITY_LOG.

==================================== ================= ================ ========== ======== ======================
Event                                Counter           Cause            Array      Kind     Location
==================================== ================= ================ ========== ======== ======================
Probe read fails                     PROBE_PARITY      None             FILTER     ON_USE   filter, segment, 0
Scrub repairs a segment              FILTER_REPAIRS    PARITY_CORRECTED FILTER or  BY_SCRUB filter, segment, word
                                                                        SHADOW
Segment fails right after its repair FILTER_HARD       PARITY_HARD      FILTER     HARD     filter, segment, word
Scrub finds both shadows failed      FILTER_HARD       PARITY_HARD      SHADOW     HARD     filter, segment, word
Set finds both shadows failed        FILTER_HARD       PARITY_HARD      SHADOW     ON_SET   filter, segment, word
Lookup finds a tag entry failed      CACHE_TAG_PARITY  PARITY_CORRECTED CACHE_TAG  ON_USE   set, way, 0
Scrub finds a tag entry failed       CACHE_TAG_PARITY  PARITY_CORRECTED CACHE_TAG  BY_SCRUB set, way, 0
Hit finds a data word failed         CACHE_DATA_PARITY PARITY_CORRECTED CACHE_DATA ON_USE   set, way, lowest word
Scrub finds a data word failed       CACHE_DATA_PARITY PARITY_CORRECTED CACHE_DATA BY_SCRUB set, way, lowest word
Retried lookup fails again           CACHE_DATA_PARITY PARITY_HARD      CACHE_DATA HARD     set, way, lowest word
Data check fails on a suspect way    CACHE_DATA_PARITY PARITY_HARD      CACHE_DATA HARD     set, way, lowest word
                                     and CACHE_RETIRED
==================================== ================= ================ ========== ======== ======================

PROBE_PARITY steps once per cycle, as given above. FILTER_REPAIRS steps
once for every segment that a repair writes, and the array is SHADOW when
only a shadow of the segment failed. A set that finds both shadows failed
also fails its descriptor, which counts in DESCRIPTORS_FAILED and raises
DESCRIPTOR_FAILED. It counts once in FILTER_HARD and logs its lowest failing
segment. CACHE_TAG_PARITY steps once for each lane whose lookup
finds at least one failing entry, and once for each failing entry the scrub
finds. A replay or command invalidation that finds a failing tag entry in
its set counts and logs it as a lookup does (ON_USE). The lowest word of a
scrub failure is taken over both data copies. A scrub visit that reads a
copy failing in the cycle in which a set rewrites the word repairs the
segment again, so the word is counted in FILTER_REPAIRS and logged although
the set had already corrected it.

PARITY_LOG holds the latest event. An event sets VALID, and an event that
arrives while VALID is set also sets OVERFLOW. Writing 1 to bit 31 clears
the whole register, so it reads 0 as after reset. When one unit has several
events in one cycle, which of them is logged is free, and the others are
counted but do not set OVERFLOW. The table gives the location field.

================ ============== ===============================================
Array            Bits           Field
================ ============== ===============================================
FILTER, SHADOW   6:0            Word
                 9:7            Segment
                 13:10          Physical filter
CACHE_TAG,       3:0            Data word, 0 for a tag entry
CACHE_DATA       5:4            Way
                 6+S-1:6        Set, where ``S`` is 8 in the large build, 6 in
                                the small build and 2 in the layout build
================ ============== ===============================================

Location bits above the fields read 0. Record ``r`` lies in cache set
``r[S-1:0]`` in the one-channel build and ``r[S:1]`` in the two-channel
builds, whose set index skips the channel bit.

Retired cache ways
------------------

Each cache way has a suspect bit, a refilled bit and a retired bit, and reset
clears all three. A data check is the check of the data words of a hit or of
a scrub read. A failing check on a way that is not suspect makes the way
suspect and is otherwise handled as given in section 14.7. An install into a
suspect way sets its refilled bit, and a passing check clears both bits. A
failing check on a suspect way that has been refilled since it became
suspect retires it, and a failing check on a suspect way not yet refilled
(a second hit on the same line before its invalidation) is handled as the
first. A retired way's tag entry is cleared, and until reset it never hits
and is never chosen for an install.
The lookup whose hit failed is retried, or ends with the scan error when it
was itself a retry, as for any failing hit. The retirement is counted, raises
PARITY_HARD and is logged as given in section 14.8, and CACHE_RETIRED shows
the ways retired since reset and the set and way of the latest.

A way with a stuck data bit is therefore retired when it fails again after a
refill with no passing check between, and its set goes on with its other
ways. A single upset fails once, is invalidated and refilled, and then
passes. A set whose four ways are
all retired installs nothing, and every lookup of it misses and is served
from a fill, one DRAM latency later.

Timing
======

The table gives the figures that the block meets, measured at the ports with
``m_axis_tready`` held high. Latency runs from the cycle a packet's last beat
is accepted to the cycle its last report beat is sent.

=================================== ============================================
Figure                              Value
=================================== ============================================
Latency, every record read hits     48 cycles at most
the cache
Latency, otherwise                  48 cycles plus two DRAM latencies at most,
                                    while each channel's record misses stay
                                    within its record fills in flight per
                                    DRAM latency
Input acceptance at line rate       98% of beats or more (workload in the
                                    architecture document)
Candidates retired                  At least one per cycle when records hit the
                                    cache and each candidate reads up to two
ADD cost                            32 engine cycles at most once the
                                    descriptor is fetched
Latency, a record read meets a      48 cycles plus two DRAM latencies at most
cache data parity error             when the packet's other record reads hit
                                    the cache, else 48 cycles plus three DRAM
                                    latencies, also for the packets behind it
=================================== ============================================

For a released segment the latency runs from the cycle its last beat enters
the scanner. When the two channels have different latencies (for example 100
and 400 cycles), a DRAM latency in these figures is that of the slower
channel.

A candidate whose record misses holds its tracker entry for the DRAM latency
and the four beats of the record, plus about 40 cycles in the block. At 0.4
record fills a cycle over both channels of the large build and 250 cycles of
DRAM latency, about 122 of its 128 tracker entries are then busy.

Rate match
----------

The output carries a report after every packet, so the input gives up cycles
to make room for report beats. When a packet's last beat is accepted, the
packet is charged the largest report it can have. The charge is lowered to
the header beats when the packet raises no candidate, and it is settled to
the real size of the report when the report is built. A segment diverted to
the reassembly buffer gives its charge back and is charged again when it is
released. A charge is repaid only by a cycle in which the input accepts no
beat, and such a cycle repays the oldest unpaid charge. A lowering or a
settlement reduces only the unpaid part of its own packet's charge. The table
gives the figures of each build.

=================================== ======== ======== ========
Figure                              Large    Small    Layout
=================================== ======== ======== ========
Report header beats ``H``           1        2        4
Largest report beats ``M``          3        10       20
Output allowance ``A``              2        1        4
Allowance while a fill is in flight 14       41       12
Spacing after a last beat           1        2        4
Spacing while reassembly is active  2        2        4
=================================== ======== ======== ========

While a record fill of either channel is in flight the allowance is
``A + 4M``, limited in the layout build by its 16 packet tags. A packet accepted
then is behind the packet that waits for the fill, because reports leave in
order, so its latency is governed by the figure with DRAM reads, which leaves
room for these beats. Reports are built late behind a fill, so without the
larger allowance every charge would be repaid in full before its settlement
arrives.

``s_axis_tready`` is low while the unpaid charges exceed the output
allowance, and for the spacing after every accepted last beat, released
segments included. The longer spacing applies while reassembly is on, in the
four cycles after it is turned off, while a release is pending and after a
released segment, because the hold decision and the release reader rely on a
packet boundary of two cycles (see TCP Reassembly). In every build the
spacing is at least the header beats, which the flow context forwarding
relies on.

The allowance bounds what the rate match adds to the all-hit latency. When a
packet's last beat is accepted the unpaid charges are at most ``A``, and every
charge is at least the report it pays for, so at most ``A`` report beats of
earlier packets are still owed an output cycle. The packet therefore leaves at
most ``A`` cycles later than it would with an output that owes nothing, and
the rest of its latency comes from the hit path and the candidate queue.

A packet whose last beat raises one candidate, with nothing else in the block,
sends the first beat of its report 38 cycles after its last beat is accepted,
in both the large and the small build, and each further report beat takes
one cycle. Let ``C`` be the candidates of the packet and of the earlier
packets whose candidates are still being verified when its last beat is
accepted, where a candidate that brings more than two matches counts once for
each pair of matches, and let ``R`` be the report beats of the same packets.
The collector passes on one candidate a cycle. A candidate that resolves
without a record read shares the reorder write with the results of the
others and can delay one of them by a cycle, and release drains the matches
of a candidate one pair a cycle behind its tracker entry, so each candidate
or pair beyond the first adds at most two cycles. The reports of those
packets leave before the packet's own, and other reports owe at most ``A``
beats, so the latency is at most ``38 + 2(C - 1) + (R - 1) + A = 35 + 2C + R
+ A`` cycles. The figure of 48 cycles therefore holds for all-hit traffic in
which every packet meets the condition below.

=================================== ======== ========
Condition at each last beat         Large    Small
=================================== ======== ========
``2C + R`` at most                  11       12
=================================== ======== ========

Every earlier packet that raised a candidate and whose report has not left
when the packet's last beat is accepted may be counted, which includes the
packets still being verified. The condition is a bound, and it is far narrower than the latency workload of
the architecture document, whose longer packets can carry seven or more
candidates in two beats. That workload is measured directly at 20 seeds (see
the known issues). The layout build is not timed.

Every candidate takes a reorder entry when it is raised, and so does the end
of a packet whose last beat raises none. Entries are released in the order
they were taken, each once it is resolved and the output has room for its
packet's report. A candidate with records to read or extension rows to follow
also holds a tracker entry until it is resolved, or until its report has taken
its matches when it has more than two. No candidate is raised while every
reorder entry is held, and none starts its bucket read while every tracker
entry is held.

A beat awaits candidates from its acceptance until it has taken all of its
reorder entries, or, when it needs none, until the filter stage has passed it.
``s_axis_tready`` is low while the build's beats awaiting candidates are all
taken. So while the oldest held reorder entry waits, CANDIDATES grows by at
most the build's reorder entries from its value before that entry was taken.
Once every reorder entry is held, and every beat offered from then on raises
a candidate or ends a packet, at most the build's beats awaiting candidates
are accepted before the oldest entry is released.

Scrub passes
------------

The filter scrub needs one idle read cycle for every word it visits, and at
full load the rate match decides how far apart these cycles can be. The
input accepts no beat during the spacing after every accepted last beat, so
the read stage is idle a fixed number of cycles later. Cycles that repay
charges are idle too, but the allowance lets charges stay unpaid, so the
spacing is the only idle time that the rate match guarantees. A packet has
at most 288 beats with bytes in the large build and 1,152 in the small build
(the largest packet of 9,216 bytes), and a beat without bytes, such as one
after an oversize cut, makes no probe read. The table gives the beats that
can pass the read stage between two idle read cycles, and the pass times
that follow from them.

=================================== ======== ========
Figure                              Large    Small
=================================== ======== ========
Beats between two idle read cycles  288      1,152
Filter scrub pass at full load      37,376   147,968
Cache scrub pass with no lookups    1,024    256
=================================== ======== ========

A visit's check is done at most four cycles after the later of its copy
read and shadow read, and the first idle read cycle after that starts the
next visit. When no set or repair takes the shadows, the next visit
therefore starts at most 288 + 4 cycles after the one before it in the large
build, and 1,152 + 4 in the small build. A pass of 128 words takes at most
128 times that, 37,376 cycles in the large build and 147,968 in the small
build, counted between two steps of FILTER_SCRUBS. Every word found
failing adds its repair and one more visit, and every set or repair delays
a visit by the cycle in which it takes the shadows.

With no lookups, the cache scrub visits one line a cycle, so a pass takes
one cycle per line (1,024 in the large build and 256 in the small build)
plus the cycles of the invalidations it starts and of the retries they
queue. The scrub never takes a
lookup cycle, so under sustained lookups on both lanes a pass has no bound.
The lines in use are then checked by the lookups that read them, and a line
that no lookup reads cannot affect a result until one does.

Policing
========

Policing bounds the candidates that the packets of each rule group may raise
per byte of their own payload. A hit beyond that bound is dropped before
verification, and the packet's report carries the POLICED flag, so no
occurrence is lost without notice. Policing decides which hits are verified,
never whether a record matches, so the match rule and the generation rules
hold for every report.

Groups and levels
-----------------

Each of the 16 rule groups has a level, a rate and a burst. The level is in
candidates with 16 fraction bits and runs from 0 to the burst. The rate
(POLICE_GROUP.RATE) is in candidates per 256 payload bytes with 8 fraction
bits, so every payload byte adds ``RATE / 65,536`` candidates. The burst
(POLICE_GROUP.BURST) is in whole candidates, 0 to 255. POLICE_ENABLE turns
policing on per group, and every bit is 0 after reset.

A packet takes its policing when its first beat is accepted, and a released
segment when its first beat enters the scanner. The table gives the three
cases.

=============================== ===============================================
Packet                          Policing
=============================== ===============================================
Rule-group mask 0               Dropped. Every hit is dropped, with no charge
                                and no flag
Mask and POLICE_ENABLE share no Open. Every hit is kept
bit, mask not 0
Otherwise                       Charged to group ``g``, the lowest bit set in
                                both the mask and POLICE_ENABLE, with the
                                RATE and BURST of group ``g`` at that moment
=============================== ===============================================

A charged packet is policed wholly under the rate and burst it took, also
when the registers are written before its last beat. A packet with an empty
mask is dropped also while POLICE_ENABLE is 0, because it can match no
record, and a charged packet without payload bytes still takes its group's
fresh start and caps its group's level at its burst.

Charging rules
--------------

Beats are charged in scan order, the order in which they enter the scanner. A
hit is a window ``(e, L)`` that raises a candidate (section 6.2), and the hits
of a beat are taken in collector order: byte position ascending, and class
ascending within one position. For a packet charged to group ``g`` with rate
``R`` and burst ``B``, the level ``V`` follows five rules.

1. At the packet's first beat, ``V`` is ``B`` when the packet is the first
   charged to ``g`` since a write set bit ``g`` of POLICE_ENABLE while it was
   clear. Otherwise ``V = min(V_g, B)``, where ``V_g`` is the level left by
   the previous packet charged to ``g``, and 0 after reset.
2. Every beat first refills the level with its payload bytes ``n``, so
   ``V = min(V + R n / 65,536, B)``, computed exactly in 2^-16 candidates.
3. The beat's hits are then taken in order. A hit is kept while the whole
   part of ``V`` is at least 1, and ``V`` drops by 1 for each kept hit. Once
   the whole part is 0, the rest of the beat's hits are dropped.
4. A beat in which the probe of any window that can raise a candidate read a
   filter word that failed its parity check (section 14.3) keeps every hit,
   also when the failing segment is written in the cycle of the read. It
   refills the level as in rule 2 and is charged nothing. A window that
   reaches before the carried bytes makes no probe and never marks a beat.
5. After the packet's last beat, ``V_g = V``.

Clearing bit ``g`` of POLICE_ENABLE leaves ``V_g`` as it is, and setting it
again starts the next packet charged to ``g`` at its burst. A beat without
hits only refills, and refills with no hit between them combine, so where the
hits fall in a packet decides how many are kept, not how the beats are queued.

Reports
-------

The header's POLICED flag is set when at least one hit of the packet was
dropped under rule 3. A dropped packet is never flagged. The report lists the
matches of the kept hits under the match rule, with the 16-match cap and
first-match mode applied to them as to any report. A packet whose hits were
all dropped raises no candidate, so its report is a header, and the rate match
lowers its charge as for a packet without candidates.

A report without the flag lists every match, exactly as with policing off. A
flagged report lists true matches only. While no ADD, INSERT, REBUILD, SWAP
or key write is in flight and no policing register is written while packets
are scanned, the kept hits are exactly those of the charging rules, so a
flagged report is exactly predictable from the payload, the filters and the
registers. A filter set or map change lands in a cycle that the command
engine chooses, so a packet scanned while one is in flight can raise a hit
one cycle and not the next, and its group's level, and so the kept hits of
later packets of the group, can then differ from that prediction.

Counters
--------

POLICED_PACKETS counts the packets that are flagged, and DROPPED_g counts the
hits dropped under rule 3 in packets charged to group ``g``. Hits of a packet
with an empty mask are counted in neither, and CANDIDATES counts only the
hits that are kept.

Load and limits
---------------

The bound is in candidates. A kept candidate costs the verifier one cycle for
every two records that agree with its bucket and fingerprint, so a literal
loaded under 16 signature IDs fills 16 slots of its bucket with one
fingerprint and costs 8 cycles a kept candidate. The policed line-rate figure
holds for the line-rate signature set, in which every literal is loaded once.

The level of a group is shared by every flow whose packets are charged to
the group. A flow that floods its group drains the level, and packets of
other flows charged to the same group then lose hits and are flagged until
the level refills. The host that sees this moves the flooding flow into a
group of its own by setting its packets' masks, and enables that group, so
that the flood spends only its own budget.

A held segment is charged when it enters the scanner, in scan order with the
other packets, and not when it arrives. Dropping a hit never delays a packet,
so the all-hit latency figure holds with policing on and off, and the
adversarial figure of the Timing section is measured with policing off.
A reset returns every level to 0 and clears every fresh start, and
POLICE_ENABLE reads 0 after it, so the first packet charged to a group after
its enable bit is set starts at the burst.
