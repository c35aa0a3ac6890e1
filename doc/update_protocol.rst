==============================================
Damson-DPI Update Protocol and Cache Models
==============================================

.. sectnum::

Two Murphi models check the record update protocol and the record cache
pipeline. They were written and checked with rumur before the cache RTL, and
the RTL follows the pipeline model stage for stage. The update protocol model
treats every agent as a process that exchanges messages. The cache pipeline
model steps the cache one clock cycle per rule, with its tables and only the
stalls and bypasses that the RTL has. Both run at the smallest size at which
requests collide, and every field that a state does not use is undefined so
that idle states do not multiply.

Running the Models
==================

``make model`` generates each verifier with rumur, compiles it with
``cc -O2 -mcx16`` and runs it in ``build/model``. A model passes when it
reports no error within five minutes. ``make -C model switches`` runs each
design switch of section 6 and passes only when every one of them ends in a
counterexample. The models are not part of CI.

The table gives the checked configurations and their run times in one
``make model`` run on an eight-core build machine.

======================== ============================ ============ ==========
Model                    Configuration                States       Run time
======================== ============================ ============ ==========
``update_protocol.m``    2 records, 2 walkers,        5,222,985    134 s
                         2 fills, ring of 2,
                         generations up to 6
``cache_pipeline.m``     2 records, 1 set of 1 way,   79,358       25 s
                         2 fills, 3 waiting entries,
                         3 lookup identities
``cache_pipeline.m``     As above with 2 ways         146,459      51 s
======================== ============================ ============ ==========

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
invalidation, lookup pair. Stage s1 carries out exactly that operation, so a
lookup, an invalidation and an install never meet in one cycle. The table
gives the work of each stage in the model and in the RTL.

====== ===================================================================
Stage  Work
====== ===================================================================
s0     Arbitration. A replay step takes the slot whenever the replay
       engine has a returned fill or is walking a list. An invalidation
       takes it next. A lookup pair is accepted only when the fill table
       and the waiting entries can absorb a miss of every lane in s1 and
       of every new lane.
s1     Tag compare on both lanes. A hit reads the data RAM. A miss joins
       a fill that is open, not stale and not returned, or allocates a
       new fill, and appends a waiting entry to that fill's list. An
       invalidation clears the line and marks every fill of the record
       stale. A replay step answers one waiting lookup from the landing
       buffer and, on the first step of a fill that is neither stale nor
       failed, installs the line unless the record is already in the set.
s2     Data RAM output and landing data registered
Output Lanes registered onto ``cache_compare_lane``
====== ===================================================================

In the RTL a hit appears on ``cache_compare_lane`` three cycles after the
cycle in which its lookup is accepted, and both lanes of a candidate that hit
appear together. The fill table holds ``FILLS`` entries, one per AXI ID and
landing slot, and the waiting lists share ``2 FILLS`` entries. Returned fills
are replayed lowest index first, one waiting lookup per cycle on lane 0.

The model keeps each waiting list as an ordered queue, and the RTL keeps it as
a linked list with head and tail pointers. AR issue and the R beats are
abstracted to one request and one return event per fill. DRAM may return the
data it held at the request or at the return.

Properties
----------

The table lists what the model checks.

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
Tables never overflow                 A miss always finds a fill entry and a
                                      waiting entry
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
4. A lookup joins only a fill that has not returned. A lookup that misses after
   the return starts a second fill for the record.
5. An install first compares the record against the set and installs nothing
   when a second fill for the record has already installed it.
6. Lookups are held back while a replay is pending. Replays and hits then
   never compete for the output, which has no backpressure.
7. Lookup ready is computed from the free-entry counters, the lanes in s1 and
   the lanes offered, so a miss in s1 always finds a fill entry and a waiting
   entry without a stall.

Not Modelled
============

The models leave out the following.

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

=================== ================================ ========================================= ===========================
Switch              Property violated                Trace                                     Directed test
=================== ================================ ========================================= ===========================
``INVALIDATE``      No stale line (update protocol)  A line is cached, the host writes         ``invalidate_cached_line``
false                                                delete_gen and posts DELETE, the engine
                                                     commits without invalidating, and the
                                                     old line stays valid
``INSTALL_STALE``   No stale line (update protocol)  A fill reads DRAM, the host writes        ``invalidate_racing_fill``
true                                                 delete_gen, the invalidation marks the
                                                     fill stale and completes, and the fill
                                                     returns and installs the old record
``MERGE_COMPLETED`` No lost answer (liveness)        A lookup accepted while its fill's last   ``lookup_at_fill_return``
true                                                 beat arrives joins the returned fill in
                                                     s1 as the replay walk starts from the
                                                     list without it, and is never answered
``SKIP_PRESENT``    One way per record (2 ways)      A lookup misses after fill A returned     ``lookup_at_fill_return``
true                                                 and starts fill B, A installs, and B
                                                     installs the record into a second way
``STALE_AT_S0``     No stale line (cache pipeline)   The fill returns, the invalidation is in  ``invalidate_at_fill_return``
true                                                 s1 while s0 picks the fill for replay,
                                                     and the install in the next cycle uses
                                                     the stale mark read before it was set
=================== ================================ ========================================= ===========================

``invalidate_at_fill_return`` and ``lookup_at_fill_return`` offer the
invalidation or the lookup on each cycle from six before to nine after the
cycle in which the fill's last beat reaches the cache, so the traces above
are met at their exact cycle.
