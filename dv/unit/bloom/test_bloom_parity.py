# ============================================================================
# test_bloom_parity.py : filter parity, scrub and repairs
# ============================================================================

import collections

import cocotb

from parity_bench import (FILTER_CLEAR, FILTER_SET, HASHES, LATENCY, WORD_BITS, Bench, Event,
                          events_of, stored)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def scrub_clean_passes(dut):
    """With nothing failing the scrub wraps without a repair."""
    bench = await Bench.start(dut, scrub=True)
    await bench.until(lambda: bench.counts["scrubs"] >= 3, 20 * bench.words, "three passes")
    passes = [cycle for cycle, _ in bench.steps["scrubs"]]
    gaps = [later - earlier for earlier, later in zip(passes, passes[1:])]
    dut._log.info("passes at %s", passes)
    assert all(gap >= bench.words for gap in gaps), f"pass too short: {gaps}"
    assert not bench.events and not bench.repairs
    assert bench.counts["repairs"] == 0 and bench.counts["hard"] == 0
    assert bench.counts["probe"] == 0

    # Disabled, the pointer stays where it is
    bench.actions.append(lambda: setattr(dut.regs_bloom_scrub_enable, "value", 0))
    await bench.idle(4)
    pointer = int(dut.u_scrub.pointer.value)
    await bench.idle(3 * bench.words)
    assert int(dut.u_scrub.pointer.value) == pointer
    assert bench.counts["scrubs"] == len(passes)
    bench.finish()


@cocotb.test()
async def probe_failure_reads_set(dut):
    """A failing copy word reads as set on its own read port only."""
    bench = await Bench.start(dut, scrub=False)
    build = bench.build
    key = bench.random_key()
    await bench.set_key(0, key)
    await bench.idle(4)

    segment = 3
    probe = bench.moved(key, segment, {key[segment]})
    word = bench.word_of(key[segment])
    bench.flip(bench.copy_ram(0, segment, 1), word, 7 if key[segment] % WORD_BITS != 7 else 8)
    await bench.idle(2)

    # Position 1 reads the failing copy, position 0 a good one
    bench.probes.append([(0, 0, probe), (1, 0, probe), (2, 0, key)])
    await bench.idle(LATENCY + 4)
    entered, hits = bench.results[-1]
    assert hits == [0, 1, 1], f"hits {hits}"
    assert bench.counts["probe"] == 1
    assert bench.events == [Event(entered + LATENCY, "FILTER", "ON_USE", 0, segment, 0)], \
        bench.events
    assert bench.causes["corrected"] == 0 and bench.causes["hard"] == 0

    # Every failing beat counts once, however many ports fail
    bench.flip(bench.copy_ram(0, segment, 0), word, 9 if key[segment] % WORD_BITS != 9 else 10)
    await bench.idle(2)
    for _ in range(3):
        bench.probes.append([(0, 0, probe), (1, 0, probe)])
    await bench.idle(LATENCY + 6)
    assert [hits for _, hits in bench.results[-3:]] == [[1, 1]] * 3
    assert bench.counts["probe"] == 4
    assert int(dut.u_scrub.pointer.value) == 0, "scrub ran while disabled"
    bench.finish()


@cocotb.test()
async def probe_failure_in_written_segment(dut):
    """A failing word reads as set while a set rewrites it, and is not counted then."""
    bench = await Bench.start(dut, scrub=False)
    key = bench.random_key()
    segment = 5
    await bench.set_key(0, key)
    probe = bench.moved(key, segment, {key[segment]})
    other = bench.moved(key, segment, {key[segment], probe[segment]})
    word = bench.word_of(key[segment])
    spare_bits = [bit for bit in range(WORD_BITS)
                  if (key[segment] & ~(WORD_BITS - 1)) | bit not in
                  (key[segment], probe[segment], other[segment])]
    bench.flip(bench.copy_ram(0, segment, 0), word, spare_bits[0])
    await bench.idle(3)

    # A probe every cycle while a set rewrites the failing word
    for _ in range(12):
        bench.probes.append([(0, 0, probe)])
    await bench.idle(4)
    accepted = await bench.set_key(0, other)
    await bench.idle(LATENCY + 12)

    # The read stage of a beat entering at e is e + 1, and the set writes in
    # its accept cycle t + 2
    counted = 0
    for entered, hits in bench.results:
        read = entered + 1
        if read < accepted + 2:
            assert hits == [1], f"beat at {entered} before the write: {hits}"
            counted += 1
        elif read == accepted + 2:
            assert hits == [1], f"beat at {entered} in the write cycle: {hits}"
        else:
            assert hits == [0], f"beat at {entered} after the write: {hits}"
    assert counted > 0
    assert bench.counts["probe"] == counted, f"{bench.counts['probe']} counted, {counted} expected"
    assert len(events_of(bench, "ON_USE")) == counted
    bench.check_word(0, segment, word, bench.settled_word([key, other], segment, word))
    bench.finish()


async def repair_case(dut, flips, array):
    bench = await Bench.start(dut, scrub=True)
    keys = [bench.random_key() for _ in range(4)]
    for key in keys:
        await bench.set_key(1, key)
    segment = 2
    word = bench.word_of(keys[0][segment])
    want = bench.settled_word(keys, segment, word)
    for name, bit in flips:
        ram = dict(bench.rams(1, segment))[name]
        bench.flip(ram, word, bit)
    await bench.until(lambda: events_of(bench, "BY_SCRUB"), 4 * bench.words * 8, "repair")
    await bench.idle(8)
    bench.check_word(1, segment, word, want)
    assert events_of(bench, "BY_SCRUB")[0][1:] == (array, "BY_SCRUB", 1, segment, word), \
        bench.events
    assert bench.counts["repairs"] == 1 and bench.causes["corrected"] == 1
    assert bench.counts["hard"] == 0 and bench.causes["hard"] == 0
    assert bench.repairs and all(filter_index == 1 for _, filter_index in bench.repairs)

    # The scrub goes on past the word
    await bench.until(lambda: bench.counts["scrubs"] >= 2, 8 * bench.words * 8, "two passes")
    assert len(bench.events) == 1
    return bench


@cocotb.test()
async def scrub_repairs_copy(dut):
    """A failing copy word is rewritten from shadow A."""
    bench = await repair_case(dut, [("copy port 3", 11)], "FILTER")
    bench.finish()


@cocotb.test()
async def scrub_repairs_shadow_a(dut):
    """A failing shadow A word is rewritten from shadow B."""
    bench = await repair_case(dut, [("shadow A", 30)], "SHADOW")
    bench.finish()


@cocotb.test()
async def scrub_repairs_shadow_b(dut):
    """A failing shadow B word is rewritten from shadow A."""
    bench = await repair_case(dut, [("shadow B", 0)], "SHADOW")
    bench.finish()


@cocotb.test()
async def scrub_repairs_copy_and_shadow_a(dut):
    """A failing copy and shadow A are both rewritten from shadow B."""
    bench = await repair_case(dut, [("shadow A", 4), ("copy port 6", 32)], "FILTER")
    bench.finish()


@cocotb.test()
async def scrub_hard_both_shadows(dut):
    """Both shadows failing is a hard error, nothing is written, and each pass finds it."""
    bench = await Bench.start(dut, scrub=True)
    key = bench.random_key()
    await bench.set_key(4, key)
    segment = 6
    word = bench.word_of(key[segment])
    bench.flip(bench.block(4, segment).u_shadow_a, word, 1)
    bench.flip(bench.block(4, segment).u_shadow_b, word, 2)
    await bench.step()
    before = {name: bench.read_word(ram, word) for name, ram in bench.rams(4, segment)}
    await bench.until(lambda: events_of(bench, "HARD"), 4 * bench.words * 8, "hard error")
    first = events_of(bench, "HARD")[0]
    assert first[1:] == ("SHADOW", "HARD", 4, segment, word), bench.events
    assert bench.counts["hard"] == 1 and bench.causes["hard"] == 1
    assert bench.counts["repairs"] == 0 and bench.causes["corrected"] == 0
    await bench.idle(8)
    for name, ram in bench.rams(4, segment):
        assert bench.read_word(ram, word) == before[name], f"{name} written"

    # The pointer moves on, and the next pass reports the word again
    scrubs = bench.counts["scrubs"]
    await bench.until(lambda: len(events_of(bench, "HARD")) >= 2, 8 * bench.words * 8,
                      "second hard error")
    assert bench.counts["scrubs"] == scrubs + 1
    assert events_of(bench, "HARD")[1][1:] == first[1:]
    assert bench.counts["hard"] == 2 and bench.counts["repairs"] == 0
    bench.finish()


@cocotb.test()
async def scrub_hard_after_repair(dut):
    """A word failing again right after its repair is a hard error."""
    bench = await Bench.start(dut, scrub=True)
    key = bench.random_key()
    await bench.set_key(2, key)
    segment = 1
    word = bench.word_of(key[segment])
    ram = bench.copy_ram(2, segment, 5)
    bench.flip(ram, word, 20)

    # Spoil the copy again as soon as the repair has landed
    def respoil(bench):
        if int(dut.repair_result_valid.value) and not getattr(bench, "spoiled", False):
            bench.spoiled = True
            bench.flip(ram, word, 21)
    bench.watch = respoil
    await bench.until(lambda: events_of(bench, "HARD"), 4 * bench.words * 8, "hard error")
    bench.watch = None
    kinds = [(event.array, event.kind) for event in bench.events]
    assert kinds == [("FILTER", "BY_SCRUB"), ("FILTER", "HARD")], bench.events
    assert bench.events[-1][3:] == (2, segment, word)
    assert bench.counts["repairs"] == 1 and bench.counts["hard"] == 1
    assert bench.causes["hard"] == 1

    # The scrub moves on and repairs the word on the next pass
    await bench.until(lambda: bench.counts["repairs"] >= 2, 8 * bench.words * 8,
                      "repair on the next pass")
    await bench.idle(8)
    bench.check_word(2, segment, word, bench.settled_word([key], segment, word))
    bench.finish()


@cocotb.test()
async def set_failed_both_shadows(dut):
    """A set meeting two failed shadows writes nothing and is reported failed."""
    bench = await Bench.start(dut, scrub=False)
    key = bench.random_key()
    await bench.set_key(2, key)
    segment = 4
    word = bench.word_of(key[segment])
    bench.flip(bench.block(2, segment).u_shadow_a, word, 3)
    bench.flip(bench.block(2, segment).u_shadow_b, word, 3)
    await bench.idle(2)

    fresh = bench.random_key()
    fresh[segment] = bench.moved(key, segment, {key[segment]})[segment]
    before = {}
    for j in range(HASHES):
        for name, ram in bench.rams(2, j):
            before[(j, name)] = bench.read_word(ram, bench.word_of(fresh[j]))
    accepted = await bench.set_key(2, fresh)
    await bench.idle(6)
    assert bench.done[-1] == (accepted + 2, 1), f"done {bench.done[-3:]}, accepted {accepted}"
    assert [failed for _, failed in bench.done] == [0, 1]
    for j in range(HASHES):
        for name, ram in bench.rams(2, j):
            assert bench.read_word(ram, bench.word_of(fresh[j])) == before[(j, name)], \
                f"segment {j} {name} written by a failed set"
    assert [event[1:] for event in bench.events] == [("SHADOW", "ON_SET", 2, segment, word)]
    assert bench.counts["hard"] == 1 and bench.causes["hard"] == 1
    assert bench.counts["repairs"] == 0

    # Back-to-back sets complete in order, two cycles after each accept
    others = [bench.random_key() for _ in range(3)]
    for other in others:
        other[segment] = (word + 1) % bench.words * WORD_BITS
    for other in others:
        bench.pending = (FILTER_SET, 3, other)
        await bench.step()
    await bench.idle(4)
    accepts = [cycle for cycle, _ in bench.accepted[-3:]]
    assert accepts == list(range(accepts[0], accepts[0] + 3))
    assert bench.done[-3:] == [(cycle + 2, 0) for cycle in accepts]
    bench.finish()


async def set_meets_repair(dut, offset):
    """A set and a repair of one word, offset cycles apart, both land."""
    bench = await Bench.start(dut, scrub=True)
    key = bench.random_key()
    await bench.set_key(0, key)
    segment = 7
    word = bench.word_of(key[segment])
    setting = bench.moved(key, segment, {key[segment]})
    bench.flip(bench.copy_ram(0, segment, 2), word, 31)

    # The scrub ends its visit a cycle before it asks for the repair
    state = {"visit": None}

    def collide(bench):
        scrub = dut.u_scrub
        if state["visit"] is None and int(scrub.visit_done.value) \
                and not int(scrub.visit_clean.value):
            state["visit"] = bench.cycle
            if offset == 0:
                bench.pending = (FILTER_SET, 0, setting)
        if state["visit"] is not None and offset > 0 and bench.repairs \
                and bench.cycle == bench.repairs[0][0] + offset - 1 and bench.pending is None \
                and len(bench.accepted) == 1:
            bench.pending = (FILTER_SET, 0, setting)
    bench.watch = collide
    await bench.until(lambda: len(bench.accepted) == 2 and bench.counts["repairs"] == 1,
                      4 * bench.words * 8, "repair and set")
    bench.watch = None
    await bench.idle(8)
    set_cycle = bench.accepted[1][0]
    repair_cycle = bench.repairs[0][0]
    dut._log.info("set at %d, repair at %d", set_cycle, repair_cycle)
    if offset == 0:
        assert repair_cycle == set_cycle + 1
    else:
        assert set_cycle == repair_cycle + offset
    bench.check_word(0, segment, word, bench.settled_word([key, setting], segment, word))
    assert bench.done[-1] == (set_cycle + 2, 0)
    bench.finish()


@cocotb.test()
async def repair_behind_set(dut):
    """A repair taken right after a set of its word takes the set's data."""
    await set_meets_repair(dut, 0)


@cocotb.test()
async def set_behind_repair(dut):
    """A set taken right after a repair of its word takes the repaired data."""
    await set_meets_repair(dut, 1)


@cocotb.test()
async def set_two_behind_repair(dut):
    """A set taken two cycles after a repair of its word takes the repaired data."""
    await set_meets_repair(dut, 2)


@cocotb.test()
async def scrub_waits_for_clear(dut):
    """No repair goes to a filter being cleared, and the scrub waits at the word."""
    bench = await Bench.start(dut, scrub=True)
    key = bench.random_key()
    await bench.set_key(5, key)

    # A failing word just ahead of the pointer, high in the filter so that
    # the scrub reaches it well before the sweep does
    word = bench.words - 4
    await bench.until(lambda: int(dut.u_scrub.pointer.value) == word - 2, 16 * bench.words,
                      "pointer near the word")
    bench.flip(bench.copy_ram(5, 0, 0), word, 5)
    await bench.issue((FILTER_CLEAR, 5, [0] * HASHES))
    await bench.until(lambda: int(dut.u_scrub.pointer.value) == word, 16 * bench.words,
                      "pointer at the word")
    await bench.until(lambda: int(dut.u_scrub.pointer.value) != word, 16 * bench.words,
                      "pointer past the word")
    assert bench.waiting > 0, "the scrub never waited"
    assert not bench.repairs, f"repairs {bench.repairs}"
    assert not bench.events
    bench.check_word(5, 0, word, 0)
    bench.finish()


@cocotb.test()
async def random_flips_under_traffic(dut):
    """Single flips under sets and probes are all repaired, and no member ever misses."""
    bench = await Bench.start(dut, scrub=True, limit=60000)
    build = bench.build
    random = bench.random
    model = collections.defaultdict(int)
    keys = collections.defaultdict(list)
    shadow_flipped = set()
    flips = 0

    def set_command():
        filter_index = random.randrange(build.filters)
        if keys[filter_index] and random.random() < 0.3:
            key = bench.moved(random.choice(keys[filter_index]), random.randrange(HASHES), set())
        else:
            key = bench.random_key()
        return (FILTER_SET, filter_index, key)

    def flip_somewhere():
        filter_index = random.randrange(build.filters)
        segment = random.randrange(HASHES)
        word = random.randrange(bench.words)
        rams = bench.rams(filter_index, segment)
        if (filter_index, segment, word) in shadow_flipped:
            rams = rams[2:]
        name, ram = random.choice(rams)
        if name.startswith("shadow"):
            shadow_flipped.add((filter_index, segment, word))
        bench.flip(ram, word, random.randrange(WORD_BITS + 1))

    def member_probe():
        lookups = []
        for position in range(build.beat_bytes):
            index = random.randrange(build.classes)
            if keys[index] and random.random() < 0.7:
                lookups.append((position, index, random.choice(keys[index])))
            else:
                lookups.append((position, index, bench.random_key()))
        return lookups

    checked = 0
    for _ in range(6000):
        if bench.pending is None and random.random() < 0.3:
            bench.pending = set_command()
        if random.random() < 0.02:
            flip_somewhere()
            flips += 1
        if random.random() < 0.6:
            bench.probes.append(member_probe())
        accepted = len(bench.accepted)
        await bench.step()
        if len(bench.accepted) > accepted:
            _, (_, filter_index, key) = bench.accepted[-1]
            keys[filter_index].append(key)
            for j in range(HASHES):
                model[(filter_index, j, bench.word_of(key[j]))] |= 1 << (key[j] % WORD_BITS)

        # Every member probed after its set landed hits
        while checked < len(bench.results):
            entered, hits = bench.results[checked]
            lookups = next(lookups for cycle, lookups in bench.probe_log if cycle == entered)
            for (position, index, key), hit in zip(lookups, hits):
                landed = [cycle for cycle, (_, f, k) in bench.accepted
                          if f == index and k == key and cycle + 2 <= entered]
                assert hit or not landed, f"member of filter {index} missed at {entered}"
            checked += 1
    bench.pending = None

    # With the traffic gone, two passes leave every word as the model has it
    scrubs = bench.counts["scrubs"]
    await bench.until(lambda: bench.counts["scrubs"] >= scrubs + 2, 8 * bench.words * 8,
                      "two quiet passes")
    for f in range(build.filters):
        for j in range(HASHES):
            for w in range(bench.words):
                bench.check_word(f, j, w, stored(model[(f, j, w)]))
    dut._log.info("%d flips, %d repairs, %d probe failures, %d sets", flips,
                  bench.counts["repairs"], bench.counts["probe"], len(bench.accepted))
    assert bench.counts["hard"] == 0 and not any(failed for _, failed in bench.done)
    assert bench.counts["repairs"] > flips // 4
    bench.finish()
