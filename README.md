# Damson-DPI

Damson-DPI is a multi-string signature scanner for inline deep packet
inspection, written in SystemVerilog. It scans 32 payload bytes per cycle
(8 in the small build) against up to 16,384 literal signatures of 2 to 64
bytes. A Bloom filter stage that never stalls raises candidates, and every
candidate is verified exactly against signature records read from DRAM
through a record cache. Matches are found across TCP segment boundaries, also
when segments arrive out of order, and signatures are added and deleted
without a pause through generation-numbered updates. The filter hashes are keyed by a secret key that the host replaces
while traffic runs, so payload cannot be built to collide with loaded keys.

This is release 1.6 of the block, and its VERSION register reads 0x0106.

## Block diagram

```
 s_axis --> ingress --> window --> hash --> bloom --> collector --> tracker --> cache --+--> AXI read 0 --> m_axi
  (payload) | flow ctx                       ^          |            | bucket     |      |    (even records,
            | ^   |                          |          |            | table      |      |     ring reads)
            | |   v held segments            |          |            |            |      +--> AXI read 1 --> m_axi1
            | reassembly buffer              |          |            |            |           (odd records)
            v                                |          |            |            v
         history ------------------------> release <---+            +------> compare <-- history
                                              |           reorder writes                 window reads
 m_axis <---- payload, then report ----------+        command engine (ring reads, filter and
                                                        bucket updates)   registers (s_axil, irq)
```

## Features

- AXI4-Stream payload in and out (256-bit large build, 64-bit small build),
  with flow index, TCP sequence number, stream flag, rule-group mask and
  end-of-segment in tuser. Each packet is followed by a report record.
- Eight suffix classes (2, 3, 4, 5, 6, 8, 12 and 16 bytes) plus a spare
  filter for rebuilds. Each filter has eight 4,096-bit segments read by
  eight H3 hashes, replicated so that every byte position of every beat is
  probed in every class each cycle.
- An on-chip bucket table of 16 fingerprinted slots per bucket, with
  on-chip extension rows for overflow, so every agreeing record is fetched
  in one DRAM round.
- A 4-way record cache with two lookups per cycle, a merging miss table and
  out-of-order fills, and two comparator lanes.
- Two interleaved DRAM channels in the large build (one in the small build).
  Bit 0 of the record index picks the channel, each channel has its own
  read-only AXI4 master, table base, 64 fills in flight and landing buffer,
  and a miss on a channel whose fills are all in use waits on that channel's
  wait list while hits and the other channel go on. Descriptor ring reads
  share channel 0 in turn with its fills.
- Exact or case-insensitive comparison with offset, depth, rule-group,
  carried-byte and generation checks.
- Flow contexts carry 63 bytes across segments. Sequence gaps scan without
  carry and are flagged.
- Reports in end-offset order, capped at 16 matches with an overflow flag,
  and a first-match mode.
- A descriptor ring for add, delete, unlink, rebuild, insert and swap, with
  64-bit generations, every descriptor field checked against the build and
  extension rows owned by the chain that took them, and 64-bit counters read
  as a snapshot.
- Hash-seed rotation: two write-only key banks of 16 invertible 8-by-8
  matrices, a family bit per filter that names the bank its bits were set
  with, and rotation through the spare filter class by class. A key write to
  a bank in use is refused, a retired filter is cleared in the background,
  and no true occurrence is missed during a rotation.
- TCP reassembly: a segment that arrives ahead of its flow's expected
  sequence (within HOLD_WINDOW) is held on chip and enters the scanner once
  the missing bytes have been scanned, so a signature split across a
  reordering is found. One hole per flow, 64 hole entries and 2,048 lines of
  64 bytes in the large build, a timeout flush after HOLD_LIMIT cycles, a
  forward-only expected sequence, and a held flag in the report. In-order
  traffic is never held and never waits.
- An output rate match with a small allowance. Each packet is charged its
  largest report (3 beats large, 10 small) when its last beat is accepted,
  the charge is lowered to the header when the packet raises no candidate
  and settled to the real report when release builds it, and only input
  cycles given up repay it. The input is withheld only while unpaid charges
  exceed the allowance (2 beats large, 1 small), so reports of earlier
  packets add at most that many cycles to a packet's latency. Finished
  tracker entries are written ahead of younger immediate results.
- Parity with background scrub. Every filter word holds 32 data bits and
  even parity, in its read copies and in two shadow copies, and every cached
  record has a parity bit per 64-bit word and per tag entry. A filter word
  that fails reads as set, so no match is lost, and the scrub, which reads
  every word in idle read cycles, writes it again from a passing shadow. A
  cached line that fails is invalidated and its lookup answered from a new
  fill. A cache way whose data fails again after a refill is retired until
  reset and shown in CACHE_RETIRED. Sets read both shadows, so an ADD keeps
  its 32-cycle bound, and a set that finds both failed fails its descriptor. A parity log, seven counters
  and two interrupt causes report the errors, and CTRL.SCRUB_ENABLE turns the
  scrubs off.
- Per-group policing of candidate load. Each of the 16 rule groups has a
  token bucket with a rate in candidates per 256 payload bytes and a burst,
  turned on per group by POLICE_ENABLE. A packet is charged to the lowest
  enabled group of its mask with the settings sampled at its first beat.
  Hits beyond the level are dropped at the collector's output, in scan
  order, and the report carries a POLICED flag, so an unflagged report is
  exact and a flagged one lists true matches only. A beat that read a
  failing filter word keeps every hit, and counters give the policed
  packets and the dropped hits of each group.

## Builds

| Build  | Bytes per beat | Flows | Tracker entries | Cached records | DRAM channels x fills | File list          | Top               |
|--------|----------------|-------|-----------------|----------------|-----------------------|--------------------|-------------------|
| large  | 32             | 4,096 | 128             | 1,024          | 2 x 64                | rtl/dmsn_large.f   | dmsn_top_large    |
| small  | 8              | 1,024 | 32              | 256            | 1 x 16                | rtl/dmsn_small.f   | dmsn_top_small    |
| layout | 4              | 16    | 8               | 16             | 2 x 4                 | rtl/dmsn_layout.f  | dmsn_top_layout   |

The layout build is a reduced size of the same RTL for place-and-route
trials. It still synthesizes to about 300,000 cells, so `make pnr` lays it
out unit by unit (its 14 units below `dmsn_top`, and the channel 1 form of
the AXI read port as a unit of its own), each from the same layout
settings (`syn/layout/config.mk`) and the same constraints as synthesis
(`syn/dmsn.sdc`), at 400 MHz and at the slow (WC) and fast (BC) corners of
the ASAP7 platform. A unit's `rst_n` carries the synchronized reset and is
timed as a synchronous input, so recovery and removal are checked in every
unit from clock tree synthesis on. The gate-level checks run on the netlist
of the whole build.

## Build and test

The test command is `make ci`, which is what continuous integration runs
(`.ci/run`). It runs `make lint` and `make elab` side by side, then
`make mutants` beside `make formal`, then `make coverage`. The coverage run
runs every registered test once on Verilator and judges each result as
`make test` does, known failures included, so continuous integration does not
run `make test`, which runs the same tests on the simulator without coverage. Python packages
are listed in `dv/requirements.txt`. Most random and directed top-level tests
run on the small build. The large build runs the line-rate, latency and adversarial
figures, a fixed-seed random regression with errors and resets under traffic
(`top_random_large`), heavy backpressure and a second seed
(`top_pressure_large`), the beat-width corner cases (`top_beats_large`) and
the hash-collision attack (`top_attack_large`), a fixed-seed regression
that flips stored bits under traffic (`top_parity_random_large`) and the
scrub figures (`top_parity_figures_large`), and the all-hit latency
workload at 20 seeds runs on both builds in packet and stream form
(`top_rate_match`, `top_rate_match_stream`, `top_rate_match_large`,
`top_rate_match_stream_large`), with both scrubs on as after reset. The layout build runs a key
rotation of both its classes (`top_rotation_layout`). The two DRAM channels
have directed cases of their own (`top_channels_large`) and the fill-rate and
miss-latency figures (`top_channel_figures_large`, `top_channel_figures`),
and every large and layout test reads records from both channels. Policing
has directed cases on the small build (`top_police`), 256-hit beats on the
large build (`top_police_large`) and figures on both builds
(`top_police_figures` and the `top_police_*_large` targets). The
test plan, with the tests and cover points of every feature, is
[doc/test_plan.rst](doc/test_plan.rst).
`make ci` took 45 minutes in a clean clone of this release on 8 cores (lint
and elab about 1, mutants and formal 5, coverage 39), against an aim of half
an hour (see the known issues).

| Target       | What it does                                                           |
|--------------|------------------------------------------------------------------------|
| `make lint`  | Verilator `-Wall` and slang on each build, waivers in lint/ and the Makefile |
| `make elab`  | Synthesis elaboration of each build: no latch, loop, undriven or multiply driven net |
| `make ci`    | The continuous integration steps below, in three groups                 |
| `make test`  | Every unit and top-level cocotb test on the simulator (not in CI)      |
| `make test-NAME` | One registered test (names in dv/unit/*/test.mk and dv/top/test.mk) |
| `make mutants` | The planted-fault table in dv/mutants.tsv, each fault in a copy     |
| `make formal` | SymbiYosys properties of the tracker, release, reassembly buffer, filter scrub, record cache fills and collector policing on the layout build |
| `make coverage` | Line, branch and cover-point coverage of every registered test on Verilator |
| `make model` | The Murphi models of the update protocol, the cache pipeline, key rotation and the reassembly hold pipeline (not in CI) |
| `make synth` | Synthesis of the large and small builds at the slow corner with the RAM macros, and a summary of area and timing (not in CI); `make synth-BUILD` for one build |
| `make pnr`   | Layout of the layout build unit by unit at both corners, equivalence of each routed unit, and `make gate` (not in CI) |
| `make gate`  | The gate-level scan test and reset check of the layout build's netlist (not in CI) |

The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured by the test named beside it, whose make
target runs it on the simulator. The test figures are from the coverage run
of `make ci` in a clean clone of this release (the same tests on Verilator).
In that run every test passed except four whose expectations had not
followed the release: `top_registers` still expected VERSION 0x0105, and the
reassembly unit tests of the three builds packed a configuration without the
channel 1 base and the policing fields. Both were corrected after the run,
those tests then passed alone, and `make ci` was run again from a clean
clone of the final sources, where every test passed (47 minutes, coverage
99.6% / 99.5%, 216 of 216 cover points). Every figure of release 1.5 was measured again
and is unchanged with policing off. Targets are those of the requirements.

| Figure | Target | Measured | Make target |
|--------|--------|----------|-------------|
| Beats accepted at line rate, large build | >= 98% | 98.44% | `make test-top_line_rate_large` |
| Beats accepted at line rate, small build | >= 98% | 98.60% | `make test-top_figures` (line_rate) |
| Same, DRAM answering out of order in 100 to 400 cycles | >= 98% | 98.56% | `make test-top_figures` (line_rate_out_of_order) |
| Same, 12,000 signatures of 16 bytes or more, small build | >= 98% | 98.56% | `make test-top_figures` (line_rate_long_signatures) |
| Same, 12,000 signatures of 16 bytes or more, large build | >= 98% | 98.83% | `make test-top_line_rate_long_large` |
| Probe false-positive rate, 2,048 keys per class | 5.75e-4 +- 15% | 5.92e-4 | `make test-filter_accuracy` (false_positive_rate) |
| Same, random keys in both banks | 5.75e-4 +- 15% | 6.15e-4 | `make test-filter_accuracy` (keyed_false_positive_rate) |
| Beats accepted at line rate, random keys in both banks, small / large | >= 98% | 98.57% / 98.45% | `make test-top_keys` (line_rate_random_keys), `make test-top_line_rate_keys_large` |
| Collision payload of classes 12 and 16 under the known key: candidates per beat, beats accepted | port throttled | 2.83, 35.29% | `make test-top_attack_large` (collision_attack) |
| Same payload after rotation to a random key | >= 98%, normal candidate rate | 0.54, 99.10% | `make test-top_attack_large` (collision_attack) |
| Suffix-replay payload under a random key (listed weakness) | measured | 29.9, 3.05% | `make test-top_attack_large` (suffix_replay) |
| Latency, all records cached, small / large | <= 48 cycles | 44 / 43 | `make test-top_figures`, `make test-top_figures_large` |
| Same workload at 20 seeds, packet and stream form, both scrubs on and passing, worst packet, small / large | <= 48 cycles | 47 / 48 | `make test-top_rate_match`, `make test-top_rate_match_stream`, `make test-top_rate_match_large`, `make test-top_rate_match_stream_large` (latency_sweep) |
| Same workload, the seed that missed in release 1.2, reassembly on, small / large | <= 48 cycles | 44 / 45 | `make test-top_reassembly_figures`, `make test-top_reassembly_figures_large` (latency_hit) |
| Largest candidate burst of the latency condition, then a one-beat packet, small / large | <= 48 cycles | 43 / 43 | `make test-top_rate_match`, `make test-top_rate_match_large` (burst_then_short) |
| One-beat packets with the largest reports the condition allows, small / large | <= 48 cycles | 46 / 47 | `make test-top_rate_match`, `make test-top_rate_match_large` (short_reports) |
| Case-variant pairs, one or two matches a candidate, reports checked, small / large | <= 48 cycles | 41 / 39 | `make test-top_rate_match`, `make test-top_rate_match_large` (settle_up) |
| Latency, all records cached, in-order stream segments with reassembly on, small / large | <= 48 cycles | 43 / 44 | `make test-top_reassembly_figures`, `make test-top_reassembly_figures_large` (latency_hit_stream) |
| Beats accepted at line rate with reassembly on, in-order segments, small / large | >= 98% | 98.57% / 98.12% | `make test-top_reassembly_figures`, `make test-top_reassembly_figures_large` (line_rate) |
| Same, 1% / 5% of segments swapped with their neighbour, small build | recorded | 97.05% / 93.98% (1.46% / 4.79% of beats held) | `make test-top_reassembly_figures` |
| Same, large build | recorded | 97.63% / 95.31% (0.36% / 2.86% of beats held) | `make test-top_reassembly_figures_reordered_large` |
| Latency with misses, DRAM at 250 cycles, small / large | <= 548 cycles | 306 / 304 | `make test-top_figures`, `make test-top_figures_large` |
| Records filled per cycle, true matches spread over 16,384 records, both channels at 250 cycles, large build | >= 0.4 | 0.432 (125 of 128 tracker entries busy, 58 fills in flight a channel, 1,056 lookups parked) | `make test-top_channel_figures_large` (fill_rate_both_channels) |
| Same, every record in channel 0 | >= 0.2 | 0.241 (64 fills in flight, 31 of 32 wait-list entries in use on average) | `make test-top_channel_figures_large` (fill_rate_one_channel) |
| Latency with misses, channels at 250 / 250 and at 100 / 400 cycles, large build | <= 548 / 848 cycles | 304 / 454 | `make test-top_channel_figures_large` (latency_miss_both_250, latency_miss_100_400) |
| Latency with misses, DRAM at 100 / 400 cycles, small build | <= 248 / 848 cycles | 156 / 456 | `make test-top_channel_figures` (latency_miss_100, latency_miss_400) |
| Suffix replay of one loaded key as a quarter of the bytes, its group policed at 4 candidates per 256 bytes (burst 4), line-rate workload in the other groups: beats accepted, small / large | >= 98%, every report as the model predicts | 98.36% / 98.33%, every report, flag and counter as predicted | `make test-top_police_figures` (replay), `make test-top_police_figures_large` |
| Same, the replayed literal loaded under 16 signature IDs, small / large | measured | 95.27% / 60.04% | `make test-top_police_figures` (replay_sixteen_ids), `make test-top_police_replay_ids_large` |
| Line-rate workload with every group policed at four times its mean candidate density: beats accepted, packets flagged, small / large | >= 98%, none flagged | 98.18% / 98.22%, none | `make test-top_police_figures` (line_rate), `make test-top_police_line_rate_large` |
| All-hit latency workload at 20 seeds, packet and stream form, policing on at rates that flag nothing, worst packet, small / large | <= 48 cycles | 47 / 48, none flagged | `make test-top_police_figures` (latency), `make test-top_police_latency_large`, `make test-top_police_latency_stream_large` |
| Candidates retired per cycle, every position a match, small / large | >= 1 | 1.000 / 1.000, none lost | `make test-top_figures`, `make test-top_figures_large` |
| Engine cycles per ADD, including the wait for its sets to report; right after a REBUILD; to the class under rebuild | <= 32 | 20 max, 16.5 mean; 17 max; 18 max | `make test-add_cost` |
| Filter scrub pass at line rate, small / large | measured | 37,044 / 16,548 cycles (one whole pass each) | `make test-top_parity_figures`, `make test-top_parity_figures_large` (line_rate_scrub) |
| Filter scrub pass, 9,216-byte packets back to back, small / large | <= 147,968 / 37,376 cycles (specification bound) | 74,304 / 36,992 cycles | `make test-top_parity_figures`, `make test-top_parity_figures_large` (filter_scrub_full_load) |
| Cache scrub pass, no lookups / light load, small | 256 cycles | 256 / 256 mean, 264 max | `make test-top_parity_figures` (cache_scrub_passes) |
| Same, large | 1,024 cycles | 1,024 / 1,025 mean, 1,032 max | `make test-top_parity_figures_large` (cache_scrub_passes) |
| Beats accepted at line rate, scrub on, small / large | >= 98% | 98.35% / 98.43% | `make test-top_parity_figures`, `make test-top_parity_figures_large` (line_rate_scrub) |
| Candidates retired per cycle, every position a match, scrub on, small / large | >= 1 | 1.000 / 1.000 | `make test-top_parity_figures`, `make test-top_parity_figures_large` (adversarial_scrub) |
| Extra candidates from one filter word failing in every copy, about 70 KB of payload, small / large | measured | +1 / +1 (model +1) | `make test-top_parity_figures`, `make test-top_parity_figures_large` (bad_word_candidates) |
| ADD cost with shadow A or B of its word failing, descriptor read to interrupt, small / large | <= 32 engine cycles | 23 / 23 (23 without the failure) | `make test-top_parity_figures`, `make test-top_parity_figures_large` (add_cost_failed_shadow) |
| Stuck data bit in a cached line: data failures until its way is retired, ways retired, reports | retired, exact | 4 data failures, 1 way retired (CACHE_RETIRED 0x00010054), 240 reports exact, none after | `make test-top_parity_cache` (stuck_data_bit) |
| Engine cycles of an ADD after a flipped shadow word | <= 32 | 14 | `make test-top_parity` (shadow_flip_add_cost) |
| Latency of a packet whose cached record fails data parity, DRAM at 200 cycles, other reads hit / one miss | <= 448 / 648 cycles | 257 / 258 | `make test-top_parity_cache` (data_flip_refetch, refetch_with_misses_latency) |
| Line and branch coverage | >= 90% | 99.6% / 99.5% | `make coverage` |
| Cover points of the test plan hit | all | 216 of 216 | `make coverage` |
| Mutants killed or proved equivalent | 30, at most 2 waived | 92 rows: 76 killed, 14 equivalent, 2 waived | `make mutants` |
| Tracker and release properties | proved | 15 safety properties proved (13 by induction, 2 by pdr); 3 progress properties bounded at 24 cycles and covered, not closed by pdr | `make formal` |
| Filter scrub: every word visited within 5 idle cycles a word, no set or repair writes data of a failed word | proved | visit bound proved at 4 words a segment (pdr) and at 8 (k-induction with two invariants), on the scrub harness and on a harness around the filter array itself, until a check fails or the scrub pauses; sources and written parity proved by induction at depth 4; 13 covers reached, among them a full pass and a pass after a pause | `make formal` |
| Record cache fills: every fill request goes to its record's channel, no fill ID of a channel in use twice | proved | both proved at the layout size (two channels, four fills a channel), the first by pdr and the second by k-induction at depth 2 with four harness invariants; 5 covers reached | `make formal` |
| Collector policing: no beat emits more candidates than the whole part of its level, a packet that lost a hit is flagged | proved | both proved by pdr at the layout size (16 beats queued, 8 hits a beat); 4 covers reached, among them a skipped beat and a forwarded level | `make formal` |
| Reassembly buffer properties (ownership, counts, order, reserve) | proved | 12 safety properties bounded at 22 to 30 cycles from reset, not proved for every depth (two induction attempts did not close, see the known issues); 9 covers reached | `make formal` |
| Update protocol and key rotation models | no error | no error (5.2 and 4.0 million states), release 1.2 run, not rerun for this release | `make model` |
| Cache pipeline model, one and two ways, and with single-bit parity failures | no error | no error (41,468, 59,859 and 63,134 states) | `make model` |
| Cache pipeline model with two channels, retries waiting for a free fill entry as in the RTL: safety with three records, liveness with record 0, liveness with one record in each channel, and a stalled channel 0 | no error | no error (453,797, 88,666, 145,916 and 177,332 states); every switch but the one expected to pass ends in a counterexample | `make model` |
| Reassembly hold pipeline model, withhold 2 and 3, two hole entries, rerun with this release's spacing | no error | no error (0.39, 0.28 and 0.93 million states); each of its 7 switches ends in a counterexample | `make model` |
| Worst setup slack at 400 MHz, slow corner, large / small | >= 0 ps | +87 / +11 ps | `make synth` |
| Layout build, every unit laid out, the channel 1 read port as a unit of its own: standard cells, macros, area with macros | none set | 465,543 cells, 62 macros, 78,898 um2 | `make pnr` |
| Nets routed, nets left open | every net routed | 479,052 routed, 0 open | `make pnr` |
| Router DRC violations | 0 | 0 | `make pnr` |
| Worst setup slack at 400 MHz, WC / BC | >= 0 | 285.5 / 893.1 ps | `make pnr` |
| Worst hold slack, WC / BC | >= 0 | 17.4 / 10.5 ps | `make pnr` |
| Worst reset recovery slack, WC / BC | >= 0 | 906.6 / 1485.2 ps | `make pnr` |
| Worst reset removal slack, WC / BC | >= 0 | 28.7 / 25.9 ps | `make pnr` |
| Routed units proved equal to their RTL | every unit, exit 0 | 15 of 15 | `make pnr` |
| Directed scan on the synthesized netlist, reports checked | pass | pass | `make gate` (run by `make pnr`) |
| Control outputs known after reset from X, synthesized netlist | every one | every one in each of the 200 cycles after reset | `make gate` (run by `make pnr`) |

The slack is the synthesis estimate of the layout (wires, clock tree,
buffers at the ports and on wide nets) on ASAP7 at the slow corner, with the
RAM arrays of 4,096 bits or more mapped to the platform's register-file
macros. The table gives the size of each build from the same runs
(`make synth-layout` for the layout build). Standard-cell area leaves out the
macros.

| Build  | Cells     | Standard-cell area (um2) | Flops   | fakeregfile_64x64 | fakeregfile_128x64 | fakeram7_256x32 | Worst slack (ps) | Make target |
|--------|-----------|--------------------------|---------|-------------------|--------------------|-----------------|------------------|-------------|
| large  | 1,358,897 | 194,399                  | 190,436 | 2,393             | 2,448              | 0               | +87              | `make synth` |
| small  | 514,523   | 75,376                   | 85,901  | 1,226             | 720                | 0               | +11              | `make synth` |
| layout | 341,667   | 53,142                   | 89,706  | 62                | 0                  | 0               | +3               | `make synth-layout` (run by `make pnr`) |

Against release 1.5 the large build gained the policing sideband that every
beat carries from ingress to the collector, the flop copy of each queued
beat's policing fields in the collector, the 16 group levels, the policing
registers and a policed bit per packet tag: 12,500 flops (+7.0%) and 7,650
um2 of standard cells (+4.1%). The small build grew by 7,780 flops (+10.0%)
and 4,610 um2 (+6.5%). The worst paths of both builds lie in the candidate
collector, through the policing level into the emit path and the next head
load.

Every unit of the layout build, with the channel 1 form of the AXI read
port as a unit of its own (15 units), was laid out from the final sources in
one `make pnr` call, which took 22 minutes on 8 cores beside simulations.
The gate-level checks ran on the synthesized netlist of the whole layout
build in the same call. The worst setup slack of the layout lies in the
collector at WC and in ingress at BC.

The known issues and weaknesses are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Documents

- [doc/interface.rst](doc/interface.rst): ports, formats, registers, reset
  and ordering rules.
- [doc/architecture.rst](doc/architecture.rst): units, interfaces and
  pipeline stages.
- [doc/design_review.rst](doc/design_review.rst): review findings and the
  tests that cover them.
- [doc/test_plan.rst](doc/test_plan.rst): features, the tests that exercise
  them and their cover points.
- [doc/known_issues.rst](doc/known_issues.rst): failing tests, missed
  targets and missing features.
- `include/dmsn_regs.h`: register header for software.
