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
Layout by unit                                  The layout build synthesizes to about 260,000
                                                cells, so its 13 units are laid out apart and
                                                the wiring between them and the reset
                                                synchronizer are not laid out. Each unit's
                                                ports are timed with the port budgets of the
                                                constraints (500 ps maximum, 50 ps minimum),
                                                not with its neighbours' paths. The Bloom and
                                                history units are laid out whole at over
                                                40,000 cells each (``make pnr``)
Reset timing of the units                       A unit's ``rst_n`` carries the synchronized
                                                reset, and the constraints take every path
                                                from the ``rst_n`` port out of timing, so
                                                recovery and removal are not timed in the unit
                                                layouts (``make pnr``)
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
=============================================== ==============================================

Features and Checks Not Yet Provided
====================================

The table lists what the block does not yet provide.

=============================================== ==============================================
Item                                            Reason
=============================================== ==============================================
``make synth``                                  Synthesis of the full-size design with timing
                                                is not scripted yet. Unit synthesis trials were
                                                run by hand and are not recorded as results
Timing of the record cache                      The tag compare, fill-table search and
                                                allocation share one stage, which may not fit
                                                2.5 ns. No synthesis of the cache was run
Murphi models in CI                             ``make model`` runs outside CI by design
=============================================== ==============================================
