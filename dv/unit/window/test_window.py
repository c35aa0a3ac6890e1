# ============================================================================
# test_window.py : window builder against a Python fold and shift model
# ============================================================================

import collections
import dataclasses

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from dmsn_tb import reset, rng, start_clock, watchdog

BEATS = 4000
POS_BITS = 14
CARRY_BITS = 6


@dataclasses.dataclass(frozen=True)
class Build:
    name: str
    beat_bytes: int
    classes: int
    tags: int

    @property
    def history_bytes(self):
        return 15 if self.classes == 8 else 3

    @property
    def window_bytes(self):
        return self.beat_bytes + self.history_bytes

    @property
    def class_lengths(self):
        return (2, 3, 4, 5, 6, 8, 12, 16) if self.classes == 8 else (2, 4)

    def meta_fields(self):
        return [("tag", (self.tags - 1).bit_length()), ("offset", POS_BITS),
                ("count", self.beat_bytes.bit_length()), ("first", 1), ("last", 1),
                ("carried", CARRY_BITS), ("map", (self.classes).bit_length() * self.classes)]

    @property
    def meta_bits(self):
        return sum(bits for _, bits in self.meta_fields())


BUILDS = {256: Build("large", 32, 8, 512), 64: Build("small", 8, 8, 128),
          8: Build("layout", 4, 2, 16)}


def pack(values, fields):
    value = 0
    for name, bits in fields:
        value = (value << bits) | (values[name] & ((1 << bits) - 1))
    return value


def fold(data):
    return bytes(b | 0x20 if 0x41 <= b <= 0x5A else b for b in data)


class WindowModel:
    def __init__(self, build):
        self.build = build
        self.history = bytes(build.history_bytes)

    def beat(self, meta, data, carry):
        build = self.build
        before = carry if meta["first"] else self.history
        raw = before + data
        if meta["count"]:
            self.history = raw[-build.history_bytes:]
        elif meta["first"]:
            self.history = carry
        valid = 0
        for position in range(build.beat_bytes):
            for index, length in enumerate(build.class_lengths):
                inside = position < meta["count"]
                reach = meta["offset"] + position - length + 1 >= -meta["carried"]
                if inside and reach:
                    valid |= 1 << (position * build.classes + index)
        return raw, fold(raw), valid


def beats(build, random):
    """An endless run of packets as the ingress would send them."""
    alphabet = b"aAbBzZ@[`{09" + bytes(range(0x41, 0x5B))
    while True:
        carried = random.choice((0, 0, 1, 2, 5, 14, 15, 16, 63, random.randint(0, 63)))
        carry = bytes(random.choice(alphabet) for _ in range(build.history_bytes))
        length = random.choice((0, 1, build.beat_bytes, random.randint(1, 200)))
        offset = 0
        first = True
        tag = random.getrandbits(16)
        filter_map = random.getrandbits(32)
        while True:
            remaining = length - offset
            last = remaining <= build.beat_bytes
            if last:
                count = remaining
            else:
                count = 0 if random.random() < 0.05 else build.beat_bytes
            meta = {"tag": tag, "offset": offset, "count": count, "first": int(first),
                    "last": int(last), "carried": carried, "map": filter_map}
            data = bytes(random.choice(alphabet) if random.random() < 0.6
                         else random.getrandbits(8) for _ in range(build.beat_bytes))
            yield meta, data, carry
            offset += count
            first = False
            if last:
                break


@cocotb.test()
async def random_beats(dut):
    build = BUILDS[len(dut.window_hash_window_valid)]
    dut._log.info("build %s", build.name)
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, BEATS * 2 + 200))
    dut.ingress_window_valid.value = 0
    dut.ingress_window_beat.value = 0
    await reset(dut)

    random = rng()
    model = WindowModel(build)
    source = beats(build, random)
    window_mask = (1 << (8 * build.window_bytes)) - 1
    expected = collections.deque()
    checked = 0
    latencies = set()
    for cycle in range(BEATS + 10):
        await FallingEdge(dut.clk)
        valid = cycle < BEATS and random.random() < 0.75
        if valid:
            meta, data, carry = next(source)
            meta_value = pack(meta, build.meta_fields())
            value = (meta_value << (8 * build.window_bytes)) \
                | (int.from_bytes(data, "little") << (8 * build.history_bytes)) \
                | int.from_bytes(carry, "little")
            dut.ingress_window_beat.value = value
            raw, folded, window_valid = model.beat(meta, data, carry)
            expected.append((cycle, meta_value, raw, folded, window_valid))
        else:
            dut.ingress_window_beat.value = random.getrandbits(len(dut.ingress_window_beat))
        dut.ingress_window_valid.value = int(valid)

        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.window_hash_valid.value):
            assert expected, f"cycle {cycle}: output without input"
            sent, meta_value, raw, folded, window_valid = expected.popleft()
            latencies.add(cycle - sent + 1)
            beat = int(dut.window_hash_beat.value)
            got_raw = (beat & window_mask).to_bytes(build.window_bytes, "little")
            got_folded = ((beat >> (8 * build.window_bytes)) & window_mask).to_bytes(
                build.window_bytes, "little")
            got_meta = beat >> (16 * build.window_bytes)
            assert got_meta == meta_value, f"cycle {cycle}: meta"
            assert got_raw == raw, f"cycle {cycle}: raw {got_raw.hex()} != {raw.hex()}"
            assert got_folded == folded, f"cycle {cycle}: folded {got_folded.hex()}"
            got_valid = int(dut.window_hash_window_valid.value)
            assert got_valid == window_valid, \
                f"cycle {cycle}: window valid {got_valid:x} != {window_valid:x}"
            checked += 1

    assert not expected, f"{len(expected)} beats never left"
    assert latencies == {1}, f"latency {sorted(latencies)}"
    dut._log.info("checked %d beats", checked)
    assert checked > BEATS // 2
