# ============================================================================
# test_ingress.py : ingress and flow context against the Python model
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from dmsn_tb import watchdog
from ingress_env import IngressEnv
from ingress_model import FULL_SEQ, HOLE_HOLD, HOLE_REFUSE_JOIN, Beat, segment


def text(random, length):
    return bytes(random.choice(b"abcdefghijKLMNOPQRST0123456789") for _ in range(length))


async def started(dut, budget, **options):
    env = IngressEnv(dut, **options)
    cocotb.start_soon(watchdog(dut.clk, env.build.flows + budget))
    await env.start()
    return env


# ============================================================================
# Flow context read after write
# ============================================================================

@cocotb.test()
async def one_beat_segments_back_to_back(dut):
    """Short segments of one flow at the highest rate the input takes."""
    env = await started(dut, 6000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 8))
    build = env.build
    random = env.random
    size = build.beat_bytes

    # Runs of one-beat segments on one flow, then two and three flows interleaved
    seq = 1000
    for _ in range(12):
        payload = text(random, random.randint(1, size))
        env.send(segment(build, payload, flow=5, seq=seq))
        seq += len(payload)
    seqs = {7: 50, 8: 900, 9: 0xFFFFFFF0}
    for round_index in range(30):
        flow = (7, 8, 7, 9, 8, 7)[round_index % 6]
        payload = text(random, random.randint(0, size))
        env.send(segment(build, payload, flow=flow, seq=seqs[flow]))
        seqs[flow] = (seqs[flow] + len(payload)) & 0xFFFFFFFF
    # Three in a row on one flow after a longer one
    payload = text(random, 3 * size + 5)
    env.send(segment(build, payload, flow=11, seq=0))
    seq = len(payload)
    for _ in range(3):
        payload = text(random, size)
        env.send(segment(build, payload, flow=11, seq=seq))
        seq += len(payload)

    await env.drain()
    env.check()
    assert env.model.counts["SEQUENCE_GAPS"] == 0


@cocotb.test()
async def gaps_and_short_segments(dut):
    """Sequence gaps, restarts, empty and short segments, partial last beats."""
    env = await started(dut, 12000)
    build = env.build
    random = env.random
    seqs = {}
    for _ in range(160):
        flow = random.choice((1, 2, 3, 40))
        length = random.choice((0, 1, 2, 3, 7, 15, 16, 17, 62, 63, 64, 65, 100, 130))
        seq = seqs.get(flow, random.getrandbits(32))
        if random.random() < 0.15:
            seq = (seq + random.randint(1, 50)) & 0xFFFFFFFF
        payload = text(random, length)
        env.send(segment(build, payload, flow=flow, seq=seq))
        seqs[flow] = (seq + length) & 0xFFFFFFFF
    await env.drain()
    env.check()
    assert env.model.counts["SEQUENCE_GAPS"] > 0


@cocotb.test()
async def stream_flag_and_flow_range(dut):
    """Stream clear leaves the context alone; a flow out of range is a fault."""
    env = await started(dut, 6000)
    build = env.build
    random = env.random
    env.send(segment(build, text(random, 40), flow=3, seq=10))
    env.send(segment(build, text(random, 30), flow=3, seq=77, stream=False))
    env.send(segment(build, text(random, 20), flow=3, seq=50))
    env.send(segment(build, text(random, 20), flow=build.flows, seq=0))
    env.send(segment(build, text(random, 20), flow=0xFFFF, seq=0, stream=False))
    env.send(segment(build, text(random, 20), flow=build.flows + 3, seq=70))
    env.send(segment(build, text(random, 25), flow=3, seq=70))
    await env.drain()
    env.check()
    assert env.model.fault_beats == 2
    assert env.model.starts[2]["carried"] == 40


@cocotb.test()
async def beat_faults(dut):
    """tkeep faults, holes, tuser changes and eos faults."""
    env = await started(dut, 8000)
    build = env.build
    random = env.random
    size = build.beat_bytes
    full = (1 << size) - 1
    seq = 0
    for index in range(60):
        payload = text(random, random.randint(2 * size, 5 * size))
        beats = segment(build, payload, flow=6, seq=seq)
        kind = index % 6
        target = random.randrange(len(beats) - 1)
        if kind == 0:
            beats[target].keep = full & ~(1 << random.randrange(size))
        elif kind == 1:
            beats[-1].keep = full ^ (1 << random.randrange(size - 1))
            beats[-1].keep |= 1 << (size - 1)
        elif kind == 2:
            beats[target + 1].seq ^= 1 << random.randrange(32)
        elif kind == 3:
            beats[target + 1].groups ^= 1 << random.randrange(16)
        elif kind == 4:
            beats[target].eos = True
        else:
            beats[-1].eos = False
        env.send(beats)
        seq += len(payload)
    # A last beat with no keep bits, and a hole right at byte 0
    env.send([Beat(bytes(size), 0, True, flow=6, seq=0, stream=True)])
    env.send([Beat(bytes(range(size)), full & ~1, True, flow=6, seq=0, stream=True)])
    await env.drain()
    env.check()
    assert env.model.fault_beats >= 60


@cocotb.test()
async def oversize_packet(dut):
    """A packet past the largest size is cut once and leaves its context invalid."""
    env = await started(dut, 16000, valid_rate=0.9)
    build = env.build
    random = env.random
    env.send(segment(build, text(random, 100), flow=9, seq=0))
    big = text(random, build.largest_packet + 3 * build.beat_bytes + 5)
    env.send(segment(build, big, flow=9, seq=100))
    env.send(segment(build, text(random, 50), flow=9, seq=100 + len(big)))
    env.send(segment(build, text(random, build.largest_packet), flow=10, seq=0))
    env.send(segment(build, text(random, 10), flow=10, seq=build.largest_packet))
    await env.drain()
    env.check()
    assert env.model.counts["OVERSIZE_PACKETS"] == 1
    assert env.model.starts[2]["carried"] == 0 and env.model.starts[2]["gap"] == 0
    assert env.model.starts[4]["carried"] == 63


# ============================================================================
# History buffer full
# ============================================================================

@cocotb.test()
async def history_full_first_beat(dut):
    """A first beat opens two lines, so one free line must hold it back."""
    env = await started(dut, 20000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 8))
    build = env.build
    random = env.random
    lines = build.history_lines
    env.hold_release = True

    # Fill all but one line with stream packets of 9 lines (8 payload lines)
    per_packet = 9
    packets = (lines - 1) // per_packet
    seq = 0
    for _ in range(packets):
        payload = text(random, 8 * 64)
        env.send(segment(build, payload, flow=2, seq=seq))
        seq += len(payload)
    left = lines - packets * per_packet
    if left > 1:
        payload = text(random, (left - 2) * 64)
        env.send(segment(build, payload, flow=2, seq=seq))
        seq += len(payload)
    await env.wait_idle()
    assert env.tb_free_lines == 1, f"{env.tb_free_lines} lines left"

    # A stream packet waits at its first beat while one line is free
    payload = text(random, 3 * 64)
    env.send(segment(build, payload, flow=2, seq=seq))
    for _ in range(60):
        await RisingEdge(dut.clk)
    assert env.current is not None and not env.tb_in_packet, "first beat taken with one line"
    assert env.blocked_first > 50

    # One more line lets the first beat in, and the packet stops at its next line
    env.extra_free.append(1)
    for _ in range(60):
        await RisingEdge(dut.clk)
    assert env.tb_in_packet, "first beat not taken with two free lines"
    assert env.tb_free_lines == 0

    env.hold_release = False
    await env.drain()
    env.check()


@cocotb.test()
async def random_traffic(dut):
    """Mixed traffic with stalls everywhere, scan enable and map changes."""
    env = await started(dut, 60000, valid_rate=0.7, credit_rate=0.5, release_delay=(2, 200),
                        event_delay=(1, 120))
    build = env.build
    random = env.random
    size = build.beat_bytes
    full = (1 << size) - 1
    seqs = {}
    for index in range(400):
        flow = random.choice((0, 1, 2, 3, 4, 5, build.flows - 1))
        length = random.choice((0, 1, random.randint(1, size), random.randint(1, 70),
                                random.randint(1, 300)))
        seq = seqs.get(flow, random.getrandbits(32))
        if random.random() < 0.05:
            seq = random.getrandbits(32)
        stream = random.random() < 0.85
        if random.random() < 0.03:
            flow = build.flows + random.randint(0, 10)
        payload = text(random, length)
        beats = segment(build, payload, flow=flow, seq=seq, stream=stream,
                        groups=random.getrandbits(16))
        if random.random() < 0.05 and len(beats) > 1:
            beats[random.randrange(len(beats) - 1)].keep = full >> 1
        if random.random() < 0.03:
            beats[-1].eos = False
        env.send(beats)
        seqs[flow] = (seq + length) & 0xFFFFFFFF

    # Generation, map and first-match mode change at random cycles
    while len(env.queue) > 20:
        await RisingEdge(dut.clk)
        if random.random() < 0.02:
            env.generation = random.getrandbits(64)
            env.filter_map = random.getrandbits(build.filter_bits * build.classes)
            env.first_match ^= 1

    # Scan enable cleared mid-packet lets that packet finish only
    env.send(segment(build, text(random, 10 * size), flow=1, seq=seqs.get(1, 0)))
    env.send(segment(build, text(random, 10), flow=4, seq=0, stream=False))
    while not env.tb_in_packet:
        await RisingEdge(dut.clk)
    env.scan_enable = 0
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert not env.tb_in_packet and env.current is not None, "scan enable did not hold the input"
    env.scan_enable = 1
    await env.drain()
    env.check()
    assert env.stalls > 0


# ============================================================================
# Collector credits and packet tags
# ============================================================================

@cocotb.test()
async def credit_and_tag_limits(dut):
    """The input stops at the collector's depth and at the last free tag."""
    env = await started(dut, 12000, valid_rate=1.0, credit_rate=0.0, event_delay=(1, 8))
    build = env.build
    random = env.random

    # No credit returned: exactly the collector's depth of beats goes in
    env.send(segment(build, text(random, 3 * build.collector_depth * build.beat_bytes),
                     flow=1, seq=0))
    for _ in range(3 * build.collector_depth):
        await RisingEdge(dut.clk)
    assert env.accepted_beats == build.collector_depth, \
        f"{env.accepted_beats} beats taken with {build.collector_depth} credits"
    env.credit_rate = 0.3
    await env.wait_idle()

    # No release: exactly the free tags' worth of packets go in
    env.credit_rate = 1.0
    await env.drain()
    env.hold_release = True
    before = len(env.packets)
    for index in range(build.tags + 5):
        env.send(segment(build, text(random, random.randint(0, 6)), flow=2, seq=index,
                         stream=False))
    # A packet may wait for the whole of its report charge to be repaid
    for _ in range((build.report_beats_max + 4) * build.tags):
        await RisingEdge(dut.clk)
    assert len(env.packets) - before == build.tags, \
        f"{len(env.packets) - before} packets taken with {build.tags} tags"
    env.hold_release = False
    await env.drain()
    env.check()


# ============================================================================
# Reassembly: hold decisions against a stub of the buffer
# ============================================================================

def reassembly_on(env, **settings):
    env.settings.enable = True
    for name, value in settings.items():
        setattr(env.settings, name, value)


def segments(build, random, flow, seq, lengths):
    """Consecutive segments of one flow, as (seq, beats) pairs."""
    out = []
    for length in lengths:
        out.append((seq, segment(build, text(random, length), flow=flow, seq=seq)))
        seq = (seq + length) & 0xFFFFFFFF
    return out, seq


@cocotb.test()
async def short_held_segments_back_to_back(dut):
    """Held one-beat segments leave no gap in tags or lines."""
    env = await started(dut, 20000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 8))
    build = env.build
    random = env.random
    size = build.beat_bytes
    reassembly_on(env)

    # Open three flows in sequence
    ends = {}
    for flow in (3, 4, 5):
        parts, ends[flow] = segments(build, random, flow, 1000 * flow, [2 * size])
        env.send(parts[0][1])

    # Short segments of each flow arrive ahead of a missing one, interleaved
    # with in-sequence packets of flow 6, every packet at the highest rate
    missing = {}
    held = {}
    parts6, seq6 = segments(build, random, 6, 0, [random.randint(1, size) for _ in range(12)])
    for flow in (3, 4, 5):
        gap = random.randint(1, size)
        missing[flow] = (ends[flow], gap)
        held[flow], ends[flow] = segments(build, random, flow, (ends[flow] + gap) & 0xFFFFFFFF,
                                          [random.randint(1, size) for _ in range(3)])
    in_sequence = iter(parts6)
    for index in range(3):
        for flow in (3, 4, 5):
            env.send(held[flow][index][1])
            env.send(next(in_sequence)[1])
    for _, beats in in_sequence:
        env.send(beats)
    await env.wait_idle()
    assert env.model.counts["HELD_SEGMENTS"] == 9
    assert len(env.stub.entries) == 3

    # The missing segments fill every hole, and the held ones follow in order
    for flow in (5, 3, 4):
        seq, gap = missing[flow]
        env.send(segment(build, text(random, gap), flow=flow, seq=seq))
        env.send(segment(build, text(random, size), flow=flow, seq=ends[flow]))
        ends[flow] = (ends[flow] + size) & 0xFFFFFFFF
    await env.drain()
    env.check()
    # The segment right behind each fill waits for the release decision, so
    # it never joins and is scanned after the released ones with carry
    counts = env.model.counts
    joins = [request["op"] for request in env.model.holds].count(1)
    assert joins == 0
    assert counts["RELEASED_SEGMENTS"] == 9 and counts["FLUSHED_SEGMENTS"] == 0
    assert counts["SEQUENCE_GAPS"] == 0
    released = [start for start in env.model.starts if start["held"]]
    assert len(released) == 9 and all(start["carried"] > 0 for start in released)


@cocotb.test()
async def hold_and_refuse_decisions(dut):
    """Hold new and append, second hole, window, room and entry limits."""
    env = await started(dut, 40000, valid_rate=0.9)
    build = env.build
    random = env.random
    reassembly_on(env, hold_window=500)
    seqs = {}

    def send(flow, offset, length):
        seq = (seqs[flow] + offset) & 0xFFFFFFFF
        env.send(segment(build, text(random, length), flow=flow, seq=seq))
        return (seq + length) & 0xFFFFFFFF

    for flow in range(1, 8):
        start = random.getrandbits(32)
        env.send(segment(build, text(random, 30), flow=flow, seq=start))
        seqs[flow] = (start + 30) & 0xFFFFFFFF
    await env.wait_idle()

    # Flow 1: held, appended, then a second hole refuse-joins and flushes
    end = send(1, 40, 20)
    env.send(segment(build, text(random, 25), flow=1, seq=end))
    env.send(segment(build, text(random, 10), flow=1, seq=(end + 25 + 7) & 0xFFFFFFFF))
    await env.wait_idle()

    # Flow 2: ahead beyond the window with a hole refuse-joins; flow 3 with
    # nothing held is scanned as with reassembly off
    send(2, 10, 50)
    send(2, 5000, 10)
    send(3, 5000, 10)
    await env.wait_idle()

    # Flow 6: a scanned segment runs past the held start and flushes it
    send(6, 10, 15)
    send(6, 0, 30)
    await env.wait_idle()

    # No room: flow 4 is refused and restarted, flow 5's contiguous segment
    # is refused and joins a flush of what it held
    env.settings.room_new = False
    send(4, 60, 40)
    await env.wait_idle()
    env.settings.room_new = True
    end = send(5, 3, 12)
    await env.wait_idle()
    env.settings.room_append = False
    env.send(segment(build, text(random, 12), flow=5, seq=end))
    await env.wait_idle()
    env.settings.room_append = True

    # Every hole entry taken: the next flow is refused
    base = 8
    for index in range(build.hole_entries):
        flow = base + index
        env.send(segment(build, text(random, 8), flow=flow, seq=100))
        env.send(segment(build, text(random, 8), flow=flow, seq=120))
    env.send(segment(build, text(random, 8), flow=7, seq=seqs[7]))
    seqs[7] = (seqs[7] + 8) & 0xFFFFFFFF
    await env.wait_idle()
    assert len(env.stub.entries) == build.hole_entries
    send(7, 9, 4)
    await env.wait_idle()

    # Holes filled, so the entries come back
    for index in range(build.hole_entries):
        env.send(segment(build, text(random, 12), flow=base + index, seq=108))
    await env.drain()
    env.check()
    counts = env.model.counts
    ops = [request["op"] for request in env.model.holds]
    assert ops.count(2) == 3, f"refuse-joins {ops}"
    assert counts["REFUSED_HOLDS"] == 5, counts
    assert counts["FLUSHED_SEGMENTS"] == 8 and counts["RELEASED_SEGMENTS"] == build.hole_entries
    assert [request["fill"] for request in env.model.release_requests].count(0) == 1


@cocotb.test()
async def behind_and_zero_byte_rows(dut):
    """Duplicates, keepalives and overlaps leave the context where it was."""
    env = await started(dut, 20000)
    build = env.build
    random = env.random
    reassembly_on(env, hold_window=1000)
    flow = 9
    seq = 5000
    env.send(segment(build, text(random, 100), flow=flow, seq=seq))
    seq += 100

    # Behind, ending at or before the expected sequence: unchanged
    env.send(segment(build, text(random, 40), flow=flow, seq=seq - 60))
    env.send(segment(build, text(random, 60), flow=flow, seq=seq - 60))
    # Zero bytes off sequence: unchanged
    env.send(segment(build, b"", flow=flow, seq=seq - 1))
    env.send(segment(build, b"", flow=flow, seq=seq + 77))
    # In sequence again, with the carried bytes
    env.send(segment(build, text(random, 50), flow=flow, seq=seq))
    seq += 50
    # Behind and ending after the expected sequence: started at its end
    env.send(segment(build, text(random, 80), flow=flow, seq=seq - 30))
    seq += 50
    env.send(segment(build, text(random, 20), flow=flow, seq=seq))
    seq += 20
    # Behind by more than the window: as with reassembly off
    env.send(segment(build, text(random, 20), flow=flow, seq=seq - 4000))
    seq -= 3980
    env.send(segment(build, text(random, 20), flow=flow, seq=seq))
    await env.drain()
    env.check()
    starts = env.model.starts
    assert [start["gap"] for start in starts] == [0, 1, 1, 1, 1, 0, 1, 0, 1, 0]
    assert starts[5]["carried"] == 63 and starts[7]["carried"] == 63
    assert starts[9]["carried"] == 20
    assert not env.model.holds


@cocotb.test()
async def released_beats_through_arbiter(dut):
    """Releases win the packet boundary, take the map in force, and carry
    the oversize flag; a segment offered right behind its trigger waits for
    the release decision and is scanned after the release."""
    env = await started(dut, 60000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 8))
    build = env.build
    random = env.random
    size = build.beat_bytes
    reassembly_on(env)

    # Flow 2 holds an oversize segment and a short one after it
    env.send(segment(build, text(random, 50), flow=2, seq=0))
    big = text(random, build.largest_packet + 2 * size + 3)
    env.send(segment(build, big, flow=2, seq=70))
    env.send(segment(build, text(random, 30), flow=2, seq=70 + len(big)))
    await env.wait_idle()
    env.generation = 77
    env.filter_map = random.getrandbits(build.filter_bits * build.classes)

    # The fill, then at once a segment of the same flow and traffic of
    # other flows, all of which wait for the release
    env.send(segment(build, text(random, 20), flow=2, seq=50))
    env.send(segment(build, text(random, 7), flow=2, seq=70 + len(big) + 30))
    for index in range(20):
        env.send(segment(build, text(random, random.randint(1, 3 * size)), flow=20 + index % 3,
                         seq=0, stream=index % 2 == 0))
    await env.drain()
    env.check()
    counts = env.model.counts
    assert counts["OVERSIZE_PACKETS"] == 1
    assert counts["RELEASED_SEGMENTS"] == 2, counts
    assert [request["op"] for request in env.model.holds] == [0, 0]
    released = [index for index, start in enumerate(env.model.starts) if start["held"]]
    assert env.model.ends[released[0]]["oversize"] == 1
    assert env.model.starts[released[1]]["carried"] == 0
    assert all(env.model.starts[index]["generation"] == 77 for index in released)
    assert env.waited_for_release > 0


@cocotb.test()
async def reordered_traffic(dut):
    """Flows whose segments arrive locally out of order, with stalls."""
    env = await started(dut, 80000, valid_rate=0.8, credit_rate=0.6, release_delay=(2, 100),
                        event_delay=(1, 80))
    build = env.build
    random = env.random
    reassembly_on(env, hold_window=4000)
    flows = {flow: random.getrandbits(32) for flow in (1, 2, 3, 4, 5, 6)}
    pending = []
    for _ in range(120):
        flow = random.choice(list(flows))
        length = random.choice((0, 1, 7, 40, 64, 100, 3 * build.beat_bytes))
        pending.append(segment(build, text(random, length), flow=flow, seq=flows[flow]))
        flows[flow] = (flows[flow] + length) & 0xFFFFFFFF
    for index in range(0, len(pending) - 3, 3):
        if random.random() < 0.5:
            pending[index], pending[index + 2] = pending[index + 2], pending[index]
    for beats in pending:
        env.send(beats)
    await env.drain()
    env.check()
    assert env.model.counts["HELD_SEGMENTS"] > 0


@cocotb.test()
@cocotb.parametrize(switch=("on", "off"), offset=list(range(-3, 4)))
async def enable_switch(dut, switch, offset):
    """Reassembly switched on or off a few cycles around the first beat of a
    segment held ahead, with a second segment of the flow right behind it.

    Each segment is classed with the enable driven in the cycle that accepts
    its first beat, never with the enable of a later cycle.
    """
    env = await started(dut, 10000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 4))
    flow = 200
    for beats in ((1, 1), (1, 2), (2, 1), (2, 2)):
        for apart in (False, True):
            flow += 1
            await segments_around_switch(env, flow, switch == "on", offset, beats, apart)
    await env.drain()
    env.check()


async def segments_around_switch(env, flow, turn_on, offset, beats, apart):
    build = env.build
    random = env.random
    size = build.beat_bytes
    env.settings.enable = not turn_on

    # Context of the flow, then a quiet spell longer than the enable history
    start = random.getrandbits(32)
    env.send(segment(build, text(random, 2 * size), flow=flow, seq=start))
    await env.wait_idle()
    expected = (start + 2 * size) & FULL_SEQ

    # First segment ahead of a hole, second right after it or ahead of its end
    hole = random.randint(1, size)
    lengths = [random.randint(1, size) if count == 1 else random.randint(size + 1, 2 * size)
               for count in beats]
    first_seq = (expected + hole) & FULL_SEQ
    first_end = (first_seq + lengths[0]) & FULL_SEQ
    second_seq = (first_end + (random.randint(1, size) if apart else 0)) & FULL_SEQ
    stimulus = (segment(build, text(random, lengths[0]), flow=flow, seq=first_seq)
                + segment(build, text(random, lengths[1]), flow=flow, seq=second_seq))

    # The first beat is offered at the planned cycle, when the input is ready
    planned = env.cycle + 8
    switched = planned + offset
    env.at(planned, lambda: env.send(stimulus))
    env.at(switched, lambda: setattr(env.settings, "enable", turn_on))
    records = []
    while len(records) < 2:
        await RisingEdge(env.dut.clk)
        records = [record for record in env.first_beats
                   if record["flow"] == flow and record["seq"] in (first_seq, second_seq)
                   and not record["released"]]
    await env.wait_idle()
    first, second = records
    assert first["cycle"] == planned, \
        f"first beat accepted in cycle {first['cycle']}, planned for {planned}"

    # Classes by the enable of each first beat's acceptance cycle
    first_on = turn_on if first["cycle"] >= switched else not turn_on
    second_on = turn_on if second["cycle"] >= switched else not turn_on
    assert (first["enable"], second["enable"]) == (first_on, second_on), \
        "enable at acceptance differs from the plan"
    if first_on:
        second_op = HOLE_HOLD if second_on and not apart else HOLE_REFUSE_JOIN
    else:
        second_op = HOLE_HOLD if second_on and apart else None
    want = (HOLE_HOLD if first_on else None, second_op)
    seen = (first.get("seen"), second.get("seen"))
    env.dut._log.info("flow %d: switched in cycle %d, first beats in cycles %d and %d, ops %s",
                      flow, switched, first["cycle"], second["cycle"], seen)
    assert seen == want, (
        f"flow {flow}, reassembly {'on' if turn_on else 'off'} from cycle {switched}, first "
        f"beats in cycles {first['cycle']} and {second['cycle']}: stage 3 ops {seen}, "
        f"expected {want}")

    # Fill the one hole left, if any, and every entry drains
    if first_on and second_on and not apart:
        env.send(segment(build, text(random, hole), flow=flow, seq=expected))
    elif not first_on and second_on and apart:
        gap = (second_seq - first_end) & FULL_SEQ
        env.send(segment(build, text(random, gap), flow=flow, seq=first_end))
    await env.wait_idle()
    assert not env.stub.entries, f"flow {flow} still holds {env.stub.entries}"


# ============================================================================
# Rate match: report charges, lowerings and settlements
# ============================================================================

@cocotb.test()
async def report_charges(dut):
    """Lowerings and settlements meet charges pending, unpaid, part paid,
    paid and diverted, and tready follows the unpaid total every cycle."""
    env = await started(dut, 60000, valid_rate=1.0, credit_rate=1.0, event_delay=(1, 4))
    build = env.build
    random = env.random
    size = build.beat_bytes
    stats = env.charges.stats

    # Pairs of one-beat packets after a quiet spell. On the large build the
    # second charge is taken before the first reaches stage 3.
    seq = 0
    for _ in range(12):
        for _ in range(2):
            payload = text(random, random.randint(1, size))
            env.send(segment(build, payload, flow=30, seq=seq))
            seq += len(payload)
        await env.wait_idle(settle=2 * build.report_beats_max)

    # One-beat packets at the highest rate
    for _ in range(80):
        payload = text(random, random.randint(1, size))
        env.send(segment(build, payload, flow=30, seq=seq))
        seq += len(payload)
    await env.wait_idle()

    # Longer packets keep the input busy, so charges behind the oldest are
    # still whole when their events arrive
    env.event_delay = (1, 12)
    for _ in range(60):
        payload = text(random, random.randint(2 * size, 8 * size))
        env.send(segment(build, payload, flow=31, seq=seq))
        seq += len(payload)
    await env.wait_idle()

    # Events due on a common period, so that lowerings and settlements meet
    env.event_period = 4 * build.report_beats_max
    for _ in range(40):
        payload = text(random, random.randint(1, 2 * size))
        env.send(segment(build, payload, flow=31, seq=seq))
        seq += len(payload)
    await env.wait_idle()
    env.event_period = 1

    # Sparse input and late events, which find the charge already repaid
    env.valid_rate = 0.1
    env.event_delay = (2 * build.report_beats_max, 6 * build.report_beats_max)
    for _ in range(40):
        payload = text(random, random.randint(1, 3 * size))
        env.send(segment(build, payload, flow=32, seq=seq))
        seq += len(payload)
    await env.wait_idle()

    # Segments held ahead of a missing one are diverted, then filled
    env.valid_rate = 1.0
    env.event_delay = (1, 20)
    reassembly_on(env)
    start = 5000
    env.send(segment(build, text(random, 2 * size), flow=33, seq=start))
    start += 2 * size
    missing = random.randint(1, size)
    held, end = segments(build, random, 33, start + missing,
                         [random.randint(1, size) for _ in range(8)])
    for _, beats in held:
        env.send(beats)
    await env.wait_idle()
    env.send(segment(build, text(random, missing), flow=33, seq=start))
    env.send(segment(build, text(random, size), flow=33, seq=end))
    await env.drain()

    # Reassembly turned off with one-beat packets waiting, so the longer gap
    # still holds for the first of them
    env.settings.enable = False
    for _ in range(6):
        env.send(segment(build, text(random, size), flow=34, seq=0, stream=False))
    await env.drain()
    env.check()

    for name in ("lower_unpaid", "settle_unpaid", "lower_after_paid", "settle_after_paid",
                 "refund_after_part_paid", "event_with_repayment", "repayment_lost",
                 "pending_repaid", "diverted_refund", "lower_with_settle"):
        assert stats[name] > 0, f"no case of {name}: {dict(stats)}"
    assert stats["event_with_repayment"] > stats["repayment_lost"], \
        f"no event left its charge unpaid in a repaying cycle: {dict(stats)}"
    # Only the large build's allowance leaves a younger charge unpaid when an
    # event pays the oldest, which tells a lost repayment from one passed on
    if build.name == "large":
        assert stats["two_pending"] > 0, f"never two charges pending: {dict(stats)}"
        assert stats["repayment_lost_before_younger"] > 0, dict(stats)
    assert env.gaps["after_disable"] > 0 and env.gaps["packet"] > 0, dict(env.gaps)
    assert env.model.counts["RELEASED_SEGMENTS"] == 8
