==============================================
Damson-DPI Update Protocol and Cache Models
==============================================

.. sectnum::

Four Murphi models check the record update protocol, the record cache
pipeline, the rotation of the filter hash keys and the hold pipeline of the
TCP reassembly buffer. The first two were written
and checked with rumur before the cache RTL, and the RTL follows the pipeline
model stage for stage. The update protocol model treats every agent as a
process that exchanges messages. The cache pipeline model steps the cache one
clock cycle per rule, with its tables and only the stalls and bypasses that
the RTL has. All four run at the smallest size at which requests collide,
and every field that a state does not use is undefined so that idle states do
not multiply.

Running the Models
==================

``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it in ``build/model``. A model passes when it
reports no error within five minutes. ``make -C model switches`` runs each
design switch of sections 6, 7.5 and 8.5 and the cache switches of
Damson-DPI Formal Verification, section Cache Parity Model, and passes only
when every one of them ends in a counterexample. The models are not part of
CI.

The table gives the checked configurations and their run times in one
``make model`` run on an eight-core build machine. The reassembly rows were
measured with two verifier threads (``RUMUR="rumur --threads 2"``).

======================== ============================ ============ ==========
Model                    Configuration                States       Run time
======================== ============================ ============ ==========
``update_protocol.m``    2 records, 2 walkers,        5,222,985    134 s
                         2 fills, ring of 2,
                         generations up to 6
``cache_pipeline.m``     2 records, 1 set of 1 way,   41,468       10 s
                         1 fill entry, wait list of
                         2, 3 waiting entries,
                         3 lookup identities
``cache_pipeline.m``     As above with 2 ways         59,859       16 s
``cache_pipeline.m``     As the first with 1 failing  63,134       5 s
                         word, lane 0 only, 2 lookup
                         identities, no liveness
``cache_pipeline.m``     2 channels, 3 records, 1     453,797      78 s
                         fill entry and a wait list
                         of 2 a channel, records 0
                         and 1 written, no liveness
``cache_pipeline.m``     As above with record 0       88,666       50 s
                         written, with liveness
``cache_pipeline.m``     2 channels of 1 record, both 145,916      50 s
                         written, with liveness
``cache_pipeline.m``     3 records, record 0          177,332      85 s
                         written, a stalled channel 0
``key_rotation.m``       1 class, 2 filters,          4,030,480    159 s
                         2 signatures, 2 key values
                         per bank, ring of 3,
                         2 prefetched, 1 packet
``reassembly.m``         2 flows of 3 segments,       386,510      45 s
                         1 duplicate, 1 hole entry,
                         withhold 2, reserve of 1
                         segment
``reassembly.m``         As above with withhold 3     279,896      33 s
``reassembly.m``         As the first with 2 hole     930,274      110 s
                         entries
======================== ============================ ============ ==========

The withhold of the reassembly model is the spacing that the rate match keeps
after every last beat while reassembly is active, two cycles in every build
but the layout build (Damson-DPI Interface Specification, section Rate
match). Charges over the output allowance only withhold more cycles, which
the model's free choice of when the port offers a segment already covers.
The three reassembly runs and every switch were run again on the release 1.3
model, with the state counts above and each switch ending in a
counterexample. Each cache row is from one run of its target on the current
model, on a shared eight-core machine under load (Damson-DPI Formal
Verification, section Cache Parity Model).

Update Protocol Model
=====================

Agents and messages
-------------------

The model holds the following agents. Each reacts only to the messages its
state expects, and any other message is reported as an error.

============== ===============================================================
Agent          Behaviour
============== ===============================================================
Host           Writes a record with add_gen ``G`` and posts ADD, writes
               delete_gen ``G`` and posts DELETE, posts UNLINK once
               OLDEST_GEN reaches the delete, and frees the record memory
               for reuse once OLDEST_GEN reaches the unlink. Each record can
               be written twice, so its memory is reused once.
Command engine Runs the ring in order. ADD and DELETE send an invalidation
               to the cache and wait for its done message. ADD then links
               the record in its bucket row. UNLINK clears the slot. Each
               descriptor commits its generation as CUR_GEN.
Cache          One set holding one line. Takes lookups and invalidations,
               joins a lookup to a fill in flight for its record unless the
               fill is stale, starts a fill otherwise, and installs a fill
               on return unless it is stale or failed.
DRAM           Reads a fill's record at any time after the request and
               returns fills in any order, with or without an error.
Walkers        Packets. Each samples CUR_GEN, later reads the on-chip bucket
               row, looks up every linked record and accepts a record when
               ``add_gen <= g < delete_gen``.
============== ===============================================================

Records are linked through the on-chip bucket row, so a walker's view of the
chain is one atomic row read. OLDEST_GEN is the generation of the oldest
active walker, or CUR_GEN when none is active.

Properties
----------

The table lists what the model checks.

===================================== =============================================
Property                              Check
===================================== =============================================
Walkers accept the live records       Every lookup answer agrees with liveness at
                                      the walker's generation, computed from DRAM
                                      when the walker started
No freed memory is read               A fill never reads a record whose memory the
                                      host has freed, and a walker never receives
                                      a record version other than the one linked
                                      when it read its bucket row
No stale line                         A valid line equals DRAM unless a descriptor
                                      for its record is still pending
Generations rise                      Every commit is above CUR_GEN
No unexpected message                 Done without a waiting engine, a second
                                      outstanding invalidation or an answer to a
                                      walker that is not waiting is an error
No lost request, no deadlock          From every state, a state with an empty ring,
                                      no active walker and no fill is reachable
===================================== =============================================

Cache Pipeline Model
====================

Stages
------

One rule is one clock cycle and updates every stage at once from the state
before the edge. Stage s0 chooses one operation for s1 in the order replay,
parity invalidation, command invalidation, retried lookup, wait-list
re-entry, lookup pair and scrub read. Stage s1 carries out exactly that
operation, so a lookup, an invalidation and a replay step never meet in one
cycle. The table gives the work of each stage in the model and in the RTL.

====== ===================================================================
Stage  Work
====== ===================================================================
s0     Arbitration. A replay step takes the slot whenever the completion
       queue holds a fill or a walk is in progress. An invalidation takes
       it next, then a retry whose channel has a fill entry free for it,
       then the head of a wait list whose channel has a fill entry free
       for it. A lookup pair is accepted only when
       the waiting pool and each channel's wait list can absorb every
       lane in s1 and every new lane.
s1     Tag compare on both lanes. A hit reads the data RAM. A miss joins
       a fill of its own channel that is valid, not stale and not yet
       taken for replay and has seen no error. Otherwise it allocates a
       free entry of its channel while nothing is parked there, or else
       parks at the tail of the channel's wait list. A re-entered or
       retried lookup may always allocate. An invalidation clears the line and marks every fill of
       the record stale. A replay step answers one waiting lookup from
       the landing buffer. The first step installs the line unless the
       fill is stale or failed or the record is already in the set, and
       the last step frees the fill entry.
s2     Data RAM output and landing data registered. A hit whose data
       word fails its parity check is discarded here and queued for a
       parity invalidation and a retry.
Output Lanes registered onto ``cache_compare_lane``
====== ===================================================================

In the RTL a hit appears on ``cache_compare_lane`` three cycles after the
cycle in which its lookup is accepted, and both lanes of a candidate that hit
appear together. Each channel has a fill table of ``FILLS`` entries, one per
AXI ID and landing slot, and a wait list of ``CHANNEL_WAITS`` lookups.
Completed fills of both channels queue for the one replay port, channel 0
first when both complete in one cycle, and each is replayed one waiting
lookup per cycle on lane 0. A lookup that merges onto a fill in the cycle
its replay is taken is linked behind the waiters and served by that walk.
An invalidation in that cycle marks the fill stale, so the install a cycle
later does not happen. A retried lookup waits in s0 for a free fill entry
of its channel and then allocates like a re-entry, so it never parks. While
it waits, re-entries and new lookups are held back.

The model keeps each waiting list as an ordered queue, and the RTL keeps it as
a linked list with head and tail pointers. AR issue and the R beats are
abstracted to one request and one return event per fill. DRAM may return the
data it held at the allocation or at the return.

The constant ``CHANNELS`` sets the number of DRAM channels. The one-channel
runs have one fill entry and a wait list of two, so that lookups park and
re-enter. With two channels and three records, records 0 and 2 live on
channel 0 and record 1 on channel 1, and with two records each channel holds
one. Each channel has one fill entry and a wait list of two, and a
fill entry keeps only the record's index within its channel. These runs
check that a lookup joins only fills of its own channel, that a fill ID is
used once per channel until the last replay step of its fill, that a
re-entered lookup finds its entry, and that the lookups of channel 1
complete while channel 0 is stalled. They leave out failures, the
individual R beats, the AR port and its ring reads, the table bases and fill
addresses, the landing buffer, retired ways and more than one fill entry per
channel. Every lookup and invalidation is shown to complete with one written
record on each channel in a run of two records, and with three records only
while record 0 alone is written. Record 2 is never written, because a run
that also wrote it did not end its safety search within five minutes. The
parts of the fill path, its properties and the bounds of the larger runs are
given in Damson-DPI Formal Verification, section Two-Channel Model.

The constant ``FAULTS`` sets how many tag or data words may fail at once. At
0 the failure choices, the scrub pointer and the repair queue add no state.
The parity configuration sets it to 1, and its failures, repair queue,
scrub, properties and switches are given in Damson-DPI Formal Verification,
section Cache Parity Model.

Properties
----------

The table lists what the model checks in every configuration. The fill path
adds the properties of Damson-DPI Formal Verification, section Two-Channel
Model.

===================================== =============================================
Property                              Check
===================================== =============================================
Later lookups see the invalidation    A lookup accepted after an invalidation's
                                      done is never answered with data older than
                                      the DRAM write before it
No stale line                         A valid line is never older than the last
                                      invalidation of its record
One way per record                    No two ways of a set hold one record
No lost or repeated answer            Each answer matches an outstanding lookup of
                                      its record, and from every state a state with
                                      no outstanding lookup and no pending
                                      invalidation is reachable
Every open fill has a waiter          Until its last replay step
Waiting entries suffice               A lookup that joins a fill always finds a
                                      free waiting entry
===================================== =============================================

Decisions
=========

The models settled the following points before the RTL was written.

1. An invalidation takes the s1 slot alone. Lookups accepted before it see the
   old line or join a fill in flight, and lookups accepted after it enter s1
   after the tags and the stale marks have changed. The done pulse follows the
   invalidation's s1 cycle, so every lookup accepted after the done pulse
   misses and starts its own fill.
2. A fill in flight at an invalidation is marked stale, including a fill whose
   request has not yet left and a fill that has returned but waits for its
   replay. A stale fill answers the lookups on its list and is never
   installed.
3. The replay step reads the stale and error marks in s1, in the same cycle as
   the install, not when the replay engine picks the fill in s0.
4. Each channel has its own fill table, landing buffer and wait list. A
   lookup compares its record with its own channel's fill table only, and
   joins a fill that is valid, not stale, free of error beats and whose
   replay has not yet been taken, whether or not it has returned. A lookup
   that merges in s1 in the cycle its fill's replay is taken at s0 is linked
   behind the waiters and served by the same walk.
5. Completed fills of both channels enter one completion queue, channel 0
   first when both complete in one cycle, and the one install port takes its
   head when no walk runs. The install reads the fill's landing slot and
   writes the tag one cycle later in s1. An invalidation in s1 in the cycle
   the replay is taken marks the fill stale, and the install does not
   happen. Because a fill stays mergeable until its replay is taken, no two
   installable fills of one record exist at once. The install still compares
   the record against the set and installs nothing when it is present.
6. Lookups are held back while a replay is pending. Replays and hits then
   never compete for the output, which has no backpressure.
7. Lookup ready is computed from the free entries of the waiting pool and
   each channel's wait-list count, the channel's lanes in s1 and every lane
   offered, since the channel of a new lane is not decoded in s0. A miss in
   s1 then always merges, allocates a fill entry of its channel or parks on
   that channel's wait list, without a stall. A parked lookup re-enters once
   its channel has a fill entry that the re-entry or retry in s1 does not
   claim. A retried lookup waits in s0 for such an entry and never parks.

Not Modelled
============

The update protocol and cache pipeline models leave out the following.

1. Bloom filter bits, rebuild, INSERT and SWAP. The models cover the record
   and its bucket link only.
2. Descriptor failures and restart. Every descriptor in the model succeeds.
3. More than two records, two walkers, two fills and six generations in the
   update protocol model. A ring of more than two descriptors.
4. Sets of more than two ways, pseudo-LRU order (the victim is the single
   least recent way), and more than three lookups in flight.
5. The individual R beats, their interleaving across IDs and the AR request
   register. A fill returns as one event.
6. The reset sweep and the hit counters.

Counterexamples
===============

With every switch at its design value both models find no error. Each switch
in the table restores an alternative that was considered and rejected, and
each ends in the counterexample given. Every row has a directed test in the
cache unit testbench that fails on RTL built with that alternative (for
``INVALIDATE``, RTL whose invalidation leaves the tag valid).

=================== ================================ ========================================= ================================
Switch              Property violated                Trace                                     Test
=================== ================================ ========================================= ================================
``INVALIDATE``      No stale line (update protocol)  A line is cached, the host writes         test_cache.invalidate_cached_line
false                                                delete_gen and posts DELETE, the engine
                                                     commits without invalidating, and the
                                                     old line stays valid
``INSTALL_STALE``   No stale line (update protocol)  A fill reads DRAM, the host writes        test_cache.invalidate_racing_fill
true                                                 delete_gen, the invalidation marks the
                                                     fill stale and completes, and the fill
                                                     returns and installs the old record
=================== ================================ ========================================= ================================

The switches of the cache pipeline model, with their counterexamples and the
tests that meet them, are given in Damson-DPI Formal Verification, section
Cache Parity Model. Release 1.5 removed ``MERGE_COMPLETED``, because a lookup
now joins a returned fill until its replay is taken, and its former trace is
that of ``NO_MERGE_FORWARD``. ``SKIP_PRESENT`` no longer ends in a
counterexample, because no two installable fills of one record exist at
once, and it is kept out of ``make -C model switches``.

Key Rotation Model
==================

The key rotation model checks that rotating the filter hash keys never hides
a true occurrence from a packet. Like the update protocol model, it treats
each agent as a process and allows any interleaving of their steps. It holds
one class with two physical filters (live and spare), two signatures, two key
values per bank, a ring of three descriptors, two prefetched descriptors and
one packet in flight. The bits of a filter are kept as the set of (signature,
bank, key value) triples written into it, and an accepted key write moves its
bank to the other key value.

Agents
------

The table gives the behaviour of each agent.

============== ===============================================================
Agent          Behaviour
============== ===============================================================
Host           Posts an ADD once for each signature, a REBUILD naming either
               family, an INSERT for each signature whose ADD was posted
               before the REBUILD, and then a SWAP. A REBUILD posted before
               the SWAP abandons the rotation and starts it again. The host
               writes either key bank at any time, also while it is in use.
Key banks      A write to a bank in use is refused and changes nothing. An
               accepted write changes the key value and requests a flush of
               the prefetch.
Fetch          Reads descriptors in ring order into a queue of two, which
               stands for the prefetch buffer and the fetch in flight, and
               hashes each ADD and INSERT with the current keys of both
               banks. The flush empties the queue. Nothing is fetched between
               an accepted key write and its flush.
Command engine Takes the head of the queue when idle and no flush is pending.
               ADD and INSERT claim their banks when taken and release them
               when they complete. ADD sets its bits in the class's filter
               and, while the class is rebuilding, in the spare, each with
               the family of the filter written, and then commits. INSERT
               sets its bits in the spare. REBUILD starts a clear of the
               spare when it holds bits and none is running, waits until it
               holds none, sets its family and marks the class rebuilding.
               SWAP publishes the new map, waits until no packet that carries
               the old map is in flight, makes the old filter the spare and
               starts its clear when it holds bits.
Filters        Each has a family, a holds-bits flag and its triples. A clear
               completes at any time after it starts and removes the triples
               and the flag together, so the bits stay readable until then.
Packet         Takes the ingress map and the set of committed signatures when
               its first beat is accepted. The hash stage reads the family of
               the mapped filter and the key value of that bank in one step,
               and the filter read follows.
============== ===============================================================

The flush may happen at any later step instead of exactly one cycle after the
key write, and a clear may take any time. Both include the timing of the
design.

Properties
----------

The table lists what the model checks.

===================================== =============================================
Property                              Check
===================================== =============================================
No true occurrence is missed          A packet finds every signature committed
                                      before it entered, in its filter, hashed with
                                      the family and key value its hash stage read.
                                      The filter in the ingress map holds every
                                      committed signature with its family and the
                                      current key.
Bits match family and key             Every triple of a filter names the filter's
                                      family and the current key value of that bank
Family changes only when empty        REBUILD never changes the family of a filter
                                      that holds bits
Key changes only when unused          An accepted key write never finds a triple of
                                      its bank in any filter
No write into a clear                 No bit is set in a filter being cleared, and
                                      no packet in flight names one
No deadlock, every rotation completes From every state, a state with an empty ring,
                                      an idle engine, no rotation in progress, no
                                      flush pending and no clear running is
                                      reachable
===================================== =============================================

Decisions
---------

The model confirms the following points of the design.

1. A descriptor is hashed at fetch with the keys of both banks, and the engine
   picks the family of the filter when it writes. A REBUILD that changes the
   spare's family therefore leaves no stale hash in the descriptors fetched
   behind it.
2. A bank is in use while a filter of its family holds bits, and while the
   engine executes an ADD or INSERT that writes with the bank. The claim is
   raised in the cycle the descriptor is taken, so a key write in that cycle
   is refused, and it covers the cycles before the first bit write, in which
   holds-bits is still clear.
3. An accepted key write flushes the prefetch buffer and the fetch in flight
   in the next cycle, and no descriptor is taken in that cycle. The descriptor
   in execution keeps its hashes. They are stale only for a bank it does not
   write with, because a claimed bank refuses the write.
4. REBUILD sets the family only once the spare holds no bits.
5. SWAP starts the clear of the retired filter only when the filter holds
   bits. REBUILD waits on holds-bits alone, so a clear started on an empty
   filter would still be running when the next rebuild writes into it.
6. The hash stage reads the family bits and the key in the same cycle, before
   the filter read.

Not Modelled
------------

The key rotation model leaves out the following.

1. More than one class, more than two signatures, more than one packet in
   flight, a ring of more than three descriptors and more than two prefetched
   descriptors.
2. DELETE, UNLINK, bucket rows and generations. Deletes leave the filter bits
   in place, and a packet expects the signatures whose ADD committed before
   its first beat.
3. The 32 key words. A key is written as one value, and each accepted word
   write is a key change with the same check and flush.
4. The way the engine learns that the old map has drained. SWAP retires the
   old filter once no packet with the old map is in flight.
5. Descriptor failures and restart, reset, the initialization sweep and key
   writes during it.
6. More than two key values. A hash that is stale by two key writes matches
   again, but a stale hash is already caught after the first write.

Counterexamples
---------------

With every switch false the model finds no error. Each switch in the table
restores one alternative to the design and ends in the counterexample given.

====================== ============================ ================================================
Switch                 Property violated            Trace
====================== ============================ ================================================
``NO_FLUSH``           Bits match family and key    An ADD is fetched and hashed with key A. The
                                                    host rewrites key A, which no filter holds bits
                                                    of, and the engine takes the ADD and sets bits
                                                    with the old key
``NO_CLAIM``           Bits match family and key    The engine takes an ADD hashed with key A. The
                                                    host rewrites key A, which is accepted because
                                                    no filter holds bits yet, and the ADD sets bits
                                                    with the old key
``SINGLE_FAMILY``      Bits match family and key    REBUILD B and an ADD are fetched while both
                                                    filters are family A, so the ADD is hashed for
                                                    family A only. REBUILD makes the spare family B,
                                                    and the ADD sets bank A bits in it
``FAMILY_WHILE_HOLDS`` Family changes only when     REBUILD A and an ADD leave bits in the spare. A
                       empty                        second REBUILD naming B starts the spare's clear
                                                    and sets family B before the clear completes
``TAKE_AT_FLUSH``      Bits match family and key    An ADD is fetched and hashed with key A, the
                                                    host rewrites key A, and the engine takes the
                                                    ADD in the flush cycle with its old hashes
``CLEAR_EMPTY``        No write into a clear        A rotation of the class while it has no
                                                    signatures retires a filter without bits and
                                                    starts its clear. The next REBUILD goes ahead
                                                    at once, and an ADD during that rebuild sets
                                                    bits in the filter being cleared
====================== ============================ ================================================

Reassembly Model
================

The reassembly model checks the hold and release rules of the TCP
reassembly buffer, with ingress's decision stages behind its accept stage,
the decision wait, the release reader, the joins and the reserve. Like the cache pipeline
model it steps the design one clock cycle per rule, and every stage reads
the hole table and the buffer counts as the previous cycle left them. It
holds two flows, each with segments 0 to 2 that carry the sequence range
``[k, k + 1)`` and are one or two beats long. The port offers the segments
of either flow in any order at any free input slot, may send one duplicate
of any segment, and may stay idle in any cycle. Every context starts valid
at sequence 0. The hold window is 2 and the hole table has one entry, so
the two flows compete for it. The largest segment takes 2 lines, and the
buffer holds one line and one descriptor more than the admission level, so
a second hold is admitted after a one-beat hold and refused after a
two-beat one. Reassembly can be turned off and on again, and the age scan
can flush a holding entry in any cycle.

Stages
------

The table gives the work of each stage in the model.

====== ===================================================================
Stage  Work
====== ===================================================================
S0     Arbitration. A port packet in progress is finished. At a packet
       boundary a released beat is taken first, and a port first beat
       only while no entry is releasing and no port segment waits for
       its decision. A first beat of either source waits out the
       withhold that follows every last beat.
S1     Hole table lookup for a port first beat, against the entries
       created before this cycle
S2     Decision wait. When the entry found at S1 is still holding, the
       input takes no first beat from the next cycle through the cycle
       of the S4 of the segment's last beat. The context is updated at
       S3, so no forwarding is needed.
S3     Class and hold decision of a port first beat, tried in the order
       join, hold, refuse-join and scan. A diverted segment takes a
       descriptor and a largest segment of lines, and its last beat
       returns the unused lines and sets the entry's TCP end after a
       hold. A segment that is not diverted enters the scanner and
       updates its flow context.
S4     Release decision after the last beat of a scanned port segment
       whose flow's entry is holding. The release is a fill when the
       expected sequence equals the start and a flush when it has passed
       the start.
====== ===================================================================

The release reader starts a releasing entry once ingress is quiet and
sends its segments one beat a cycle in list order. A segment's lines and
descriptor are returned when its last beat is taken at S0, and the entry is
freed with its last segment. A timeout marks a holding entry as a flush at
the end of the cycle, and while reassembly is off every holding entry is
marked in each cycle.

Properties
----------

The table lists what the model checks.

===================================== =============================================
Property                              Check
===================================== =============================================
Per-flow order                        A segment reaches the scanner after every
                                      earlier segment of its flow. A port segment
                                      may overtake a segment held under rule 1, and
                                      then only when it is not ahead of the
                                      expected sequence.
Filled holes in sequence              Every held segment of a fill release is
                                      scanned at its flow's expected sequence, and
                                      a segment that joins a fill is never scanned
                                      ahead of it
Nothing lost or duplicated            No segment reaches the scanner twice, and
                                      from every state a state is reachable in
                                      which every accepted segment has been scanned
                                      and the hole table is empty
No overflow                           A hold or a join always finds a descriptor
                                      and a largest segment of lines
Expected sequence moves forward       With reassembly on, a context moves backward
                                      only for a segment behind by more than
                                      HOLD_WINDOW
One hole per flow                     No flow has two entries, and no decision
                                      names an entry of another flow
Final list                            No segment joins a list that the reader has
                                      started
Release progress                      While a release is pending, a released beat
                                      is taken at least once in every 12 cycles
Input waits for held segments only    While an entry is releasing, a releasing
                                      entry still holds a segment
===================================== =============================================

Decisions
---------

The model fixes the following points, which the specification must state.

1. The input takes no first beat while a port segment whose flow's entry
   was found holding at S2 is undecided. The wait starts in the cycle after
   that S2 and ends with the S4 of the segment's last beat, and a release
   decided there is pending from the next cycle. No segment is therefore
   accepted between the trigger of a release and its decision, a refused
   segment joins its flush alone and a fill has no joiner. Only a flush by
   timeout or by turning reassembly off can meet an accepted and undecided
   segment, and the withhold allows at most one. A reserve of one largest
   packet of lines and one descriptor is then enough at a withhold of 2 and
   of 3, and every variant runs ``RESERVE_SEGMENTS`` 1.
2. The wait is taken from the live hole view at S2. A segment whose flow's
   entry is already releasing there does not wait, because the pending
   release holds the input, and a segment of a flow that holds nothing
   never waits. Each segment of a holding flow delays the next first beat
   by two cycles at a withhold of 2 and by one cycle at a withhold of 3.
3. The withhold follows the last beat of a released segment as well as that
   of a port segment.
4. The S1 lookup sees the entry that S3 created for the previous segment of
   the flow only because the withhold is at least two cycles.
5. Joins and refuse-joins follow the hole entry, not CTRL.REASSEMBLY. While
   the entries are flushed after reassembly is turned off, a segment of a
   flow with an entry joins its release, so the flow keeps its order. Only
   a hold needs reassembly on.
6. A hold decided in the cycle of the CTRL write that turns reassembly off
   is flushed in the next cycle by the level-sensitive flush.
7. At S3 a segment of a flow whose entry is releasing joins before any
   other class is tried. A segment that cannot be held and whose flow's
   entry is holding is refused only when it is ahead, and a segment at or
   behind the expected sequence is scanned.

Not Modelled
------------

The reassembly model leaves out the following.

1. Zero-byte segments, oversize cuts and invalid contexts.
2. Sequence numbers modulo 2^32 and segments ahead by more than
   HOLD_WINDOW. A segment is at most two ahead and three behind.
3. More than two flows, three segments a flow, one duplicate, two CTRL
   writes and two hole entries. A segment that joins a fill ahead of the
   filled hole's end needs a fourth segment. With four segments the model
   explored 5.66 million states in 181 s without an error, but its
   liveness check did not finish within five minutes, so that size is not
   a make target.
4. Gaps within a port packet, output backpressure, and the ready terms
   other than the pending release and the withhold (credits, debt, lines,
   tags).
5. The age counter and HOLD_LIMIT. A timeout is an event on any holding
   entry in any cycle.
6. Counters, report flags, packet state and reset with segments held.

Counterexamples
---------------

With every switch at its design value the model finds no error. Each
switch in the table restores one alternative to the design and ends in the
counterexample given, in which cycle 0 is the acceptance of the first
segment named. Where the shortest trace relies on a timeout or on a CTRL
write that a test can do without, the case given is the shortest one
without it. ``NO_JOINS`` and ``READER_NOT_QUIET`` find no error without a
timeout or a CTRL write, because with the decision wait only such a flush
can meet a segment that has been accepted and not yet decided, so their
cases turn reassembly off. Each case can be sent at the top level as
given, with the buffer brought to its admission level where the case needs
it.

===================== ========================== ================================================
Switch                Property violated          Case
===================== ========================== ================================================
``NO_JOINS``          Per-flow order             Segment 1 of a flow is held and a duplicate of
                                                 it is accepted in cycle 3. Reassembly is turned
                                                 off in cycle 2, 3 or 4, so the entry is marked
                                                 as a flush before the duplicate's hold decision
                                                 in cycle 6. The duplicate must join the flush
                                                 and is scanned ahead of the held copy
``NO_REFUSE_JOIN``    Per-flow order             Segment 1 of a flow is held and a duplicate
                                                 of it is accepted in cycle 3. The duplicate is
                                                 ahead but not at the entry's TCP end, so it
                                                 must start a flush and join it, and it is
                                                 scanned ahead of the held copy
``RESERVE_SEGMENTS``  No overflow                A two-beat segment 1 is held with room for
0                                                itself only and leaves the buffer at the
                                                 admission level. A one-beat duplicate of it,
                                                 accepted in cycle 4, is refused and must join
                                                 a flush, but no lines are left
``NO_DECISION_WAIT``  No overflow                One-beat segments 1 and 2 of a flow are held
                                                 (cycles 0 and 3), leaving exactly the reserve
                                                 of one segment. A duplicate of segment 1,
                                                 accepted in cycle 6, is refused and starts a
                                                 flush in cycle 9. Segment 0, accepted in
                                                 cycle 9 without the wait, joins the flush in
                                                 cycle 12 and finds no descriptor. With the
                                                 wait, ``s_axis_tready`` is low from cycle 9
                                                 and the flush is pending from cycle 10
``NO_DECISION_WAIT``  Filled holes in sequence   Four segments a flow and a reserve of two.
(4 segments)                                     Segment 1 of a flow is held, segment 0 is
                                                 accepted in cycle 3 and fills the hole, and
                                                 segment 3 is accepted in cycle 6. Segment 3
                                                 joins the fill and is scanned after segment 1
                                                 with the gap flag, ahead of segment 2. With
                                                 the wait, ``s_axis_tready`` is low in cycles 6
                                                 and 7 and the fill is pending from cycle 8
``BACKWARD_CONTEXT``  Expected sequence moves    Segments 0 and 1 of a flow are accepted in
                      forward                    cycles 0 and 3 and scanned, so the flow
                                                 expects 2. A duplicate of segment 0, accepted
                                                 in cycle 6, is behind by 2 with its end before
                                                 the expected sequence, and restarts the
                                                 context at 1
``READER_NOT_QUIET``  Final list                 Segment 1 of a flow is held, and reassembly is
                                                 turned off in cycle 3, in which segment 0 is
                                                 accepted. The flush is marked in cycle 4, the
                                                 reader starts in cycle 5 with segment 0 in
                                                 S2, and segment 0 joins the started list in
                                                 cycle 6
``WITHHOLD`` 1        Per-flow order             Segment 1 of a flow is held and a duplicate is
                                                 accepted in cycle 2. Its lookup runs in the
                                                 cycle in which the entry is created and misses
                                                 it, so the duplicate is classed as a segment
                                                 of a flow that holds nothing and is scanned
                                                 ahead of the held copy
===================== ========================== ================================================
