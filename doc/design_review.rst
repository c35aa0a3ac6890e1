======================
Design Review Record
======================

.. sectnum::

The architecture was reviewed before design work by reviewers who had taken
no part in it and worked from the requirements and the plan alone. They
worked concrete cases through the plan and recomputed its budgets. A second
review of the plan followed with four more cases. Every case found is listed
below with its severity, the fix now in the design, and the test or run that
covers it.

Findings
========

The table lists every finding.

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-1   Signature "ZHELLOWORLD" and a segment that   serious  Each packet records its carried bytes, and     top_scan no_carry_reach and
       starts "HELLOWORLD" with no carry. The                the comparator rejects a match that starts     short_carry_reach, compare
       comparator read the byte before the                   before them
       segment from whatever the history ring
       held and reported a false match. The same
       with a 5-byte carry and a 10-byte signature
DR-2   Three records with one folded key were       serious  On-chip bucket table of 16 fingerprinted       tracker unit test, latency
       read one DRAM round after another, and                slots read in parallel, entries freed on       miss figure (top_figures)
       in-order retirement let a four-record walk            completion, reorder buffer in release
       hold 155 of 128 tracker entries
DR-3   Class-16 "...HTTP/1.1" and class-8           serious  The class enters the bucket hash, and the      top_scan nested_classes
       "HTTP/1.1" share a bucket, so candidates              comparator skips a record of another class
       of both classes match both records and                without error
       each is reported twice
DR-4   Back-to-back packets whose candidates all    serious  Ingress withholds input cycles for the         top_figures latency_hit
       hit send more beats out than in, and the              report beats (see DR-18)
       backlog breaks the 48-cycle latency after
       about 16 packets
DR-5   A stream packet's first beat opens the tail  serious  Ingress reserves two lines at a first beat     ingress unit test, history
       line and a payload line, but only one free            and counts lines reserved by accepted beats    held full
       line was checked, so a live line could be             not yet written
       overwritten
DR-6   Payload of "a" with case-sensitive "aa" and  serious  Case-sensitive slots hold the exact            top_figures adversarial and
       case-insensitive "AA": each candidate needs           fingerprint, and two record lanes share one    top_figures_large
       two records, so one lane retires 0.5                  history window
       candidates a cycle
DR-7   The host starts the ring right after reset,  serious  The command engine starts only after the       top_reset ring_after_reset
       an ADD links a bucket that the                        sweep, and register writes made during it
       initialization sweep then clears                      are stored
DR-8   CUR_GEN reaches all ones, every live record  serious  64-bit generations, and all ones is refused    top_command
       then fails ``g < delete_gen`` and no later            as a commit                                    refused_generation
       commit is accepted
DR-9   A 9,216-byte packet in a build whose         serious  The largest packet is checked against the      top_errors oversize_packet
       history is smaller waits for lines that               history size at elaboration, and a longer
       only its own report frees, and the block              packet is cut with the oversize flag
       hangs
DR-10  The line-rate budget counted only false      serious  Fingerprinted slots resolve false              top_figures line_rate,
       candidates, while 2,048 two-byte keys                 candidates on chip, and the line-rate          top_line_rate_large
       truly match 3.9% of positions and a long-             workload is defined with few short keys
       class-heavy mix raises false candidates
DR-11  Occupancy was budgeted from the mean walk,   serious  Entries free on completion, and the buffers    top_figures
       not the slowest                                       are sized for 400-cycle DRAM delay             line_rate_out_of_order
DR-12  Output is in order, so a packet behind one   serious  The 48-cycle figure is measured with every     top_figures latency_hit and
       waiting on DRAM cannot leave within 48                record in the cache, the DRAM figure covers    latency_miss
       cycles                                                packets behind a miss
DR-13  Filter RAM count ignored that two read       serious  2,376 macros of 64 x 64 in the large build     bloom_macros and
       ports need two 1R1W macros                            and 648 in the small, 2,448 and 720 of 128 x   bloom_macros_large, and
                                                             64 with parity and the second shadow
                                                                                                            the macro count of
                                                                                                            ``make synth``
DR-14  The update order was stated twice (filter    minor    Filter bits are set only after the record      command checker assertion
       bits then record, and bits only after the             is linked                                      in the command unit test
       link)
DR-15  12,000 of 16,384 signatures are 16 bytes or  serious  A signature may take any class no longer       top_figures
       longer. With one fixed class per length               than itself and software picks the least       line_rate_long_signatures,
       they all land in class 16, kn/m reaches               loaded one                                     top_line_rate_long_large
       2.93, the false-positive rate 0.64, and
       input falls to about 5% of line rate
DR-16  ADD of a class-8 signature right after a     serious  SWAP completes only when ingress uses the      command unit test,
       SWAP of class 8, during a 9,216-byte                  new map and the front pipeline has drained,    top_command add_after_swap
       packet, set bits only in the old filter, so           and later descriptors wait for it
       later packets miss the signature
DR-17  Twenty signatures sharing their last 16      serious  Overflow records live in on-chip extension     top_errors extension_chain
       bytes overflow the 16 slots. A DRAM chain             rows of 16 slots, so all agreeing records      and chain_limit
       fetched them one round at a time (about               are fetched in one DRAM round
       1,250 cycles against 48 + 500), and past
       CHAIN_LIMIT they were never compared
DR-18  Continuous one-beat packets with no          serious  The input withholds the header beats when it   top_figures latency_hit and
       candidates: ingress charged for a report              accepts a packet's last beat and charges only  top_figures_large
       only when it was sent, about 32 cycles                the further report beats later. Since DR-33
       later, so 32 packets queued and each took             the largest report is charged at the last
       about 63 cycles                                       beat and the header beats are the spacing
====== ============================================ ======== ============================================== ============================

The plan left the exact report packing, the handling of input protocol faults
and the timing of register writes against packets in flight to the
specification, which now states them (Interface Specification, sections 3,
5, 11 and 13).

Hash-Seed Rotation
==================

The plan for hash-seed rotation was reviewed once before design work, by a
reviewer who had taken no part in it and read the requirements and the whole
plan. The table lists every finding.

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-19  The engine hashes descriptors at fetch.      serious  The prefetch hashes with both families and     top_keys prefetched_rehash,
       REBUILD 0 naming B and INSERTs k1 to k7               execution picks the family of the filter it    command
       were prefetched while the spare was still             writes. Every accepted key write flushes the   (key_flush_refetch,
       family A, or before the host rewrote bank B           prefetch, so the descriptors behind it are     key_claims), ``make model``
       with the engine paused, so their bits were            fetched and hashed again. A bank is also in    (key rotation and its
       set with the wrong family or key and k1 was           use while a descriptor that sets bits with it, switches)
       missed after SWAP                                     or would if it passed its checks, executes
DR-20  Payload that repeats a loaded class key      serious  The claim is limited to chosen collisions.     top_attack_large
       (zeros against a key of six zero bytes)               The suffix-replay rate is measured and         collision_attack and
       hits that filter truly under every key, one           listed as a weakness                           suffix_replay
       candidate a position, and the port falls to
       about a thirtieth of line rate. The plan
       claimed that rotation defeats the attack
DR-21  An ADD right after a REBUILD waited for the  serious  A retired filter is cleared in the background  add_cost (the ADDs
       64-cycle clear of the spare and took about            after SWAP, writes to other filters go ahead   around REBUILD and SWAP),
       65 engine cycles against 32                           during a clear, and REBUILD completes only     command checker assertion
                                                             when the spare is empty                        that no set waits
DR-22  After reset every filter is family A, so     serious  A bank is in use only while a filter of its    top_keys key_a_after_reset
       bank A counted as in use and could not be             family holds bits or the engine executes an
       keyed, and every load ran on the public               ADD or INSERT for it, so both banks are free
       hash until each class was rebuilt                     after reset
DR-23  The budget counted keyed products for one    serious  Both families are budgeted. The hash unit      ``make synth`` of both
       family only and doubled the Bloom                     selects the family per class before its        builds, top_figures and
       crossbar's input width without a stage                output register, so the crossbar keeps its     top_figures_large
                                                             width                                          latency_hit
====== ============================================ ======== ============================================== ============================

TCP Reassembly
==============

The plan for the reassembly buffer was reviewed once before design work, by
a reviewer who read the requirements and the whole plan and looked for faults
in ordinary operation, at the limits and mode changes, and against the
budgets. Rows DR-24 to DR-30 are its findings. Rows DR-31 and DR-32 were
found later, DR-31 by the Murphi model of the hold pipeline and DR-32 by the
top-level reordering tests, and were fixed in the design and the
specification before the release. Row DR-52 was found later still, by
reading the ingress, and was fixed in the design and the specification.

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-24  Flow F idle at expected sequence E. A        serious  With reassembly on, a segment behind that      top_reassembly
       keepalive of zero bytes at E - 1 restarted            ends at or before the expected sequence, or    keepalive_duplicate_overlap,
       the context at E - 1, so the next segment             has zero bytes, is scanned with the gap flag   ingress
       at E was held and every later one joined              and leaves the context unchanged. Only a       (behind_and_zero_byte_rows)
       it until HOLD_LIMIT. A duplicate or an                segment behind by more than HOLD_WINDOW
       overlapping retransmission did the same               restarts a valid context behind it
DR-25  S0 of a fast flow is late and S1 to S111     serious  A segment of a flow that holds segments and    top_reassembly
       are held. S112 finds no room, is scanned at           is ahead but not held starts a flush of the    buffer_full_lines and
       once and restarts the context, and S1 to              flow and joins its end                         buffer_full_descriptors,
       S111 then leave the context behind S112,                                                             top_reassembly_limits
       so the cycle repeats and halves the port's                                                           joins_at_line_limit
       rate
DR-26  A segment lost upstream leaves the rest of   serious  The claim is limited to reordering, and        top_reassembly
       the sender's window held. The sender                  HOLD_LIMIT is set to the reordering depth.     lost_segment_timeout
       sends it again only after its own timeout             A loss ends in a timeout flush that leaves
       of milliseconds                                       the flow in step
DR-27  Every descriptor in use. A segment fills a   serious  A hold is admitted only while lines and        ``make model`` (reassembly
       hole and the decision comes two cycles                descriptors stay free for every segment that   and switch no_reserve),
       later. X of the same flow, accepted in the            can join before the input stops. The reserve   top_reassembly_limits
       next cycle, must join the release but has             is derived in the specification (one largest   joins_at_line_limit and
       no descriptor, and Y can start as a largest           packet and one descriptor, see DR-31)          joins_at_descriptor_limit,
       packet against a reserve of one                                                                      reassembly checker
DR-28  Tags, history lines and offsets were         minor    They are assigned at ingress stage S3, after   ingress
       assigned at the accept stage, so a held               the hold decision, and the accept stage only   (short_held_segments_back_to_back),
       one-beat segment left a gap in them                   reserves them and is refunded for a diverted   top_reassembly_limits
                                                             beat                                           short_holds_back_to_back
DR-29  A held segment cut for oversize recorded     minor    The hole entry keeps the TCP end of the last   top_reassembly_limits
       its cut length as the end of the held                 held segment. A zero-byte segment is never     oversize_held_segment and
       bytes, so the next contiguous segment was             held and never joins                           zero_byte_segments
       refused, and a zero-byte segment was held
       under one rule and joined under another
DR-30  Whether counters, protocol faults and the    minor    Counters and faults are taken at the port,     top_reassembly_limits
       latency start are taken at the port or at             latency from scanner entry, packet order is    off_under_traffic,
       scanner entry was open, and a hold decided            scanner order, and turning reassembly off      off_at_hold_decision and
       in the cycle of the write that turns                  flushes every entry while it is off, so an     released_latency,
       reassembly off was not flushed                        entry created in that cycle too                top_reassembly_switch_off
                                                                                                            off_around_segments,
                                                                                                            reassembly (unit test)
DR-31  At a withhold of two cycles (large build) a  serious  While a segment of a flow that holds segments  ``make model`` (reassembly
       one-beat segment refused with the flow                is between its stage S2 and its release        and switch
       holding segments starts a flush, and the              decision, the input waits at packet            no_decision_wait),
       next segment of the flow, accepted two                boundaries. A flush then meets at most one     top_reassembly_limits
       cycles later, joins it too, so two                    undecided segment, and the reserve of one      joins_at_line_limit
       segments used a reserve of one                        largest packet holds
DR-32  A segment accepted within four cycles of     serious  The same input wait: no segment is accepted    ingress
       the last beat of a segment that fills its             between the trigger of a release and its       (released_beats_through_arbiter),
       flow's hole joined the fill whatever its              decision, so a later segment is classed        top_reassembly
       class. One ahead of the filled hole was               against the context after the release          swap_within_hole,
       released with the gap flag and restarted                                                             top_reassembly_large
       the context, and the segments it overtook                                                            random_reordering
       then lost their carry
DR-52  In the large build, CTRL.REASSEMBLY set at   serious  A segment is classed at S3, in the flow        top_reassembly_switch and
       edge W while a one-beat segment A of flow F,          context and in the hold decision, with the     top_reassembly_switch_large
       ahead of its expected sequence, is taken at           enable of the cycle that accepted its first    (on_around_segments,
       W - 1, W or W + 1, and B of F two edges               beat, the enable that set its spacing. A write on_multi_beat,
       later. A was spaced by the enable of its              that sets REASSEMBLY applies to segments whose on_under_pressure),
       acceptance cycle but classed with the enable          first beat is accepted two or more cycles      top_reassembly_switch_off and
       of its S3 cycle, so A was held, B missed the          after the write. The buffer's flush-all lasts  top_reassembly_switch_off_large
       entry being created, and F had two hole               three cycles after reassembly is off, so a     (off_around_segments,
       entries                                               hold classed before a turn-off is flushed even off_then_on), ingress
                                                             if reassembly is turned on again at once       (enable_switch), reassembly
                                                                                                            (late_hold_flush), ingress and
                                                                                                            reassembly checkers
====== ============================================ ======== ============================================== ============================

Output Allowance
================

The revised rate match (the rate match section of the interface
specification) was reviewed once before design work, by a reviewer who read
the requirements and the whole plan and looked for faults in ordinary
operation, at the limits and against the budgets. Rows DR-33 and DR-36 are
its findings on the rate match. Row DR-39 was found later by the all-hit
latency test at 20 seeds and was fixed in the design and the specification
before the release. Rows DR-34, DR-35, DR-37 and DR-38 are its findings on
parity and background scrub, which release 1.4 adds, and their fixes are in
the specification (Interface Specification, section Parity and Scrub).

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-33  Packet P with 16 queued candidates leaves    serious  The allowance is a term of the latency bound,  top_rate_match and
       at 48 cycles. One-beat Q, accepted the next           so pipeline, candidate queue and allowance     top_rate_match_large
       cycle because P's charge is within an                 stay within 48 cycles. A charge is repaid      (burst_then_short),
       allowance equal to the queue's slack, leaves          only by a cycle without an accepted beat, and  latency sweeps at 20 seeds
       at 49, and a charge cleared when the report           is lowered early only for a packet with no
       leaves lets the output fall one beat further          candidate
       behind per packet
DR-36  One-beat packets A and B each have 16        serious  The specification states the condition on      top_rate_match and
       candidates. B's candidates queue behind A's,          the candidates of every packet not yet         top_rate_match_large
       and B's report leaves about 63 cycles after           collected when a packet's last beat is         (short_reports)
       it enters, though each packet alone is                accepted, together with the packet's own
       within 16 candidates                                  report
DR-39  A lowering or settlement of a charge that    serious  Charges are kept per packet in tag order and   rate match checker
       given-up cycles had already repaid gave               repaid oldest first. A lowering or settlement  (debt_is_unpaid_sum),
       those cycles back to later packets, so a              gives back only the unpaid part of its own     top_reassembly_figures
       one-beat packet behind a packet with five             packet's charge                                latency_hit (seed of the
       matches left at 49 cycles (small build)                                                              former miss)
DR-34  Read copy 5 loses a key bit of signature S.  serious  A failing word reads as set in every cycle.    top_parity
       A repair writes the word in cycle t while a           Only its count and log entry are left out when repair_under_every_beat (a
       beat holding S probes copy 5 and reads the            its segment is written in the cycle of the     repair while the signature
       old word. A rule that never reported a read           read                                           repeats in every beat) and
       meeting a write turned the forced hit off,                                                           set_bit_in_every_beat
       so S was missed. A set did the same
DR-35  A shadow word fails. The only other source   serious  Two shadows per segment, written together and  top_parity
       was a read copy, read in an idle read cycle           each with its own parity. A set or a repair    shadow_flip_add_cost and
       up to 288 cycles away at full load, so an             reads both in one cycle and takes one that     both_shadows_hard
       ADD to the word took about 300 cycles                 passes. Both failing is a hard error, and a
       against 32 and held every later set                   set then fails its descriptor with PARITY
DR-37  Under the adversarial workload both data RAM serious  The cache scrub never takes a lookup cycle,    top_figures and
       read ports serve lookups in every cycle. A            and a lookup's own check counts as the visit   top_figures_large
       scrub that took a lookup cycle after                  of its line. SCRUB_WAIT is dropped             adversarial (scrub on after
       SCRUB_WAIT cycles without an idle one                                                                reset), top_parity_figures
       lowered the retire rate below one candidate                                                          adversarial_scrub
       a cycle
DR-38  The filter scrub pass bound counted two      minor    The specification derives the bound from the   top_parity_figures and
       withheld cycles after every largest packet.           rate match, the allowance and the largest      top_parity_figures_large
       The allowance lets a packet's charge stay             packet. At most 288 beats (1,152 in the small  (filter_scrub_full_load)
       unpaid, so only the spacing after a last              build) pass between two idle read cycles, and
       beat is certain, one cycle in the large               a pass takes at most 37,376 cycles (147,968)
       build
====== ============================================ ======== ============================================== ============================

DRAM Channels
=============

Release 1.5 reads records over two interleaved DRAM channels. Rows DR-40 to
DR-43 are the findings on the channels and their miss path, and their fixes
are in the design and the specification (Damson-DPI Interface Specification,
section DRAM channels, and Damson-DPI Microarchitecture, section DRAM
Channels). The table lists every finding.

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-40  At 0.2 fills a cycle a channel about 53 of   serious  A miss on a full channel waits on that         top_channel_figures_large
       56 fill entries are busy, and bit 0 splits            channel's wait list and re-enters when the     (fill rates),
       the misses at random, so one channel's table          channel frees an entry. The lookup stage never top_channels_large (full
       is often full. A lane that missed on it held          waits for a fill entry, and the lookups        fill table, stalled channel)
       the lookup stage, and hits and the other              waiting on one channel are capped
       channel's misses waited behind it, so the
       fill rate stayed below 0.4 a cycle. With
       channel 1's AR held low, the 57th miss
       stopped every lookup
DR-41  A miss compare in a cycle of its own let     serious  The lookup compares with its own channel's     the cache model's
       fill F install, wake its waiters and free             fills in the existing tag stage. A fill stays  counterexamples (Damson-DPI
       its entry in cycle t while candidate C,               mergeable until its install starts and valid,  Formal Verification),
       which had matched F a cycle earlier, linked           so that it can be marked stale, until its last top_channels_large
       at t + 1. C never woke, or was compared               waiter has replayed. A merge or an             (back-to-back cold lookups
       against a reused entry. Two back-to-back              invalidation meeting the install start is      on each channel, lookup at
       lookups of one cold line both allocated and           forwarded                                      install)
       installed the line in two ways, and an
       invalidation cleared only one
DR-42  The fill table was sized from the time       minor    64 fills a channel, one more ID bit on channel top_channel_figures_large
       between a lookup and its result, not from a           0 for ring reads, and a landing slot per fill  (fill-rate figures and their
       fill's whole life, which includes the wait            (8 KB of records a channel). The slot keeps    breakdown)
       for its R beats behind other reads                    the 96 used bytes of a record, three beats of
                                                             256 bits, so a channel stores 6 KB
DR-43  With every record in one channel, a set      minor    In the two-channel builds the set index skips  top_channel_figures_large
       index of record bits 7 to 0 leaves half the           the channel bit, which stays in the tag        (fill rate with every record
       sets unused                                                                                          in one channel), cache_layout (set
                                                                                                            occupancy one channel)
====== ============================================ ======== ============================================== ============================

Policing
========

Per-group policing of candidate load was reviewed once before design work,
together with the DRAM channels. Rows DR-44 to DR-51 are its findings, and
their fixes are in the design and the specification (Damson-DPI Interface
Specification, section Policing, and Damson-DPI Microarchitecture, section
Policing). The table lists every finding.

====== ============================================ ======== ============================================== ============================
ID     Failing case                                 Severity Fix                                            Covered by
====== ============================================ ======== ============================================== ============================
DR-44  Only group 5 was enabled and every mask also serious  A packet is charged to the lowest group set in top_police (masks,
       held group 0. Charging the lowest group of            both its mask and POLICE_ENABLE. Sharing a     flood_within_group)
       the mask charged group 0, which was not               level within a group is what a per-group bound
       policed, so a group-5 replay ran the port at          means: the specification states it, and the
       about 3%. One flow's flood of a group also            host moves a flooding flow into a group of its
       drained the group, and another flow's packet          own by its mask
       of that group was flagged at its first hit
DR-45  Keeping the first hits of a beat at the      serious  Policing runs at the collector's output. Beats top_police_figures
       collector's input needed a count of 256 hits          are queued with every hit, each queued beat    (latency_seeds cases),
       and a rank of every hit on the path into the          carries the refills of the beats without hits  top_police_latency_large,
       hit FIFO, two to three stages, and the large          before it, and a beat emits while the level's  top_police_latency_stream_large
       build's all-hit latency went from 48 to               whole part is at least 1 and drops the rest in (sweeps with policing on),
       about 51 cycles                                       one cycle. The dropped count for the counters  make synth slack
                                                             is taken off the emit path
DR-46  The per-beat loop of selecting a level,      serious  At the output the loop is one decrement a      make synth slack of the
       refilling, capping, taking a minimum and              candidate. The refill and cap of a queued beat collector, collector unit
       subtracting was four carry chains, about 4.5          are computed when it is loaded, and the level  tests, cover point
       ns against a 2.5 ns clock, and a two-cycle            of the packet in flight is held in a register  police_group_forward
       loop halved the rate of one group's beats             with write-back to the 16 levels and
                                                             forwarding to a following packet of the same
                                                             group
DR-47  A packet with a level of 0.5 met an ADD      serious  Policing decides what is dropped, never what   top_police
       under traffic. Whether the new key's bits             matches. Unflagged reports stay exact and a    (add_under_traffic,
       reached the filter before or after its beat           flagged report lists true matches only,        writes_under_traffic)
       decided whether a later true occurrence was           exactly those of its kept hits while no update
       kept, and the group's level then differed             or register write meets the traffic. CTRL and
       for later packets. Key changes, SWAP and              policing writes apply to packets whose first
       register writes under traffic did the same            beat is accepted two or more cycles after the
                                                             write. Holding an ADD's bits until its commit
                                                             was not taken, because only flagged reports
                                                             can differ
DR-48  A literal loaded under 16 signature IDs      serious  The bound is in candidates. The specification  top_police_figures (replay,
       fills 16 slots with one fingerprint, so a             states the verifier's cost per candidate and   replay_sixteen_ids),
       kept candidate costs 8 lane cycles, and a             the signature set for which the policed line-  top_police_figures_large,
       quarter-byte replay policed at 0.5                    rate figure holds, and the 16-ID case is       top_police_replay_ids_large
       candidates a beat cost about 1.4 verifier             measured and reported without a target
       cycles a beat, so about 71% of beats were
       accepted
DR-49  A failing filter word reads as set until it  minor    A beat in which any probe read a failing word  top_police
       is repaired, and its extra hits could use up          keeps every hit and is charged nothing         (flipped_filter_bit),
       the level ahead of a true hit of the same                                                            collector unit tests
       beat
DR-50  A packet that took a burst of 64 saw its     minor    A lowered burst caps the level at the first    top_police
       level capped at 8 by a write made during the          beat of the first packet that took the new     (writes_under_traffic)
       packet, against the rule that a packet is             burst
       policed wholly under its own settings
DR-51  A replay of one byte value hits every        minor    The figure is corrected, and the tests use     top_police_large
       position of every class, 256 hits a beat in           beats of 256 hits                              (full_beats_large)
       the large build, not the 30 assumed
====== ============================================ ======== ============================================== ============================
