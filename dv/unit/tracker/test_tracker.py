# ============================================================================
# test_tracker.py : tracker against a Python cache, comparator and release
# ============================================================================

import collections
import dataclasses

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import Layout, reset, rng, start_clock, watchdog

# ----------------------------------------------------------------------------
# Small build figures and port layouts
# ----------------------------------------------------------------------------

SLOTS = 16
BUCKETS = 4096
EXTENSION_ROWS = 1024
ROWS = BUCKETS + EXTENSION_ROWS
ROW_BITS = 13
ENTRIES = 32
ENTRY_BITS = 5
TAG_BITS = 7
REORDER_ENTRIES = 128
REORDER_BITS = 7
REPORT_CAP = 16
DRAIN_LATENCY = 1
COUNT_STEP_BITS = 9
COUNT_BUCKET_HITS = 5
COUNT_RECORDS_FETCHED = 6
COUNT_SCAN_ERRORS = 14
CAUSE_SCAN_ERROR = 0


CANDIDATE = Layout([("mark", 1), ("last", 1), ("tag", TAG_BITS), ("end_pos", 14),
                    ("class_index", 3), ("bucket", 12), ("fp_folded", 10), ("fp_exact", 10),
                    ("slot", REORDER_BITS)])
SLOT = Layout([("valid", 1), ("nocase", 1), ("fp", 10), ("record", 16)])
REQUEST_ROW_BITS = 1 + ROW_BITS + SLOTS * SLOT.width
REQUEST = Layout([("write", 1), ("row", ROW_BITS), ("data", REQUEST_ROW_BITS)])
LOOKUP = Layout([("entry", ENTRY_BITS), ("tag", TAG_BITS), ("end_pos", 14),
                 ("class_index", 3), ("record", 16)])
RESULT = Layout([("valid", 1), ("entry", ENTRY_BITS), ("match", 1), ("error", 1), ("sig", 16)])
WRITE = Layout([("slot", REORDER_BITS), ("mark", 1), ("last", 1), ("tag", TAG_BITS),
                ("end_pos", 14),
                ("scan_error", 1), ("match_count", 5), ("sig1", 16), ("sig0", 16),
                ("entry", ENTRY_BITS)])


# ----------------------------------------------------------------------------
# Bucket table model
# ----------------------------------------------------------------------------

@dataclasses.dataclass
class Slot:
    valid: bool = False
    nocase: bool = False
    fp: int = 0
    record: int = 0


@dataclasses.dataclass
class Row:
    slots: list = dataclasses.field(default_factory=lambda: [Slot() for _ in range(SLOTS)])
    next_valid: bool = False
    next: int = 0

    def pack(self):
        word = (int(self.next_valid) << (ROW_BITS + SLOTS * SLOT.width)) | (
            (self.next & ((1 << ROW_BITS) - 1)) << (SLOTS * SLOT.width))
        for index, slot in enumerate(self.slots):
            word |= SLOT.pack(valid=int(slot.valid), nocase=int(slot.nocase), fp=slot.fp,
                              record=slot.record) << (index * SLOT.width)
        return word

    def copy(self):
        return Row([dataclasses.replace(slot) for slot in self.slots], self.next_valid,
                   self.next)


def walk(rows, candidate, limit):
    """Agreeing records of a candidate's walk and whether its chain was too long."""
    agreeing = []
    row = candidate["bucket"]
    depth = 0
    too_long = False
    while True:
        current = rows.get(row, Row())
        for slot in current.slots:
            wanted = candidate["fp_folded"] if slot.nocase else candidate["fp_exact"]
            if slot.valid and slot.fp == wanted:
                agreeing.append(slot.record)
        if not current.next_valid:
            break
        if depth >= limit:
            too_long = True
            break
        row = current.next
        depth += 1
    return agreeing, too_long


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

@dataclasses.dataclass
class Candidate:
    fields: dict
    accepted: int = -1
    versions: list = dataclasses.field(default_factory=list)
    lookups: list = dataclasses.field(default_factory=list)
    outcomes: list = dataclasses.field(default_factory=list)
    entry: int = -1
    written: bool = False
    drained: list = None
    lookup_cycle: int = -1
    result_cycle: int = -1
    write_cycle: int = -1


class Bench:
    def __init__(self, dut, random, limit=4):
        self.dut = dut
        self.random = random
        self.limit = limit
        self.rows = {}
        self.records = {}
        self.cycle = 0

        # Collector side
        self.items = collections.deque()
        self.offered = None
        self.slot_busy = [False] * REORDER_ENTRIES
        self.next_slot = 0
        self.by_slot = {}
        self.by_key = {}
        self.accepted = 0

        # Command side
        self.commands = collections.deque()
        self.command_offered = None
        self.command_reads = collections.deque()
        self.row_versions = collections.defaultdict(list)

        # Cache and comparator side
        self.ready_rate = 1.0
        self.hit_delay = (3, 8)
        self.miss_delay = (40, 300)
        self.miss_rate = 0.3
        self.pending = []
        self.lookups = 0
        self.pair_results = 0.5

        # Release side
        self.drains = collections.deque()
        self.drain_waits = collections.deque([None] * DRAIN_LATENCY)
        self.draining = {}
        self.writes = 0
        self.ends_sent = 0
        self.ends_written = 0
        self.last_candidates = 0
        self.retired = []

        # Totals
        self.expected_hits = 0
        self.expected_errors = 0
        self.counted = collections.Counter()
        self.causes = 0
        self.raced = 0

    # ------------------------------------------------------------ stimulus
    def idle(self):
        dut = self.dut
        dut.regs_tracker_chain_limit.value = self.limit
        dut.collector_tracker_valid.value = 0
        dut.collector_tracker_candidate.value = 0
        dut.command_tracker_valid.value = 0
        dut.command_tracker_request.value = 0
        dut.cache_tracker_ready.value = 0
        dut.compare_tracker_result.value = 0
        dut.release_tracker_drain_valid.value = 0
        dut.release_tracker_drain_entry.value = 0
        dut.release_tracker_drain_pair.value = 0
        dut.release_tracker_free_valid.value = 0
        dut.release_tracker_free_entry.value = 0

    def candidate(self, bucket, fp_folded, fp_exact, class_index=0, last=0):
        self.items.append(dict(mark=0, last=last, bucket=bucket, fp_folded=fp_folded,
                               fp_exact=fp_exact, class_index=class_index))
        self.ends_sent += last

    def mark(self):
        self.items.append(dict(mark=1, last=1, bucket=0, fp_folded=0, fp_exact=0,
                               class_index=0))
        self.ends_sent += 1

    def write_row(self, row, content):
        self.commands.append((1, row, content.copy()))

    def read_row(self, row):
        self.commands.append((0, row, None))

    def record(self, index, kind, sig):
        self.records[index] = (kind, sig)

    # ------------------------------------------------------------ one cycle
    async def step(self):
        dut = self.dut
        random = self.random
        await RisingEdge(dut.clk)
        dut.regs_tracker_chain_limit.value = self.limit

        # Collector: hold an offered item until taken
        if self.offered is None and self.items and not self.slot_busy[self.next_slot]:
            fields = self.items.popleft()
            serial = self.accepted
            fields["slot"] = self.next_slot
            fields["tag"] = (serial // 32) % (1 << TAG_BITS)
            fields["end_pos"] = serial % (1 << 14)
            self.offered = fields
            self.next_slot = (self.next_slot + 1) % REORDER_ENTRIES
            self.slot_busy[fields["slot"]] = True
        dut.collector_tracker_valid.value = int(self.offered is not None)
        if self.offered is not None:
            dut.collector_tracker_candidate.value = CANDIDATE.pack(**self.offered)

        # Command engine
        if self.command_offered is None and self.commands:
            self.command_offered = self.commands.popleft()
        dut.command_tracker_valid.value = int(self.command_offered is not None)
        if self.command_offered is not None:
            write, row, content = self.command_offered
            dut.command_tracker_request.value = REQUEST.pack(
                write=write, row=row, data=content.pack() if content else 0)

        # Cache: ready, and results that fall due
        dut.cache_tracker_ready.value = int(random.random() < self.ready_rate)
        due = [item for item in self.pending if item[0] <= self.cycle]
        lanes = []
        if due:
            first = min(due, key=lambda item: item[0])
            lanes.append(first)
            partners = [item for item in due if item is not first
                        and (item[1] is first[1] or random.random() < self.pair_results)]
            if partners:
                lanes.append(partners[0])
        word = 0
        for lane, (_, candidate, record) in enumerate(lanes):
            self.pending.remove(lanes[lane])
            kind, sig = self.records.get(record, ("nomatch", 0))
            candidate.outcomes.append((kind, sig))
            candidate.result_cycle = self.cycle
            word |= RESULT.pack(valid=1, entry=candidate.entry, match=int(kind == "match"),
                                error=int(kind == "error"), sig=sig) << (lane * RESULT.width)
        dut.compare_tracker_result.value = word

        # Release: drain pairs of entries holding more than two matches, then free
        dut.release_tracker_drain_valid.value = 0
        dut.release_tracker_free_valid.value = 0
        drain_now = None
        if self.drains and random.random() < 0.7:
            entry, pair, last = self.drains.popleft()
            if pair is None:
                dut.release_tracker_free_valid.value = 1
                dut.release_tracker_free_entry.value = entry
            else:
                dut.release_tracker_drain_valid.value = 1
                dut.release_tracker_drain_entry.value = entry
                dut.release_tracker_drain_pair.value = pair
                drain_now = (entry, pair)

        await ReadOnly()
        self.sample(drain_now)
        self.cycle += 1

    def sample(self, drain_now):
        dut = self.dut

        # Drain answers fall due a fixed number of cycles after the request
        answered = self.drain_waits.popleft()
        self.drain_waits.append(drain_now)
        if answered is not None:
            entry, pair = answered
            signatures = int(dut.tracker_release_drain_sig.value)
            words = self.draining[entry].drained
            words[2 * pair:2 * pair + 2] = [signatures & 0xFFFF, signatures >> 16]

        # Collector handshake
        if self.offered is not None and int(dut.tracker_collector_ready.value):
            candidate = Candidate(dict(self.offered), accepted=self.cycle)
            candidate.versions = [dict(self.rows)]
            self.by_slot[self.offered["slot"]] = candidate
            if not self.offered["mark"]:
                key = (self.offered["tag"], self.offered["end_pos"], self.offered["class_index"])
                self.by_key[key] = candidate
            self.offered = None
            self.accepted += 1

        # Command handshake and read data
        if self.command_reads:
            expected = self.command_reads.popleft()
            assert int(dut.tracker_command_read_valid.value), f"cycle {self.cycle}: read data"
            got = int(dut.tracker_command_read_data.value)
            assert got == expected.pack(), f"cycle {self.cycle}: row read back differs"
        else:
            assert not int(dut.tracker_command_read_valid.value), f"cycle {self.cycle}: stray read"
        if self.command_offered is not None and int(dut.tracker_command_ready.value):
            write, row, content = self.command_offered
            if write:
                self.rows[row] = content
                for candidate in self.by_slot.values():
                    if not candidate.written:
                        candidate.versions.append(dict(self.rows))
            else:
                self.command_reads.append(self.rows.get(row, Row()).copy())
            self.command_offered = None

        # Lookups taken by the cache
        valid = int(dut.tracker_cache_valid.value)
        if valid and int(dut.cache_tracker_ready.value):
            assert valid in (1, 3), f"cycle {self.cycle}: lane 1 without lane 0"
            lookups = int(dut.tracker_cache_lookup.value)
            for lane in range(2):
                if not (valid >> lane) & 1:
                    continue
                lookup = LOOKUP.unpack(lookups >> (lane * LOOKUP.width))
                key = (lookup["tag"], lookup["end_pos"], lookup["class_index"])
                candidate = self.by_key.get(key)
                assert candidate is not None and not candidate.written, \
                    f"cycle {self.cycle}: lookup for no waiting candidate {key}"
                if candidate.entry < 0:
                    candidate.entry = lookup["entry"]
                assert candidate.entry == lookup["entry"], f"cycle {self.cycle}: entry changed"
                candidate.lookups.append(lookup["record"])
                candidate.lookup_cycle = self.cycle
                if self.random.random() < self.miss_rate:
                    delay = self.random.randint(*self.miss_delay)
                else:
                    delay = self.random.randint(*self.hit_delay)
                self.pending.append((self.cycle + delay, candidate, lookup["record"]))
                self.lookups += 1

        # Reorder writes
        if int(dut.tracker_release_valid.value):
            self.check_write(WRITE.unpack(int(dut.tracker_release_write.value)))

        # Counters
        counts = int(dut.tracker_counts.value)
        for name, index in (("hits", COUNT_BUCKET_HITS), ("fetched", COUNT_RECORDS_FETCHED),
                            ("errors", COUNT_SCAN_ERRORS)):
            self.counted[name] += (counts >> (index * COUNT_STEP_BITS)) & ((1 << COUNT_STEP_BITS) - 1)
        self.causes += (int(dut.tracker_causes.value) >> CAUSE_SCAN_ERROR) & 1

    def check_write(self, write):
        slot = write["slot"]
        candidate = self.by_slot.get(slot)
        where = f"cycle {self.cycle} slot {slot}"
        assert candidate is not None and not candidate.written, f"{where}: no item waits"
        fields = candidate.fields
        candidate.written = True
        candidate.write_cycle = self.cycle
        self.writes += 1
        assert write["mark"] == fields["mark"], f"{where}: mark"
        assert write["last"] == fields["last"], f"{where}: last"
        assert write["tag"] == fields["tag"], f"{where}: tag"
        self.ends_written += write["last"]
        if write["last"] and not write["mark"]:
            self.last_candidates += 1
        if fields["mark"]:
            self.release_slot(slot)
            return
        assert write["end_pos"] == fields["end_pos"], f"{where}: end position"

        # The walk as seen by some table version during the candidate's life
        walks = [walk(version, fields, self.limit) for version in candidate.versions]
        looked = sorted(candidate.lookups)
        choices = [(agreeing, too_long) for agreeing, too_long in walks
                   if sorted(agreeing) == looked]
        assert choices, f"{where}: lookups {looked} match no walk {walks}"
        agreeing, too_long = choices[0]
        if len(candidate.versions) > 1:
            self.raced += 1
        assert len(candidate.outcomes) == len(candidate.lookups), \
            f"{where}: written before all results"
        matches = [sig for kind, sig in candidate.outcomes if kind == "match"]
        error = too_long or any(kind == "error" for kind, _ in candidate.outcomes)
        count = len(matches) if len(matches) <= REPORT_CAP else REPORT_CAP + 1
        assert write["scan_error"] == int(error), f"{where}: scan error {write['scan_error']}"
        assert write["match_count"] == count, f"{where}: count {write['match_count']} not {count}"
        listed = [write["sig0"], write["sig1"]][:min(count, 2)]
        if agreeing:
            self.expected_hits += 1
        if error:
            self.expected_errors += 1
        if count > 2:
            stored = min(count, REPORT_CAP)
            pairs = list(range((stored + 1) // 2))
            self.random.shuffle(pairs)
            candidate.drained = [None] * REPORT_CAP
            self.draining[write["entry"]] = candidate
            for pair in pairs:
                self.drains.append((write["entry"], pair, False))
            self.drains.append((write["entry"], None, True))
            self.retired.append((candidate, write["entry"], listed, matches, stored, pairs))
        else:
            assert collections.Counter(listed) == collections.Counter(matches), \
                f"{where}: signatures {listed} not {matches}"
        self.release_slot(slot)

    def release_slot(self, slot):
        self.slot_busy[slot] = False

    def check_drains(self):
        """Drained pairs, put back in order, hold the matches."""
        for candidate, entry, listed, matches, stored, pairs in self.retired:
            words = candidate.drained
            assert words[0:2] == listed, f"slot {candidate.fields['slot']}: pair 0 differs"
            got = words[:stored]
            leftover = collections.Counter(matches)
            leftover.subtract(collections.Counter(got))
            assert min(leftover.values(), default=0) >= 0, \
                f"slot {candidate.fields['slot']}: drained {got} not within {matches}"
            if len(matches) <= REPORT_CAP:
                assert collections.Counter(got) == collections.Counter(matches), \
                    f"slot {candidate.fields['slot']}: drained {got} not {matches}"

    async def run(self, cycles_max):
        while self.cycle < cycles_max:
            await self.step()
            if (not self.items and self.offered is None and not self.commands
                    and self.command_offered is None and not self.pending
                    and not self.drains and not any(self.drain_waits)
                    and all(candidate.written for candidate in self.by_slot.values())):
                break
        for _ in range(4):
            await self.step()
        open_items = [slot for slot, candidate in self.by_slot.items() if not candidate.written]
        assert not open_items, f"slots never written: {open_items[:8]}"
        assert self.ends_written == self.ends_sent, \
            f"{self.ends_written} packet ends written, {self.ends_sent} sent"
        assert self.counted["fetched"] == self.lookups, "RECORDS_FETCHED"
        assert self.counted["hits"] == self.expected_hits, \
            f"BUCKET_HITS {self.counted['hits']} not {self.expected_hits}"
        assert self.counted["errors"] == self.expected_errors, "SCAN_ERRORS"
        assert self.causes == self.expected_errors, "SCAN_ERROR cause"


async def start(dut, random, limit=4, budget=200000):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, budget))
    bench = Bench(dut, random, limit)
    bench.idle()
    await reset(dut)
    for _ in range(ROWS + 4):
        await RisingEdge(dut.clk)
        if int(dut.tracker_init_done.value):
            break
    assert int(dut.tracker_init_done.value), "initialization sweep did not finish"
    return bench


# ----------------------------------------------------------------------------
# Table content
# ----------------------------------------------------------------------------

def fill_row(random, fps, records, count, nocase_rate=0.5):
    row = Row()
    places = random.sample(range(SLOTS), count)
    for place in places:
        record = random.choice(records)
        row.slots[place] = Slot(True, random.random() < nocase_rate, random.choice(fps), record)
    return row


def random_table(bench, random, buckets, fps, records, chains):
    """Home rows of several fullness levels, some with extension chains."""
    extension = BUCKETS
    for bucket in buckets:
        home = fill_row(random, fps, records, random.choice([0, 1, 2, 4, 16, 16]))
        length = random.choice(chains)
        rows = [home] + [fill_row(random, fps, records, random.choice([0, 1, 3, 16]))
                         for _ in range(length)]
        numbers = [bucket] + list(range(extension, extension + length))
        extension += length
        for index, row in enumerate(rows[:-1]):
            row.next_valid = True
            row.next = numbers[index + 1]
        for number, row in zip(numbers, rows):
            bench.write_row(number, row)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def no_agreeing_slot_rate(dut):
    """Candidates with no agreeing slot go through at one per cycle."""
    random = rng(1)
    bench = await start(dut, random)
    for bucket in range(8):
        row = fill_row(random, [5, 6], [1, 2], 16)
        bench.write_row(bucket, row)
    await bench.run(100)
    first = bench.cycle
    for serial in range(2000):
        bench.candidate(serial % 16, 100 + serial % 7, 200 + serial % 5,
                        last=int(serial % 100 == 24))
        if serial % 50 == 49:
            bench.mark()
    await bench.run(20000)
    cycles = bench.cycle - first
    dut._log.info("2040 items in %d cycles", cycles)
    assert cycles < 2040 * 1.03 + 40, f"took {cycles} cycles"


@cocotb.test()
async def two_records_rate(dut):
    """Two agreeing records per candidate, all hits: at least one retired per cycle."""
    random = rng(2)
    bench = await start(dut, random)
    bench.miss_rate = 0.0
    bench.hit_delay = (6, 6)
    bench.pair_results = 0.0
    for bucket in range(16):
        row = Row()
        row.slots[3] = Slot(True, True, 9, 1000 + bucket)
        row.slots[11] = Slot(True, False, 10, 2000 + bucket)
        bench.write_row(bucket, row)
        bench.record(1000 + bucket, "match", 7000 + bucket)
        bench.record(2000 + bucket, "nomatch", 0)
    await bench.run(100)
    first = bench.cycle
    for serial in range(2000):
        bench.candidate(serial % 16, 9, 10)
    writes = bench.writes
    await bench.run(20000)
    cycles = bench.cycle - first
    dut._log.info("2000 candidates in %d cycles", cycles)
    assert bench.writes - writes == 2000
    assert cycles < 2000 * 1.03 + 60, f"took {cycles} cycles"


@cocotb.test()
async def chains_and_limit(dut):
    """Extension chains of 0 to 6 rows under chain limits 0 to 5."""
    random = rng(3)
    bench = await start(dut, random, limit=2)
    records = list(range(100, 140))
    for index in records:
        bench.record(index, "match" if index % 3 else "nomatch", index * 7)
    random_table(bench, random, range(40), [1, 2], records, [0, 1, 2, 3, 4, 6])
    await bench.run(2000)
    for limit in [0, 1, 2, 4, 5]:
        bench.limit = limit
        for _ in range(300):
            bench.candidate(random.randrange(40), random.choice([1, 2]), random.choice([1, 2]))
        errors = bench.expected_errors
        await bench.run(200000)
        dut._log.info("chain limit %d: %d chain errors", limit, bench.expected_errors - errors)
        if limit < 6:
            assert bench.expected_errors > errors, "no chain reached the limit"


@cocotb.test()
async def random_walks(dut):
    """Full buckets, chains, errors, drains, packet ends and slow lookups out of order."""
    random = rng(4)
    bench = await start(dut, random, limit=4, budget=400000)
    bench.ready_rate = 0.8
    records = list(range(300, 420))
    for index in records:
        kind = random.choice(["match"] * 5 + ["nomatch"] * 4 + ["error"])
        bench.record(index, kind, random.getrandbits(16))
    random_table(bench, random, range(200), [3, 4, 5], records, [0, 0, 0, 1, 2, 5, 6])
    await bench.run(5000)
    for serial in range(6000):
        end = random.random()
        bench.candidate(random.randrange(220), random.choice([3, 4, 5, 6]),
                        random.choice([3, 4, 5, 6]), random.randrange(8), last=int(end < 0.1))
        if 0.1 <= end < 0.15:
            bench.mark()
    await bench.run(350000)
    bench.check_drains()
    dut._log.info("%d writes, %d lookups, %d drained entries, %d last candidates", bench.writes,
                  bench.lookups, len(bench.retired), bench.last_candidates)
    assert len(bench.retired) > 50
    assert len([item for item in bench.retired if item[0].fields["last"]]) > 5


@cocotb.test()
async def many_matches(dut):
    """Full rows of matching records: counts saturate and every stored ID drains."""
    random = rng(5)
    bench = await start(dut, random, limit=4)
    for index in range(500, 600):
        bench.record(index, "match", 0x8000 | index)
    extension = BUCKETS
    for bucket in range(8):
        rows = [Row() for _ in range(bucket % 3 + 1)]
        for number, row in enumerate(rows):
            for place in range(SLOTS):
                row.slots[place] = Slot(True, False, 21, 500 + (bucket * 7 + place) % 100)
            if number + 1 < len(rows):
                row.next_valid = True
                row.next = extension + number
        bench.write_row(bucket, rows[0])
        for number, row in enumerate(rows[1:]):
            bench.write_row(extension + number, row)
        extension += len(rows) - 1
    await bench.run(200)
    for serial in range(400):
        bench.candidate(serial % 8, 0, 21, last=int(serial % 5 == 4))
    await bench.run(200000)
    bench.check_drains()
    assert len(bench.retired) == 400


@cocotb.test()
async def entries_exhausted(dut):
    """Slow lookups use up every entry, and the collector waits."""
    random = rng(6)
    bench = await start(dut, random, limit=4)
    bench.miss_rate = 1.0
    bench.miss_delay = (200, 400)
    for bucket in range(4):
        row = Row()
        row.slots[0] = Slot(True, False, 1, 700 + bucket)
        bench.write_row(bucket, row)
        bench.record(700 + bucket, "match", bucket)
    await bench.run(100)
    for serial in range(300):
        bench.candidate(serial % 4, 0, 1)
    stalled = 0
    while bench.items or bench.offered is not None:
        await bench.step()
        if bench.offered is not None and not int(dut.tracker_collector_ready.value):
            stalled += 1
    await bench.run(200000)
    assert stalled > 1000, f"collector stalled only {stalled} cycles"


@cocotb.test()
async def command_race(dut):
    """Whole-row writes race lookups of the same rows, and reads return whole rows."""
    random = rng(7)
    bench = await start(dut, random, limit=4)
    records = list(range(800, 840))
    for index in records:
        bench.record(index, random.choice(["match", "nomatch"]), index)
    for bucket in range(4):
        bench.write_row(bucket, fill_row(random, [1, 2], records, 8))
    await bench.run(200)
    for round_index in range(400):
        bench.candidate(random.randrange(4), random.choice([1, 2]), random.choice([1, 2]))
        if random.random() < 0.3:
            bucket = random.randrange(4)
            bench.write_row(bucket, fill_row(random, [1, 2], records, random.randrange(17)))
            bench.read_row(bucket)
        for _ in range(random.randrange(3)):
            await bench.step()
    await bench.run(200000)
    dut._log.info("%d candidates had a row written while in flight", bench.raced)
    assert bench.raced > 0


@cocotb.test()
async def table_backdoor(dut):
    """Rows loaded through the RAM backdoor read back through the command port."""
    random = rng(8)
    bench = await start(dut, random, limit=4)
    memory = dut.u_bucket_table.g_flops.memory
    for row_number in [0, 17, BUCKETS - 1, BUCKETS, ROWS - 1]:
        row = fill_row(random, [1, 2, 3], list(range(1000, 1100)), random.randrange(17))
        row.next_valid = random.random() < 0.5
        row.next = random.randrange(BUCKETS, ROWS)
        memory[row_number].value = row.pack()
        bench.rows[row_number] = row
        bench.read_row(row_number)
    await bench.run(500)


@cocotb.test()
async def latency(dut):
    """Cycles from acceptance to lookup and write, and from result to write."""
    random = rng(9)
    bench = await start(dut, random, limit=4)
    bench.miss_rate = 0.0
    bench.hit_delay = (0, 0)
    row = Row()
    row.slots[5] = Slot(True, False, 1, 900)
    bench.write_row(0, row)
    bench.record(900, "match", 77)
    await bench.run(100)
    bench.candidate(0, 0, 1)
    bench.candidate(1, 0, 1)
    await bench.run(200)
    found, resolved = [bench.by_slot[slot] for slot in sorted(bench.by_slot)][-2:]
    to_lookup = found.lookup_cycle - found.accepted
    to_write = found.write_cycle - found.result_cycle
    direct = resolved.write_cycle - resolved.accepted
    dut._log.info("accept to lookup %d, result to write %d, accept to write without lookup %d",
                  to_lookup, to_write, direct)
    assert (to_lookup, to_write, direct) == (3, 3, 3)
