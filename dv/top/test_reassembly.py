# ============================================================================
# test_reassembly.py : reordered TCP segments on the small build
# ============================================================================

import cocotb

from dmsn_env import HOLD_WINDOW, finish, start
from dmsn_model import Model
from dmsn_tables import Signature

LONG_LIMIT = 1_000_000
SIGNATURES = (
    Signature(5, b"EVIL_PAYLOAD"),
    Signature(6, b"cmd.exe /c"),
    Signature(7, b"SPLIT-ACROSS-THE-HOLE"),
    Signature(8, b"wrapXY"),
)


class Stream:
    """One flow's byte stream, cut into segments that are sent in any order."""

    def __init__(self, session, flow, text, cuts, base):
        self.session = session
        self.flow = flow
        self.text = text
        self.base = base
        bounds = [0, *cuts, len(text)]
        self.pieces = [(text[a:b], (base + a) & 0xFFFFFFFF) for a, b in zip(bounds, bounds[1:])]
        self.numbers = {}

    def send(self, *indices):
        for index in indices:
            data, seq = self.pieces[index]
            self.numbers[index] = self.session.send(self.flow, data, seq)

    def in_order(self):
        return [self.numbers[index] for index in sorted(self.numbers)]


class Session:
    """Segments sent through the environment, kept for a second, in-order model run."""

    def __init__(self, env):
        self.env = env
        self.sent = []

    def send(self, flow, data, seq, stream=True):
        beats = self.env.traffic.segment(flow, data, seq=seq, stream=stream)
        self.env.send(beats)
        self.sent.append(beats)
        return len(self.sent) - 1

    def stream(self, flow, text, cuts, base):
        return Stream(self, flow, text, cuts, base)

    def slot(self, number):
        found = [slot for slot in self.env.done if slot.number == number]
        if len(found) != 1:
            raise AssertionError(f"segment {number}: {len(found)} reports")
        return found[0]

    def compare_in_order(self, *streams):
        """Each stream's reports must equal those of its segments sent in order."""
        env = self.env
        reference = Model(env.build, env.table)
        for stream in streams:
            for number in stream.in_order():
                want = reference.accept(self.sent[number])
                slot = self.slot(number)
                seen = sorted((sig, end) for sig, end, _ in slot.report["entries"])
                listed = sorted((m.sig_id, m.end) for m in want.listed(0))
                modelled = sorted((m.sig_id, m.end) for m in slot.expected.listed(0))
                if seen != listed or modelled != listed or slot.report["gap"]:
                    raise AssertionError(
                        f"flow {stream.flow} segment {number}: reported {seen} gap "
                        f"{slot.report['gap']}, in-order arrival lists {listed}, "
                        f"model {modelled}")

    def expect(self, number, held=None, gap=None, found=None):
        slot = self.slot(number)
        report = slot.report
        seen = sorted((sig, end) for sig, end, _ in report["entries"])
        if ((held is not None and report["held"] != held)
                or (gap is not None and report["gap"] != gap)
                or (found is not None and seen != sorted(found))):
            raise AssertionError(f"segment {number}: held {report['held']} gap "
                                 f"{report['gap']} found {seen}, expected held {held} "
                                 f"gap {gap} found {found}")


async def settle(env, what):
    """Drain, then check that nothing is held and the counters agree with the model."""
    await finish(env)
    if env.reassembly.holes:
        raise AssertionError(f"{what}: model still holds {len(env.reassembly.holding())}")
    status = await env.check_reassembly_status(what)
    env.check()
    env.dut._log.info(f"{what}: counters {env.reassembly.counters}, status {status}")


def filler(length, seed=0):
    alphabet = b"abcdefghij0123456789 .-"
    return bytes(alphabet[(index * 7 + seed) % len(alphabet)] for index in range(length))


# ============================================================================
# Reordering within one hole
# ============================================================================

@cocotb.test()
async def swap_within_hole(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    text = (filler(40) + b"GET / EVIL_PAY" + b"LOAD then cmd.e" + b"xe /c dir"
            + filler(30, 3) + b"SPLIT-ACROSS-" + b"THE-HOLE" + filler(20, 5))
    cuts = [40, 54, 69, 78, 108, 121]

    # Later segment first, waiting between segments so that nothing joins
    first = session.stream(9, text, cuts, 1000)
    for index in (0, 2, 1, 3, 5, 4, 6):
        first.send(index)
        await env.drain()

    # The same swaps sent back to back
    second = session.stream(10, text, cuts, 7000)
    second.send(0, 2, 1, 3, 5, 4, 6)
    await settle(env, "swaps")

    for stream in (first, second):
        session.expect(stream.numbers[1], held=False, gap=False, found=[])
        session.expect(stream.numbers[2], held=True, gap=False, found=[(5, 3)])
        session.expect(stream.numbers[3], gap=False, found=[(6, 4)])
        session.expect(stream.numbers[5], held=True, gap=False, found=[])
        session.expect(stream.numbers[6], gap=False, found=[(7, 7)])
    session.compare_in_order(first, second)
    if env.reassembly.counters["HELD_SEGMENTS"] != 4:
        raise AssertionError(f"counters {env.reassembly.counters}")


@cocotb.test()
async def rotation_and_partial_fill(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    text = (filler(20) + b"xx EVIL_P" + b"AYLOAD cm" + b"d.exe /c and SPLIT-ACR"
            + b"OSS-THE-HOLE" + filler(50, 1))
    cuts = [20, 29, 38, 60, 72]

    # Three-segment rotation: 2 and 3 are held, 1 fills the hole
    rotation = session.stream(11, text, cuts, 0x10000)
    rotation.send(0, 2, 3, 1, 4, 5)
    await env.drain()

    # Partial fill: 3 and 4 are held, 1 leaves the hole open, 2 fills it
    partial = session.stream(12, text, cuts, 0x20000)
    partial.send(0, 3, 4)
    await env.drain()
    await env.check_reassembly_status("with two segments held")
    partial.send(1)
    await env.drain()
    if not env.reassembly.holes:
        raise AssertionError("partial fill released the hole")
    partial.send(2, 5)
    await settle(env, "rotation and partial fill")

    for stream in (rotation, partial):
        session.expect(stream.numbers[1], held=False, gap=False, found=[])
        session.expect(stream.numbers[3], held=True, gap=False, found=[(6, 7)])
        session.expect(stream.numbers[4], gap=False, found=[(7, 11)])
    session.expect(rotation.numbers[2], held=True, gap=False, found=[(5, 5)])
    session.expect(partial.numbers[2], held=False, gap=False, found=[(5, 5)])
    session.compare_in_order(rotation, partial)


@cocotb.test()
async def evasion_reverse_order(dut):
    env = await start(dut, SIGNATURES, hold_limit=LONG_LIMIT)
    session = Session(env)
    text = filler(30) + b"..EVIL_PA" + b"YLOAD.." + filler(10)
    cuts = [30, 39, 46]

    # Reassembly off: the signature is split by the gap and missed
    off = session.stream(13, text, cuts, 500)
    off.send(0, 2, 1, 3)
    await finish(env)
    session.expect(off.numbers[2], held=False, gap=True, found=[])
    session.expect(off.numbers[1], held=False, gap=True, found=[])

    # Reassembly on: the later half waits for the earlier one
    await env.set_reassembly(True)
    on = session.stream(14, text, cuts, 500)
    on.send(0, 2, 1, 3)
    await settle(env, "evasion")
    session.expect(on.numbers[2], held=True, gap=False, found=[(5, 4)])
    session.compare_in_order(on)


# ============================================================================
# Duplicates, keepalives and overlaps (DR-24)
# ============================================================================

@cocotb.test()
async def keepalive_duplicate_overlap(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    base = 0x7000_0000
    flow = 20

    # Flow at x = base + 500, with [base + 1500, base + 2500) held
    primer = session.send(flow, filler(500), base)
    held = session.send(flow, filler(1000, 2), base + 1500)
    await env.drain()
    keepalive = session.send(flow, b"", base + 499)
    duplicate = session.send(flow, filler(500), base)
    await env.drain()
    await env.check_reassembly_status("with the hole open")

    # Overlapping retransmission [base + 500, base + 3500) passes the start
    overlap = session.send(flow, filler(2992, 4) + b"EVIL_PAY", base + 500)
    await env.drain()
    later = session.send(flow, b"LOAD after the overlap", base + 3500)

    # Partial overlap restarts the context at its end, then a contiguous segment fills
    other = 21
    session.send(other, filler(100), 0x100)
    hole = session.send(other, b"cmd.exe /c" + filler(90), 0x100 + 300)
    await env.drain()
    partial = session.send(other, filler(137) + b"SPLIT-ACROSS-", 0x100 + 50)
    fill = session.send(other, b"THE-HOLE" + filler(92, 1), 0x100 + 200)
    await settle(env, "keepalive, duplicate and overlap")

    session.expect(primer, held=False, gap=False)
    session.expect(keepalive, held=False, gap=True)
    session.expect(duplicate, held=False, gap=True)
    session.expect(overlap, held=False, gap=False)
    session.expect(held, held=True, gap=True)
    session.expect(later, held=False, gap=False, found=[(5, 3)])
    session.expect(partial, held=False, gap=True)
    session.expect(fill, held=False, gap=False, found=[(7, 7)])
    session.expect(hole, held=True, gap=False, found=[(6, 9)])
    counters = env.reassembly.counters
    if (counters["HELD_SEGMENTS"], counters["RELEASED_SEGMENTS"],
            counters["FLUSHED_SEGMENTS"]) != (2, 1, 1):
        raise AssertionError(f"counters {counters}")


# ============================================================================
# Buffer full and refusals (DR-25), second hole, window
# ============================================================================

async def fill_buffer(env, session, flow, base, length, what):
    """Hold segments of one flow until one is refused; returns the numbers sent."""
    primer = session.send(flow, filler(64), base)
    x = base + 64
    lost = (filler(length, 9), x)
    held = []
    seq = x + length
    while True:
        number = session.send(flow, filler(length - 8, len(held)) + b"EVIL_PAY", seq)
        seq += length
        await env.drain()
        if env.reassembly.counters["REFUSED_HOLDS"]:
            break
        held.append(number)
        await env.check_reassembly_status(what)
    refused = number
    late = session.send(flow, *lost)
    after = session.send(flow, b"LOAD and the flow goes on", seq)
    await env.drain()
    return primer, held, refused, late, after


@cocotb.test()
async def buffer_full_lines(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      watchdog_cycles=1_500_000)
    session = Session(env)
    primer, held, refused, late, after = await fill_buffer(env, session, 30, 0x4000, 1500,
                                                           "lines filling")
    env.dut._log.info(f"{len(held)} segments held before the refusal")
    if len(held) != 31:
        raise AssertionError(f"{len(held)} segments of 24 lines held, expected 31")
    session.expect(held[0], held=True, gap=True)
    for number in held[1:]:
        session.expect(number, held=True, gap=False, found=[])
    session.expect(refused, held=True, gap=False, found=[])
    session.expect(late, held=False, gap=True)
    session.expect(after, held=False, gap=False, found=[(5, 3)])

    # Another flow holds and fills afterwards
    stream = session.stream(31, b"..EVIL_PA" + b"YLOAD.." + filler(40), [9, 16], 900)
    stream.send(0, 2, 1)
    await settle(env, "lines")
    session.expect(stream.numbers[2], held=True, gap=False)
    session.compare_in_order(stream)
    counters = env.reassembly.counters
    if counters["REFUSED_HOLDS"] != 1 or counters["FLUSHED_SEGMENTS"] != 32:
        raise AssertionError(f"counters {counters}")


@cocotb.test()
async def buffer_full_descriptors(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      watchdog_cycles=1_500_000)
    session = Session(env)
    primer, held, refused, late, after = await fill_buffer(env, session, 32, 0x9000, 64,
                                                           "descriptors filling")
    if len(held) != env.build.held_descriptors - 1:
        raise AssertionError(f"{len(held)} one-line segments held, expected "
                             f"{env.build.held_descriptors - 1}")
    session.expect(refused, held=True, gap=False, found=[])
    session.expect(after, held=False, gap=False, found=[(5, 3)])
    stream = session.stream(33, b"..EVIL_PA" + b"YLOAD.." + filler(40), [9, 16], 900)
    stream.send(0, 2, 1)
    await settle(env, "descriptors")
    session.compare_in_order(stream)


@cocotb.test()
async def hole_entries_exhausted(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    entries = env.build.hole_entries
    streams = [session.stream(40 + index, b"..EVIL_PA" + b"YLOAD.." + filler(30, index),
                              [9, 16], 100 * index) for index in range(entries + 1)]
    for stream in streams:
        stream.send(0, 2)
    await env.drain()
    await env.check_reassembly_status("every hole entry in use")
    for stream in streams:
        stream.send(1)
    await settle(env, "hole entries")
    for stream in streams[:entries]:
        session.expect(stream.numbers[1], held=False, gap=False, found=[(5, 4)])
        session.expect(stream.numbers[2], held=True, gap=False, found=[])
    session.expect(streams[-1].numbers[2], held=False, gap=True, found=[])
    session.expect(streams[-1].numbers[1], held=False, gap=True, found=[])
    session.compare_in_order(*streams[:entries])
    if env.reassembly.counters["REFUSED_HOLDS"] != 1:
        raise AssertionError(f"counters {env.reassembly.counters}")


@cocotb.test()
async def second_hole_and_window(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_window=1000,
                      hold_limit=LONG_LIMIT)
    session = Session(env)
    if await env.read(HOLD_WINDOW) != 1000:
        raise AssertionError("HOLD_WINDOW does not read back")

    # Second hole: [200, 300) held, [400, 500) refused and joined to the flush
    flow = 50
    session.send(flow, filler(100), 0)
    first = session.send(flow, filler(100, 1), 200)
    await env.drain()
    second = session.send(flow, filler(92, 2) + b"EVIL_PAY", 400)
    await env.drain()
    late = [session.send(flow, filler(100, 3), 100), session.send(flow, filler(100, 4), 300)]
    after = session.send(flow, b"LOAD goes on", 500)

    # Ahead by exactly the window is held, by one more is not
    inside = session.stream(51, filler(40) + filler(1000, 5) + b"tail", [40, 1040], 0x5000)
    inside.send(0, 2, 1)
    outside = session.stream(52, filler(40) + filler(1001, 6) + b"tail", [40, 1041], 0x6000)
    outside.send(0, 2, 1)
    await settle(env, "second hole and window")

    session.expect(first, held=True, gap=True)
    session.expect(second, held=True, gap=True)
    for number in late:
        session.expect(number, held=False, gap=True)
    session.expect(after, held=False, gap=False, found=[(5, 3)])
    session.expect(inside.numbers[2], held=True, gap=False)
    session.compare_in_order(inside)
    session.expect(outside.numbers[2], held=False, gap=True)
    session.expect(outside.numbers[1], held=False, gap=True)
    counters = env.reassembly.counters
    if (counters["HELD_SEGMENTS"], counters["FLUSHED_SEGMENTS"],
            counters["REFUSED_HOLDS"]) != (2, 2, 1):
        raise AssertionError(f"counters {counters}")


@cocotb.test()
async def sequence_wrap(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    text = filler(60) + b"..wra" + b"pXY.. EVIL_PAY" + b"LOAD" + filler(30)
    base = (1 << 32) - 62
    stream = session.stream(60, text, [60, 65, 79], base)
    stream.send(0, 2, 3, 1)
    await settle(env, "wrap")
    session.expect(stream.numbers[1], held=False, gap=False, found=[])
    session.expect(stream.numbers[2], held=True, gap=False, found=[(8, 2)])
    session.expect(stream.numbers[3], held=True, gap=False, found=[(5, 3)])
    session.compare_in_order(stream)


# ============================================================================
# Timeout (DR-26)
# ============================================================================

@cocotb.test()
async def lost_segment_timeout(dut):
    limit = 300
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=limit)
    session = Session(env)
    flow = 70
    session.send(flow, filler(80), 0x3000)
    held = [session.send(flow, filler(100, 1), 0x3000 + 160),
            session.send(flow, filler(92, 2) + b"EVIL_PAY", 0x3000 + 260)]
    await env.drain()
    await env.check_reassembly_status("before the timeout")

    # Other flows go on while the hole ages
    for index in range(6):
        session.send(71, filler(120, index), 0x8000 + 120 * index)
    await env.wait_released()
    after = session.send(flow, b"LOAD after the timeout", 0x3000 + 360)
    await settle(env, "timeout")
    session.expect(held[0], held=True, gap=True)
    session.expect(held[1], held=True, gap=False)
    session.expect(after, held=False, gap=False, found=[(5, 3)])
    if env.reassembly.counters["FLUSHED_SEGMENTS"] != 2:
        raise AssertionError(f"counters {env.reassembly.counters}")


# ============================================================================
# Turning reassembly off with segments held
# ============================================================================

@cocotb.test()
async def off_with_segments_held(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT)
    session = Session(env)
    streams = [session.stream(80 + index, b"..EVIL_PA" + b"YLOAD.." + filler(40, index),
                              [9, 16, 46], 0x1000 * index) for index in range(3)]
    for stream in streams:
        stream.send(0, 2)
    await env.drain()
    await env.check_reassembly_status("before turning off")
    await env.set_reassembly(False)
    for stream in streams:
        stream.send(1, 3)
    await settle(env, "turned off")
    for stream in streams:
        session.expect(stream.numbers[2], held=True, gap=True, found=[])
        session.expect(stream.numbers[1], held=False, gap=True, found=[])
    if env.reassembly.counters["FLUSHED_SEGMENTS"] != len(streams):
        raise AssertionError(f"counters {env.reassembly.counters}")
