==============
Known Issues
==============

.. sectnum::

Failing Tests and Missed Targets
================================

A test that fails is kept in the suite, listed here with its figure and the
make target that measured it, and named in ``dv/known_failing.txt`` so that
``make test`` reports it without failing. No registered test fails and no
target is missed in the latest run of ``make test``.

Weaknesses
==========

The table lists weaknesses found by the tests, the checks or by reading the
design, which no test shows as a failure.

=============================================== ==============================================
Weakness                                        Detail
=============================================== ==============================================
Latency margin                                  The all-hit latency figure is 47 cycles
                                                (small build) and 46 (large) against 48, so
                                                one more pipeline stage on the candidate path
                                                would miss the target (``make test-top_figures``,
                                                ``make test-top_figures_large``)
Formal depth                                    The three progress properties are bounded at
                                                24 cycles from reset, which reaches a reused
                                                reorder slot only in its last cycles, so their
                                                bounds are not worst-case latencies. Runs of
                                                abc pdr on them were stopped undecided after
                                                6 to 7 minutes, and the invariants needed for
                                                k-induction have not been written. The 15
                                                safety properties are proved for every depth
                                                (``make formal``, Damson-DPI Formal
                                                Verification, section Limits)
Cover points in generate loops                  Verilator counts the instances of a cover
                                                property in a generate loop as one point, so the
                                                comparator's cover points do not tell its two lanes
                                                apart (``make coverage``)
Top-level test checks                           Some top-level cases reach their corner without
                                                asserting it: top_corners checks the reports of
                                                the full-tracker, merged-miss and full-reorder
                                                cases but only logs the fill count and the
                                                stall, top_random_large random_errors only logs
                                                how many reports carried the scan-error flag,
                                                and random_resets resets even when no packet is
                                                in flight after 500 polls. The cover points of
                                                ``make coverage`` show whether each corner was
                                                reached
Extension row ownership                         The command engine checks that a row number
                                                names a row of the table, not that the row is
                                                free for a new-row ADD or lies in the bucket's
                                                chain. A host that reuses a row too early
                                                overwrites another chain inside the table
Empty packets                                   A packet of zero bytes costs one idle output
                                                cycle in egress
Mutant table                                    The first mutant run was made before the table
                                                was committed
Timing margin                                   The clock is met by the synthesis estimate of
                                                the layout at the slow corner, by 38 ps in the
                                                small build (record cache first stage, tag
                                                compare to waiting-list allocation) and 18 ps
                                                in the large build (tracker match store read
                                                address). No layout of a full-size build was
                                                run to confirm it (``make synth``)
Unbuffered paths                                Timed as synthesis writes it, before any buffer
                                                is added, the netlist misses the clock on nets
                                                of high fan-out, down to -1,716 ps (small) and
                                                -7,062 ps (large, history read address to 32
                                                macros). Layout must build buffer trees on
                                                them (``make synth``)
Hold and reset timing                           Synthesis times setup at one corner only. Hold
                                                and the minimum port delays, and recovery and
                                                removal of the reset, which the constraints
                                                leave untimed until the clock tree is built, are
                                                checked in layout alone
Memory limit                                    Synthesis builds arrays of up to 8,192 bits
                                                from flops, to keep the record cache's tag store
                                                in flops. Another array of 4,097 to 8,192 bits
                                                that does not use a RAM wrapper would also
                                                become flops without stopping the run
Layout by unit                                  The layout build synthesizes to about 255,000
                                                cells, so its 13 units are laid out apart and
                                                the wiring between them and the reset
                                                synchronizer are not laid out. Each unit's
                                                ports are timed with the port budgets of the
                                                constraints (500 ps maximum, 50 ps minimum),
                                                not with its neighbours' paths. The Bloom and
                                                history units are laid out whole at over
                                                40,000 cells each (``make pnr``)
Reset budget of the units                       A unit's ``rst_n`` is timed as an input
                                                launched at the ideal clock edge with the data
                                                port budgets. The synchronizer's own clock
                                                latency is not counted, so removal is met by
                                                delay buffers that hold repair adds on the
                                                reset net of each unit, and the real reset
                                                tree of the top is not timed (``make pnr``)
Gate-level coverage                             The gate-level scan test and reset check run on
                                                the synthesized netlist of the whole build. The
                                                routed unit netlists are covered by the
                                                equivalence check alone, and the scan test is
                                                one directed case (``make gate``)
Macro views                                     The RAM macro has no GDS and one typical-corner
                                                Liberty view, which serves both layout corners.
                                                The gate-level runs use the testbench's own
                                                model of it
Equivalence claim                               The routed units are proved in mode replace
                                                with free registers, and clock crossings and
                                                glitches are not checked (``make pnr``)
Large-build random traffic                      The large build runs the random traffic, error
                                                and reset runs on one seed each, with fewer
                                                packets than the small build, and the
                                                heavy-backpressure run only on the small build
                                                (``make test-top_random_large``)
Queue sizes at the ports                        The interface specification gives no reorder or
                                                tracker size. The reorder test checks only that
                                                the candidate count stands still while input
                                                stalls grow, and the tracker test logs the fills
                                                seen in one DRAM latency without checking them
                                                (``make test-top_corners``)
Shared fills                                    The interface specification allows but does not
                                                require misses to one record to share a fill,
                                                so the merged-miss test checks the reports and
                                                only logs the fill count
                                                (``make test-top_corners``)
=============================================== ==============================================

Features and Checks Not Yet Provided
====================================

The table lists what the block does not yet provide.

=============================================== ==============================================
Item                                            Reason
=============================================== ==============================================
Murphi models in CI                             ``make model`` runs outside CI by design
=============================================== ==============================================
