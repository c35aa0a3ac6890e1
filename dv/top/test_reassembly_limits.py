# ============================================================================
# test_reassembly_limits.py : reassembly buffer limits, reset and meetings
# ============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_SCAN, CTRL_SCRUB, INIT_CYCLES, REASSEMBLY_STATUS,
                      RING_ID, check_counters, finish, offer_write, start,
                      take_write)
from dmsn_reassembly import HOLD, JOIN, LINE_BYTES, REFUSE_JOIN, SCAN
from dmsn_tables import FLAG_COMMIT, OP_NOP, Signature, add_descriptor, descriptor
from figures import LATENCY_HIT
from test_command import check_map, rebuild_descriptors

SEQ_MASK = 0xFFFFFFFF
LONG_LIMIT = 1_000_000
FILLER = b"abcdefghij0123456789 .,-"

# Release timing at the ports, in cycles after an acceptance
FILL_PENDING = 5
WRITE_EFFECT = 1
HOLD_DECISION = 3

SIGNATURES = (
    Signature(31, b"STRADDLE-THE-HOLE"),
    Signature(32, b"Held+Released"),
    Signature(33, b"zero&around"),
    Signature(34, b"b2b!"),
    Signature(35, b"CUT-AT-THE-LIMIT"),
    Signature(36, b"flushed-at-off"),
    Signature(37, b"after.reset"),
    Signature(38, b"Backpressure#"),
    Signature(39, b"timeout~meet"),
)


# ============================================================================
# Stimulus
# ============================================================================

def filler(rng, length):
    return bytes(rng.choice(FILLER) for _ in range(length))


def stream_text(rng, length, placed=()):
    """Filler text with signatures written across the given offsets."""
    text = bytearray(filler(rng, length))
    for offset, data in placed:
        start = max(0, offset - len(data) // 2)
        text[start:start + len(data)] = data
    return bytes(text[:length])


class Flow:
    """One tracked flow's byte stream, sent in pieces named by byte offsets."""

    def __init__(self, env, number, text, base):
        self.env = env
        self.number = number
        self.text = text
        self.base = base

    def seq(self, offset):
        return (self.base + offset) & SEQ_MASK

    def beats(self, start, end):
        return self.env.traffic.beats(self.text[start:end], self.number, self.seq(start), True)

    def send(self, start, end):
        self.env.send(self.beats(start, end))

    def send_empty(self, offset):
        self.env.send(self.env.traffic.beats(b"", self.number, self.seq(offset), True))

    def slots(self, start, end=None):
        """Reports of the segment at an offset, with a given end when named."""
        found = []
        for slot in self.env.done:
            expected = slot.expected
            if (expected.flow == self.number and expected.stream
                    and expected.seq == self.seq(start)
                    and (end is None or slot.segment.taken.length == end - start)):
                found.append(slot)
        return found

    def slot(self, start, end=None):
        found = self.slots(start, end)
        if len(found) != 1:
            raise AssertionError(f"flow {self.number} offset {start}: {len(found)} reports")
        return found[0]


def open_flows(env, rng, numbers, length, placed=(), prime=40):
    """Flows with a valid context, each primed by its first segment."""
    flows = []
    for number in numbers:
        flow = Flow(env, number, stream_text(rng, length, placed), rng.getrandbits(32))
        flow.send(0, prime)
        flows.append(flow)
    return flows


async def quiet(env, cycles=12):
    """Wait until the port has taken every queued segment and its decisions are made."""
    while env.queue or env.current is not None:
        await ClockCycles(env.dut.clk, 4)
    await ClockCycles(env.dut.clk, cycles)


def expect(slot, what, env=None, **fields):
    """Report fields and the model's fate of one segment, noted in env when given."""
    report = slot.report
    seen = {name: (slot.segment.fate if name == "fate" else report[name]) for name in fields}
    if seen != fields:
        if env is None:
            raise AssertionError(f"{what}: {seen}, expected {fields}")
        env.fail(f"{what}: {seen}, expected {fields}")


def expect_after_release(env, trigger, later, what):
    """A segment offered right behind a fill waits for the release decision.

    The input is low from the third cycle after the fill's first beat until
    the release is pending, so the segment is never taken before the
    decision, never joins, and is scanned after the release in sequence.
    """
    gap = later.segment.first_cycle - trigger.last_cycle
    if gap < FILL_PENDING:
        env.fail(f"{what}: segment behind the fill accepted {gap} cycles after the fill's "
                 f"last beat, before the release decision")
    expect(later, f"{what} segment behind the fill", env, held=False, gap=False, fate=SCAN)


def found(slot):
    return {sig for sig, _, _ in slot.report["entries"]}


def carried_matches(slot):
    """Listed matches that start in the carried bytes."""
    lengths = {s.sig_id: len(s.data) for s in SIGNATURES}
    return [(sig, end) for sig, end, _ in slot.report["entries"]
            if end < lengths.get(sig, 0) - 1]


def expect_counts(env, **want):
    """The model's reassembly counters against the numbers the stimulus was built for."""
    seen = {name: env.reassembly.counters[name] for name in want}
    if seen != want:
        env.fail(f"model counters {seen}, the stimulus was built for {want}")
    env.check()


async def expect_status(env, what, **want):
    """REASSEMBLY_STATUS against the model, and the model against the stimulus."""
    model = env.reassembly.status()
    if {name: model[name] for name in want} != want:
        raise AssertionError(f"{what}: model status {model}, the stimulus was built for {want}")
    await env.check_reassembly_status(what)
    env.check()


async def settle(env, what):
    await finish(env)
    if env.reassembly.holes:
        raise AssertionError(f"{what}: model still holds {len(env.reassembly.holding())}")
    await expect_status(env, what, lines=0, descriptors=0, entries=0)


class EitherFlag:
    """Stands for a report flag that the specification leaves free."""

    def __eq__(self, other):
        return True

    def __ne__(self, other):
        return False

    def __repr__(self):
        return "either"


async def relax_held(env, number, limit=20000):
    """Leave the held flag and the order across flows free for one port segment."""
    for _ in range(limit):
        for slot in env.slots:
            if slot.number == number and slot.expected is not None:
                slot.expected.held = EitherFlag()
                slot.floating = True
                return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"segment {number} never entered the scanner")


async def write_by_hand(env, address, value):
    """Drive one register write and return the cycle in which it was accepted.

    The write is driven by hand, because the register master adds cycles of
    its own ahead of the handshake.
    """
    dut = env.dut
    offer_write(dut, address, value)
    await take_write(dut)
    return env.cycle


async def finish_write_by_hand(env):
    dut = env.dut
    for _ in range(100):
        if int(dut.s_axil_bvalid.value):
            if int(dut.s_axil_bresp.value) != 0:
                raise AssertionError(f"write answered {int(dut.s_axil_bresp.value)}")
            await RisingEdge(dut.clk)
            env.axil.write_if.b_channel.clear()
            return
        await RisingEdge(dut.clk)
    raise AssertionError("no write response in 100 cycles")


async def output_stalls(env, stretches, rng, waiting):
    """Hold m_axis_tready low for long stretches, toggling it between them.

    Notes how many released packets are owed at the end of each stall.
    """
    for low, toggled in stretches:
        env.output_pause = 1.0
        await ClockCycles(env.dut.clk, low)
        waiting.append(sum(1 for slot in env.slots if slot.held))
        env.output_pause = 0.5
        await ClockCycles(env.dut.clk, toggled)
    env.output_pause = rng.choice((0.0, 0.3))


# ============================================================================
# Joins at the admission level
# ============================================================================

@cocotb.test()
async def joins_at_line_limit(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.0)
    env.saturate = True
    build = env.build
    largest = build.largest_packet
    largest_lines = largest // LINE_BYTES
    admission = 2 * largest_lines
    straddle = SIGNATURES[0].data

    # Holders keep one beat each behind a hole of three beats
    holders = open_flows(env, rng, range(10, 13), 20000, [(64, straddle)])
    fillers = open_flows(env, rng, range(20, 27), largest + 200, [(56, straddle)])
    refused = open_flows(env, rng, [30], 200)[0]
    for flow in holders:
        flow.send(64, 72)

    # Fillers take the free lines down to exactly the admission level, and the
    # last one leaves a largest packet of lines
    rest = build.held_lines - admission - len(holders) - 5 * largest_lines
    if not 0 < rest <= largest_lines:
        raise AssertionError(f"filler plan does not fit the build: {rest} lines")
    sizes = [largest] * 5 + [rest * LINE_BYTES, largest]
    for flow, size in zip(fillers, sizes):
        flow.send(56, 56 + size)
    refused.send(56, 64)
    await quiet(env)
    used = len(holders) + sum(sizes) // LINE_BYTES
    await expect_status(env, "at the admission level", lines=used,
                        descriptors=len(holders) + len(fillers),
                        entries=len(holders) + len(fillers))
    if build.held_lines - used != largest_lines:
        raise AssertionError(f"{build.held_lines - used} lines free, expected the reserve")

    # Each trigger goes in with every report out, because an output backlog
    # keeps the input low after a last beat beyond the decision cycle
    await env.drain()

    # Fill, then a largest packet of the same flow offered at once
    holders[1].send(40, 64)
    holders[1].send(72, 72 + largest)
    await env.drain()

    # Fill, then one beat of the same flow
    holders[0].send(40, 64)
    holders[0].send(72, 80)
    await env.drain()

    # Fill, then one beat of another flow, which waits for the decision too
    holders[2].send(40, 64)
    refused.send(64, 72)
    await env.drain()

    # A contiguous segment refused for room joins the flush of its own flow
    last = fillers[-1]
    last.send(56 + largest, 64 + largest)
    await env.drain()
    for flow in fillers[:-1]:
        flow.send(40, 56)
    await settle(env, "line limit")

    for flow, join in ((holders[1], 72 + largest), (holders[0], 80)):
        joined = flow.slot(72, join)
        expect_after_release(env, flow.slot(40, 64), joined, f"flow {flow.number}")
        expect(flow.slot(64, 72), f"flow {flow.number} held beat", env, held=True, gap=False,
               fate=HOLD)
        if SIGNATURES[0].sig_id not in found(joined) | found(flow.slot(64, 72)):
            env.fail(f"flow {flow.number}: signature across the hole not found")
    expect(refused.slot(56, 64), "refused for room", env, held=False, gap=True, fate=SCAN)
    expect(refused.slot(64, 72), "other flow at the decision", env, held=False, gap=False,
           fate=SCAN)
    expect(last.slot(56, 56 + largest), "flushed filler", env, held=True, gap=True, fate=HOLD)
    expect(last.slot(56 + largest, 64 + largest), "refused filler", env, held=True, gap=False,
           fate=REFUSE_JOIN)
    expect_counts(env, HELD_SEGMENTS=10, RELEASED_SEGMENTS=9, FLUSHED_SEGMENTS=2,
                  REFUSED_HOLDS=2)


@cocotb.test()
async def joins_at_descriptor_limit(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.0)
    env.saturate = True
    build = env.build
    straddle = SIGNATURES[1].data
    holders = open_flows(env, rng, (10, 11), 200, [(64, straddle)])
    count = build.held_descriptors - 1 - len(holders)
    short = open_flows(env, rng, [20], 64 + 8 * (count + 4), [(56, straddle)])[0]
    refused = open_flows(env, rng, [30], 200)[0]

    # Every descriptor but one taken by one-beat segments
    for flow in holders:
        flow.send(64, 72)
    for index in range(count):
        short.send(56 + 8 * index, 64 + 8 * index)
    await quiet(env)
    taken = len(holders) + count
    await expect_status(env, "one descriptor free", lines=taken, descriptors=taken, entries=3)

    # Refused for descriptors while the flow holds nothing
    refused.send(56, 64)
    await env.drain()

    # The segment behind the fill waits for the release and takes no descriptor
    holders[0].send(40, 64)
    holders[0].send(72, 80)
    await env.drain()

    # The freed descriptors admit one more hold, then a refusal joins the flush
    end = 56 + 8 * count
    short.send(end, end + 8)
    short.send(end + 8, end + 16)
    await env.drain()

    holders[1].send(40, 64)
    holders[1].send(72, 80)
    await settle(env, "descriptor limit")

    expect(refused.slot(56, 64), "refused for descriptors", env, held=False, gap=True, fate=SCAN)
    expect_after_release(env, holders[0].slot(40, 64), holders[0].slot(72, 80),
                         "last descriptor")
    expect_after_release(env, holders[1].slot(40, 64), holders[1].slot(72, 80),
                         "after the flush")
    expect(short.slot(end, end + 8), "held after the release", env, held=True, gap=False,
           fate=HOLD)
    expect(short.slot(end + 8, end + 16), "refused while holding", env, held=True, gap=False,
           fate=REFUSE_JOIN)
    expect(short.slot(56, 64), "first flushed", env, held=True, gap=True)
    expect_counts(env, HELD_SEGMENTS=count + 3, RELEASED_SEGMENTS=2,
                  FLUSHED_SEGMENTS=count + 2, REFUSED_HOLDS=2)


@cocotb.test()
async def hole_entries_exhausted(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    window = 4096
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      hold_window=window, input_pause=0.0, output_pause=0.2)
    env.saturate = True
    entries = env.build.hole_entries
    holders = open_flows(env, rng, range(40, 40 + entries), window + 300,
                         [(48, SIGNATURES[1].data)])
    extra = open_flows(env, rng, [60], 2 * window + 400)[0]
    for flow in holders:
        flow.send(48, 56)
    await quiet(env)
    await expect_status(env, "every entry in use", lines=entries, descriptors=entries,
                        entries=entries)

    # No free entry, then ahead past the window, for a flow that holds nothing
    extra.send(48, 56)
    far = 56 + window + 8
    extra.send(far, far + 8)

    # A second hole and a segment past the window, each flushing its own flow
    holders[0].send(64, 72)
    holders[1].send(40 + window + 100, 48 + window + 100)
    await env.drain()

    # A freed entry holds again
    extra.send(far + 16, far + 24)
    await quiet(env)
    await expect_status(env, "two entries freed", entries=entries - 1)
    extra.send(far + 8, far + 16)
    for flow in holders[2:]:
        flow.send(40, 48)
    await settle(env, "hole entries")

    expect(extra.slot(48, 56), "no free entry", held=False, gap=True, fate=SCAN)
    expect(extra.slot(far, far + 8), "past the window", held=False, gap=True, fate=SCAN)
    expect(holders[0].slot(64, 72), "second hole", held=True, fate=REFUSE_JOIN)
    expect(holders[1].slot(40 + window + 100), "past the window while holding", held=True,
           fate=REFUSE_JOIN)
    expect(extra.slot(far + 16, far + 24), "entry freed by a flush", held=True, gap=False,
           fate=HOLD)
    expect_counts(env, HELD_SEGMENTS=entries + 1, REFUSED_HOLDS=3,
                  FLUSHED_SEGMENTS=4, RELEASED_SEGMENTS=entries - 1)


# ============================================================================
# Short held segments back to back
# ============================================================================

@cocotb.test()
async def short_holds_back_to_back(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.1)
    env.saturate = True
    rounds = 5
    per_flow = 6
    marker = SIGNATURES[3].data
    span = 8 * (per_flow + 1)
    placed = [(offset, marker) for offset in range(44, 40 + span * rounds, 24)]
    holders = open_flows(env, rng, range(70, 78), 40 + span * rounds + 16, placed)
    scanned = open_flows(env, rng, range(80, 88), 40 + 8 * 16 * rounds + 16, placed)
    position = [40] * len(scanned)

    def scan_next(index):
        flow = scanned[index % len(scanned)]
        offset = position[index % len(scanned)]
        flow.send(offset, offset + 8)
        position[index % len(scanned)] = offset + 8

    held = 0
    for round_index in range(rounds):
        base = 40 + span * round_index

        # Held beats back to back, alone on even steps and between scanned beats on odd
        for step in range(per_flow):
            for index, flow in enumerate(holders):
                flow.send(base + 8 * (step + 1), base + 8 * (step + 2))
                held += 1
                if step % 2:
                    scan_next(index + step)

        # Fill the holes in a random order, each followed at once by a scanned beat
        await quiet(env)
        await expect_status(env, f"round {round_index} held", entries=len(holders),
                            descriptors=len(holders) * per_flow)
        order = list(range(len(holders)))
        rng.shuffle(order)
        for index in order:
            holders[index].send(base, base + 8)
            scan_next(index)
        await env.drain()
        await expect_status(env, f"round {round_index} released", lines=0, descriptors=0,
                            entries=0)

    await settle(env, "short holds")
    fates = [slot.segment.fate for flow in holders for slot in env.done
             if slot.expected.flow == flow.number and slot.report["held"]]
    if fates.count(HOLD) != held:
        raise AssertionError(f"{fates.count(HOLD)} of {held} one-beat segments held")
    expect_counts(env, HELD_SEGMENTS=held, RELEASED_SEGMENTS=held, FLUSHED_SEGMENTS=0,
                  REFUSED_HOLDS=0)
    dut._log.info(f"{held} one-beat segments held and released, {len(env.done)} reports")


# ============================================================================
# Oversize and zero-byte segments
# ============================================================================

@cocotb.test()
async def oversize_held_segment(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.2)
    env.saturate = True
    largest = env.build.largest_packet
    over = largest + 300
    cut = 100 + largest
    tcp_end = 100 + over
    placed = [(100, SIGNATURES[0].data), (cut, SIGNATURES[4].data),
              (tcp_end, SIGNATURES[1].data), (tcp_end + 50, SIGNATURES[1].data)]
    kept, refused = open_flows(env, rng, (90, 91), tcp_end + 300, placed)

    # Held against the TCP end of the oversize segment
    kept.send(100, tcp_end)
    kept.send(tcp_end, tcp_end + 100)
    refused.send(100, tcp_end)
    await quiet(env)
    await expect_status(env, "oversize held", lines=2 * (largest // LINE_BYTES) + 2,
                        descriptors=3, entries=2)

    # Contiguous with the cut only: refused, and it flushes its flow
    refused.send(cut, cut + 40)
    await env.drain()

    # The fill releases the oversize segment, which leaves the context invalid
    kept.send(40, 100)
    await env.drain()
    kept.send(tcp_end + 100, tcp_end + 200)
    await settle(env, "oversize")

    big = kept.slot(100, tcp_end)
    expect(big, "oversize held", held=True, gap=False, oversize=True, length=largest,
           fate=HOLD)
    expect(kept.slot(tcp_end, tcp_end + 100), "held at the TCP end", held=True, gap=False,
           oversize=False, fate=HOLD)
    expect(kept.slot(tcp_end + 100, tcp_end + 200), "after the release", held=False,
           gap=False)
    if SIGNATURES[0].sig_id not in found(big) or SIGNATURES[4].sig_id in found(big):
        raise AssertionError(f"oversize held segment listed {found(big)}")
    if carried_matches(kept.slot(tcp_end, tcp_end + 100)):
        raise AssertionError("segment after the oversize one matched with carried bytes")
    expect(refused.slot(100, tcp_end), "flushed oversize", held=True, gap=True, oversize=True)
    expect(refused.slot(cut, cut + 40), "contiguous with the cut", held=True,
           fate=REFUSE_JOIN)
    expect_counts(env, HELD_SEGMENTS=3, RELEASED_SEGMENTS=2, FLUSHED_SEGMENTS=2,
                  REFUSED_HOLDS=1)


@cocotb.test()
async def zero_byte_segments(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 6)
    window = 2048
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      hold_window=window, input_pause=0.0, output_pause=0.2)
    env.saturate = True
    placed = [(72, SIGNATURES[2].data), (96, SIGNATURES[2].data), (120, SIGNATURES[2].data)]
    main, far = open_flows(env, rng, (95, 96), 400, placed)

    # Around the expected sequence while the flow holds nothing
    for offset in (39, 40, 41):
        main.send_empty(offset)
    await quiet(env)

    # Around a hole of 32 bytes and a held segment of 16
    main.send(72, 88)
    for offset in (39, 40, 41, 71, 72, 80, 88, 89, 40 + window, 40 + window + 1):
        main.send_empty(offset)
    main.send(88, 96)
    await quiet(env)
    await expect_status(env, "held around zero bytes", descriptors=2, entries=1)

    # The fill, then a zero-byte segment before the release decision
    main.send(40, 72)
    main.send_empty(96)
    await env.drain()
    main.send_empty(96)
    main.send(96, 130)

    # Far behind and far ahead with a valid context
    far.send_empty(40 - window - 1)
    far.send_empty(40 + 3 * window)
    far.send(40, 60)
    await settle(env, "zero bytes")

    for slot in env.done:
        if slot.segment.taken.zero and (slot.report["held"]
                                        or slot.segment.fate != SCAN):
            raise AssertionError(f"zero-byte segment {slot.number} fate "
                                 f"{slot.segment.fate}, held {slot.report['held']}")
    expect(main.slot(72, 88), "held", held=True, gap=False, fate=HOLD)
    expect(main.slot(88, 96), "held after zero bytes", held=True, gap=False, fate=HOLD)
    expect(main.slot(96, 130), "after the release", held=False, gap=False)
    expect(far.slot(40, 60), "after far zero bytes", held=False, gap=False)
    expect_counts(env, HELD_SEGMENTS=2, RELEASED_SEGMENTS=2, FLUSHED_SEGMENTS=0,
                  REFUSED_HOLDS=0)


# ============================================================================
# Reassembly turned off
# ============================================================================

def faulted(beats):
    """Clear a byte enable in the first beat, a fault that drops that beat's bytes."""
    beats[0].keep &= ~0x4
    return beats


@cocotb.test()
async def off_under_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.1, output_pause=0.3)
    env.saturate = True
    largest = env.build.largest_packet
    marker = SIGNATURES[5].data
    holding = open_flows(env, rng, range(100, 106), largest + 400,
                         [(48, marker), (120, marker)])
    background = open_flows(env, rng, range(110, 114), 4000, [(300, marker)])

    # Held segments, some with faults, one oversize by one beat
    for index, flow in enumerate(holding):
        flow.send(48, 120)
        if index == 1:
            env.send(faulted(flow.beats(120, 200)))
        elif index == 2:
            beats = flow.beats(120, 200)
            beats[0].eos = True
            env.send(beats)
        elif index == 3:
            flow.send(120, 128 + largest)
        else:
            flow.send(120, 200)
    offsets = [40] * len(background)
    for step in range(12):
        index = step % len(background)
        background[index].send(offsets[index], offsets[index] + 100)
        offsets[index] += 100
    await env.drain()
    held_before = env.reassembly.counters["HELD_SEGMENTS"]
    if held_before != 2 * len(holding):
        raise AssertionError(f"{held_before} segments held before the write")
    values = await env.counters()
    await check_counters(env, values)

    # Off while the background traffic is in the scanner and at the output
    for step in range(12):
        index = step % len(background)
        background[index].send(offsets[index], offsets[index] + 100)
        offsets[index] += 100
    await ClockCycles(dut.clk, 30)
    await env.set_reassembly(False)
    if env.reassembly.holes and not all(h.release for h in env.reassembly.holes.values()):
        raise AssertionError("entries left unflushed in the model")

    # Later traffic as release 1.1: gaps restart contexts and nothing is held
    for flow in holding:
        flow.send(260, 300)
        flow.send(40, 48)
        flow.send(48, 60)
    for step in range(8):
        index = step % len(background)
        background[index].send(offsets[index] + 50, offsets[index] + 150)
        offsets[index] += 150
    await settle(env, "off under traffic")

    for index, flow in enumerate(holding):
        expect(flow.slot(48, 120), f"flow {flow.number} flushed", held=True, gap=True)

        # The oversize segment left its context invalid, so no gap is seen after it
        expect(flow.slot(260, 300), f"flow {flow.number} ahead after off", held=False,
               gap=index != 3, fate=SCAN)
    if env.reassembly.counters["HELD_SEGMENTS"] != held_before:
        raise AssertionError("segments held after reassembly was turned off")

    # Port counters count each segment once, faults and the oversize cut included
    values = await env.counters()
    faults = sum(slot.expected.faults for slot in env.done)
    kept_bytes = sum(len(slot.expected.payload) for slot in env.done)
    taken_bytes = sum(slot.segment.taken.length for slot in env.done)
    dut._log.info(f"PROTOCOL_FAULTS {values['PROTOCOL_FAULTS']} (model {faults}), BYTES_IN "
                  f"{values['BYTES_IN']} ({kept_bytes} kept, {taken_bytes} taken)")
    if values["PROTOCOL_FAULTS"] != faults or faults < 2:
        raise AssertionError(f"PROTOCOL_FAULTS {values['PROTOCOL_FAULTS']}, expected {faults}")
    if not kept_bytes <= values["BYTES_IN"] <= taken_bytes:
        raise AssertionError(f"BYTES_IN {values['BYTES_IN']} outside {kept_bytes} to "
                             f"{taken_bytes}")
    if values["OVERSIZE_PACKETS"] != 1 or values["PACKETS_IN"] != len(env.done):
        raise AssertionError(f"OVERSIZE_PACKETS {values['OVERSIZE_PACKETS']} PACKETS_IN "
                             f"{values['PACKETS_IN']} for {len(env.done)} segments")


def reconcile(env, segment, held, holding, span):
    """Move the model's counters to the outcome seen for a segment it could not place.

    Held and joined segments both count as flushed, and only a hold counts as
    held. A segment of a flow that already holds segments may have been held
    or joined, so HELD_SEGMENTS is given as a span.
    """
    modelled = segment.fate in (HOLD, JOIN)
    env.reassembly.counters["FLUSHED_SEGMENTS"] += int(held) - int(modelled)
    counted = int(segment.fate == HOLD)
    low, high = ((1, 1) if not holding else (0, 1)) if held else (0, 0)
    span[0] += low - counted
    span[1] += high - counted


async def check_span(env, span):
    """Counters with HELD_SEGMENTS within the span the reconciled segments leave."""
    values = await env.counters()
    model = env.reassembly.counters["HELD_SEGMENTS"]
    if not model + span[0] <= values["HELD_SEGMENTS"] <= model + span[1]:
        env.fail(f"counter HELD_SEGMENTS {values['HELD_SEGMENTS']}, expected "
                 f"{model + span[0]} to {model + span[1]}")
    env.reassembly.counters["HELD_SEGMENTS"] = values["HELD_SEGMENTS"]
    await check_counters(env, values)


async def send_later(env, flow, start, end, cycles):
    await ClockCycles(env.dut.clk, cycles)
    flow.send(start, end)


async def off_sweep_step(env, flows, delay, appended, length):
    """Hold a segment of a holder, then turn reassembly off around one more segment.

    Returns the swept segment's report slot and the cycle of the write.
    """
    holder, swept = flows
    await env.set_reassembly(True)
    holder.send(48, 56)
    if appended:
        swept.send(48, 56)
    await quiet(env)
    cocotb.start_soon(relax_held(env, env.packets_sent))
    start = 56 if appended else 48
    end = start + length

    # The write lands delay cycles after the segment is offered, or before it
    if delay >= 0:
        swept.send(start, end)
        await ClockCycles(env.dut.clk, delay)
    else:
        cocotb.start_soon(send_later(env, swept, start, end, -delay))
    written = await write_by_hand(env, CTRL, CTRL_SCAN | CTRL_SCRUB | CTRL_ENGINE)

    # The model applies the write after the port handshakes of that cycle
    await ReadOnly()
    env.make_slots(env.reassembly.configure(False, cycle=written))
    await RisingEdge(env.dut.clk)
    await finish_write_by_hand(env)
    await ClockCycles(env.dut.clk, env.build.hole_entries + 16)
    await env.drain(limit=5000)
    await env.check_reassembly_status(f"after the write, delay {delay}")

    expect(holder.slot(48, 56), f"flow {holder.number} flushed", env, held=True)
    if appended:
        expect(swept.slot(48, 56), f"flow {swept.number} flushed", env, held=True)
    swept.send(end, end + 8)
    await env.drain(limit=5000)
    expect(swept.slot(end, end + 8), f"flow {swept.number} after the swept segment",
           env, held=False, gap=False)
    return swept.slot(start, end), written


@cocotb.test()
async def off_at_hold_decision(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 8)
    env = await start(dut, SIGNATURES, hold_limit=LONG_LIMIT, input_pause=0.0,
                      output_pause=0.0)
    env.saturate = True
    outcomes = []
    span = [0, 0]
    number = 130
    # A new entry and an append of one beat, and a new entry of five beats that
    # is still arriving when the write lands
    for appended, length, delays in ((False, 8, range(-4, 7)), (True, 8, range(-4, 7)),
                                     (False, 40, range(0, 9))):
        for delay in delays:
            flows = open_flows(env, rng, (number, number + 1), 200)
            number += 2
            await env.drain()
            slot, written = await off_sweep_step(env, flows, delay, appended, length)
            accepted = slot.segment.first_cycle
            effect = written + WRITE_EFFECT
            held = slot.report["held"]

            # Decided before the write takes effect: held. Accepted after it: not
            # held, unless its flow's flush is not yet pending and it joins. Either
            # for a segment in flight at the write.
            joins = env.build.hole_entries + 8 if appended else 0
            if accepted + HOLD_DECISION < effect:
                allowed = {True}
            elif accepted > effect + joins:
                allowed = {False}
            else:
                allowed = {True, False}
            outcomes.append((accepted - effect, held, slot.segment.fate))
            dut._log.info(f"{'appended' if appended else 'new entry'} of {length} bytes: "
                          f"segment accepted "
                          f"{accepted - effect} cycles after the write took effect, held "
                          f"{held}, model {slot.segment.fate}")
            if held not in allowed:
                env.fail(f"segment {slot.number} accepted {accepted - effect} cycles after "
                         f"the write took effect: held {held}, allowed {sorted(allowed)}")
            reconcile(env, slot.segment, held, appended, span)
    env.check()
    if not {held for _, held, _ in outcomes} >= {True, False}:
        raise AssertionError(f"the sweep never crossed the write: {outcomes}")

    await env.set_reassembly(True)
    await env.drain()
    await check_span(env, span)
    await expect_status(env, "after the sweep", lines=0, descriptors=0, entries=0)


# ============================================================================
# Latency from scanner entry
# ============================================================================

async def watch_released_beats(env, log):
    """Cycle of every released beat that ingress takes."""
    top = env.dut.u_top
    valid = top.reassembly_ingress_release_valid
    ready = top.ingress_reassembly_release_ready
    while True:
        await RisingEdge(env.dut.clk)
        if int(env.dut.rst_n.value) and int(valid.value) and int(ready.value):
            log.append(env.cycle)


@cocotb.test()
async def released_latency(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 9)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.0, latency=(60, 120))
    env.saturate = True
    beat_bytes = env.build.beat_bytes
    placed = [(offset, SIGNATURES[offset % 4].data) for offset in range(60, 800, 45)]
    warm, flow = open_flows(env, rng, (120, 121), 900, placed)
    warm.send(40, 900)
    await env.drain()

    # Held for far longer than the latency figure, then released
    bounds = [100, 170, 240, 330, 400, 520, 700]
    for low, end in zip(bounds, bounds[1:]):
        flow.send(low, end)
    await quiet(env)
    entries = []
    cocotb.start_soon(watch_released_beats(env, entries))
    await ClockCycles(dut.clk, 2000)
    flow.send(40, 100)
    await settle(env, "latency")

    released = [slot for slot in env.done if slot.report["held"]]
    beats = [max(1, math.ceil(len(slot.expected.payload) / beat_bytes)) for slot in released]
    if len(entries) != sum(beats):
        raise AssertionError(f"{len(entries)} released beats taken, expected {sum(beats)}")
    last_beats = [entries[sum(beats[:index + 1]) - 1] for index in range(len(released))]
    latencies = [slot.report_cycle - entry for slot, entry in zip(released, last_beats)]
    trigger = flow.slot(40, 100)
    port = trigger.report_cycle - trigger.last_cycle
    dut._log.info(f"released latencies {latencies}, trigger latency {port}")
    if max(latencies) > LATENCY_HIT or port > LATENCY_HIT:
        raise AssertionError(f"latency above {LATENCY_HIT}: released {latencies}, "
                             f"trigger {port}")
    if min(entries) < trigger.last_cycle + FILL_PENDING:
        raise AssertionError(f"released beat taken {min(entries) - trigger.last_cycle} "
                             f"cycles after the trigger's last beat")


# ============================================================================
# Reset with segments held
# ============================================================================

async def read_by_hand(env, address):
    """Drive one register read from the reset release and return data, answer and cycle."""
    dut = env.dut
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    taken = None
    for cycles in range(1, 200):
        await RisingEdge(dut.clk)
        if taken is None and int(dut.s_axil_arready.value):
            taken = cycles
            dut.s_axil_arvalid.value = 0
        if int(dut.s_axil_rvalid.value):
            data = int(dut.s_axil_rdata.value)
            answer = int(dut.s_axil_rresp.value)
            await RisingEdge(dut.clk)
            env.axil.read_if.r_channel.clear()
            return data, answer, taken
    raise AssertionError("register read after reset not answered in 200 cycles")


@cocotb.test()
async def reset_with_segments_held(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.4)
    env.saturate = True
    largest = env.build.largest_packet
    marker = SIGNATURES[6].data
    flows = open_flows(env, rng, range(140, 145), largest + 400, [(60, marker), (90, marker)])
    for flow in flows[:4]:
        flow.send(60, 90)
        flow.send(90, 130)
    await quiet(env)

    # Reports back up behind a stalled output while a held segment streams in
    env.output_pause = 1.0
    for flow in flows[:4]:
        flow.send(40, 50)
    flows[4].send(60, 60 + largest)
    while env.current is None or env.current[0].flow != flows[4].number or env.beat_index < 300:
        await RisingEdge(dut.clk)
    if not env.reassembly.holes or not env.slots:
        raise AssertionError("nothing held or owed at the reset")
    dut._log.info(f"reset with {len(env.reassembly.holding())} segments held and "
                  f"{len(env.slots)} packets owed")

    # Reset, with a read and a segment waiting from the first cycle after it
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    env.flush()
    env.queue.clear()

    # The tables are loaded again only after the sweep, so this segment matches nothing
    first = Flow(env, 150, stream_text(rng, 80), rng.getrandbits(32))
    first.send(0, 80)
    env.present()
    read = cocotb.start_soon(read_by_hand(env, REASSEMBLY_STATUS))
    dut.rst_n.value = 1
    released = env.cycle
    env.output_pause = 0.4
    status, answer, taken = await read
    dut._log.info(f"REASSEMBLY_STATUS read after reset taken in cycle {taken}: "
                  f"0x{status:08x}")
    if answer != 0 or status != 0:
        raise AssertionError(f"REASSEMBLY_STATUS after reset 0x{status:08x}, answer {answer}")
    waited = await env.wait_init()
    await env.configure()
    await env.reload()
    await env.set_reassembly(True, limit=LONG_LIMIT)
    dut._log.info(f"initialization done after {waited} cycles")

    # The old holes are filled: nothing that was held before the reset leaves
    for flow in flows[:4]:
        flow.send(40, 60)
    fresh = open_flows(env, rng, (146, 147), 300, [(72, marker)])
    for flow in fresh:
        flow.send(72, 100)
    await quiet(env)
    await expect_status(env, "holding after the reset", descriptors=2, entries=2)
    for flow in fresh:
        flow.send(40, 72)
    await settle(env, "after reset")

    expect(first.slot(0, 80), "segment waiting at the reset", held=False)
    if first.slot(0, 80).first_cycle - released > INIT_CYCLES:
        raise AssertionError(f"segment offered at the reset release accepted "
                             f"{first.slot(0, 80).first_cycle - released} cycles later")
    for flow in flows[:4]:
        for offset in (60, 90):
            if flow.slots(offset):
                raise AssertionError(f"flow {flow.number}: segment at {offset} held before "
                                     f"the reset left after it")
    for flow in fresh:
        expect(flow.slot(72, 100), f"flow {flow.number} held after the reset", held=True,
               gap=False)
    expect_counts(env, HELD_SEGMENTS=2, RELEASED_SEGMENTS=2, FLUSHED_SEGMENTS=0)


# ============================================================================
# Updates while segments are held
# ============================================================================

@cocotb.test()
async def swap_and_commit_while_held(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.2, latency=(60, 150))
    env.saturate = True
    env.dram.latency_by_id[RING_ID] = 20
    newcomer = Signature(60, b"added-while-held", record=len(SIGNATURES))
    placed = [(offset, newcomer.data) for offset in (80, 150, 230)]
    flow = open_flows(env, rng, [160], 400, placed + [(60, SIGNATURES[1].data)])[0]
    for offset, end in ((60, 120), (120, 200), (200, 280)):
        flow.send(offset, end)
    await quiet(env)

    # An ADD with commit, a rebuild and SWAP of its class, and a second commit
    newcomer.add_gen = 1
    row, new_row, head = env.table.add(newcomer)
    images = [add_descriptor(env.table, newcomer, row, new_row, head, 1)]
    images += rebuild_descriptors(env.table, newcomer.class_index)
    images.append(descriptor(OP_NOP, FLAG_COMMIT, generation=2))
    env.generations = (0, 1, 2)
    await env.post(images)
    env.generations = (2,)
    await check_map(env)
    await expect_status(env, "ring done while held", descriptors=3, entries=1)

    flow.send(40, 60)
    flow.send(280, 320)
    await settle(env, "updates while held")
    for offset in (60, 120, 200):
        slot = flow.slot(offset)
        expect(slot, f"released at {offset}", held=True, gap=False, generation=2)
        if newcomer.sig_id not in found(slot):
            raise AssertionError(f"segment at {offset}: signature added while held missing")


@cocotb.test()
async def swap_meets_release(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.0, output_pause=0.0, latency=(40, 80))
    env.saturate = True
    env.dram.latency_by_id[RING_ID] = 10
    count = 48
    generation = 0
    mixed = 0
    for round_index, delay in enumerate((0, 60, 150, 300)):
        newcomer = Signature(70 + round_index, b"swap-meets-release-%d" % round_index,
                             record=len(SIGNATURES) + round_index)
        placed = [(offset, newcomer.data) for offset in range(70, 40 + 64 * count, 64)]
        flow = open_flows(env, rng, [170 + round_index], 64 * (count + 2), placed)[0]
        for index in range(count):
            flow.send(104 + 64 * index, 168 + 64 * index)
        await quiet(env)

        # The fill is sent delay cycles after the rebuild, ADD and SWAP are posted
        newcomer.add_gen = generation + 1
        newcomer.class_index = env.table.choose_class(len(newcomer.data))
        images = rebuild_descriptors(env.table, newcomer.class_index)
        swap = images.pop()
        row, new_row, head = env.table.add(newcomer)
        images.append(add_descriptor(env.table, newcomer, row, new_row, head,
                                     generation + 1))
        images.append(swap)
        env.generations = (generation, generation + 1)
        await env.post(images, wait=False)
        await ClockCycles(dut.clk, delay)
        flow.send(40, 104)
        await env.wait_ring()
        generation += 1
        await env.drain()
        env.generations = (generation,)
        await check_map(env)

        # Each released segment takes the generation in force at its entry
        seen = [slot.report["generation"] for slot in env.done
                if slot.expected.flow == flow.number and slot.report["held"]]
        if seen != sorted(seen):
            raise AssertionError(f"round {round_index}: generations out of order {seen}")
        mixed += len(set(seen)) > 1
        dut._log.info(f"round {round_index}: fill {delay} cycles after the post, "
                      f"generations {seen.count(generation - 1)} old and "
                      f"{seen.count(generation)} new")
    await settle(env, "swap meets release")
    if not mixed:
        raise AssertionError("no release met the commit and SWAP")


# ============================================================================
# Output backpressure during releases
# ============================================================================

@cocotb.test()
async def release_under_backpressure(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 13)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      input_pause=0.1, output_pause=0.2)
    env.saturate = True
    marker = SIGNATURES[7].data
    flows = open_flows(env, rng, range(180, 184), 6000,
                       [(offset, marker) for offset in range(100, 5900, 170)])
    others = open_flows(env, rng, range(190, 194), 6000,
                        [(offset, marker) for offset in range(100, 5900, 170)])
    cuts = {}
    for flow in flows:
        bounds = [100]
        while bounds[-1] < 1800:
            bounds.append(bounds[-1] + rng.choice((8, 30, 64, 200, 450, 600)))
        cuts[flow.number] = bounds
        for low, end in zip(bounds[1:], bounds[2:]):
            flow.send(low, end)
    await quiet(env)

    # Fills back to back while the output stalls for long stretches
    waiting = []
    stalls = cocotb.start_soon(output_stalls(
        env, [(1500, 200), (800, 300), (2500, 100), (600, 400)], rng, waiting))
    for index, flow in enumerate(flows):
        bounds = cuts[flow.number]
        flow.send(40, bounds[1])
        other = others[index]
        other.send(40, 240)
    await stalls
    await settle(env, "backpressure")
    dut._log.info(f"released packets owed at the end of each output stall: {waiting}")
    if not any(waiting):
        raise AssertionError("no release met an output stall")
    held = sum(len(bounds) - 2 for bounds in cuts.values())
    expect_counts(env, HELD_SEGMENTS=held, RELEASED_SEGMENTS=held)


# ============================================================================
# Hold decision meeting a timeout flush
# ============================================================================

@cocotb.test()
async def hold_meets_timeout(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 14)
    limit = 400
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=limit, input_pause=0.0,
                      output_pause=0.0)
    env.saturate = True
    span = env.build.hole_entries + 8

    # The model cannot place a segment accepted within the timeout span, so
    # its warning is left out here and the outcome is checked below
    env.reassembly.check_timeout = lambda segment, hole: None
    span_held = [0, 0]
    outcomes = []
    for index, offset in enumerate(range(-6, span + 8, 2)):
        flow = open_flows(env, rng, [200 + index], 200, [(56, SIGNATURES[8].data)])[0]
        await env.drain()
        flow.send(48, 56)
        await quiet(env, 4)
        created = env.reassembly.holes[flow.number].created
        while env.cycle < created + limit + offset - 1:
            await RisingEdge(dut.clk)
        cocotb.start_soon(relax_held(env, env.packets_sent))
        flow.send(56, 64)
        await env.wait_released()

        first = flow.slot(48, 56)
        late = flow.slot(56, 64)
        age = late.segment.first_cycle - created
        held = late.report["held"]
        if age <= limit:
            allowed = {True}
        elif age > limit + span + 1:
            allowed = {False}
        else:
            allowed = {True, False}
        outcomes.append((age, held, late.segment.fate))
        expect(first, f"flow {flow.number} timed out", held=True, gap=True)
        expect(late, f"flow {flow.number} contiguous", gap=False)
        if held not in allowed:
            env.fail(f"flow {flow.number}: segment accepted {age} cycles after the hold "
                     f"decision, held {held}, allowed {sorted(allowed)}")
        if first.report_cycle <= created + limit + 1:
            env.fail(f"flow {flow.number}: flushed {first.report_cycle - created} cycles "
                     f"after the hold decision, HOLD_LIMIT is {limit}")
        reconcile(env, late.segment, held, True, span_held)
    env.check()
    dut._log.info(f"age, held and model fate of the contiguous segment: {outcomes}")
    if not {held for _, held, _ in outcomes} >= {True, False}:
        raise AssertionError(f"the sweep never crossed the timeout: {outcomes}")

    await check_span(env, span_held)
    await expect_status(env, "after the timeouts", lines=0, descriptors=0, entries=0)
