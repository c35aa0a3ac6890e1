# ============================================================================
# test_collector.py : candidate collector against a Python reference
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from collector_model import COUNT_CANDIDATES, COUNT_STEP_BITS, Build, expected_items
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

    def idle_inputs(self):
        self.dut.bloom_collector_valid.value = 0
        self.dut.bloom_collector_beat.value = 0
        self.dut.bloom_collector_hit.value = 0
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
                dut.bloom_collector_valid.value = 1
                dut.bloom_collector_beat.value = build.pack_beat(beat)
                dut.bloom_collector_hit.value = build.pack_hit(hits)
                self.credits -= 1
                self.fewest_credits = min(self.fewest_credits, self.credits)
                self.expected.extend(expected_items(build, beat, hits))
                if beat["first"]:
                    self.open_packets.append((beat["tag"], None))
                if beat["last"]:
                    self.open_packets[-1] = (beat["tag"], bool(hits))
            else:
                dut.bloom_collector_valid.value = 0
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

        # The count step is registered, so let it land
        dut.bloom_collector_valid.value = 0
        dut.release_collector_free.value = 0
        dut.tracker_collector_ready.value = 1
        for _ in range(3):
            await ReadOnly()
            self.counted += int(dut.collector_counts.value) >> (
                COUNT_CANDIDATES * COUNT_STEP_BITS) & step_mask
            self.sample_lower()
            assert not int(dut.collector_tracker_valid.value), "item beyond the expected list"
            await RisingEdge(dut.clk)
        assert self.counted == self.candidates, (
            f"CANDIDATES counted {self.counted}, sent {self.candidates}")
        assert not self.open_packets, f"{len(self.open_packets)} packets never ended"
        assert self.received == self.candidates + self.marks
        assert not self.lowers, f"tags {list(self.lowers)} lowered beyond the packets sent"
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
