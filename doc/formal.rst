==================================
Damson-DPI Formal Verification
==================================

.. sectnum::

The ordering rules of the verification tracker and of report and release are
checked with SymbiYosys on the layout build. Each unit is placed in a harness
that drives its inputs from free variables and constrains them, with
``assume``, to the contracts of its neighbours in the architecture document
(section "Unit Interfaces"). A checker module keeps ghost state (shadow slot
and entry tables, counters and the reports to expect) built from the unit's
ports and a few internal signals, and states every property as one Boolean
term. Under ``FORMAL`` the terms are checked with immediate assertions.
Otherwise the same terms are checked with concurrent assertions, and the
checker is bound into the unit for simulation.

Files
=====

The table lists the files.

=================================== ==================================================
File                                Contents
=================================== ==================================================
``formal/dmsn_tracker_formal.sv``   Tracker checker, its ghost state and bind
``formal/dmsn_tracker_harness.sv``  Tracker harness and neighbour contracts
``formal/dmsn_tracker.sby``         Tracker runs, one property per task
``formal/dmsn_release_formal.sv``   Release checker, its ghost state and bind
``formal/dmsn_release_harness.sv``  Release harness and neighbour contracts
``formal/dmsn_release.sby``         Release runs, one property per task
``formal/Makefile``                 Runs every task and prints the results
=================================== ==================================================

The sources are read with ``read_slang`` and ``DMSN_BUILD_LAYOUT``, so every
size is the layout figure (``TRACKER_ENTRIES`` 8, ``REORDER_ENTRIES`` 16,
``TAGS`` 16, 4 slots a bucket row, 4-byte beats). The RAM wrappers are their
flop models. The tracker sources are ``dmsn_tracker.sv`` and
``dmsn_tracker_entries.sv``, and the release sources are ``dmsn_release.sv``,
``dmsn_reorder.sv`` and ``dmsn_egress.sv``.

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

Properties
==========

Every property is checked in a task of its own. A property marked "proved"
holds in every reachable state (abc ``pdr``). A property marked "bounded"
holds in every trace of the stated number of cycles from reset (abc ``bmc3``
for safety, Bitwuzla through ``smtbmc`` for release progress), and nothing is
claimed beyond it. The run times are wall-clock times of the last
``make formal`` on an 8-core machine whose load average stood near 25 from
other jobs. The whole target took 10 minutes.

Tracker
-------

The table gives the tracker properties.

========================= ============================================== =========== ====== ========
Property                  Statement                                      Kind, depth Result Time (s)
========================= ============================================== =========== ====== ========
``tracker_write_once``    A reorder write names a slot that was accepted bounded, 17 pass   163
                          and not yet written, so no slot is written
                          twice or without a candidate
``tracker_write_fields``  A reorder write carries the mark, last flag    bounded, 18 pass   168
                          and tag of the candidate accepted into its
                          slot
``tracker_entry_write``   The write of a slot that took an entry names   bounded, 14 pass   148
                          that entry, follows the answer to its last
                          lookup and counts every match, saturated at
                          17. A slot without an entry writes no match
``tracker_allocate_free`` An entry is allocated only while no slot holds bounded, 16 pass   121
                          it, to an accepted slot that holds none
``tracker_update_owned``  An extension row updates only a held entry     bounded, 15 pass   109
``tracker_lookup_owned``  A lookup names a held entry and carries the    bounded, 14 pass   168
                          tag of the slot that holds it
``tracker_progress``      An accepted slot is written within 20 cycles   bounded, 24 pass   31
                          (progress harness)
========================= ============================================== =========== ====== ========

Release
-------

The table gives the release properties. Both progress properties are checked
in one task.

=========================== ============================================== =========== ====== ========
Property                    Statement                                      Kind, depth Result Time (s)
=========================== ============================================== =========== ====== ========
``release_write_once``      A reorder write names a slot that holds no     bounded, 20 pass   53
                            write still to retire
``release_retire_order``    Slots retire one at a time in slot order, each bounded, 18 pass   276
                            after its write
``release_report_order``    The report handed to egress is that of the     bounded, 15 pass   193
                            next packet, with the kept matches of its
                            slots (none for a bare mark) summed and capped
                            at 16, and overflow set exactly when more
                            existed
``release_report_slot``     A report slot waiting for egress is never      proved      pass   372
                            written
``release_drain_owned``     A drain names the entry of the head slot,      bounded, 17 pass   158
                            written with more than two matches, and a pair
                            from 1 to its last kept pair
``release_free_once``       An entry is freed once, after its slot retired bounded, 18 pass   158
                            with more than two matches
``release_capture_order``   Egress takes packets from the packet table in  proved      pass   57
                            tag order
``release_report_packet``   Egress pairs each report with the packet of    bounded, 16 pass   84
                            the same tag
``release_beat_order``      Every output beat carries the sequence field   bounded, 19 pass   99
                            of the oldest unsent packet, payload never
                            follows a report beat, and tlast is set only
                            on report beats
``release_retire_progress`` A written slot at the head retires within 16   bounded, 24 pass   259
                            cycles (progress harness)
``release_report_progress`` While a report is owed, a packet ends on the   bounded, 24 pass   259
                            output within 24 cycles (progress harness)
=========================== ============================================== =========== ====== ========

Reachability
------------

A cover task per unit shows that the bounded runs reach the behaviour they
check. The table gives the cover statements, which sit in the harnesses.

=============================== ========================================== =========
Cover                           Event                                      Unit
=============================== ========================================== =========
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
=============================== ========================================== =========

Every cover statement was reached, within 16 cycles for the tracker
(233 s) and 20 cycles for release (252 s).

Running
=======

``make formal`` runs every task and prints one line per task with its result
and run time in seconds. It fails unless every task ends in PASS. A task that
times out (600 s), errors or finds a counterexample fails. The work folders,
logs and any counterexample trace (``engine_0/trace.vcd``) are left in
``build/formal``.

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
``top_scan`` (10 tests)     small   both         pass
=========================== ======= ============ ======================

A copy of each checker with its write-once term made false was run the same
way. The release copy failed all 8 release tests, and the tracker copy logged
assertion failures in the tracker tests, which shows that the bound checkers
are evaluated.

Limits
======

Most properties are bounded, because neither induction nor ``pdr`` closed on
the full units within the run-time limit. A depth of 14 to 20 cycles from
reset covers the first few candidates from acceptance to reorder write, and
the first slots from write to the output, but not a full reorder buffer or
every tracker entry in use. The progress bounds hold only in traces of the stated depth with the
neighbour timing of the progress harnesses, and are not worst-case latencies.
