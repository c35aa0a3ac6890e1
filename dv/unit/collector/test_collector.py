# ============================================================================
# test_collector.py : candidate collector against a Python reference
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from collector_model import (COUNT_CANDIDATES, COUNT_DROPPED_0, COUNT_POLICED_PACKETS,
                             COUNT_STEP_BITS, GROUPS, POLICE_CHARGED, POLICE_DROPPED,
                             POLICE_OPEN, Build, Police, expected_items)
from dmsn_tb import reset, rng, start_clock, watchdog


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------

def make_hits(build, random, count, mode):
    cells = [(p, c) for p in range(count) for c in range(build.classes)]
    if mode == "none" or not cells:
        return []
    if mode == "full":
        return cells
    if mode == "one":
        return [random.choice(cells)]
    density = {"sparse": 0.04, "dense": 0.5}[mode]
    return [cell for cell in cells if random.random() < density]


def make_packets(build, random, packets, modes, weights, max_beats=6):
    beats = []
    for index in range(packets):
        tag = index % build.tags
        length = random.randint(1, max_beats)
        for beat_index in range(length):
            last = beat_index == length - 1
            count = random.randint(0, build.beat_bytes) if last else build.beat_bytes
            mode = random.choices(modes, weights)[0]
            beat = {
                "tag": tag,
                "offset": beat_index * build.beat_bytes,
                "count": count,
                "first": int(beat_index == 0),
                "last": int(last),
                "folded": [random.getrandbits(8) for _ in range(build.window)],
                "raw": [random.getrandbits(8) for _ in range(build.window)],
            }
            beats.append((beat, make_hits(build, random, count, mode)))
    return beats


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, build, random):
        self.dut = dut
        self.build = build
        self.random = random
        self.expected = collections.deque()
        self.credits = build.depth
        self.received = 0
        self.candidates = 0
        self.counted = 0
        self.freed = 0
        self.next_slot = 0
        self.bubbles = 0
        self.most_held = 0
        self.fewest_credits = build.depth
        self.first_item = None
        self.last_item = None
        self.open_packets = collections.deque()
        self.packets = 0
        self.marks = 0
        self.raised = False
        self.lowers = collections.deque()
        self.lowered = 0
        self.police = Police()
        self.pulses = collections.deque()
        self.pulsed = set()
        self.counted_policed = 0
        self.counted_dropped = [0] * GROUPS
        self.kept = 0
        self.offered = 0

    def idle_inputs(self):
        self.dut.bloom_collector_valid.value = 0
        self.dut.bloom_collector_beat.value = 0
        self.dut.bloom_collector_hit.value = 0
        self.dut.bloom_collector_fail.value = 0
        self.dut.release_collector_free.value = 0
        self.dut.tracker_collector_ready.value = 0

    def check_item(self, value, cycle):
        item = self.build.unpack_candidate(value)
        assert self.expected, f"cycle {cycle}: unexpected item {item}"
        want = self.expected.popleft()
        assert item["slot"] == self.next_slot, f"cycle {cycle}: slot {item} want {self.next_slot}"
        self.next_slot = (self.next_slot + 1) % self.build.reorder
        for name, value in want.items():
            assert item[name] == value, f"cycle {cycle}: {name} of {item}, want {want}"
        self.received += 1
        if not item["mark"]:
            self.candidates += 1
            self.raised = True

        # Packet ends: one last item each, a bare mark only after a last beat without hits
        assert self.open_packets, f"cycle {cycle}: item {item} after every packet ended"
        tag, last_hits = self.open_packets[0]
        assert item["tag"] == tag, f"cycle {cycle}: item {item} outside packet {tag}"
        assert not item["mark"] or item["last"], f"cycle {cycle}: mark without last {item}"
        if item["last"]:
            assert tag in self.pulsed, f"cycle {cycle}: packet {tag} ended before its policed pulse"
            self.pulsed.discard(tag)
            self.open_packets.popleft()
            self.packets += 1
            self.marks += item["mark"]
            assert item["mark"] == int(not last_hits), (
                f"cycle {cycle}: packet {tag} ends with {item}, last beat hits {last_hits}")

            # A packet of no candidate is lowered by the time its mark is taken
            if not self.raised:
                assert self.lowers, f"cycle {cycle}: packet {tag} raised nothing and was not lowered"
                lowered = self.lowers.popleft()
                assert lowered == tag, f"cycle {cycle}: lowered tag {lowered}, expected {tag}"
                self.lowered += 1
            else:
                # A later packet may already be lowered while this one's items wait
                assert not self.lowers or self.lowers[0] != tag, \
                    f"cycle {cycle}: packet {tag} lowered after raising candidates"
            self.raised = False

    def sample_lower(self):
        if int(self.dut.collector_ingress_lower.value):
            self.lowers.append(int(self.dut.collector_ingress_lower_tag.value))

    def sample_police(self, cycle):
        dut = self.dut
        step_mask = (1 << COUNT_STEP_BITS) - 1
        counts = int(dut.collector_counts.value)
        self.counted_policed += counts >> (COUNT_POLICED_PACKETS * COUNT_STEP_BITS) & step_mask
        for group in range(GROUPS):
            self.counted_dropped[group] += (
                counts >> ((COUNT_DROPPED_0 + group) * COUNT_STEP_BITS) & step_mask)
        if int(dut.collector_release_policed_valid.value):
            tag = int(dut.collector_release_policed_tag.value)
            flag = int(dut.collector_release_policed_flag.value)
            assert self.pulses, f"cycle {cycle}: policed pulse of tag {tag} beyond the packets"
            want = self.pulses.popleft()
            assert (tag, flag) == want, f"cycle {cycle}: policed pulse {(tag, flag)}, want {want}"
            self.pulsed.add(tag)

    def offer(self, beat, hits):
        """Drive one beat and queue the items its kept hits give."""
        dut = self.dut
        build = self.build
        fail = beat.get("fail", 0)
        dut.bloom_collector_valid.value = 1
        dut.bloom_collector_beat.value = build.pack_beat(beat)
        dut.bloom_collector_hit.value = build.pack_hit(hits)
        dut.bloom_collector_fail.value = fail
        kept = self.police.beat(beat, hits, fail)
        self.offered += len(hits)
        self.kept += len(kept)
        self.pulses.extend(self.police.pulses)
        self.police.pulses.clear()
        self.expected.extend(expected_items(build, beat, kept))
        if beat["first"]:
            self.open_packets.append((beat["tag"], None))
        if beat["last"]:
            self.open_packets[-1] = (beat["tag"], bool(kept))

    async def run(self, beats, ready_chance, input_chance, free_plan, limit):
        dut = self.dut
        build = self.build
        random = self.random
        beats = collections.deque(beats)
        step_mask = (1 << COUNT_STEP_BITS) - 1
        cycle = 0
        while beats or self.expected or self.credits != build.depth:
            assert cycle < limit, f"stalled with {len(self.expected)} items outstanding"
            send = bool(beats) and self.credits > 0 and random.random() < input_chance
            if send:
                beat, hits = beats.popleft()
                self.offer(beat, hits)
                self.credits -= 1
                self.fewest_credits = min(self.fewest_credits, self.credits)
            else:
                dut.bloom_collector_valid.value = 0
                dut.bloom_collector_fail.value = 0
            ready = random.random() < ready_chance
            dut.tracker_collector_ready.value = int(ready)
            free = self.received > self.freed and free_plan(cycle)
            dut.release_collector_free.value = int(free)
            if free:
                self.freed += 1

            await ReadOnly()
            self.credits += int(dut.collector_ingress_credit.value)
            assert self.credits <= build.depth, f"cycle {cycle}: credit returned twice"
            self.counted += int(dut.collector_counts.value) >> (
                COUNT_CANDIDATES * COUNT_STEP_BITS) & step_mask
            self.sample_lower()
            self.sample_police(cycle)
            valid = int(dut.collector_tracker_valid.value)
            if valid and ready:
                self.check_item(int(dut.collector_tracker_candidate.value), cycle)
                if self.first_item is None:
                    self.first_item = cycle
                self.last_item = cycle
            elif self.first_item is not None and self.expected:
                self.bubbles += 1
            held = self.received - self.freed
            assert held <= build.reorder, f"cycle {cycle}: slot overrun"
            self.most_held = max(self.most_held, held)
            await RisingEdge(dut.clk)
            cycle += 1

        # The count steps are registered, so let them land
        dut.bloom_collector_valid.value = 0
        dut.bloom_collector_fail.value = 0
        dut.release_collector_free.value = 0
        dut.tracker_collector_ready.value = 1
        for _ in range(5):
            await ReadOnly()
            self.counted += int(dut.collector_counts.value) >> (
                COUNT_CANDIDATES * COUNT_STEP_BITS) & step_mask
            self.sample_lower()
            self.sample_police(cycle)
            assert not int(dut.collector_tracker_valid.value), "item beyond the expected list"
            await RisingEdge(dut.clk)
        assert self.counted == self.candidates, (
            f"CANDIDATES counted {self.counted}, sent {self.candidates}")
        assert not self.open_packets, f"{len(self.open_packets)} packets never ended"
        assert self.received == self.candidates + self.marks
        assert not self.lowers, f"tags {list(self.lowers)} lowered beyond the packets sent"
        assert not self.pulses, f"{len(self.pulses)} policed pulses never came"
        assert self.counted_policed == self.police.policed, (
            f"POLICED_PACKETS counted {self.counted_policed}, want {self.police.policed}")
        assert self.counted_dropped == self.police.dropped, (
            f"DROPPED counted {self.counted_dropped}, want {self.police.dropped}")
        return cycle


async def start(dut, budget):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, budget))
    build = Build.from_dut(dut)
    bench = Bench(dut, build, rng())
    bench.idle_inputs()
    await reset(dut)
    return bench


def prompt_frees(random, chance):
    return lambda cycle: random.random() < chance


def held_frees(period, hold):
    return lambda cycle: cycle % period >= hold


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def random_traffic(dut):
    """Mixed hit densities, random backpressure and prompt slot returns."""
    bench = await start(dut, 200000)
    build = bench.build
    beats = make_packets(build, bench.random, 300,
                         ["none", "one", "sparse", "dense", "full"], [30, 20, 30, 15, 5])
    await bench.run(beats, 0.7, 0.8, prompt_frees(bench.random, 0.9), 150000)
    dut._log.info(f"{bench.candidates} candidates in {len(beats)} beats, "
                  f"{bench.lowered} of {bench.packets} packets lowered")
    # Some packets end on a bare mark after raising candidates, and are not lowered
    assert 0 < bench.lowered < bench.marks, (bench.lowered, bench.marks)


@cocotb.test()
async def full_beats(dut):
    """Every window of every beat hits, with the tracker often stalling."""
    bench = await start(dut, 200000)
    build = bench.build
    beats = make_packets(build, bench.random, 40, ["full", "none"], [9, 1], max_beats=4)
    await bench.run(beats, 0.5, 1.0, prompt_frees(bench.random, 0.8), 150000)
    assert bench.candidates >= 10 * build.beat_bytes * build.classes
    assert bench.fewest_credits == 0, "the hit FIFO never filled"


@cocotb.test()
async def slots_held_back(dut):
    """Release holds its slot returns for long stretches."""
    bench = await start(dut, 200000)
    build = bench.build
    beats = make_packets(build, bench.random, 120, ["one", "sparse", "dense"], [3, 5, 2])
    period = 4 * build.reorder
    await bench.run(beats, 0.9, 0.9, held_frees(period, 3 * build.reorder), 150000)
    assert bench.most_held == build.reorder, f"slots held at most {bench.most_held}"


@cocotb.test()
async def empty_beats(dut):
    """Beats without hits are dropped, packets of no hits still give a mark."""
    bench = await start(dut, 100000)
    build = bench.build
    beats = make_packets(build, bench.random, 200, ["none", "one"], [19, 1])
    await bench.run(beats, 0.8, 1.0, prompt_frees(bench.random, 1.0), 50000)
    assert bench.lowered > 100, f"{bench.lowered} packets lowered"


@cocotb.test()
async def one_item_per_cycle(dut):
    """With no backpressure the output never idles while items wait."""
    bench = await start(dut, 100000)
    build = bench.build
    beats = make_packets(build, bench.random, 150, ["one", "sparse", "dense", "full"],
                         [6, 2, 1, 1])
    # Give every beat with bytes at least one hit so that none is dropped
    beats = [(beat, hits if hits or not beat["count"] else [(0, 0)]) for beat, hits in beats]
    await bench.run(beats, 1.0, 1.0, lambda cycle: True, 50000)
    items = bench.received
    span = bench.last_item - bench.first_item + 1
    dut._log.info(f"{items} items in {span} cycles, {bench.bubbles} idle")
    assert bench.bubbles == 0 and span == items


@cocotb.test()
async def last_beat_hits(dut):
    """Packets whose last beat hits end on their final candidate, with no mark."""
    bench = await start(dut, 100000)
    build = bench.build
    beats = make_packets(build, bench.random, 150, ["none", "one", "sparse", "full"],
                         [4, 3, 2, 1])
    beats = [(beat, hits if hits or not beat["last"] else [(0, bench.random.randrange(
        build.classes))]) for beat, hits in beats]
    for beat, _ in beats:
        beat["count"] = max(beat["count"], 1)
    await bench.run(beats, 0.8, 0.9, prompt_frees(bench.random, 0.9), 50000)
    assert bench.packets == 150 and bench.marks == 0
    assert bench.received == bench.candidates
    assert bench.lowered == 0


@cocotb.test()
async def idle_latency(dut):
    """A lone beat's first candidate leaves five cycles after the beat arrives."""
    bench = await start(dut, 10000)
    build = bench.build
    beat, _ = make_packets(build, bench.random, 1, ["none"], [1], max_beats=1)[0]
    beat["count"] = build.beat_bytes
    dut.tracker_collector_ready.value = 1
    dut.bloom_collector_valid.value = 1
    dut.bloom_collector_beat.value = build.pack_beat(beat)
    dut.bloom_collector_hit.value = build.pack_hit([(3, build.classes - 1)])
    await RisingEdge(dut.clk)
    dut.bloom_collector_valid.value = 0
    for cycle in range(1, 20):
        await ReadOnly()
        if int(dut.collector_tracker_valid.value):
            break
        await RisingEdge(dut.clk)
    dut._log.info(f"first candidate after {cycle} cycles")
    assert cycle == 5


# ----------------------------------------------------------------------------
# Policing
# ----------------------------------------------------------------------------

def charged(group, burst, rate, fresh=0):
    return {"mode": POLICE_CHARGED, "group": group, "fresh": fresh, "burst": burst,
            "rate": rate}


def police_packets(build, random, packets, police_of, modes, weights, max_beats=4,
                   fail_chance=0.0):
    """Packets of random hits, each with the policing police_of(index) gives."""
    beats = make_packets(build, random, packets, modes, weights, max_beats)
    index = -1
    for beat, _ in beats:
        if beat["first"]:
            index += 1
            police = police_of(index)
        beat["police"] = police
        beat["fail"] = int(random.random() < fail_chance)
    return beats


def with_hits(build, beats, hits_of):
    """Beats whose hits are the first hits_of(beat) cells of the beat."""
    result = []
    for beat, _ in beats:
        beat["count"] = build.beat_bytes
        cells = [(p, c) for p in range(build.beat_bytes) for c in range(build.classes)]
        result.append((beat, cells[:hits_of(beat)]))
    return result


async def police_run(dut, beats, ready=0.8, rate_in=0.9, budget=200000):
    bench = await start(dut, budget)
    await bench.run(beats, ready, rate_in, prompt_frees(bench.random, 0.9), budget - 10000)
    police = bench.police
    dut._log.info(f"{bench.kept} of {bench.offered} hits kept, {police.policed} packets "
                  f"policed, dropped {sum(police.dropped)}")
    return bench


@cocotb.test()
async def police_random(dut):
    """Mixed policing modes, groups, bursts, rates and failing beats."""
    build = Build.from_dut(dut)
    random = rng(1)

    def police_of(index):
        mode = random.choices([POLICE_OPEN, POLICE_CHARGED, POLICE_DROPPED], [2, 7, 1])[0]
        return {"mode": mode, "group": random.randrange(3), "fresh": int(random.random() < 0.05),
                "burst": random.choice([0, 1, 2, 5, 40, 255]), "rate": random.randrange(0x800)}

    beats = police_packets(build, random, 300, police_of,
                           ["none", "one", "sparse", "dense", "full"], [30, 20, 30, 15, 5],
                           max_beats=6, fail_chance=0.05)
    bench = await police_run(dut, beats)
    assert bench.police.policed > 0 and 0 < bench.kept < bench.offered


@cocotb.test()
async def police_exceed_by_one(dut):
    """A fresh level of B whole candidates keeps B of B + 1 hits."""
    build = Build.from_dut(dut)
    random = rng(2)
    burst = min(5, build.beat_bytes * build.classes - 1)
    beats = police_packets(build, random, 60, lambda index: charged(1, burst, 0, fresh=1),
                           ["none"], [1], max_beats=1)
    beats = with_hits(build, beats, lambda beat: burst + 1)
    bench = await police_run(dut, beats)
    assert bench.police.dropped[1] == 60 and bench.police.policed == 60


@cocotb.test()
async def police_exceed_by_many(dut):
    """Full beats against a small burst drop most of their hits."""
    build = Build.from_dut(dut)
    random = rng(3)
    beats = police_packets(build, random, 40, lambda index: charged(2, 3, 0x100, fresh=1),
                           ["full"], [1], max_beats=3)
    beats = with_hits(build, beats, lambda beat: build.beat_bytes * build.classes)
    bench = await police_run(dut, beats, ready=0.6)
    assert bench.police.policed == 40 and bench.kept < bench.offered // 2


@cocotb.test()
async def police_exceed_by_all(dut):
    """A burst of 0 drops every hit, and each packet is lowered as one of no candidate."""
    build = Build.from_dut(dut)
    random = rng(4)
    beats = police_packets(build, random, 80, lambda index: charged(3, 0, 0, fresh=index % 2),
                           ["one", "sparse", "dense"], [1, 1, 1], max_beats=4)
    beats = [(beat, hits or [(0, 0)]) for beat, hits in beats]
    for beat, _ in beats:
        beat["count"] = max(beat["count"], 1)
    bench = await police_run(dut, beats)
    assert bench.kept == 0 and bench.candidates == 0
    assert bench.lowered == 80 and bench.police.policed == 80


@cocotb.test()
async def police_refill_across_beats(dut):
    """Beats without hits refill the level that a later beat of the packet spends."""
    build = Build.from_dut(dut)
    random = rng(5)
    # Half a candidate per full beat, so every second beat adds a whole one
    rate = 0x8000 // build.beat_bytes
    beats = police_packets(build, random, 60, lambda index: charged(4, 8, rate),
                           ["none"], [1], max_beats=1)
    stretched = []
    for beat, _ in beats:
        length = random.randint(2, 9)
        for beat_index in range(length):
            last = beat_index == length - 1
            copy = dict(beat, offset=beat_index * build.beat_bytes, count=build.beat_bytes,
                        first=int(beat_index == 0), last=int(last))
            hits = [(p, 0) for p in range(build.beat_bytes)] if last else []
            stretched.append((copy, hits))
    bench = await police_run(dut, stretched)
    assert 0 < bench.kept < bench.offered and bench.police.policed > 0


@cocotb.test()
async def police_group_forwarding(dut):
    """Back-to-back packets of one group hand the level on without a gap."""
    build = Build.from_dut(dut)
    random = rng(6)
    rate = 0x10000 // build.beat_bytes
    beats = police_packets(build, random, 200,
                           lambda index: charged(index // 8 % 2 * 9, 12, rate,
                                                 fresh=int(index == 0 or index == 8)),
                           ["one", "sparse", "dense", "full"], [3, 3, 2, 1], max_beats=2)
    bench = await police_run(dut, beats, ready=1.0, rate_in=1.0)
    assert 0 < bench.kept < bench.offered


@cocotb.test()
async def police_fresh_start(dut):
    """A fresh packet starts at its burst whatever the group's stored level."""
    build = Build.from_dut(dut)
    random = rng(7)
    beats = police_packets(build, random, 120,
                           lambda index: charged(5, 6, 0x40, fresh=int(index % 4 == 0)),
                           ["sparse", "dense", "full"], [2, 2, 1], max_beats=3)
    bench = await police_run(dut, beats)
    assert 0 < bench.kept < bench.offered


@cocotb.test()
async def police_failing_beat(dut):
    """A beat with a failing probe keeps every hit and spends nothing."""
    build = Build.from_dut(dut)
    random = rng(8)
    beats = police_packets(build, random, 100, lambda index: charged(6, 2, 0x20),
                           ["sparse", "dense"], [1, 1], max_beats=3, fail_chance=0.4)
    bench = await police_run(dut, beats)
    assert 0 < bench.kept < bench.offered


@cocotb.test()
async def police_dropped_mode(dut):
    """Packets with an empty mask lose every hit, unflagged and uncounted."""
    build = Build.from_dut(dut)
    random = rng(9)
    beats = police_packets(build, random, 100,
                           lambda index: {"mode": POLICE_DROPPED, "group": 7, "fresh": 1,
                                          "burst": 9, "rate": 0xFFFF},
                           ["none", "one", "dense", "full"], [2, 2, 2, 1], max_beats=4,
                           fail_chance=0.2)
    bench = await police_run(dut, beats)
    assert bench.kept == 0 and bench.police.policed == 0 and sum(bench.police.dropped) == 0
    assert bench.lowered == 100


@cocotb.test()
async def police_open_mode(dut):
    """Open packets keep every hit whatever their burst and rate fields."""
    build = Build.from_dut(dut)
    random = rng(10)
    beats = police_packets(build, random, 100,
                           lambda index: {"mode": POLICE_OPEN, "group": 8, "fresh": 1,
                                          "burst": 0, "rate": 0},
                           ["none", "one", "dense", "full"], [2, 2, 2, 1], max_beats=4)
    bench = await police_run(dut, beats)
    assert bench.kept == bench.offered and bench.police.policed == 0


@cocotb.test()
async def police_refill_saturates(dut):
    """Long runs of beats without hits at the largest rate saturate the carried refill."""
    build = Build.from_dut(dut)
    random = rng(11)
    beats = []
    for index in range(40):
        police = charged(index % 2 * 15, random.choice([1, 200, 255]), 0xFFFF)
        length = random.randint(2, 24)
        for beat_index in range(length):
            last = beat_index == length - 1
            beat = {"tag": index % build.tags, "offset": beat_index * build.beat_bytes,
                    "count": build.beat_bytes, "first": int(beat_index == 0), "last": int(last),
                    "folded": [random.getrandbits(8) for _ in range(build.window)],
                    "raw": [random.getrandbits(8) for _ in range(build.window)],
                    "police": police}
            full = [(p, c) for p in range(build.beat_bytes) for c in range(build.classes)]
            beats.append((beat, full if last or random.random() < 0.1 else []))
    bench = await police_run(dut, beats)
    assert bench.police.policed > 0


@cocotb.test()
async def police_skip_costs_no_cycle(dut):
    """A backlogged FIFO reads past blocked beats, so the output never idles."""
    build = Build.from_dut(dut)
    random = rng(12)
    cells = [(p, c) for p in range(build.beat_bytes) for c in range(build.classes)]
    open_police = {"mode": POLICE_OPEN, "group": 0, "fresh": 0, "burst": 0, "rate": 0}
    blocked_police = charged(13, 0, 0x80)
    beats = []
    tag = 0

    def packet(police, hits_per_beat):
        nonlocal tag
        for beat_index, hits in enumerate(hits_per_beat):
            beat = {"tag": tag, "offset": beat_index * build.beat_bytes,
                    "count": build.beat_bytes, "first": int(beat_index == 0),
                    "last": int(beat_index == len(hits_per_beat) - 1),
                    "folded": [random.getrandbits(8) for _ in range(build.window)],
                    "raw": [random.getrandbits(8) for _ in range(build.window)],
                    "police": police}
            beats.append((beat, hits))
        tag = (tag + 1) % build.tags

    for _ in range(4):
        packet(open_police, [cells])
    for _ in range(60):
        packet(blocked_police, [random.sample(cells, random.randint(1, len(cells))), cells[:1]])
        packet(open_police, [cells])
    bench = await start(dut, 100000)
    await bench.run(beats, 1.0, 1.0, lambda cycle: True, 50000)
    span = bench.last_item - bench.first_item + 1
    dut._log.info(f"{bench.received} items in {span} cycles, {bench.bubbles} idle")
    assert bench.police.policed == 60
    assert bench.bubbles == 0 and span == bench.received
