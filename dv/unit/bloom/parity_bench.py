# ============================================================================
# parity_bench.py : cycle bench for the filter parity and scrub tests
# ============================================================================

import collections
import os
import sys

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, os.path.join(os.environ.get("DMSN_ROOT", "."), "dv", "unit", "hash"))

from dmsn_filter_model import HASHES, WORD_BITS, build_of  # noqa: E402
from dmsn_tb import reset, rng, simulator_errors, start_clock, watchdog  # noqa: E402

FILTER_SET = 0
FILTER_CLEAR = 1
PARITY_BIT = 1 << WORD_BITS
LATENCY = 4
INIT_LIMIT = 400

# Counter and cause indexes, and the parity event fields
STEP_BITS = 9
COUNTERS = {"probe": 24, "repairs": 25, "hard": 26, "scrubs": 29}
CAUSE_CORRECTED = 5
CAUSE_HARD = 6
ARRAYS = ["FILTER", "SHADOW", "CACHE_TAG", "CACHE_DATA"]
KINDS = ["ON_USE", "BY_SCRUB", "HARD", "ON_SET"]

Event = collections.namedtuple("Event", "cycle array kind filter segment word")


def parity(value):
    return bin(value).count("1") & 1


def stored(data):
    return data | (PARITY_BIT if parity(data) else 0)


def pack_write(build, op, filter_index, key):
    value = 0
    for j in range(HASHES):
        value |= key[j] << (j * build.hash_bits)
    base = HASHES * build.hash_bits
    value |= filter_index << (base + 1)
    value |= op << (base + 1 + build.filter_bits)
    return value


def memory_of(ram):
    """Word array of a RAM wrapper, in flops or in its register file."""
    try:
        return ram.g_flops.memory
    except AttributeError:
        return ram.g_macro.g_row[0].g_column[0].g_tall.u_macro.memory


# ============================================================================
# Bench: one step a cycle, driving at the falling edge and sampling after it
# ============================================================================

class Bench:
    def __init__(self, dut, build):
        self.dut = dut
        self.build = build
        self.random = rng()
        self.words = build.segment_bits // WORD_BITS
        self.cycle = 0
        self.pending = None
        self.accepted = []
        self.probes = collections.deque()
        self.entered = collections.deque()
        self.probe_log = []
        self.results = []
        self.actions = []
        self.counts = collections.Counter()
        self.steps = collections.defaultdict(list)
        self.causes = collections.Counter()
        self.events = []
        self.done = []
        self.repairs = []
        self.waiting = 0
        self.watch = None

    @classmethod
    async def start(cls, dut, scrub, limit=20000):
        build = build_of(dut.hash_bloom_window_valid)
        start_clock(dut.clk, dut.rst_n)
        cocotb.start_soon(watchdog(dut.clk, limit))
        dut.hash_bloom_valid.value = 0
        dut.hash_bloom_beat.value = build.with_map(0, list(range(build.classes)))
        dut.hash_bloom_window_valid.value = 0
        dut.hash_bloom_hash.value = 0
        dut.hash_bloom_family.value = 0
        dut.command_bloom_write_valid.value = 0
        dut.command_bloom_write.value = 0
        dut.regs_bloom_scrub_enable.value = int(scrub)
        await reset(dut)
        bench = cls(dut, build)
        for _ in range(INIT_LIMIT):
            await bench.step()
            if int(dut.bloom_init_done.value):
                return bench
        raise AssertionError("bloom_init_done never rose")

    # ------------------------------------------------------------------------
    # Handles
    # ------------------------------------------------------------------------

    def block(self, filter_index, segment):
        return self.dut.g_filter[filter_index].g_segment[segment]

    def copy_ram(self, filter_index, segment, position):
        block = self.block(filter_index, segment)
        return block.g_copy[position // 2].u_copy.g_copy[position % 2].u_copy

    def rams(self, filter_index, segment):
        block = self.block(filter_index, segment)
        handles = [("shadow A", block.u_shadow_a), ("shadow B", block.u_shadow_b)]
        for position in range(self.build.beat_bytes):
            handles.append((f"copy port {position}",
                            self.copy_ram(filter_index, segment, position)))
        return handles

    def read_word(self, ram, word):
        return int(memory_of(ram)[word].value) & ((PARITY_BIT << 1) - 1)

    def flip(self, ram, word, bit):
        """Flip one stored bit at the next falling edge."""
        def action():
            memory = memory_of(ram)[word]
            memory.value = int(memory.value) ^ (1 << bit)
        self.actions.append(action)

    def check_word(self, filter_index, segment, word, want):
        for name, ram in self.rams(filter_index, segment):
            got = self.read_word(ram, word)
            assert got == want, (f"filter {filter_index} segment {segment} word {word} {name}: "
                                 f"{got:09x}, expected {want:09x}")

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    async def step(self):
        dut = self.dut
        build = self.build
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        for action in self.actions:
            action()
        self.actions = []

        if self.pending is not None:
            op, filter_index, key = self.pending
            dut.command_bloom_write_valid.value = 1
            dut.command_bloom_write.value = pack_write(build, op, filter_index, key)
        else:
            dut.command_bloom_write_valid.value = 0

        if self.probes:
            lookups = self.probes.popleft()
            hashes = [[[0] * HASHES for _ in range(build.classes)]
                      for _ in range(build.beat_bytes)]
            window_valid = 0
            for position, index, key in lookups:
                hashes[position][index] = list(key)
                window_valid |= 1 << (position * build.classes + index)
            dut.hash_bloom_valid.value = 1
            dut.hash_bloom_window_valid.value = window_valid
            dut.hash_bloom_hash.value = build.pack_hashes(hashes)
            self.entered.append((cycle, lookups))
            self.probe_log.append((cycle, lookups))
        else:
            dut.hash_bloom_valid.value = 0

        await ReadOnly()
        if self.pending is not None and int(dut.bloom_command_write_ready.value):
            self.accepted.append((cycle, self.pending))
            self.pending = None
        if int(dut.repair_valid.value) and int(dut.repair_ready.value):
            self.repairs.append((cycle, int(dut.repair_filter.value)))
        if int(dut.u_scrub.deferred.value):
            self.waiting += 1

        counts = int(dut.bloom_counts.value)
        for name, index in COUNTERS.items():
            step = counts >> (index * STEP_BITS) & ((1 << STEP_BITS) - 1)
            if step:
                self.counts[name] += step
                self.steps[name].append((cycle, step))
        causes = int(dut.bloom_causes.value)
        self.causes["corrected"] += causes >> CAUSE_CORRECTED & 1
        self.causes["hard"] += causes >> CAUSE_HARD & 1
        event = int(dut.bloom_regs_parity_event.value)
        if event >> 20 & 1:
            location = event & 0xFFFF
            self.events.append(Event(cycle, ARRAYS[event >> 18 & 3], KINDS[event >> 16 & 3],
                                     location >> 10 & 0xF, location >> 7 & 7, location & 0x7F))
        if int(dut.bloom_command_set_done.value):
            self.done.append((cycle, int(dut.bloom_command_set_failed.value)))
        if int(dut.bloom_collector_valid.value):
            entered, lookups = self.entered.popleft()
            assert cycle - entered == LATENCY, f"result of {entered} at {cycle}"
            hit = int(dut.bloom_collector_hit.value)
            self.results.append((entered, [hit >> (p * build.classes + c) & 1
                                           for p, c, _ in lookups]))
        if self.watch is not None:
            self.watch(self)

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def issue(self, command, limit=400):
        self.pending = command
        for _ in range(limit):
            await self.step()
            if self.pending is None:
                return self.accepted[-1][0]
        raise AssertionError(f"{command} never accepted")

    async def until(self, condition, limit, what):
        for _ in range(limit):
            await self.step()
            if condition():
                return self.cycle
        raise AssertionError(f"{what} not seen within {limit} cycles")

    # ------------------------------------------------------------------------
    # Keys
    # ------------------------------------------------------------------------

    def random_key(self):
        return [self.random.getrandbits(self.build.hash_bits) for _ in range(HASHES)]

    def moved(self, key, segment, avoid):
        """The key with one segment's bit moved inside its word, off the bits avoided."""
        base = key[segment] & ~(WORD_BITS - 1)
        choices = [base | bit for bit in range(WORD_BITS) if base | bit not in avoid]
        changed = list(key)
        changed[segment] = self.random.choice(choices)
        return changed

    def word_of(self, index):
        return index // WORD_BITS

    async def set_key(self, filter_index, key):
        """One set, returned once it has landed."""
        accepted = await self.issue((FILTER_SET, filter_index, key))
        await self.idle(3)
        return accepted

    def settled_word(self, keys, segment, word):
        data = 0
        for key in keys:
            if self.word_of(key[segment]) == word:
                data |= 1 << (key[segment] % WORD_BITS)
        return stored(data)

    def finish(self):
        errors = simulator_errors()
        assert errors == 0, f"{errors} assertion failures"


def events_of(bench, kind):
    return [event for event in bench.events if event.kind == kind]
