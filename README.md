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

Every measured figure, with the synthesis and layout tables, is given in
[Damson-DPI Results](doc/results.rst). The known issues and weaknesses are
listed in [doc/known_issues.rst](doc/known_issues.rst).

## Documents

- [doc/interface.rst](doc/interface.rst): ports, formats, registers, reset
  and ordering rules.
- [doc/architecture.rst](doc/architecture.rst): units, interfaces and
  pipeline stages.
- [doc/design_review.rst](doc/design_review.rst): review findings and the
  tests that cover them.
- [doc/test_plan.rst](doc/test_plan.rst): features, the tests that exercise
  them and their cover points.
- [doc/results.rst](doc/results.rst): every measured figure, synthesis and
  layout.
- [doc/known_issues.rst](doc/known_issues.rst): failing tests, missed
  targets and missing features.
- `include/dmsn_regs.h`: register header for software.
