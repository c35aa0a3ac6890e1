# ============================================================================
# test_release.py : release unit against a Python reference model
# ============================================================================

import collections
import os

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import reset, rng, simulator_errors, start_clock, watchdog

# Figures from the interface specification and the package
REPORT_CAP = 16
HEADER_BYTES = 16
ENTRY_BYTES = 4
LINE_BYTES = 64
INFO_LATENCY = 1
BEAT_LATENCY = 2
DRAIN_LATENCY = 1
GEN_MASK = (1 << 64) - 1

BUILDS = {
    8: dict(name="small", tags=128, slots=128, entries=32, lines=512),
    32: dict(name="large", tags=512, slots=512, entries=128, lines=1024),
    4: dict(name="layout", tags=16, slots=16, entries=8, lines=32),
}

COUNTER_NAMES = [
    "PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES",
    "BUCKET_HITS", "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES",
    "DRAM_READS", "DRAM_ERRORS", "MATCHES", "REPORT_OVERFLOWS",
    "SEQUENCE_GAPS", "SCAN_ERRORS", "OVERSIZE_PACKETS", "PROTOCOL_FAULTS",
    "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED", "INPUT_STALLS",
]
COUNT_STEP_BITS = 9


def clog2(value):
    return max(1, (value - 1).bit_length())


def pack(fields):
    """Pack (value, width) pairs, first pair most significant."""
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


class Build:
    def __init__(self, dut):
        self.beat_bytes = len(dut.m_axis_tkeep)
        figures = BUILDS[self.beat_bytes]
        self.name = figures["name"]
        self.tags = figures["tags"]
        self.slots = figures["slots"]
        self.entries = figures["entries"]
        self.lines = figures["lines"]
        self.longest = min(3000, (self.lines // 2 - 1) * LINE_BYTES)
        self.tag_bits = clog2(self.tags)
        self.slot_bits = clog2(self.slots)
        self.entry_bits = clog2(self.entries)
        self.line_bits = clog2(self.lines)
        self.beats_per_line = LINE_BYTES // self.beat_bytes
        self.header_beats = -(-HEADER_BYTES // self.beat_bytes)


# ============================================================================
# Stimulus
# ============================================================================


class Item:
    """One reorder slot: a candidate, which may end its packet, or a bare end mark."""

    def __init__(self, packet, mark, end_pos=0, count=0, ids=(), scan_error=0, last=None):
        self.packet = packet
        self.mark = mark
        self.last = mark if last is None else last
        self.end_pos = end_pos
        self.count = count
        self.ids = list(ids)
        self.scan_error = scan_error
        self.slot = None
        self.entry = None
        self.ready_cycle = None
        self.next_pair = 1


class Packet:
    def __init__(self, random, index, length, first_match):
        self.index = index
        self.length = length
        self.payload = bytes(random.getrandbits(8) for _ in range(length))
        self.first_match = first_match
        self.gap = int(random.random() < 0.2)
        self.held = int(random.random() < 0.2)
        self.oversize = int(random.random() < 0.1)
        self.carried = random.randrange(64)
        self.group_mask = random.getrandbits(16)
        self.flow = random.getrandbits(16)
        self.seq = random.getrandbits(32)
        self.stream = random.getrandbits(1)
        self.policed = int(random.random() < 0.3)
        self.items = []
        self.raised = False
        self.tag = None
        self.generation = None
        self.first_line = None
        self.beats_written = 0

    def make_items(self, random, heavy, last_rate=0.5):
        count = 0 if self.length == 0 else random.choice([0, 1, 2, 3, 5, 8] + ([20, 30] if heavy else []))
        ends = sorted(random.randrange(self.length) for _ in range(count))
        for end in ends:
            roll = random.random()
            if roll < 0.45:
                matches = 0
            elif roll < 0.7:
                matches = 1
            elif roll < 0.8:
                matches = 2
            elif roll < 0.95:
                matches = random.randint(3, REPORT_CAP)
            else:
                matches = REPORT_CAP + 1
            kept = min(matches, REPORT_CAP)
            ids = [random.getrandbits(16) for _ in range(kept)]
            error = int(random.random() < 0.04)
            self.items.append(Item(self, False, end, matches, ids, error))
        # A packet whose last beat hits ends on its final candidate
        if self.items and random.random() < last_rate:
            self.items[-1].last = True
        else:
            self.items.append(Item(self, True, 0, 0, [], int(random.random() < 0.02)))

    def expected_report(self):
        matches = [(sig, item.end_pos) for item in self.items for sig in item.ids]
        more = any(item.count > REPORT_CAP for item in self.items)
        cap = 1 if self.first_match else REPORT_CAP
        listed = matches[:cap]
        overflow = int(more or len(matches) > cap)
        scan_error = int(any(item.scan_error for item in self.items))
        word = (len(listed) | overflow << 8 | self.gap << 9 | scan_error << 10
                | self.oversize << 11 | self.held << 12 | self.policed << 13
                | self.length << 16)
        report = word.to_bytes(4, "little") + bytes(4) + self.generation.to_bytes(8, "little")
        for sig, end in listed:
            report += (sig | end << 16).to_bytes(ENTRY_BYTES, "little")
        return report, len(listed), overflow


def expected_beats(build, packet):
    """(data, keep, last, user) for every output beat of a packet."""
    beats = []
    user = packet.flow | packet.seq << 16 | packet.stream << 48 | packet.group_mask << 49
    width = build.beat_bytes
    for start in range(0, packet.length, width):
        chunk = packet.payload[start:start + width]
        eos = int(start + width >= packet.length)
        beats.append((chunk, (1 << len(chunk)) - 1, 0, user | eos << 65))
    report, _, _ = packet.expected_report()
    chunks = [report[start:start + width] for start in range(0, len(report), width)]
    for index, chunk in enumerate(chunks):
        last = int(index == len(chunks) - 1)
        beats.append((chunk, (1 << len(chunk)) - 1, last, user | 1 << 66))
    return beats, len(chunks)


# ============================================================================
# Bench
# ============================================================================


class Bench:
    def __init__(self, dut, build, random, packets, in_rate, ready_rate, long_rate):
        self.dut = dut
        self.build = build
        self.random = random
        self.packets = packets
        self.in_rate = in_rate
        self.ready_rate = ready_rate
        self.long_rate = long_rate
        self.cycle = 0
        self.failures_before = assertion_failures()
        self.mark_delay = None
        self.head_delay = None
        self.credit_cycles = []
        self.start_gap = 0
        self.rate_match = True
        self.ready_after = 0
        self.current_gen = random.getrandbits(40)

        # Ingress and history
        self.next_packet = 0
        self.writing = None
        self.next_start = 0
        self.live = collections.deque()
        self.tag_next = 0
        self.line_next = random.randrange(build.lines)
        self.lines_used = 0
        self.table = {}
        self.store = {}
        self.updates = []
        self.info_pipe = collections.deque([0] * INFO_LATENCY)
        self.read_pipe = collections.deque([None] * BEAT_LATENCY)

        # Collector and tracker
        self.to_collect = collections.deque()
        self.allocated = 0
        self.credits_back = 0
        self.pending = []
        self.written_slots = set()
        self.free_entries = list(range(build.entries))
        self.entry_items = {}
        self.drain_pipe = collections.deque([None] * DRAIN_LATENCY)

        # Output
        self.expected = collections.deque()
        self.sent_reports = collections.deque()
        self.reports_done = 0
        self.frees = 0
        self.expected_settles = collections.deque()
        self.settled = set()
        self.raised_packets = 0
        self.counts = collections.Counter()
        self.expected_counts = collections.Counter()
        self.out_beats = 0
        self.first_out = None
        self.stable_cycles = 0
        self.oldest_state = None
        self.errors = []
        self.end_write_cycle = {}
        self.last_candidates = collections.Counter()
        self.last_beat_cycle = {}

    # ------------------------------------------------------------------------
    # Drive
    # ------------------------------------------------------------------------

    def drive_ingress(self):
        build = self.build
        start = 0
        written = 0
        if self.writing is None and self.next_packet < len(self.packets) \
                and self.cycle >= self.next_start:
            packet = self.packets[self.next_packet]
            lines = 1 + -(-packet.length // LINE_BYTES)
            if len(self.live) < build.tags and self.lines_used + lines <= build.lines:
                self.next_packet += 1
                packet.tag = self.tag_next
                self.tag_next = (self.tag_next + 1) % build.tags
                packet.generation = self.current_gen
                packet.first_line = self.line_next
                self.line_next = (self.line_next + lines) % build.lines
                self.lines_used += lines
                packet.lines = lines
                packet.beats = -(-packet.length // build.beat_bytes)
                self.live.append(packet)
                start = 1
                self.updates.append(("start", packet))
                beats, report_beats = expected_beats(build, packet)
                self.expected.extend((packet, beat) for beat in beats)
                packet.raised = any(not item.mark for item in packet.items)
                if packet.raised:
                    self.expected_settles.append((packet, report_beats))
                    self.raised_packets += 1
                self.writing = packet
        if self.writing is not None:
            packet = self.writing
            if packet.beats_written < packet.beats and self.random.random() < self.in_rate:
                written = 1
                self.updates.append(("beat", packet, packet.beats_written))
                packet.beats_written += 1
            if packet.beats_written == packet.beats and (start or written or packet.length == 0):
                self.updates.append(("end", packet))
                self.writing = None
                self.next_start = self.cycle + self.start_gap + (1 + build.header_beats
                                                                 if self.rate_match else 0)
                self.to_collect.extend(packet.items)
        self.dut.ingress_release_start.value = start
        self.dut.ingress_release_beat_written.value = written

    def drive_tracker(self):
        build = self.build
        # Collector allocates slots in order against the credits
        policed_valid = 0
        if self.to_collect and self.allocated - self.credits_back < build.slots \
                and self.random.random() < 0.9:
            item = self.to_collect.popleft()
            # The collector flags the packet as its last item leaves
            if item.last:
                policed_valid = 1
                self.dut.collector_release_policed_tag.value = item.packet.tag
                self.dut.collector_release_policed_flag.value = item.packet.policed
            item.slot = self.allocated % build.slots
            self.allocated += 1
            if self.head_delay is not None:
                delay = self.head_delay if item is item.packet.items[0] else 1
            elif self.mark_delay is not None:
                delay = self.mark_delay
            elif self.random.random() < self.long_rate:
                delay = self.random.randint(40, 300)
            else:
                delay = self.random.randint(1, 12)
            item.ready_cycle = self.cycle + delay
            self.pending.append(item)
        self.dut.collector_release_policed_valid.value = policed_valid
        # Tracker writes one finished slot a cycle in any order
        valid = 0
        ready = [item for item in self.pending if item.ready_cycle <= self.cycle]
        self.random.shuffle(ready)
        for item in ready:
            if item.count > 2:
                if not self.free_entries:
                    continue
                item.entry = self.free_entries.pop(self.random.randrange(len(self.free_entries)))
                self.entry_items[item.entry] = item
            else:
                item.entry = self.random.randrange(build.entries)
            self.pending.remove(item)
            assert item.slot not in self.written_slots
            self.written_slots.add(item.slot)
            sig0 = item.ids[0] if len(item.ids) > 0 else self.random.getrandbits(16)
            sig1 = item.ids[1] if len(item.ids) > 1 else self.random.getrandbits(16)
            end_pos = item.end_pos if not item.mark else self.random.getrandbits(14)
            write = pack([
                (item.slot, build.slot_bits), (int(item.mark), 1), (int(item.last), 1),
                (item.packet.tag, build.tag_bits), (end_pos, 14), (item.scan_error, 1),
                (item.count, 5), (sig1, 16), (sig0, 16), (item.entry, build.entry_bits)])
            self.dut.tracker_release_write.value = write
            if item.last:
                self.end_write_cycle[item.packet.index] = self.cycle
            if item.last and not item.mark:
                self.last_candidates[min(item.count, 3)] += 1
            valid = 1
            break
        self.dut.tracker_release_valid.value = valid

    def drive(self):
        dut = self.dut
        if self.random.random() < 0.005:
            self.current_gen = (self.current_gen + self.random.randint(1, 3)) & GEN_MASK
        dut.command_release_current_gen.value = self.current_gen
        dut.history_release_info.value = self.info_pipe.popleft()
        data = self.read_pipe.popleft()
        dut.history_release_read_data.value = (data if data is not None else
                                               self.random.getrandbits(8 * self.build.beat_bytes))
        drain = self.drain_pipe.popleft()
        dut.tracker_release_drain_sig.value = (drain if drain is not None else
                                               self.random.getrandbits(32))
        self.drive_ingress()
        self.drive_tracker()
        ready = self.cycle >= self.ready_after and self.random.random() < self.ready_rate
        dut.m_axis_tready.value = int(ready)

    # ------------------------------------------------------------------------
    # Sample and check
    # ------------------------------------------------------------------------

    def error(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def entry_value(self, tag):
        build = self.build
        if tag not in self.table:
            return self.random.getrandbits(64)
        packet, ended = self.table[tag]
        user = packet.flow | packet.seq << 16 | packet.stream << 48 | packet.group_mask << 49
        info = pack([
            (packet.generation, 64), (packet.group_mask, 16), (packet.carried, 6),
            (int(packet.first_match), 1), (packet.gap, 1), (packet.held, 1),
            (packet.first_line, build.line_bits),
            (user, 66)])
        length = packet.length if ended else self.random.getrandbits(14)
        return pack([(info, 64 + 16 + 6 + 1 + 1 + 1 + build.line_bits + 66), (int(ended), 1),
                     (length, 14), (packet.oversize if ended else 0, 1)])

    def sample_history(self):
        dut = self.dut
        build = self.build
        self.info_pipe.append(self.entry_value(int(dut.release_history_info_tag.value)))
        data = None
        if int(dut.release_history_read_valid.value):
            line = int(dut.release_history_read_line.value)
            beat = int(dut.release_history_read_beat.value)
            data = self.store.get((line, beat))
            if data is None:
                self.error(f"read of unwritten line {line} beat {beat}")
        self.read_pipe.append(data)
        # Writes from this cycle are seen by reads from the next cycle on
        for update in self.updates:
            kind, packet = update[0], update[1]
            if kind == "start":
                self.table[packet.tag] = (packet, False)
            elif kind == "end":
                self.table[packet.tag] = (packet, True)
            else:
                index = update[2]
                line = (packet.first_line + 1 + index // build.beats_per_line) % build.lines
                chunk = packet.payload[index * build.beat_bytes:(index + 1) * build.beat_bytes]
                value = int.from_bytes(chunk, "little")
                value |= self.random.getrandbits(8 * build.beat_bytes) & ~((1 << 8 * len(chunk)) - 1)
                self.store[(line, index % build.beats_per_line)] = value
        self.updates = []

    def sample_tracker(self):
        dut = self.dut
        answer = None
        if int(dut.release_tracker_drain_valid.value):
            entry = int(dut.release_tracker_drain_entry.value)
            pair = int(dut.release_tracker_drain_pair.value)
            item = self.entry_items.get(entry)
            if item is None:
                self.error(f"drain of idle entry {entry}")
            else:
                if pair != item.next_pair:
                    self.error(f"entry {entry} drained pair {pair}, expected {item.next_pair}")
                item.next_pair = pair + 1
                ids = item.ids[2 * pair:2 * pair + 2]
                ids += [self.random.getrandbits(16) for _ in range(2 - len(ids))]
                answer = ids[0] | ids[1] << 16
        self.drain_pipe.append(answer)
        if int(dut.release_tracker_free_valid.value):
            entry = int(dut.release_tracker_free_entry.value)
            item = self.entry_items.pop(entry, None)
            if item is None:
                self.error(f"free of idle entry {entry}")
            else:
                pairs = -(-len(item.ids) // 2)
                if item.next_pair != pairs:
                    self.error(f"entry {entry} freed after {item.next_pair} of {pairs} pairs")
                self.free_entries.append(entry)
        if int(dut.release_collector_free.value):
            slot = self.credits_back % self.build.slots
            if slot not in self.written_slots:
                self.error(f"credit for slot {slot} before its write")
            self.written_slots.discard(slot)
            self.credits_back += 1
            self.credit_cycles.append(self.cycle)

    def sample_output(self):
        dut = self.dut
        build = self.build
        if not (int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value)):
            return
        data = int(dut.m_axis_tdata.value)
        keep = int(dut.m_axis_tkeep.value)
        last = int(dut.m_axis_tlast.value)
        user = int(dut.m_axis_tuser.value)
        if not self.expected:
            self.error("output beat with none expected")
            return
        packet, (chunk, exp_keep, exp_last, exp_user) = self.expected.popleft()
        got = (data & ((1 << 8 * len(chunk)) - 1)).to_bytes(build.beat_bytes, "little")[:len(chunk)]
        if (got, keep, last, user) != (chunk, exp_keep, exp_last, exp_user):
            self.error(f"packet {packet.index} beat: got data {got.hex()} keep {keep:x} last {last} "
                       f"user {user:x}, expected {chunk.hex()} keep {exp_keep:x} last {exp_last} "
                       f"user {exp_user:x}")
        self.out_beats += 1
        if self.first_out is None:
            self.first_out = self.cycle
        if not (user >> 66 & 1):
            self.expected_counts["BYTES_OUT"] += len(chunk)
        if exp_last:
            if packet.raised and packet.index not in self.settled:
                self.error(f"packet {packet.index} report sent before its settlement")
            _, count, overflow = packet.expected_report()
            self.expected_counts["PACKETS_OUT"] += 1
            self.expected_counts["MATCHES"] += count
            self.expected_counts["REPORT_OVERFLOWS"] += overflow
            self.sent_reports.append(packet)
            self.reports_done += 1
            self.last_beat_cycle[packet.index] = self.cycle

    def sample_release(self):
        dut = self.dut
        tag_free = int(dut.release_ingress_tag_free.value)
        lines_valid = int(dut.release_ingress_lines_free_valid.value)
        if tag_free != lines_valid:
            self.error("tag and line frees apart")
        if tag_free:
            if not self.sent_reports:
                self.error("tag freed before its report was sent")
            else:
                packet = self.sent_reports.popleft()
                oldest = self.live.popleft()
                if oldest is not packet:
                    self.error("tag freed out of order")
                count = int(dut.release_ingress_lines_free_count.value)
                if count != packet.lines:
                    self.error(f"packet {packet.index} freed {count} lines, expected {packet.lines}")
                self.lines_used -= packet.lines
                del self.table[packet.tag]
                # Freed lines read as unwritten until ingress reuses them
                for offset in range(1, packet.lines):
                    line = (packet.first_line + offset) % self.build.lines
                    for beat in range(self.build.beats_per_line):
                        self.store.pop((line, beat), None)
                self.frees += 1
        steps = int(dut.release_counts.value)
        for index, name in enumerate(COUNTER_NAMES):
            self.counts[name] += (steps >> (COUNT_STEP_BITS * index)) & ((1 << COUNT_STEP_BITS) - 1)

    def sample_settle(self):
        dut = self.dut
        if not int(dut.release_ingress_settle_valid.value):
            return
        tag = int(dut.release_ingress_settle_tag.value)
        beats = int(dut.release_ingress_settle_beats.value)
        unraised = [packet.index for packet in self.live
                    if packet.tag == tag and not packet.raised]
        if unraised:
            self.error(f"settlement for packet {unraised[0]}, which has only a bare mark")
        if not self.expected_settles:
            self.error(f"settlement of tag {tag} with none expected")
            return
        packet, want = self.expected_settles.popleft()
        if (tag, beats) != (packet.tag, want):
            self.error(f"settlement of tag {tag} for {beats} beats, expected packet {packet.index} "
                       f"tag {packet.tag} for {want} beats")
        self.settled.add(packet.index)

    def sample_oldest(self):
        value = int(self.dut.release_regs_oldest_gen.value)
        live_gens = [packet.generation for packet in self.live]
        expected = min(live_gens) if live_gens else self.current_gen
        state = (expected, len(self.live), self.current_gen)
        self.stable_cycles = self.stable_cycles + 1 if state == self.oldest_state else 0
        self.oldest_state = state
        if live_gens and value > min(live_gens):
            self.error(f"OLDEST_GEN {value:x} above the oldest live packet {min(live_gens):x}")
        if self.stable_cycles >= 8 and value != expected:
            self.error(f"OLDEST_GEN {value:x}, expected {expected:x}")

    def sample(self):
        self.sample_history()
        self.sample_tracker()
        self.sample_settle()
        self.sample_output()
        self.sample_release()
        self.sample_oldest()

    def finished(self):
        return (self.next_packet == len(self.packets) and not self.expected
                and self.frees == len(self.packets))

    async def run(self, limit):
        dut = self.dut
        while self.cycle < limit:
            self.drive()
            await ReadOnly()
            self.sample()
            assert not self.errors, "\n".join(self.errors[:10])
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.finished():
                break
        for _ in range(8):
            dut.tracker_release_valid.value = 0
            dut.collector_release_policed_valid.value = 0
            dut.ingress_release_start.value = 0
            dut.ingress_release_beat_written.value = 0
            await ReadOnly()
            self.sample_settle()
            self.sample_release()
            await RisingEdge(dut.clk)

    def final_checks(self):
        assert not self.errors, "\n".join(self.errors[:10])
        failures = assertion_failures() - self.failures_before
        assert failures == 0, f"{failures} assertion failures in the simulator log"
        assert self.finished(), (f"{self.reports_done} of {len(self.packets)} reports, "
                                 f"{len(self.expected)} beats outstanding, {self.frees} frees")
        assert self.credits_back == self.allocated, (self.credits_back, self.allocated)
        assert not self.entry_items, "tracker entries never freed"
        assert not self.expected_settles, f"{len(self.expected_settles)} settlements never came"
        assert len(self.settled) == self.raised_packets, (len(self.settled), self.raised_packets)
        for name in COUNTER_NAMES:
            assert self.counts[name] == self.expected_counts[name], \
                (name, self.counts[name], self.expected_counts[name])


def assertion_failures():
    return simulator_errors()


async def start_bench(dut, clock=True):
    if clock:
        start_clock(dut.clk, dut.rst_n)
    dut.rst_n.value = 0
    dut.m_axis_tready.value = 0
    dut.tracker_release_valid.value = 0
    dut.tracker_release_write.value = 0
    dut.tracker_release_drain_sig.value = 0
    dut.collector_release_policed_valid.value = 0
    dut.collector_release_policed_tag.value = 0
    dut.collector_release_policed_flag.value = 0
    dut.ingress_release_start.value = 0
    dut.ingress_release_beat_written.value = 0
    dut.history_release_info.value = 0
    dut.history_release_read_data.value = 0
    dut.command_release_current_gen.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high in reset"
    await RisingEdge(dut.clk)
    await reset(dut)


def make_packets(random, build, count, first_match_rate, heavy, long_rate=0.05, last_rate=0.5):
    packets = []
    for index in range(count):
        roll = random.random()
        if roll < 0.1:
            length = 0
        elif roll < 1 - long_rate:
            length = random.randint(1, 300)
        else:
            length = random.randint(build.longest // 3, build.longest)
        packet = Packet(random, index, length, random.random() < first_match_rate)
        packet.make_items(random, heavy, last_rate)
        packets.append(packet)
    return packets


async def run_random(dut, count, in_rate, ready_rate, long_rate, first_match_rate, heavy, seed, limit):
    random = rng(seed)
    build = Build(dut)
    packets = make_packets(random, build, count, first_match_rate, heavy)
    await start_bench(dut)
    bench = Bench(dut, build, random, packets, in_rate, ready_rate, long_rate)
    cocotb.start_soon(watchdog(dut.clk, limit + 200))
    await bench.run(limit)
    bench.final_checks()
    dut._log.info(f"{build.name}: {count} packets, {bench.out_beats} beats in {bench.cycle} cycles, "
                  f"{bench.counts['MATCHES']} matches, {bench.counts['REPORT_OVERFLOWS']} overflows")
    return bench


@cocotb.test()
async def random_traffic(dut):
    """Mixed packets, out-of-order slot writes, drains and output backpressure"""
    bench = await run_random(dut, count=150, in_rate=0.8, ready_rate=0.7, long_rate=0.05,
                             first_match_rate=0.2, heavy=True, seed=1, limit=60000)
    # Both packets with candidates and packets of a bare mark only
    assert 0 < bench.raised_packets < len(bench.packets), bench.raised_packets


@cocotb.test()
async def full_rate(dut):
    """Output always ready, input at full rate, few drains"""
    await run_random(dut, count=120, in_rate=1.0, ready_rate=1.0, long_rate=0.0,
                     first_match_rate=0.0, heavy=False, seed=2, limit=40000)


@cocotb.test()
async def slow_output(dut):
    """Heavy output backpressure with long slot completions"""
    await run_random(dut, count=80, in_rate=0.9, ready_rate=0.25, long_rate=0.2,
                     first_match_rate=0.5, heavy=True, seed=3, limit=80000)


@cocotb.test()
async def last_candidates(dut):
    """Packets ending on a candidate of 0, 1, 2 and more than 2 matches, with drains"""
    random = rng(8)
    build = Build(dut)
    packets = make_packets(random, build, 120, 0.2, True, last_rate=1.0)
    for packet in packets:
        if not packet.items[-1].mark or packet.length == 0:
            continue
        # Give a packet of no candidates a lone last one
        end = random.randrange(packet.length)
        matches = random.choice([0, 1, 2, 3, 7, REPORT_CAP, REPORT_CAP + 1])
        ids = [random.getrandbits(16) for _ in range(min(matches, REPORT_CAP))]
        packet.items = [Item(packet, False, end, matches, ids, 0, last=True)]
    await start_bench(dut)
    bench = Bench(dut, build, random, packets, in_rate=0.9, ready_rate=0.6, long_rate=0.1)
    cocotb.start_soon(watchdog(dut.clk, 60200))
    await bench.run(60000)
    bench.final_checks()
    seen = bench.last_candidates
    dut._log.info(f"{build.name}: last candidates by matches 0, 1, 2, more: "
                  f"{[seen[count] for count in range(4)]}")
    assert all(seen[count] >= 3 for count in range(4)), seen


@cocotb.test()
async def mark_to_report_latency(dut):
    """Cycles from a packet's mark write to its last report beat, output ready"""
    random = rng(4)
    build = Build(dut)
    packets = []
    for index in range(6):
        packet = Packet(random, index, 64 * (index % 3), False)
        packet.items = [Item(packet, True)]
        packets.append(packet)
    await start_bench(dut)
    bench = Bench(dut, build, random, packets, in_rate=1.0, ready_rate=1.0, long_rate=0.0)
    # Marks land well after their payload has left
    bench.mark_delay = 80
    bench.start_gap = 120
    cocotb.start_soon(watchdog(dut.clk, 5000))
    await bench.run(4000)
    bench.final_checks()
    latencies = [bench.last_beat_cycle[index] - bench.end_write_cycle[index] for index in range(6)]
    dut._log.info(f"{build.name}: mark write to last report beat {latencies} cycles")
    assert max(latencies) <= 7 + build.header_beats, latencies


@cocotb.test()
async def egress_throughput(dut):
    """Output beats per cycle once a backlog of packets is held in the history"""
    random = rng(5)
    build = Build(dut)
    packets = []
    for index in range(60):
        packet = Packet(random, index, random.choice([0, 1, 40, 64, 100, 200]), False)
        packet.items = [Item(packet, True)]
        packets.append(packet)
    await start_bench(dut)
    bench = Bench(dut, build, random, packets, in_rate=1.0, ready_rate=1.0, long_rate=0.0)
    bench.mark_delay = 1
    bench.rate_match = False
    bench.ready_after = 1500
    cocotb.start_soon(watchdog(dut.clk, 6000))
    await bench.run(5000)
    bench.final_checks()
    span = bench.last_beat_cycle[len(packets) - 1] - bench.first_out + 1
    empty = sum(1 for packet in packets if packet.length == 0)
    dut._log.info(f"{build.name}: {bench.out_beats} beats in {span} cycles after the output opened, "
                  f"{empty} empty packets")
    # An empty packet may cost one idle cycle, as its input beat does
    assert span <= bench.out_beats + empty, (bench.out_beats, span, empty)


@cocotb.test()
async def retire_rate(dut):
    """Slots retire one a cycle once the head slot is written"""
    random = rng(6)
    build = Build(dut)
    packet = Packet(random, 0, min(4000, build.longest), False)
    candidates = build.slots - 8
    for end in sorted(random.randrange(packet.length) for _ in range(candidates)):
        matches = random.choice([0, 1, 2])
        packet.items.append(Item(packet, False, end, matches,
                                 [random.getrandbits(16) for _ in range(matches)]))
    packet.items.append(Item(packet, True))
    await start_bench(dut)
    bench = Bench(dut, build, random, [packet], in_rate=1.0, ready_rate=1.0, long_rate=0.0)
    bench.head_delay = build.slots + 100
    cocotb.start_soon(watchdog(dut.clk, 12000))
    await bench.run(10000)
    bench.final_checks()
    span = bench.credit_cycles[-1] - bench.credit_cycles[0] + 1
    dut._log.info(f"{build.name}: {len(bench.credit_cycles)} slots retired in {span} cycles")
    assert span == len(bench.credit_cycles), (span, len(bench.credit_cycles))


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic leaves the unit clean for the next run"""
    random = rng(7)
    build = Build(dut)
    await start_bench(dut)
    cocotb.start_soon(watchdog(dut.clk, 40000))
    first = Bench(dut, build, random, make_packets(random, build, 100, 0.2, True),
                  in_rate=0.8, ready_rate=0.5, long_rate=0.1)
    await first.run(600)
    assert not first.finished(), "traffic ended before the reset"
    await start_bench(dut, clock=False)
    second = Bench(dut, build, random, make_packets(random, build, 60, 0.2, True),
                   in_rate=0.8, ready_rate=0.7, long_rate=0.05)
    await second.run(30000)
    second.final_checks()
