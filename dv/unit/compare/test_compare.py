# ============================================================================
# test_compare.py : comparator against a Python match rule
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import Layout, reset, rng, start_clock, watchdog

# ----------------------------------------------------------------------------
# Small build figures and port layouts
# ----------------------------------------------------------------------------

CLASS_LENGTHS = [2, 3, 4, 5, 6, 8, 12, 16]
CLASSES = len(CLASS_LENGTHS)
ENTRY_BITS = 5
TAG_BITS = 7
LINE_BITS = 9
WINDOW_LATENCY = 3
LATENCY = 5
LARGEST_PACKET = 9216
ALL_ONES = (1 << 64) - 1


LOOKUP = Layout([("entry", ENTRY_BITS), ("tag", TAG_BITS), ("end_pos", 14),
                 ("class_index", 3), ("record", 16)])
LANE = Layout([("valid", 1), ("lookup", LOOKUP.width), ("error", 1), ("data", 96 * 8)])
RESULT = Layout([("valid", 1), ("entry", ENTRY_BITS), ("match", 1), ("error", 1), ("sig", 16)])
INFO = Layout([("generation", 64), ("group_mask", 16), ("carried", 6), ("first_match_mode", 1),
               ("gap", 1), ("held", 1), ("first_line", LINE_BITS),
               ("user", 66)])


def fold_byte(value):
    return value | 0x20 if 0x41 <= value <= 0x5A else value


def fold(data):
    return bytes(fold_byte(value) for value in data)


# ----------------------------------------------------------------------------
# Records and the match rule
# ----------------------------------------------------------------------------

def record_bytes(add_gen, delete_gen, sig, length, class_index, nocase, group, offset, depth,
                 signature):
    image = bytearray(96)
    image[0:8] = add_gen.to_bytes(8, "little")
    image[8:16] = delete_gen.to_bytes(8, "little")
    image[16:18] = sig.to_bytes(2, "little")
    image[18] = length & 0xFF
    image[19] = class_index & 0xFF
    image[20] = int(nocase)
    image[21] = group & 0xFF
    image[22:24] = offset.to_bytes(2, "little")
    image[24:26] = depth.to_bytes(2, "little")
    used = min(len(signature), 64)
    if used:
        image[96 - used:96] = signature[-used:]
    return bytes(image)


def match_rule(record, lane_error, lookup_class, end_pos, window, info):
    """Outcome (error, match, reason) of one record against one window."""
    if lane_error:
        return True, False, "lane_error"
    add_gen = int.from_bytes(record[0:8], "little")
    delete_gen = int.from_bytes(record[8:16], "little")
    length = record[18]
    class_index = record[19]
    nocase = record[20] & 1
    group = record[21]
    offset = int.from_bytes(record[22:24], "little")
    depth = int.from_bytes(record[24:26], "little")
    if not 2 <= length <= 64 or class_index >= CLASSES or group > 15:
        return True, False, "malformed"
    if CLASS_LENGTHS[class_index] > length:
        return True, False, "malformed"
    if class_index != lookup_class:
        return False, False, "class"
    signature = record[96 - length:96]
    text = bytes(window[64 - length:64])
    if nocase:
        equal = fold(signature) == fold(text)
    else:
        equal = signature == text
    start = end_pos - length + 1
    if start < -info["carried"]:
        return False, False, "carried"
    if not equal:
        return False, False, "bytes"
    if start < 0:
        if offset != 0 or depth != 0:
            return False, False, "offset_carry"
    else:
        if start < offset:
            return False, False, "offset"
        if depth != 0 and end_pos >= offset + depth:
            return False, False, "depth"
    if not (info["group_mask"] >> group) & 1:
        return False, False, "group"
    generation = info["generation"]
    if not add_gen <= generation:
        return False, False, "add_gen"
    if not generation < delete_gen:
        return False, False, "delete_gen"
    return False, True, "match"


# ----------------------------------------------------------------------------
# History model
# ----------------------------------------------------------------------------

class Packet:
    def __init__(self, random, tag, carried=None, payload=None):
        self.tag = tag
        alphabet = b"aAbBzZ09-"
        if carried is None:
            carried = bytes(random.choice(alphabet) for _ in range(random.choice([0, 0, 3, 5,
                                                                                   17, 63])))
        if payload is None:
            payload = bytes(random.choice(alphabet) for _ in range(160))
        self.carried = carried
        self.payload = payload
        self.garbage = bytes(random.choice(alphabet) for _ in range(64))
        base = random.choice([0, 1 << 32, (1 << 32) - 1, random.getrandbits(64) >> 1,
                              ALL_ONES - 5])
        self.info = dict(generation=base, group_mask=random.getrandbits(16) | 0x0101,
                         carried=len(carried), first_match_mode=0, gap=0,
                         held=random.getrandbits(1), first_line=random.getrandbits(LINE_BITS),
                         user=0)

    def window(self, end_pos):
        data = bytearray(64)
        for j in range(64):
            position = end_pos - 63 + j
            if position >= 0:
                data[j] = self.payload[position]
            elif position >= -len(self.carried):
                data[j] = self.carried[len(self.carried) + position]
            else:
                data[j] = self.garbage[j]
        return bytes(data)


def pack_window(window):
    return int.from_bytes(window, "little")


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------

class Bench:
    def __init__(self, dut, packets):
        self.dut = dut
        self.packets = packets
        self.expected = [collections.deque(), collections.deque()]
        self.requests = {}
        self.reasons = collections.Counter()
        self.results = 0
        self.cycle = 0

    def idle(self):
        self.dut.cache_compare_lane.value = 0
        self.dut.history_compare_window.value = 0
        self.dut.history_compare_info.value = 0

    def expect(self, lane, entry, record, lane_error, lookup_class, tag, end_pos):
        packet = self.packets[tag]
        error, match, reason = match_rule(record, lane_error, lookup_class, end_pos,
                                          packet.window(end_pos), packet.info)
        sig = int.from_bytes(record[16:18], "little")
        self.expected[lane].append((self.cycle, entry, error, match, sig, reason))

    async def step(self, lanes):
        """One cycle. lanes holds up to two (entry, tag, end_pos, class, record, error)."""
        await RisingEdge(self.dut.clk)
        word = 0
        for lane, item in enumerate(lanes):
            if item is None:
                continue
            entry, tag, end_pos, lookup_class, record, lane_error = item
            lookup = LOOKUP.pack(entry=entry, tag=tag, end_pos=end_pos, class_index=lookup_class,
                                 record=0)
            word |= LANE.pack(valid=1, lookup=lookup, error=int(lane_error),
                              data=int.from_bytes(record, "little")) << (lane * LANE.width)
            self.expect(lane, entry, record, lane_error, lookup_class, tag, end_pos)
        self.dut.cache_compare_lane.value = word
        request = self.requests.pop(self.cycle - WINDOW_LATENCY, None)
        if request is None:
            self.dut.history_compare_window.value = 0
            self.dut.history_compare_info.value = 0
        else:
            packet = self.packets[request[0]]
            self.dut.history_compare_window.value = pack_window(packet.window(request[1]))
            self.dut.history_compare_info.value = INFO.pack(**packet.info)
        await ReadOnly()
        if int(self.dut.compare_history_valid.value):
            self.requests[self.cycle] = (int(self.dut.compare_history_tag.value),
                                         int(self.dut.compare_history_end_pos.value))
        results = int(self.dut.compare_tracker_result.value)
        for lane in range(2):
            result = RESULT.unpack(results >> (lane * RESULT.width))
            if not result["valid"]:
                continue
            assert self.expected[lane], f"cycle {self.cycle}: lane {lane} result with no record"
            cycle, entry, error, match, sig, reason = self.expected[lane].popleft()
            where = f"cycle {self.cycle} lane {lane} ({reason})"
            assert self.cycle - cycle == LATENCY, f"{where}: latency {self.cycle - cycle}"
            assert result["entry"] == entry, f"{where}: entry"
            assert result["error"] == int(error), f"{where}: error {result['error']}"
            assert result["match"] == int(match), f"{where}: match {result['match']}"
            if match:
                assert result["sig"] == sig, f"{where}: sig"
            self.reasons[reason] += 1
            self.results += 1
        self.cycle += 1

    async def flush(self):
        for _ in range(LATENCY + 2):
            await self.step([])
        assert not self.expected[0] and not self.expected[1], "results missing"


async def start(dut, packets, budget):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, budget))
    bench = Bench(dut, packets)
    bench.idle()
    await reset(dut)
    return bench


# ----------------------------------------------------------------------------
# Random records aimed at every rule
# ----------------------------------------------------------------------------

def flip_case(random, data):
    return bytes(value ^ 0x20 if 0x61 <= (value | 0x20) <= 0x7A and random.random() < 0.5
                 else value for value in data)


def random_record(random, packet, end_pos, lookup_class):
    window = packet.window(end_pos)
    shortest = CLASS_LENGTHS[lookup_class]
    length = random.choice([shortest, shortest, shortest + 1, random.randint(shortest, 64),
                            min(64, end_pos + 1), min(64, end_pos + 2),
                            min(64, end_pos + 1 + len(packet.carried)),
                            min(64, end_pos + 2 + len(packet.carried))])
    length = max(length, shortest)
    class_index = lookup_class if random.random() < 0.85 else random.randrange(CLASSES)
    nocase = random.random() < 0.5
    signature = bytearray(window[64 - length:])
    if nocase:
        signature = bytearray(flip_case(random, signature))
    choice = random.random()
    if choice < 0.06:
        signature[random.randrange(length)] ^= 1 << random.randrange(8)
    elif choice < 0.12 and not nocase:
        signature = bytearray(flip_case(random, signature))
    start = end_pos - length + 1
    offset = depth = 0
    choice = random.random()
    if choice < 0.15:
        offset = max(0, start + random.choice([-1, 0, 1]))
    elif choice < 0.3:
        offset = max(0, start - random.randint(0, 3))
        depth = max(0, end_pos - offset + random.choice([0, 1, 2]))
    elif choice < 0.35:
        depth = random.choice([1, 5, 100])
    group = random.randrange(16)
    generation = packet.info["generation"]
    add_gen = random.choice([0, generation, min(ALL_ONES, generation + 1),
                             max(0, generation - 1), generation ^ (1 << 40),
                             generation & ~((1 << 32) - 1), generation + (1 << 32) & ALL_ONES])
    delete_gen = random.choice([ALL_ONES, ALL_ONES, generation, min(ALL_ONES, generation + 1),
                                (generation + (1 << 32)) & ALL_ONES, generation | 0xFFFFFFFF,
                                generation & ~0xFFFFFFFF])
    choice = random.random()
    if choice < 0.02:
        length_field = random.choice([0, 1, 65, 200])
        return record_bytes(add_gen, delete_gen, random.getrandbits(16), length_field,
                            class_index, nocase, group, offset, depth, bytes(signature))
    if choice < 0.04:
        class_index = random.choice([CLASSES, 0xFF])
    elif choice < 0.06:
        group = random.choice([16, 0x80, 0xFF])
    elif choice < 0.08:
        class_index = random.choice([c for c in range(CLASSES) if CLASS_LENGTHS[c] > 2])
        length = random.randint(2, CLASS_LENGTHS[class_index] - 1)
        signature = signature[-length:]
    return record_bytes(add_gen, delete_gen, random.getrandbits(16), length, class_index,
                        nocase, group, offset, depth, bytes(signature))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------

@cocotb.test()
async def carried_bound(dut):
    """Matches starting before the payload need the carried bytes (no carry, short carry)."""
    random = rng(1)
    packets = {
        0: Packet(random, 0, carried=b"", payload=b"HELLOWORLD" + bytes(150)),
        1: Packet(random, 1, carried=b"XXXXZ", payload=b"HELLOWORLD" + bytes(150)),
        2: Packet(random, 2, carried=b"Z", payload=b"HELLOWORLD" + bytes(150)),
    }
    for packet in packets.values():
        packet.garbage = b"Z" * 64
        packet.info["generation"] = 10
        packet.info["group_mask"] = 0xFFFF
    bench = await start(dut, packets, 2000)

    def record(text, nocase=False, offset=0, depth=0):
        return record_bytes(1, ALL_ONES, 0x1234, len(text), 5, nocase, 0, offset, depth, text)

    cases = [
        # tag, end, record, match
        (0, 9, record(b"ZHELLOWORLD"), False),
        (0, 9, record(b"HELLOWORLD"), True),
        (2, 9, record(b"ZHELLOWORLD"), True),
        (2, 9, record(b"ZHELLOWORLD", offset=1), False),
        (2, 9, record(b"ZHELLOWORLD", depth=20), False),
        (1, 3, record(b"XXXXZHELL"), True),
        (1, 3, record(b"ZXXXXZHELL"), False),
        (1, 4, record(b"XXXXZHELLO"), True),
        (1, 4, record(b"ZXXXXZHELLO"), False),
        (1, 9, record(b"zhelloworld", nocase=True), True),
        (1, 9, record(b"zhelloworld"), False),
    ]
    for entry, (tag, end, image, match) in enumerate(cases):
        await bench.step([(entry, tag, end, 5, image, False)])
        assert bench.expected[0][-1][3] == match, f"case {entry} disagrees with the rule"
    await bench.flush()
    assert bench.results == len(cases)


@cocotb.test()
async def wide_offsets(dut):
    """Offsets with bit 15 set, and their 0x7FFF edge, against starts at both ends of a packet."""
    random = rng(3)
    last = LARGEST_PACKET - 1
    payload = bytearray(b"-" * LARGEST_PACKET)
    payload[0:10] = b"HELLOWORLD"
    payload[last - 9:last + 1] = b"HELLOWORLD"
    packets = {
        0: Packet(random, 0, carried=b"", payload=bytes(payload)),
        1: Packet(random, 1, carried=b"XXXXZ", payload=bytes(payload)),
    }
    for packet in packets.values():
        packet.garbage = b"Z" * 64
        packet.info["generation"] = 10
        packet.info["group_mask"] = 0xFFFF
    bench = await start(dut, packets, 2000)

    def record(text, offset, depth):
        return record_bytes(1, ALL_ONES, 0x5678, len(text), 5, False, 0, offset, depth, text)

    text = b"HELLOWORLD"
    cases = [
        # tag, end, record, match
        (0, 9, record(text, 0x8000, 0), False),
        (0, 9, record(text, 0x8000, 0x0100), False),
        (0, 9, record(text, 0xFFFF, 0), False),
        (0, 9, record(text, 0xFFFF, 0xFFFF), False),
        (0, 9, record(text, 0x7FFF, 0), False),
        (0, 9, record(text, 0x7FFF, 0x8001), False),
        (0, last, record(text, 0x8000, 0), False),
        (0, last, record(text, 0xC000, 0x4000), False),
        (0, last, record(text, 0xFFFF, 1), False),
        (0, last, record(text, 0x7FFF, 0), False),
        (0, last, record(text, 0x7FFF, 0x0001), False),
        (1, 9, record(b"ZHELLOWORLD", 0x8000, 0), False),
        (0, 9, record(text, 0, 0xFFFF), True),
        (0, last, record(text, last - 9, 0), True),
        (0, last, record(text, last - 9, 10), True),
        (0, last, record(text, last - 9, 9), False),
        (0, last, record(text, last - 8, 0), False),
    ]
    for entry, (tag, end, image, match) in enumerate(cases):
        await bench.step([(entry, tag, end, 5, image, False),
                          (entry ^ 0x10, tag, end, 5, image, False)])
        assert bench.expected[0][-1][3] == match, f"case {entry} disagrees with the rule"
    await bench.flush()
    assert bench.results == 2 * len(cases)


@cocotb.test()
async def random_records(dut):
    """Random records on both lanes against the match rule."""
    random = rng(2)
    packets = {tag: Packet(random, tag) for tag in range(1 << TAG_BITS)}
    bench = await start(dut, packets, 20000)
    for _ in range(12000):
        choice = random.random()
        if choice < 0.25:
            await bench.step([])
            continue
        tag = random.randrange(1 << TAG_BITS)
        end_pos = random.choice([random.randint(0, 80), random.randint(0, 8),
                                 random.randint(0, 159)])
        lanes = []
        for lane in range(2):
            if (choice < 0.5 and lane == 1) or (0.5 <= choice < 0.6 and lane == 0):
                lanes.append(None)
                continue
            lookup_class = random.randrange(CLASSES)
            record = random_record(random, packets[tag], end_pos, lookup_class)
            lanes.append((random.getrandbits(ENTRY_BITS), tag, end_pos, lookup_class, record,
                          random.random() < 0.03))
        await bench.step(lanes)
    await bench.flush()
    dut._log.info("outcomes: %s", dict(bench.reasons))
    for reason in ["match", "lane_error", "malformed", "class", "carried", "bytes",
                   "offset_carry", "offset", "depth", "group", "add_gen", "delete_gen"]:
        assert bench.reasons[reason] >= 20, f"too few {reason} outcomes"
