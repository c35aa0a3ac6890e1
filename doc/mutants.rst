==================================
Damson-DPI Mutant Table
==================================

.. sectnum::

The mutant table (``dv/mutants.tsv``) holds deliberate test bugs. Each row is
a one-line fault in the RTL, planted to check that the unit test named in the
row notices it. A mutant is never applied to the sources. The runner copies
the repository to ``build/mutants/mN`` (under ``$BUILD_DIR`` when that is
set), replaces the line in the copy and runs
``make test-<test>`` there. The mutant is killed when a test case of that run
fails, and the testbench's cycle watchdog counts as a failing test case. A
copy that does not build, or a run stopped by the wall-clock time-out of 900 s,
is not a kill.

Table Format
============

The table is tab-separated, with two comment lines before the header. The
table gives the columns.

========== ==============================================================
Column     Contents
========== ==============================================================
id         Mutant number, never reused
unit       Unit whose file list the line was drawn from
file       Source file, relative to the repository
line       Line number in the file
kind       ``control`` or ``data``
old        Original line, without indentation
new        Mutated line, without indentation
test       Registered test that must kill the mutant
occurrence Copy of ``old`` in the file that the row names, counted from 1
           at the top, and empty in the rows drawn before row 90
========== ==============================================================

Rows are only added, and never edited. A row leaves the table only when its
copy does not build or its logic is gone from the line it names, so that the
runner reports the line gone. Section `Rows Taken Out`_ then names the row
that replaces it. A line that moved, within its file, to a place where its
text stands twice or to another file of its unit, keeps its row, because the
runner finds it (section `Running`_). Where the logic was reworded or moved to another file, the new
row is placed on its current line with the operator of the old row. Where the
logic itself is gone, the new row is drawn by the script from the code that
replaced it. Mutant 14 was removed because its copy does not build.

Drawing
=======

Lines are drawn by ``scripts/mutants.py draw`` from the synthesis files of a
unit (``rtl/*/dmsn_<unit>.f``). A line is a candidate when it is not a
comment, declaration, port connection or assertion, does not name the reset
input, and an operator of the fixed list in ``scripts/mutants.py`` applies to
it (for example ``&&`` to ``||``, ``<`` to ``<=`` or ``1'b0`` to ``1'b1``).
The first operator of the list that matches is applied, and the arrow of a
nonblocking assignment is never mutated. A candidate whose text names a handshake or state word (valid,
ready, count, state and the like) is of kind ``control``, and every other
candidate is of kind ``data``.

The candidates of a unit are ordered by ``shuf`` fed a fixed random source,
built from the seed (20261220 unless ``--seed`` is given) plus the next free
id, so a draw from the same sources gives the same rows. Half of each unit's
count, rounded up, is taken from control lines and the rest from data lines.
Lines already in the table are skipped. Later draws add rows at the end of
the table, with the occurrence of each line, by
``python3 scripts/mutants.py draw unit:count:test ...``. With ``--file PATH``
a draw takes only the candidates of that file of the unit. With
``--since REV`` a draw takes only the lines that differ from revision REV
(every line of a file that REV does not hold), so that the rows of a new
feature fall on its new lines. With ``--lines FIRST:LAST`` and one ``--file``
a draw takes only the candidates within that line range, and with ``--kind``
only the candidates of that kind, which then supply the whole count. A row
that replaces one taken out is drawn with both, from the logic that the old
row stood on and with the old row's kind, so the halves of the table stay as
they were drawn.

The table gives the draws that make up the table.

===================================================== =========== ============
Draw                                                  Ids         Rows
===================================================== =========== ============
First draw                                            1 to 27     25
``cache:3:cache axi_read:1:axi_read``                 28 to 31    4
``collector:1:collector``                             32          1
``--since`` 1.0: hash 2, bloom 2, command 4, regs 2    33 to 42    10
``--since`` 1.1: reassembly 6, ingress 4, regs 2       43 to 53    11
``--since`` 1.2: ingress 6, collector 2, release 2      54 to 63    10
``--since`` the rate match: tracker 2                   64 to 65    2
``--since`` 1.3: bloom 4, cache 4, regs 2, command 2  66 to 77    12
``--since f736ffb regs:2:regs``                       78          1
``--since`` 1.4: cache 8, axi_read 2, regs 2          79 to 89    11
Placed on the lines of rows 28, 72, 75 and 74         90, 92 to   4
                                                      94
``--file rtl/back/dmsn_cache_fills.sv cache:1:cache`` 91          1
``--since`` 1.5 on the collector, for row 61          95          1
``--since`` 1.5: collector 6, ingress 1               96 to 102   7
``--since`` 1.5: regs 1, release 1, bloom 1           103 to 105  3
``--lines`` and ``--kind``, for rows 2, 7, 11, 29, 44  106 to 110  5
``--since`` the acceptance enable: ingress 2          111 to 112  2
``--since`` the late flush-all: reassembly 1          113         1
===================================================== =========== ============

The register counts of the 1.1 and 1.4 draws gave one row, not two. The five
lines of the register file that qualified after 1.1 were all data lines, so
the control half of that count found no candidate.

Rows 106 to 110 replace rows 2, 7, 11, 29 and 44, which had left the table
before a replacement was required. Each was drawn on the committed release
1.6 sources by one command, with the old row's unit, test and kind and the
line range that now holds the old row's logic, as
``python3 scripts/mutants.py draw --file FILE --lines LINES --kind KIND
unit:1:test``. The table gives the draws.

==== ======== ================================== ========== ======= ============================
Row  Replaces File                               Lines      Kind    Unit, count and test
==== ======== ================================== ========== ======= ============================
106  2        ``rtl/front/dmsn_ingress.sv``      280:283    control ``ingress:1:ingress``
107  7        ``rtl/front/dmsn_hash.sv``         129:143    data    ``hash:1:hash``
108  11       ``rtl/front/dmsn_bloom.sv``        177:190    control ``bloom:1:bloom``
109  29       ``rtl/back/dmsn_cache_waits.sv``   68:81      control ``cache:1:cache``
110  44       ``rtl/front/dmsn_reassembly.sv``   642:643    data    ``reassembly:1:reassembly``
==== ======== ================================== ========== ======= ============================

The pools held one, four, two, two and one candidates. Row 106's range is
the free-tag count update, whose condition is its only candidate. Row 107's
is the prefix XOR across classes, whose position loop row 7 mutated and which
now also loops over the two key families. Row 108's is the stage-1 probe
enables, which drive the read enable of every filter copy's port since the
scrub rewrote row 11's line. Row 109's is the free-entry search of the wait
list, which moved to ``dmsn_cache_waits.sv`` with row 29's two identical
lines. Row 110's is the append-room compare that the count sums rewrote.

The draws of rows 96 to 105 took one ``--file`` each, two rows from each
of ``dmsn_police.sv``, ``dmsn_police_count.sv`` and the collector's own
changed lines and one from each other file. A draw of one row takes a control
line, so seven of these ten rows are control rows and three are data rows.

Running
=======

Every row is run with ``make mutants``, which calls
``python3 scripts/mutants.py run`` with the waived rows (``MUTANT_WAIVED``)
and the rows proved equivalent (``MUTANT_EQUIVALENT``) from the Makefile. A
subset runs with ``python3 scripts/mutants.py run --jobs 6 unit ...`` or
``--ids N ...``. A row is killed when its ``make test-<test>`` target fails,
which it does on a failed test case and on a simulator error such as a failed
checker assertion.

A row's line is found by its text alone, so edits elsewhere in the file do
not lose it. A row with an occurrence takes that copy of its text. A row
without one takes the copy nearest its recorded line number anywhere in the
file, and two copies equally near make the row ambiguous.

The text is compared with runs of blanks collapsed to one space. A statement
that the formatter wrapped over several lines matches as its lines joined,
and in the copy the whole statement is replaced by the row's new text on one
line.

When the text is gone from the row's own file, the runner searches the other
files of the row's unit, as its file list names them. Text that stands there
exactly once is taken, wherever it is, which follows a line that a split of
the unit moved into a new file. Text that stands there more than once makes
the row ambiguous, and text found in no file of the unit leaves the line gone.
An ambiguous row is resolved by a pin in the follow table
(``dv/mutants_follow.tsv``), which names the row's id, a file of its unit and
the copy of the text in that file, counted from the top. A pin overrides the
search, also in the row's own file, and a pinned copy that is missing leaves
the line gone. The rows themselves are never edited. ``prove.py`` finds a
row's line and replaces its statement in the same way, and writes the
mutated copy under the name of the file it was found in.

Every row is found before any is run, including the waived and proved rows. A row whose line is
gone or ambiguous is printed as ``FAILED`` with its text on the error output
and is not run, and neither a proof nor a waiver lets it pass. A waiver
covers only a row that survives. A row whose copy does not build fails too.
The runner prints one line per row with the line number it found, and closes
with a count in which a killed, waived or proved row passes. It exits
non-zero when a row fails, so a row fails every run until it leaves the
table.

The copy is taken from the tree that holds the script, uncommitted edits
included. A kill counts only when the same test passes on the unmutated
sources. While others are editing the work tree, rows are therefore run from
an export of the committed sources (``git archive``) that holds the new
table and script.

A surviving mutant must be killed by a new test case or proved equivalent to
the original RTL. At most two rows of the whole table may be waived, each with
a written reason in section `Waivers`_. The proofs of section
`Equivalence Proofs`_ are not rerun by ``make mutants``, but each is bound to
the sources it read by a digest (section `Proof Digests`_).

Results
=======

The first run was made before the table was committed, and mutants 6, 7, 8,
11, 15 and 16 survived it. A test case was then added for mutant 8, and
mutants 6, 7 and 15 were proved equivalent. Row 14 left the table because its
copy does not build (it inverts an elaboration check). Row 13 left it because
a later change to the collector removed its line, and row 32 was drawn in its
place. Row 7 left it when the keyed hash unit repeated its line
(``for (int position = 0; position < BEAT_BYTES; position++) begin``) within
the distance at which the runner looks for a moved line, so the runner can no
longer tell which copy the row names. Its equivalence proof left with it.
Rows 33 to 42 were drawn on the lines added for hash-seed rotation, rows
43 to 53 on the lines added for TCP reassembly, rows 54 to 65 on the lines
of the output allowance (the rate match, the collector's lowering, the
settlement in egress and the tracker's write order), and rows 66 to 77 on the
lines of parity and scrub (filter array, record cache, registers and command
engine), with
``python3 scripts/mutants.py draw --since 2d2d5db bloom:4:bloom_parity
cache:4:cache_parity regs:2:regs command:2:command`` run on the uncommitted
parity sources. Row 11 left the table when the filter scrub rewrote its line,
the read enable of a filter copy's port, which now reads the stage-1 enable
alone because idle cycles load the scrub's enables into the same register.
Row 78 was drawn on the register that holds both scrubs off until INIT_DONE,
with ``python3 scripts/mutants.py draw --since f736ffb regs:2:regs``, which
found one line with an operator. That register moved row 75's line 11 lines
down, to 6 lines above a second line with the same text, and the runner then
found two lines in its window and reported the line gone. The runner now
takes the nearest line, which is row 75's own.

The rows of the filter, cache, register and command units (9, 10, 25 to 28,
30, 35 to 42, 53 and 66 to 77) were run with
``python3 scripts/mutants.py run --jobs 3 bloom cache regs command`` on the
parity sources. All were killed except rows 74 and 76. Row 74 was then proved
equivalent, and row 76 is waived (below).

The rows of the ingress, collector, release and tracker units (1, 3, 4, 12,
17 to 19, 22 to 24, 32, 49 to 52 and 54 to 65) were run again with
``python3 scripts/mutants.py run --jobs 3 ingress collector release tracker``
on the release 1.3 sources, with rows 55, 58 and 64 counted as proved. All
were killed except row 57, which survived and was then proved equivalent in
the small build (below).

The next run of the whole table, in a continuous integration run of a clean
clone, reported two rows' lines gone. Row 44's line, the append-room compare
of the reassembly buffer, was rewritten when the buffer began to sum its next
counts ahead of the hold decision. Row 29's line
(``if (!wait_valid_q[entry]) begin``) stands twice in ``dmsn_cache.sv``, five
lines apart, and the port added for fills in flight moved both, so the runner
can no longer tell which copy the row names. Both rows left the table, which
now holds 59 rows: 49 killed, 8 proved equivalent and 2 waived.

Rows 79 to 89 were drawn on the lines of the two DRAM channels and the
retired cache ways, with ``python3 scripts/mutants.py draw --since 4a78332
cache:8:cache_layout axi_read:2:axi_read_large regs:2:regs_channels`` on the
committed release 1.5 sources. The whole table was then run with
``python3 scripts/mutants.py run --jobs 2``. Rows 28, 30 and 72 of the record
cache reported their lines gone, because the fill table moved to
``dmsn_cache_fills.sv`` and the lookup stage's room check was rewritten. Row
75's line (``parity_overflow_q <= 1'b0;``) moved 54 lines down in
``dmsn_regs.sv``, past the runner's window, where it stands twice six lines
apart, so the runner can no longer tell which copy the row names. The four
rows left the table. Of the new rows, 79, 80, 82, 84, 85, 87 and 88 were
killed. Row 86 survived, because the cache test of its row had no case in
which the scrub clears a failing tag entry, and the case
``scrub_tag_stays_cleared`` was added, which kills it. Rows 81, 83 and 89
survived and were proved equivalent (below). The table now holds 78 rows.

The runner was then changed to find a line by its text and occurrence, and
to find the lines of proved and waived rows as well. Its first pass over the
table showed that row 74's line, the counter check of the register block,
had been rewritten when the second counter window at 0x300 was added, and
that the release 1.5 run had counted the row as proved without finding it.
Rows 28, 72, 74 and 75 were replaced by rows 90, 92, 94 and 93, placed on
the current lines with the operator that the script applies to each. Row
30's fill count update became the release input of the fill table of a
channel, and the replay's last beat now reaches it only through a port
connection, which is not a candidate. Row 91 was therefore drawn from the
fill table with ``python3 scripts/mutants.py draw --file
rtl/back/dmsn_cache_fills.sv cache:1:cache``. The five rows were run with
``python3 scripts/mutants.py run --jobs 2 --ids ...`` on a copy of the
committed release 1.5 sources, on which the unmutated ``regs``, ``cache`` and
``cache_parity`` tests pass. Rows 90 to 93 were killed. Row 90 fails 15 of the
22 cache cases and row 91 all of them. Row 92 fails the two parity cases
that fill the fill table or the wait list ahead of a retry, and
``random_parity``. Row 93 fails ``reset_values`` alone, which reads
PARITY_LOG after reset. Row 94 survived and was proved equivalent (below). A
first run of rows 90 to 93 on the shared work tree, which then held
unfinished register edits, failed seven cases of the ``regs`` test with and
without row 93, which is why the rows were run again on the committed
sources. The table now holds 82 rows.

Release 1.6 rewrote the end of a packet in the collector for the beats that
policing stops early, and row 61's line
(``assign packet_end = emit && head_entry.last && !hit_more;``) is gone. Row
95 was drawn in its place from the changed lines of the collector with
``python3 scripts/mutants.py draw --since 1210800 --file
rtl/front/dmsn_collector.sv collector:1:collector``, which took the line that
replaced it (``assign packet_end = beat_done && head_entry.last;``). Rows 96
to 105 were drawn on the other policing lines of release 1.6 with
``--since 1210800`` and one ``--file`` a draw. The collector unit gave rows
from ``dmsn_police.sv``, ``dmsn_police_count.sv`` and its own changed lines,
and the ingress, register, release and filter units gave one row each from
``dmsn_ingress_police.sv``, ``dmsn_regs_police.sv``, the policed flag of
``dmsn_release.sv`` and the failing-beat mark of ``dmsn_bloom.sv``. The
header bit that egress sends is a port connection, which is not a candidate,
and both candidates of the policed flag are control lines.

The eleven rows were committed before any of them ran. They were then run
with ``python3 scripts/mutants.py run --jobs 2 --ids 95 96 97 98 99 100 101
102 103 104 105`` on an export of the committed sources, on which the
unmutated ``collector``, ``ingress``, ``regs``, ``release`` and
``bloom_parity`` tests pass. Nine rows were killed. Rows 95, 98, 100 and 101
fail 18 or all 19 of the collector cases. Row 96 resets the open-packet flag
of the policing levels to 1 and fails four policing cases
(``police_exceed_by_one``, ``police_exceed_by_many``,
``police_group_forwarding`` and ``police_fresh_start``). Row 97 fails ten of
the policing cases. Row 102 passes every ingress case but fails the checker
assertion ``fresh_follows_enable_rise``. Row 103 fails
``read_write_and_strobes``, ``police_registers`` and ``police_write_timing``.
Row 105 fails 14 of the 15 ``bloom_parity`` cases and the filter checker's
assertion on the mark. Rows 99 and 104 survived and were proved equivalent
(below). Every line of the 92 rows that the table now holds is found in the
release 1.6 sources. Of these rows, 14 are proved equivalent and 2 are
waived. The 48 rows of the collector, ingress, register, release and filter
units, which release 1.6 changed, were then run on the same export with
``python3 scripts/mutants.py run collector ingress regs release bloom --jobs
2`` and the waived and proved rows of the Makefile. All of them passed, 41
killed and 7 counted as proved.

Rows 106 to 110, which replace rows 2, 7, 11, 29 and 44 (section
`Drawing`_), were committed before any of them ran. They were then run with
``BUILD_DIR=build-mutants python3 scripts/mutants.py run --ids 106 107 108
109 110 --jobs 3`` on an export of the committed sources, on which the
unmutated ``ingress``, ``hash``, ``bloom``, ``cache`` and ``reassembly``
tests pass. Four rows were killed. Row 106 leaves the free-tag count alone
when a packet takes a tag or a tag is freed without the other, and fails
``credit_and_tag_limits``. Row 108 probes only the beats without a byte to
probe and fails both ``bloom`` cases. Row 109 takes a valid wait entry as the
first free one and fails 19 of the 23 ``cache`` cases. Row 110 admits an
append when either the lines or the descriptors have room, and fails
``lines_exhausted`` and ``descriptors_exhausted``. Row 107 survived. It runs
the class loop of the hash unit's prefix XOR one place past its end, and the
extra pass reads an increment past the end and writes only a prefix past the
end, which is dropped, and the running sum is not read after the loop, so no
test case can kill it. Its eqy proof does not finish on the small build,
because Yosys with ``read_slang`` held over 10 GB after 5 minutes reading
that build's hash unit on one side alone. The proof
(``formal/mutants/m107.eqy``) therefore runs on the layout build, whose loop
has the same form with two classes, and passes in 2 min 33 s. The same job
with the line of the killed row 34 in place of the mutant ends in a
difference, so the job can fail.

The record cache, ingress and register units were then split into
submodules, with their statements moved unchanged. Every row of the three
units is still found. The text of rows 41, 49, 51, 53, 78, 82, 83, 85 and 89
stands once in the new files and is followed there. Row 92's text moved into
``dmsn_cache_arbiter.sv`` with its second copy, so the runner reported the
row ambiguous. Row 79's text (``for (int lane = 0; lane < 2; lane++)
begin``) stands many times in the cache, and its own copy moved into
``dmsn_cache_arbiter.sv`` while others stayed, so the copy nearest its
recorded line in ``dmsn_cache.sv`` was no longer its own. The copy of every
row of the three units was checked by comparing the four lines on each side
of it before and after each split. Rows 79 and 92 are pinned to the first
copy in ``dmsn_cache_arbiter.sv``, and every other row has the same
surroundings in both, except that the constants above row 94's check moved
to the register package.

The whole table was then run with ``BUILD_DIR=build-mutants make mutants
JOBS=3`` on an export of the committed sources after the three splits, with
the digests of every proof recorded. The unmutated test of every row passes
on the same export. The run took 12 min (718 s) beside other runs on the
same 8 cores, covered the 97 rows of the table and ended with ``96 passed, 1
failed``. Of these rows, 80 were killed, 14 were counted as proved with their
digests matching and 2 survived as waived. Row 107 survived and failed the
run. It was then proved equivalent on the layout build and joined the rows
counted as proved, with its digest. ``make mutants`` within ``make ci`` in a
clean clone of the final sources, with ``JOBS=4`` beside formal, then
ended with ``97 passed, 0 failed``: 80 killed, 15 counted as proved with
their digests matching and 2 waived.

Every SystemVerilog file was then formatted with Verible's default style and
the flags of ``lint/verible_format.flags``. The formatter changes the blanks
within lines and wraps some statements over several lines, so the runner and
``prove.py`` now match a row's text with blanks collapsed and across a
wrapped statement (section `Running`_). With blanks collapsed, row 39's
text (``command_bloom_write_valid = 1'b1;``) stands three times in
``dmsn_command_filter.sv``, so the row is pinned to the second copy, the one
it was drawn on. To check the new match, each of the 97 rows was applied with
the earlier runner to the sources before the formatting and with the new
runner to the formatted sources, and both mutated files were formatted. The
two were identical for every row. The formatting changed files that every
proof reads, so each proof reported itself out of date and was run again
(section `Equivalence Proofs`_). All 15 passed. The whole table was then run
with ``make mutants BUILD_DIR=build-mutants JOBS=3`` on a checkout of
revision 37025a0 of the formatted sources with the new digests, beside other
runs on the same 8 cores. It took 17 min 33 s and ended with ``97 passed, 0
failed``: 80 killed, 15 counted as proved and 2 waived.

The comparator's offset compare and the reassembly buffer's age width were
then changed. No row's text changed. The lines of rows 20 and 21 moved in
``dmsn_compare.sv`` and those of rows 45, 47, 48 and 110 in
``dmsn_reassembly.sv``. Row 45's text stands twice in that file, and the
copy nearest its recorded line is still its own, so it is pinned to the
second copy to keep it there. Rows 20, 21, 45 and 110 were run alone and
killed, and the proofs of rows 47 and 48, which read the reassembly source,
were run again and pass, with their digests updated. ``make mutants``
within ``make ci`` in a clean clone of these sources, with ``JOBS=4``
beside formal, then ended with ``97 passed, 0 failed``: 80 killed, 15
counted as proved with their digests matching and 2 waived.

The ingress was then changed to class a segment with the reassembly enable
of the cycle that accepted its first beat, carried to stage 3, in place of
the enable of the cycle in which the segment reaches stage 3. The change
rewrote the class of the flow context in ``dmsn_flow_context.sv`` and the
join of a held flow with reassembly off in ``dmsn_ingress_hold.sv``. No
row's text changed. Rows 111 and 112 were drawn on the new lines with
``python3 scripts/mutants.py draw --since 1d71ae4 --file
rtl/front/dmsn_ingress.sv --file rtl/front/dmsn_ingress_hold.sv --file
rtl/front/dmsn_flow_context.sv ingress:2:ingress_large`` on the uncommitted
sources. These two lines were the only candidates, one control and one data
line, because the rest of the change is a renamed port, its connections and
a wire with no operator. The rows name the large-build ingress test, because
the fault that the change repairs, two hole entries for one flow, occurred in
the large build.

The two rows were written to the table before either ran. They and the
other rows of the ingress unit that are not proved (1, 3, 4, 49 to 52, 54,
56, 59, 102 and 106) were run with ``python3 scripts/mutants.py run --jobs 2
--ids ...`` on a copy of the work tree that held the change, on which the
unmutated ``ingress`` and ``ingress_large`` tests pass. All 14 were killed.
Proof 57, which reads the three changed files, was run again and passes, and
its digest was updated (section `Equivalence Proofs`_). No proof reads a
checker file, and the digests of every other proof still match.

The whole table was then run with ``make mutants JOBS=2`` on a later copy of
the work tree, which also held the ``enable_switch`` cases of the ingress
test, after the unmutated test of every row had passed on that copy. It took
10 min 18 s beside other runs on the same 8 cores and ended with ``99
passed, 0 failed``: 82 killed, 15 counted as proved with their digests
matching and 2 waived. Row 111 makes every segment of a flow that holds
segments flush them and join, also with reassembly on, and fails 12 of the
28 ``ingress_large`` cases, among them the seven ``enable_switch`` cases that
turn reassembly on. Row 112 classes every stage-3 cycle while the carried
enable is set, and the first beat of every found stream segment while it is
clear. It fails 17 cases, among them the seven ``enable_switch`` cases that
turn reassembly off.

The reassembly buffer was then changed to keep its flush-all for the three
cycles (``LATE_HOLD_CYCLES``) after any cycle with reassembly off, because a
segment classed before the turn-off can make its hold that late. Row 113 was
drawn on the new lines with ``python3 scripts/mutants.py draw --since
4935972~1 --file rtl/front/dmsn_reassembly.sv reassembly:1:reassembly``.
The flush-all term (``assign flush_all = !regs_config.reassembly_enable ||
(off_history_q != '0);``) was the only candidate, a control line. The shift
of the turn-off history has none of the listed operators to the right of its
arrow, and the release start names ``flush_all`` on a line of its own. The
row names the small-build test, as every other row of the unit does, because
the window is three cycles in every build.

Row 113 was written to the table before it ran. It and the other rows of the
reassembly unit that are not proved (43, 45, 46 and 110) were run with
``python3 scripts/mutants.py run --ids 43 45 46 110 113 --jobs 2`` on a copy
of the work tree whose RTL and reassembly bench were those committed with the
change and the ``late_hold_flush`` case. The unmutated ``reassembly`` test
passes all 13 cases on the same tree. All five rows were killed. Row 113
inverts the window, so with reassembly on and no turn-off in the three cycles
before, every held entry is flushed two cycles after it is made, and it fails
all 13 cases. Rows 43 and 46 also fail all 13 cases, row 110 fails
``lines_exhausted`` and ``descriptors_exhausted``, and row 45 passes every
case but fails the checker assertion ``releasing_only_valid``.

Proofs 47 and 48, whose digests include ``dmsn_reassembly.sv``, reported
themselves out of date and were run again. Both pass, and their digests were
updated. The history register of the window is reset and reads neither
mutated flop, so the argument of section `Equivalence Proofs`_ still holds.
The runner's digest check of the 15 proved rows, ``python3
scripts/mutants.py run --ids N ... --equivalent N ...`` with the rows of
``MUTANT_EQUIVALENT``, then ended with ``15 passed, 0 failed``, and the line
of every one of the 100 rows that the table now holds is found. The whole
table of 100 rows was then run by ``make mutants`` within ``make ci`` of a
clean clone of these sources, with ``JOBS=4`` beside formal, and ended with
``100 passed, 0 failed``: 83 killed, 15 counted as proved with their digests
matching and 2 waived.

The ``make mutants`` run of release 1.4, in ``make ci`` of a clean clone on
8 cores, covered the 71 rows of the table: 60 killed, 9 proved equivalent and
2 waived.

The ``make mutants`` run of release 1.2, in a continuous integration run of a
clean clone on 8 cores, covered the 49 rows that the table then held: 43
killed, 4 proved equivalent and 2 waived. Before that run, and before the release 1.2
rows were drawn, the table held 39 rows (35 killed, 2 proved equivalent and 2
waived). Once the reassembly buffer was
added, the rows of the reassembly, ingress and register units (1 to 4, 27 and
41 to 53) were run again with
``python3 scripts/mutants.py run --jobs 3 reassembly ingress regs``, and row
24 of the release unit, whose file had also changed, was run on its own. Of
these 19 rows, 15 were killed, 47 and 48 were then proved equivalent, 52
survived and 2 reported its line gone. A later run of the whole table on the
same sources, with three jobs and rows 6, 15, 47 and 48 counted as proved,
gave 42 killed, 4 proved equivalent, 2 waived and the same two failures. Row
2 then left the table, and the ingress unit test was registered to start
from unknown values, after which ``python3 scripts/mutants.py run ingress``
killed rows 1, 3, 4 and 49 to 52. The table gives each row's outcome.


==== ============= ========================================= ==============================
Id   Test          Line                                      Outcome
==== ============= ========================================= ==============================
1    ingress       ``front/dmsn_flow_context.sv:248``        Killed
3    ingress       ``front/dmsn_ingress.sv:135``             Killed
4    ingress       ``front/dmsn_flow_context.sv:198``        Killed
5    window        ``front/dmsn_window.sv:47``               Killed
6    window        ``front/dmsn_window.sv:60``               Equivalent, proved
8    hash          ``front/dmsn_hash.sv:63``                 Killed (``idle_after_reset``)
9    bloom         ``front/dmsn_bloom_write.sv:160``         Killed
10   bloom         ``front/dmsn_bloom_write.sv:155``         Killed
12   collector     ``front/dmsn_collector.sv:115``           Killed
15   history       ``back/dmsn_history.sv:103``              Equivalent, proved
16   history       ``back/dmsn_history.sv:296``              Waived
17   tracker       ``back/dmsn_tracker_entries.sv:471``      Killed
18   tracker       ``back/dmsn_tracker.sv:167``              Killed
19   tracker       ``back/dmsn_tracker.sv:225``              Killed
20   compare       ``back/dmsn_compare.sv:301``              Killed
21   compare       ``back/dmsn_compare.sv:94``               Killed
22   release       ``back/dmsn_reorder.sv:334``              Killed
23   release       ``back/dmsn_reorder.sv:219``              Killed
24   release       ``back/dmsn_egress.sv:268``               Killed
25   command       ``control/dmsn_command_fetch.sv:79``      Killed
26   command       ``control/dmsn_command_fetch.sv:200``     Killed
27   regs          ``control/dmsn_regs.sv:419``              Killed
31   axi_read      ``control/dmsn_axi_read.sv:132``          Killed
32   collector     ``front/dmsn_collector.sv:114``           Killed
33   hash          ``front/dmsn_hash.sv:120``                Killed
34   hash          ``front/dmsn_hash.sv:114``                Killed
35   bloom         ``front/dmsn_bloom_write.sv:198``         Killed
36   bloom         ``front/dmsn_bloom_write.sv:164``         Killed
37   command       ``control/dmsn_command_filter.sv:59``     Killed
38   command       ``control/dmsn_command.sv:91``            Killed
39   command       ``control/dmsn_command_filter.sv:150``    Killed
40   command       ``control/dmsn_command.sv:462``           Killed
41   regs          ``control/dmsn_regs.sv:505``              Killed
42   regs          ``control/dmsn_regs.sv:428``              Killed
43   reassembly    ``front/dmsn_reassembly_reader.sv:188``   Killed
45   reassembly    ``front/dmsn_reassembly.sv:418``          Killed
46   reassembly    ``front/dmsn_reassembly_reader.sv:300``   Killed
47   reassembly    ``front/dmsn_reassembly.sv:144``          Equivalent, proved
48   reassembly    ``front/dmsn_reassembly.sv:354``          Equivalent, proved
49   ingress       ``front/dmsn_ingress.sv:648``             Killed
50   ingress       ``front/dmsn_ingress.sv:197``             Killed
51   ingress       ``front/dmsn_ingress.sv:675``             Killed
52   ingress       ``front/dmsn_flow_context.sv:411``        Killed
53   regs          ``control/dmsn_regs.sv:288``              Killed
54   ingress       ``front/dmsn_rate_match.sv:136``          Killed
55   ingress       ``front/dmsn_rate_match.sv:155``          Equivalent, proved
56   ingress       ``front/dmsn_rate_match.sv:139``          Killed
57   ingress       ``front/dmsn_ingress.sv:271``             Equivalent in the small build,
                                                             proved
58   ingress       ``front/dmsn_rate_match.sv:92``           Equivalent, proved
59   ingress       ``front/dmsn_rate_match.sv:173``          Killed
60   collector     ``front/dmsn_collector.sv:253``           Killed
62   release       ``back/dmsn_egress.sv:560``               Killed
63   release       ``back/dmsn_egress.sv:567``               Killed
64   tracker       ``back/dmsn_tracker_entries.sv:430``      Equivalent, proved
65   tracker       ``back/dmsn_tracker_entries.sv:445``      Killed
66   bloom         ``front/dmsn_bloom_scrub.sv:99``          Killed
67   bloom         ``front/dmsn_bloom.sv:558``               Killed
68   bloom         ``front/dmsn_bloom_write.sv:177``         Killed
69   bloom         ``front/dmsn_bloom_scrub.sv:124``         Killed
70   cache         ``back/dmsn_cache_report.sv:124``         Killed
71   cache         ``back/dmsn_cache_scrub.sv:64``           Killed
73   cache         ``back/dmsn_cache.sv:344``                Killed
76   command       ``control/dmsn_command_filter.sv:271``    Waived
77   command       ``control/dmsn_command.sv:255``           Killed
78   regs          ``control/dmsn_regs.sv:343``              Killed
79   cache         ``back/dmsn_cache.sv:260``                Killed
80   cache         ``back/dmsn_cache.sv:817``                Killed
81   cache         ``back/dmsn_cache_fills.sv:138``          Equivalent, proved
82   cache         ``back/dmsn_cache.sv:306``                Killed
83   cache         ``back/dmsn_cache.sv:261``                Equivalent in the two-channel
                                                             builds, proved
84   cache         ``back/dmsn_cache.sv:818``                Killed
85   cache         ``back/dmsn_cache.sv:266``                Killed
86   cache         ``back/dmsn_cache.sv:850``                Killed
                                                             (``scrub_tag_stays_cleared``)
87   axi_read      ``control/dmsn_axi_read.sv:146``          Killed
88   axi_read      ``control/dmsn_axi_read.sv:210``          Killed
89   regs          ``control/dmsn_regs.sv:345``              Equivalent in the two-channel
                                                             builds, proved
90   cache         ``back/dmsn_cache_fills.sv:141``          Killed
91   cache         ``back/dmsn_cache_fills.sv:123``          Killed
92   cache         ``back/dmsn_cache.sv:294``                Killed
93   regs          ``control/dmsn_regs.sv:461``              Killed
94   regs          ``control/dmsn_regs.sv:101``              Equivalent, proved
95   collector     ``front/dmsn_collector.sv:290``           Killed
96   collector     ``front/dmsn_police.sv:128``              Killed
97   collector     ``front/dmsn_police.sv:311``              Killed
98   collector     ``front/dmsn_police_count.sv:78``         Killed
99   collector     ``front/dmsn_police_count.sv:31``         Equivalent, proved
100  collector     ``front/dmsn_collector.sv:225``           Killed
101  collector     ``front/dmsn_collector.sv:302``           Killed
102  ingress       ``front/dmsn_ingress_police.sv:126``      Killed (checker assertion)
103  regs          ``control/dmsn_regs_police.sv:85``        Killed
104  release       ``back/dmsn_release.sv:87``               Equivalent under the flag
                                                             order, proved
105  bloom         ``front/dmsn_bloom.sv:456``               Killed
106  ingress       ``front/dmsn_ingress.sv:280``             Killed
107  hash          ``front/dmsn_hash.sv:136``                Equivalent, proved on the
                                                             layout build
108  bloom         ``front/dmsn_bloom.sv:177``               Killed
109  cache         ``back/dmsn_cache_waits.sv:72``           Killed
110  reassembly    ``front/dmsn_reassembly.sv:643``          Killed
111  ingress_large ``front/dmsn_ingress_hold.sv:65``         Killed
112  ingress_large ``front/dmsn_flow_context.sv:403``        Killed
113  reassembly    ``front/dmsn_reassembly.sv:398``          Killed
==== ============= ========================================= ==============================

The file paths in the table are relative to ``rtl/``, and the line numbers
are those recorded in the rows. Row 2's line, the free-tag count update, was
rewritten when segments diverted to the reassembly buffer began to refund
their tags, so the runner reported it as gone and the row left the table. The lines of rows 3 and 27 had moved 41 and 60 lines
down, past the 40-line window, and were found by the search of the whole
file.

Mutant 8 sets the reset value of the hash unit's first valid stage, so the
output valid rises for one cycle after every reset. The hash test case
``idle_after_reset`` kills it. It runs random traffic to leave the pipeline in
a random state, asserts reset at a random point of the cycle, and checks that
``hash_bloom_valid`` stays low during reset and for 8 cycles after it while
the input valid is low and the other inputs are random, over 20 rounds.

Mutant 52 raises the bound of the loop that selects the behind distance of
the forwarding source at S3 from ``source < SOURCES`` to
``source <= SOURCES``. The extra iteration reads ``source_pick_s3`` and
``source_behind_s3`` one place past their ends and ORs the result into the
distance. That value is X in a four-state simulator and a don't-care in
synthesis, so the mutant is not equivalent. An eqy run against
``dmsn_flow_context`` proves every partition but ``behind_s3``. The existing
case ``behind_and_zero_byte_rows`` kills it when the ingress test starts from
unknown values, and the original passes. From the two-state random start of
seed 1 it survived, because the value the simulator substitutes for the read
past the end never changed the distance. The small-build ingress test is
therefore registered with ``ingress_START := unknown`` in its test.mk, which
also shows any flop of the unit that relies on its initial value, and the
large-build run keeps the random start.

Rows Taken Out
==============

The table gives every row that has left the table, the reason and the row
that replaces it. Row 14, whose copy did not build, has none.

==== ================================================================= ===========
Id   Reason                                                            Replaced by
==== ================================================================= ===========
2    Free-tag count update rewritten for the refund of diverted        106
     segments
7    Text repeated within the runner's window in the keyed hash unit   107
11   Read enable of a filter copy rewritten by the filter scrub        108
13   Line removed from the collector                                   32
14   Copy does not build                                               --
28   Stale clear reworded and moved to ``dmsn_cache_fills.sv``         90
29   Text stands twice, five lines apart                               109
30   Fill count update moved into the fill table of a channel, where   91
     only a port connection carries the replay's last beat
44   Append-room compare rewritten by the reassembly count sums        110
61   Packet end rewritten for the beats that policing stops early      95
72   Room check of a retried lookup reworded for the channel wait      92
     lists
74   Counter check rewritten for the two counter banks                 94
75   Text moved 54 lines and stands twice                              93
==== ================================================================= ===========

Row 75's text is still in ``dmsn_regs.sv``, and the runner now finds it as
the copy nearest its recorded line, but ids are never reused, so row 93 takes
its place with its occurrence recorded.

Equivalence Proofs
==================

Mutants 6 and 15 raise a loop bound from ``<`` to ``<=``. The extra
iteration writes an index past the end of its array, and that write is
dropped. Its reads past the end feed only that write. Each is proved
equivalent to the original module with eqy, Yosys and ``read_slang`` on the
layout build, with

::

  python3 formal/mutants/prove.py 6 15

The script applies the row to a copy of the file under
``build/mutants-eqy/mN``, runs eqy with ``formal/mutants/mN.eqy`` and counts a
row as proved only when eqy ends in PASS. Gold is the original module and gate
the mutated copy. Every partition is tried with the SAT strategy (depth 2,
20 s timeout) first, and a partition that it leaves undecided goes to PDR,
because two identical wide shifters can stall the SAT solver. In mutant 15
the history window shifter was the one partition left to PDR. A scratch run
with the same reads on mutant 5, which the window test kills, failed on the
window history register, so the flow does see a one-line change. Row 94 changes the
elaboration check of ``dmsn_regs`` that keeps the counters within the two
banks of 32. The check holds with either compare for the package's 53
counters, so both sides build the same logic and every partition is proved.
Row 74's proof left the table with its row.

Every proof was run again with ``BUILD_DIR=build-mutants python3
formal/mutants/prove.py --jobs 2 N`` once the digests were introduced, each
on an export of the committed sources and beside other runs on the same 8
cores. The proofs of the units that were not split ran before the splits,
whose commits leave their files unchanged, as the digests show. Proofs 57 and
94 read the split ingress and register sources with the same top. Proofs 81,
83 and 89 take as top the module that holds the row's line (a channel's fill
table, the cache arbitration and the configuration registers). None of these
takes parameters, so the proof of the module covers every instance of it.
Proof 94 keeps the register block as top and reads its five submodules as
black boxes, because its line is in the top and both sides read the
submodules from the same files. A scratch run of proof 94 on the killed row
42, a line of the same top, failed, so the boxed proof sees a change of the
top's logic. A first run of proof 94 with the whole register block had
proved 3,224 of 16,055 partitions after 16 minutes and was stopped. The
table gives the latest runs, made on the formatted sources one proof at a
time with ``--jobs 3``, except proof 57, which was run again after the
ingress began to class a segment with the enable of its acceptance cycle, and
proofs 47 and 48, which were run again with ``--jobs 2`` after the reassembly
flush-all was extended.
The size is the number of eqy partitions, or the depth of the SymbiYosys job.

==== ======================== ============================ ========== ====== ===========
Id   Module                   Proof                        Size       Result Time
==== ======================== ============================ ========== ====== ===========
6    ``dmsn_window``          ``formal/mutants/m6.eqy``    146        PASS   6 s
15   ``dmsn_history``         ``formal/mutants/m15.eqy``   8,036      PASS   10 min 36 s
47   ``dmsn_reassembly``      ``formal/mutants/m47.sby``   depth 4    PASS   1 s
48   ``dmsn_reassembly``      ``formal/mutants/m48.sby``   depth 4    PASS   1 s
55   ``dmsn_rate_match``      ``formal/mutants/m55.eqy``   50         PASS   15 s
57   ``dmsn_ingress`` small   ``formal/mutants/m57.sby``   depth 3    PASS   1 s
58   ``dmsn_rate_match``      ``formal/mutants/m58.eqy``   50         PASS   14 s
64   ``dmsn_tracker_entries`` ``formal/mutants/m64.sby``   depth 3    PASS   1 s
81   ``dmsn_cache_fills``     ``formal/mutants/m81.eqy``   2,435      PASS   3 min 11 s
83   ``dmsn_cache_arbiter``   ``formal/mutants/m83.eqy``   48         PASS   6 s
89   ``dmsn_regs_config``     ``formal/mutants/m89.eqy``   834        PASS   1 min 7 s
94   ``dmsn_regs``, boxed     ``formal/mutants/m94.eqy``   249        PASS   30 s
99   ``dmsn_police_count``    ``formal/mutants/m99.eqy``   372        PASS   28 s
104  ``dmsn_release`` small   ``formal/mutants/m104.sby``  depth 3    PASS   5 s
107  ``dmsn_hash``            ``formal/mutants/m107.eqy``  1,132      PASS   2 min 29 s
==== ======================== ============================ ========== ====== ===========

Mutant 81 raises the bound of the allocation loop of a fill table from ``<``
to ``<=``, the same form as mutants 6 and 15. Mutants 83 and 89 turn the
condition ``CHANNELS > 1`` of the record cache's channel bit and of the
register block's TABLE_BASE1 into ``CHANNELS >= 1``, which elaborates the same
logic in every two-channel build. They differ from the original only in the
small build, whose tests do not run them. Both are proved on the layout
build, which has two channels as the large build of row 89's test does.

Mutant 99 turns the elaboration check of the policing counts, which keeps
the hits of a beat below one counter step, from ``>=`` into ``>``. The builds
have 256, 64 and 8 hits a beat against a step of 512, so the check passes
with either compare and both sides build the same logic. It is proved on the
small build, which the row's test runs, with 2 jobs.

Mutants 55 and 58 turn a ``>`` into ``>=`` in front of a subtraction whose
result is then zero in the equal case either way (the saturated unpaid total
and the unpaid part of one charge), so the partitioned eqy run proves them
from any state.

Mutants 47 and 48 change a reset value in ``dmsn_reassembly``. Mutant 47
resets ``found_s2``, the stage-2 flag of the flow lookup, to 1, and mutant 48
resets ``age_valid_q``, the first valid of the age scan, to 1. Cycle 0 below
is the first cycle with reset released. Both flops load on every clock, so
the mutant's state equals the original's from cycle 2 in mutant 47 and from
cycle 3 in mutant 48. In mutant 47 the raised flag reaches
``reassembly_ingress_holding_s2`` during reset and in cycle 0 and
``reassembly_ingress_found`` in cycle 1, each ANDed with the valid bit of a
hole entry. In mutant 48 it can raise ``expired_q`` in cycle 2, which starts a
flush only of a valid entry. Ingress sends a hold request at S3 for a lookup
made at S1, and its stage valids are reset, so its first request after reset
comes in cycle 3 and no entry is valid before cycle 4.

An eqy run set up like those above proves 1,925 of the 1,926
partitions of each mutant and fails on the mutated flop's own, because every
partition starts from any state. Each row is therefore proved by a
SymbiYosys job, ``formal/mutants/mN.sby``, on the mutated copy of the layout
build. The harness ``formal/mutants/after_reset.sv`` starts in reset and
assumes no hold request in cycles 0 and 1 after every reset. It proves by
k-induction (depth 4, Yices) that ``reassembly_ingress_holding_s2`` is low
during reset and in cycle 0, that ``reassembly_ingress_found`` is low in cycle
1, and that no hole entry is valid during reset and in cycles 0 to 2. Without
the assumption the same job fails in cycle 1, which shows that the harness
sees a request. ``prove.py`` runs a row's ``.sby`` job when the row has no
``.eqy`` file, with

::

  python3 formal/mutants/prove.py 47 48

Mutants 57 and 64 change the direction of a counter that is read only by
one compare. Mutant 64 counts the tracker's immediate-queue wait down from
zero (0, 7, 6, 5, 4) where the original counts up (0, 1, 2, 3, 4), and both
meet the limit of four after four cycles. Mutant 57 counts ingress's packet
gap up (2, 3, 0) where the original counts down (2, 1, 0). In the small
build, which the row's test runs, both spacings are two cycles, so it is
equivalent there. In the large build a spacing of one cycle becomes three
with the mutant. Each is proved from reset by a SymbiYosys job against a
ghost copy of the original count (``formal/mutants/wait_ghost.sv`` and
``gap_ghost.sv``), which asserts that the mutated count is always the
original one mapped as above. Each job fails on the unmutated file, which
shows that it checks the count.

Mutant 104 sets a tag's policed flag when the tag is freed, where the
original clears it. The flag is read only when egress builds the report
header, and the collector writes the flag of every packet after the packet's
tag is taken and before its report, which the release checker asserts
(``report_reads_policed_flag``) in every testbench that holds the release
unit. A release test case that reaches the difference therefore fails that
assertion with the original too, so no case can kill the row. The SymbiYosys
job ``formal/mutants/m104.sby`` proves, from reset and by k-induction in the
small build, that every flag written since its tag was last freed equals the
collector's value and that every report header reads the value the original
reads. Its harness (``formal/mutants/policed_ghost.sv``) assumes only that a
report's tag was written since it was last freed, which the checker's order
implies. Without that assumption a bounded run finds a report that reads the
mutant's set flag 12 cycles after reset, while the original passes the same
run to 20 cycles. A copy that writes the inverted flag fails the job, which
shows that the job checks the written value.

Proof Digests
=============

A row counted as proved (``MUTANT_EQUIVALENT``) is trusted only while the
sources of its proof are those that the proof passed on. When a proof
passes, ``prove.py`` records the SHA-256 digest of every file that the proof
reads in the digest table (``formal/mutants/digests.tsv``), one line per row
and file. The files are the proof's own ``.eqy`` or ``.sby`` file and every
file that it names, mutated or not, including the harnesses of the ``.sby``
jobs. The mutated copy under ``build`` is recorded as the source file that the
row's line is found in today, so an edit to that file also invalidates the
proof. The digests are taken before the proof starts and written only when
the same files still match after it ends, because a source edited during the
run was not the one proved.

Before any row is run, the runner compares the digests of every proved row
with the current files. A proved row fails, as ``FAILED`` with its id and a
request to rerun its proof, when it has no digest, when a recorded file has
changed or gone, or when the proof now names a file that the digest lacks.
The message lists those files. A proof that names a copy of a file other than
the one the row's line is found in fails in the same way, which is how a line
that a split moved into a new file shows that its proof must be updated. Such
a row fails every ``make mutants`` run until its proof is rerun with

::

  python3 formal/mutants/prove.py N

and the new digests are committed.

Waivers
=======

Two rows are waived (``MUTANT_WAIVED ?= 16 76``). The table gives the
reasons.

==== ==============================================================================
Id   Reason
==== ==============================================================================
16   The mutant resets the beat read valid of the history buffer to 1, so
     ``history_release_read_data`` loads once from the release copy after reset
     with no read in flight. A beat read's data is defined only
     ``HISTORY_BEAT_LATENCY`` cycles after the read (Damson-DPI
     Microarchitecture, section 3, History buffer), and every read loads the
     register again by then, so the port differs only in a value the interface
     leaves undefined.
76   The mutant resets the command engine's finished flag of a filter sequence
     to 1. In the first cycle after reset the flag reads as a finished
     sequence with no set in flight, which clears it, so from the second cycle
     the mutant's state is the original's. The engine reads the flag only in
     its filter state, which it enters for a descriptor, and it takes no
     descriptor before the initialization sweep ends, thousands of cycles
     later. No port can show the difference, and no ghost proof was written.
==== ==============================================================================

Files
=====

The table lists the files of the mutant flow.

=================================== ====================================================
File                                Contents
=================================== ====================================================
``dv/mutants.tsv``                  Mutant table
``dv/mutants_follow.tsv``           Pins of rows whose moved text stands more than
                                    once in their unit
``scripts/mutants.py``              Drawing and running, operator list
``formal/mutants/prove.py``         Mutated copies and the eqy or SymbiYosys runs of
                                    proved rows, digests of passing proofs
``formal/mutants/digests.tsv``      Digests of the sources of every passing proof
``formal/mutants/mN.eqy``           Gold and gate reads and strategies of mutant N
``formal/mutants/mN.sby``           SymbiYosys job of mutant N
``formal/mutants/after_reset.sv``   Reassembly outputs after reset, used by the
                                    ``.sby`` jobs of rows 47 and 48
``formal/mutants/wait_ghost.sv``    Original wait count of row 64
``formal/mutants/gap_ghost.sv``     Original gap count of row 57
``formal/mutants/policed_ghost.sv`` Collector's policed flags, used by row 104
``dv/unit/hash/test_hash.py``       Hash test, including ``idle_after_reset``
=================================== ====================================================
