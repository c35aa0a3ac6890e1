# ============================================================================
# test_ingress.py : ingress and flow context against the Python model
# ============================================================================

import cocotb
from cocotb.triggers import RisingEdge

from dmsn_tb import watchdog
from ingress_env import IngressEnv
from ingress_model import Beat, segment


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
    env = await started(dut, 6000, valid_rate=1.0, credit_rate=1.0, report_beat_rate=0.0)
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
    env = await started(dut, 20000, valid_rate=1.0, credit_rate=1.0, report_beat_rate=0.0)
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
                        report_beat_rate=0.05)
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
    env = await started(dut, 12000, valid_rate=1.0, credit_rate=0.0, report_beat_rate=0.0)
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
    for _ in range(8 * build.tags):
        await RisingEdge(dut.clk)
    assert len(env.packets) - before == build.tags, \
        f"{len(env.packets) - before} packets taken with {build.tags} tags"
    env.hold_release = False
    await env.drain()
    env.check()
