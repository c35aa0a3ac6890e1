=======================
Damson-DPI Test Plan
=======================

.. sectnum::

The scanner is verified by cocotb tests at two levels. A unit test drives one
unit (or a unit with its RAM wrappers and a small harness) through its ports
and compares it against a Python model of that unit. A top-level test drives
the small or the large build through its AXI ports, with a DRAM model behind
the read master, and compares every report against the reference model of the
block. ``make test`` runs every registered test on the simulator from a random
two-state start. ``make coverage`` runs the same tests on Verilator from a
random start, measures line and branch coverage of the RTL, and counts the
cover points of the bound checkers (Damson-DPI RTL Coverage, section 1).

Every feature and corner case of the Damson-DPI Interface Specification is
listed below with the registered tests that exercise it and the cover points
that show it was reached. A test is named by its make target (``make
test-NAME``) and, where it matters, by its test case in parentheses. A test
is named only where its code was read. Where the feature's cover point lies in
a checker that the test builds, the test's own coverage data also hit it in
the measured run (Damson-DPI RTL Coverage, section 5), in which every
registered test ran.

Features
========

Input Stream
------------

The table covers the input sideband, the beat rules and the input
acceptance (specification sections 3 and 15.1).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Sideband sampled on the first beat          ingress, top_scan, top_random,               --
                                            top_random_large
Beat before the last with a ``tkeep`` bit   ingress (beat_faults), top_random,           ``fault_keep_before_last``,
clear contributes no bytes                  top_random_large                             ``cause_protocol_fault``
Hole in the last beat's ``tkeep``           ingress (beat_faults), top_random,           ``fault_keep_hole``
                                            top_random_large
Sideband that changes after the first beat  ingress (beat_faults), top_random,           ``fault_sideband_changed``
                                            top_random_large
``eos`` that differs from ``tlast``         ingress (beat_faults), top_random,           ``fault_eos``
                                            top_random_large
Stream set with a flow out of range         ingress (stream_flag_and_flow_range),        ``fault_flow_range``
                                            top_random, top_random_large
Packet of zero bytes                        ingress (gaps_and_short_segments),           ``empty_packet``
                                            top_random, top_random_large,
                                            top_beats_large (match_across_segments,
                                            partial_last_beats)
Oversize packet cut at the largest packet   ingress (oversize_packet), top_errors        ``oversize_cut``, ``report_oversize``
                                            (oversize_packet), top_random,
                                            top_random_large, top_beats_large
                                            (match_across_segments, partial_last_beats)
Packet of exactly the largest size kept     top_errors (oversize_packet),                --
whole                                       top_beats_large (partial_last_beats)
Input held for collector credits            ingress (credit_and_tag_limits),             ``collector_backpressure``
                                            top_figures, top_random
Input held for the last free tag            ingress (credit_and_tag_limits)              ``tags_exhausted``
Input held for history lines                ingress (history_full_first_beat)            ``history_full``
Report charges over the allowance hold the  ingress (report_charges), top_figures,       ``rate_match_hold``,
input, a charge within it does not          top_rate_match, top_rate_match_large         ``rate_match_within_allowance``,
                                                                                         ``accept_with_unpaid``
Charge lowered for a packet without         ingress (report_charges), collector,         ``rate_match_lowered``,
candidates, settled from the built report   release, top_rate_match (settle_up)          ``rate_match_settled``,
                                                                                         ``lowered_at_head``,
                                                                                         ``settled_at_head``,
                                                                                         ``rate_match_settle_meets_lower``
Lowering or settlement after the charge     ingress (report_charges)                     ``lowered_after_paid``,
was repaid gives nothing back                                                            ``settled_after_paid``
Charges pending until stage 3, two at once  ingress_large (report_charges),              ``pending_repaid``, ``two_pending``
in the large build, a diverted segment's    top_reassembly_limits
charge dropped
Spacing after a last beat, two cycles while ingress (report_charges, enable_switch),     --
reassembly is active                        top_reassembly
All-hit latency of the latency workload at  top_rate_match, top_rate_match_stream,       --
20 seeds, a candidate burst and a one-beat  top_rate_match_large,
packet, the largest reports the condition   top_rate_match_stream_large (latency
allows                                      sweep cases, burst_then_short,
                                            short_reports)
=========================================== ============================================ ===========================================

Flow Context
------------

The table covers the flow contexts and carried bytes (specification
section 3.4).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Context started, continued and left alone   ingress (gaps_and_short_segments,            ``carried_bytes``
by the stream flag                          stream_flag_and_flow_range), top_scan
                                            (stream_flag_low), top_beats_large
                                            (match_across_segments)
63 carried bytes                            ingress, top_random, top_beats_large         ``carried_bytes_full``
                                            (partial_last_beats)
Sequence gap restarts the context           ingress (gaps_and_short_segments), top_scan  ``sequence_gap``, ``report_gap``
                                            (sequence_gap), top_random,
                                            top_random_large, top_beats_large
                                            (match_across_segments)
Sequence number that wraps past 2^32        top_beats_large (match_across_segments)      --
continues the context
Match spanning two segments of one flow     top_scan (signature_across_segments,         ``match_in_carried_bytes``
                                            short_carry_reach), compare (carried_bound),
                                            top_beats_large (match_across_segments,
                                            nested_classes, partial_last_beats)
Match spanning three segments, or two with  top_beats_large (match_across_segments)      ``match_in_carried_bytes``
a segment of zero bytes between them
Segments of two flows interleaved           top_beats_large (match_across_segments)      --
Window reaching before the carried bytes    top_scan (no_carry_reach), compare           --
raises no candidate and no match            (carried_bound), top_beats_large
                                            (match_across_segments)
Oversize stream packet leaves the context   ingress (oversize_packet), top_errors        ``oversize_cut``
invalid                                     (oversize_packet), top_beats_large
                                            (match_across_segments)
Back-to-back packets of one flow            ingress (one_beat_segments_back_to_back),    --
                                            top_beats_large (match_across_segments)
=========================================== ============================================ ===========================================

Output Stream and Reports
-------------------------

The table covers the output stream and the report (specification section 5).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Packets leave in order, payload then report release, every top-level test that sends     --
                                            packets
Report cap of 16 matches and overflow       release, top_errors (report_cap),            ``report_cap_overflow``
                                            top_random, top_beats_large (nested_classes,
                                            partial_last_beats)
More than two matches of one candidate,     tracker (many_matches), top_random           ``match_drain``
drained from the match store
First-match mode with overflow              release, top_errors (first_match_mode),      ``first_match_overflow``
                                            top_random (random_errors), top_random_large
                                            (random_errors)
Scan-error flag in the report               release, top_errors, top_random,             ``report_scan_error``
                                            top_random_large (random_errors)
Output backpressure                         release (slow_output), top_random,           ``output_backpressure``
                                            top_random_large
=========================================== ============================================ ===========================================

Beat Width
----------

The table covers the corners that fall on beat boundaries. They are run on
the 32-byte beats of the large build (specification sections 3.2, 3.4
and 5.2).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Match of 2 to 64 bytes from every start     top_beats_large (match_from_previous_beat)   ``match_from_earlier_beat``
offset of a beat that reaches the next beat
Last beat with each kept length from 1 to   top_beats_large (partial_last_beats)         --
32 bytes, in packets of one to three beats
Last beat with no ``tkeep`` bit set, alone  top_beats_large (partial_last_beats)         ``empty_packet``
or after one or two full beats
Bytes past the last kept byte neither       top_beats_large (partial_last_beats)         --
scanned nor carried
Segments of one flow cut at every kept      top_beats_large (partial_last_beats)         ``match_in_carried_bytes``
length, with matches carried across the
cuts
Report of every length from the header      top_beats_large (partial_last_beats)         ``report_cap_overflow``
alone to 16 matches in three beats
Cut at the largest packet through a match   top_beats_large (partial_last_beats)         ``oversize_cut``
that would end past it
Matches of every class ending together at   top_beats_large (nested_classes)             --
each offset of a beat
=========================================== ============================================ ===========================================

Matching
--------

The table covers the match rule and the record checks (specification
sections 6 and 8.1).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Exact match in one beat and across beats    top_scan (one_match, match_across_beats),    ``match_from_earlier_beat``
                                            compare, top_beats_large
                                            (match_from_previous_beat)
Case-insensitive record                     top_scan (case_pair), top_random, compare,   ``nocase_match``
                                            top_random_large, top_beats_large,
                                            top_updates (case_pair_under_traffic)
Case-sensitive and case-insensitive record  top_scan (case_pair), top_figures            ``case_pair_fetched``, ``two_lane_lookup``
with one folded suffix, both fetched for    (adversarial), top_updates
one candidate                               (case_pair_under_traffic)
Two case-sensitive records whose keys       top_beats_large (nested_classes)             --
differ only in case
Offset, depth and rule-group mask           compare (random_records, wide_offsets),      --
                                            top_random, top_random_large
Offset of 0x7FFF or more, never reached by  top_offsets, top_offsets_large,              --
a start, with and without a depth, and an   top_offsets_layout
in-range offset with depths up to 0xFFFF,
at both ends of the largest packet and
from carried bytes
Generation window of a record               compare (random_records), top_command        --
                                            (delete_in_flight), top_updates
                                            (every_opcode_under_traffic,
                                            case_pair_under_traffic), top_corners
                                            (delete_during_fill)
Nested classes at one position              top_scan (nested_classes), top_beats_large   --
                                            (nested_classes)
Malformed record                            compare, top_errors (dram_error), top_random ``malformed_record``
                                            (random_errors), top_random_large
                                            (random_errors)
DRAM read error on a record fill            cache (error_fill), axi_read, top_errors     ``fill_read_error``, ``fill_error``,
                                            (dram_error), top_random_large               ``read_error_record``
                                            (random_errors)
=========================================== ============================================ ===========================================

Filters and Bucket Table
------------------------

The table covers the hashes, filters and bucket chains (specification
sections 7 and 8.2).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Filter and bucket hashes                    hash, hash_large, window, collector          --
Filter writes and probes on every copy      bloom, bloom_macros, bloom_macros_large      --
False candidate rate                        filter_accuracy                              --
Extension-row walk                          tracker (chains_and_limit), top_errors       ``extension_walk``
                                            (extension_chain), top_random,
                                            top_random_large (random_errors)
Chain longer than CHAIN_LIMIT               tracker (chains_and_limit), top_errors       ``chain_limit_error``, ``cause_scan_error``
                                            (chain_limit), top_random (random_errors),
                                            top_random_large (random_errors)
Bucket row written while lookups run        tracker (command_race)                       ``row_write_meets_lookup``
=========================================== ============================================ ===========================================

Verification Back End
---------------------

The table covers the queues and races of the tracker, cache and release that
the specification bounds through its latency and ordering rules (sections 13
and 15).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Every tracker entry in use, at most the     tracker (entries_exhausted), top_corners     ``tracker_full``
build's record fills in flight on each      (tracker_full)
channel, each ID reused only after its last
beat
Tracker holds the collector back            collector, top_errors, top_random,           ``tracker_backpressure``
                                            top_corners (tracker_full)
Every reorder slot in use, and the input    collector (slots_held_back), top_random,     ``reorder_full``
held within the reorder entries and the     top_corners (reorder_full)
beats awaiting candidates
Bare end mark of a packet without hits      collector (empty_beats)                      ``end_mark``
Miss merged into an outstanding fill, one   cache (merged_misses), top_corners           ``miss_merged``
read of a line outstanding at a time        (miss_merged_into_fill)
Every fill entry of a channel in use, and   cache (fill_table_full,                      ``fill_table_full``
a lookup of another record taking no entry  lookup_at_install_start_full_table)
in the cycle a fill's replay starts
Invalidate of a line a tracker entry waits  cache (invalidate_racing_fill), top_command  ``invalidate_waited_line``
on                                          (delete_in_flight), top_corners
                                            (delete_during_fill)
DELETE while a fill of the record is        top_command (delete_in_flight), top_corners  ``delete_during_fill``
outstanding                                 (delete_during_fill)
Fill outstanding at a DELETE neither        top_corners (delete_during_fill)             --
installed nor used by later lookups
Invalidate after a fill returned, before it cache (invalidate_at_fill_return)            ``invalidate_returned_fill``
is installed
=========================================== ============================================ ===========================================

Command Ring
------------

The table covers the command ring, its opcodes, its failures and the update
sequence of the host (specification sections 9 and 10).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
NOP, with and without commit                command (descriptor_sequence), top_updates   ``done_nop``, ``done_commit``
                                            (every_opcode_under_traffic), top_descriptor
                                            (unused_fields)
ADD to the home row and with a new          command, top_command, top_errors             ``done_add_home_row``, ``done_add_new_row``
extension row                               (extension_chain), top_updates
                                            (every_opcode_under_traffic)
DELETE                                      command, top_command (delete_in_flight),     ``done_delete``
                                            top_updates, top_corners
                                            (delete_during_fill)
UNLINK of a slot and of an extension row    command, top_command (unlink_rows),          ``done_unlink_slot``, ``done_unlink_row``
                                            top_updates (every_opcode_under_traffic)
REBUILD, INSERT and SWAP                    command (swap_waits_for_map), top_command    ``done_rebuild``, ``done_insert``,
                                                                                         ``done_swap``
NOP, ADD, DELETE and UNLINK under traffic   top_updates (every_opcode_under_traffic,     --
                                            case_pair_under_traffic), top_command
                                            (delete_in_flight)
REBUILD, INSERT and SWAP under traffic      top_command (rebuild_swap_under_traffic,     ``rebuild_under_traffic``,
                                            add_after_swap), top_updates                 ``insert_under_traffic``,
                                            (every_opcode_under_traffic)                 ``swap_under_traffic``
ADD between the INSERTs and the SWAP of a   top_updates (every_opcode_under_traffic)     --
rebuild
Rebuild into the filter that an earlier     top_updates (every_opcode_under_traffic)     --
SWAP left as the spare
SWAP waits for a packet in progress         command (swap_waits_for_map), top_command    ``swap_waits_for_packet``
                                            (add_after_swap)
UNLINK after OLDEST_GEN reaches the         top_updates (every_opcode_under_traffic,     --
generation of the DELETE, with packets in   case_pair_under_traffic)
flight
Failure OPCODE, HEAD, GENERATION, FULL,     command (failure_codes)                      ``failed_opcode``, ``failed_head``,
NOT_FOUND, CLASS and REBUILD                                                             ``failed_generation``, ``failed_full``,
                                                                                         ``failed_not_found``, ``failed_class``,
                                                                                         ``failed_rebuild``
Failure CLASS on ADD, UNLINK, REBUILD,      top_descriptor (class_checks)                ``failed_class``
INSERT and SWAP, at the class count and at
0xFF
Failure RING_READ                           command (failure_codes), top_command         ``failed_ring_read``, ``ring_read_error``
                                            (ring_read_error), top_descriptor
                                            (code_order)
Failure FLAGS for flag bits 4 to 7, and for top_descriptor (flag_checks, code_order)     ``failed_flags``
new row or row unlink on another opcode or
with row 0xFFFF
Failure ROW for a row or expected head at   top_descriptor (row_checks, code_order)      ``failed_row``
or past the extension rows, also one that
wraps onto a row of the build
Failure ROW for a new-row ADD on a row in   command (descriptor_sequence),               ``failed_row_in_use``,
use and for a row unlink of a row not in    top_descriptor (row_ownership)               ``failed_row_unlink_free``
use, with the tables unchanged; a row freed
by UNLINK taken again
ADD with new row to the last extension row  top_descriptor (row_checks)                  ``done_add_new_row``
Order of the failure codes when one         top_descriptor (code_order)                  --
descriptor has several faults
Failed descriptor leaves RING_CONSUMER,     top_descriptor, top_command                  --
CUR_GEN, FILTER_MAP and the tables          (refused_generation)
unchanged and counts in DESCRIPTORS_FAILED
Reserved bytes and fields that the opcode   top_descriptor (unused_fields)               --
does not use are ignored
Restart after a failure                     command (failure_codes), top_command         ``restart_after_failure``,
                                            (refused_generation, ring_read_error),       ``cause_descriptor_failed``
                                            top_descriptor
ENGINE_ENABLE holds the ring                command (disable_and_state)                  --
Ring index wrap                             command (ring_index_wrap)                    --
ADD cost                                    add_cost                                     --
ADD cost right after a REBUILD that waited  add_cost (adds_around_rebuild_and_swap)      ``done_rebuild_after_clear``,
for the spare's clear, and to the class                                                  ``done_add_rebuilding_class``
under rebuild
=========================================== ============================================ ===========================================

Hash-Seed Rotation
------------------

The table covers the keyed filter hashes, the key banks, the filter
families and the rotation procedure (specification sections 7, 9, 10.1, 11
and 13).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Keyed hashes of both families, family       hash (keyed_windows), hash_large,            ``mixed_families``, ``family_b_probe``,
select per class, zero key gives the        hash_layout, top_rotation                    ``all_family_b``
release 1.0 hashes                          (rotate_all_classes)
Rotation of every class from bank A to a    top_rotation (rotate_all_classes),           ``done_rebuild_family_b``,
random key in bank B and back to a new key  top_rotation_layout (rotate_all_classes),    ``family_to_b``,
in bank A, under traffic with ADD, DELETE   command (key_rotation)                       ``done_add_rebuilding_class``,
and UNLINK                                                                               ``key_write_under_traffic``
Key write to a bank in use refused with     top_keys (write_to_bank_in_use),             ``key_write_refused``
SLVERR and without effect                   regs (key_write_accept_refuse,
                                            key_write_timing)
Key write while the engine claims the bank  regs (key_write_timing), command             ``key_write_other_bank_in_use``
                                            (key_claims)
Bank A keyed right after reset and before   top_keys (key_a_after_reset,                 ``key_write_bank_a``
any load, also during the initialization    key_during_init), top_rotation
sweep                                       (reset_mid_rotation)
Bank writable again once the last retired   top_keys (bank_free_after_clear),            ``clear_completed``, ``key_write_bank_b``
filter's clear completes                    top_rotation (rotate_all_classes)
Key write with a REBUILD and its INSERTs    top_keys (prefetched_rehash), command        ``key_flush_with_prefetch``,
already prefetched: every INSERT hashed     (key_flush_refetch)                          ``key_flush_while_executing``
with the new key
Key write with every strobe low to a free   top_keys (key_write_no_strobe)               --
bank answered OKAY, with no key word
changed and the prefetched INSERTs fetched
again
KEY_STATUS fields, key words write-only,    top_keys (key_status_fields), regs           --
key word layout and strobes                 (key_word_layout, key_write_accept_refuse)
Background clear with writes to other       bloom (background_clear,                     ``set_during_clear``,
filters going ahead; ADD during a clear     random_sets_clears_probes), command          ``done_add_during_clear``
                                            (key_rotation)
SWAP of an empty filter starts no clear     command (empty_filter_retired)               --
Collision payload under a known key         top_attack_large (collision_attack)          ``collector_backpressure``
throttles the port, and after rotation to a
random key runs at line rate
Suffix-replay payload measured              top_attack_large (suffix_replay)             ``collector_backpressure``
False-positive rate with random keys in     filter_accuracy (keyed_false_positive_rate)  ``family_b_probe``
both banks
Line rate with random keys in both banks    top_keys (line_rate_random_keys),            ``mixed_families``
                                            top_line_rate_keys_large
Reset in mid-rotation: both banks the       top_rotation (reset_mid_rotation)            ``reset_during_rebuild``
identity, every filter family A and empty,
then loading and traffic
=========================================== ============================================ ===========================================

The prefetch flush was checked against its absence. With the key flush input
of the command engine tied low in a scratch copy of ``dmsn_top``, top_keys
(prefetched_rehash) fails and its other six cases pass, and the command unit
test (key_flush_refetch) fails likewise.

TCP Reassembly
--------------

The table covers the classing of segments, holding, release, the limits of
the buffer and the meetings of section TCP Reassembly of the specification.
Most top-level cases compare every report with the reference model and with
a second model run of the same segments in arrival order, and end with
REASSEMBLY_STATUS and the four reassembly counters checked.

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Reordering within one hole: reports equal   top_reassembly (swap_within_hole,            ``cover_ingress_hold_new``,
those of in-order arrival, also for a       rotation_and_partial_fill),                  ``cover_ingress_fill_request``,
signature split across the hole, the later  top_reassembly_large (swap_and_rotation,     ``cover_reassembly_fill_release``,
segment first and a three-segment rotation  random_reordering), reassembly               ``cover_top_held_report``
                                            (hold_append_fill)
Holes filled in pieces (partial fill        top_reassembly (rotation_and_partial_fill),  ``cover_ingress_hold_append``,
releases nothing)                           top_reassembly_random (reordered_traffic)    ``cover_reassembly_append``
Evasion case: a signature split across two  top_reassembly (evasion_reverse_order),      --
segments sent in reverse order is found     top_reassembly_large
with reassembly on, missed with the gap     (evasion_reverse_order)
flag with it off
Keepalives, duplicates and overlapping      top_reassembly                               ``cover_ingress_behind_unchanged``,
retransmissions leave the context           (keepalive_duplicate_overlap), ingress       ``cover_ingress_behind_restart``,
unchanged or move it forward, and later     (behind_and_zero_byte_rows)                  ``cover_ingress_zero_bytes``
segments keep their carry (DR-24)
One flow fills the buffer, its next         top_reassembly (buffer_full_lines,           ``cover_ingress_refuse_join``,
segments refuse and join the flush, and     buffer_full_descriptors),                    ``cover_reassembly_refuse_join``,
the flow stays in step (DR-25)              top_reassembly_limits                        ``cover_reassembly_flush_release``
                                            (joins_at_line_limit), reassembly
                                            (refuse_join_and_join)
Lost segment ends in a timeout flush, and   top_reassembly (lost_segment_timeout),       ``cover_reassembly_timeout_flush``
the flow's later segments scan with carry   reassembly (timeout_flush)
(DR-26)
Timeout within its bounds at HOLD_LIMIT     reassembly (timeout_at_largest_limits)       ``cover_reassembly_timeout_flush``
0xFFFFFFFF and the HOLE_ENTRIES values
below it, the idle time skipped by moving
the cycle counter forward
Holds at the admission limit, a refusal     top_reassembly_limits (joins_at_line_limit,  ``cover_reassembly_admission_limit``,
joining with the reserve, and segments      joins_at_descriptor_limit), reassembly       ``cover_reassembly_join_at_limit``,
offered right behind a fill waiting for     (lines_exhausted, descriptors_exhausted),    ``cover_reassembly_descriptors_exhausted``,
its decision (DR-27, DR-31, DR-32)          ingress (released_beats_through_arbiter),    ``input_waits_for_decision``
                                            ``make model``
Short held segments back to back leave no   ingress (short_held_segments_back_to_back),  ``cover_ingress_hold_new``
gap in tags and lines (DR-28)               top_reassembly_limits
                                            (short_holds_back_to_back)
Oversize held segment released with the     top_reassembly_limits                        ``cover_ingress_zero_bytes``
oversize flag, next segment held against    (oversize_held_segment,
its TCP end, zero-byte segments never held  zero_byte_segments), ingress
or joined (DR-29)                           (released_beats_through_arbiter)
Reassembly turned off under traffic and in  top_reassembly (off_with_segments_held),     ``cover_reassembly_flush_all``,
the cycle of a hold decision, counters and  top_reassembly_limits (off_under_traffic,    ``reassembly_turned_off``
faults taken at the port, latency from      off_at_hold_decision, released_latency),
scanner entry (DR-30)                       reassembly (disable_flushes_all)
Reassembly turned on under traffic, two     top_reassembly_switch,                       --
one-beat segments of a flow ahead of its    top_reassembly_switch_large
sequence, contiguous or apart, the first    (on_around_segments, on_multi_beat,
taken from three cycles before to three     on_under_pressure), ingress (enable_switch)
after the write and the second right behind
it, and the multi-beat and pressure forms
of the case. A segment is held only when
its first beat is taken two or more cycles
after the write, and the flow takes at most
one hole entry (DR-52)
Reassembly turned off under traffic, a CTRL top_reassembly_switch_off,                   ``cover_ingress_off_join``
write clearing REASSEMBLY around two        top_reassembly_switch_off_large
one-beat segments of a flow that holds      (off_around_segments,
segments, and a two-beat form. The flow     off_around_two_beat_segment), ingress
keeps its order through the flush           (enable_switch)
Reassembly turned off and on again within   top_reassembly_switch_off,                   --
three cycles: a hold made up to three       top_reassembly_switch_off_large
cycles after the last cycle with            (off_then_on), reassembly
reassembly off is flushed at once, and one  (late_hold_flush)
made later stays held
Second hole in one flow, window limit       top_reassembly (second_hole_and_window)      ``cover_ingress_refuse_join``
Hole-entry exhaustion                       top_reassembly (hole_entries_exhausted),     ``cover_reassembly_entries_exhausted``,
                                            top_reassembly_limits                        ``cover_ingress_refused_no_entry``
                                            (hole_entries_exhausted), reassembly
                                            (hole_entries_exhausted)
Descriptor and line exhaustion              top_reassembly (buffer_full_descriptors),    ``cover_reassembly_descriptors_exhausted``,
                                            reassembly (lines_exhausted,                 ``cover_ingress_refused_no_room``
                                            descriptors_exhausted)
Sequence wrap at 2^32 across a hole         top_reassembly (sequence_wrap)               --
Reset with segments held, and a register    top_reassembly_limits                        --
read in the first cycle after it            (reset_with_segments_held),
                                            top_reassembly_random (reordered_resets),
                                            top_reassembly_random_large
                                            (reordered_resets), reassembly
                                            (reset_with_segments_held)
SWAP and commits while segments are held,   top_reassembly_limits                        ``cover_top_release_ahead_of_input``
and a SWAP meeting a release                (swap_and_commit_while_held,
                                            swap_meets_release)
Output backpressure during a release        top_reassembly_limits                        ``cover_reassembly_line_boundary``,
                                            (release_under_backpressure), reassembly     ``cover_reassembly_segment_boundary``
                                            (random_with_backpressure)
A hold and a timeout flush of one flow      top_reassembly_limits (hold_meets_timeout)   ``cover_ingress_join``,
                                                                                         ``cover_reassembly_join``
Random reordering with errors and resets    top_reassembly_random (reordered_traffic,    ``cover_ingress_released_accepted``,
under traffic, small build, and one fixed   reordered_errors, reordered_resets),         ``cover_ingress_input_waiting_for_release``
seed on the large build with the            top_reassembly_random_large
beat-width corner lengths                   (reordered_traffic, reordered_resets)
Registers, status and counters of           regs (reassembly_registers,                  ``reassembly_turned_off``
reassembly                                  reassembly_enable_timing,
                                            reassembly_status, reassembly_counters),
                                            top_registers (reassembly_registers)
Ordering, reserve and no overflow of the    ``make model`` (reassembly model, its        --
hold pipeline                               variants and switches)
=========================================== ============================================ ===========================================

The figures with reassembly on (line rate with in-order and reordered
traffic, all-hit latency) are measured by top_reassembly_figures,
top_reassembly_figures_large and top_reassembly_figures_reordered_large, and
fail when a figure misses its target.

Registers, Counters and Interrupts
----------------------------------

The table covers the register file (specification section 11).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Reset values, access types and strobes      regs (reset_values, read_write_and_strobes)  --
VERSION reads 0x0105 and ignores whole-word top_registers (version_register)             --
and single-byte writes, which are answered
OKAY
Unmapped address answered with SLVERR       regs (unmapped_slverr)                       ``read_slverr``, ``write_slverr``
Counter snapshot and 64-bit carry           regs (counter_snapshot, counter_carry)       --
Counters against the reports                every top-level test through ``finish``,     --
                                            which top_descriptor and top_registers do
                                            not use
Every interrupt cause and ``irq``           regs (interrupts), top_errors (dram_error),  ``cause_scan_error``,
                                            top_descriptor                               ``cause_descriptor_failed``,
                                                                                         ``cause_drain_reached``,
                                                                                         ``cause_protocol_fault``,
                                                                                         ``cause_dram_error``, ``irq_raised``
Register header of the C driver             regs (c_header_agrees)                       --
=========================================== ============================================ ===========================================

Reset and Initialization
------------------------

The table covers reset and the initialization sweep (specification
section 12).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Ports idle in reset                         regs (first_cycle_after_reset), ingress,     --
                                            release, hash (idle_after_reset)
Reset under traffic, with packets in        top_reset (reset_mid_traffic), release       ``reset_under_traffic``
flight                                      (reset_mid_traffic), top_random_large
                                            (random_resets)
Reset with the ring part done discards the  top_updates (reset_mid_ring)                 --
descriptors left and returns the ring
registers, CUR_GEN, FILTER_MAP and the
descriptor counters to their reset values
Initialization sweep clears the bucket rows top_updates (reset_mid_ring)                 --
and filters written before the reset
Register write and ring read right after    top_reset (reset_mid_traffic,                --
reset                                       ring_after_reset), top_updates
                                            (reset_mid_ring)
Register read during the initialization     top_registers (version_register)             --
sweep
=========================================== ============================================ ===========================================

Parity and Scrub
----------------

The table covers the parity checks, the filter and cache scrubs, repairs,
hard errors and the parity registers, with the meetings and figures that
parity adds (specification sections 11, 13, 14 and 15). Every top-level test
keeps CTRL.SCRUB_ENABLE set unless it clears it itself, so both scrubs run
under every top-level workload. The top-level parity tests flip or hold
stored bits through a backdoor into the filter and cache RAMs.
cache_parity_large and cache_parity_layout run the cases of cache_parity on
the large and layout builds.

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Filter words of 33 bits with even parity,   bloom_parity, bloom_macros_sim, top_parity   --
written alike into both shadows and every   (shadow_flip_add_cost, repair_meets_set,
read copy by the sweep, sets, clears and    flips_during_clear)
repairs
Cache tag parity over the tag and valid     cache_parity (tag_parity_on_lookup,          --
bit, written at every install and           scrub_tag_failure, data_parity_retry)
invalidation, and 12 data parity bits a
line
Failing probe word reads as set on the read bloom_parity (probe_failure_reads_set),      ``probe_forced_hit``
port that reads it, so an upset adds        top_parity (set_bit_in_every_beat,
candidates and never removes a match        clear_bit_flip, parity_bit_flip),
                                            top_parity_figures, top_parity_figures_large
                                            (bad_word_candidates)
PROBE_PARITY steps once a cycle with a      bloom_parity (probe_failure_reads_set),      ``filter_event_under_traffic``
failing read and logs ON_USE at word 0,     top_parity (set_bit_in_every_beat,
with no cause and no repair, also while the scrub_disabled)
scrub is off
Filter scrub passes with nothing failing,   bloom_parity (scrub_clean_passes),           ``scrub_pass_completed``
counted in FILTER_SCRUBS at each wrap of    top_parity (first_access_after_reset),
the pointer                                 top_parity_cache (scrub_pass_counts),
                                            top_registers (parity_registers)
Repair of a failing read copy from shadow   bloom_parity (scrub_repairs_copy,            ``repair_from_shadow_a``,
A, of a failing shadow from the other       scrub_repairs_shadow_a,                      ``repair_from_shadow_b``,
shadow, and of a copy and shadow A together scrub_repairs_shadow_b,                      ``cause_parity_corrected``
from shadow B, each counted once and logged scrub_repairs_copy_and_shadow_a),
BY_SCRUB                                    bloom_macros_sim, top_parity (two_copies,
                                            clear_bit_flip, parity_bit_flip)
Both shadows of a segment failing give a    bloom_parity (scrub_hard_both_shadows),      ``hard_both_shadows``,
hard error with nothing written, reported   top_parity (both_shadows_hard)               ``cause_parity_hard``
again on every pass
Segment failing again right after its       bloom_parity (scrub_hard_after_repair),      ``hard_after_repair``,
repair gives a hard error, and is repaired  top_parity (stuck_filter_bit)                ``parity_log_overflow``
on a later pass once the bit is released
Clearing SCRUB_ENABLE stops both scrubs at  bloom_parity (scrub_clean_passes),           ``scrub_turned_off``,
their pointers, and setting it again goes   cache_parity (scrub_passes), top_parity      ``scrub_off_under_traffic``
on from there                               (scrub_disabled), top_parity_cache
                                            (scrub_disabled), top_registers
                                            (parity_registers)
Single flips under sets and probes all      bloom_parity (random_flips_under_traffic)    --
repaired, with every member probed after
its set hitting
Random traffic with ADD and DELETE and      top_parity_random (random_flips,             ``cache_event_during_fill``,
single flips in filter words and cache      random_flips_second_seed,                    ``cause_parity_corrected``,
lines, every filter flip repaired once, no  random_flip_resets), top_parity_random_large ``parity_log_overflow``
hard error and both scrubs passing, with    (random_flips, random_flip_resets)
PARITY_LOG holding an entry of one of the
flips, OVERFLOW after events of both units
or repairs at two words, and
PARITY_CORRECTED exactly when a repair or
invalidation was counted
Reset under traffic 0 to 3 cycles after a   top_parity_random (random_flip_resets),      ``reset_under_traffic``,
filter repair, up to 40 cycles after a flip top_parity_random_large                      ``filter_event_under_traffic``
just ahead of the scrub pointer, during a   (random_flip_resets)
cache data retry and when a parity counter
has just stepped, the flipped words kept in
reset, left zero by the sweep with every
tag entry invalid, the registers, causes
and counters at their reset values, both
scrubs passing again and no event from a
flip made before the reset
Set that takes a passing shadow corrects a  top_parity (shadow_flip_add_cost),           --
single failed shadow without a count or log top_parity_figures, top_parity_figures_large
entry, within the ADD cost (DR-35)          (add_cost_failed_shadow)
Set that finds both shadows of a segment    bloom_parity (set_failed_both_shadows)       ``set_failed``
failed writes no segment and is reported
failed two cycles after its accept, counted
in FILTER_HARD and logged ON_SET
ADD failing with PARITY (code 11) after its command (parity_refused_sets), top_parity    ``failed_parity``,
link, with its commit not published, also   (both_shadows_hard)                          ``failed_parity_add_new_row``
an ADD with new row, whose row stays in use
INSERT failing with PARITY, and an ADD to a command (parity_refused_sets)                ``failed_parity_insert``,
class under rebuild with either its live                                                 ``set_refused_after_passed``
set or its spare set refused
PARITY failures among random descriptors    command (parity_refused_random)              ``failed_parity``
Host recovery from a PARITY failure: the    top_parity (both_shadows_hard)               --
ADD replaced by a NOP, a restart, and a
rebuild of the class that retires the
failed filter
Tag entry failing on a lookup neither hits  cache_parity (tag_parity_on_lookup,          ``tag_failure_on_lookup``
nor stays valid, counted once per lane,     tag_parity_other_way, tag_parity_both_lanes,
also a failing way beside the hit way, and  tag_parity_replay_and_invalidation),
replays and invalidations check their set   top_parity_cache (tag_flip)
Tag entries of lines of both channels       top_parity_cache_large                       ``tag_failure_on_lookup``
flipped in tag bit 0 (the channel bit), a   (tag_flip_both_channels)
middle and the top tag bit, the valid bit
and the parity bit: the line carries the
record's tag, the record of the other
channel at the same index misses and is
read from its own channel, and the target
is fetched again
Single tag flips under random traffic,      top_parity_cache_large                       ``tag_failure_on_lookup``, ``scrub_tag_failure``
alternating the channels, each found at its (tag_flips_under_traffic)
line by a lookup or the scrub with no
failure reported at another line, and every
report checked
Hit failing data parity dropped, its line   cache_parity (data_parity_retry),            ``data_failure_retried_from_fill``
invalidated and the lookup answered from a  top_parity_cache (data_flip_refetch)
new fill, on either lane
Retries waiting for a free fill entry       cache_parity (data_parity_full_fill_table)   ``retry_waits_for_fill``,
                                                                                         ``repairs_queued``
Retried lookup failing again goes to the    cache_parity (data_parity_twice, the         ``data_failure_twice``
comparator with an error, so its candidate  second failure made by a backdoor tag write)
ends with the scan-error flag and
PARITY_HARD is raised
A stuck data bit makes its way suspect at   top_parity_cache (stuck_data_bit)            ``way_retired``
the first failing hit and retires it at the
next failure after a refill, counted in
CACHE_RETIRED, logged HARD with array
CACHE_DATA and raising PARITY_HARD, with
CACHE_RETIRED giving the set and way. Each
failing hit is answered from a new fill
with a correct report and no scan error,
and later lookups use the set's other ways
CACHE_RETIRED at 0 at the end of every      every top-level test that ends with the      --
top-level test that checks its counters,    counter check, top_parity_cache
and at 1 in the stuck-bit case              (stuck_data_bit)
A set with all four ways retired installs   cache_parity                                 ``way_retired``
nothing, and its lookups are served from
their fills
Cache scrub finding a failing tag entry,    cache_parity (scrub_tag_failure,             ``scrub_tag_failure``,
valid or not, and a failing data word in    scrub_data_failure), top_parity_cache        ``scrub_data_failure``
either copy, counted once for the line      (scrub_finds_idle_line)
Cache scrub pass of one cycle a line with   cache_parity (scrub_passes),                 ``scrub_pass_done``
no lookups, counted in CACHE_SCRUBS         top_parity_cache (scrub_pass_counts),
                                            top_parity_figures, top_parity_figures_large
                                            (cache_scrub_passes)
Random lookups and updates with flips in    cache_parity (random_parity)                 --
tags and data, every lookup answered once
with correct data
CTRL reads 0x21 and PARITY_LOG 0 after      regs (reset_values, read_write_and_strobes,  --
reset, and SCRUB_ENABLE follows CTRL bit 5  parity_counters_and_scrub), top_registers
                                            (reassembly_registers)
Counters 24 to 30 through SNAPSHOT, the     regs (parity_counters_and_scrub),            --
error counters at 0 after reset             top_registers (parity_registers)
PARITY_LOG fields for every array and kind, regs (parity_log_fields, parity_log_random), ``parity_log_overflow``
the latest event kept with OVERFLOW, and    top_parity (log_overflow), top_registers
the clear by bit 31 alone                   (parity_registers)
Location of a filter event (filter,         top_parity, bloom_parity, cache_parity,      --
segment, word) and of a cache event (set,   cache_parity_large, cache_parity_layout,
way, word) in each build                    regs (c_header_agrees)
Causes PARITY_CORRECTED and PARITY_HARD     regs (interrupts), top_parity                ``cause_parity_corrected``,
with their enable bits and ``irq``          (set_bit_in_every_beat, both_shadows_hard,   ``cause_parity_hard``
                                            stuck_filter_bit), top_parity_cache
                                            (data_flip_refetch)
Repair and set of one word up to two cycles bloom_parity (repair_behind_set,             ``repair_and_set_same_word``
apart in either order, also a set taken as  set_behind_repair, set_two_behind_repair),
the scrub ends its visit of the word, the   top_parity (repair_meets_set)
later write taking the earlier data
Set and a probe of one word in one cycle,   bloom_parity                                 ``probe_failed_while_written``
the probe reading the old word and a        (probe_failure_in_written_segment)
failing one as set, with no count or log
entry (DR-34)
Scrub and a background clear, with no       bloom_parity (scrub_waits_for_clear),        ``scrub_waits_for_clear``
repair of the filter under clear and the    top_parity (flips_during_clear)
scrub waiting at the word
Repairs during REBUILD, SWAP and a key      top_parity (flips_during_rebuild,            --
rotation to bank B, with families and       flips_during_swap,
holds-bits flags as without them            flips_during_key_rotation)
Cache parity invalidation and an ADD or     cache_parity                                 ``scrub_meets_command_invalidation``
DELETE invalidation of one line, a few      (scrub_meets_command_invalidation),
cycles apart in either order                top_parity_cache (scrub_meets_invalidation)
Parity invalidations of a line with lookups cache_parity (data_parity_burst,             ``repairs_queued``
of it in flight and its refetch             random_parity)
outstanding, every lookup answered once
from a fill
Cache scrub and lookups, with no lookup     cache_parity (scrub_lookup_visits)           ``lookup_visits_scrub_line``
cycle taken, a hit on the pointer's line
counting as its visit, and a line that no
lookup reads holding the pointer
Reset at a repair, up to three cycles after top_parity (reset_during_repair)             --
it and at a random time after a flip,
leaving the log, counters and causes clear
and the word sound
Reset at each of the cycles from the write  top_parity                                   --
of a filter repair back to four cycles      (reset_at_repair_under_traffic)
before it, under traffic carrying the
signature, the word read as set before the
reset, zero in every RAM after the sweep,
every report matching after it, and the
repair at the same cycle in a last run
Lookup of a line swept across the cache     top_parity_cache                             --
scrub's finding of a failure in it, found   (lookup_meets_scrub_invalidation)
by the lookup, the scrub or both, each
match reported through one refetch, both
events counted with OVERFLOW
Lookup of another way of the set swept      top_parity_cache                             --
across the scrub's read of a failing line,  (neighbour_lookup_meets_scrub), cache_parity
answered from its own line                  (scrub_lookup_visits)
Failing hit on a line whose second fill is  cache_parity (retry_across_second_fill)      --
in flight, the retry served by a fill
issued after the invalidation
Packets and ADDs that wait for the sweep    top_parity (first_access_after_reset)        --
meet written words and give no parity event
SCRUB_ENABLE cleared at once and 400        top_parity (scrub_disabled_in_sweep)         --
cycles into the sweep, after the filter and
cache sweeps, after which no scrub pass
starts
Clearing write of PARITY_LOG and an event   regs (parity_log_clear_timing,               ``parity_clear_meets_event``
in one cycle, the event kept with VALID set parity_log_random), top_parity
and OVERFLOW clear, swept across the event  (log_clear_meets_event)
cycle at the top level
Filter and cache events in one cycle, the   regs (parity_log_fields,                     ``parity_events_tie``
cache event logged and OVERFLOW set         parity_log_clear_timing, parity_log_random)
Latency of a packet whose record read fails top_parity_cache (data_flip_refetch),        --
data parity while its other reads hit,      cache_parity (data_parity_retry_latency)
checked against 48 cycles plus two DRAM
latencies, and the retry four cycles behind
a plain miss
Line rate with both scrubs on, each scrub   top_parity_figures, top_parity_figures_large --
completing a whole pass in the run          (line_rate_scrub)
All-hit latency at 20 seeds with both       top_rate_match, top_rate_match_stream,       --
scrubs on from reset, each counting passes  top_rate_match_large,
during the sweep                            top_rate_match_stream_large (latency
                                            sweep cases)
Retire rate of the adversarial workload     top_figures (adversarial),                   --
with the cache scrub on, which takes no     top_parity_figures, top_parity_figures_large
lookup cycle (DR-37)                        (adversarial_scrub)
Filter scrub pass with the largest packets  top_parity_figures, top_parity_figures_large --
back to back, within the pass bound of each (filter_scrub_full_load, line_rate_scrub)
build (DR-38)
=========================================== ============================================ ===========================================

The figures with the scrub on are measured by top_parity_figures and
top_parity_figures_large, and each case fails when its figure misses its
target. bad_word_candidates compares CANDIDATES, with one filter word failing
in every read copy, against the model, which takes that word as all ones.

DRAM Channels
-------------

The table covers the two DRAM channels, the interleave, the wait lists and
the meetings that the channels add (specification sections 2, 8.3, 11, 13
and 15).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Record r read on channel r[0] at            axi_read, top_channels_large                 --
TABLE_BASE_c + 128 (r >> 1), and at
TABLE_BASE + 128 r in the one-channel build
Ring reads on channel 0 only under ID 127,  axi_read, top_channels_large                 --
fills of channel 1 under IDs below 64
Ring read and fill on channel 0 granted in  axi_read (arbitration_and_routing)           ``ring_passed_over``, ``fill_passed_over``
turn, each waiting at most one grant of the
other
Both words of a base captured when the fill axi_read, regs_channels                      ``base_write_in_flight``
is taken, a base write applying to the      (second_channel_base)
fills taken after it
TABLE_BASE1 read-write with strobes in the  regs (second_channel_base_one_channel,       --
two-channel builds, read as 0 with writes   cache_retired_register, high_counter_bank),
ignored in the one-channel build,           regs_channels (second_channel_base,
CACHE_RETIRED read-only, counters 31 to 35  second_channel_counters), top_registers
at 0x1F8 and 0x300, VERSION 0x0105          (channel_registers)
Miss on a full channel parked on its wait   cache, top_channels_large (full fill table)  ``park_on_full_table``, ``two_parked_in_one_cycle``, ``park_list_full``
list, both lanes parking in one cycle,
while hits and the other channel's misses
go on (DR-40)
Parked lookup re-entering when its channel  cache (lookup_beside_reentry),               ``reentry_hits``, ``reentry_merges``,
frees an entry, then hitting, merging or    top_channels_large (full fill table)         ``reentry_allocates``
allocating the freed entry ahead of a new
lookup of its channel
Lookup merging onto a fill in the cycle its cache (lookup_at_install_start),             ``merge_at_install_start``
install starts, served in the extended walk top_channels_large (lookup at install)
(DR-41)
Invalidation in the cycle a fill's install  cache (invalidate_at_install_start)          ``invalidation_at_install_start``
starts: the fill not installed, its waiters
served with its data
Records at one index of both channels in    cache (same_index_on_both_channels)          --
flight at once, each lookup joining only
its own channel's fill (DR-41)
Two lookups of one cold line back to back,  cache, top_channels_large (back-to-back cold ``miss_merged``
and on both lanes, on each channel: one     lookups)
read and one way (DR-41)
Fills of both channels completing in one    cache, top_channels_large                    ``both_channels_complete``
cycle, channel 0 installed first
Error response on one channel: its fill's   cache (error_fill), top_channels_large       ``fill_read_error``, ``cause_dram_error``
waiters end with the scan error, the other
channel's fills unaffected, each channel's
error counter and the one DRAM_ERROR cause
Stalled channel, AR held low and R          top_channels_large (stalled channel)         ``tracker_full``, ``reorder_full``
withheld: the other channel serves its
candidates until the reorder buffer or the
tracker is full, and every candidate
completes once when the channel moves again
(DR-40)
Set index skipping the channel bit, so the  cache_layout (set_occupancy_one_channel),                       --
records of one channel reach every set      top_channel_figures_large (fill rate with
(DR-43)                                     every record in one channel)
Fill rates with their breakdown of fills in top_channel_figures_large (fill rates)       --
flight, parked lookups and busy tracker
entries (DR-40, DR-42)
Every entry of the waiting pool in use, one cache, cache_layout, cache_large             ``wait_pool_full``
for each held fill of every channel and the (wait_pool_full)
rest taken by merged lookups: new lookups
held at the input, the last entry used, and
every lookup answered from its one read
Latency with misses within 48 cycles plus   top_figures (latency_miss),                  --
two DRAM latencies in both builds, also     top_figures_large (latency_miss),
with channels at 100 and 400 cycles         top_channel_figures_large
=========================================== ============================================ ===========================================

Policing
--------

The table covers per-group policing (specification section 16).

=========================================== ============================================ ===========================================
Feature                                     Tests                                        Cover points
=========================================== ============================================ ===========================================
Packet charged to the lowest group set in   top_police (masks, interleaved_groups),      ``cover_dropped_packet``,
both its mask and POLICE_ENABLE, a mask     ingress, collector                           ``cover_open_packet``
whose lowest group is not enabled, an empty
mask dropped with no flag or count, an open
packet (DR-44)
Hits beyond the level dropped in collector  top_police_large (full_beats_large),         ``police_exceed_by_one``,
order, exceeding the level by one, by many  top_police (full_beats), collector           ``police_drop_whole_beat``
and by all in 256-hit beats (DR-51)
Refills of beats without hits carried by    top_police (full_beats, interleaved_groups), ``police_refill_across_beats``
the next queued beat, across beats and      collector
packets, capped at the burst
Level of the packet in flight forwarded to  collector, top_police (interleaved_groups)   ``police_group_forward``
a following packet of the same group
(DR-46)
A non-last beat with no budget skipped at   collector, top_police_figures (replay)       ``police_skip_beat``,
the load, costing no cycle (DR-45)                                                       ``police_skip_at_packet_end``
Enable, rate and burst writes under         top_police (writes_under_traffic), ingress,  ``police_fresh_start``,
traffic: packets after the write's response regs                                         ``cover_fresh_packet``,
exact, a lowered burst capping the level at                                              ``cover_charged_after_fresh``
the first packet that took it, enabling
starting at the burst (DR-47, DR-50)
POLICED flag in the report header, first-   top_police (first_match_policed,             ``report_policed_flag``,
match mode and the 16-match cap on a        first_match_and_cap), release                ``cover_top_policed_report``
policed packet
A packet whose hits were all dropped        top_police (masks, zero_byte_packet)         ``rate_match_lowered``
lowered in the rate match, a zero-byte
packet
Held segment charged when it enters the     top_police (held_segment)                    --
scanner
Beat that read a failing filter word keeps  top_police (flipped_filter_bit), collector,  ``police_failing_beat``,
every hit and spends nothing (DR-49)        bloom_parity                                 ``beat_failing_to_collector``
ADD under traffic with policing on:         top_police (add_under_traffic)               --
unflagged reports exact, flagged reports
true matches only (DR-47)
Reset under policing from a random start,   top_police (reset_under_policing)            --
an access in the first cycle after reset,
levels back to 0
POLICED_PACKETS and DROPPED_g against the   top_police (every case), top_police_figures, --
model, CANDIDATES of kept hits only         top_police_figures_large
Policed suffix replay at line rate, the     top_police_figures,                          --
replay under 16 signature IDs, the line-    top_police_figures_large,
rate workload policed at four times its     top_police_replay_ids_large,
density, and the all-hit latency sweeps     top_police_line_rate_large,
with policing on (DR-45, DR-48)             top_police_latency_large,
                                            top_police_latency_stream_large
No beat emits more candidates than the      make formal (police_level, police_flag,      --
whole part of its level, and a packet that  police_reach)
lost a hit is flagged
=========================================== ============================================ ===========================================

Timing Figures
--------------

The latency, line-rate, candidate-rate and ADD-cost figures of the
specification (section 15) are measured by top_figures, top_figures_large,
top_line_rate_large, top_line_rate_long_large, tracker (two_records_rate,
latency), release (retire_rate, egress_throughput) and add_cost. They carry
no cover point, because each test fails when its figure is missed.

Cover Points
============

Each cover point is a ``cover property`` in the bound checker of the unit
that it observes, and is counted over every instance and every test. The
table lists them by checker.

================================ ============================================= ============================================================
Checker                          Cover point                                   Hit when
================================ ============================================= ============================================================
``dmsn_ingress_checker``         ``sequence_gap``                              A packet counts in SEQUENCE_GAPS
\                                ``oversize_cut``                              A packet counts in OVERSIZE_PACKETS
\                                ``carried_bytes``                             A first beat carries bytes of its flow
\                                ``carried_bytes_full``                        A first beat carries 63 bytes
\                                ``empty_packet``                              A first beat is the last and has no byte
\                                ``fault_keep_before_last``                    A beat before the last has a ``tkeep`` bit clear
\                                ``fault_keep_hole``                           A last beat has a hole in ``tkeep``
\                                ``fault_sideband_changed``                    A later beat's flow, seq, stream or groups differ
\                                ``fault_eos``                                 ``eos`` differs from ``tlast``
\                                ``fault_flow_range``                          A stream packet names a flow out of range
\                                ``collector_backpressure``                    ``tvalid`` is high with no collector credit left
\                                ``tags_exhausted``                            A first beat waits with no free tag
\                                ``history_full``                              A first beat waits with fewer than two free lines
\                                ``rate_match_hold``                           A first beat waits while unpaid charges exceed the allowance
\                                ``rate_match_lowered``                        The collector lowers a charge
\                                ``rate_match_settled``                        Release settles a charge
\                                ``rate_match_settle_meets_lower``             A lowering and a settlement in one cycle
\                                ``cover_ingress_fill_request``                A scanned segment fills its flow's hole
\                                ``cover_ingress_flush_request``               A scanned segment passes its flow's hole
\                                ``cover_ingress_released_accepted``           A released first beat is accepted
\                                ``cover_ingress_input_waiting_for_release``   ``tvalid`` is high while a release is pending
\                                ``input_waits_for_decision``                  ``tvalid`` is high while a holding flow's segment awaits its
                                                                               decision
``dmsn_ingress_hold_checker``    ``cover_ingress_hold_new``                    A segment is held for a flow that holds nothing
\                                ``cover_ingress_hold_append``                 A contiguous segment is held behind others
\                                ``cover_ingress_join``                        A segment joins a release
\                                ``cover_ingress_refuse_join``                 A refused segment starts a flush of its flow
\                                ``cover_ingress_off_join``                    A segment of a holding flow classed with reassembly off joins
\                                ``cover_ingress_refused_no_entry``            A hold is refused for want of a hole entry
\                                ``cover_ingress_refused_no_room``             A contiguous hold is refused for room
``dmsn_ingress_context_checker`` ``cover_ingress_behind_unchanged``            A segment behind leaves the context unchanged
\                                ``cover_ingress_behind_restart``              A segment behind restarts the context at its end
\                                ``cover_ingress_zero_bytes``                  A zero-byte segment leaves the context unchanged
``dmsn_ingress_police_checker``  ``cover_dropped_packet``                      A packet with an empty mask is accepted
\                                ``cover_open_packet``                         A packet with no enabled group in its mask is accepted
\                                ``cover_fresh_packet``                        A charged packet takes a fresh group
\                                ``cover_charged_after_fresh``                 A charged packet starts from its group's stored level
``dmsn_ingress_rate_checker``    ``rate_match_within_allowance``               A last beat is accepted with unpaid charges at the allowance
``dmsn_rate_match_checker``      ``lowered_at_head``                           A lowering reaches the oldest unpaid charge
\                                ``lowered_after_paid``                        A lowering finds its charge repaid
\                                ``settled_at_head``                           A settlement reaches the oldest unpaid charge
\                                ``settled_after_paid``                        A settlement finds its charge repaid
\                                ``two_pending``                               Two charges wait for stage 3
\                                ``pending_repaid``                            A charge leaves stage 3 partly repaid
\                                ``accept_with_unpaid``                        A last beat is accepted with charges unpaid
\                                ``accept_in_miss_allowance``                  A last beat is accepted during a fill with unpaid charges
                                                                               past the output allowance
``dmsn_collector_checker``       ``reorder_full``                              Every reorder slot is held
\                                ``tracker_backpressure``                      A candidate waits on the tracker
\                                ``end_mark``                                  A bare end mark is sent
\                                ``police_exceed_by_one``                      A charged beat's hits exceed its level by one
\                                ``police_drop_whole_beat``                    A charged beat drops every hit
\                                ``police_skip_beat``                          A load skips a charged beat with no budget
\                                ``police_skip_at_packet_end``                 A skip is taken as the packet before it ends
``dmsn_police_checker``          ``police_refill_across_beats``                A queued beat carries the refill of an unqueued beat
\                                ``police_group_forward``                      A packet takes the level of the packet before it, of its
                                                                               group
\                                ``police_fresh_start``                        A fresh packet starts at its burst
\                                ``police_failing_beat``                       A charged beat with the failing mark keeps its hits
``dmsn_tracker_checker``         ``tracker_full``                              A candidate waits with every tracker entry in use
\                                ``extension_walk``                            A candidate goes on to an extension row
\                                ``chain_limit_error``                         A candidate reaches CHAIN_LIMIT with rows left
\                                ``case_pair_fetched``                         A row has agreeing case-sensitive and case-insensitive slots
                                                                               for one candidate
\                                ``two_lane_lookup``                           Two lookups of one candidate are taken together
\                                ``match_drain``                               Release drains IDs beyond the first two
\                                ``row_write_meets_lookup``                    A bucket row write meets a waiting candidate
``dmsn_cache_checker``           ``reset_during_retry``                        ``rst_n`` falls between a failing hit and the replay of its
                                                                               retried lookup
``dmsn_cache_fill_checker``      ``miss_merged``                               A lane 0 miss joins a fill already out
\                                ``invalidate_waited_line``                    An invalidation turns a fill stale before it returns
\                                ``invalidate_returned_fill``                  An invalidation turns a returned fill stale before it is
                                                                               installed
\                                ``fill_table_full``                           No fill entry is free
\                                ``wait_pool_full``                            No entry of the waiting pool is free
\                                ``fill_error_waits``                          A fill holds an error response
\                                ``park_on_full_table``                        A lookup parks while its channel has no fill entry free
\                                ``park_list_full``                            A channel's wait list holds ``CHANNEL_WAITS`` lookups
\                                ``two_parked_in_one_cycle``                   Both lanes park on one channel's wait list in one cycle
\                                ``reentry_taken``                             A parked lookup re-enters from its channel's wait list
\                                ``reentry_hits``                              A lookup re-entering from a wait list hits
\                                ``reentry_merges``                            A lookup re-entering from a wait list merges onto a fill
\                                ``reentry_allocates``                         A lookup re-entering from a wait list allocates a fill entry
\                                ``merge_at_install_start``                    A lookup merges onto a fill in the cycle its install starts
\                                ``invalidation_at_install_start``             An invalidation marks a fill stale in the cycle its install
                                                                               starts
\                                ``both_channels_complete``                    Fills of both channels return their last beat in one cycle
``dmsn_cache_parity_checker``    ``tag_failure_on_lookup``                     A lookup lane finds a tag entry of its set failing
\                                ``data_failure_retried_from_fill``            A retried lookup that missed reaches the comparator without
                                                                               error
\                                ``data_failure_twice``                        A retried lookup hits failing data again
\                                ``scrub_tag_failure``                         The scrub finds a tag entry failing
\                                ``scrub_data_failure``                        The scrub finds a data word failing
\                                ``scrub_meets_command_invalidation``          A scrub invalidation and a command invalidation of one
                                                                               record are in the tag stage in consecutive cycles
\                                ``lookup_visits_scrub_line``                  A lookup hits the line at the scrub pointer
\                                ``retry_waits_for_fill``                      A parity invalidation is taken with no fill entry free
\                                ``repairs_queued``                            Three or more parity repairs wait in the queue
\                                ``scrub_pass_done``                           A cache scrub pass completes
\                                ``way_retired``                               A failing data check retires a suspect way
``dmsn_fifo_dual_checker``       ``two_pushes``                                A dual-push FIFO takes two pushes in one cycle
``dmsn_compare_checker``         ``match_in_carried_bytes``                    A match starts in the carried bytes
\                                ``match_from_earlier_beat``                   A match starts in an earlier beat of the packet
\                                ``nocase_match``                              A case-insensitive record matches
\                                ``malformed_record``                          A record read without error gives an error result
\                                ``read_error_record``                         A record arrives with a read error
``dmsn_release_checker``         ``report_cap_overflow``                       A report lists 16 matches and sets overflow
\                                ``first_match_overflow``                      A report lists one match and sets overflow
\                                ``report_gap``                                A report sets the gap flag
\                                ``report_scan_error``                         A report sets the scan-error flag
\                                ``report_oversize``                           A report sets the oversize flag
\                                ``report_policed_flag``                       A report header carries the policed bit
\                                ``output_backpressure``                       ``m_axis_tvalid`` is high with ``m_axis_tready`` low
``dmsn_axi_read_checker``        ``fill_read_error``                           A record fill beat returns an error response
\                                ``ring_read_error``                           A ring read beat returns an error response
\                                ``fill_passed_over``                          A waiting fill is passed over for a ring read
\                                ``ring_passed_over``                          A waiting ring read is passed over for a fill
\                                ``base_write_in_flight``                      A table base write lands while a fill request waits between
                                                                               its two address stages
``dmsn_command_cover``           ``done_nop``                                  A NOP completes
\                                ``done_add_home_row``                         An ADD without the new row flag completes
\                                ``done_add_new_row``                          An ADD with a new extension row completes
\                                ``done_delete``                               A DELETE completes
\                                ``done_unlink_slot``                          An UNLINK of a slot completes
\                                ``done_unlink_row``                           An UNLINK of an extension row completes
\                                ``done_rebuild``                              A REBUILD completes
\                                ``done_insert``                               An INSERT completes
\                                ``done_swap``                                 A SWAP completes
\                                ``done_commit``                               A descriptor with commit completes
\                                ``failed_opcode``                             STATUS.ERROR takes code 1 (OPCODE)
\                                ``failed_head``                               STATUS.ERROR takes code 2 (HEAD)
\                                ``failed_generation``                         STATUS.ERROR takes code 3 (GENERATION)
\                                ``failed_ring_read``                          STATUS.ERROR takes code 4 (RING_READ)
\                                ``failed_full``                               STATUS.ERROR takes code 5 (FULL)
\                                ``failed_not_found``                          STATUS.ERROR takes code 6 (NOT_FOUND)
\                                ``failed_class``                              STATUS.ERROR takes code 7 (CLASS)
\                                ``failed_rebuild``                            STATUS.ERROR takes code 8 (REBUILD)
\                                ``failed_flags``                              STATUS.ERROR takes code 9 (FLAGS)
\                                ``failed_row``                                STATUS.ERROR takes code 10 (ROW)
\                                ``failed_parity``                             STATUS.ERROR takes code 11 (PARITY)
\                                ``restart_after_failure``                     ENGINE_RESTART is written while the engine is stopped
\                                ``failed_row_in_use``                         STATUS.ERROR takes ROW for a new-row ADD on a row in use
\                                ``failed_row_unlink_free``                    STATUS.ERROR takes ROW for a row unlink of a free row
\                                ``key_flush_with_prefetch``                   A key flush drops descriptors from the prefetch buffer
\                                ``key_flush_while_executing``                 A key flush arrives while a descriptor executes
\                                ``done_rebuild_after_clear``                  A REBUILD completes after waiting for the spare's clear
\                                ``done_rebuild_family_b``                     A REBUILD naming family B completes
\                                ``done_add_rebuilding_class``                 An ADD to the class under rebuild completes
\                                ``done_add_during_clear``                     An ADD completes while a background clear runs
\                                ``failed_parity_add_new_row``                 An ADD with new row fails with PARITY
\                                ``failed_parity_insert``                      An INSERT fails with PARITY
\                                ``set_refused_after_passed``                  A set of an ADD passes and the next set is refused in the
                                                                               following cycle
``dmsn_regs_cover``              ``write_slverr``                              A write is answered with SLVERR
\                                ``read_slverr``                               A read is answered with SLVERR
\                                ``reassembly_turned_off``                     A CTRL write clears REASSEMBLY
\                                ``parity_log_overflow``                       A parity event arrives while PARITY_LOG is valid and not
                                                                               cleared
\                                ``parity_events_tie``                         Both units report a parity event in one cycle
\                                ``parity_clear_meets_event``                  A parity event meets the clearing write of a valid
                                                                               PARITY_LOG
\                                ``scrub_turned_off``                          A CTRL write clears SCRUB_ENABLE
``dmsn_regs_interrupts_cover``   ``cause_scan_error``                          The SCAN_ERROR cause is raised
\                                ``cause_descriptor_failed``                   The DESCRIPTOR_FAILED cause is raised
\                                ``cause_drain_reached``                       OLDEST_GEN has reached DRAIN_GEN
\                                ``cause_protocol_fault``                      The PROTOCOL_FAULT cause is raised
\                                ``cause_dram_error``                          The DRAM_ERROR cause is raised
\                                ``cause_parity_corrected``                    The PARITY_CORRECTED cause is raised
\                                ``cause_parity_hard``                         The PARITY_HARD cause is raised
\                                ``irq_raised``                                ``irq`` is high
``dmsn_regs_keys_cover``         ``key_write_refused``                         A key write is refused because its bank is in use
\                                ``key_write_bank_a``                          A key write to bank A is accepted
\                                ``key_write_bank_b``                          A key write to bank B is accepted
\                                ``key_write_other_bank_in_use``               A key write is accepted while the other bank is in use
``dmsn_hash_checker``            ``family_b_probe``                            A valid beat has a class on family B
\                                ``mixed_families``                            A valid beat uses both families
\                                ``all_family_b``                              A valid beat has every class on family B
``dmsn_bloom_write_checker``     ``set_during_clear``                          A set is accepted while a background clear runs
\                                ``family_to_b``                               A filter's family changes to B
\                                ``clear_completed``                           A clear other than the reset sweep completes
``dmsn_bloom_probe_checker``     ``family_b_probe``                            A beat probes a family-B filter
\                                ``probe_forced_hit``                          A probe reads a failing word whose probed bit is clear
\                                ``probe_failed_while_written``                A probe read fails in a segment written in that cycle
\                                ``beat_failing_to_collector``                 A beat reaches the collector with the failing mark
``dmsn_bloom_scrub_checker``     ``scrub_pass_completed``                      A filter scrub pass completes
``dmsn_bloom_repair_checker``    ``scrub_waits_for_clear``                     The scrub waits at its word for a background clear
\                                ``reset_during_repair``                       ``rst_n`` falls while a filter repair is under way
``dmsn_bloom_parity_checker``    ``repair_from_shadow_a``                      A repair writes a segment from shadow A
\                                ``repair_from_shadow_b``                      A repair writes a segment from shadow B
\                                ``hard_both_shadows``                         A repair finds both shadows of a segment failing
\                                ``hard_after_repair``                         A segment fails again in the visit after its repair
\                                ``hard_after_checked_repair``                 A segment is reported hard after a check of its repaired
                                                                               word failed
\                                ``set_failed``                                A set is reported failed
\                                ``repair_and_set_same_word``                  A set and a repair of one word are taken in consecutive
                                                                               cycles
\                                ``set_hard_logged_once``                      A set that finds both shadows failed is logged ON_SET
\                                ``repair_hard_logged_here``                   A repair that finds both shadows failed is logged HARD at
                                                                               its segment and word
\                                ``again_hard_logged_here``                    A segment failing again after its repair is logged HARD at
                                                                               its segment and word
\                                ``filter_hard_step``                          FILTER_HARD counts the hard errors of one cycle
\                                ``reset_during_repair_write``                 ``rst_n`` falls with a repair write in the pipeline
``dmsn_top_checker``             ``rebuild_under_traffic``                     A REBUILD runs with a beat in the front pipeline or a packet
                                                                               in progress
\                                ``insert_under_traffic``                      An INSERT runs likewise
\                                ``swap_under_traffic``                        A SWAP runs likewise
\                                ``swap_waits_for_packet``                     A SWAP waits while a packet in progress holds the old map
\                                ``delete_during_fill``                        A DELETE turns a fill stale
\                                ``key_write_under_traffic``                   A key write is accepted with a beat in the front pipeline or
                                                                               a packet in progress
\                                ``reset_under_traffic``                       ``rst_n`` falls with a packet in progress or output pending
\                                ``reset_during_rebuild``                      ``rst_n`` falls during a rebuild with a packet in progress
\                                ``set_refused_under_traffic``                 A set is refused with a beat in the front pipeline or a
                                                                               packet in progress
\                                ``parity_events_in_one_cycle``                The filter and the cache report a parity event in one cycle
\                                ``filter_event_under_traffic``                The filter reports a parity event with a beat in the front
                                                                               pipeline or a packet in progress
\                                ``cache_event_during_fill``                   The cache reports a parity event while a fill is outstanding
\                                ``scrub_off_under_traffic``                   SCRUB_ENABLE is clear after the sweep with a beat in the
                                                                               front pipeline or a packet in progress
\                                ``cover_top_held_report``                     A report with the held flag leaves
\                                ``cover_top_release_ahead_of_input``          A released packet is scanned while input waits
\                                ``cover_top_policed_report``                  A report with the POLICED flag leaves
``dmsn_reassembly_checker``      ``cover_reassembly_hold``                     A hold creates a hole entry
\                                ``cover_reassembly_append``                   A hold appends to a holding entry
\                                ``cover_reassembly_join``                     A segment joins a releasing entry
\                                ``cover_reassembly_refuse_join``              A refused segment starts a flush and joins it
\                                ``cover_reassembly_fill_release``             An entry is released after a filled hole
\                                ``cover_reassembly_flush_release``            An entry is released as a flush
\                                ``cover_reassembly_timeout_flush``            The age scan flushes an entry
\                                ``cover_reassembly_flush_all``                Turning reassembly off flushes a holding entry
\                                ``cover_reassembly_line_boundary``            Released beats cross a line with no bubble
\                                ``cover_reassembly_segment_boundary``         Released beats cross a segment with no bubble
\                                ``cover_reassembly_admission_limit``          A hold is refused at the admission level
\                                ``cover_reassembly_join_at_limit``            A join takes the reserve
\                                ``cover_reassembly_descriptors_exhausted``    Every descriptor is in use
\                                ``cover_reassembly_entries_exhausted``        Every hole entry is in use
================================ ============================================= ============================================================

Directed Cover Points
=====================

``make coverage`` fails while any cover point is not hit. Every cover point
is hit in the measured run (Damson-DPI RTL Coverage, section 5). The two
points of the descriptor field checks need the directed stimulus in the
table, which no random test gives.

=========================== ======================================================================
Cover point                 Stimulus
=========================== ======================================================================
``failed_flags``            top_descriptor (flag_checks) posts, one at a time with a restart
                            between them, ADD with each flag bit of 4 to 7, NOP with bit 7, new
                            row on every opcode but ADD and on ADD with row 0xFFFF, row unlink
                            on every opcode but UNLINK and on UNLINK with row 0xFFFF, and both
                            flags together on ADD and UNLINK. Each must stop the engine with
                            STATUS.ERROR 9 before any of its effects. top_descriptor
                            (code_order) adds FLAGS ahead of GENERATION, CLASS, ROW and
                            REBUILD.
``failed_row``              top_descriptor (row_checks) posts ADD, ADD with new row, UNLINK of a
                            slot and UNLINK with row unlink, each with a row or expected head
                            out of range: 0x400 (the first number past the extension rows),
                            0xFFFE, or a number that wraps onto a row of the build. Each must
                            stop the engine with STATUS.ERROR 10, and ADD with new row to row
                            0x3FF must complete. top_descriptor (code_order) adds ROW ahead of
                            HEAD and NOT_FOUND.
=========================== ======================================================================

Lint and Format
===============

``make lint`` runs Verilator with ``-Wall`` and slang on each build with its
checkers, and then the format check. Every SystemVerilog file of ``rtl/``,
``formal/``, ``syn/`` and ``dv/`` must parse (``verible-verilog-syntax``) and
must be left unchanged by ``verible-verilog-format --verify`` with the flags in
``lint/verible_format.flags``, which are the formatter's defaults written out.
The syntax check runs first, because the formatter's verify mode passes a
file that it cannot parse. The lint waivers are listed with their reasons in
``lint/verilator.vlt`` and the Makefile.

A format fence (``verilog_format: off`` and ``on``) keeps a span of a file as
written. The table lists every fence.

========================= ============================= ==========================================
File                      Span                          Reason
========================= ============================= ==========================================
``rtl/dmsn_hash_pkg.sv``  ``BUCKET_MATRIX`` and         The formatter would put one 22-bit
                          ``CLASS_CONSTANT``            constant a line and lose the table's
                                                        columns. The generator writes the fence
========================= ============================= ==========================================
