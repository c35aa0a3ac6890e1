==================================
Damson-DPI Formal Verification
==================================

.. sectnum::

The ordering rules of the verification tracker and of report and release,
the ownership, order and reserve rules of the reassembly buffer, and the
filter scrub's visit bound and repair sources are checked with SymbiYosys on
the layout build. Each unit is placed in a harness
that drives its inputs from free variables and constrains them, with
``assume``, to the contracts of its neighbours in the architecture document
(section "Unit Interfaces"). A checker module keeps ghost state (shadow slot
and entry tables, counters and the reports to expect) built from the unit's
ports and a few internal signals, and states every property as one Boolean
term. Under ``FORMAL`` the terms are checked with immediate assertions.
Otherwise the same terms of the tracker and release checkers are checked with
concurrent assertions, and the checker is bound into the unit for simulation.

Every safety property of the tracker and of release is proved for every
depth, 13 of them by k-induction and two by ``pdr``. Induction closes because
strengthening invariants, which are properties in their own right, tie the
ghost state to the unit's queues, pipelines, entry states, report slots and
output queue. The three progress properties are bounded at 24 cycles,
because abc ``pdr`` does not close them in the time a task may take and the
invariants that k-induction needs have not been written (section Limits).

The 12 reassembly properties are bounded, at 22 to 30 cycles from reset
depending on the task. No line or descriptor is freed and taken again within
these bounds. The free lists hand out every never-used index before a
returned one, so the first reused line cannot come before cycle 360, far
beyond the depth a task can check. A proof by k-induction with strengthening
invariants was tried and did not end in the time a task may take, so no
reassembly property is proved for every depth (section Limits).

The filter scrub's visit bound and repair sources are proved for every depth
with 8 words a segment. The visit bound closes by k-induction with two
strengthening invariants, both on the scrub with its write path and on the
Bloom array itself (section Filter Scrub).

The record cache's fill requests are checked on the two-channel layout
build. Every request on a channel carries a record of that channel, proved
by ``pdr``, and no fill ID is requested again on its channel before its last
beat has returned, proved by k-induction with four invariants (section
Record Cache Fills).

The record cache, ingress and the register block, which were split into
submodules, are proved equal to their unsplit form by the equivalence
checker at the layout and small sizes, and ingress and the register block
also at the large size (section Split Equivalence).

Files
=====

The table lists the files.

====================================== ===================================================
File                                   Contents
====================================== ===================================================
``formal/dmsn_tracker_formal.sv``      Tracker checker, its ghost state and bind
``formal/dmsn_tracker_harness.sv``     Tracker harness, neighbour contracts, invariants
``formal/dmsn_tracker.sby``            Tracker runs, one task per property group
``formal/dmsn_release_formal.sv``      Release checker, its ghost state and bind
``formal/dmsn_release_harness.sv``     Release harness, neighbour contracts, invariants
``formal/dmsn_release.sby``            Release runs, one task per property group
``formal/dmsn_reassembly_formal.sv``   Reassembly checker and its ghost state
``formal/dmsn_reassembly_harness.sv``  Reassembly harness, ingress model, contract, covers
``formal/dmsn_reassembly.sby``         Reassembly runs, one task per property group
``formal/dmsn_bloom_scrub_formal.sv``  Scrub visit and write source checker
``formal/dmsn_bloom_scrub_harness.sv`` Filter scrub and write path harness, read pipelines
``formal/dmsn_bloom_array_harness.sv`` Bloom array harness with free RAM read data
``formal/dmsn_bloom_scrub.sby``        Filter scrub runs
``formal/dmsn_cache_fills_formal.sv``  Fill channel and fill ID checker, ghost and bind
``formal/dmsn_cache_fills_harness.sv`` Record cache harness, DRAM responder, invariants
``formal/dmsn_cache_fills.sby``        Record cache fill runs
``formal/Makefile``                    Runs every task and prints the results
====================================== ===================================================

The sources are read with ``read_slang`` and ``DMSN_BUILD_LAYOUT``, so every
size is the layout figure (``TRACKER_ENTRIES`` 8, ``REORDER_ENTRIES`` 16,
``TAGS`` 16, 4 slots a bucket row, 4-byte beats). The RAM wrappers are their
flop models. The tracker sources are ``dmsn_tracker.sv`` and
``dmsn_tracker_entries.sv``, and the release sources are ``dmsn_release.sv``,
``dmsn_reorder.sv`` and ``dmsn_egress.sv``. The reassembly sources are
``dmsn_reassembly.sv``, ``dmsn_reassembly_reader.sv`` and
``dmsn_reassembly_free_list.sv``, with 64 held lines of 64 bytes, 8
descriptors, 4 hole entries and a largest packet of 16 lines. The filter
scrub sources are ``dmsn_bloom_scrub.sv`` and ``dmsn_bloom_write.sv``, with
3 physical filters of 8 segments and 8 words of 33 bits a segment. The array
tasks add ``dmsn_bloom.sv`` and cut its RAM wrappers, so that every read
returns free data. The ``scrub_visit`` and ``scrub_reach`` tasks set the
harness parameter ``WORD_ADDRESS_BITS`` to 2, which gives 4 words a segment.
The record cache sources are ``dmsn_cache.sv`` with its package, its
arbitration, miss and answer stages, its fill table, wait list, health,
repair, scrub and report units and ``dmsn_fifo_dual.sv``, with
2 channels of 4 fills, 16 records in 4 sets of 4 ways, a wait list of 4 a
channel and a waiting pool of 8 entries. Its RAM wrappers are cut as in the
array tasks.

Harnesses
=========

Tracker
-------

The tracker harness drives the collector, command, cache, comparator and
release ports. The table gives the contracts that are assumed.

============== ===================================================================
Neighbour      Contract
============== ===================================================================
Collector      Slots are given in order, and a slot is given again only after its
               reorder write. Valid, mark, last and tag are free, except that a
               bare mark has last set.
Command engine Row reads and writes are free in every cycle.
Cache          Ready is free. Lookups of an entry wait in the cache while it holds
               6 of them.
Comparator     A result names an entry that is owed an answer. Two results in one
               cycle name one entry. Match and error are never both set.
Release        Drains and frees name only an entry written with more than two
               matches and not yet freed.
Registers      ``CHAIN_LIMIT`` is free from 0 to 3.
============== ===================================================================

The harness abstracts the data paths. Each abstraction allows every behaviour
of the real unit and more, so a property that holds with it holds without it.
The table lists them.

================================= ================================================
Signal                            Abstraction
================================= ================================================
Bucket table read data            Free in every cycle (slot valid, fingerprints,
                                  records and next row)
Match store read data             Free in every cycle
Initialization sweep row          Free, so the sweep may end in any cycle
Candidate fingerprints, bucket,   Zero, because the free bucket rows cover every
class and end position            outcome of the fingerprint compare
Comparator signature IDs          Zero
================================= ================================================

Release
-------

The release harness drives the tracker, ingress, history and output ports and
models the collector's slot credits. The table gives the contracts that are
assumed.

============== ===================================================================
Neighbour      Contract
============== ===================================================================
Collector      Slots are issued in order against ``REORDER_ENTRIES`` credits, which
               ``release_collector_free`` returns. The item with last set closes
               the packet, and the tag then steps by one. A bare mark has last
               set.
Tracker        Each issued slot is written once, in any order and cycle, with the
               mark, last flag and tag it was issued with and a match count from
               0 to 17. An entry written with more than two matches is not
               written again until it is freed.
Ingress        A packet starts before its last item is issued, and at most
               ``TAGS`` packets are live. Written-beat pulses are free.
History        Packet table entries are free.
Output         ``m_axis_tready`` is free.
============== ===================================================================

Signature IDs, end positions, generations and payload data are zero or free,
because no property reads them.

Reassembly
----------

The reassembly harness drives the buffer from a model of ingress stages S0
to S4 (interface document, section "TCP Reassembly"). Port beats are accepted
at S0 and reach S3, where the buffer is asked to hold them, and S4, where a
release is requested, at fixed latency. A released beat offered by the buffer
is taken at S0 and leaves the model, because it is never held again. The
table gives the contracts that are assumed.

============== ===================================================================
Neighbour      Contract
============== ===================================================================
Input          A first beat is accepted only while no release is pending or
               offered, no released packet is in progress and no decision wait
               is open. No beat of either source is taken in the 2 cycles after
               a last beat. A released beat is taken only at a boundary of the
               port input.
Decision wait  A port first beat at S2 may be marked as found holding. From the
               next cycle no first beat is accepted until a port last beat
               reaches S4.
Hold requests  A request is made only at S3 of a port first beat, and every beat
               of that segment is then written from S3 in order. HOLE_HOLD
               needs ``room_new``, or ``room_append`` with a holding entry for a
               marked segment. HOLE_JOIN names a releasing entry.
               HOLE_REFUSE_JOIN names a holding entry for a marked segment.
Held beats     Every beat but the last carries 0 or 4 bytes, a segment keeps at
               most 1,024 bytes, and the length of the last beat is the sum,
               never 0. Data, cut and TCP end are free.
Releases       A request is made only at S4 of the last beat of a marked segment
               that was not held, and names a holding entry.
Quiet          High only while no port packet is in progress at S0 and no port
               beat is in S1 to S4.
Registers      ``REASSEMBLY`` and ``HOLD_LIMIT`` are free in every cycle.
============== ===================================================================

The harness abstracts the parts of the neighbour that decide. Each
abstraction allows every behaviour of the real ingress and more. The table
lists them.

================================= ================================================
Signal                            Abstraction
================================= ================================================
Line buffer read data             Free in every cycle (``cutpoint``)
Flow lookup                       Not driven. The mark at S2, the found flag and
                                  the entry of a request are free within the
                                  contract, so a request may name an entry of
                                  another flow.
Hold sideband (``hold.user``)     Free
Hold window and sequence compare  Not modelled, so every segment may be held,
                                  joined, refused or scanned
================================= ================================================

Progress Harnesses
------------------

Progress is checked in a second form of each harness (``DMSN_FORMAL_PROGRESS``)
whose neighbours answer within fixed times. The table gives them.

=========== ======================================================================
Unit        Neighbours
=========== ======================================================================
Tracker     Cache always ready, every result 4 cycles after its lookup, entries
            held for drain freed 2 cycles after their write, no command requests,
            no drains, ``CHAIN_LIMIT`` 2
Release     Output always ready, every packet ended and empty in the packet table,
            no written beats
=========== ======================================================================

Invariants
==========

The invariants are asserted in the proof tasks together with the properties
they support. Those of the tracker and the release invariants that name
harness state sit in the harnesses and exist only under ``FORMAL``. The other
release invariants sit in the release checker and also run in simulation.

Tracker
-------

The table gives the tracker invariants. A slot is armed from its acceptance
to its reorder write, and an entry holds its slot while it is active or
finished and until its reorder write leaves.

============================= ==========================================================
Invariant                     Statement
============================= ==========================================================
``tracker_invariant_queues``  The issue, immediate and walk queues keep their pointers
                              in step. The issue queue fill plus the rows in stages 1
                              and 2 is at most 4, and the immediate queue fill plus those
                              rows at most 8, so no push is lost. The issued mask is
                              clear while the issue queue is empty, lane 1 of the lookup
                              register is valid only with lane 0, and nothing is in
                              flight during the initialization sweep.
``tracker_invariant_slots``   An armed slot is in exactly one place (stage 1, stage 2,
                              the immediate queue, an entry that holds it or the reorder
                              write register) and an unarmed slot in none. Each place
                              carries the slot's mark, last flag and tag. A slot owned
                              by an entry is armed, and that entry is held and records
                              the slot. The collector's busy slots are the armed slots.
``tracker_invariant_entries`` A free entry is not held, except in the cycle in which
                              its reorder write with two matches or fewer leaves. An
                              active or finished entry holds an armed slot and is not
                              owed a free. A draining entry either waits for its reorder
                              write or is owed a free by release. An active entry has
                              one walk row in flight (walk queue, stage 1 or stage 2)
                              when its walk flag is set and none otherwise. Both copies
                              of the context RAM hold the slot, tag and last flag of a
                              held entry.
``tracker_invariant_reserve`` The free-entry count equals the free entries less the
                              candidates reserved in stages 1 and 2. The entry chosen
                              for the next allocation is free when stage 2 needs one.
                              The write register names a draining entry, and a reorder
                              write without an entry carries no match.
``tracker_invariant_lookups`` An active entry's outstanding count equals the answers
                              owed by the cache plus its lookups still queued (records
                              of the issue queue not yet issued and lanes of the lookup
                              register). Other entries have none. Every queued lookup
                              carries the tag of its entry's slot, and every issue
                              queue item has a record left to issue.
``tracker_invariant_matches`` The lane counts of an active or finished entry sum to at
                              most 16, the overflow flag is set only at 16, and the two
                              give the ghost match count saturated at 17. The write
                              register and the reorder write carry that count.
============================= ==========================================================

Release
-------

The table gives the release invariants. A slot is written from its reorder
write until it retires, and the retire pointer is the ghost's next slot in
slot order.

================================ ========================================================
Invariant                        Statement
================================ ========================================================
``release_invariant_slots``      A written slot either has its valid bit or lies between
                                 the retire pointer and the fetch pointer, never both.
                                 An unwritten slot has neither.
``release_invariant_queue``      The prefetch queue holds the slots from the retire
                                 pointer on in slot order, each with the last flag, tag,
                                 match count and entry of its write.
``release_invariant_fetch``      The fetch pointer leads the retire pointer by the queued
                                 slots and the slot being read, at most 4 in all. The
                                 slot being read is the one after the queue, and its read
                                 data is its write. The queue pointers are in step.
``release_invariant_stored``     A slot with its valid bit holds its write in the slot
                                 RAM. The term reads the RAM's flop model, so it is
                                 checked in the proofs only.
``release_invariant_pair``       The pair being retired lies within the head's kept
                                 matches, and it is 0 while there is no head.
``release_invariant_owed``       An entry owed a free has exactly one free in the drain
                                 pipe or the free register, and no other entry has one.
``release_invariant_reports``    Each expected report has a closed report slot, the
                                 oldest at the egress pointer. A ready slot holds the
                                 expected count, overflow flag and tag. A closed slot
                                 that is not ready has its closing op in the drain pipe,
                                 and with the ops ahead of it in the pipe it makes up the
                                 expected report. The open slot and its ops in the pipe
                                 hold the matches of the retired slots of the open packet
                                 and the pairs already sent by the head, capped at 16.
                                 The retire, update and egress pointers agree with the
                                 closing ops in flight.
``release_invariant_tags``       The expected reports carry the tags that follow the
                                 reports already handed to egress. The egress head, when
                                 valid, is the packet whose report is handed next, and
                                 the packet table pointer is the next packet to capture,
                                 or the head while its end is still to be taken.
``release_invariant_beats``      The beats in the output queue and the read pipe, oldest
                                 first, carry the sequence fields of the packets from the
                                 oldest unsent one on, and each packet's beats end with
                                 its last report beat. No payload beat follows a report
                                 beat of the same packet, and only report beats have
                                 tlast. Beats after the newest last beat belong to the
                                 packet in report or to the head, whose kept user fields
                                 match the sequence table. The packets captured and not
                                 yet sent are at most 16, and the output credits plus
                                 the beats in the pipe and the queue are 8.
``release_invariant_occupancy``  The slots from the retire pointer up to the collector's
                                 next slot are issued or written, never both, and their
                                 number is the credits taken. Other slots are neither
                                 (harness).
``release_invariant_held``       An entry that the tracker holds for drain belongs to
                                 exactly one written slot with more than two matches, or
                                 is owed its free (harness).
``release_invariant_chain``      Along the slots from the retire pointer, the packet tag
                                 steps by one after each slot with last set, starting
                                 from the packets already closed, and the collector's
                                 next tag follows the newest slot. A written slot holds
                                 the last flag and tag it was issued with (harness).
``release_invariant_live``       Every live packet is in the start delay, waits for
                                 capture, is captured and unsent, or was freed in the
                                 last cycle (harness).
================================ ========================================================

Properties
==========

A property marked "induction" is proved for every depth by k-induction with
the invariants (Bitwuzla through ``smtbmc``). The depth of these tasks is 2,
which is one induction step, because the clocked assertions of the checkers
sample the cycle before the clock edge. A property marked "pdr" is proved for
every depth by abc ``pdr`` without added invariants. A property marked
"bounded" holds in every trace of the stated number of cycles from reset (abc
``bmc3`` for the tracker, Bitwuzla through ``smtbmc`` for release), and
nothing is claimed beyond it. The reassembly properties are bounded with
Bitwuzla through ``smtbmc``. The run times of the tasks are given in
section Running.

Tracker
-------

The tracker's induction is split into three tasks so that they run in
parallel. The ``lookups`` task takes the invariants proved by ``ownership``
as assumptions, and ``matches`` takes those of both, which is sound because
each assumed invariant is proved in its own task without them. The table
gives the tracker properties.

========================= ============================================== ============ =========
Property                  Statement                                      Kind         Task
========================= ============================================== ============ =========
``tracker_write_once``    A reorder write names a slot that was accepted induction    ownership
                          and not yet written, so no slot is written
                          twice or without a candidate
``tracker_write_fields``  A reorder write carries the mark, last flag    induction    ownership
                          and tag of the candidate accepted into its
                          slot
``tracker_allocate_free`` An entry is allocated only while no slot holds induction    ownership
                          it, to an accepted slot that holds none
``tracker_update_owned``  An extension row updates only a held entry     induction    ownership
``tracker_lookup_owned``  A lookup names a held entry and carries the    induction    lookups
                          tag of the slot that holds it
``tracker_entry_write``   The write of a slot that took an entry names   induction    matches
                          that entry, follows the answer to its last
                          lookup and counts every match, saturated at
                          17. A slot without an entry writes no match
``tracker_progress``      An accepted slot is written within 20 cycles   bounded, 24  progress
                          (progress harness)
========================= ============================================== ============ =========

Release
-------

The release invariants are proved in the ``slots`` task, except those of the
report slots, tags and tag chain, which are proved in ``reports`` with the
slot invariants taken as assumptions, and those of the beats and live
packets, which are proved in ``beats`` with all the others taken as
assumptions. The table gives the release properties. Both progress
properties are checked in one task.

=========================== ============================================== ============ =============
Property                    Statement                                      Kind         Task
=========================== ============================================== ============ =============
``release_write_once``      A reorder write names a slot that holds no     induction    slots
                            write still to retire
``release_retire_order``    Slots retire one at a time in slot order, each induction    slots
                            after its write
``release_drain_owned``     A drain names the entry of the head slot,      induction    slots
                            written with more than two matches, and a pair
                            from 1 to its last kept pair
``release_free_once``       An entry is freed once, after its slot retired induction    slots
                            with more than two matches
``release_report_order``    The report handed to egress is that of the     induction    reports
                            next packet, with the kept matches of its
                            slots (none for a bare mark) summed and capped
                            at 16, and overflow set exactly when more
                            existed
``release_report_packet``   Egress pairs each report with the packet of    induction    reports
                            the same tag
``release_report_slot``     A report slot waiting for egress is never      pdr          report_slot
                            written
``release_capture_order``   Egress takes packets from the packet table in  pdr          capture_order
                            tag order
``release_beat_order``      Every output beat carries the sequence field   induction    beats
                            of the oldest unsent packet, payload never
                            follows a report beat, and tlast is set only
                            on report beats
``release_retire_progress`` A written slot at the head retires within 16   bounded, 24  progress
                            cycles (progress harness)
``release_report_progress`` While a report is owed, a packet ends on the   bounded, 24  progress
                            output within 24 cycles (progress harness)
=========================== ============================================== ============ =============

Reassembly
----------

The reassembly checker keeps a bitmap of owned lines and one of owned
descriptors, set by each take and cleared by each give at the buffer's free
lists. For every descriptor it records the entry, the place in that entry's
list and the sideband of the segment held with it, and for every entry the
number of segments held and sent. The table gives the reassembly properties.

===================================== ========================================== ============ =========
Property                              Statement                                  Kind         Task
===================================== ========================================== ============ =========
``reassembly_line_take``              A line opened for a held beat is           bounded, 24  ownership
                                      available and not owned
``reassembly_line_give``              A line returned by the reader is owned     bounded, 24  ownership
``reassembly_descriptor_take``        A hold request takes an available          bounded, 24  ownership
                                      descriptor that is not owned
``reassembly_descriptor_give``        A descriptor returned by the reader is     bounded, 24  ownership
                                      owned
``reassembly_line_exclusive``         No line in the free line list (never-used  bounded, 24  ownership
                                      range, returned queue or head) is owned
``reassembly_descriptor_exclusive``   No descriptor in the free descriptor list  bounded, 24  ownership
                                      is owned
``reassembly_line_count``             The free line list holds as many lines as  bounded, 24  counts
                                      are not owned, the lines in use equal the
                                      owned lines, and free, reserved and used
                                      lines add up to 64
``reassembly_descriptor_count``       The free descriptor list holds as many     bounded, 24  counts
                                      descriptors as are not owned, and the
                                      descriptors in use equal the owned ones
``reassembly_segment_order``          The first beat of a released segment       bounded, 22  order
                                      comes from the entry being read, carries
                                      the sideband of the next segment held in
                                      that entry, and that entry has a segment
                                      left to send
``reassembly_release_once``           When the reader finishes an entry, every   bounded, 22  order
                                      segment held in it has been sent
``reassembly_release_owner``          A released beat is offered only while the  bounded, 30  reserve
                                      reader is busy with a valid releasing
                                      entry
``reassembly_join_room``              A join or refuse-join finds at least 16    bounded, 30  reserve
                                      free lines and a free descriptor
===================================== ========================================== ============ =========

Reachability
------------

A cover task per unit shows that the runs reach the behaviour they check. The
table gives the cover statements, which sit in the harnesses. The cover tasks
take the invariants as assumptions, so the covers also show that the
invariants assumed by the ``lookups``, ``matches``, ``reports`` and ``beats``
tasks leave that behaviour reachable. A second cover task per unit
(``progress_reach``) reads the progress harness and shows that each progress
obligation is raised and met after a wait, so the progress properties are not
vacuous. Its covers sit in the checkers and exist only under ``FORMAL`` and
``DMSN_FORMAL_PROGRESS``.

=============================== ========================================== ==========
Cover                           Event                                      Unit
=============================== ========================================== ==========
``cover_entry_write``           Reorder write of an entry with more than   Tracker
                                two matches
``cover_walk``                  Extension row read
``cover_pair_issue``            Two lookups in one cycle
``cover_entry_reused``          Allocation of an entry other than entry 0
``cover_free``                  Entry freed by release
``cover_report_handed``         Report handed to egress                    Release
``cover_drain``                 Pair drained from the tracker
``cover_free``                  Entry freed
``cover_report_sent``           Last report beat sent
``cover_payload_sent``          Payload beat sent
``cover_write_at_retire``       Reorder write in a cycle that returns a
                                slot credit
``cover_progress_write``        Reorder write of the watched slot after it Tracker,
                                waited at least one cycle                  progress
``cover_progress_retire``       Retire of a head slot that waited at least Release,
                                one cycle                                  progress
``cover_progress_report``       Last report beat sent while a report had
                                been owed for at least one cycle
``cover_hold_new``              Hold that creates an entry                 Reassembly
``cover_hold_append``           Hold appended to a holding entry
``cover_join``                  Join of a releasing entry
``cover_refuse_join``           Refuse-join of a holding entry
``cover_second_line``           Second line opened for one segment
``cover_fill_done``             Last beat of a fill release taken
``cover_flush_done``            Last beat of a flush release taken
``cover_two_segments_released`` Last beat of a segment taken with more of
                                the entry to follow
``cover_descriptor_reused``     Hold that takes a descriptor from the
                                returned list
=============================== ========================================== ==========

Every cover statement was reached, within 16 cycles for the tracker and 20
cycles for release. The progress covers were reached in cycle 6
(``cover_progress_write``), 5 (``cover_progress_retire``) and 15
(``cover_progress_report``). The reassembly covers, which sit in its harness,
were reached within 45 cycles, the last being ``cover_descriptor_reused``. A
copy of the reassembly harness with the quiet contract removed failed
``reassembly_release_once`` in cycle 14, because the reader then starts a list
that a join still extends, so the order terms are evaluated.

Filter Scrub
============

Harnesses
---------

The scrub harness connects the filter scrub to the write path as the Bloom
array does, and copies the array's two scrub read pipelines. A cycle with no
probe read reads the pointer word in every copy, and its check returns three
cycles later. A cycle without a probe read is one with no beat, or with a
beat whose window-valid mask is zero, as ``probe_any`` in ``dmsn_bloom.sv``
defines it. A shadow scrub read, made by the write path in every cycle in
which it takes no set or repair, returns its check two cycles later. The
table gives the inputs.

===================== ==========================================================
Input                 Behaviour
===================== ==========================================================
Probe valid and       Free, so any cycle may carry a beat, with or without
window-valid mask     bytes to probe
Write commands        Free sets, clears and family writes, each naming one of
                      the 3 filters, with free hash indexes
Shadow read data      Free 33-bit words for both shadows of every segment, so
                      any word may fail its parity
Check results         Free failure flags for the copy and shadow checks
                      (source and cover tasks). In the visit tasks no check
                      that returns fails.
Scrub enable          Free, so the scrub may pause and resume in any cycle
===================== ==========================================================

The array harness drives ``dmsn_bloom.sv`` itself at the layout size, with
free probe inputs (valid, beat, window-valid mask, hashes and families), free
write commands and a free scrub enable. The run script cuts every RAM wrapper,
so each copy and shadow read returns free data. The idle read cycle, the copy
read, the shadow read and both check pipelines are then the array's own. The
checker takes the idle read cycle from the probe inputs as the interface
specification defines it, and not from the array, so an array that kept its
read ports from the scrub in such a cycle would fail the bound.

Both harnesses make the same two assumptions, and leave every other input
free in every cycle. The table gives them.

==================== ===========================================================
Assumption           Reason
==================== ===========================================================
Commands name one    The command engine writes only physical filters, and the
of the 3 filters     array checker asserts this as ``write_filter_legal``
No failing check     The visit bound is claimed only for passes without a
(visit tasks only)   failure, because a repair waits for the write path. This
                     is a scope and not a contract. A check that does not
                     return is unconstrained.
==================== ===========================================================

The harnesses do not assume the array's other guarantees, such as no beat
before the end of the reset sweep, legal opcodes or a command held until it
is taken, so they allow more behaviour than the array's neighbours produce.

Properties
----------

An idle cycle is a cycle in which the scrub is active, no probe reads the
filters and the write path makes a shadow scrub read. The checker keeps one
ghost counter per word of the idle cycles since the pointer last left it.
With every check passing, a word is visited at most 5 idle cycles after the
pointer reaches it. The first idle cycle reads the word in the copies and the
shadows, and the pointer moves one cycle after the later of the two checks
(four cycles after the read). A pass therefore takes at most ``5 WORDS``
idle cycles (20 with 4 words, 40 in the layout build and 640 in the large
and small builds), and every word is visited again within that many idle
cycles. The specification's figure of
``WORDS`` idle cycles is the least a pass can take, because the read stage
reads the pointer word in every idle cycle while its check is on the way.
The bound ends at the first failing check and at the first pause of the
scrub, because a paused scrub drops its visit, as in the array checker.

Two invariants make the bound inductive. A ghost counter holds the cost of
the pointer word, the idle cycles spent at it so far. The count invariant
states that a word ``d`` words behind the pointer has counted at most
``5 d`` idle cycles plus that cost, and that the cost is at most 5. The read
invariant ties the cost to the reads in flight. After one idle cycle at the
pointer word a copy read and a shadow read of it are in their pipelines, each
further idle cycle means they have moved one stage on, and a cost of four
means both checks have been taken. In the cycle after the pointer moves, it
has moved by one word and no check of the new word has been taken.

The table gives the properties.

=============================== ============================================== ============ =======================
Property                        Statement                                      Kind         Task
=============================== ============================================== ============ =======================
``bloom_scrub_visit``           No word waits more than ``5 WORDS`` idle       pdr,         ``scrub_visit``,
                                cycles since the pointer last left it, until   induction    ``scrub_visit_layout``,
                                a check fails or the scrub pauses                           ``scrub_visit_array``
``bloom_invariant_visit_count`` A word's count is at most 5 for each word      pdr,         as above
                                after it and before the pointer, plus the      induction
                                pointer word's cost, which is at most 5
``bloom_invariant_visit_reads`` The cost of the pointer word is matched by     pdr,         as above
                                its copy and shadow reads in flight or taken   induction
``bloom_write_source``          Every segment written by a set or repair takes induction    ``scrub_source``
                                its data from the newest forwarded write, else
                                from shadow A if A passes, else from shadow B,
                                and the word taken passes its parity check
``bloom_write_parity``          Every word written to the filter arrays has    induction    ``scrub_source``
                                even parity
``bloom_invariant_forward``     The words of the two writes in flight have     induction    ``scrub_source``
                                even parity
=============================== ============================================== ============ =======================

The table gives the visit tasks.

======================== ========= ===== ===============================================
Task                     Harness   Words Engine
======================== ========= ===== ===============================================
``scrub_visit``          Scrub     4     abc ``pdr``
``scrub_visit_layout``   Scrub     8     k-induction at depth 2 (Bitwuzla)
``scrub_visit_array``    Array     8     k-induction at depth 2 (Bitwuzla)
======================== ========= ===== ===============================================

The source properties close by k-induction at depth 4 without added
invariants, with 8 words a segment. Without the two visit invariants the
visit property still closes with ``pdr`` at 4 words, in 26 s. At 8 words
``pdr`` without them reached frame 82 on the former harness in 600 s without
a result, and ended with a proof in 559 s on the present one. With them
``pdr`` closes at 8 words in 42 s. The count invariant alone fails its
induction step.

Planted faults show that the terms are evaluated. A copy of the write unit
that takes shadow A whether or not it passes failed ``bloom_write_source`` at
step 10 in a bounded run. A copy of the checker with a bound of 4 idle cycles
a word failed ``bloom_scrub_visit`` at step 42 with 4 words, so the bound of 5
is needed. A copy of the scrub harness whose copy read ignores the
window-valid mask failed ``bloom_scrub_visit`` at step 28. Two copies of
``dmsn_bloom.sv``, one whose ``probe_any`` ignores the window-valid mask and
one whose copy check flag does, failed ``bloom_invariant_visit_reads`` in a bounded run of the
array task at step 10, while the unchanged array passed that run to step 24.

The Bloom array's scrub checker (``dmsn_bloom_scrub_checker``) carries
``bloom_scrub_visit``, with one idle count per word, and its write checker
(``dmsn_bloom_write_checker``, bound to the filter write path) carries
``bloom_write_source`` and ``bloom_write_parity``, as concurrent assertions in
every simulation of the array. Their idle cycle, failure scope and pause
scope are those of the proofs. The unit tests of the filter, the top-level
parity and scan tests and the lint of the three builds pass with them. The
checkers do not carry the two visit invariants.

The scrub reach task, with 4 words a segment, covers the end of the reset
sweep, a completed pass, a word whose counter reaches the bound of 20, a set
written and a set failed, a repair with and without a hard segment, a scrub
hard error, a set that takes a forwarded word, an idle cycle with a beat
that has no byte to probe, and a pass completed after a pause. Every cover
was reached, the sweep's end and the idle cycle with a beat in step 5, a
repair in step 12, a pass and a pass after a pause in step 24, and the bound
of 20 in step 25, so the bound is met. The array reach task covers an idle
cycle with a beat that has no byte to probe (step 9) and a pointer move
(step 14).

Record Cache Fills
==================

Harness
-------

The fill harness drives the whole record cache, so the allocation of fill
entries, the wait lists, the completion queue, the replay walk, the repair
queue and the scrub are the cache's own. The run script cuts every RAM
wrapper, so the data copies and the landing buffers return free words in
every cycle and any hit or scrub read may fail its parity check and send a
lookup to the repair queue. The tag store, the fill tables and the queues
are flops, and ``memory_map`` turns the tables that read as memories into
flops as well. The table gives the inputs.

================= ==============================================================
Input             Behaviour
================= ==============================================================
Lookups           Free valid bits and free lookups (entry, tag, position, class
                  and record) on both lanes in every cycle, with lane 1 valid
                  only beside lane 0
Invalidations     Free valid bit and record in every cycle
Request ready     Free on each channel in every cycle
Read beats        Free valid, ID, error and data on each channel in every
                  cycle. A beat names an ID in flight on its channel
                  (assumed), and the fourth beat of an ID carries last
                  (counted by the harness).
Scrub enable      Free
================= ==============================================================

The responder keeps no order, so beats of different IDs of one channel
interleave freely and any ID in flight may end first. Lookups and
invalidations need not be held until they are taken.

Properties
----------

An ID is in flight on channel ``c`` from the cycle in which channel ``c``'s
request port takes a request for it (valid and ready) until its last beat
returns on channel ``c``. The checker keeps this set as its ghost. The table
gives the properties.

======================== ============================================ ========= ===========
Property                 Statement                                    Kind      Task
======================== ============================================ ========= ===========
``cache_fill_channel``   A request on channel ``c`` carries a record  pdr       ``channel``
                         whose bit 0 is ``c``, so it reaches the
                         channel its record index gives
``cache_fill_id_reuse``  A request taken on channel ``c`` names an    induction ``reuse``
                         ID that is not in flight on channel ``c``
======================== ============================================ ========= ===========

The channel property closes with abc ``pdr`` alone. The reuse property
closes by k-induction at depth 2 (Bitwuzla) with four invariants, which sit
in the harness and are proved in the same task. Without them ``pdr`` reached
frame 13 of the reuse property in the 1,200 s limit without a result. The
table gives the invariants.

=============================== =================================================
Invariant                       Statement
=============================== =================================================
``cache_invariant_requests``    For each channel, the free count equals the
                                invalid entries. The request queue's pointers
                                are in step, and every valid entry not yet
                                issued is queued exactly once and no other
                                entry is. An entry is in flight exactly when
                                it is valid, issued, not returned and not in
                                the request register, and the register holds
                                a valid, issued entry that has not returned.
                                An ID not in flight has a beat count of zero.
                                A valid returned entry is issued, and a valid
                                entry whose replay started has returned.
``cache_invariant_completions`` The completion queue's pointers are in step,
                                and every valid returned entry whose replay has
                                not started is queued exactly once and no other
                                entry is.
``cache_invariant_walk``        The replay walk names a valid entry whose
                                replay started.
``cache_invariant_replay``      A replay in s1 names a valid entry whose replay
                                started, and a replay that releases its entry
                                is not of the entry being walked.
=============================== =================================================

Together they state that an entry is released only by the last replay of
its own walk, after its last beat. A released entry is therefore the only
kind that can be allocated and requested again, and its ID is no longer in
flight.

The cover task (``reach``) reached a request on channel 1 and requests on
both channels in one cycle in step 9, all 4 IDs of channel 0 in flight in
step 13, a last beat of another ID while ID 0 of channel 0 is in flight in
step 14, and ID 0 of channel 1 requested again after its last beat in step
18.

Planted faults in copies of the RTL show that both terms are evaluated.
The reuse faults ran as bounded runs of 24 steps without the invariants. A
fill table
that completes a fill at its first beat failed ``cache_fill_id_reuse`` in
step 15, and a cache whose lane 1 allocates on a shared channel with only
one entry free failed it in step 12. A cache whose allocation takes lane
0's channel for both lanes failed ``cache_fill_channel`` under ``pdr`` in
10 s.

Collector Policing
==================

Harness
-------

The policing harness drives the whole candidate collector of the layout
build, with its policer and dropped-hit counter, so the hit FIFO, the flop
copy of the policing fields, the level register, the 16 stored levels, the
skip at the load and the emit path are the collector's own. Beats, hit
vectors, failing marks and every policing field (mode, group, fresh start,
burst and refill) are free in every cycle, also within one packet, and the
tracker's ready is free. Two contracts are assumed: ingress sends a beat only
against a credit, and release frees only reorder slots that the collector
holds. The window bytes read back from the byte RAM are cut, because no
property looks at a key.

Properties
----------

The harness keeps two ghosts: the whole part of the head beat's level in the
first cycle after its load, with the candidates it has emitted since, and
whether the packet in flight has dropped a hit of a charged beat, at the end
of a beat or by a skip. The table gives the properties. Each is also written
as concurrent SVA, ``police_within_level`` in ``dmsn_police_checker`` and
``police_flag_on_drop`` in ``dmsn_collector_checker``.

======================= ============================================== ========= =========
Property                Statement                                      Kind      Task
======================= ============================================== ========= =========
``police_within_level`` A charged beat without the failing mark emits  pdr       ``level``
                        a candidate only while it has emitted fewer
                        than the whole part of its refilled level
``police_flag_on_drop`` The policed pulse of a packet carries the flag pdr       ``flag``
                        exactly when a charged beat of the packet
                        dropped a hit
======================= ============================================== ========= =========

Both close with abc ``pdr`` alone at the layout size (16-deep FIFO, 8 hits a
beat). The cover task (``reach``) reached a packet that takes the level of
the one before it in step 4, and a beat that spends its level to zero, a
skipped beat and a flagged packet in step 5. A planted fault in a copy of
the RTL made each property fail, so neither proof is empty.

Cache Parity Model
==================

The record cache's parity rules are checked in the Murphi model of the cache
pipeline (``model/cache_pipeline.m``, described in Damson-DPI Update Protocol
and Cache Models, section Cache Pipeline Model). The model follows the cache
RTL stage for stage, except that its scrub also reads while a repair entry
is queued and needs no cycle to load a new set's tags, where the RTL's scrub
waits. The model's scrub therefore takes cycles that the RTL's does not, and
never fewer. The table gives what it adds.

=================== ==========================================================
Part                Behaviour
=================== ==========================================================
Failures            A tag entry or one data copy of a valid line fails in the
                    cycle in which a read first meets it (a tag probe of the
                    set, a hit on lane ``p`` reading copy ``p``, or a scrub
                    read). ``FAULTS`` failing words may exist at once, and a
                    new failure waits until the last one has been repaired.
Tag check           Every probe of a set (lookup, replay, invalidation)
                    clears its failing ways, which neither hit nor count as
                    present at an install and are free for it
s2 check            A hit whose data word fails reaches s2, where its result
                    is discarded and a repair entry is queued. A retried
                    lookup that fails there again is answered with the error
                    flag and queues an entry without a retry.
Repair queue        Entries in order, each an invalidation of the record and,
                    for a lookup, its retry. The head's invalidation goes
                    ahead of a command invalidation, and its retry enters on
                    lane 0 once no command invalidation waits, the waiting
                    pool has room for it and its channel has more free fill
                    entries than it has lanes in s1. The retry may then
                    allocate past parked lookups, so it never parks.
                    Re-entries and new lookups wait while the queue holds an
                    entry.
Parity invalidation The command invalidation path (tags cleared, fills of the
                    record marked stale) without the done pulse
Scrub               A pointer over the ways of the set. In a cycle with no
                    operation for the tag stage a valid line is read (tag and
                    both copies), an invalid one is skipped. A tag failure
                    clears the way, a data failure queues an entry without a
                    retry. A hit on the pointer's line moves the pointer.
=================== ==========================================================

A scrub read that finds no failure changes no state and is left out of the
model. The properties added to those of the cache pipeline model are given
in the table.

=================================== =============================================
Property                            Check
=================================== =============================================
No result from a failed word        A result without the error flag never comes
                                    from a failing data word
Data equals DRAM                    Every result without the error flag carries
                                    the lookup's record, no older than the last
                                    invalidation's done before its acceptance
Retry after the invalidation        A retried lookup never reads the line whose
                                    failure sent it back
Retried lookup misses               A retried lookup never hits, so it is
                                    answered from a fill and retried once at most
Retry finds its entry               A retried lookup that neither hits nor merges
                                    always finds a free fill entry of its channel
Repair queue never overflows        At most ``REPAIRS`` (3) entries
A passing tag names its record      A valid way whose tag passes holds the data
                                    of the record its tag names
=================================== =============================================

The model follows the fill path of release 1.5 (section Two-Channel Model),
also with one channel. The one-channel runs have one fill entry and a wait
list of two, so that lookups park and re-enter. The parity configuration
(``cache_parity``) runs with one failing word at a time, two records, one
way, lane 0 only and two lookup identities. With liveness it did not end
within the five minutes a model may run, so the property that every lookup
and every invalidation completes is checked only by the runs without
failures. With ``FAULTS`` 0 the cycle rule has a single failure choice and
the scrub pointer is held, because a scrub read without a failure changes
nothing.

The table gives one run of each target with the verifier's default threads
on the shared 8-core machine, next to other jobs (load average 6 to 10).

========================== ============================== ========= ========
Target                     Configuration                  States    Time (s)
========================== ============================== ========= ========
``cache_pipeline``         ``FAULTS`` 0, with liveness    41,468    10
``cache_pipeline_ways2``   As above with 2 ways           59,859    16
``cache_parity``           Parity configuration           63,134    5
``cache_channels``         Two channels, records 0 and 1  453,797   78
                           written, no liveness
``cache_channels_live``    Two channels, record 0         88,666    50
                           written, with liveness
``cache_channels_pair``    Two channels of one record     145,916   50
                           each, both written, with
                           liveness
``cache_channels_stall``   As ``cache_channels_live``     177,332   85
                           with a stalled channel 0
========================== ============================== ========= ========

Two-Channel Model
-----------------

With ``CHANNELS`` 2 and three records the model holds records 0 and 2 on
channel 0 and record 1 on channel 1, all in the one set, so that two records
collide on channel 0 and each channel has a fill in flight. With two records
(``cache_channels_pair``) each channel holds one. Each channel has one fill
entry (fill ID 0) and a wait list of two, and the waiting pool holds three
entries for the three lookup identities. A fill entry keeps the record's
index within its channel, as the RTL's tag does, so a compare against the
other channel's table would match another record. The table gives the parts
of the fill path that the model steps cycle by cycle.

=================== ==========================================================
Part                Behaviour
=================== ==========================================================
Merge               In s1, against the lane's own channel's entries only.
                    An entry is mergeable while valid, not stale, not failed
                    and its replay not yet taken. Lane 1 joins lane 0's new
                    fill when both miss on one record.
Allocation          A miss with no merge takes a free entry of its channel
                    while that channel's wait list is empty, or always when
                    it re-enters from the wait list or is a retry. Lane 0
                    allocates first.
Wait list           Otherwise the lookup parks at the tail of its channel's
                    list. Both lanes may park in one cycle.
Cap                 A new pair is taken only while the pool has room for the
                    lanes in s1 and the new lanes, and each channel's list
                    count plus its lanes in s1 plus its new lanes is at most
                    the list size
Re-entry            The head re-enters on lane 0 while its channel has a free
                    entry that no re-entry or retry in s1 has claimed and no
                    repair entry is queued, in the s0 order replay, parity
                    invalidation, command invalidation, retry, re-entry, new
                    pair. The channels take turns.
Completion queue    Last beats of both channels, channel 0 first when both
                    arrive in one cycle. The single replay port takes its
                    head when no walk runs.
Install             In s1 one cycle after the replay is taken at s0, unless
                    the fill is stale or failed. The entry stays valid until
                    the last waiter's replay step.
Merge forwarding    A lookup that merges in s1 in the cycle the fill's replay
                    is taken is linked behind the waiters, and the walk
                    serves it
Stale forwarding    An invalidation in s1 in that cycle marks the fill
                    stale, and the install does not happen
Error response      Either channel's last beat may carry an error. Its
                    waiters are answered with the error flag, and the fill
                    takes no further merges.
DRAM data           A fill returns the record as it was at the allocation or
                    at the last beat
Stalled channel     In ``cache_channels_stall``, channel 0 may stop returning
                    beats at any cycle and never resume
=================== ==========================================================

The properties of the cache pipeline model hold in every run. The table gives
those added for the fill path.

======================================== =========================================
Property                                 Check
======================================== =========================================
Fill ID used once per channel            An entry is never allocated between its
                                         allocation and the last replay step of
                                         its fill
Lookups join their own channel           A lane never joins a fill of the other
                                         channel
Re-entry finds its entry                 A lookup that re-enters and neither hits
                                         nor merges always finds a free entry
Lists never overflow                     No lookup parks on a full wait list, and
                                         the completion queue never overflows
No waiter left behind                    A fill entry is freed only with an empty
                                         list
Each lookup in exactly one place         An outstanding lookup is in exactly one
                                         of the s1 and s2 lanes, a replay step, a
                                         fill list, a wait list or the repair
                                         queue, and an answered one in none
Every lookup completes                   From every state a state with no
                                         outstanding lookup and no pending
                                         invalidation is reachable
Other channel completes while one stalls With channel 0 stalled, a state with no
                                         outstanding lookup of channel 1 is
                                         reachable from every state
======================================== =========================================

The liveness properties are reachability from every state, so a channel may
delay its beats without bound but is not allowed to withhold them forever,
except in the stall run. A copy of the stall run whose property names the
lookups of channel 0 instead fails it after the full search (177,332
states, 111 s), so the property is evaluated. The model decides the
following points, which the microarchitecture does not state.

1. Re-entry is a level condition (a free entry not claimed by a re-entry in
   s1) rather than an event at the free. An event taken while replays hold s0
   would be lost.
2. A retry or a re-entry enters only when the pool has room for the lanes in
   s1 plus one. Parked lookups hold no pool entry and are not counted in the
   cap on the pool. With three entries and three identities the pool never
   limits, so this accounting is not checked.
3. The cap counts every lane in s1 on the channel, whatever its outcome.
4. A retry counts every lane of its channel in s1 against the free fill
   entries, whatever its outcome, and claims an entry against a re-entry
   as a re-entry does. A wait list therefore never holds a retried lookup.

The two-channel runs leave out failures, the individual R beats, the AR port
and its ring reads, the table bases and fill addresses, the landing buffer,
retired ways, and more than one fill entry per channel. The liveness of a
written record on each channel is checked with one record per channel
(``cache_channels_pair``). With three records, liveness is checked only
while record 0 alone is written, and record 2 is never written. The table
gives the larger runs and the bound each reached.

=============================== ============================================
Run                             Outcome
=============================== ============================================
Three records, records 0 and 1  The safety search ended with no error after
written, with liveness          453,797 states. The liveness check ended
                                with no error in 292 s in one run (load
                                average about 10) and was cut at five
                                minutes in another (load average 13), with
                                about 145,000 of its 453,797 states proved.
                                It is not a target.
Three records, all written, no  Cut at five minutes after more than 1.2
liveness                        million states, with about 48,000 still
                                queued (load average 13 to 17)
=============================== ============================================

Findings
--------

The model settled the following points.

1. With one repair entry per failure, whose invalidation passes just before
   its retry, a retried lookup always misses. Every fill of the record is
   stale after the invalidation and no lookup is accepted before the retry.
   The path in which a retried lookup fails again and is answered with the
   error flag cannot be reached from the ports. It can be reached only by a
   backdoor write of the tag between the invalidation and the retry.
2. The stale mark of a parity invalidation is not needed for the data, since
   a fill in flight holds the DRAM record unless a command invalidation has
   already marked it. It is what keeps a retried lookup from hitting a line
   installed by a fill that was in flight across the invalidation (switch
   ``NO_STALE_MARK``).
3. A lookup failure and a scrub failure of one line queue two entries, and
   each invalidation leaves the line invalid, in either order with a command
   invalidation.
4. The model takes the RTL's order, a parity invalidation ahead of a waiting
   command invalidation and a command invalidation ahead of a retry. The
   reverse order of the two invalidations is not checked.
5. Because a fill stays mergeable until its replay is taken, two installable
   fills of one record never exist at once. ``SKIP_PRESENT`` no longer ends
   in a counterexample (no error in 59,859 states, 17 s, two ways), and the
   set check before an install only guards against a change of this rule.
6. ``MERGE_COMPLETED`` is no longer a switch, because joining a returned fill
   is now the design. Its former counterexample is that of
   ``NO_MERGE_FORWARD``.
7. A new lookup that allocates while lookups are parked does not only break
   fairness. It takes the entry that the head has been sent to claim, and the
   re-entered lookup finds none (``ALLOCATE_PAST_PARKED``).
8. Walks of the replay port are contiguous, so after the cycle in which a
   fill's replay is taken no lookup or invalidation reaches s1 until the walk
   ends. The entry's life after install start matters only in that cycle.

Counterexamples
---------------

With every switch false each run finds no error. Each switch in the table
removes one rule and ends in the counterexample given. The parity switches
run with the parity configuration (``SCRUB_BUSY`` with two ways,
``RETRY_UNCOUNTED`` with three lookup identities), ``STALE_AT_S0`` with one
channel, and the fill path switches with two channels, record 0 written and
no liveness. In the run of the table above each ended within 1 s after 38 to
10,490 states. With several verifier threads the count at the
counterexample varies from run to run. The Tests column names the cocotb
cases (module.case) that meet each trace. The cache unit cases run in every
build (tests ``cache``, ``cache_layout`` and ``cache_large`` and their
parity forms), and the top-level parity cases in the small build.

======================== ============================== ================================= ==================================================
Switch                   Property violated              Trace                             Tests
======================== ============================== ================================= ==================================================
``RETRY_EARLY``          Retry after the invalidation   A line is installed, a hit fails  test_cache_parity.data_parity_retry,
                                                        in copy 0, and its retry enters   test_cache_parity.data_parity_retry_latency,
                                                        s1 before the repair              test_cache_parity.data_parity_burst,
                                                        invalidation and reads the line   test_parity_cache.data_flip_refetch,
                                                                                          test_parity_cache.lookup_meets_scrub_invalidation
``TAG_UNCHECKED``        Data equals DRAM               Record 0 is installed, its tag    test_cache_parity.tag_parity_on_lookup,
                                                        fails so that it names record 1,  test_cache_parity.tag_parity_other_way,
                                                        and a lookup of record 1 hits     test_cache_parity.tag_parity_both_lanes,
                                                        and receives record 0             test_parity_cache.tag_flip
``SCRUB_BUSY``           Data equals DRAM               Records 0 and 1 fill both ways,   test_cache_parity.scrub_lookup_visits,
                                                        and a scrub read in a lookup      test_parity_cache.neighbour_lookup_meets_scrub
                                                        cycle of record 0 takes the RAM
                                                        address, so the lane receives
                                                        record 1
``NO_STALE_MARK``        Retried lookup misses          Two hits of record 0 fail in      test_cache_parity.second_failure_across_retry_fill
                                                        copy 0 and queue two entries.
                                                        The first retry opens a fill,
                                                        the second invalidation passes
                                                        while it is in flight, the fill
                                                        installs and the second retry
                                                        hits it
``RETRY_UNCOUNTED``      Retry finds its entry          A hit of record 0 fails in copy   test_cache_parity.retry_with_wait_list_full
                                                        0 and the scrub reads the
                                                        failing line. A lookup of record
                                                        1 takes the only fill entry, and
                                                        the retry enters without waiting
                                                        for a free entry, misses and
                                                        finds none
``STALE_AT_S0``          No stale line                  The fill returns with data older  test_cache.invalidate_at_fill_return,
                                                        than a write, the invalidation    test_cache.invalidate_at_install_start
                                                        is in s1 while s0 takes the
                                                        replay, and the install uses the
                                                        stale bit read before it was set
``NO_MERGE_FORWARD``     No waiter left behind          Records 0 and 2 miss on channel   test_cache.lookup_at_install_start,
                                                        0, record 2 parks, a lookup of    test_cache.lookup_at_fill_return
                                                        record 0 merges in s1 as its
                                                        fill's replay is taken, and the
                                                        walk ends without it
``NO_STALE_AT_START``    No stale line                  Record 0's fill returns with the  test_cache.invalidate_at_install_start,
                                                        old data, record 0's              test_cache.invalidate_at_fill_return
                                                        invalidation is in s1 as the
                                                        replay is taken, the fill is not
                                                        marked and installs the old line
``FREE_AT_INSTALL``      Fill ID used once per channel  Both lanes miss on record 2 and   test_cache.lookup_at_install_start_full_table
                                                        open fill 0 of channel 0, and a
                                                        lookup of record 0 in s1 as its
                                                        replay is taken allocates the
                                                        released entry
``ALLOCATE_PAST_PARKED`` Re-entry finds its entry       A lookup of record 0 after its    test_cache.lookup_beside_reentry
                                                        invalidation parks behind the
                                                        stale fill, the replay frees the
                                                        entry, a new lookup of record 2
                                                        allocates it as the parked
                                                        lookup re-enters, and the
                                                        re-entry finds no entry
``SHARED_COMPARE``       Lookups join their own channel Both lanes open channel 0's fill  test_cache.same_index_on_both_channels
                                                        for record 0, and a lookup of
                                                        record 1 compares against it with
                                                        the same index and joins it
======================== ============================== ================================= ==================================================

The switches ``NO_STALE_AT_START`` and ``FREE_AT_INSTALL`` act only in the
cycle in which a replay is taken at s0. ``FREE_AT_INSTALL`` makes the
released entry visible to s1 in that cycle. An entry released one cycle
later was not run as a switch.

The rule that each switch from ``NO_STALE_MARK`` on removes was also taken
out of a copy of the cache RTL, and the unit cases of its row were run
against the copy in the layout build. The table gives the faults and what
the cases saw. Every case failed on its own checks except those of the
first ``SHARED_COMPARE`` fault, and the cache checker's assertions failed as
well where the table says so.

======================== ======================================== ========================================
Switch                   Fault in the RTL copy                    Result
======================== ======================================== ========================================
``NO_STALE_MARK``        A parity invalidation leaves the fills   The second retry hits the line of the
                         of its record unmarked                   first retry's fill and is answered with
                                                                  the error flag
``RETRY_UNCOUNTED``      A retry enters without waiting for a     The retry parks on the full wait list,
                         free fill entry of its channel           which overflows (checker as well)
``STALE_AT_S0``          The install reads the stale mark taken   The old line is installed and served
                         when s0 takes the replay                 (checker as well)
``NO_MERGE_FORWARD``     The walk is not extended for a merge at  The merged lookups are never answered
                         install start
``NO_STALE_AT_START``    An invalidation leaves the fill whose    The old line is installed and served
                         replay is taken in that cycle unmarked
``FREE_AT_INSTALL``      A fill entry is freed, and seen free in  Lookups are never answered (checker as
                         s1, in the cycle its replay is taken     well)
``ALLOCATE_PAST_PARKED`` A new lookup allocates while lookups of  New lookups allocate ahead of parked
                         its channel are parked                   ones, and a re-entry parks again
                                                                  (checker as well)
``SHARED_COMPARE``       A lane takes the matches of both         No failure
                         channels' fill tables
``SHARED_COMPARE``       As above, with fill entries compared on  Lookups are never answered
                         the record's index within its channel
======================== ======================================== ========================================

The RTL keeps the whole record in a fill entry, so a compare against the
other channel's table never matches and the first ``SHARED_COMPARE`` fault
changes nothing. The model's entry keeps only the index, as the second
fault does. A retry in the RTL and in the model waits for a free fill entry
of its channel and never parks, and ``RETRY_UNCOUNTED`` removes that wait in
both. The model's retry then finds no entry, and the RTL's retry parks, on
a full wait list in the test case.

The faults of ``STALE_AT_S0``, ``NO_STALE_AT_START`` and
``NO_MERGE_FORWARD`` were also planted on channel 1 alone. The install start
cases failed on each of them, and ``invalidate_at_fill_return`` and
``lookup_at_fill_return`` passed. The fill return cases take a new record at
every offset, so in a two-channel build the channels alternate and each
meets only half the offsets. The install start cases sweep every offset on
each channel and check that the meeting cycle was reached.

Split Equivalence
=================

The record cache, ingress and the register block were split into
submodules with their statements moved unchanged. Each split unit is proved
equal to its form before the split with the equivalence checker
(``make eqsplit-UNIT-BUILD``, or ``make eqsplit`` for all nine runs). The
reference is the unit's top module read from the last revision before the
split as one flat word-level design. The candidate is the working sources of
the same module, synthesized flat by the synthesis script, so the new
hierarchy is flattened on the candidate side. Synthesis names a flattened
register after its instance path, so the instance prefix of each new
submodule (for example ``u_arbiter``) is taken off the names of the
candidate's cells before the check. This is a rename alone, and it fails
where two names would meet. The registers are free (mode replace), so a pass
claims that every power-up state of the netlist acts as some state of the
reference. Only exit 0 is a pass.

The table gives the runs on the final sources. The size is that of the
synthesized unit, and the time is the checker's own, on 8 cores shared with
other runs.

======== ======= ======== ========= ============ ======== ========
Unit     Build   Cells    Registers Result       Exit     Time
======== ======= ======== ========= ============ ======== ========
cache    layout  45,384   12,397    equivalent   0        12 s
cache    small   52,063   9,814     equivalent   0        63 s
cache    large   195,472  36,341    undecided    2        1,384 s
ingress  layout  17,048   4,059     equivalent   0        7 s
ingress  small   22,249   3,942     equivalent   0        11 s
ingress  large   44,567   4,661     equivalent   0        27 s
regs     layout  37,406   12,136    equivalent   0        16 s
regs     small   37,706   12,081    equivalent   0        11 s
regs     large   38,074   12,150    equivalent   0        12 s
======== ======= ======== ========= ============ ======== ========

Each job was shown to fail on a fault. With one operator changed in a copy
of the split sources, the layout runs ended in a difference (exit 1): the
``irq`` term of the register block's interrupts, the release compare of the
ingress stage 4 outputs and the join term of a record cache lookup lane.
These three runs used the first form of the job, without the rename.

The first form of the job compared the netlist under its new register names.
It proved every unit at the layout and small sizes, in up to 6 minutes, and
ended undecided (exit 2) at the large size for ingress after 1,109 s and for
the record cache after 946 s, with no relation found between the registers.
The same job ended undecided after 1,083 s when the unsplit record cache was
compared with itself, so the large record cache is beyond this job at any
hierarchy. With the rename the large record cache again ended undecided,
after 1,384 s. A second change to the job, which compared it from one cycle
of reset with the synthesis stages as hints, used up the budget of 3,600 s
and ended undecided, because the checker could not read the stages at the
RAM wrapper's macro instances. That form was dropped. The large record cache
is therefore not proved equal to its unsplit form. Its layout and small
forms, which hold the same statements with other sizes, are proved, and the
large build's tests pass on the split sources (Damson-DPI Known Issues,
section Weaknesses).

The formatting of every SystemVerilog file with Verible's default style is
proved with the same job. The reference is read from revision
62f6fd9b2fab31cebcb9bb045a163c3192609570, the last before the formatting,
and the candidate is the formatted sources of revision 37025a0, in which
the register-file wrapper also holds a whole generate block in each
preprocessor branch. The formatting renames nothing, so no prefix is taken
off the names (``split_names.py`` accepts an empty list). Every run was made
on a checkout of that revision, beside other runs on the same 8 cores, as

::

  make eqsplit-UNIT-BUILD SPLIT_BASE=62f6fd9b2fab31cebcb9bb045a163c3192609570 \
    SPLIT_PREFIXES_UNIT= SYNTH_THREADS=3

with the unit's name in place of ``UNIT``. The large record cache ended
undecided, as it does against its unsplit form. The whole layout build (unit
``top_layout``, module ``dmsn_top_layout``) also ended undecided, with no
relation found between its registers, so every unit of the top was then
proved on its own at the layout and small sizes. The glue logic of
``dmsn_top.sv`` and the three build tops, the channel 1 read port
(``dmsn_axi_read`` with ``CHANNEL=1``, a parameter the job does not pass)
and the large form of every unit but ingress and the register block are
therefore not proved against the formatting. The table gives the runs. The
time is the checker's own.

================================== ======== ========= ============ ==== ==========
Make target                        Cells    Registers Result       Exit Time
================================== ======== ========= ============ ==== ==========
``make eqsplit-cache-layout``      45,384   12,397    equivalent   0    13 s
``make eqsplit-cache-small``       52,063   9,814     equivalent   0    111 s
``make eqsplit-cache-large``       195,472  36,341    undecided    2    913 s
``make eqsplit-ingress-layout``    17,048   4,059     equivalent   0    7 s
``make eqsplit-ingress-small``     22,249   3,942     equivalent   0    9 s
``make eqsplit-ingress-large``     44,567   4,661     equivalent   0    25 s
``make eqsplit-regs-layout``       37,406   12,136    equivalent   0    14 s
``make eqsplit-regs-small``        37,706   12,081    equivalent   0    15 s
``make eqsplit-regs-large``        38,074   12,150    equivalent   0    16 s
``make eqsplit-top_layout-layout`` 341,415  89,706    undecided    2    1,974 s
``make eqsplit-release-layout``    18,180   5,246     equivalent   0    8 s
``make eqsplit-release-small``     17,404   4,938     equivalent   0    8 s
``make eqsplit-axi_read-layout``   2,126    411       equivalent   0    1 s
``make eqsplit-axi_read-small``    2,145    417       equivalent   0    1 s
``make eqsplit-history-layout``    80,020   21,490    equivalent   0    21 s
``make eqsplit-history-small``     20,808   3,109     equivalent   0    19 s
``make eqsplit-tracker-layout``    23,276   5,914     equivalent   0    6 s
``make eqsplit-tracker-small``     48,528   5,625     equivalent   0    15 s
``make eqsplit-reassembly-layout`` 11,725   3,282     equivalent   0    3 s
``make eqsplit-reassembly-small``  20,700   4,278     equivalent   0    5 s
``make eqsplit-collector-layout``  19,008   5,021     equivalent   0    5 s
``make eqsplit-collector-small``   30,062   7,852     equivalent   0    12 s
``make eqsplit-bloom-layout``      62,058   13,433    equivalent   0    20 s
``make eqsplit-bloom-small``       110,483  14,285    equivalent   0    13 s
``make eqsplit-hash-layout``       9,783    1,158     equivalent   0    2 s
``make eqsplit-hash-small``        101,183  9,282     equivalent   0    8 s
``make eqsplit-window-layout``     628      166       equivalent   0    under 1 s
``make eqsplit-window-small``      1,924    476       equivalent   0    under 1 s
``make eqsplit-compare-layout``    17,320   4,672     equivalent   0    2 s
``make eqsplit-compare-small``     17,443   4,692     equivalent   0    2 s
``make eqsplit-command-layout``    16,605   3,922     equivalent   0    18 s
``make eqsplit-command-small``     38,298   7,488     equivalent   0    57 s
================================== ======== ========= ============ ==== ==========

The job still finds a fault on the formatted sources. With ``&&`` changed to
``||`` in the rate match's ``lower_hit``, a statement that the formatter
wrapped, in a copy of the candidate sources, ``make eqsplit-ingress-layout``
ended in a difference (exit 1) after 53 s and named
``u_rate_match.lower_hit`` as the suspect.

Running
=======

``make formal`` runs every task as a job of its own, ``JOBS`` at a time, and
prints one line per task with its result and run time in seconds. It fails
unless every task ends in PASS. A task that times out (1,200 s, and 1,500 s
for the scrub cover task), errors, finds a counterexample or ends undecided
fails. The work folders, logs and any
counterexample trace (``engine_0/trace.vcd``, or ``trace_induct.vcd`` for a
failed induction step) are left in ``build/formal``. The reassembly tasks
write their traces by simulating the Yosys witness (``vcd_sim``), and the
reassembly cover task keeps only the witness files (``engine_0/trace*.yw``),
because reading the RAM contents of a 45-cycle trace back from the solver
made the task time out. The table gives the times of one run of ``make
formal JOBS=3`` on an 8-core machine shared with other jobs (load average
from 8 to 11). The whole target took 435 s of wall time. With ``JOBS=8``
every task runs at once, so the longest task, the reassembly cover run, sets
the wall time. No run with ``JOBS=8`` was made.

============================ ============ ====== ========
Task                         Kind         Result Time (s)
============================ ============ ====== ========
``tracker_ownership``        induction    pass         48
``tracker_lookups``          induction    pass         73
``tracker_matches``          induction    pass         56
``tracker_progress``         bmc, 24      pass         12
``tracker_progress_reach``   cover, 16    pass          8
``tracker_reach``            cover, 16    pass        211
``release_slots``            induction    pass         23
``release_reports``          induction    pass         18
``release_beats``            induction    pass         63
``release_report_slot``      pdr          pass         13
``release_capture_order``    pdr          pass         14
``release_progress``         bmc, 24      pass         25
``release_progress_reach``   cover, 20    pass         38
``release_reach``            cover, 20    pass         94
``reassembly_ownership``     bmc, 24      pass        120
``reassembly_counts``        bmc, 24      pass         59
``reassembly_order``         bmc, 22      pass         68
``reassembly_reserve``       bmc, 30      pass         98
``reassembly_reach``         cover, 48    pass        239
``bloom_scrub_visit``        pdr          pass          5
``bloom_scrub_visit_layout`` induction    pass          2
``bloom_scrub_visit_array``  induction    pass          5
``bloom_scrub_source``       induction    pass          9
``bloom_scrub_reach``        cover, 28    pass         64
``bloom_scrub_reach_array``  cover, 20    pass         18
``cache_fills_channel``      pdr          pass         47
``cache_fills_reuse``        induction    pass         32
``cache_fills_reach``        cover, 40    pass         48
============================ ============ ====== ========

The scrub tasks were timed in two runs of their own targets side by side,
one for ``bloom_scrub_reach`` and one for the other five, each with
``JOBS=1``. The cache fill tasks were timed in one run of their own three
targets, two at a time, on the shared machine (load average about 5).
Neither is part of the 435 s above. The cache fill tasks map the cache's
memories to flops, because before that the cover task spent over two
minutes writing each trace and neared its limit.

Simulation
==========

Each checker file ends in a ``bind`` of its checker into its unit, compiled
when ``FORMAL`` is not defined. The properties then run as concurrent
assertions in any test whose design contains the unit, at any build size. To
add them to a simulator run, append the checker files to the test's file list
after the unit's own checkers, or pass them after the file list to
``tools/run_cocotb.sh``.

::

  ../../../formal/dmsn_tracker_formal.sv
  ../../../formal/dmsn_release_formal.sv
  ../../../formal/dmsn_cache_fills_formal.sv

The progress properties take their bounds from checker parameters
(``PROGRESS_BOUND`` for the tracker, ``RETIRE_BOUND`` and ``REPORT_BOUND``
for release), which default to 4,096 cycles, because in simulation the
neighbours are the real cache and the DRAM model. The table gives the runs
made with the checkers bound. A result counts as a pass only when every test
passed and the log holds no assertion failure, because the tracker tests do
not fail on the simulator's assertion messages.

=========================== ======= ============ ======================
Test                        Build   Checkers     Result
=========================== ======= ============ ======================
``tracker`` (9 tests)       small   tracker      pass
``release`` (8 tests)       small   release      pass
``release_large`` (8 tests) large   release      pass
``top_scan`` (10 tests)     small   both         pass
=========================== ======= ============ ======================

The fill checker adds ``cache_fill_return_outstanding`` in simulation: every
read beat names an ID in flight on its channel. In the proofs this is the
responder's assumption, and in simulation it checks the AXI read port and
the DRAM model. The table gives the runs made with the fill checker bound.

=================================== ======= ========================================
Test                                Build   Result
=================================== ======= ========================================
``cache_layout`` (17 tests)         layout  pass
``cache_parity_layout`` (17 tests)  layout  pass
``cache_large`` (17 tests)          large   pass
``cache_parity_large`` (17 tests)   large   pass
``top_random_large`` (3 tests)      large   pass
``top_channels_large`` (10 tests)   large   pass
=================================== ======= ========================================

A copy of the fill checker whose channel term expects the other channel
logged 1,344 assertion failures in ``cache_layout``, so the bound checker is
evaluated.

A copy of each checker with its write-once term made false was run the same
way. The release copy failed all 8 release tests, and the tracker copy logged
assertion failures in the tracker tests, which shows that the bound checkers
are evaluated. A copy of the release checker with its fetch invariant made
false failed all 8 release tests, so the invariants are evaluated as well.
The tracker invariants and the harness invariants of release exist only in
the proofs.

The reassembly checker is not bound into the unit and has no concurrent
form. Each of its terms repeats a term of the unit's own bound checkers,
``rtl/checkers/dmsn_reassembly_checker.sv`` (lines and descriptors taken and
given once, the free list totals, the segment order within an entry, every
segment of an entry released, beats only from a releasing entry and joins
with room) and the free list checker beside it, which already run in every
test whose design contains the buffer. The simulation side of these rules is
left to those checkers.

Limits
======

The progress properties are bounded, and their bounds are not worst-case
latencies. Their depth of 24 cycles does not cover the longest life of a
slot or of an entry. It covers the life of slots accepted in the first few
cycles after reset with the neighbour timing of the progress harnesses, but
not a slot accepted while all 8 tracker entries and all 16 reorder slots
are in use. At the layout size a slot issued in cycle 1 is written no
earlier than cycle 2 and retires no earlier than cycle 4, and its credit
returns in cycle 5, so the 17th slot, the first to reuse a reorder slot, is
issued no earlier than cycle 17 and the release run reaches a reused slot
only in its last cycles.

Each progress property was also run with abc ``pdr`` in a task of its own on
the progress harness, with no invariants added. None of the runs ended. The
tracker run reached frame 23 and the retire run frame 19 in 6 minutes, and
the report run reached frame 28 in 7 minutes, without a proof or a
counterexample, and the runs were stopped there. Such runs are far longer
than a task of ``make formal`` may take.

The release progress harness only narrows the contracts of the release
harness, so every release invariant and safety property holds in it and can
be taken as an assumption. With all of them assumed, k-induction at depth 26
(Bitwuzla) still failed in its induction step for both release progress
properties after about 5 minutes each, and ``pdr`` on the retire property
reached only frame 9 in 5 minutes. The failing induction traces were not
examined further. The tracker progress harness drops the contract that
lookups of an entry wait in the cache while it holds 6, so the tracker
invariants, which are proved under that contract, cannot be assumed there.

A proof by k-induction needs invariants that tie each waiting counter to the
unit's state. For the tracker these name the stage, queue or entry that
holds the watched slot and the answers and frees owed by the fixed-latency
neighbours. For release they name the fetch pointer, the prefetch queue, the
report slots waiting for egress and the state of egress and the output
queue. These invariants have not been written, so it is not known whether
the bounds of 20, 16 and 24 cycles hold beyond 24 cycles from reset.

The invariants read the context RAM, the slot RAM, the queues and the
pipelines by hierarchical name, and the copies of the queue, slot and beat
layouts in the harnesses and the release checker must follow any change to
those structures. A change to the RTL that breaks such a name stops the
elaboration of the proof, which fails the run, while a change to a layout
that keeps its width shows only as a failed proof.

The reassembly properties are bounded, and nothing is claimed beyond their
depths (24 cycles for ownership and counts, 22 for order, 30 for reserve).
The time per cycle grows steeply past about 20 cycles in every task (the
order task took 51 s to check cycle 21 and 132 s to reach cycle 23), which
sets the depths. Within the bounds the returned lists only fill, and the
take terms never see a reused line or descriptor. A join or refuse-join with
fewer than 32 lines free needs more than 16 lines held, so
``reassembly_join_room`` is checked only with ample room.

A deeper bounded run cannot close this gap, whatever the harness allows.
The cover task first takes a returned descriptor in cycle 45, at the ninth
hold. A returned line is first taken by the 65th line opened, and a line
opens only at a stored beat that starts a line, so one-beat segments open
lines fastest. At most 8 descriptors are in use, so at least 57 segments
have been read out before the 65th hold, and every released beat is taken
at S0 before the next port first beat is accepted. At least 121 last beats
(64 port and 57 released) therefore pass S0 first, each followed by a
withhold of two cycles, and the first reused line opens no earlier than
cycle 360. Shorter segments or a short ``HOLD_LIMIT`` do not change this
figure, and the layout build fixes the 64 lines.

A proof by k-induction was tried with invariants in a copy of the harness,
in seven groups. The table lists them.

===================== ============================================================
Group                 Statement
===================== ============================================================
Ingress model         First and last flags along S1 to S4, the withhold after a
                      last beat, the decision wait of a found first beat, and the
                      open segment against the model's divert flag
Segment               The reservation of the open segment, its byte count against
                      its line count and beat index, and its first and newest line
Episode               Lines and descriptors of holding entries are at most 48 and
                      7, and at most one join or refuse-join is taken while a
                      release is pending
Free lists            In each list the never-used range, the returned queue
                      without repeats, the head and the owned indexes make up
                      every index once, and the counts agree
Reader                Every output beat, the landing beat, the walk, the segment
                      queue and the fetch hold the next segments of the entry in
                      list order, and only descriptors from the walk on are owned
Lines                 Every owned line has one segment and place, links to the
                      next place, and lies within its segment's length
Descriptors           Every valid entry's list runs from its first to its last
                      descriptor along the links, with its count of segments
===================== ============================================================

Each group was checked in a task of its own, with the other groups assumed
in the cycle before the step. With Bitwuzla, the induction step of all
groups in one task and that of the reader group were still running when the
limit of 600 s was reached, and so was that of the lines group run without
the solver's check of the assumptions. The lines group with Yices and the
reader group with only the lines and descriptor groups assumed were stopped
after 6 and 5 minutes without a result. The ingress group with no other
group assumed gave a counterexample to induction within about a minute, so
the time goes into the assumed state, which places 64 lines across the free
list, the line links and the descriptor lists. Asserted from reset in a
bounded run, all groups held through cycle 16, which took about 13 minutes.
The invariants are not part of ``make formal``.

A second form stated the free line list and line link invariants for one
free line and one free pair of lines, held in flops without reset, and took
them in the cycle before the step at the lines the step touches (the head,
the line taken, the walk line, the next line and the first and newest line
of the open segment). With Bitwuzla the induction steps of the free list,
lines, reader and descriptor groups then passed in 197, 76, 135 and 219 s,
but the ingress group failed in its episode term after 299 s, because the
count of lines held by holding entries still ranges over all 64 lines. The
property tasks were not run to an end on this form, so it is not part of
``make formal`` and every reassembly property stays bounded.

The scrub visit bound is proved with 4 and 8 words a segment, and only for
passes in which every check passes and the scrub is not paused. Repairs,
clears that hold a repair and the settle wait after a repair add cycles that
depend on the write path, so no bound is claimed for a pass that meets a
failure. A pause drops the visit in progress, so no bound is claimed after
the first pause either. The 128 words of the large and small builds are not
run. The scrub harness copies the Bloom array's read pipelines, and a change
to their latencies in ``dmsn_bloom.sv`` must be copied into it. The array
task checks the bound on the array's own pipelines, but with free RAM read
data, so the RAM contents, the probe results and the probe failure count
are not part of the proof.

The fill properties are proved on the layout build only, with 2 channels of
4 fills, and the 64 fills a channel of the large build are not run. They
are stated at the cache's request and return ports, so the AXI read port
behind them is not part of the proof: its round robin with the ring reads,
the record address it forms from the base and ``r >> 1``, and its AXI IDs
on the bus. The proofs claim nothing about progress, so a fill that is
never requested or a lookup that is never answered passes them. The
responder returns exactly four beats for every ID, and a DRAM that returns
an ID not in flight is left to the simulation term. The invariants read the
fill tables, both request queues, the completion queue, the replay walk and
stage s1 by hierarchical name, so a rename there stops the elaboration and
fails the run.

The cache parity model leaves out the following.

1. Liveness with failures, more than one failing word at a time, lane 1 and
   more than two lookup identities in the parity configuration.
2. A failure of a word that no read meets, the valid bit read as clear after
   a tag flip, and two flipped bits in one word.
3. The scrub's pass count, the counters, the parity log and the interrupt
   causes.
4. The reset sweep and a scrub enable that changes during a pass.

The reassembly harness leaves out the hold window, the sequence compare and
the flow lookup. Any segment may be held, joined, refused or scanned within
the contract, and a request may name an entry of another flow, so the runs
cover more behaviour than ingress produces. The S2 mark that opens the
decision wait is free, and only marked segments may append, refuse-join or
request a release.
