==================================
Damson-DPI Microarchitecture
==================================

.. sectnum::

The scanner has two stages. The filter stage tests every byte position of
every beat against one Bloom filter per suffix class and never stalls on its
own account. The verification stage looks each candidate up in an on-chip
bucket table, reads the records whose fingerprints agree through a record
cache, and compares each exactly against the payload held in the history
buffer. Results are put back in order and sent after the payload. The block
follows the paper "Implementation Results of Bloom Filters for String
Matching" (sections 1.2 to 3) in its two-stage split and its update order,
and departs from it in three ways: the byte pipeline never pauses, one filter
serves each suffix class instead of each length, and record chains live on
chip so that all agreeing records are read at once.

Block Diagram
=============

The diagram shows the units and the main flows between them.

::

                                                                            +-> axi_read 1 -> m_axi1
                                                                            |
  s_axis -> ingress -> window -> hash -> bloom -> collector -> tracker -> cache -> axi_read 0 -> m_axi
             |  ^                          ^                    |   ^      |                ^
             |  | credit, rate match       | filter writes      |   |      v                |
             v  |                          |                    v   |   compare <-- history |
          history ----------------> release (reorder, report) <-+   |                       |
                                      |                             |                       |
                                    m_axis              command engine -- ring reads -------+
                                                        registers (s_axil, irq)

Every DRAM channel has its own AXI read port. In the one-channel build
``dmsn_top`` drives channel 1's ``m_axi1_arvalid`` and ``m_axi1_rready`` low and
leaves its inputs unused, and ``dmsn_top_small`` ties those inputs to 0.

Units
=====

The table gives each unit's module and storage. A unit's top module sits in
its own file with its submodules beside it, and its assertions sit in one
or more bound checkers (``rtl/checkers``), each bound to the module whose
signals it checks.

=============== ==================== =========================================================
Unit            Module               Storage
=============== ==================== =========================================================
Ingress         ``dmsn_ingress``     Flow context RAM (tail, carried count, expected sequence,
                                     valid), tag and line counters
Reassembly      ``dmsn_reassembly``  Hole table in flops, segment descriptor RAM, line
                                     buffer RAM of 64-byte lines with next-line RAM, free
                                     lists of lines and descriptors
Window          ``dmsn_window``      15 bytes of history in flops
Hash            ``dmsn_hash``        Pipeline flops
Bloom array     ``dmsn_bloom``       9 filters x 8 segments x (2 x copies + 2) RAMs of
                                     128 x 64 bits, family and holds-bits flags,
                                     scrub pointer
Collector       ``dmsn_collector``   Hit FIFO, flop copy of each queued beat's policing
                                     fields, 16 group levels
History         ``dmsn_history``     Line RAM (two read copies), packet table
Tracker         ``dmsn_tracker``     Bucket table RAM, entries, match store
Cache           ``dmsn_cache``       Tags, tag parity and the suspect and retired bits of
                                     every way in flops, data RAM with two read ports and
                                     12 parity columns, one fill table, landing buffer
                                     and wait list per channel, completion queue, scrub
                                     pointer
Comparator      ``dmsn_compare``     Pipeline flops
Release         ``dmsn_release``     Reorder RAM, two report slots, one policed bit per
                                     packet tag
Command engine  ``dmsn_command``     Descriptor prefetch buffer, one in-use flop per
                                     extension row (1,024, or 16 in the layout build)
AXI read port   ``dmsn_axi_read``    Flops, one instance per DRAM channel
Registers       ``dmsn_regs``        Flops, counter snapshot, key words and key
                                     matrices of both banks, policing enable, rates
                                     and bursts
=============== ==================== =========================================================

The record cache keeps its tags in flops, not in a RAM macro, because both
lookup lanes compare all four ways of their set in the cycle of the lookup,
and a macro gives one registered read a cycle. The large build's 8,192 tag
bits are the largest memory built from flops, and synthesis is allowed
exactly that size.

Unit Modules
------------

The record cache, ingress and the register block are built from the submodules
and packages that the table lists.

========= ======================== ===========================================================
Unit      Module                   Contents
========= ======================== ===========================================================
Cache     ``dmsn_cache``           Tag store with the S1 compare and parity check, sweep after
                                   reset, data RAM
\         ``dmsn_cache_arbiter``   S0 arbitration with the room checks for parking and
                                   retries, S1 stage registers
\         ``dmsn_cache_misses``    Miss allocation and parking, fill tables and wait lists of
                                   each channel, waiting pool, completion queue, install of
                                   replayed fills
\         ``dmsn_cache_answer``    Check of the data read from the RAM, S2, result lanes
\         ``dmsn_cache_fills``     Fill table, requests and landing buffer of one channel
\         ``dmsn_cache_waits``     Waiting lookups of each fill, replay walk
\         ``dmsn_cache_scrub``     Background parity scrub
\         ``dmsn_cache_health``    Suspect and retired ways
\         ``dmsn_cache_repair``    Repair queue of parity invalidations and lookup retries
\         ``dmsn_cache_report``    Counters, causes and parity log
\         ``dmsn_cache_pkg``       Widths, types and placement functions (package)
Ingress   ``dmsn_ingress``         S0 arbiter with its credit, line and tag reservations,
                                   pipeline registers of S2 to S4, tag and line assignment,
                                   counters
\         ``dmsn_ingress_capture`` S1 register of the accepted beat, byte count, protocol
                                   faults, hole lookup
\         ``dmsn_ingress_hold``    S3 hold decision, requests to the reassembly buffer
\         ``dmsn_ingress_output``  S4 window beat, history writes, release request
\         ``dmsn_flow_context``    Flow context RAM, forwarding, class and tail update
\         ``dmsn_rate_match``      Report charges against the output allowance
\         ``dmsn_ingress_police``  Per-packet policing, refill and fresh groups
\         ``dmsn_ingress_pkg``     Beat record passed between the stages (package)
Registers ``dmsn_regs``            AXI4-Lite port with its write and read channels, address
                                   decode and response codes, read mux, parity log, registered
                                   reassembly and retired-way status
\         ``dmsn_regs_config``     Configuration registers and their byte-merged writes
\         ``dmsn_regs_interrupts`` Interrupt status, drain compare, ``irq``
\         ``dmsn_regs_keys``       Key banks, refusal of writes to a bank in use
\         ``dmsn_regs_counters``   Event counters and their snapshot
\         ``dmsn_regs_police``     Policing enable, rate and burst registers
\         ``dmsn_regs_pkg``        Register map and byte merge (package)
========= ======================== ===========================================================

The record cache's top module ``dmsn_cache`` connects three stage submodules
around its tag store and data RAM. ``dmsn_cache_arbiter`` arbitrates S0 and
registers S1, ``dmsn_cache_misses`` takes the lanes that miss in S1 and
returns the replayed fills for install, and ``dmsn_cache_answer`` checks the
data read from the RAM and drives S2 and the result lanes. The scrub, the way
health, the repair queue and the counters are submodules of ``dmsn_cache``,
and the fill table and waiting lookups of each channel are submodules of
``dmsn_cache_misses``. The package ``dmsn_cache_pkg`` gives all of them the
cache's widths, types and placement functions. The handshakes, output lanes
and lookup conservation are checked by ``dmsn_cache_checker`` and the parity,
scrub and repairs by ``dmsn_cache_parity_checker``, both bound to
``dmsn_cache``. The fills, wait lists and completions are checked by
``dmsn_cache_fill_checker``, bound to ``dmsn_cache_misses``. The list heads,
tails and links of the waiting pool are checked by
``dmsn_cache_waits_checker``, bound to ``dmsn_cache_waits``, and the retired
ways that the parity checker reads by ``dmsn_cache_health_checker``, bound to
``dmsn_cache_health``.

The ingress top module ``dmsn_ingress`` keeps the S0 arbiter and the registers
between the stages, and gives S1, S3 and S4 a submodule each
(``dmsn_ingress_capture``, ``dmsn_ingress_hold`` and ``dmsn_ingress_output``).
The beat record passed between the stages is declared in the package
``dmsn_ingress_pkg``. ``dmsn_ingress_checker``,
``dmsn_ingress_police_checker`` and ``dmsn_ingress_hold_checker`` are bound to
``dmsn_ingress``, ``dmsn_ingress_context_checker`` to ``dmsn_flow_context``,
and ``dmsn_ingress_rate_checker`` to ``dmsn_rate_match`` beside
``dmsn_rate_match_checker``. The context checker checks the context writes
against ingress stages 3 and 4, which it copies from the stage 1 ports, and
the ingress checker checks that copy against the stages themselves.

The register block's top module ``dmsn_regs`` keeps the AXI4-Lite port and the
read mux, and the configuration, interrupt, key, counter and policing
registers sit in submodules. The register map and the byte merge are shared
through the package ``dmsn_regs_pkg``. ``dmsn_regs_checker``,
``dmsn_regs_reassembly_checker``, ``dmsn_regs_parity_checker``,
``dmsn_regs_police_checker`` and ``dmsn_regs_cover`` are bound to
``dmsn_regs``. ``dmsn_regs_interrupts_checker`` and
``dmsn_regs_interrupts_cover`` are bound to ``dmsn_regs_interrupts``, and
``dmsn_regs_keys_checker`` and ``dmsn_regs_keys_cover`` to ``dmsn_regs_keys``.

The Bloom array has five bound checkers. ``dmsn_bloom_write_checker`` is
bound to the filter write path (``dmsn_bloom_write``) and checks the write
port, the background clear, the family and holds-bits flags, the write
sources and the words that sets and repairs write.
``dmsn_bloom_probe_checker``, ``dmsn_bloom_scrub_checker`` and
``dmsn_bloom_parity_checker`` are bound to ``dmsn_bloom`` and check, in that
order, the probes and the beat's fail flag, the visits of the scrub pointer,
and the sets, repairs and parity errors. ``dmsn_bloom_repair_checker`` is
bound to the scrub (``dmsn_bloom_scrub``) and covers its repair walk. The
write and parity checkers follow the sets and repairs with the same ghost,
``dmsn_bloom_parity_ghost``. The command engine's cover points are in
``dmsn_command_cover``, in a file of its own beside ``dmsn_command_checker``,
and the prefetch buffer and the extension rows in use have checkers of their
own, ``dmsn_command_fetch_checker`` and ``dmsn_command_rows_checker``.

The table gives the checkers bound to submodules of the collector, the
reassembly buffer, release and the tracker.

===================================== ============================= ====================================
Checker                               Bound to                      Checks
===================================== ============================= ====================================
``dmsn_police_checker``               ``dmsn_police``               Head beat level, budget and burst
``dmsn_reassembly_free_list_checker`` ``dmsn_reassembly_free_list`` Indexes a free list can hand out
``dmsn_reassembly_reader_checker``    ``dmsn_reassembly_reader``    Room in the reader's queues
``dmsn_reorder_checker``              ``dmsn_reorder``              Head order and report slots
``dmsn_egress_checker``               ``dmsn_egress``               Output and sent queues, report setup
``dmsn_tracker_entries_checker``      ``dmsn_tracker_entries``      Entry states and immediate writes
===================================== ============================= ====================================

A checker reads only the ports and signals of the module it is bound to.
Where a property needs a signal of a submodule, it reads the submodule's
port, and the submodule's checker ties that port to the signal behind it.
Where it needs a signal of the parent, the checker of the submodule keeps a
copy made from its own ports, and the parent's checker ties the copy to the
signal. A signal that no port carries is brought out on an output of the unit
that owns it, and the parent connects that output to a net of the same name
for its checker. Each such output is a signal that the unit already has, or
a reduction of its registers, and no logic of the design reads it.

The table lists the outputs that only the bound checkers read.

================================ ======================== ======================== =================================
Output                           Unit                     Read by                  Meaning
================================ ======================== ======================== =================================
``command_top_descriptor_taken`` ``dmsn_command``         ``dmsn_top_checker``     A descriptor is taken from the
                                                                                   prefetch buffer
``command_top_opcode``           ``dmsn_command``         ``dmsn_top_checker``     Opcode of the descriptor in
                                                                                   execution (8 bits)
``command_top_rebuilding``       ``dmsn_command``         ``dmsn_top_checker``     A rebuild is in progress
``cache_top_fills_valid``        ``dmsn_cache``           ``dmsn_top_checker``     Fill entries in use, one bit a
                                                                                   fill of each channel
``cache_top_fills_stale``        ``dmsn_cache``           ``dmsn_top_checker``     Fills made stale by an invalidate
``entries_tracker_all_busy``     ``dmsn_tracker_entries`` ``dmsn_tracker_checker`` Every tracker entry is out of the
                                                                                   free state
================================ ======================== ======================== =================================

Unit Interfaces
===============

The types named here are in ``rtl/dmsn_pkg.sv`` and the connections in
``rtl/dmsn_top.sv``. Signals are named source, destination, meaning.

Front pipeline
--------------

Ingress, window, hash and Bloom array form a fixed pipeline with a valid bit
and no stall. A beat is accepted at the input only when the collector can take
it, so the collector never drops one. Ingress holds ``COLLECTOR_DEPTH``
credits, spends one for every beat it sends down the pipeline, and the
collector returns one (``collector_ingress_credit``, up to two a cycle) for
every beat it drops for having no hit or removes from its FIFO. Every
packet's last beat is sent down the pipeline, with no bytes when the packet
was cut or its last beat was empty.

Window bytes are indexed so that entry ``HISTORY_BYTES + i`` holds beat byte
``i`` and lower entries hold the bytes before the beat. On a packet's first
beat the history comes from ``ingress_beat_t.carry``, whose top entry is the
carried byte just before payload byte 0. Window ``(p, L)`` is valid when
``p < count`` and ``offset + p - L + 1 >= -carried``.

Collector and tracker
---------------------

The collector sends one ``candidate_t`` per cycle on a valid/ready channel in
position order, and class order within a position. Exactly one item of every
packet has ``last`` set. When the packet's last beat has hits this is its
final candidate, and otherwise a bare end mark (``mark`` and ``last`` set)
follows the packet's candidates. Each item takes the next reorder slot
in order; the collector holds ``REORDER_ENTRIES`` credits and release returns
one per retired slot (``release_collector_free``).

Tracker, cache and comparator
-----------------------------

The tracker sends up to two lookups a cycle (``tracker_cache_valid``,
``tracker_cache_lookup``) with one ready. Two lookups sent together belong to
one candidate. The cache answers on ``cache_compare_lane`` in any order, with
no backpressure, and two lanes valid in one cycle always belong to one
candidate (same tag and end position), because the comparator reads one
history window a cycle. A fill that serves several waiting lookups replays
them on one lane. The comparator requests the window for the candidate of its
valid lanes (``compare_history_*``), receives it ``HISTORY_WINDOW_LATENCY``
cycles later with the packet's ``packet_info_t``, and returns
``compare_result_t`` per lane to the tracker a fixed number of cycles later.
Window byte 63 is the byte at the end position, and bytes before the packet's
carried bytes are undefined.

Reorder writes and drain
------------------------

The tracker writes each slot's result once (``tracker_release_write``, no
backpressure), including marks and candidates resolved without an entry. A
result carries the match count, the first two signature IDs and the item's
``mark`` and ``last`` flags. Release closes a packet's report when it retires
the slot with ``last`` set, after adding that slot's own matches. When the
count exceeds two, the tracker keeps the entry and its match store until
release has read the remaining IDs in pairs (``release_tracker_drain_*``,
answer ``TRACKER_DRAIN_LATENCY`` cycles later) and frees it
(``release_tracker_free_*``). The match store keeps up to ``REPORT_CAP``
IDs and saturates the count at ``REPORT_CAP + 1``.

History buffer
--------------

The history is a ring of 64-byte lines. Every packet takes one tail line,
written with the carried bytes right-aligned (byte 63 is the byte before
payload byte 0), followed by its payload lines, written a beat at a time.
Ingress reserves two lines at a packet's first beat when it accepts it, and
allocates them in order at S3, after the hold decision, so a segment
diverted to the reassembly buffer takes no line and its reservation is
refunded.
Release frees a packet's lines (``release_ingress_lines_free_*``) and tag
(``release_ingress_tag_free``) after its report has left, in packet order.
The packet table entry for a tag is written at the first beat
(``packet_info_t``) and at the end (``packet_end_t``, which sets
``ended``). Release reads entries with ``HISTORY_INFO_LATENCY`` and payload
beats with ``HISTORY_BEAT_LATENCY``, and counts written payload beats from
``ingress_release_beat_written`` for cut-through.

Rate match
----------

Ingress charges every packet ``REPORT_BEATS_MAX`` report beats when it
accepts the packet's last beat, and ``dmsn_rate_match`` keeps the charges.
A charge is pending until the last beat reaches S3, where the packet's tag
is assigned, and it then becomes a record in a small table indexed by tag.
Records are repaid oldest first, one beat for each cycle in which ingress
accepts no beat. The collector sends ``collector_ingress_lower`` with the tag
of a packet that raised no candidate, and egress sends
``release_ingress_settle_valid`` with the tag and real size of every other
report when it sets the report up. Either event lowers only the unpaid part
of its record, and an event for a record already repaid is ignored. A
diverted segment's pending charge is dropped at S3. The input is ready while
the unpaid total is within ``OUTPUT_ALLOWANCE`` and no spacing cycle is left.
After every last beat ``PACKET_GAP`` (the header beats) cycles are withheld,
which the flow context forwarding relies on, and ``HOLD_GAP`` (two) while
reassembly is active. With two cycles between a last beat and the next first
beat, a hole entry that one segment creates at S3 is seen by the next
segment's lookup at S1, and at most one segment is accepted and undecided
when a flush begins. A segment is classed at S3, in the flow context and in
the hold decision, with the reassembly enable of the cycle that accepted its
first beat, carried to S3 as ``reassembly_s3``. A one-beat segment is
therefore classed and spaced by the same enable, even when a CTRL write
changes REASSEMBLY while the segment is in flight.

Filter writes and map changes
-----------------------------

The command engine writes the Bloom array through ``command_bloom_write``:
``FILTER_SET`` sets one bit per segment of one physical filter in every copy
and carries the family its indexes were hashed with, ``FILTER_FAMILY`` gives
an empty filter a new family, and ``FILTER_CLEAR`` starts a background sweep
of one whole filter. During a sweep the port stays ready for sets and family
changes to other filters, and a set takes the write port in its cycle while
the sweep waits. A second clear waits for the running one, and the sweep
after reset holds ready low for every request. Writes never take a probe
port. Ingress reports the map in force as
``ingress_command_map_active``: the map of the packet in progress, or the
published map between packets. After a SWAP the engine waits until this
equals the new map and then ``FRONT_DRAIN_CYCLES`` more, which covers every
beat between ingress acceptance and the filter read.

Keys and families
-----------------

The register block keeps the raw words of both key banks and drives
``regs_key``, the matrices ``K[d] = L U`` of both banks from flops, which
change in the cycle after a key write is accepted. The Bloom array keeps a
family bit and a holds-bits flag per physical filter (``bloom_family``,
``bloom_holds``). The hash unit reads both and the beat's map, and reports
the family it used per class (``hash_bloom_family``) to the Bloom array's
probe checker.

A key write is decided in one cycle. The register block refuses it when its
bank is in use, which it derives from the family and holds-bits flags and
from ``command_regs_key_claim``. The engine raises a claim from the cycle
it takes an ADD or INSERT until it completes or fails, for the banks that
the descriptor sets bits with, or would if it passed its checks, so a
descriptor taken in the cycle of the write is counted. An accepted write
pulses ``regs_command_key_flush`` one cycle later, and in that cycle the
engine takes no descriptor, drops its prefetch buffer, hash pipeline and
ring reads in flight, and fetches again from the descriptor after the one
in execution.

Reassembly buffer
-----------------

Ingress classes each stream segment at its stage S3 and sends the reassembly
buffer one request per decision: a hold, a join or a refusal that joins a
flush, with the held beats behind it on a write port of one beat a cycle. The
flow match of the hole table is taken at S1 from the first beat, and the
hole entry's start, TCP end and state are read at S3 from flops, so a
decision sees every update made before its cycle. After a scanned last beat
of a flow that holds segments, ingress compares the flow's new expected
sequence with the start of the held bytes at S4 and asks for a fill or a
flush. The buffer keeps its admission counts of lines and descriptors,
charges a largest packet of lines to a segment until its last beat, and
tells ingress at S3 whether a hold fits with the reserve.

While reassembly is off, and in the three cycles after any cycle in which it
was off, the buffer flushes every entry that holds. A segment whose first
beat is accepted in the last cycle with reassembly on reaches its hold
decision three cycles later, so the entry it makes is flushed at once even
if reassembly is turned on again in between.

A release pending in the buffer stops ``s_axis`` at the next packet
boundary. The release reader starts an entry's list only once ingress is
quiet (no input packet in progress and no input beat in S1 to S4), so
nothing can still join it, and then offers the held segments to the ingress
arbiter as beats with their saved sideband. Released beats take the same
path as input beats from S0 on, and take tags, lines, credit, generation and
map there.

Bucket table port
-----------------

The command engine reads and writes whole bucket rows through
``command_tracker_*``. The tracker grants one request a cycle in place of a
lookup and returns read data on ``tracker_command_read_valid``.

Parity and Scrub
================

The filter words and the record cache carry even parity, checked whenever
they are read and by a background scrub (interface specification, section
Parity and Scrub). The table gives the units that change.

=============== =============================================================
Unit            Change
=============== =============================================================
Bloom array     33-bit words, a second shadow per segment, parity check in
                the probe path, filter scrub, repairs in the write pipeline,
                set done and failed flags to the engine
Cache           Tag and data parity, checks on lookup, parity invalidation
                and retry of a failed hit, cache scrub, suspect and retired
                ways
Command engine  An ADD or INSERT completes on the done of its last set and
                fails with ERR_PARITY when a set failed
Registers       SCRUB_ENABLE, PARITY_LOG, CACHE_RETIRED, eight counters and
                two causes
=============== =============================================================

Filter words
------------

A segment is kept as 128 words of 32 data bits and one parity bit in a
``fakeregfile_128x64`` macro, with columns 33 to 63 unused. The shape was
chosen by area from a synthesis run of one read port with its bit select
for each option. The port took 238.3 um2 with the 64 x 64 macro of release
1.3 and no parity, 284.8 um2 with the 128 x 64 macro, and 286.2 um2 with
the 64 x 64 macro and 64 parity flops beside it. The 128 x 64 macro needs
no flops. The layout build keeps its 256-bit segments as 8 words of 33 bits
in flops.

The parity check sits beside the bit select in S3, so the probe path keeps
its four stages. A failing word reads as set in every cycle, also when its
segment is written in the cycle of the read. The flags of the segments
written in that cycle only drop the count and log entry.

Shadows and repairs
-------------------

Every segment has two shadows, A and B, written with every copy. A set or a
repair reads both in the cycle it is taken and uses one that passes, so it
never has to read a copy, which the write path can reach only in an idle
read cycle up to a largest packet away. With a single shadow, an ADD to a
word whose shadow failed waited about 300 cycles for such a cycle, against
its budget of 32, and held every later set.

A repair is one more operation of the write pipeline (shadow read, forward,
write), taken only in a cycle without a set and never for a filter being
cleared. The pipeline reports every accepted set two cycles later on
``bloom_command_set_done`` with ``bloom_command_set_failed``, in the order
of acceptance, and the engine completes an ADD or INSERT on the done of its
last set. An ADD stays within 32 engine cycles.

The filter scrub reads the pointer word on every copy port in a cycle in
which no probe reads the filters, and on both shadows in a cycle in which no
set or repair takes them. One pointer serves every filter and segment, so a
visit checks the word in all of them at once.

Cache
-----

The tag parity bits sit in flops beside the tags and are checked beside
the tag compare. The data parity takes 12 more columns in both data copies.
A failed hit is invalidated through the command invalidation path and its
lookup enters the cache again ahead of new lookups. Under the adversarial
workload both data read ports serve lookups in every cycle, so the cache
scrub takes only cycles in which the tag stage is empty, and a lookup's own
check counts as the visit of its line. The scrub never lowers the retire
rate of one candidate a cycle.

Every way has a suspect bit, a refilled bit and a retired bit in flops,
cleared by reset (``dmsn_cache_health``). A failing data check, on a hit or a
scrub read, sets the way's suspect bit, an install into a suspect way sets
its refilled bit, and a passing check clears both. A failing check on a
suspect way that has been refilled retires the way, so two hits on one upset
line before its invalidation retire nothing. Its
tag entry is cleared, the retired bit keeps it out of the hit compare and the
install choice, and the event goes to the parity log as kind HARD. A way with
a stuck data bit would otherwise fail after every refill and cost a DRAM
latency each time. A set whose four ways are all retired installs nothing,
and its lookups are served by the replay of their fills.

DRAM Channels
=============

The large and layout builds read records over two DRAM channels, interleaved
by bit 0 of the record index, and the small build keeps one. Each channel has
its own fill table, landing buffer and wait list in the cache and its own AXI
read port, and the two channels share the tag stage, the data RAM and one
install port. The table gives the storage of each channel.

=================================== ======== ======== ========
Per channel                         Large    Small    Layout
=================================== ======== ======== ========
Fill entries                        64       16       4
Landing buffer (bytes)              6,144    1,536    384
Wait-list entries                   32       8        4
AXI ID bits, channel 0              7        7        7
AXI ID bits, channel 1              6        --       6
=================================== ======== ======== ========

Set index
---------

In the two-channel builds the set index is ``record[SET_BITS:1]``, and the tag
keeps every other bit, bit 0 included. The one-channel build keeps
``record[SET_BITS-1:0]``. Bit 0 names the channel, so a table whose live
records all sit in one channel would otherwise leave half the sets unused
(DR-43).

Miss path
---------

A lookup compares its record with the fills of its own channel only, in the
tag-compare stage S1 beside the tag compare, so neither the hit path nor the
miss path gains a cycle (DR-41). A fill is mergeable while its entry is
valid, it is neither stale nor failed by an error response, and its replay
has not been taken for install. In S1
each lane that misses takes one of the outcomes below, in this order.

* Merge: a mergeable fill holds the record, and the lookup joins the end of
  its waiting list. Lane 1 joins lane 0's fill when both miss on one record,
  and lane 0 allocates first.
* Allocate: the channel has a free fill entry and its wait list is empty, or
  the lookup re-enters from the wait list.
* Park: the lookup goes to the tail of its channel's wait list, a FIFO of
  lookups. Both lanes may park in one cycle, and the lookup's tracker entry
  stays busy meanwhile.

The lookup stage never waits for a fill entry, so a full channel stops
neither hits nor the other channel's misses (DR-40). It takes a new lookup
pair only when the waiting pool has room, as before, and each channel's wait
list has room for every lane that could park on it. The lookups on the list
plus the lanes of the channel in S1 plus every new lane must be at most
``CHANNEL_WAITS``, which caps the lookups parked on one channel. The new
lanes are counted against both channels, because their channel bits are not
decoded in S0, and so the ready to the tracker depends on registers alone.
A fill that has received an error response is not mergeable, so a later
lookup reads the record again. A retried lookup never parks: it enters S0
only when its channel has a free fill entry, and a queued retry holds back
re-entries and new lookups, so the repair queue stays within its depth.

When a channel frees a fill entry and its wait list is not empty, the head
of the list re-enters the pipeline on lane 0. The S0 arbiter takes, in
order, replays, parity invalidations, command invalidations, repair retries,
wait-list re-entries and new lookups, and the two channels' re-entries
alternate. A re-entering lookup may hit in S1, because its line can have
arrived meanwhile, or merge, or allocate the entry that was freed.

Install and completion
----------------------

Each fill has a reserved landing slot in its channel's buffer, which keeps
the three beats of 256 bits that hold the record's 96 used bytes, so
``m_axi_rready`` and ``m_axi1_rready`` never fall. The last beat of a fill
puts it in the completion queue, which both channels share, channel 0 first
when both complete in one cycle. The one install and replay port serves the
queue in order.

A fill's install starts in the cycle its first replay is taken at S0, which
reads the landing slot, and the tag write follows one cycle later in S1. The
entry stays valid, keeps its ID, is compared and can be marked stale until
its last waiter has replayed. Two meetings at the install start are
forwarded.

* A lookup in S1 that merges onto fill F in the cycle F's replay is taken at
  S0 is linked behind F's waiters, and the walk is extended to serve it.
* An invalidation in S1 in that cycle marks F stale. The install one cycle
  later sees the mark and does not install, and F's waiters are served with
  the fetched data.

A read that returns an error response on any beat completes its fill's
waiters with the scan error, and the other channel's fills are unaffected.
``cache_ingress_fill_pending`` is raised while a fill of either channel is in
flight.

AXI read ports
--------------

``dmsn_axi_read`` takes the parameter ``CHANNEL``. Channel 0 arbitrates ring
reads and fills round robin, so each waits at most one grant of the other,
and ring reads use ID 127. Channel 1 carries fills only. A fill's address is
``base + (record >> 1) x 128`` in the two-channel builds and
``base + record x 128`` in the one-channel build. The 64-bit add stays split
over two stages, the low half with its carry when the request is taken and
the high half when it is loaded into AR. Both halves of the base are
captured when the request is taken, so a base write between the two stages
cannot give an address mixed from two values. Each port counts its own read
requests, read beats and error beats, and both raise the one DRAM_ERROR
cause.

Policing
========

Policing spans three units. Ingress decides each packet's policing when its
first beat is accepted and gives every beat its refill, the collector keeps
the levels and drops hits at its output, and release puts the POLICED flag
in the report. Nothing is added on the hit path: the refill multiply sits in
an existing ingress stage, the level arithmetic runs when a queued beat is
loaded, and the only policing on the emit path is a compare of the registered
level's whole part with 0 and 1.

Ingress
-------

``dmsn_ingress_police`` computes in S0, from the configuration of the accept
cycle, the packet's mode (``POLICE_DROPPED`` for an empty mask,
``POLICE_CHARGED`` when the mask shares a bit with POLICE_ENABLE, else
``POLICE_OPEN``), the lowest such group as a one-hot select, and that group's
rate and burst. The values are held for the rest of the packet. In S2 the
beat's kept bytes are multiplied by the rate (16 x 6 bits) to give its
refill. A group is fresh from the rise of its enable bit until a charged
packet takes it at S3, so a segment diverted to the reassembly buffer takes
nothing until it is released. The rise is delayed to S3 to meet the packets
in the order they were accepted. Every beat carries ``beat_police_t`` in its
``beat_meta_t`` down the front pipeline, which passes it through unchanged.

Collector
---------

The collector queues beats as before, a beat with any hit or a last beat.
At C0 a beat adds its refill to the refills of the unqueued beats before it
(one saturating add of 24 bits), and a queued beat stores that sum together
with its limit, the cap ``B`` less the sum clamped at 0, so that a later
compare against the limit replaces the add and compare of the cap. It also
stores the sum and limit over itself and the queued beat before it of the
same packet, and its hit count, for a load that skips that beat. These
fields sit in a flop copy of the hit FIFO (123 bits an entry), because the
hit RAM answers a cycle after its read, too late for the refill.

When the head beat is loaded (C1), three adds run side by side on the
stored level of the loaded beat's group, on the level of the packet in
flight, and on that level less the candidate being emitted in the same
cycle, and the emission selects late. The level of the packet in flight is
the source within a packet and for a following packet of the same group,
whose stored level is written only at the end of the packet before. A fresh
packet starts at its cap. The stored levels (16 x 24 bits) are written when
a charged packet's last beat finishes.

A non-last beat that would drop every hit, or that belongs to a dropped
packet, is skipped at the load: the hit RAM reads the beat after it instead,
with the pair refill, so the skipped beat costs no cycle. Only one beat is
skipped a load, and the skip waits while the finishing head beat drops hits,
so the dropped counts advance one beat a cycle. A skipped beat's ingress
credit is returned later when two are already due in that cycle.

At C2 the head beat emits while the whole part of the level is not 0, and
its last kept candidate (whole part 1) ends the beat, so the rest of its hits
are dropped in the cycle of that emission. A dropped or blocked beat that is
not last sends nothing and takes no reorder slot. A last beat always sends
its end mark. The dropped hits are registered and counted in three stages off
the emit path (``dmsn_police_count``): 16-bit chunk counts, their sum, and
the counter steps of POLICED_PACKETS and DROPPED_g. The policed pulse to
release is registered one cycle after the packet's last beat finishes, at
least three cycles before its end mark leaves the collector.

Bloom array and release
-----------------------

The Bloom array registers ``bloom_collector_fail`` beside the hit vector from
the per-segment parity failures of the beat's probes, leaving out the scrub's
idle-cycle reads. A beat with the mark keeps every hit and spends nothing.
Release keeps one policed bit per packet tag, written by the collector's
pulse and cleared when the tag is freed, and reads it into header bit 13
when the report is built.

Testbench Access
================

Bulk tests load the filters, the bucket table and DRAM through a backdoor,
and the figure tests sample the occupancy of the miss path. The RAM wrappers
keep their contents in ``g_flops.memory`` of every ``dmsn_ram_1r1w``
instance. The table gives the instance and net paths below ``u_top``, where
``c`` is the channel.

=================================== ==================================================
Array                               Instances
=================================== ==================================================
Filter ``f``, segment ``j``         ``u_bloom.g_filter[f].g_segment[j].u_shadow_a``,
                                    ``...u_shadow_b`` and
                                    ``...g_copy[c].u_copy.g_copy[p].u_copy`` for every
                                    copy ``c`` and port ``p``. Word ``i >> 5`` holds
                                    bit index ``i`` at bit ``i & 31``, and bit 32 is
                                    the word's parity.
Bucket table                        ``u_tracker.u_bucket_table``, one
                                    ``bucket_row_t`` per word, row index as address
Cache data                          ``u_cache.u_data.g_copy[p].u_copy`` for lane ``p``,
                                    address ``{set, way}``, word ``{parity[11:0],
                                    data}`` with the data ``$bits(record_data_t)``
                                    wide
Cache tags                          ``u_cache.tag_q[set][way]``,
                                    ``tag_valid_q[set][way]`` and
                                    ``tag_parity_q[set][way]`` (flops, not a RAM)
Fill entries in use per channel     ``u_cache.fills_in_flight[c]``
Lookups on each wait list           ``u_cache.parked_count[c]``
Lookups parked this cycle           ``u_cache.park_pushes[c]``, a count of 0 to 2
Tracker entries in use              ``TRACKER_ENTRIES`` minus
                                    ``u_tracker.u_entries.available_q``
=================================== ==================================================

Pipeline Stages
===============

Each unit is a fixed pipeline unless it says otherwise. The table gives the
stages of every unit, one cycle each, and its latency in cycles.

============ ======= ==========================================================
Unit         Latency Stages
============ ======= ==========================================================
Ingress      4       S0 arbiter (released beats first at a packet boundary),
                     ready, offset, reservation of tag, lines and credit. S1
                     byte count, faults of port beats, length and TCP length,
                     context control read, hole lookup. S2 forwarding,
                     sequence compare and subtractions against each source,
                     carried count, tail read. S3 window compare and class,
                     hold decision, divert with refund, tag and line
                     allocation, commit suppression, tail select and shift.
                     S4 outputs, context write and release request.
                     Policing: mode, group, rate and burst at S0, refill
                     multiply at S2, fresh group at S3
Reassembly   2, 7    Flow search at ingress S1, registered to S2 and S3,
                     where the entry's fields are read from flops. Age scan
                     of one entry a cycle, with the age compare in its own
                     stage. Release reader: about 7 cycles from the pick of
                     an entry to its first beat, then one beat a cycle
Window       1       History select, fold and window validity
Hash         2       S1 keyed bytes of both families. S2 per-distance
                     products, per-class increments, prefix XOR across
                     classes and family select per class
Bloom array  4       S1 map decode and address crossbar, scrub word in an idle
                     cycle. S2 RAM read. S3 bit select and parity check. S4
                     AND of eight segments, class select, validity
Collector    5       C0 FIFO write or drop, carried refill and limit. C1 head
                     beat read, level refill and cap, skip of a beat with no
                     budget. C2 next hit, level compare and reorder slot. C3
                     class window gather. C4 bucket hash. C5 output with skid
Tracker      3       T0 accept and bucket read. T1 sixteen fingerprint
                     compares. T2 resolve, allocate, queue lookups. Results
                     reach the reorder write 3 cycles after the comparator
Cache        3       S0 arbiter: replays, parity invalidations, command
                     invalidations, repair retries, wait-list re-entries
                     (channels alternating), new lookups. S1 tag compare
                     and tag parity, compare with the own channel's fills,
                     merge, allocation or park, install tag write. S2 data
                     RAM read and data parity check, then the lane register
AXI read     2, 1    One port per channel. Fill request: low half of the
                     address with its carry, base captured. AR: high half,
                     round robin with ring reads on channel 0. R: beat
                     register to the cache or the engine
Miss path    L + 44  S1 allocation, fill request and AR (AXI read port),
                     DRAM latency ``L``, four R beats into the landing slot,
                     completion queue, replay at S0, install and data read,
                     comparator and result. The 44 cycles beyond ``L`` are
                     the four beats and the budget of section Budgets
Comparator   5       Window request. S1 parse and masks. S2 offset and depth.
                     S3 byte compares and generation halves. S4 combine
History      3, 1, 2 Window read, packet-table read, beat read
Release      8 to 9  Reorder read-ahead, retire, drain, report slot, header,
                     output FIFO, beat sent (large and small builds)
============ ======= ==========================================================

Hit Path Latency
================

The table follows one candidate that hits in the record cache, from the cycle
in which the input accepts a packet's last beat (cycle 0) to the cycle in
which the last beat of the packet's report leaves. Each row gives the cycles
from the first valid cycle at one unit boundary to the first valid cycle at
the next, counted from the RTL. The totals equal the latency of the isolated
packet that the all-hit latency test prints, 38 cycles in the large build
(``make test-top_figures_large``) and 40 in the small build
(``make test-top_figures``).

================== ============ ======= =======================================
From               To           Cycles  Stages
================== ============ ======= =======================================
``s_axis``         Window       4       Ingress S0 to S4
Window             Hash         1       History select and fold
Hash               Bloom array  2       Keyed bytes, then products, prefix
                                        XOR and family select
Bloom array        Collector    4       Crossbar, RAM read, bit select, AND
Collector          Tracker      5       FIFO write, head read, next hit, window
                                        gather, bucket hash, skid
Tracker            Cache        3       Bucket read, fingerprint compares,
                                        resolve and lookup register
Cache              Comparator   3       Tag compare and miss table, data RAM
                                        read, lane register
Comparator         Tracker      5       Input register, parse, offset and
                                        depth, byte compares (window from
                                        history), combine and result register
Tracker            Release      3       Entry update, finished-entry pick,
                                        reorder write register
Release            ``m_axis``   8       Read-ahead, retire, drain, report slot,
                                        header, output FIFO, first report beat
Report beats                    0 or 2  Further report beats: none in the
                                        large build, two in the small build
Total                           38, 40  Large build, small build
================== ============ ======= =======================================

The all-hit latency figure is larger than this sum, because the candidates of
one packet leave the collector one a cycle, the results of candidates that
read records share the reorder write with those that resolve at once, and
release drains the matches of a candidate one pair a cycle. The tracker
writes a finished entry's result ahead of queued immediate results, which
belong to younger candidates as a rule, and lets the queue go first once it
holds four results or its head has waited four cycles. The rate match adds at
most the output allowance to a packet's latency (interface specification,
section Rate match). A stage added on this path must be paid for by a stage
removed elsewhere on it.

Budgets
=======

The table gives the sizing arithmetic for the large build. The small build
has a quarter of the probes and copies and the same filters.

=========================== ==================================================
Budget                      Arithmetic
=========================== ==================================================
Filter reads                256 class probes a beat, each reading one word of
                            every segment. 16 copies x 2 ports = 32 reads per
                            segment and cycle, one per beat position
False candidates            (1 - e^(-8 x 2,048 / 32,768))^8 = 5.74e-4 per probe,
                            0.15 per beat at 2,048 keys per class. The
                            line-rate mix (16 keys of 2 bytes, 256 of 3 bytes,
                            2,685 in each longer class) gives 2.86e-3 per probe
                            in the six long classes, 0.55 per beat
True short-key hits         32 x 16 / 2^16 = 0.008 per beat in class 2 and
                            32 x 256 / 2^24 = 0.0005 in class 3
Records read per candidate  About 4 occupied slots x 2^-10 = 0.004 for a false
                            candidate, under 0.01 per beat
Long-signature mix          16,368 signatures over the seven classes of 3
                            bytes or more give 2,340 keys each, 1.3e-3 per
                            probe, 0.29 candidates per beat. Five
                            classes alone would hold 3,100 keys each, 6.2e-3
                            per probe and one candidate per beat, which the
                            collector cannot sustain
Output overhead             One header beat per packet, 1 in 146 beats at the
                            mean packet of 4,640 bytes, paid by the rate match.
                            A charge that is repaid before its settlement costs
                            the largest report, 3 beats in the large build and
                            10 in the small, which a DRAM read ahead of the
                            report makes likely, so the allowance is raised
                            while a record fill is in flight
History buffer              Largest packet (288 beats) plus 400 cycles of
                            verification delay is about 700 of 2,048 beats;
                            small build 1,552 of 4,096
Reorder buffer              0.55 candidates per beat x 400 cycles = 220 of 512
Fills in flight             64 a channel (16 in the small build). An entry
                            is held for a fill's whole life, the DRAM
                            latency, four R beats, the wait in the completion
                            queue and the replay walk. At 0.2 fills a cycle a
                            channel and 250 cycles of DRAM latency about 53
                            entries of a channel are busy, and bit 0 splits
                            the misses at random, so a channel is full at
                            times and its misses park (DR-40, DR-42)
Landing buffers             One slot per fill entry, the three kept beats of
                            256 bits, 6,144 bytes a channel in the large
                            build. A reserved slot lets ``rready`` stay high
Miss path                   A miss candidate holds its tracker entry for the
                            DRAM latency, four R beats and the stages of the
                            miss path. At 0.4 fills a cycle over both
                            channels and 250 cycles of DRAM latency, a budget
                            of about 40 cycles for those stages keeps about
                            122 of the 128 tracker entries busy (interface
                            specification, section Timing)
Latency                     Pipeline sum: ingress 4, window 1, hash 2, Bloom
                            array 4, collector 5, tracker 3, release 8, about
                            27 cycles for a packet's last beat with no
                            candidate. A packet with one candidate sends its
                            first report beat after 38 cycles, and the output
                            allowance (2 beats large, 1 small) and the
                            candidate queue share the rest of 48
Adversarial rate            One candidate a cycle through the collector and
                            tracker, two record lanes per candidate
Keyed hashes                Both families hash every window. 2 families x 32
                            positions x 16 distances of keyed bytes, 8 AND2
                            and 7 XOR2 per output bit, are 122,880 gates, the
                            second family's running XOR about 200,000 XOR2
                            and the family select 24,576 two-input muxes. The
                            keyed bytes (8,192 flops) are the stage register,
                            so the unit keeps its two stages
Filter parity               9 filters x 8 segments x (32 copy ports + 2
                            shadows) are 2,448 register files of 128 x 64 in
                            the large build, and 9 x 8 x (8 + 2) = 720 in the
                            small build
Cache parity                12 bits a line in each data copy (12,288 bits per
                            copy in the large build) and 1,024 tag parity
                            flops. A data error on a hit costs one DRAM
                            latency, and a lookup is retried at most once
Filter scrub                One idle read cycle per word. At full load with
                            the largest packets one read cycle in 289 is
                            idle in the large build, so a pass of 128 words
                            takes about 37,000 cycles (interface
                            specification, section Scrub passes)
Reassembly buffer           2,048 lines of 64 bytes are 4,096 words of 256
                            bits in 256 register-file macros of 64 x 64. The
                            next-line RAM and the free line list (2,048 x 11
                            bits each) take 32 macros each and the 256
                            descriptors of 92 bits take 8, so the buffer
                            holds 328 macros (76,778 um2), 162 in the small
                            build and 16 in the layout build. Descriptor
                            links, the free descriptor list and the 64 hole
                            entries are flops. A hold needs 288 lines free
=========================== ==================================================

Target Workloads
================

The design targets are measured on the workloads below. Payload is random
and every packet is a stream segment of one of 64 flows.

================ =============================================================
Workload         Definition
================ =============================================================
Line rate        16,384 signatures: 16 in class 2, 256 in class 3 and the rest
                 spread evenly over the six longer classes. Packets of 64 to
                 9,216 bytes, DRAM at 250 cycles, 20,000 cycles measured
Long signatures  12,000 of the 16,384 signatures are 16 bytes or longer, 16
                 are of 2 bytes, 256 of 3 bytes and the rest spread over 4 to
                 15 bytes. Signatures of 3 bytes or more go to the least
                 loaded class of 3 bytes or more
Accuracy         2,048 random keys in every class
Latency          One-beat packets back to back, every fourth packet longer and
                 holding true matches, output always ready. The miss variant
                 keeps each channel's misses within its fills in flight per
                 DRAM latency, with both channels at 250 cycles and with one
                 channel at 100 and the other at 400
Adversarial      Payload of "a" with case-sensitive "aa" and case-insensitive
                 "AA", so every position is a true match of two records
================ =============================================================
