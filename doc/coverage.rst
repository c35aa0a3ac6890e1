================================
Damson-DPI RTL Coverage
================================

.. sectnum::

Coverage of the RTL is measured on Verilator 5.052. Every cocotb test
registered in ``dv/tests.mk`` is run on a Verilator model of its own toplevel
and file list, built with line and user coverage and with assertions enabled,
so the bound checkers run and count their cover points as they do their
assertions on the simulator. The coverage files of all tests are merged, and
``verilator_coverage`` gives the line and branch figures of the RTL and the
count of every cover point. The line and branch figures must reach 90%, and
every cover point of the test plan (Damson-DPI Test Plan, section 2) must be
hit.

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
``--coverage-user``                 A point for every ``cover property``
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
to compile, and at ``-O0`` the top-level tests run over ten times slower.

The Verilator runtime (``verilated.o`` and the objects beside it) depends
only on its compile commands, which are the same for every model built with
the same options. The first model of a kind publishes its runtime objects in
``build/coverage/build/runtime``, and the models built after it link those
instead of compiling their own. The runtime takes about 20 s of compiler time,
which is most of a small unit model's build.

Test runs
---------

Each test runs in its own folder, ``build/coverage/run/NAME``, with the same
cocotb module, Python path and seed as ``make test`` gives it. Builds and
test runs share one pool of ``JOBS`` job slots (the number of cores unless
given). A test run takes one slot, and a model's compile takes one slot and
any further slots that it finds free. A test ranks by its place in
``COVERAGE_FIRST`` in the Makefile, where the longest tests stand first, and
the tests not named there rank last. A model ranks by its best test. A free
slot goes to the best ranked of the next model to build (at most two at a
time) and the ready tests, a model first on equal rank. A test is ready as
soon as its model is built, but waits while a model that ranks before it is
still to be built, so that the compile of that model takes the free slots.
The top-level models are thus built first on the whole machine, the longest
tests start as soon as they are built, and the unit models and short tests
fill the slots that the long tests leave.

The model starts from random values (``+verilator+rand+reset+2``), seeded
with the test's seed (``+verilator+seed+N``), as the simulator starts from a
random two-state state in ``make test``. The testbench (``start_clock`` in
``dv/lib/dmsn_tb.py``) drives clock and reset low ahead of the simulator's
first evaluation, because from random values that evaluation can see a rising
clock edge, and the bound checkers would then sample the random state. It
then pulses the reset high and low before the clock's first rising edge,
because a reset input that started low gives the asynchronous resets no
falling edge. Assertion failures do not stop the test. They are counted from
the test log after the run.

Verilator evaluates the whole model again after every write from the
testbench, also one that leaves a value as it was, so the top-level
environment writes ``s_axis_tvalid`` only when its value changes. Writing the
clock at once on Verilator, rather than as a deposit, which Verilator applies
only after one more evaluation, saved a further part of the CPU time and left
the figures of the tests compared unchanged. It was withdrawn because the
unit test ``hash_large`` then failed the checker's ``beat_delivered``
assertion at a reset asserted within a clock cycle, where the deposited clock
and the simulator pass. The cause was not traced.

A test passes when every test case in its results file passes and its log
holds no error. A failure listed in ``dv/known_failing.txt`` counts as a known
issue, as it does for ``make test``.

A test whose cases are long and independent of each other is run in parts,
so that its cases run side by side. Its registration names the parts in
``NAME_PARTS``, each a case or several cases joined by ``+``, and a last part
takes the cases that no part names. Each part runs in its own folder as
``NAME.CASE`` after its first case, and the last as ``NAME.others``. The
cocotb module, the seed and the model are those of the whole test, and
``COCOTB_TEST_FILTER`` selects the cases of the part. Because cocotb seeds
each case from the module, the case name and the seed, a case draws the same
random values whether it runs alone or after the other cases, and every case
still runs exactly once. ``make test-NAME`` runs the whole module as before.
A part is judged as a test is, and fails as well when a case that it names did
not run. An assertion failure in a part's log is listed under the whole
test's name (``NAME.assertions``). The table lists the tests that run in
parts.

========================================== ============================================
Test                                       Parts
========================================== ============================================
``top_parity_figures_large``               filter_scrub_full_load, cache_scrub_passes,
                                           line_rate_scrub, others
``top_parity_figures``                     filter_scrub_full_load, cache_scrub_passes,
                                           line_rate_scrub, others
``top_rate_match_large``                   latency_sweep_seeds_1_to_5,
                                           latency_sweep_seeds_6_to_10,
                                           latency_sweep_seeds_11_to_15,
                                           latency_sweep_seeds_16_to_20, others
``top_rate_match``                         latency_sweep_seeds_1_to_5,
                                           latency_sweep_seeds_6_to_10,
                                           latency_sweep_seeds_11_to_15,
                                           latency_sweep_seeds_16_to_20, others
``top_rate_match_stream_large``            latency_sweep_seeds_1_to_5,
                                           latency_sweep_seeds_6_to_10,
                                           latency_sweep_seeds_11_to_15,
                                           others (seeds 16 to 20)
``top_rate_match_stream``                  latency_sweep_seeds_1_to_5,
                                           latency_sweep_seeds_6_to_10,
                                           latency_sweep_seeds_11_to_15,
                                           others (seeds 16 to 20)
``top_police_figures``                     latency_seeds_1_to_5, latency_seeds_6_to_10,
                                           latency_seeds_11_to_15,
                                           latency_seeds_16_to_20, line_rate,
                                           replay_sixteen_ids, others
``top_police_latency_large``               latency_seeds_1_to_5, latency_seeds_6_to_10,
                                           latency_seeds_11_to_15,
                                           others (seeds 16 to 20)
``top_police_latency_stream_large``        latency_seeds_1_to_5, latency_seeds_6_to_10,
                                           latency_seeds_11_to_15,
                                           others (seeds 16 to 20)
``top_parity``                             reset_at_repair_under_traffic,
                                           reset_during_repair (with repair_meets_set,
                                           both_shadows_hard, stuck_filter_bit and the
                                           four flips_during cases), others
``top_parity_cache``                       lookup_meets_scrub_invalidation (with
                                           neighbour_lookup_meets_scrub), others
``top_parity_random_large``                random_flip_resets, others
``top_reassembly_figures``                 line_rate, line_rate_reordered_1pct,
                                           line_rate_reordered_5pct, latency_hit,
                                           others
``top_reassembly_random_large``            reordered_traffic, others
``top_reassembly_random``                  reordered_traffic, reordered_errors,
                                           others
``top_reassembly_figures_reordered_large`` line_rate_reordered_1pct, others
``top_attack_large``                       collision_attack, others
``top_channels_large``                     lookup_at_install,
                                           reset_with_fills_in_flight,
                                           address_held_on_one_channel +
                                           back_to_back_cold_lookups,
                                           full_fill_table + ring_reads_meet_fills +
                                           error_on_one_channel, others
``top_channel_figures_large``              fill_rate_both_channels,
                                           fill_rate_one_channel, others
========================================== ============================================

Figures
=======

The line and branch figures cover every ``.sv`` file under ``rtl/`` except the
bound checkers in ``rtl/checkers`` and the generated table package
``rtl/dmsn_hash_pkg.sv``. The cover points are those of the bound checkers.
Before the figures are taken, every point is given its module as instance
name, without the suffix that Verilator adds for a parameter set, so that
``verilator_coverage`` adds up the instances and parameter sets of a module
and the same source file compiled in several models. A point then counts as
hit when any instance of its module hits it in any test. The table gives the figures.

============ ==============================================================
Figure       Rule
============ ==============================================================
Line         Line points of ``verilator_coverage``, one for each block of
             statements, after the exclusions
Branch       Branch points of ``verilator_coverage``: if and else arms (also
             the implied else of an if without one), ?: arms and case items,
             after the exclusions
Cover points Every labelled ``cover property`` in ``rtl/checkers``, with its
             count summed over instances and tests
Target       90% for the line figure and 90% for the branch figure, both
             taken over all RTL files together, and a count above zero for
             every cover point
============ ==============================================================

The per-unit figures of ``verilator_coverage`` are printed in the report but
do not fail the run.

Running
=======

The command is ``make coverage``. It passes every registered test to
``scripts/coverage.py``, which builds, runs and merges. It prints every model
with the wall time of its Verilator and compile steps and their CPU time,
every test or part with its result, wall time and CPU time, the summaries of
``verilator_coverage``, the exclusions with the number of points that each
removed, and every cover point with its count. The CPU times stay comparable
on a busy machine, where the wall times do not. The last line of the report
has the form shown below.

::

  COVERAGE line=99.4% branch=99.5% covers=142/142 target=90%

The run exits non-zero when any of these holds:

* a model does not build, which is reported as "not built" with the first
  error,
* a test or part fails, times out, is killed by a signal, passes no case, or
  writes no coverage file, judged as ``make test`` judges it (a case named in
  ``dv/known_failing.txt`` is reported and does not fail the run),
* a name in ``COVERAGE_FIRST`` or ``ONLY`` is no registered test or part,
* an RTL file is compiled by no model whose tests ran,
* the line or branch figure is under the target,
* a cover point is not hit, or is in no model that ran ("not built").

The table lists the files the run leaves in ``build/coverage``.

======================== ===================================================
File                     Contents
======================== ===================================================
``merged.dat``           Coverage points of all tests, merged
``rtl.dat``              RTL line and branch points after the exclusions
``cover.dat``            Cover points of the bound checkers
``annotated/``           Sources annotated with the merged counts, counts
                         under 10 marked ``%`` (``%000000`` not hit)
``build/NAME/build.log`` Verilator and compiler output of one model
``build/runtime/KEY/``   Verilator runtime objects shared by the models
``run/NAME/sim.log``     Log of one test or part
======================== ===================================================

A subset of the tests runs with ``make coverage ONLY="fifo regs"``. A test's
name selects all its parts, and ``NAME.CASE`` one part. The figures cover
those tests only, and the RTL files that they do not build are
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
Cover points are never excluded.

Measured Figures
================

The figures below were measured by the coverage step of ``make ci``, run
through ``.ci/run`` with an empty HOME in a clean clone of the final sources
on 8 cores. All registered tests were run on Verilator from a random start
in 152 runs, which passed 945 cases with none failed.

The table gives the totals of ``verilator_coverage``. The per-unit figures
are 100% for lines and branches except in the units named below it.

============ ========= ========
Figure       Points    Measured
============ ========= ========
Line         904/908   99.6%
Branch       1457/1464 99.5%
Cover points 216/216   --
============ ========= ========

The run ended with the line below.

::

  COVERAGE line=99.6% branch=99.5% covers=216/216 target=90%

The points not hit are the default arms of case statements in
``dmsn_command.sv``, ``dmsn_command_fetch.sv`` and ``dmsn_command_filter.sv``,
the ``TAIL_CARRIED`` return of ``dmsn_flow_context.sv`` (a branch), five
branches of ``dmsn_command_filter.sv`` and one branch of
``dmsn_bloom_write.sv``. The five are the waits of the filter-write sequence
for a set, a family change and the spare's clear to be accepted. The Bloom
array accepts each of them at once outside the sweep after reset, and the
engine runs only after that sweep, so no test can reach them. They are left
in the figures rather than excluded. The exclusions removed 16 points: 10 in
``class_length`` of ``dmsn_pkg.sv``, 4 in ``bucket_columns`` of
``dmsn_collector.sv``, 1 in ``dmsn_tracker_entries.sv`` and 1 in
``dmsn_bloom_scrub.sv``.

The coverage run took 2,015 s beside a layout run of four cores and spent
12,463 s of CPU time on its test runs and 1,234 s on its model builds, so
on 8 cores it is bound by the total CPU time. The table gives the longest
runs by CPU time.

==================================================== ====== =======
Run                                                  CPU s  Wall s
==================================================== ====== =======
``top_parity_figures_large.filter_scrub_full_load``     312     348
``top_reassembly_random_large.reordered_traffic``       286     323
``top_attack_large.collision_attack``                   224     258
==================================================== ====== =======

Each of these is one case with one seed and is not split. On 2 cores the
same work would take about two hours.
