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
from dmsn_tb import reset, rng, start_clock, watchdog  # noqa: E402

FILTER_SET = 0
FILTER_CLEAR = 1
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


def pack_write(build, op, filter_index, key):
    value = 0
    for j in range(HASHES):
        value |= key[j] << (j * build.hash_bits)
    value |= filter_index << (HASHES * build.hash_bits)
    value |= op << (HASHES * build.hash_bits + build.filter_bits)
    return value


def ram_handles(dut, build, filter_index, segment):
    """Shadow and every read copy of one segment."""
    block = dut.g_filter[filter_index].g_segment[segment]
    handles = [block.u_shadow]
    for copy in range(build.beat_bytes // 2):
        for port in range(2):
            handles.append(block.g_copy[copy].u_copy.g_copy[port].u_copy)
    return handles


@cocotb.test()
async def random_sets_clears_probes(dut):
    build = build_of(dut.hash_bloom_window_valid)
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, INIT_LIMIT + CYCLES + 500))
    dut.hash_bloom_valid.value = 0
    dut.hash_bloom_beat.value = 0
    dut.hash_bloom_window_valid.value = 0
    dut.hash_bloom_hash.value = 0
    dut.command_bloom_write_valid.value = 0
    dut.command_bloom_write.value = 0
    await reset(dut)

    random = rng()
    model = FilterModel(build)
    beat_width = len(dut.hash_bloom_beat)
    mask_width = len(dut.hash_bloom_window_valid)

    # Initialization sweep
    for cycle in range(INIT_LIMIT):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.bloom_init_done.value):
            break
        assert not int(dut.bloom_command_write_ready.value), "write ready during the sweep"
    else:
        raise AssertionError("bloom_init_done never rose")
    dut._log.info("init done %d cycles after reset", cycle + 1)

    keys = collections.defaultdict(list)
    pending = None
    pending_clear = None
    last_set = None
    mapping = list(range(build.classes))
    packet_left = 0
    expected = collections.deque()
    latencies = set()
    counts = collections.Counter()

    def random_key():
        return [random.getrandbits(build.hash_bits) for _ in range(HASHES)]

    def same_word_key(key):
        # Keep every segment's word and move the bit inside it
        return [(index & ~(WORD_BITS - 1)) | random.getrandbits(6) for index in key]

    cycle = -1
    while cycle < CYCLES + 8 or pending is not None or pending_clear is not None or expected:
        cycle += 1
        assert cycle < CYCLES + 400, "writes or probes never finished"
        await FallingEdge(dut.clk)
        ready = int(dut.bloom_command_write_ready.value)
        if pending_clear is not None and ready:
            pending_clear[1] = cycle
            pending_clear = None

        # Command driver: a request stays until accepted
        if pending is None and cycle < CYCLES and random.random() < 0.5:
            draw = random.random()
            if draw < 0.006:
                pending = (FILTER_CLEAR, random.randrange(build.filters), None)
            elif draw < 0.5 and last_set is not None:
                pending = (FILTER_SET, last_set[0], same_word_key(last_set[1]))
            elif draw < 0.55 and last_set is not None:
                pending = (FILTER_SET, last_set[0], list(last_set[1]))
            else:
                pending = (FILTER_SET, random.randrange(build.filters), random_key())
        if pending is not None:
            op, filter_index, key = pending
            dut.command_bloom_write_valid.value = 1
            dut.command_bloom_write.value = pack_write(build, op, filter_index,
                                                       key or [0] * HASHES)
            if ready:
                if op == FILTER_SET:
                    model.set_key(filter_index, key, cycle)
                    keys[filter_index].append(key)
                    last_set = (filter_index, key)
                    counts["sets"] += 1
                else:
                    pending_clear = model.clear(filter_index, cycle)
                    keys[filter_index].clear()
                    last_set = None
                    counts["clears"] += 1
                pending = None
        else:
            dut.command_bloom_write_valid.value = 0

        # Probe driver: maps change at packet boundaries, often every beat
        valid = cycle < CYCLES and random.random() < 0.85
        if valid:
            if packet_left == 0:
                mapping = random.sample(range(build.filters), build.classes)
                packet_left = random.choice([1, 1, 2, 3, 5])
            packet_left -= 1
            beat = build.with_map(random.getrandbits(beat_width), mapping)
            window_valid = random.getrandbits(mask_width) | random.getrandbits(mask_width)
            hashes = []
            for p in range(build.beat_bytes):
                per_class = []
                for c in range(build.classes):
                    known = keys[mapping[c]]
                    if known and random.random() < 0.5:
                        per_class.append(list(random.choice(known[-8:] if random.random() < 0.5
                                                            else known)))
                    else:
                        per_class.append(random_key())
                hashes.append(per_class)
            dut.hash_bloom_valid.value = 1
            dut.hash_bloom_beat.value = beat
            dut.hash_bloom_window_valid.value = window_valid
            dut.hash_bloom_hash.value = build.pack_hashes(hashes)
            expected.append((cycle, beat, window_valid, mapping, hashes))
        else:
            dut.hash_bloom_valid.value = 0

        # Results
        await RisingEdge(dut.clk)
        await ReadOnly()
        if not int(dut.bloom_collector_valid.value):
            continue
        assert expected, f"cycle {cycle}: result without a probe"
        entered, beat, window_valid, probe_map, hashes = expected.popleft()
        latencies.add(cycle - entered + 1)
        assert int(dut.bloom_collector_beat.value) == beat, f"cycle {cycle}: beat"
        hit = int(dut.bloom_collector_hit.value)
        for p in range(build.beat_bytes):
            for c in range(build.classes):
                bit = p * build.classes + c
                got = hit >> bit & 1
                if not window_valid >> bit & 1:
                    assert got == 0, f"probe at {entered}: hit on invalid window {p}/{c}"
                    continue
                want = 1
                for j in range(HASHES):
                    value = model.bit(probe_map[c], j, hashes[p][c][j], entered)
                    if value == 0:
                        want = 0
                        break
                    if value is None:
                        want = None
                if want is None:
                    counts["undecided"] += 1
                    continue
                assert got == want, (f"probe at {entered}: position {p} class {c} "
                                     f"filter {probe_map[c]} hit {got}, expected {want}")
                counts["hits" if want else "misses"] += 1

    await FallingEdge(dut.clk)
    dut.command_bloom_write_valid.value = 0
    dut.hash_bloom_valid.value = 0
    assert not expected, f"{len(expected)} probes never answered"
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    dut._log.info("latency %d cycles, %s", latencies.pop(), dict(counts))
    assert counts["hits"] > 1000 and counts["misses"] > 1000 and counts["clears"] >= 5

    # Every copy and the shadow hold the settled model
    for _ in range(4):
        await RisingEdge(dut.clk)
    await ReadOnly()
    mismatches = 0
    for f in range(build.filters):
        for j in range(HASHES):
            words = [0] * build.words
            for (filter_index, segment, index) in model.sets:
                if filter_index == f and segment == j and model.settled(f, j, index):
                    words[index // WORD_BITS] |= 1 << (index % WORD_BITS)
            for handle in ram_handles(dut, build, f, j):
                for w in range(build.words):
                    got = int(handle.g_flops.memory[w].value)
                    if got != words[w]:
                        mismatches += 1
                        if mismatches < 5:
                            dut._log.error("filter %d segment %d %s word %d: %x != %x", f, j,
                                           handle._path, w, got, words[w])
    assert mismatches == 0, f"{mismatches} RAM words differ from the model"
