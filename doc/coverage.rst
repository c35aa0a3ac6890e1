================================
Damson-DPI RTL Coverage
================================

.. sectnum::

Line and branch coverage of the RTL is measured on Verilator 5.052. Every
cocotb test registered in ``dv/tests.mk`` is run on a Verilator model of its
own toplevel and file list, built with line coverage and with assertions
enabled, so the bound checkers run as they do on the simulator. The coverage
files of all tests are merged, and the figures are computed per RTL file and
in total against a target of 90% for lines and for branches.

Measurement
===========

Builds
------

One model is built for each pair of toplevel and file list, and every test
that names the pair runs on it. The objects are kept in
``build/coverage/build`` and are rebuilt only when the sources or the options
change. The table lists the Verilator options.

=================================== ==========================================
Option                              Purpose
=================================== ==========================================
``--coverage-line``                 Line points, and branch points of if,
                                    else, ?: and case items
``--assert``                        Immediate and concurrent assertions, so
                                    the bound checkers run
``--timing``                        Timing controls, as in ``make lint``
``--vpi --public-flat-rw``          Access from cocotb to every signal and
                                    memory
``--timescale 1ns/1ps``             Same default time unit as ``make test``
``-Wno-fatal -Wno-lint -Wno-style`` Lint warnings are left to ``make lint``
=================================== ==========================================

Toggle coverage is left off, to keep the models small. The C++ model is
compiled at ``-O1``, because at ``-Os`` the larger units take minutes per file
to compile, and at ``-O0`` the top-level tests run over ten times slower. All
compiles share one pool of ``JOBS`` job slots (the number of cores unless
given), so the top-level models get the whole machine once the unit models
are done.

Test runs
---------

Each test runs in its own folder, ``build/coverage/run/NAME``, with the same
cocotb module, Python path and seed as ``make test`` gives it. The tests run
in parallel, one per job, and a test starts as soon as its model is built.

Every variable of the model starts at zero. With random start values the
reset input can start high, and the bound checkers then fire at the clock edge
of time zero, before the testbench drives the reset. Assertion failures do not
stop the test. They are counted from the test log after the run.

A test passes when every test case in its results file passes and its log
holds no error. A failure listed in ``dv/known_failing.txt`` counts as a known
issue, as it does for ``make test``.

Figures
=======

The figures cover every ``.sv`` file under ``rtl/`` except the bound checkers
in ``rtl/checkers`` and the generated table package ``rtl/dmsn_hash_pkg.sv``.
Points are merged across tests and instances, so a point counts as hit when
any instance of its module hits it in any test. The table gives the rules.

============ ==============================================================
Figure       Rule
============ ==============================================================
Line         A source line spanned by a line or branch point counts once. It
             is hit when any point that spans it has a count above zero.
Branch       Each if arm, else arm (also the implied else of an if without
             one), ?: arm and case item counts as one branch.
Target       90% for the line figure and 90% for the branch figure, both
             taken over all RTL files together
============ ==============================================================

Per-file figures under the target are flagged in the report but do not fail
the run.

Running
=======

The command is ``make coverage``. It passes every registered test to
``scripts/coverage.py``, which builds, runs, merges and reports. The last line
of the report has the form shown below.

::

  COVERAGE line=98.6% branch=97.0% target=90%

The run exits non-zero when any of these holds:

* a model does not build, which is reported as "does not compile" with the
  first error,
* a test fails, times out or writes no coverage file,
* an RTL file is compiled by no build whose tests ran,
* the line or branch figure is under the target.

The table lists the files the run leaves in ``build/coverage``.

======================== ===================================================
File                     Contents
======================== ===================================================
``merged.dat``           Coverage points of all tests, merged
``missed.txt``           Every RTL point that was not hit, file and line
``annotated/``           Sources annotated with the merged counts
``build/NAME/build.log`` Verilator and compiler output of one model
``run/NAME/sim.log``     Log of one test
======================== ===================================================

A subset of the tests runs with ``make coverage ONLY="fifo regs"``. Its
figures cover those tests only, and the RTL files that they do not build are
reported as not measured, so such a run always fails.

Exclusions
==========

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, as a
file, a pattern and a reason. The pattern is a regular expression for the
line on which a point starts, a ``first .. last`` pair for a span of lines, or
``*`` for the whole file. The report prints every exclusion with the number of
points it removed.

An exclusion is allowed only for a point that no test can reach or that
Verilator cannot count. Examples are the default arm of a case that has an
arm for every value of its selector, a function evaluated only at elaboration
and a file that no registered test builds. A point that a test could reach is
never excluded. It is either covered by a new test or left in the figures.

Measured Figures
================

The figures below were measured with ``make coverage`` on 8 cores. All 35
registered tests were built and run on Verilator and all passed: 28 unit tests
(axi_read, bloom, filter_accuracy, cache, cache_large, cache_layout,
collector, collector_large, collector_layout, command, add_cost,
command_layout, fifo, compare, hash, hash_large, history, history_large,
history_layout, ingress, ingress_large, model, regs, release, release_large,
tracker, window and window_large) and the 7 top-level tests (top_scan,
top_errors, top_reset, top_command, top_random, top_figures and
top_line_rate_large). No test failed on Verilator, and no unit failed to
compile.

The table gives the figures per RTL file. Files made only of instances and
continuous assignments (``dmsn_top.sv``, the three build wrappers and
``dmsn_ram_2r1w.sv``) carry no line points and are left out of it.

====================================== ========= ====== ======== ========
RTL file                               Lines     Line % Branches Branch %
====================================== ========= ====== ======== ========
``rtl/back/dmsn_cache.sv``             266/266   100.0  116/116  100.0
``rtl/back/dmsn_compare.sv``           120/120   100.0  30/30    100.0
``rtl/back/dmsn_egress.sv``            187/187   100.0  92/92    100.0
``rtl/back/dmsn_history.sv``           60/60     100.0  24/24    100.0
``rtl/back/dmsn_reorder.sv``           102/102   100.0  66/66    100.0
``rtl/back/dmsn_tracker.sv``           110/110   100.0  36/36    100.0
``rtl/back/dmsn_tracker_entries.sv``   157/157   100.0  66/66    100.0
``rtl/common/dmsn_fifo.sv``            15/15     100.0  16/16    100.0
``rtl/common/dmsn_ram_1r1w.sv``        6/6       100.0  4/4      100.0
``rtl/common/dmsn_reset_sync.sv``      5/5       100.0  2/2      100.0
``rtl/control/dmsn_axi_read.sv``       64/64     100.0  22/22    100.0
``rtl/control/dmsn_command.sv``        253/257   98.4   117/119  98.3
``rtl/control/dmsn_command_fetch.sv``  110/113   97.3   51/55    92.7
``rtl/control/dmsn_command_hash.sv``   67/67     100.0  16/16    100.0
``rtl/control/dmsn_regs.sv``           185/185   100.0  94/94    100.0
``rtl/control/dmsn_regs_counters.sv``  25/25     100.0  10/10    100.0
``rtl/dmsn_pkg.sv``                    1/1       100.0  0/0      -
``rtl/front/dmsn_bloom.sv``            77/77     100.0  16/16    100.0
``rtl/front/dmsn_bloom_write.sv``      75/75     100.0  22/22    100.0
``rtl/front/dmsn_collector.sv``        119/119   100.0  50/50    100.0
``rtl/front/dmsn_collector_select.sv`` 17/17     100.0  8/8      100.0
``rtl/front/dmsn_flow_context.sv``     115/117   98.3   50/52    96.2
``rtl/front/dmsn_hash.sv``             42/42     100.0  10/10    100.0
``rtl/front/dmsn_ingress.sv``          126/126   100.0  60/60    100.0
``rtl/front/dmsn_window.sv``           28/28     100.0  12/12    100.0
Total                                  2332/2341 99.6   990/998  99.2
====================================== ========= ====== ======== ========

The run ended with the line below and exit status 0.

::

  COVERAGE line=99.6% branch=99.2% target=90%

The eight points not hit are two case defaults in ``dmsn_command.sv`` (lines
458 and 581), three ?: arms and one case item in ``dmsn_command_fetch.sv``
(lines 75, 137, 140 and 147), and one if arm and one case item in
``dmsn_flow_context.sv`` (lines 70 and 344). The exclusions removed 15 points:
10 in ``class_length`` of ``dmsn_pkg.sv``, 4 in ``bucket_columns`` of
``dmsn_collector.sv`` and 1 in ``dmsn_tracker_entries.sv``. The layout top
level was excluded whole.

The run took 992 s, 29 models being built from scratch in the first 11
minutes. The machine carried a load average of 20 to 25 from other jobs
during the run. The longest test, top_figures, took 367 s.
