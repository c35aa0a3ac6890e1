# Damson-DPI

Damson-DPI is a multi-string signature scanner for inline deep packet
inspection, written in SystemVerilog. It scans 32 payload bytes per cycle
(8 in the small build) against up to 16,384 literal signatures of 2 to 64
bytes. A Bloom filter stage that never stalls raises candidates, and every
candidate is verified exactly against signature records read from DRAM
through a record cache. Matches are found across TCP segment boundaries,
also when segments arrive out of order, and signatures are added and deleted
without a pause through generation-numbered updates. The filter hashes are
keyed by a secret key that the host replaces while traffic runs, so payload
cannot be built to collide with loaded keys.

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

- AXI4-Stream payload in and out (256 bits large, 64 bits small) with flow,
  sequence and rule-group fields in tuser, and a report after each packet.
- Eight suffix classes of 2 to 16 bytes and a spare filter, each of eight
  4,096-bit segments read by H3 hashes, probed at every byte each cycle.
- An on-chip bucket table of 16 fingerprinted slots a bucket with extension
  rows, so every agreeing record is fetched in one DRAM round.
- A 4-way record cache with two lookups a cycle, merged misses and
  out-of-order fills from two DRAM channels (one in the small build).
- Exact or case-insensitive comparison with offset, depth, rule-group,
  carried-byte and generation checks.
- Flow contexts that carry 63 bytes across segments, and TCP reassembly that
  holds a segment arriving ahead of its flow's expected sequence. In-order
  traffic is never held.
- Reports in end-offset order, capped at 16 matches, and a first-match mode.
- A descriptor ring for add, delete, unlink, rebuild, insert and swap, with
  64-bit generations.
- Hash-seed rotation through the spare filter, missing no true occurrence.
- An output rate match that withholds the input only while unpaid report
  charges exceed a small allowance.
- Parity with background scrub on the filters and the record cache. A
  failing filter word reads as set, so no match is lost.
- Policing of candidate load per rule group, with policed reports flagged.

## Builds

| Build  | Bytes per beat | Flows | Tracker entries | Cached records | DRAM channels x fills | File list         | Top             |
|--------|----------------|-------|-----------------|----------------|-----------------------|-------------------|-----------------|
| large  | 32             | 4,096 | 128             | 1,024          | 2 x 64                | rtl/dmsn_large.f  | dmsn_top_large  |
| small  | 8              | 1,024 | 32              | 256            | 1 x 16                | rtl/dmsn_small.f  | dmsn_top_small  |
| layout | 4              | 16    | 8               | 16             | 2 x 4                 | rtl/dmsn_layout.f | dmsn_top_layout |

The layout build is a reduced size of the same RTL for place-and-route
trials. It is still too large to lay out whole, so `make pnr` lays it out
unit by unit at 400 MHz, at the slow (WC) and fast (BC) corners of ASAP7.

## Build and test

The test command is `make ci`, which continuous integration runs through
`.ci/run`. Its coverage step runs every registered test once on Verilator
and judges each result as `make test` does. Python packages are listed in
`dv/requirements.txt`. On the final sources it passed in a clean clone in
54 minutes on 8 cores, 7 minutes of lint, mutants and formal and 47 of
coverage, against an aim of half an hour.

| Target           | What it does                                                                |
|------------------|-----------------------------------------------------------------------------|
| `make lint`      | Verilator `-Wall` and slang on each build, and the Verible format check     |
| `make elab`      | Synthesis elaboration of each build                                         |
| `make ci`        | Lint beside elab, then mutants beside formal, then coverage                 |
| `make test`      | Every unit and top-level cocotb test on the simulator (not in CI)           |
| `make test-NAME` | One registered test (dv/unit/*/test.mk, dv/top/test.mk)                     |
| `make mutants`   | The planted faults of dv/mutants.tsv, each in a copy of the sources         |
| `make formal`    | SymbiYosys proofs on the layout build                                       |
| `make coverage`  | Line, branch and cover-point coverage of every registered test              |
| `make model`     | The Murphi models (not in CI)                                               |
| `make synth`     | Synthesis of the large and small builds with a summary (not in CI)          |
| `make pnr`       | Layout of the layout build by unit, equivalence and `make gate` (not in CI) |
| `make gate`      | Gate-level scan test and reset check of the layout netlist (not in CI)      |
| `make eqsplit`   | Equivalence of the split units with their unsplit form (not in CI)          |

The tools that run each step, with their versions, are listed in
[tools/README.rst](tools/README.rst).

## Results

The table gives the targets of the requirements and the figures measured by
the make targets beside them.

| Target | Build | Required | Measured | Make target |
|--------|-------|----------|----------|-------------|
| Line rate, beats accepted | small / large | >= 98% | 98.60% / 98.44% | `make test-top_figures`, `make test-top_line_rate_large` |
| Probe false-positive rate, 2,048 keys a class | both (one filter) | 5.75e-4 +- 15% | 5.92e-4 | `make test-filter_accuracy` |
| Latency, all records cached, worst of 20 seeds | small / large | <= 48 cycles | 47 / 48 | `make test-top_rate_match`, `make test-top_rate_match_large` and their stream forms |
| Latency with misses, DRAM at 250 cycles | small / large | <= 548 cycles | 306 / 304 | `make test-top_figures`, `make test-top_figures_large` |
| Candidates retired a cycle, every position a match | small / large | >= 1, none lost | 1.000 / 1.000, none lost | `make test-top_figures`, `make test-top_figures_large` |
| Cycles of an ADD (large: descriptor read to interrupt) | small / large | <= 32 | 20 / 23 | `make test-add_cost`, `make test-top_parity_figures_large` |
| Worst setup slack at 400 MHz, synthesis | small / large | >= 0 ps | +8 / +2 ps | `make synth` |
| Worst setup slack at 400 MHz, layout by unit, WC / BC | layout | >= 0 ps | 280.4 / 897.5 ps | `make pnr` |
| Worst hold slack, layout by unit, port paths included, WC / BC | layout | >= 0 ps | 17.4 / 13.9 ps | `make pnr` |
| Nets left open, router DRC violations | layout | 0, 0 | 0 of 480,018, 0 | `make pnr` |
| Line / branch coverage | all | >= 90% | 99.6% / 99.5% | `make coverage` |
| Cover points hit | all | every one | 216 of 216 | `make coverage` |
| Mutant rows killed or proved equivalent | all | 30, at most 2 waived | 100 rows, 83 killed, 15 equivalent, 2 waived | `make mutants` |
| Formal proofs | layout | proved | Tracker, release, filter scrub, cache fill and policing safety proved. 3 progress and 12 reassembly properties bounded only | `make formal` |

Every other figure, with the synthesis and layout tables, is given in
[Damson-DPI Results](doc/results.rst). Known issues and weaknesses are
listed in [Damson-DPI Known Issues](doc/known_issues.rst).

## Documents

- [doc/interface.rst](doc/interface.rst): ports, formats, registers, reset
  and ordering rules.
- [doc/architecture.rst](doc/architecture.rst): units, interfaces and
  pipeline stages.
- [doc/design_review.rst](doc/design_review.rst): review findings and their
  tests.
- [doc/test_plan.rst](doc/test_plan.rst): features, tests and cover points.
- [doc/results.rst](doc/results.rst): every measured figure, synthesis and
  layout.
- [doc/known_issues.rst](doc/known_issues.rst): failing tests, missed
  targets and missing features.
- [doc/formal.rst](doc/formal.rst): formal properties, harnesses, split
  equivalence and their results.
- [doc/mutants.rst](doc/mutants.rst): the planted-fault table, its runner and
  proofs.
- [doc/coverage.rst](doc/coverage.rst): the coverage run and its exclusions.
- [doc/update_protocol.rst](doc/update_protocol.rst): the update protocol and
  the Murphi models.
- `include/dmsn_regs.h`: register header for software.
