# ============================================================================
# test_bloom.py : Bloom array against a Python bit array
# ============================================================================

import collections
import os
import sys

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.environ.get("DMSN_ROOT", "."), "dv", "unit", "hash"))

from dmsn_filter_model import HASHES, WORD_BITS, build_of  # noqa: E402
from dmsn_tb import reset, rng, simulator_errors, start_clock, watchdog  # noqa: E402

# Filter words: data bits and even parity above them
PARITY_BIT = 1 << WORD_BITS

FILTER_SET = 0
FILTER_CLEAR = 1
FILTER_FAMILY = 2
FAMILY_A = 0
FAMILY_B = 1
INIT_LIMIT = 6000
CYCLES = 6000

# A set accepted at cycle t must be seen by every beat entering at t + 2 or
# later, and may be seen by beats entering from t on.
SET_VISIBLE = 2


class FilterModel:
    """Filter bits with the window in which each change may or must be seen."""

    def __init__(self, build):
        self.build = build
        self.sets = collections.defaultdict(list)
        self.clears = collections.defaultdict(list)

    def set_key(self, filter_index, key, cycle):
        for j in range(HASHES):
            self.sets[(filter_index, j, key[j])].append(cycle)

    def clear(self, filter_index, cycle):
        event = [cycle, None]
        self.clears[filter_index].append(event)
        return event

    def bit(self, filter_index, j, index, cycle):
        """1, 0, or None when a probe entering at cycle may see either."""
        set_cycles = self.sets.get((filter_index, j, index))
        if not set_cycles:
            return 0
        events = [(t, 1, t, t + SET_VISIBLE) for t in set_cycles]
        for accepted, done in self.clears.get(filter_index, []):
            events.append((accepted, 0, accepted, done))
        events.sort(key=lambda e: e[0])
        definite = 0
        possible = set()
        for _, value, may, must in events:
            if must is not None and must <= cycle:
                definite = value
                possible.clear()
            elif may <= cycle:
                possible.add(value)
        values = possible | {definite}
        return definite if len(values) == 1 else None

    def settled(self, filter_index, j, index):
        return self.bit(filter_index, j, index, 1 << 62)


def pack_write(build, op, filter_index, family, key):
    value = 0
    for j in range(HASHES):
        value |= key[j] << (j * build.hash_bits)
    base = HASHES * build.hash_bits
    value |= family << base
    value |= filter_index << (base + 1)
    value |= op << (base + 1 + build.filter_bits)
    return value


def words_of(build):
    return build.segment_bits // WORD_BITS


def stored(data):
    """Stored word of 32 data bits, with its even parity bit."""
    return data | (PARITY_BIT if bin(data).count("1") & 1 else 0)


def ram_handles(dut, build, filter_index, segment):
    """Both shadows and every read copy of one segment."""
    block = dut.g_filter[filter_index].g_segment[segment]
    handles = [block.u_shadow_a, block.u_shadow_b]
    for copy in range(build.beat_bytes // 2):
        for port in range(2):
            handles.append(block.g_copy[copy].u_copy.g_copy[port].u_copy)
    return handles


# ============================================================================
# Bench: drives one write request and one probe a cycle, checks every result
# ============================================================================

class Sweep:
    def __init__(self, filter_index, start, words, event):
        self.filter = filter_index
        self.start = start
        self.left = words
        self.event = event
        self.yields = 0


class Bench:
    def __init__(self, dut, build, random):
        self.dut = dut
        self.build = build
        self.random = random
        self.model = FilterModel(build)
        self.family = [FAMILY_A] * build.filters
        self.holds = [False] * build.filters
        self.keys = collections.defaultdict(list)
        self.sweep = None
        self.finished = []
        self.set_cycles = set()
        self.pending = None
        self.accepted = None
        self.init_done = False
        self.cycle = -1
        self.expected = collections.deque()
        self.latencies = set()
        self.counts = collections.Counter()
        self.mapping = list(range(build.classes))
        self.packet_left = 0
        self.probing = True
        self.beat_width = len(dut.hash_bloom_beat)
        self.mask_width = len(dut.hash_bloom_window_valid)
        self.words = words_of(build)

    @classmethod
    async def start(cls, dut, limit):
        build = build_of(dut.hash_bloom_window_valid)
        start_clock(dut.clk, dut.rst_n)
        cocotb.start_soon(watchdog(dut.clk, limit))
        dut.hash_bloom_valid.value = 0
        dut.hash_bloom_beat.value = 0
        dut.hash_bloom_window_valid.value = 0
        dut.hash_bloom_hash.value = 0
        dut.hash_bloom_family.value = 0
        dut.command_bloom_write_valid.value = 0
        dut.command_bloom_write.value = 0
        dut.regs_bloom_scrub_enable.value = 1
        await reset(dut)
        return cls(dut, build, rng())

    def random_key(self):
        return [self.random.getrandbits(self.build.hash_bits) for _ in range(HASHES)]

    def set_command(self, filter_index, key=None):
        key = key or self.random_key()
        return (FILTER_SET, filter_index, self.family[filter_index], key)

    @property
    def clearing(self):
        return self.sweep.filter if self.sweep is not None else None

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    async def step(self, next_command=None):
        self.cycle += 1
        cycle = self.cycle
        dut = self.dut
        build = self.build
        self.accepted = None
        await FallingEdge(dut.clk)

        # Flags against the model
        family = int(dut.bloom_family.value)
        holds = int(dut.bloom_holds.value)
        for f in range(build.filters):
            assert family >> f & 1 == self.family[f], f"cycle {cycle}: family of filter {f}"
            assert bool(holds >> f & 1) == self.holds[f], f"cycle {cycle}: holds of filter {f}"

        # The sweep writes a word in every cycle that no set writes
        sweep_done = False
        if self.sweep is not None and cycle > self.sweep.start:
            if cycle - 2 in self.set_cycles:
                self.sweep.yields += 1
            else:
                self.sweep.left -= 1
                sweep_done = self.sweep.left == 0

        # Command: a request stays until accepted
        if self.pending is None and next_command is not None:
            self.pending = next_command(self)
        if self.pending is not None:
            op, filter_index, family_bit, key = self.pending
            dut.command_bloom_write_valid.value = 1
            dut.command_bloom_write.value = pack_write(build, op, filter_index, family_bit,
                                                       key or [0] * HASHES)
        else:
            dut.command_bloom_write_valid.value = 0

        # Probe
        probe = self.random_probe() if self.probing else None
        if probe is not None:
            beat, window_valid, mapping, hashes = probe
            dut.hash_bloom_valid.value = 1
            dut.hash_bloom_beat.value = beat
            dut.hash_bloom_window_valid.value = window_valid
            dut.hash_bloom_hash.value = build.pack_hashes(hashes)
            dut.hash_bloom_family.value = sum(self.family[mapping[c]] << c
                                              for c in range(build.classes))
            self.expected.append((cycle, beat, window_valid, mapping, hashes))
        else:
            dut.hash_bloom_valid.value = 0

        # Ready: low for every op during the reset sweep, then only for a
        # clear of another filter while a clear runs
        await ReadOnly()
        ready = int(dut.bloom_command_write_ready.value)
        init_done = int(dut.bloom_init_done.value)
        if not init_done:
            assert not self.init_done, f"cycle {cycle}: init done fell"
        self.init_done = bool(init_done)
        if self.pending is not None:
            op, filter_index, family_bit, key = self.pending
            want = init_done and not (op == FILTER_CLEAR and self.clearing is not None
                                      and self.clearing != filter_index)
            assert ready == want, f"cycle {cycle}: ready {ready} for {self.pending}"
            if ready:
                self.accept(cycle)

        if sweep_done:
            sweep = self.sweep
            sweep.event[1] = cycle
            self.holds[sweep.filter] = False
            self.finished.append((sweep.filter, sweep.start, cycle, sweep.yields))
            self.counts["clears done"] += 1
            self.sweep = None

        # Every set completes two cycles after its accept, and none fails
        done = int(dut.bloom_command_set_done.value)
        assert done == (cycle - 2 in self.set_cycles), f"cycle {cycle}: set done {done}"
        assert not int(dut.bloom_command_set_failed.value), f"cycle {cycle}: set failed"

        # Results
        await RisingEdge(dut.clk)
        await ReadOnly()
        self.check_result(cycle)

    def accept(self, cycle):
        op, filter_index, family_bit, key = self.pending
        self.accepted = (cycle, self.pending)
        self.pending = None
        if op == FILTER_SET:
            assert filter_index != self.clearing, "set to the filter being cleared"
            assert family_bit == self.family[filter_index], "set with the wrong family"
            self.model.set_key(filter_index, key, cycle)
            self.keys[filter_index].append(key)
            self.set_cycles.add(cycle)
            self.holds[filter_index] = True
            self.counts["sets"] += 1
            if self.sweep is not None:
                self.counts["sets during clear"] += 1
        elif op == FILTER_CLEAR:
            if self.sweep is None:
                event = self.model.clear(filter_index, cycle)
                self.sweep = Sweep(filter_index, cycle, self.words, event)
                self.counts["clears"] += 1
            else:
                self.counts["repeat clears"] += 1
        else:
            assert not self.holds[filter_index], "family change of a filter holding bits"
            if family_bit != self.family[filter_index]:
                self.counts["family changes"] += 1
            self.family[filter_index] = family_bit

    # ------------------------------------------------------------------------
    # Probes
    # ------------------------------------------------------------------------

    def random_probe(self):
        build = self.build
        random = self.random
        if random.random() >= 0.85:
            return None
        if self.packet_left == 0:
            self.mapping = random.sample(range(build.filters), build.classes)
            self.packet_left = random.choice([1, 1, 2, 3, 5])
        self.packet_left -= 1
        mapping = self.mapping
        beat = build.with_map(random.getrandbits(self.beat_width), mapping)
        window_valid = random.getrandbits(self.mask_width) | random.getrandbits(self.mask_width)
        hashes = []
        for _ in range(build.beat_bytes):
            per_class = []
            for c in range(build.classes):
                known = self.keys[mapping[c]]
                if known and random.random() < 0.5:
                    pool = known[-8:] if random.random() < 0.5 else known
                    per_class.append(list(random.choice(pool)))
                else:
                    per_class.append(self.random_key())
            hashes.append(per_class)
        return beat, window_valid, mapping, hashes

    def probe_result(self, filter_index, hashes, entered):
        want = 1
        for j in range(HASHES):
            value = self.model.bit(filter_index, j, hashes[j], entered)
            if value == 0:
                return 0
            if value is None:
                want = None
        return want

    def check_result(self, cycle):
        dut = self.dut
        build = self.build
        if not int(dut.bloom_collector_valid.value):
            return
        assert self.expected, f"cycle {cycle}: result without a probe"
        entered, beat, window_valid, probe_map, hashes = self.expected.popleft()
        self.latencies.add(cycle - entered + 1)
        assert int(dut.bloom_collector_beat.value) == beat, f"cycle {cycle}: beat"
        hit = int(dut.bloom_collector_hit.value)
        for p in range(build.beat_bytes):
            for c in range(build.classes):
                bit = p * build.classes + c
                got = hit >> bit & 1
                if not window_valid >> bit & 1:
                    assert got == 0, f"probe at {entered}: hit on invalid window {p}/{c}"
                    continue
                filter_index = probe_map[c]
                want = self.probe_result(filter_index, hashes[p][c], entered)
                if want is None:
                    self.counts["undecided"] += 1
                    continue
                assert got == want, (f"probe at {entered}: position {p} class {c} "
                                     f"filter {filter_index} hit {got}, expected {want}")
                self.counts["hits" if want else "misses"] += 1
                if not want and not self.holds[filter_index] and self.keys[filter_index] \
                        and hashes[p][c] in self.keys[filter_index]:
                    self.counts["cleared keys missed"] += 1

    # ------------------------------------------------------------------------
    # Sequences
    # ------------------------------------------------------------------------

    async def issue(self, command, limit=1000):
        """Drive one request until it is accepted, and return its cycle."""
        self.pending = command
        for _ in range(limit):
            await self.step()
            if self.accepted is not None:
                return self.accepted[0]
        raise AssertionError(f"{command} never accepted")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def wait_init(self):
        self.probing = False
        for _ in range(INIT_LIMIT):
            await self.step()
            if self.init_done:
                self.probing = True
                return
        raise AssertionError("bloom_init_done never rose")

    async def drain(self):
        """Let every clear finish and every probe come out."""
        self.probing = False
        for _ in range(self.words * 4 + 400):
            if self.sweep is None and self.pending is None and not self.expected:
                break
            await self.step()
        else:
            raise AssertionError("writes or probes never finished")
        await self.idle(4)
        assert len(self.latencies) == 1, f"latency varies: {sorted(self.latencies)}"

    def check_rams(self):
        """Every copy and both shadows hold the settled model."""
        dut = self.dut
        build = self.build
        mismatches = 0
        for f in range(build.filters):
            for j in range(HASHES):
                words = [0] * self.words
                for (filter_index, segment, index) in self.model.sets:
                    if filter_index == f and segment == j and self.model.settled(f, j, index):
                        words[index // WORD_BITS] |= 1 << (index % WORD_BITS)
                words = [stored(word) for word in words]
                for handle in ram_handles(dut, build, f, j):
                    for w in range(self.words):
                        got = int(handle.g_flops.memory[w].value)
                        if got != words[w]:
                            mismatches += 1
                            if mismatches < 5:
                                dut._log.error("filter %d segment %d %s word %d: %x != %x", f,
                                               j, handle._path, w, got, words[w])
        assert mismatches == 0, f"{mismatches} RAM words differ from the model"

    def check_clear_times(self):
        """A clear takes one cycle per word plus one per set written meanwhile."""
        for filter_index, start, done, yields in self.finished:
            writes = sum(1 for t in self.set_cycles if start - 1 <= t <= done - 2)
            assert yields == writes, f"clear of {filter_index} at {start}: yields"
            assert done - start == self.words + yields, \
                f"clear of {filter_index} at {start} took {done - start} cycles"


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def random_sets_clears_probes(dut):
    bench = await Bench.start(dut, INIT_LIMIT + CYCLES + 1000)
    build = bench.build
    random = bench.random
    spare = build.filters - 1

    # Every op waits for the reset sweep
    bench.pending = (FILTER_FAMILY, spare, FAMILY_A, None)
    await bench.wait_init()
    dut._log.info("init done %d cycles after reset", bench.cycle + 1)
    assert bench.accepted is not None, "family op not taken when the sweep ended"

    last_set = None

    def same_word_key(key):
        # Keep every segment's word and move the bit inside it
        return [(index & ~(WORD_BITS - 1)) | random.getrandbits(5) for index in key]

    def next_command(bench):
        nonlocal last_set
        if random.random() >= 0.5:
            return None
        clearing = bench.clearing
        draw = random.random()
        if draw < 0.012:
            if clearing is not None and random.random() < 0.5:
                return (FILTER_CLEAR, clearing, FAMILY_A, None)
            return (FILTER_CLEAR, random.randrange(build.filters), FAMILY_A, None)
        if draw < 0.06:
            empty = [f for f in range(build.filters) if not bench.holds[f]]
            if empty:
                return (FILTER_FAMILY, random.choice(empty), random.getrandbits(1), None)
        targets = [f for f in range(build.filters) if f != clearing]
        if last_set is not None and last_set[0] != clearing:
            if draw < 0.5:
                command = bench.set_command(last_set[0], same_word_key(last_set[1]))
                last_set = command[1], command[3]
                return command
            if draw < 0.55:
                return bench.set_command(last_set[0], list(last_set[1]))
        command = bench.set_command(random.choice(targets))
        last_set = command[1], command[3]
        return command

    for _ in range(CYCLES):
        await bench.step(next_command)
    await bench.drain()

    counts = bench.counts
    dut._log.info("latency %d cycles, %s", next(iter(bench.latencies)), dict(counts))
    assert counts["hits"] > 1000 and counts["misses"] > 1000
    assert counts["clears done"] >= 5 and counts["sets during clear"] > 100
    assert counts["repeat clears"] > 0 and counts["family changes"] > 0
    bench.check_clear_times()
    bench.check_rams()
    assert simulator_errors() == 0, "assertions failed"


@cocotb.test()
async def background_clear(dut):
    """Clears run behind sets to other filters and leave their filter empty."""
    bench = await Bench.start(dut, INIT_LIMIT + 4000)
    build = bench.build
    random = bench.random
    spare = build.filters - 1
    first = 1
    second = 2
    others = [f for f in range(build.filters) if f not in (first, second)]

    # The spare takes family B, then every filter gets bits
    await bench.wait_init()
    assert not any(bench.holds) and not any(bench.family)
    await bench.issue((FILTER_FAMILY, spare, FAMILY_B, None))
    for f in range(build.filters):
        for _ in range(6):
            await bench.issue(bench.set_command(f))
    await bench.idle(4)
    assert all(bench.holds)

    # Clear one filter with back-to-back sets to the others, some in one word
    start = await bench.issue((FILTER_CLEAR, first, FAMILY_A, None))
    for index in range(12):
        f = others[index % len(others)]
        key = bench.random_key()
        await bench.issue(bench.set_command(f, key))
        moved = [(value & ~(WORD_BITS - 1)) | random.getrandbits(5) for value in key]
        await bench.issue(bench.set_command(f, moved))
    assert bench.clearing == first

    # A repeat clear is taken at once and does not restart the sweep, which
    # the end time of the clear below shows
    await bench.issue((FILTER_CLEAR, first, FAMILY_A, None))
    assert bench.clearing == first and bench.counts["repeat clears"] == 1

    # A clear of another filter waits for the running clear to end
    held_from = bench.cycle + 1
    accepted = await bench.issue((FILTER_CLEAR, second, FAMILY_A, None))
    filter_index, clear_start, done, yields = bench.finished[-1]
    assert (filter_index, clear_start) == (first, start)
    assert accepted == done + 1, f"held clear taken at {accepted}, first clear done at {done}"
    assert accepted - held_from > bench.words // 2
    assert not bench.holds[first] and bench.clearing == second
    dut._log.info("clear of filter %d took %d cycles with %d sets written meanwhile",
                  first, done - start, yields)
    assert yields >= 24

    # The emptied filter takes family B and new bits while the second clear runs
    await bench.issue((FILTER_FAMILY, first, FAMILY_B, None))
    for _ in range(4):
        await bench.issue(bench.set_command(first))
        await bench.issue(bench.set_command(others[0]))
    assert bench.clearing == second
    while bench.sweep is not None:
        await bench.step()
    await bench.idle(4)
    assert bench.holds[first] and not bench.holds[second]

    # Old keys of the second filter, still probed, read empty
    for _ in range(200):
        await bench.step()
    await bench.drain()
    dut._log.info("%s", dict(bench.counts))
    assert bench.counts["cleared keys missed"] > 0
    bench.check_clear_times()
    bench.check_rams()
    assert simulator_errors() == 0, "assertions failed"
