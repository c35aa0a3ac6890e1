==============
Known Issues
==============

.. sectnum::

Failing Tests and Missed Targets
================================

No registered test fails in the latest run of ``make test``. A test that
fails is kept in the suite, listed here with its figure and the make target
that measured it, and named in ``dv/known_failing.txt`` so that ``make test``
reports it without failing.

``make coverage`` fails because two cover points of the test plan are not
hit. ``failed_flags`` and ``failed_row`` wait for the FLAGS and ROW
descriptor checks (codes 9 and 10), which the command engine does not make
yet, and for a test that posts such descriptors. The stimulus for each is
given in the Damson-DPI Test Plan (section 3).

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
Cover points in generate loops                  Verilator counts the instances of a cover
                                                property in a generate loop as one point, so the
                                                comparator's cover points do not tell its two lanes
                                                apart (``make coverage``)
Descriptor row numbers                          The command engine does not check row and
                                                expected-head numbers against the build's
                                                extension rows
Empty packets                                   A packet of zero bytes costs one idle output
                                                cycle in egress
Mutant table                                    The first mutant run was made before the table
                                                was committed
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
