# ============================================================================
# cache_bench.py : cache driver, out-of-order DRAM and scoreboard
# ============================================================================

import collections
import random

from cocotb.triggers import ReadOnly, RisingEdge

# Build figures from the package, keyed by the width of lookup_t: tracker
# entry bits, packet tag bits, cache sets, fills per channel, channels and
# the depth of each channel's wait list
BUILDS = {
    49: (7, 9, 256, 64, 2, 32),
    45: (5, 7, 64, 16, 1, 8),
    40: (3, 4, 4, 4, 2, 4),
}
POS_BITS = 14
CLASS_BITS = 3
RECORD_BITS = 16
ENTRY_BITS, TAG_BITS, CACHE_SETS, FILLS, CHANNELS, CHANNEL_WAITS = BUILDS[45]


def select_build(lookup_bits):
    global ENTRY_BITS, TAG_BITS, CACHE_SETS, FILLS, CHANNELS, CHANNEL_WAITS
    ENTRY_BITS, TAG_BITS, CACHE_SETS, FILLS, CHANNELS, CHANNEL_WAITS = BUILDS[lookup_bits]


def channel_of(record):
    return record & 1 if CHANNELS > 1 else 0


RECORD_BYTES = 128
KEPT_BYTES = 96
BEAT_BYTES = 32
RING_ID = 127
HIT_LATENCY = 3

CACHE_WAYS = 4
DATA_BITS = 8 * KEPT_BYTES
PARITY_WORD_BITS = 64
DATA_WORDS = DATA_BITS // PARITY_WORD_BITS

# Parity log fields and codes, as in parity_event_t
LOCATION_BITS = 16
ARRAY_NAMES = ("filter", "shadow", "cache_tag", "cache_data")
KIND_NAMES = ("on_use", "by_scrub", "hard", "on_set")

# s1 operation codes of the cache
OP_NONE = 0
OP_LOOKUP = 1
OP_INVALIDATE = 2


def pack_lookup(uid, lane, record):
    """Lookup fields: the candidate id spreads over entry, tag and end_pos,
    and the class field carries the lane so that both lanes stay distinct."""
    entry = uid & ((1 << ENTRY_BITS) - 1)
    tag = (uid >> ENTRY_BITS) & ((1 << TAG_BITS) - 1)
    end_pos = (uid >> (ENTRY_BITS + TAG_BITS)) & ((1 << POS_BITS) - 1)
    value = entry
    value = (value << TAG_BITS) | tag
    value = (value << POS_BITS) | end_pos
    value = (value << CLASS_BITS) | lane
    value = (value << RECORD_BITS) | record
    return value


def unpack_lookup(value):
    record = value & ((1 << RECORD_BITS) - 1)
    value >>= RECORD_BITS
    lane = value & ((1 << CLASS_BITS) - 1)
    value >>= CLASS_BITS
    end_pos = value & ((1 << POS_BITS) - 1)
    value >>= POS_BITS
    tag = value & ((1 << TAG_BITS) - 1)
    value >>= TAG_BITS
    entry = value
    uid = entry | (tag << ENTRY_BITS) | (end_pos << (ENTRY_BITS + TAG_BITS))
    return uid, lane, record


def record_bytes(record, version):
    generator = random.Random(record * 1000003 + version * 7919 + 1)
    return bytes(generator.getrandbits(8) for _ in range(RECORD_BYTES))


class Dram:
    """Record table in DRAM that answers reads out of order."""

    def __init__(self, bases, rnd, latency=(100, 400)):
        self.bases = bases
        self.base = bases[0]
        self.rnd = rnd
        self.latency = latency
        self.version = collections.defaultdict(int)
        self.fail_always = set()
        self.fail_next = collections.Counter()
        self.hold_records = set()
        self.ring = {}

    def write(self, record):
        self.version[record] += 1
        return self.version[record]

    def content(self, record, version):
        return record_bytes(record, version)

    def record_at(self, channel, address):
        """Record read by a fill at address, or None when the address is off
        the channel's table."""
        offset = address - self.bases[channel]
        if offset < 0 or offset % RECORD_BYTES:
            return None
        if CHANNELS > 1:
            return (offset // RECORD_BYTES) * 2 + channel
        return offset // RECORD_BYTES


class Port:
    """One DRAM channel's AR and R signals, with its bursts in flight."""

    def __init__(self, dut, channel):
        self.channel = channel
        self.prefix = "m_axi_" if channel == 0 else "m_axi1_"
        self.dut = dut
        self.bursts = []
        self.beat = None
        self.active = []
        self.last_burst = None
        self.hold_ar = False
        self.hold_r = False

    def signal(self, name):
        return getattr(self.dut, self.prefix + name)


class CacheBench:
    def __init__(self, dut, rnd, base=0x0000_0001_FFF0_0000, base1=0x0000_0002_0000_0000):
        select_build(len(dut.lookup_0))
        self.dut = dut
        self.rnd = rnd
        self.dram = Dram([base, base1], rnd)
        self.ports = [Port(dut, channel) for channel in range(CHANNELS)]
        self.cycle = 0
        self.arready_rate = 0.8
        self.lookups = collections.deque()
        self.invalidations = collections.deque()
        self.offer = None
        self.invalidate_offer = None
        self.invalidate_busy = False
        self.outstanding = {}
        self.responses = []
        self.done_version = collections.defaultdict(int)
        self.requests = []
        self.completed_errors = collections.defaultdict(list)
        self.counts = collections.Counter()
        self.next_uid = 1
        self.ring_beats = []
        self.errors = []
        self.invalidate_record = None
        self.interleave = False
        self.timed = collections.defaultdict(list)
        self.parity_events = []
        self.parity_error_keys = set()
        self.pass_cycles = []
        self.retired_register = 0
        self.monitors = []

    @property
    def bursts(self):
        return [b for port in self.ports for b in port.bursts]

    # ------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------

    def lookup(self, records):
        """Queue one candidate with one or two record lookups, return keys."""
        uid = self.next_uid
        self.next_uid += 1
        self.lookups.append((uid, list(records)))
        return [(uid, lane) for lane in range(len(records))]

    def update(self, record):
        """Host writes a new record version, then the engine invalidates it."""
        self.invalidations.append(record)

    def idle(self):
        return (not self.lookups and self.offer is None and not self.outstanding
                and not self.invalidations and self.invalidate_offer is None
                and not self.invalidate_busy)

    # ------------------------------------------------------------------
    # Clocked loop
    # ------------------------------------------------------------------

    def init_inputs(self):
        dut = self.dut
        dut.table_base.value = self.dram.bases[0]
        dut.table_base1.value = self.dram.bases[1]
        dut.lookup_valid.value = 0
        dut.lookup_0.value = 0
        dut.lookup_1.value = 0
        dut.invalidate_valid.value = 0
        dut.invalidate_record.value = 0
        dut.scrub_enable.value = 1
        dut.ring_valid.value = 0
        dut.ring_addr.value = 0
        dut.ring_len.value = 0
        for prefix in ("m_axi_", "m_axi1_"):
            for name in ("arready", "rvalid", "rid", "rdata", "rresp", "rlast"):
                getattr(dut, prefix + name).value = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        for action in self.timed.pop(self.cycle, []):
            action()
        if self.offer is None and self.lookups:
            self.offer = self.lookups.popleft()
        if self.offer is not None:
            uid, records = self.offer
            dut.lookup_valid.value = (1 << len(records)) - 1
            dut.lookup_0.value = pack_lookup(uid, 0, records[0])
            if len(records) > 1:
                dut.lookup_1.value = pack_lookup(uid, 1, records[1])
        else:
            dut.lookup_valid.value = 0

        if self.invalidate_offer is None and not self.invalidate_busy and self.invalidations:
            record = self.invalidations.popleft()
            self.dram.write(record)
            self.invalidate_offer = record
        dut.invalidate_valid.value = int(self.invalidate_offer is not None)
        if self.invalidate_offer is not None:
            dut.invalidate_record.value = self.invalidate_offer

        for port in self.ports:
            ready = not port.hold_ar and self.rnd.random() < self.arready_rate
            port.signal("arready").value = int(ready)
            self.drive_r(port)

    def drive_r(self, port):
        """One beat a cycle on each channel. With interleave set, beats of
        different IDs mix and rvalid has gaps, as AXI allows."""
        due = [b for b in port.bursts if b["due"] <= self.cycle
               and b["record"] not in self.dram.hold_records]
        if port.hold_r:
            due = []
        if self.interleave:
            port.beat = None
            if due and len(port.active) < 4:
                burst = self.rnd.choice(due)
                port.bursts.remove(burst)
                port.active.append(burst)
            if port.active and self.rnd.random() < 0.85:
                burst = self.rnd.choice(port.active)
                port.beat = [burst, burst["next"]]
        elif port.beat is None and due:
            burst = self.rnd.choice(due)
            port.bursts.remove(burst)
            port.beat = [burst, 0]
        if port.beat is None:
            port.signal("rvalid").value = 0
            return
        burst, index = port.beat
        data = burst["data"][index * BEAT_BYTES:(index + 1) * BEAT_BYTES]
        port.signal("rvalid").value = 1
        port.signal("rid").value = burst["id"]
        port.signal("rdata").value = int.from_bytes(data, "little")
        port.signal("rresp").value = 2 if burst["error"] else 0
        port.signal("rlast").value = int(index == burst["len"])

    def sample(self):
        dut = self.dut
        if int(dut.invalidate_done.value):
            if not self.invalidate_busy:
                self.errors.append(f"cycle {self.cycle}: done pulse without an invalidation")
            self.invalidate_busy = False
            record = self.invalidate_record
            self.done_version[record] = self.dram.version[record]
            self.counts["invalidations"] += 1
        if int(dut.invalidate_valid.value) and int(dut.invalidate_ready.value):
            self.invalidate_busy = True
            self.invalidate_record = self.invalidate_offer
            self.invalidate_offer = None

        if int(dut.lookup_valid.value) and int(dut.lookup_ready.value):
            uid, records = self.offer
            for lane, record in enumerate(records):
                self.outstanding[(uid, lane)] = dict(
                    record=record, accepted=self.cycle,
                    min_version=self.done_version[record])
            self.offer = None

        for lane in range(2):
            if int(getattr(dut, f"result_valid_{lane}").value):
                self.check_result(lane)
        if int(dut.result_valid_0.value) and int(dut.result_valid_1.value):
            uid0, _, _ = unpack_lookup(int(dut.result_lookup_0.value))
            uid1, _, _ = unpack_lookup(int(dut.result_lookup_1.value))
            if uid0 != uid1:
                self.errors.append(f"cycle {self.cycle}: two lanes of different candidates")

        for port in self.ports:
            self.sample_port(port)

        if int(dut.ring_data_valid.value):
            self.ring_beats.append((int(dut.ring_data.value), int(dut.ring_last.value),
                                    int(dut.ring_error.value)))

        self.counts["hits"] += int(dut.cache_hits.value)
        self.counts["misses"] += int(dut.cache_misses.value)
        self.counts["reads"] += int(dut.dram_reads.value) + int(dut.dram1_reads.value)
        self.counts["reads1"] += int(dut.dram1_reads.value)
        self.counts["errors"] += int(dut.dram_errors.value) + int(dut.dram1_errors.value)
        self.counts["error_cause"] += int(dut.dram_error_cause.value) \
            + int(dut.dram1_error_cause.value)
        self.counts["retired"] += int(dut.ways_retired.value)
        self.retired_register = int(dut.retired_register.value)
        self.counts["tag_parity"] += int(dut.tag_parity_errors.value)
        self.counts["data_parity"] += int(dut.data_parity_errors.value)
        if int(dut.scrub_passes.value):
            self.counts["scrubs"] += int(dut.scrub_passes.value)
            self.pass_cycles.append(self.cycle)
        self.counts["corrected"] += int(dut.parity_corrected.value)
        self.counts["hard"] += int(dut.parity_hard.value)
        for monitor in self.monitors:
            monitor()
        event = int(dut.parity_event.value)
        if event >> (LOCATION_BITS + 4):
            self.parity_events.append(dict(
                cycle=self.cycle,
                array=ARRAY_NAMES[(event >> (LOCATION_BITS + 2)) & 3],
                kind=KIND_NAMES[(event >> LOCATION_BITS) & 3],
                location=event & ((1 << LOCATION_BITS) - 1)))

    def sample_port(self, port):
        if int(port.signal("arvalid").value) and int(port.signal("arready").value):
            self.take_ar(port)
        if port.beat is not None and int(port.signal("rready").value):
            burst, index = port.beat
            burst["next"] = index + 1
            if port.last_burst is not None and port.last_burst is not burst \
                    and port.last_burst in port.active:
                self.counts["interleaved"] += 1
            port.last_burst = burst
            if index == burst["len"]:
                if self.interleave:
                    port.active.remove(burst)
                port.beat = None
                if burst["record"] is not None:
                    self.counts[f"completed{port.channel}"] += 1
                    if burst["error"]:
                        self.completed_errors[burst["record"]].append(self.cycle)
            elif not self.interleave:
                port.beat = [burst, index + 1]

    def take_ar(self, port):
        ident = int(port.signal("arid").value)
        address = int(port.signal("araddr").value)
        length = int(port.signal("arlen").value)
        if int(port.signal("arsize").value) != 5 or int(port.signal("arburst").value) != 1 \
                or int(port.signal("arcache").value) != 3 or int(port.signal("arprot").value) != 0:
            self.errors.append(f"cycle {self.cycle}: AR fixed fields wrong")
        if ident == RING_ID and port.channel == 0:
            data = b"".join(self.dram.ring.get(address + 32 * i, bytes(32))
                            for i in range(length + 1))
            burst = dict(id=ident, record=None, len=length, data=data,
                         error=address in self.dram.fail_always)
        else:
            record = self.dram.record_at(port.channel, address)
            if record is None or length != 3 or ident >= FILLS:
                self.errors.append(f"cycle {self.cycle}: fill AR malformed on channel "
                                   f"{port.channel}: id {ident} address {address:#x}")
                record = 0
            if channel_of(record) != port.channel:
                self.errors.append(f"cycle {self.cycle}: record {record} read on channel "
                                   f"{port.channel}")
            version = self.dram.version[record]
            error = record in self.dram.fail_always
            if self.dram.fail_next[record]:
                self.dram.fail_next[record] -= 1
                error = True
            burst = dict(id=ident, record=record, len=length, version=version,
                         data=self.dram.content(record, version), error=error)
            self.requests.append(dict(record=record, id=ident, cycle=self.cycle,
                                      version=version, error=error, channel=port.channel))
        burst["due"] = self.cycle + self.rnd.randint(*self.dram.latency)
        burst["next"] = 0
        port.bursts.append(burst)

    def check_result(self, lane):
        dut = self.dut
        uid, lane_field, record = unpack_lookup(int(getattr(dut, f"result_lookup_{lane}").value))
        key = (uid, lane_field)
        expect = self.outstanding.pop(key, None)
        if expect is None:
            self.errors.append(f"cycle {self.cycle}: result {key} not outstanding")
            return
        if expect["record"] != record:
            self.errors.append(f"cycle {self.cycle}: result {key} carries another record")
        latency = self.cycle - expect["accepted"]
        error = int(getattr(dut, f"result_error_{lane}").value)
        data = int(getattr(dut, f"result_data_{lane}").value).to_bytes(KEPT_BYTES, "little")
        version = None
        if error and key in self.parity_error_keys:
            self.counts["parity_flagged"] += 1
        elif error:
            if not any(c >= expect["accepted"] for c in self.completed_errors[record]):
                self.errors.append(f"cycle {self.cycle}: result {key} error without an error read")
        else:
            versions = [v for v in range(expect["min_version"], self.dram.version[record] + 1)
                        if self.dram.content(record, v)[:KEPT_BYTES] == data]
            if not versions:
                self.errors.append(f"cycle {self.cycle}: result {key} record {record} data is "
                                   f"no version from {expect['min_version']}")
            else:
                version = versions[-1]
        if latency < HIT_LATENCY:
            self.errors.append(f"cycle {self.cycle}: result {key} after {latency} cycles")
        self.responses.append(dict(key=key, record=record, lane=lane, latency=latency,
                                   error=error, version=version, cycle=self.cycle,
                                   accepted=expect["accepted"]))

    # ------------------------------------------------------------------
    # Backdoor to the tag and data arrays
    # ------------------------------------------------------------------

    @staticmethod
    def set_of(record):
        if CHANNELS > 1:
            return (record >> 1) % CACHE_SETS
        return record % CACHE_SETS

    @staticmethod
    def tag_of(record):
        if CHANNELS > 1:
            return ((record >> 1) // CACHE_SETS) << 1 | (record & 1)
        return record // CACHE_SETS

    @staticmethod
    def channel_records(channel, count, start):
        """Distinct records of one channel, from index start on."""
        if CHANNELS > 1:
            return [(start + index) * 2 + channel for index in range(count)]
        return [start + index for index in range(count)]

    @staticmethod
    def record_in(set_index, k, channel=0):
        """The k-th record of a set, on a channel of a two-channel build."""
        if CHANNELS > 1:
            return ((set_index + CACHE_SETS * k) << 1) | channel
        return set_index + CACHE_SETS * k

    @staticmethod
    def location(set_index, way, word=0):
        return (set_index << 6) | (way << 4) | word

    def tag_entry(self, set_index, way):
        cache = self.dut.u_cache
        tag = int(cache.tag_q[set_index][way].value)
        valid = (int(cache.tag_valid_q[set_index].value) >> way) & 1
        parity = (int(cache.tag_parity_q[set_index].value) >> way) & 1
        return tag, valid, parity

    def write_tag_entry(self, set_index, way, tag=None, valid=None, parity=None):
        cache = self.dut.u_cache
        if tag is not None:
            cache.tag_q[set_index][way].value = tag
        for handle, bit in ((cache.tag_valid_q, valid), (cache.tag_parity_q, parity)):
            if bit is not None:
                word = int(handle[set_index].value)
                handle[set_index].value = (word & ~(1 << way)) | (bit << way)

    def entry_even(self, set_index, way):
        tag, valid, parity = self.tag_entry(set_index, way)
        return (bin(tag).count("1") + valid + parity) % 2 == 0

    def way_of(self, record):
        """Way of the valid line that holds record, or None."""
        set_index = self.set_of(record)
        for way in range(CACHE_WAYS):
            tag, valid, _ = self.tag_entry(set_index, way)
            if valid and tag == self.tag_of(record):
                return way
        return None

    def data_word(self, set_index, way, copy):
        memory = self.dut.u_cache.u_data.g_copy[copy].u_copy.g_flops.memory
        return memory[set_index * CACHE_WAYS + way]

    def flip_data(self, set_index, way, bit, copies=(0, 1)):
        for copy in copies:
            handle = self.data_word(set_index, way, copy)
            handle.value = int(handle.value) ^ (1 << bit)

    def flip_tag(self, set_index, way, field, bit=0):
        tag, valid, parity = self.tag_entry(set_index, way)
        if field == "tag":
            self.write_tag_entry(set_index, way, tag=tag ^ (1 << bit))
        elif field == "valid":
            self.write_tag_entry(set_index, way, valid=valid ^ 1)
        else:
            self.write_tag_entry(set_index, way, parity=parity ^ 1)

    def scrub(self, enable):
        self.dut.scrub_enable.value = int(enable)
