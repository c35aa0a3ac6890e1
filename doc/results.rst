==================
Damson-DPI Results
==================

.. sectnum::

These are the measured figures of release 1.6 of Damson-DPI, whose VERSION
register reads 0x0106. Each figure was measured by the test named beside it,
and its make target runs that test on the simulator. The test figures are
from the coverage run of ``make ci`` in a clean clone of the release, which
runs the same tests on Verilator. Targets are those of the requirements.
Where none is set, the figure is marked as measured or recorded. Policing is
off in every figure outside section Policing.

Performance
===========

Line Rate
---------

The line-rate workload runs for 20,000 cycles with random payloads of 64 to
9,216 bytes, 16,384 signatures and DRAM at 250 cycles. The table gives the
share of beats accepted without backpressure on it and on its variants.

============================================== ======= ================ ================================================
Workload                                       Target  Measured         Make target
============================================== ======= ================ ================================================
Line-rate workload, large                      >= 98%  98.44%           ``make test-top_line_rate_large``
Line-rate workload, small                      >= 98%  98.60%           ``make test-top_figures`` (line_rate)
DRAM out of order in 100 to 400 cycles, small  >= 98%  98.56%           ``make test-top_figures``
                                                                        (line_rate_out_of_order)
12,000 signatures of 16 bytes or more, small   >= 98%  98.56%           ``make test-top_figures``
                                                                        (line_rate_long_signatures)
12,000 signatures of 16 bytes or more, large   >= 98%  98.83%           ``make test-top_line_rate_long_large``
Random keys in both banks, small / large       >= 98%  98.57% / 98.45%  ``make test-top_keys`` (line_rate_random_keys),
                                                                        ``make test-top_line_rate_keys_large``
============================================== ======= ================ ================================================

Latency
-------

Latency is counted from the cycle in which a packet's last beat enters to
the cycle in which it leaves. When every candidate of the packet hits the
record cache, the target is 48 cycles. The table gives the figures with
every record cached. The latency workload at 20 seeds runs with both scrubs
on and passing, and its figure is that of the worst packet.

=================================================== ============= ============== ================================================
Workload                                            Target        Small / large  Make target
=================================================== ============= ============== ================================================
Latency workload                                    <= 48 cycles  44 / 43        ``make test-top_figures``,
                                                                                 ``make test-top_figures_large``
Same, 20 seeds, packet and stream form              <= 48 cycles  47 / 48        ``make test-top_rate_match``,
                                                                                 ``make test-top_rate_match_stream``,
                                                                                 ``make test-top_rate_match_large``,
                                                                                 ``make test-top_rate_match_stream_large``
                                                                                 (latency_sweep_seeds cases)
Seed that missed in release 1.2, reassembly on      <= 48 cycles  44 / 45        ``make test-top_reassembly_figures``,
                                                                                 ``make test-top_reassembly_figures_large``
                                                                                 (latency_hit)
In-order stream segments, reassembly on             <= 48 cycles  43 / 44        ``make test-top_reassembly_figures``,
                                                                                 ``make test-top_reassembly_figures_large``
                                                                                 (latency_hit_stream)
Largest candidate burst, then a one-beat packet     <= 48 cycles  43 / 43        ``make test-top_rate_match``,
                                                                                 ``make test-top_rate_match_large``
                                                                                 (burst_then_short)
One-beat packets with the largest reports allowed   <= 48 cycles  46 / 47        ``make test-top_rate_match``,
                                                                                 ``make test-top_rate_match_large``
                                                                                 (short_reports)
Case-variant pairs, one or two matches a candidate  <= 48 cycles  41 / 39        ``make test-top_rate_match``,
                                                                                 ``make test-top_rate_match_large``
                                                                                 (settle_up)
=================================================== ============= ============== ================================================

The reports of the case-variant pairs are checked. With misses, the target
is 48 cycles plus two DRAM latencies. The table gives the figure with DRAM
at 250 cycles. Section DRAM Channels gives it at other latencies.

=================================================== ============= ============== ================================================
Workload                                            Target        Small / large  Make target
=================================================== ============= ============== ================================================
Latency workload with misses, DRAM at 250 cycles    <= 548 cycles 306 / 304      ``make test-top_figures``,
                                                                                 ``make test-top_figures_large``
=================================================== ============= ============== ================================================

Adversarial Load
----------------

When every position is a true match, no candidate may be lost and the engine
must retire at least one candidate a cycle. The table gives the candidates
retired a cycle.

=================================================== ====== ============== ================================================
Workload                                            Target Small / large  Make target
=================================================== ====== ============== ================================================
Every position a match                              >= 1   1.000 / 1.000  ``make test-top_figures``,
                                                                          ``make test-top_figures_large``
=================================================== ====== ============== ================================================

No candidate was lost in either build. Section Parity and Scrub gives the
figure with the scrubs on.

Filter Accuracy
---------------

With 2,048 signatures per class, the probe false-positive rate on random
payload must be within 15% of 5.75e-4. The filters of the large and small
builds have the same classes and segments, and the test runs the filter of
the small build. The table gives the measured rate.

============================== ============== ========= ================================================
Keys                           Target         Measured  Make target
============================== ============== ========= ================================================
Loaded key                     5.75e-4 +- 15% 5.92e-4   ``make test-filter_accuracy``
                                                        (false_positive_rate)
Random keys in both banks      5.75e-4 +- 15% 6.15e-4   ``make test-filter_accuracy``
                                                        (keyed_false_positive_rate)
============================== ============== ========= ================================================

Hash Collision Attack
---------------------

The collision payload targets classes 12 and 16 under the known key. After
rotation to a random key, the same payload must raise no more candidates
than normal traffic, and the port must accept at least 98% of beats. The
suffix-replay payload repeats a loaded class key and is listed in Damson-DPI
Known Issues, section Weaknesses. The table gives the figures of the large
build.

=========================================== ================ ================= ============== ================================================
Payload                                     Target           Candidates a beat Beats accepted Make target
=========================================== ================ ================= ============== ================================================
Collision payload, known key                port throttled   2.83              35.29%         ``make test-top_attack_large``
                                                                                              (collision_attack)
Same payload after rotation to a random key >= 98%, normal   0.54              99.10%         ``make test-top_attack_large``
                                            candidate rate                                    (collision_attack)
Suffix-replay payload under a random key    measured         29.9              3.05%          ``make test-top_attack_large`` (suffix_replay)
=========================================== ================ ================= ============== ================================================

Update Cost
-----------

One ADD may cost at most 32 cycles of command-engine time, including the
wait for its sets to report. The unit test runs the command engine of the
small build. The table gives the engine cycles of an ADD. Section Parity and
Scrub gives the cost of an ADD whose shadow word fails.

==================================== ======= ================= ==========================
ADD                                  Target  Measured          Make target
==================================== ======= ================= ==========================
Any ADD                              <= 32   20 max, 16.5 mean ``make test-add_cost``
Right after a REBUILD                <= 32   17 max            ``make test-add_cost``
To the class under rebuild           <= 32   18 max            ``make test-add_cost``
==================================== ======= ================= ==========================

Reassembly
==========

The table gives the share of beats accepted on the line-rate workload with
reassembly on. A segment that arrives ahead of its flow's expected sequence
is held, and the share of beats held is given for the reordered runs.

======================================== ====== ========= ================ ============ ================================================
Segment order                            Build  Target    Beats accepted   Beats held   Make target
======================================== ====== ========= ================ ============ ================================================
In order                                 small  >= 98%    98.57%                        ``make test-top_reassembly_figures`` (line_rate)
In order                                 large  >= 98%    98.12%                        ``make test-top_reassembly_figures_large``
                                                                                        (line_rate)
1% swapped with their neighbour          small  recorded  97.05%           1.46%        ``make test-top_reassembly_figures``
5% swapped with their neighbour          small  recorded  93.98%           4.79%        ``make test-top_reassembly_figures``
1% swapped with their neighbour          large  recorded  97.63%           0.36%        ``make test-top_reassembly_figures_reordered_large``
5% swapped with their neighbour          large  recorded  95.31%           2.86%        ``make test-top_reassembly_figures_reordered_large``
======================================== ====== ========= ================ ============ ================================================

Section Latency gives the latency with reassembly on.

Policing
========

In the replay runs, the suffix of one loaded key is replayed as a quarter of
the payload bytes, its rule group is policed at 4 candidates per 256 bytes
with a burst of 4, and the other groups carry the line-rate workload. In the
second run the replayed literal is loaded under 16 signature IDs. In the
line-rate run every group is policed at four times its own mean candidate
density. The table gives the share of beats accepted.

================================== ========================== ================ ================================================
Run                                Target                     Small / large    Make target
================================== ========================== ================ ================================================
Replay                             >= 98%, every report as    98.36% / 98.33%  ``make test-top_police_figures`` (replay),
                                   the model predicts                          ``make test-top_police_figures_large``
Replay under 16 signature IDs      measured                   95.27% / 60.04%  ``make test-top_police_figures``
                                                                               (replay_sixteen_ids),
                                                                               ``make test-top_police_replay_ids_large``
Line rate, every group policed     >= 98%, none flagged       98.18% / 98.22%  ``make test-top_police_figures`` (line_rate),
                                                                               ``make test-top_police_line_rate_large``
================================== ========================== ================ ================================================

In the replay run every report, flag and counter was as the model predicted,
and in the line-rate run no packet was flagged. The latency workload at 20
seeds was also run in packet and stream form with policing on, at rates that
flag nothing. The table gives the worst packet.

================================== ========================== ================ ================================================
Run                                Target                     Small / large    Make target
================================== ========================== ================ ================================================
Latency, policing on               <= 48 cycles, none flagged 47 / 48, none    ``make test-top_police_figures`` (latency_seeds),
                                                              flagged          ``make test-top_police_latency_large``,
                                                                               ``make test-top_police_latency_stream_large``
================================== ========================== ================ ================================================

Parity and Scrub
================

The filter scrub reads every filter word in idle read cycles, and the cache
scrub reads every cached record. The table gives the cycles of one pass. At
full load 9,216-byte packets are sent back to back, and the bounds of the
filter scrub are those that the specification derives.

========================================== ====================== ================ ========================================================
Scrub pass                                 Target, small / large  Small / large    Make target
========================================== ====================== ================ ========================================================
Filter scrub at line rate                  measured               37,044 / 16,548  ``make test-top_parity_figures``,
                                                                                   ``make test-top_parity_figures_large``
                                                                                   (line_rate_scrub)
Filter scrub at full load                  <= 147,968 / 37,376    74,304 / 36,992  ``make test-top_parity_figures``,
                                                                                   ``make test-top_parity_figures_large``
                                                                                   (filter_scrub_full_load)
Cache scrub, no lookups                    256 / 1,024            256 / 1,024      ``make test-top_parity_figures``,
                                                                                   ``make test-top_parity_figures_large``
                                                                                   (cache_scrub_passes)
Cache scrub, light load, mean              256 / 1,024            256 / 1,025      ``make test-top_parity_figures``,
                                                                                   ``make test-top_parity_figures_large``
                                                                                   (cache_scrub_passes)
Cache scrub, light load, largest           256 / 1,024            264 / 1,032      ``make test-top_parity_figures``,
                                                                                   ``make test-top_parity_figures_large``
                                                                                   (cache_scrub_passes)
========================================== ====================== ================ ========================================================

At line rate each run made one whole pass of the filter scrub. The table
gives the performance figures with the scrubs on.

================================================== ======== ================ ========================================================
Workload                                           Target   Small / large    Make target
================================================== ======== ================ ========================================================
Line-rate workload                                 >= 98%   98.35% / 98.43%  ``make test-top_parity_figures``,
                                                                             ``make test-top_parity_figures_large``
                                                                             (line_rate_scrub)
Candidates retired a cycle, every position a match >= 1     1.000 / 1.000    ``make test-top_parity_figures``,
                                                                             ``make test-top_parity_figures_large``
                                                                             (adversarial_scrub)
================================================== ======== ================ ========================================================

The tests cause failures by flipping stored bits. A filter word that fails
in every copy reads as set, which adds candidates. The table gives the extra
candidates over about 70 KB of payload, and the cost of an ADD whose shadow
word A or B fails, counted from the descriptor read to the interrupt.

====================================== ==================== ================================ ========================================================
Failure                                Target               Small / large                    Make target
====================================== ==================== ================================ ========================================================
Filter word failing in every copy      measured             +1 / +1 (model +1)               ``make test-top_parity_figures``,
                                                                                             ``make test-top_parity_figures_large``
                                                                                             (bad_word_candidates)
Shadow word of an ADD failing          <= 32 engine cycles  23 / 23 (23 without the failure) ``make test-top_parity_figures``,
                                                                                             ``make test-top_parity_figures_large``
                                                                                             (add_cost_failed_shadow)
====================================== ==================== ================================ ========================================================

The table gives the failure cases of the small build. The latency cases run
with DRAM at 200 cycles on a packet whose cached record fails data parity.

====================================== ==================== ================================ ========================================================
Failure                                Target               Measured                         Make target
====================================== ==================== ================================ ========================================================
Flipped shadow word, cost of an ADD    <= 32 engine cycles  14                               ``make test-top_parity`` (shadow_flip_add_cost)
Stuck data bit in a cached line        retired, exact       4 data failures, 1 way retired   ``make test-top_parity_cache`` (stuck_data_bit)
                                                            (CACHE_RETIRED 0x00010054), 240
                                                            reports exact, none after
Record failing parity, other reads hit <= 448 cycles        257                              ``make test-top_parity_cache`` (data_flip_refetch)
Same, one other read a miss            <= 648 cycles        258                              ``make test-top_parity_cache``
                                                                                             (refetch_with_misses_latency)
====================================== ==================== ================================ ========================================================

DRAM Channels
=============

The large build has two DRAM channels. The fill-rate runs spread true
matches over 16,384 records with both channels at 250 cycles. The table
gives the records filled a cycle.

==================================== ======= ========= ========================================================
Records                              Target  Measured  Make target
==================================== ======= ========= ========================================================
In both channels                     >= 0.4  0.432     ``make test-top_channel_figures_large``
                                                       (fill_rate_both_channels)
Every record in channel 0            >= 0.2  0.241     ``make test-top_channel_figures_large``
                                                       (fill_rate_one_channel)
==================================== ======= ========= ========================================================

The table gives the occupancy in the same runs.

==================================== ================ ================
Figure                               Both channels    Channel 0 only
==================================== ================ ================
Tracker entries busy                 125 of 128
Fills in flight a channel            58               64
Lookups parked                       1,056
Wait-list entries in use, mean                        31 of 32
==================================== ================ ================

The latency with misses is given below at other DRAM latencies. With unequal
channels the target counts two latencies of the slower channel, because
output is in order and a packet that needs only the faster channel waits
behind older packets.

==================================== ============== ========= ========================================================
DRAM latency                         Target         Measured  Make target
==================================== ============== ========= ========================================================
Both channels at 250 cycles, large   <= 548 cycles  304       ``make test-top_channel_figures_large``
                                                              (latency_miss_both_250)
Channels at 100 / 400 cycles, large  <= 848 cycles  454       ``make test-top_channel_figures_large``
                                                              (latency_miss_100_400)
100 cycles, small                    <= 248 cycles  156       ``make test-top_channel_figures`` (latency_miss_100)
400 cycles, small                    <= 848 cycles  456       ``make test-top_channel_figures`` (latency_miss_400)
==================================== ============== ========= ========================================================

Synthesis
=========

The large and small builds are synthesized at the slow corner of ASAP7 at
400 MHz, with the RAM arrays of 4,096 bits or more mapped to the platform's
register-file macros. The slack is the synthesis estimate of the layout,
which counts wires, the clock tree and buffers at the ports and on wide
nets. The table gives the size and worst setup slack of each build. The
layout build's row is from the same flow. Standard-cell area leaves out the
macros.

====== ========= ========== ======= ================= ================== =============== ======== ====================================
Build  Cells     Area (um2) Flops   fakeregfile_64x64 fakeregfile_128x64 fakeram7_256x32 Slack    Make target
====== ========= ========== ======= ================= ================== =============== ======== ====================================
large  1,366,925 194,823    190,506 2,393             2,448              0               +2 ps    ``make synth``
small  513,368   75,343     85,920  1,226             720                0               +8 ps    ``make synth``
layout 340,910   53,149     89,719  62                0                  0               +15 ps   ``make synth-layout``
====== ========= ========== ======= ================= ================== =============== ======== ====================================

The target is a slack of at least 0 ps, and the synthesis summary fails
``make synth`` and ``make synth-layout`` on a negative slack. The worst path
of the large build runs in the record cache, from an s1 lookup register of
the arbiter to a link of the waiting pool. The worst path of the small build
runs in the collector, from the read pointer to a policing level. The worst
path of the layout build runs in the collector, from the read pointer to the
read data of the hit queue's RAM.
``make synth`` took 4 min 6 s for both builds on four threads, beside other
runs on the same 8 cores. Policing added 12,500 flops (+7.0%) and 7,650 um2
of standard cells (+4.1%) to the large build over release 1.5, and 7,780
flops (+10.0%) and 4,610 um2 (+6.5%) to the small build. The growth is the
policing sideband that every beat carries from ingress to the collector, the
flop copy of each queued beat's policing fields in the collector, the 16
group levels, the policing registers and a policed bit per packet tag.

Slack Across the Module Split
-----------------------------

The split of the record cache, ingress and the register block moved their
statements unchanged and added no register. The split proofs find every unit
unchanged but the large record cache, whose proof is undecided (Damson-DPI
Formal Verification, section Split Equivalence), and synthesis flattens
every build. The worst slack still fell from +87 to +9 ps in the large build
and from +11 to +2 ps in the small build. The table gives the worst path of
each build before the split, after it, and on the final sources, which add
to the split one change in the Bloom array (section Bloom Array Parity Pick),
the final forms of the comparator and the reassembly buffer, and the
reassembly class of ingress.

============ ===== ====== ========= ======= =============================================== ==============
Sources      Build Slack  Cells     Flops   Worst path                                      Make target
============ ===== ====== ========= ======= =============================================== ==============
Before split large +87 ps 1,358,897 190,436 Collector, read pointer to a policing level     ``make synth``
Before split small +11 ps 514,523   85,901  Collector, read pointer to the hit queue's RAM  ``make synth``
After split  large +9 ps  1,354,170 190,436 Record cache, s1 lookup to a waiting pool link  ``make synth``
After split  small +2 ps  514,162   85,895  Bloom array, stage 3 valid to the parity event  ``make synth``
Final        large +2 ps  1,366,925 190,506 Record cache, s1 lookup to a waiting pool link  ``make synth``
Final        small +8 ps  513,368   85,920  Collector, read pointer to a policing level     ``make synth``
============ ===== ====== ========= ======= =============================================== ==============

The fall is a variation of the synthesis heuristics, which any change of
the source text sets off, and not an effect of the new boundaries. Synthesis
reports the clock as loose, with about 900 ps to spare in a build for speed,
and trades all slack beyond the clock for area, so the worst slack is what
area recovery leaves over. The small build was synthesized three more times
at each revision with the gate order drawn from another seed, by the
synthesis script with its reports added and outside the make targets. The
four runs gave +4 to +11 ps before the split and +2 to +12 ps after it. The
worst paths after the split lie in logic that did not change. One seeded run
before the split has its worst path in the record cache from the s1 lookup
to a waiting pool link, the path of the large build after it. The Bloom
array was not split, and its path has the same form at both revisions. The
stage 3 valid register drives about 150 loads, followed by a chain of 25
AND-OR cells before the split and 28 after it, at 329 and 350 ps of
unbuffered slack. The sources formatted by Verible give the same netlists of
both builds, byte for byte.

The small build keeps 6 flops fewer after the split, in each of the four
runs at each revision. They are bits 0 to 5 of the collector's
``policed_tag_q``, which loads the head entry's tag at the end of a packet
exactly as ``collector_ingress_lower_tag`` does. Neither register has a
reset. After the split, synthesis joins all seven bits with their twins,
and before it only bit 6, although the netlist before the split drives both
registers from the same enable and data nets. The large build joins all
seven bits at both revisions. No state is lost, because the twins hold the
same value from their first load on, and the release reads the tag only
with the policed valid flag, which is reset.

Bloom Array Parity Pick
-----------------------

A probe parity failure logs the location of the lowest failing segment.
The stage 3 valid and scrub flags gated every term of that pick, so the
valid register with its 150 loads started a chain of about 30 cells. They
now gate only the probe parity flag, which counts the failure and selects
the event, and the pick starts at the segment flag registers. The location
is used only while the flag is set, so every register holds the same value
in every cycle. The Bloom array was proved equal to its form before the
change by ``make eqsplit-bloom-BUILD``, with ``SPLIT_BASE`` set to the
revision before the change. The table gives the results, with the
checker's own time.

====== ========== ==== ===== =============================
Build  Result     Exit Time  Make target
====== ========== ==== ===== =============================
layout equivalent 0    26 s  ``make eqsplit-bloom-layout``
small  equivalent 0    16 s  ``make eqsplit-bloom-small``
large  equivalent 0    58 s  ``make eqsplit-bloom-large``
====== ========== ==== ===== =============================

With the term that skips segments written in the cycle of the read taken
out in a copy of the sources, the layout job ended in a difference at the
probe parity count (exit 1). The unit tests ``bloom``, ``bloom_parity`` and
``bloom_macros`` pass on the change. It gave the Bloom array path 427 ps
more unbuffered slack in the small build, and the worst slack rose from +2
to +9 ps in the small build and from +9 to +11 ps in the large build. Both
gains lie within the spread of the seeded runs. The change also moved the
large build's record cache path from +9 to +24 ps, although it touched no
logic there, so the gains cannot be told from the variation. The Bloom
array was laid out again after the change (section Layout).

Layout
======

The layout build is laid out unit by unit at 400 MHz at the slow (WC) and
fast (BC) corners of ASAP7. Its 14 units below ``dmsn_top`` and the channel
1 form of the AXI read port, as a unit of its own, make 15 units. Each is
laid out from the same layout settings (``syn/layout/config.mk``) and the
same constraints as synthesis (``syn/dmsn.sdc``). A unit's ``rst_n`` carries
the synchronized reset and is timed as a synchronous input, so reset
recovery and removal are checked in every unit from clock tree synthesis on.
The ports are timed against the port budgets of Damson-DPI Interface
Specification, section Port timing. Its minimum output delay of -50 ps
requires each unit to hold its outputs for the 50 ps after the edge on
which the inputs of its neighbours rely. One ``make pnr`` call in a clean
clone of the final sources ran the synthesis and gate-level checks of the
whole layout build, laid out all 15 units and gave the figures of all 15.
The table gives the figures of every unit together.

======================================== ================== ========================== ====================================
Figure                                   Target             Measured                   Make target
======================================== ================== ========================== ====================================
Standard cells                           none set           466,512                    ``make pnr``
Macros                                   none set           62                         ``make pnr``
Area with macros                         none set           78,928 um2                 ``make pnr``
Nets routed                              every net          480,018                    ``make pnr``
Nets left open                           0                  0                          ``make pnr``
Router DRC violations                    0                  0                          ``make pnr``
Worst setup slack at 400 MHz, WC / BC    >= 0               280.4 / 897.5 ps           ``make pnr``
Worst hold slack, WC / BC                >= 0               17.4 / 13.9 ps             ``make pnr``
Worst hold slack from an input, WC / BC  >= 0               17.4 / 22.2 ps             ``make pnr``
Worst hold slack to an output, WC / BC   >= 0               61.8 / 30.8 ps             ``make pnr``
Worst reset recovery slack, WC / BC      >= 0               906.6 / 1485.2 ps          ``make pnr``
Worst reset removal slack, WC / BC       >= 0               28.7 / 25.9 ps             ``make pnr``
Routed units proved equal to their RTL   every unit, exit 0 15 of 15                   ``make pnr``
======================================== ================== ========================== ====================================

The worst setup slack lies in ingress at both corners. The worst hold slack
lies in the AXI read port at WC and in the reassembly buffer at BC. The hold
slack to an output is lowest where an input reaches an output through logic
alone, in the comparator, ingress and the tracker. The call took 21 min with
four cores a unit (``LAYOUT_CORES=4 SYNTH_THREADS=3``), beside test runs on
the same 8 cores. The table gives the figures of each unit (``make
pnr-report``, slack in ps).

=========== ======= ====== ========= ======= ==== === ======== ======= ======== ======= =====
Unit        Cells   Macros Area um2  Routed  Open DRC WC setup WC hold BC setup BC hold Equiv
=========== ======= ====== ========= ======= ==== === ======== ======= ======== ======= =====
window        1,041      0     119.4   1,172    0   0   1726.7    24.9   1872.1    31.4 pass
axi_read      3,322      0     334.2   3,761    0   0    954.1    17.4   1347.3    25.4 pass
axi_read1     3,124      0     319.6   3,485    0   0    975.0    19.9   1420.6    26.9 pass
hash         12,098      0   1,580.2  12,808    0   0   1623.6    25.8   1830.4    23.0 pass
collector    21,194      0   3,002.9  21,483    0   0    285.5    40.6   1192.6    25.9 pass
reassembly   15,740     16   5,830.7  16,510    0   0    662.5    57.5   1578.1    13.9 pass
regs         50,337      0   8,397.9  51,559    0   0    890.7    69.1   1556.5    30.5 pass
command      20,525      0   2,696.8  21,482    0   0    863.0    48.8   1220.3    33.0 pass
ingress      22,431      8   4,760.3  23,933    0   0    280.4    61.7    897.5    15.0 pass
compare      25,083      0   3,206.6  27,213    0   0   1187.0    39.6   1391.8    22.2 pass
release      20,935      0   3,011.7  21,302    0   0   1330.2    49.1   1668.5    25.4 pass
tracker      28,628      4   4,729.2  29,208    0   0    871.7    60.4   1405.0    28.5 pass
cache        59,333     26  14,167.6  61,552    0   0    782.3    43.9   1267.5    23.3 pass
bloom        73,408      0  10,179.2  74,200    0   0   1045.9    46.1   1337.6    28.2 pass
history     109,313      8  16,591.8 110,350    0   0    808.2    35.9   1470.8    28.2 pass
=========== ======= ====== ========= ======= ==== === ======== ======= ======== ======= =====

The gate-level checks ran on the netlist of the whole layout build that
``make synth-layout`` wrote from the final sources, within the same
``make pnr`` call. The table gives their results.

======================================== ================== ========================== ====================================
Gate-level check                         Target             Measured                   Make target
======================================== ================== ========================== ====================================
Directed scan, reports checked           pass               pass                       ``make gate``
Control outputs known after reset from X every one          every one in each of the   ``make gate``
                                                            200 cycles after reset
======================================== ================== ========================== ====================================

Verification
============

Coverage
--------

Coverage is measured over every registered test on Verilator. The table
gives the totals.

==================================== ======== ================ ==================
Figure                               Target   Measured         Make target
==================================== ======== ================ ==================
Line coverage                        >= 90%   99.6%            ``make coverage``
Branch coverage                      >= 90%   99.5%            ``make coverage``
Cover points of the test plan hit    all      216 of 216       ``make coverage``
==================================== ======== ================ ==================

Mutants
-------

Each planted fault of the mutant table is run in a copy of the sources. At
least 30 rows must be killed or proved equivalent, with at most 2 waived.
The table gives the rows of the table.

==================================== ======== ================ ==================
Rows                                 Target   Measured         Make target
==================================== ======== ================ ==================
Rows in the table                    >= 30    97               ``make mutants``
Killed                                        80               ``make mutants``
Proved equivalent                             15               ``make mutants``
Waived                               <= 2     2                ``make mutants``
==================================== ======== ================ ==================

Formal Proofs
-------------

The properties are checked with SymbiYosys on the layout build. The filter
scrub's visit bound states that every word is visited within 5 idle cycles a
word, and its write sources that no set or repair writes the data of a
failed word. The record cache's fill properties state that every fill
request goes to its record's channel and that no fill ID of a channel is in
use twice. The collector's policing properties state that no beat emits more
candidates than the whole part of its level and that a packet that lost a
hit is flagged. The table gives the results.

====================================== ======== ========================================================== ================
Properties                             Target   Result                                                     Make target
====================================== ======== ========================================================== ================
Tracker and release, 15 safety         proved   proved, 13 by induction and 2 by pdr                       ``make formal``
Tracker and release, 3 progress        proved   bounded at 24 cycles and covered, not closed by pdr        ``make formal``
Filter scrub visit bound               proved   proved at 4 words a segment (pdr) and at 8 (k-induction    ``make formal``
                                                with two invariants), on the scrub harness and on a
                                                harness around the filter array itself, until a check
                                                fails or the scrub pauses
Filter scrub write sources             proved   sources and written parity proved by induction at depth 4  ``make formal``
Record cache fill channel              proved   proved by pdr                                              ``make formal``
Record cache fill IDs                  proved   proved by k-induction at depth 2 with four harness         ``make formal``
                                                invariants
Collector policing, 2 properties       proved   both proved by pdr                                         ``make formal``
Reassembly buffer, 12 safety           proved   bounded at 22 to 30 cycles from reset, not proved for      ``make formal``
                                                every depth
Split units equal to unsplit form      proved   8 of 9 runs proved (record cache, ingress and register     ``make eqsplit``
                                                block at the layout, small and large sizes), the large
                                                record cache undecided
====================================== ======== ========================================================== ================

The reassembly buffer's properties cover ownership, counts, order and
reserve. Two induction attempts on them did not close (Damson-DPI Known
Issues, section Weaknesses). The record cache is checked at the layout size,
with two channels of four fills, and the collector with 16 beats queued and
8 hits a beat. The table gives the covers reached.

====================================== ======== ========================================================== ================
Harness                                Target   Covers reached                                             Make target
====================================== ======== ========================================================== ================
Filter scrub                           reached  13, among them a full pass and a pass after a pause        ``make formal``
Record cache fills                     reached  5                                                          ``make formal``
Collector policing                     reached  4, among them a skipped beat and a forwarded level         ``make formal``
Reassembly buffer                      reached  9                                                          ``make formal``
====================================== ======== ========================================================== ================

Models
------

The Murphi models run outside continuous integration. The two-channel model
of the cache pipeline retries a lookup that waits for a free fill entry, as
the RTL does. Every model was run on the final sources with ``make model``,
two at a time on 8 cores beside other runs, in 5 min 47 s for the whole
target. The table gives the states searched and the run time of each.

============================================ ========= ============================ ======== ================
Model run                                    Target    Result                       Time     Make target
============================================ ========= ============================ ======== ================
Update protocol                              no error  no error, 5,222,985 states   87 s     ``make model``
Key rotation                                 no error  no error, 4,030,480 states   103 s    ``make model``
Cache pipeline, one way                      no error  no error, 41,468 states      15 s     ``make model``
Cache pipeline, two ways                     no error  no error, 59,859 states      14 s     ``make model``
Cache pipeline, single-bit parity failures   no error  no error, 63,134 states      4 s      ``make model``
Two channels, safety with three records      no error  no error, 453,797 states     48 s     ``make model``
Two channels, liveness with record 0         no error  no error, 88,666 states      54 s     ``make model``
Two channels, liveness, a record a channel   no error  no error, 145,916 states     53 s     ``make model``
Two channels, stalled channel 0              no error  no error, 177,332 states     56 s     ``make model``
Reassembly hold pipeline, withhold 2         no error  no error, 386,510 states     12 s     ``make model``
Reassembly hold pipeline, withhold 3         no error  no error, 279,896 states     10 s     ``make model``
Reassembly hold pipeline, two hole entries   no error  no error, 930,274 states     54 s     ``make model``
============================================ ========= ============================ ======== ================

Each model switch flips one design decision and must end in a
counterexample. ``make -C model switches`` ran all 26 on the final sources
in 2 min 2 s (11 of the cache pipeline model, 7 of the hold pipeline model,
6 of the key rotation model and 2 of the update protocol model), and every
one ended in a counterexample, within 296,930 states and 2 s for the
largest.

Continuous Integration Time
===========================

``make ci`` was run through ``.ci/run`` with an empty HOME in a clean clone
of the final sources on 8 cores, with no other job of the project running.
It passed in 53 min 44 s. Lint and elaboration, mutants (100 passed, 0
failed) and formal took about 7 minutes, and coverage passed 945 cases in
its 152 runs with none failed. The table gives the stage times.

============================== ============== ================
Stage                          Time           Make target
============================== ============== ================
Lint, elab, mutants, formal    about 7 min    ``make ci``
Coverage, models built         2,805 s        ``make ci``
============================== ============== ================

The coverage step spent 18,898 s of CPU time on its test runs and 1,658 s on
its model builds. Its longest runs are the reassembly switch tests:
``top_reassembly_switch_off_large`` took 1,308 s of CPU,
``top_reassembly_switch_large`` 882 s, ``top_reassembly_switch_off`` 470 s and
``top_reassembly_switch`` 302 s, together about 2,960 s. The next longest,
``top_parity_figures_large.filter_scrub_full_load``, took 416 s. Damson-DPI
Known Issues, section Weaknesses, gives the reasons that the aim is
missed.
