==============
Known Issues
==============

.. sectnum::

Failing Tests and Missed Targets
================================

No registered test fails and no target is missed in the latest run of
``make test``. A test that fails is kept in the suite, listed here with its
figure and the make target that measured it, and named in
``dv/known_failing.txt`` so that ``make test`` reports it without failing.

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
Formal depth                                    15 of the 17 SymbiYosys properties are bounded
                                                proofs of 14 to 24 cycles from reset. Only two
                                                release properties are proved for every depth
                                                (``make formal``)
Coverage start state                            Verilator starts every variable at zero in the
                                                coverage run, while the simulator starts from a
                                                random state (``make coverage``)
Descriptor row numbers                          The command engine does not check row and
                                                expected-head numbers against the build's
                                                extension rows
Empty packets                                   A packet of zero bytes costs one idle output
                                                cycle in egress
Mutant table                                    The first mutant run was made before the table
                                                was committed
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
``make synth`` and ``make pnr``                 Synthesis of the full-size design with timing,
                                                place and route of the layout build,
                                                equivalence of the routed netlist and the
                                                gate-level reset test are not scripted yet.
                                                Unit synthesis trials were run by hand and are
                                                not recorded as results
Timing of the record cache                      The tag compare, fill-table search and
                                                allocation share one stage, which may not fit
                                                2.5 ns. No synthesis of the cache was run
Murphi models in CI                             ``make model`` runs outside CI by design
=============================================== ==============================================
