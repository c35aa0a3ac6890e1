==============
Known Issues
==============

.. sectnum::

Failing Tests and Missed Targets
================================

A test that fails is kept in the suite, listed here with its figure and the
make target that measured it, and named in ``dv/known_failing.txt`` so that
``make test`` and ``make coverage`` report it without failing.

No registered test case fails, so ``dv/known_failing.txt`` names none.

Weaknesses
==========

The table lists weaknesses found by the tests, the checks or by reading the
design, which no test shows as a failure.

=============================================== ==============================================
Weakness                                        Detail
=============================================== ==============================================
Latency condition                               The specification bounds the all-hit latency
                                                by ``35 + 2C + R + A`` and states the 48-cycle
                                                figure for traffic with ``2C + R`` of at most
                                                11 (large) and 12 (small) at every last beat.
                                                The bound counts two cycles for every candidate
                                                and pair of matches beyond the first, which the
                                                directed cases reach, so it is far narrower than
                                                the latency workload of the architecture
                                                document, whose packets reach ``2C + R`` of 20
                                                and more. That workload is measured directly:
                                                at 20 seeds in packet and stream form it stays
                                                within 48 cycles in both builds
                                                (``make test-top_rate_match``,
                                                ``make test-top_rate_match_stream``,
                                                ``make test-top_rate_match_large``,
                                                ``make test-top_rate_match_stream_large``), but
                                                no derivation covers it
Latency margin                                  The worst packet of the latency workload at 20
                                                seeds takes 47 cycles in the small build and 48
                                                in the large, so one more pipeline stage on the
                                                candidate path would miss the target
Formal depth                                    The three progress properties are bounded at
                                                24 cycles from reset, which reaches a reused
                                                reorder slot only in its last cycles, so their
                                                bounds are not worst-case latencies. Runs of
                                                abc pdr on them were stopped undecided after
                                                6 to 7 minutes, and the invariants needed for
                                                k-induction have not been written. The 15
                                                safety properties are proved for every depth.
                                                The reassembly buffer's ownership, count,
                                                order and reserve properties stay bounded at
                                                22 to 30 cycles from reset, where no line or
                                                descriptor is reused. A deeper run cannot
                                                reach a reused line, which needs at least 360
                                                cycles, and a proof by k-induction with
                                                invariants over the free lists, line chains,
                                                descriptor lists and reader was tried and did
                                                not end in the time a task may take. A second
                                                form, with the line invariants stated for one
                                                symbolic line, proved four of its five groups
                                                and failed the induction step of the ingress
                                                group, whose count of held lines spans every
                                                line. The top-level tests and the bound
                                                checker cover
                                                reuse in simulation (``make formal``,
                                                Damson-DPI Formal Verification, section
                                                Limits)
Cover points in generate loops                  Verilator counts the instances of a cover
                                                property in a generate loop as one point, so the
                                                comparator's cover points do not tell its two lanes
                                                apart (``make coverage``)
Empty packets                                   A packet of zero bytes costs one idle output
                                                cycle in egress
Mutant table                                    The first mutant run was made before the table
                                                was committed, and so were the runs of rows 90
                                                to 94, 111 and 112
Timing margin                                   The clock is met by the synthesis estimate of
                                                the layout at the slow corner, by 2 ps in the
                                                large build and 8 ps in the small build.
                                                Synthesis trades all slack beyond the clock
                                                for area, so these figures are what area
                                                recovery leaves and vary by about 10 ps
                                                between runs of unchanged logic (Damson-DPI
                                                Results, section Slack Across the Module
                                                Split). The worst path of the large build
                                                runs in the record cache, from an s1 lookup
                                                register of the arbiter to a link of the
                                                waiting pool, and that of the small build in
                                                the collector, from the read pointer to a
                                                policing level. A synthesis of
                                                the small build before the Bloom array change,
                                                aimed at 2,400 ps and run outside the make
                                                targets, met the clock by 136 ps for 0.2% more
                                                standard-cell area. No layout of a full-size
                                                build was run to confirm the slack
                                                (``make synth``)
Unbuffered paths                                Timed as synthesis writes it, before any
                                                buffer is added, the netlist misses the clock
                                                on nets of high fan-out, down to -1,185 ps
                                                (small, record cache) and -7,427 ps (large,
                                                history). Layout must build buffer trees on
                                                them (``make synth``)
Key write decision path                         A key write is refused from the engine's
                                                claim, which is combinational from the head of
                                                the prefetch buffer through the filter map and
                                                family bits into the register block's write
                                                response. In the release 1.6 synthesis it had
                                                161 ps of unbuffered slack in the large build
                                                and 215 ps in the small. In the synthesis of
                                                the final sources no path into the register
                                                block has less than 374 ps of unbuffered slack
                                                in the large build and 161 ps in the small,
                                                where the worst starts in the command engine
                                                (``make synth``)
Hold and reset timing                           Synthesis times setup at one corner only. Hold
                                                and the minimum port delays, and recovery and
                                                removal of the reset, which the constraints
                                                leave untimed until the clock tree is built, are
                                                checked in layout alone
Memory limit                                    Synthesis builds arrays of up to 8,192 bits
                                                from flops, to keep the record cache's tag
                                                store in flops. The cache's waiting pool is
                                                held to 32 entries beyond one a fill (160
                                                entries of 49 bits, 7,840 bits, in the large
                                                build) to stay below that size, where two a
                                                fill would have made 256. Another array of
                                                4,097 to 8,192 bits that does not use a RAM
                                                wrapper would also become flops without
                                                stopping the run
Layout by unit                                  The layout build synthesizes to 341,054 cells,
                                                so its 14 units are laid out apart and the
                                                wiring between them and the reset synchronizer
                                                are not laid out. Each unit's ports are timed
                                                with the port budgets of the Interface
                                                Specification (section Port timing), not with
                                                its neighbours' paths. The output minimum of
                                                -50 ps makes each unit hold its outputs as
                                                long as the input minimum of 50 ps assumes,
                                                but the skew between the clock trees of two
                                                units is not counted. The Bloom and history
                                                units are laid out whole at 73,408 and
                                                109,313 cells (``make pnr``)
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
Suffix replay                                   Payload that repeats a loaded class key hits
                                                that filter truly under every key, so rotation
                                                does not help against it. Without policing, a
                                                run that repeats a loaded key under a random
                                                key raises 29.9 candidates per beat in the
                                                large build, which accepts 3.05% of beats
                                                (``make test-top_attack_large``,
                                                suffix_replay). With the replay's group
                                                policed at 4 candidates per 256 bytes and the
                                                replay a quarter of the bytes, the large build
                                                accepts 98.33% of beats and the small build
                                                98.36%, every report as the model predicts
                                                (``make test-top_police_figures_large``,
                                                ``make test-top_police_figures``, replay).
                                                Both clear 98% by less than half a point
Line rate margin                                The large build accepts 98.44% of beats on the
                                                line-rate workload against 98%. Every refused
                                                cycle is a packet gap (131, one a packet) or a
                                                charge over the allowance (180). The workload's
                                                DRAM reads hold reports back in order, so most
                                                settlements arrive after their charge was
                                                repaid in full (3 beats), and the larger
                                                allowance while a fill is in flight recovers
                                                only part of it. The small build pays nearly
                                                its whole charge of 10 beats for every packet
                                                with candidates, because its allowance is one
                                                beat, and accepts 98.60%. Both are below the
                                                release 1.2 figures (98.69% and 99.44%). With
                                                reassembly on, the two-cycle spacing and the
                                                charges leave the large build 98.12% of beats
                                                on in-order segments, and the reordered figures
                                                fell by about one point in both builds
                                                (``make test-top_line_rate_large``,
                                                ``make test-top_figures``, line_rate,
                                                ``make test-top_reassembly_figures_large``)
Rate match cover points                         A lowering or settlement can reach a charge
                                                behind the oldest unpaid one only while the
                                                input gives cycles up, because a full charge is
                                                larger than the allowance. The logic for that
                                                case is kept, its cover points were dropped as
                                                unreachable, and no test reaches it
Miss allowance in the unit test                 The ingress unit test drives no record fill in
                                                flight, so the larger allowance is exercised by
                                                the top-level tests alone (cover point
                                                ``accept_in_miss_allowance``)
Mutant follow rule                              The mutant runner follows a row's text into
                                                another file of its unit only when the text
                                                has left the row's own file. Where one copy of
                                                a text that stands several times moves out
                                                while others stay, the runner takes a
                                                remaining copy without a warning. After the
                                                record cache, ingress and register splits
                                                every row was compared with its surrounding
                                                lines before and after, and rows 79 and 92
                                                were pinned in ``dv/mutants_follow.tsv``. A
                                                later split needs the same comparison
Mutant row 107 on the layout build              Row 107 runs the class loop of the hash unit's
                                                prefix sum one pass past its end. It is proved
                                                equivalent on the layout build only, because
                                                the proof's front end does not finish reading
                                                the small build's hash unit
                                                (``formal/mutants/m107.eqy``, ``make
                                                mutants``)
Clear under a stream of sets                    A background clear yields the write port to
                                                every filter set. Sets come at most one or two
                                                per ADD, so a clear ends within a few hundred
                                                cycles, but no property bounds its length, and
                                                REBUILD waits for it
Backdoor loads and the holds-bits flags         The figure tests preload filters through a
                                                testbench backdoor, which cannot set a filter's
                                                holds-bits flag. Such a filter is not cleared
                                                when a SWAP retires it, as the specification
                                                states for a filter that holds no bits, so a
                                                test that preloads and then rotates must first
                                                set one bit of each filter through the ring
                                                (``make test-top_attack_large``)
Continuous integration time                     Every run of more than about 5 CPU-minutes is
                                                split into parts by case or by a group of five
                                                seeds, except the four reassembly switch runs,
                                                and the top-level environment writes the input
                                                valid only when it changes. The final ``make
                                                ci`` took 53 min 44 s, 24 minutes above the
                                                half-hour aim: lint, elaboration, mutants and
                                                formal in about 7 minutes and the coverage step
                                                2,805 s on 8 cores. The run is bound by its
                                                total CPU time (18,898 s of tests and 1,658 s
                                                of model builds), and on a 2-core machine it
                                                would take about three hours, past the limit of
                                                continuous integration. The reassembly switch
                                                tests take about 2,960 s of it, the longest
                                                1,308 s in one run
                                                (``top_reassembly_switch_off_large``). On
                                                Verilator they run five to six times longer
                                                than on the simulator of ``make test``, where
                                                the large-build runs took 174 s and 205 s. The
                                                cause, likely their per-cycle port monitor and
                                                status reads, was not traced, and they were
                                                not split into parts
                                                (``make ci``, Damson-DPI Results, section
                                                Continuous Integration Time)
Clock written at once                           Writing the clock at once on Verilator saved
                                                about a quarter of the CPU time of the
                                                top-level runs, but the unit test
                                                ``hash_large`` then failed the
                                                ``beat_delivered`` assertion at a reset
                                                asserted within a clock cycle. The change was
                                                withdrawn and the cause not traced
                                                (``make coverage ONLY=hash_large``)
Reassembly covers reordering, not loss          A lost segment keeps its flow's later segments
                                                held until HOLD_LIMIT, and they are then
                                                scanned without carry across the loss. The
                                                block holds one hole per flow, so a second hole
                                                flushes the first. Both are as specified
                                                (``make test-top_reassembly``,
                                                lost_segment_timeout and second_hole_and_window)
Input cycles of holding flows                   While a segment of a flow that holds segments
                                                awaits its release decision, the input waits at
                                                packet boundaries, so each such segment costs
                                                up to two input cycles in the large build and
                                                one in the small build beyond the withhold.
                                                Flows that hold nothing never wait. The cost
                                                shows in the reordered line-rate figures
Join at a flush                                 A segment accepted and not yet decided when a
                                                timeout or a CTRL write flushes its flow joins
                                                the flush whatever its class, so a segment
                                                ahead of the held ones is scanned with the gap
                                                flag and restarts the context
Timeouts in the reference model                 The model places a timeout flush only on flows
                                                that are idle around the timeout. The case
                                                of a hold meeting a timeout of its flow
                                                (``make test-top_reassembly_limits``,
                                                hold_meets_timeout) and the sweep of a CTRL
                                                write against a hold decision
                                                (off_at_hold_decision) leave the held flag and
                                                the cross-flow order of the one segment that
                                                meets them free and check the outcomes that the
                                                specification allows. The model does not check
                                                PROTOCOL_FAULTS of held segments, which
                                                off_under_traffic checks itself
Reassembly model size                           The Murphi model of the hold pipeline leaves
                                                out zero-byte segments, oversize cuts, invalid
                                                contexts, sequence wrap, the window, the age
                                                counter, the counters and reset, and at its
                                                make size cannot reach the four-segment case
                                                of DR-32 (Damson-DPI Update Protocol, section
                                                Reassembly Model). It keeps the two-cycle
                                                withhold with reassembly off and classes a
                                                segment with the enable of its S3 cycle, so it
                                                cannot reach the case of DR-52 either, which
                                                the switch tests cover
                                                (``make test-top_reassembly_switch_large``,
                                                ``make test-top_reassembly_switch_off_large``)
Key-write outcome in the model                  The reference model predicts whether a key
                                                write is accepted only while the ring is empty
                                                and no clear runs. While the engine works, the
                                                rotation tests check each answer against
                                                KEY_STATUS read before and after the write
                                                (``make test-top_rotation``)
Rotation depth in the large build               The attack test rotates classes 12 and 16 only,
                                                to stay within its run time. Rotation of every
                                                class runs on the small and layout builds
                                                (``make test-top_rotation``,
                                                ``make test-top_rotation_layout``,
                                                ``make test-top_keys``)
Stuck cache data bit                            A way with a stuck data bit is retired when
                                                data refilled into it fails again. In the
                                                stuck-bit case the way was retired after four
                                                data failures, found by lookups and scrub
                                                reads, and every report was exact before and
                                                after (``make test-top_parity_cache``, case
                                                ``stuck_data_bit``). The retried lookup always
                                                follows its own invalidation, so the
                                                second-failure path that sets the scan-error
                                                flag cannot be reached from the ports. The
                                                cache unit test reaches it with a backdoor
                                                write of the tag between the invalidation and
                                                the retry (``make test-cache_parity``)
Failed set in the spare of a rebuild            When a set to the spare filter of a rebuild in
                                                progress finds both shadows failed, the host
                                                must finish that rebuild with SWAP and rebuild
                                                the class again at once, because REBUILD is
                                                refused while a rebuild is active and nothing
                                                else clears the spare. The new key can be
                                                missed until the second SWAP
                                                (Damson-DPI Interface Specification, Parity and
                                                Scrub, Sets)
Probe failure location                          A probe read that fails logs its filter and
                                                segment with word 0, because the probe path
                                                does not carry the word address to the log.
                                                The scrub logs the word when it reaches it
Filter scrub pass bound                         The specification derives the full-load pass
                                                bound from one idle read cycle per largest
                                                packet and a visit check of at most four
                                                cycles (37,376 cycles large, 147,968 small).
                                                The SymbiYosys proofs of the visit bound hold
                                                at four and eight words a segment, also around
                                                the filter array's own idle decision, and
                                                assume no failing check and no pause. The
                                                128-word segments of the large and small
                                                builds are not proved (``make formal``,
                                                ``bloom_scrub_visit``,
                                                ``bloom_scrub_visit_layout``,
                                                ``bloom_scrub_visit_array``). The full-load
                                                figure is measured, 36,992 cycles large and
                                                74,304 small
                                                (``make test-top_parity_figures_large``,
                                                ``make test-top_parity_figures``)
Top and package size                            Every design and bound checker file of ``rtl``
                                                holds fewer than 600 lines of logic but two.
                                                ``dmsn_top.sv`` holds 733 lines of logic,
                                                which are the connections of the units, and
                                                ``dmsn_pkg.sv`` holds 617, which are the
                                                shared types and the parameter sets of the
                                                three builds. Both are kept whole. Of the
                                                formal files, the release checker
                                                ``formal/dmsn_release_formal.sv`` holds 638
                                                lines of logic and was not split
Split proof of the large record cache           The equivalence check of the split record
                                                cache against its unsplit form ends undecided
                                                (exit 2) at the large size, after 1,384 s,
                                                with no relation found between the registers.
                                                The same check of the unsplit cache against
                                                itself also ends undecided, and a second form
                                                of the job, compared from reset with the
                                                synthesis stages as hints, used up its budget
                                                of 3,600 s. The layout and small sizes are
                                                proved, and ingress and the register block are
                                                proved at every size (``make
                                                eqsplit-cache-large``, Damson-DPI Formal
                                                Verification, section Split Equivalence)
Format proof of the top                         The formatted sources were proved equal to
                                                the revision before the formatting unit by
                                                unit in the layout and small builds, and
                                                ingress and the register block also in the
                                                large build. The proof of the whole layout
                                                top ended undecided (exit 2) after 1,974 s
                                                and the large record cache again after 913 s,
                                                so the glue of ``dmsn_top`` and the build tops
                                                and the large builds of the other units are
                                                not proved. Synthesis of the large and small
                                                builds gave the same netlists, byte for byte,
                                                from the sources before and after the
                                                formatting (``make eqsplit-UNIT-BUILD``,
                                                Damson-DPI Formal Verification, section Split
                                                Equivalence)
Checker observation outputs                     The command engine, the record cache and the
                                                tracker entries drive six outputs that only
                                                the bound checkers read. The command engine
                                                and the record cache were proved equal to
                                                their form before these outputs with the
                                                outputs taken off a copy of the netlist, so
                                                what the outputs carry is checked in
                                                simulation only, by the cover points that
                                                read them. The laid-out units carry them as
                                                output pins (``make pnr``)
Parity model liveness                           The Murphi model of the cache pipeline checks
                                                safety with single-bit failures (one failing
                                                word at a time, lane 0, two records) but not
                                                liveness, because every run with liveness and
                                                failures ran past five minutes (Damson-DPI
                                                Formal Verification, Cache Parity Model)
Filter parity unit test on the layout build     ``dv/unit/bloom/test_bloom_parity.py`` names
                                                filters 3 to 5 and read port 6, which the
                                                layout build (3 filters, 4 ports) lacks, so it
                                                is registered for the small build only. In
                                                the layout build the filter parity and scrub
                                                run only in the top-level key rotation, with
                                                no bit flipped
                                                (``make test-top_rotation_layout``)
Second fill against a failing hit               The model counterexamples of a second fill of
                                                a record against a failing hit
                                                (``NO_STALE_MARK``, ``RETRY_UNCOUNTED``) are
                                                reproduced by cache unit tests only, which
                                                drive the fill returns directly, and by no
                                                top-level case
Fill-rate margin                                With true matches spread over 16,384 records
                                                and both channels at 250 cycles, the large
                                                build fills 0.432 records a cycle against 0.4,
                                                and 0.241 against 0.2 with every record in one
                                                channel. The tracker limits the first figure
                                                (125 of 128 entries busy on average), so a
                                                longer candidate life, such as an overflow
                                                step, lowers it below the target (``make
                                                test-top_channel_figures_large``)
Wait-list room check                            The lookup stage counts every new lane against
                                                the wait lists of both channels, because the
                                                channel bits of new lookups are not decoded
                                                before the ready to the tracker. With one
                                                channel's list within two entries of its cap,
                                                new lookups of the other channel wait too, so
                                                the cap of 32 acts as 28 to 30
Stalled channel and the cap                     With one channel's AR held low, the other
                                                channel goes on until the tracker, the reorder
                                                buffer or the stalled channel's wait list is
                                                full. At the seeds run (``make
                                                test-top_channels_large``,
                                                address_held_on_one_channel) the tracker
                                                filled first, after about 400 cycles, and the
                                                stalled channel's list never reached its cap
                                                at seed 43
Channel compare mutant                          The model switch that compares a lookup with
                                                the other channel's fill table ends in a
                                                counterexample in the model, where a fill
                                                entry holds the index within the channel. In
                                                the RTL each fill entry holds the whole record
                                                index, so the same fault changes nothing and
                                                no test can detect it (Damson-DPI Formal
                                                Verification, Two-Channel Model)
Two-channel model size                          The two-channel Murphi model has one fill
                                                entry a channel and no parity failures. It
                                                checks liveness with one written record on
                                                each channel in a run of two records, but
                                                with three records only while record 0 alone
                                                is written. With records 0 and 1 written the
                                                liveness run ends close to five minutes and
                                                was cut once, and with all three written the
                                                safety search was cut after more than 1.2
                                                million states (Damson-DPI Formal
                                                Verification, Two-Channel Model)
Latency with unequal channels                   With channel 0 at 100 cycles and channel 1 at
                                                400, the latency with misses is judged against
                                                48 cycles plus two latencies of the slower
                                                channel, because output is in order and a
                                                packet that needs only the faster channel
                                                waits behind older packets that need the
                                                slower one (``make
                                                test-top_channel_figures_large``)
Channel index in the one-channel build          Synthesis of the small build warns that the
                                                record cache reads its per-channel landing
                                                data and wait-list heads with a one-bit
                                                channel index over arrays of one entry. The
                                                index is tied to zero in that build, so no
                                                read passes the end, but the index width was
                                                not narrowed to silence the warning (``make
                                                elab``)
Tag flips in the layout build                   Top-level tag flips run on the small and large
                                                builds, and in the large build they cover tag
                                                bit 0, the channel bit, on lines of both
                                                channels (``make
                                                test-top_parity_cache_large``). The layout
                                                build flips tags only in the cache unit tests
                                                (``make test-cache_parity_layout``)
Retirement counter left unchecked               CACHE_RETIRED must read 0 at the end of every
                                                top-level test that ends with the counter
                                                check, and 1 in the stuck-bit case. Cases that
                                                finish with the counter check off, as several
                                                figure and parity cases do, do not compare it
Waiting pool index                              The large build's waiting pool holds 160
                                                entries behind 8-bit indices, so synthesis
                                                warns that ``wait_lookup_q`` and
                                                ``wait_next_q`` are read with an index that
                                                can pass the end. The bound checker asserts
                                                that every index a lookup joins at, every
                                                replayed entry, the head and tail of every
                                                valid fill and the link of every waiting entry
                                                that is not a tail stay below the pool size,
                                                and the cache tests pass with these
                                                assertions. An index past the end is read only
                                                in a cycle in which no replay is taken, from
                                                the head of a fill slot never written, and the
                                                value read is not used. The warning stays. The
                                                bound is checked in simulation and not proved
Full waiting pool at the top level              Only the cache unit case ``wait_pool_full``
                                                fills the waiting pool. The fill-rate figure
                                                test uses at most 128 of the 160 entries with
                                                both channels and 67 with one (``make
                                                test-top_channel_figures_large``), because its
                                                lookups are spread over 16,384 records and few
                                                of them merge onto a fill in flight
Policed replay under 16 signature IDs           The bound is in candidates, and a literal
                                                loaded under 16 signature IDs costs the
                                                verifier 8 cycles a kept candidate. The
                                                policed replay with such a literal accepts
                                                60.04% of beats in the large build and 95.27%
                                                in the small build, refused almost wholly for
                                                collector credit (``make
                                                test-top_police_replay_ids_large``, ``make
                                                test-top_police_figures``,
                                                replay_sixteen_ids). No target is set for it
Policed line rate margin                        With every group policed at four times its own
                                                mean candidate density, the line rate is
                                                98.22% in the large build and 98.18% in the
                                                small build, with no packet flagged. The
                                                refused cycles are packet gaps and report
                                                charges, as without policing, and the margin
                                                is as thin as the plain line-rate figure's
                                                (``make test-top_police_line_rate_large``,
                                                ``make test-top_police_figures``, line_rate)
Policing writes under traffic                   The testbench sees a register write's issue
                                                and response, not the cycle it is accepted, so
                                                a packet whose first beat falls between them
                                                may take either value. The write case keeps
                                                packets of the written group out of that
                                                window and checks that it held, so the
                                                cycle-exact rule is checked by the ingress
                                                checker only
Policing mutant split                           The ten rows drawn on the policing lines are
                                                seven in control logic and three in data, not
                                                half and half, because a one-row draw takes a
                                                control line and both lines of the policed bit
                                                are control lines
Latency margin with policing on                 The latency sweeps with every group policed at
                                                rates that flag nothing reach 48 cycles in the
                                                large build and 47 in the small build, as with
                                                policing off (``make
                                                test-top_police_latency_large``, ``make
                                                test-top_police_latency_stream_large``, ``make
                                                test-top_police_figures``, latency_seeds
                                                cases)
=============================================== ==============================================

Features and Checks Not Yet Provided
====================================

The table lists what the block does not yet provide.

=============================================== ==============================================
Item                                            Reason
=============================================== ==============================================
Murphi models in CI                             ``make model`` runs outside CI by design
=============================================== ==============================================
