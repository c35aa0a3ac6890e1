# ============================================================================
# test_reassembly.py : reassembly buffer against the Python model
# ============================================================================

import cocotb

from dmsn_tb import watchdog
from reassembly_env import ReassemblyEnv
from reassembly_model import HOLE_HOLD, HOLE_JOIN, LATE_HOLD_CYCLES, SEQ_MASK, Segment, build_of


def text(random, length):
    return bytes(random.choice(b"abcdefghijKLMNOPQRST0123456789") for _ in range(length))


def run_of(random, flow, seq, lengths):
    """Contiguous segments of one flow from seq."""
    segments = []
    for length in lengths:
        segments.append(Segment(flow, seq, text(random, length)))
        seq = (seq + length) & SEQ_MASK
    return segments


async def started(dut, budget, **options):
    env = ReassemblyEnv(dut, **options)
    cocotb.start_soon(watchdog(dut.clk, budget))
    await env.start()
    return env


def released_order(env):
    return [(segment.flow, segment.seq, fill) for segment, fill in env.released]


# ============================================================================
# Directed sequences
# ============================================================================

@cocotb.test()
async def hold_append_fill(dut):
    """A hole filled in two pieces releases the held segments in order as a fill."""
    env = await started(dut, 20000)
    random = env.random
    size = env.build.beat_bytes
    first, late_a, late_b, held, appended, tail = run_of(
        random, 5, 1000, (100, 30, 2 * size, 70, 3 * 64 + 5, size))
    for segment in (first, held, appended, late_a):
        env.send(segment)
    await env.wait_idle()
    assert env.model.entries and not env.released, "partial fill released the hole"
    env.send(late_b)
    env.send(tail)
    await env.drain()
    assert env.counts["hold"] == 1 and env.counts["append"] == 1
    expected = [(5, held.seq, True), (5, appended.seq, True)]
    # With the shortest withhold the tail is accepted before the fill decision
    if env.build.withhold <= 3:
        expected.append((5, tail.seq, True))
    assert released_order(env) == expected


@cocotb.test()
async def flush_when_passed(dut):
    """An overlapping segment that passes the hole start flushes the held segments."""
    env = await started(dut, 20000)
    random = env.random
    base, held = run_of(random, 9, 0xFFFFFF00, (0x80, 0x40))
    held = Segment(9, (held.seq + 0x20) & SEQ_MASK, text(random, 50))
    overlap = Segment(9, base.tcp_end, text(random, 0x60))
    env.send(base)
    env.send(held)
    env.send(overlap)
    await env.drain()
    assert released_order(env) == [(9, held.seq, False)]
    assert env.counts["flush_release"] == 1


@cocotb.test()
async def refuse_join_and_join(dut):
    """A second hole joins a flush of its flow; a segment in flight joins a release."""
    env = await started(dut, 30000)
    random = env.random
    base, late, held = run_of(random, 3, 500, (40, 40, 40))
    second_hole = Segment(3, held.tcp_end + 10, text(random, 20))
    env.send(base)
    env.send(held)
    env.send(second_hole)
    await env.drain()
    assert env.counts["refuse_join"] == 1
    assert released_order(env) == [(3, held.seq, False), (3, second_hole.seq, False)]

    # The fill decision is taken four stages after the last beat, so the next
    # segment of the flow can already be in flight and must join the release
    base, late, held, after = run_of(random, 4, 7000, (16, 8, 24, 8))
    env.send(base)
    env.send(held)
    env.send(late)
    env.send(after)
    await env.drain()
    if env.build.withhold <= 3:
        assert env.counts["join"] >= 1, "no segment joined a release"
    assert (4, after.seq, True) in released_order(env) or env.build.withhold > 3


@cocotb.test()
async def timeout_flush(dut):
    """An entry older than HOLD_LIMIT is flushed by the age scan."""
    env = await started(dut, 20000, hold_limit=300)
    random = env.random
    base, lost, held, more = run_of(random, 7, 123456, (30, 30, 30, 30))
    env.send(base)
    env.send(held)
    env.send(more)
    await env.drain()
    assert env.counts["timeout"] == 1
    assert released_order(env) == [(7, held.seq, False), (7, more.seq, False)]
    # The flow continues in step after the flush
    env.send(Segment(7, more.tcp_end, text(random, 30)))
    await env.drain()
    assert env.contexts[7] == (more.tcp_end + 30) & SEQ_MASK


@cocotb.test()
async def timeout_at_largest_limits(dut):
    """HOLD_LIMIT at 0xFFFFFFFF and just below it still flushes within its bounds."""
    build = build_of(dut)
    entries = build.hole_entries
    env = await started(dut, (entries + 1) * (8 * entries + 400))
    random = env.random
    largest = (1 << 32) - 1

    # The limits step down from 0xFFFFFFFF over one scan period, so the scan's
    # visits meet the limit at every offset. Time is skipped to a few scan
    # periods before the limit, and the model counts the skipped cycles into
    # the entry's age.
    for step in range(entries + 1):
        limit = largest - step
        env.hold_limit = limit
        flow = step + 1
        base, lost, held = run_of(random, flow, random.getrandbits(32), (20, 20, 20))
        env.send(base)
        env.send(held)
        await env.wait_idle()
        assert [entry.flow for entry in env.model.entries.values()] == [flow]
        entry = next(iter(env.model.entries.values()))
        age = env.cycle - entry.created
        skip = limit - 2 * entries - 16 - age
        await env.skip(skip - skip % entries)

        for _ in range(4 * entries + 32):
            if env.timeouts:
                break
            await env.wait_cycles(1)
        assert env.timeouts, f"HOLD_LIMIT {limit:#x}: no timeout flush"
        (timed_out, delay), = env.timeouts
        env.timeouts.clear()
        dut._log.info("HOLD_LIMIT %#x flushed %d cycles after the hold", limit, delay)
        assert timed_out == flow
        assert limit + 1 <= delay <= limit + entries + 8, \
            f"HOLD_LIMIT {limit:#x}: flushed {delay} cycles after the hold"
        await env.drain()
        assert released_order(env)[-1] == (flow, held.seq, False)
    assert env.counts["timeout"] == entries + 1


@cocotb.test()
async def disable_flushes_all(dut):
    """Turning reassembly off flushes every entry, including one made in that cycle."""
    env = await started(dut, 30000)
    random = env.random
    flows = range(1, 1 + min(3, env.build.hole_entries))
    for flow in flows:
        base, lost, held = run_of(random, flow, flow * 1000, (20, 20, 20))
        env.send(base)
        env.send(held)
    await env.wait_idle()
    assert len(env.model.entries) == len(flows)
    env.enable = 0
    await env.drain()
    assert env.counts["flush_all"] == len(flows)
    env.enable = 1

    # Turn it off in the cycle the next hold is applied
    base, lost, held = run_of(random, 2, 90000, (20, 20, 20))
    env.send(base)
    env.disable_on_hold = True
    env.send(held)
    await env.drain()
    assert env.counts["flush_all"] == len(flows) + 1
    env.enable = 1


@cocotb.test()
async def reset_with_segments_held(dut):
    """A reset discards every held segment, and the buffer works afterwards."""
    env = await started(dut, 30000)
    random = env.random
    for flow in range(min(3, env.build.hole_entries)):
        base, lost, held, more = run_of(random, flow + 5, 40 * flow, (10, 10, 70, 9))
        for segment in (base, held, more):
            env.send(segment)
    await env.wait_idle()
    assert env.model.entries
    await env.reset()
    await env.wait_cycles(4)
    assert int(dut.reassembly_regs_status.value) == 0
    assert int(dut.reassembly_ingress_release_pending.value) == 0
    base, late, held = run_of(random, 5, 5000, (10, 10, 10))
    for segment in (base, held, late):
        env.send(segment)
    await env.drain()
    assert released_order(env) == [(5, held.seq, True)]


# ============================================================================
# Flush window after a turn-off
# ============================================================================

BACKGROUND_FLOW = 1
TRAFFIC_FLOW = 2
SWEPT_FLOW = 3


def continued(env, flow, count):
    """Contiguous one-beat segments of a flow from where its context stands."""
    seq = env.contexts.get(flow)
    if seq is None:
        seq = env.random.getrandbits(32)
    return run_of(env.random, flow, seq, [min(3, env.build.beat_bytes)] * count)


def flow_releases(env, flow, mark):
    return [(seq, fill) for segment_flow, seq, fill in released_order(env)[mark:]
            if segment_flow == flow]


async def late_hold_case(env, off_cycles, offset, append):
    """One turn-off of off_cycles cycles with the swept hold offset cycles after it."""
    build = env.build
    spacing = 1 + build.withhold
    where = f"off {off_cycles}, hold at {offset:+d}, {'append' if append else 'new'}"

    # A flushed entry stalls the port from the next cycle on, and the swept
    # first beat is accepted three cycles before its hold. An entry held
    # before the turn-off is flushed in its first cycle, and the entry the
    # append goes to in the cycle after it was made, if that is later.
    background = offset <= 3
    first_flush = max(0, offset - spacing + 1)
    if append and offset - 3 > first_flush:
        env.dut._log.info("%s: not reachable with withhold %d", where, build.withhold)
        return

    # Held and scanned traffic before the turn-off
    mark = len(env.released)
    if background:
        base, background_lost, background_held = continued(env, BACKGROUND_FLOW, 3)
        env.send(base)
        env.send(background_held)
    if append:
        base, lost, *held = continued(env, SWEPT_FLOW, 4)
    else:
        base, lost, *held = continued(env, SWEPT_FLOW, 3)
    env.send(base)
    await env.wait_idle()
    assert bool(env.model.entries) == background, f"{where}: entries {env.model.entries}"

    # The swept hold is classed as on even where its first beat is accepted
    # with reassembly off, which ingress never does, so that it can reach
    # every cycle of the window
    start = env.cycle + 8
    before, after = continued(env, TRAFFIC_FLOW, 2)
    env.send(before, at=start - spacing)
    for number, segment in enumerate(held):
        env.send(segment, at=start + number * spacing, classed=True)
    env.send(after)
    hold_cycle = start + (len(held) - 1) * spacing + 3
    created = start + 3
    off = hold_cycle - offset
    env.plan_enable(off, 0)
    env.plan_enable(off + off_cycles, 1)

    await env.wait_cycles(max(off + off_cycles + LATE_HOLD_CYCLES, hold_cycle) + 12 - env.cycle)
    swept = next(packet for packet in env.decided if packet.segment is held[-1])
    assert swept.decided == hold_cycle, \
        f"{where}: hold in cycle {swept.decided}, planned {hold_cycle}"
    if append:
        assert swept.op in (HOLE_HOLD, HOLE_JOIN) and swept.found, f"{where}: op {swept.op}"
    else:
        assert swept.op == HOLE_HOLD and not swept.found, f"{where}: op {swept.op}"

    # The flush-all lasts three cycles past the last off cycle, and an entry
    # is flushed from the cycle after the one that made it
    last_flush = off + off_cycles - 1 + LATE_HOLD_CYCLES
    flushed = created < last_flush
    index = env.model.lookup(SWEPT_FLOW)
    if not flushed:
        assert index is not None and not env.model.entries[index].releasing, \
            f"{where}: entry made in cycle {created} not held after the window"

    if background:
        env.send(background_lost)
    env.send(lost)
    await env.drain()
    expected = [(segment.seq, not flushed) for segment in held]
    assert flow_releases(env, SWEPT_FLOW, mark) == expected, \
        f"{where}: releases {flow_releases(env, SWEPT_FLOW, mark)}, made in cycle {created}, " \
        f"off from {off}"
    if background:
        assert flow_releases(env, BACKGROUND_FLOW, mark) == [(background_held.seq, False)], \
            f"{where}: background releases {flow_releases(env, BACKGROUND_FLOW, mark)}"


@cocotb.test()
async def late_hold_flush(dut):
    """Holds up to three cycles after a short turn-off are flushed, later ones held."""
    env = await started(dut, 40000)

    # A long turn-off is the reference, where every hold is flushed
    for off_cycles in (1, 2, 3, 16):
        for offset in range(-2, 6):
            for append in (False, True):
                await late_hold_case(env, off_cycles, offset, append)
    dut._log.info("counts %s", dict(env.counts))
    assert env.enable == 1 and not env.enable_plan


# ============================================================================
# Exhaustion
# ============================================================================

@cocotb.test()
async def hole_entries_exhausted(dut):
    """With every entry in use a new hole is refused and scanned."""
    env = await started(dut, 60000)
    random = env.random
    entries = env.build.hole_entries
    lates = []
    for flow in range(entries + 1):
        base, late, held = run_of(random, flow, 100 * flow, (12, 12, 12))
        env.send(base)
        env.send(held)
        lates.append(late)
    await env.wait_idle()
    assert len(env.model.entries) == entries
    assert int(dut.reassembly_ingress_room_new.value) == 0
    assert env.counts["refused"] == 1
    for late in lates:
        env.send(late)
    await env.drain()
    assert env.counts["fill_release"] == entries


@cocotb.test()
async def lines_exhausted(dut):
    """Largest packets fill the lines to the admission limit; a refuse-join still fits."""
    build = build_of(dut)
    env = await started(dut, 24 * build.held_lines * 64 // build.beat_bytes, window=1 << 24)
    random = env.random
    largest = build.largest_packet
    holds = (build.held_lines - build.admit_lines) // build.largest_lines + 1
    base, late = run_of(random, 11, 0, (64, 64))
    env.send(base)
    seq = late.tcp_end
    for _ in range(holds):
        env.send(Segment(11, seq, text(random, largest)))
        seq = (seq + largest) & SEQ_MASK
    # One over the largest packet is cut and keeps its full TCP end
    env.send(Segment(11, seq, text(random, largest + 3)))
    await env.drain()
    assert env.counts["hold"] + env.counts["append"] == holds
    assert env.counts["refuse_join"] == 1
    assert env.counts["flush_release"] == holds + 1
    assert env.released[-1][0].cut(build)


@cocotb.test()
async def descriptors_exhausted(dut):
    """Short appended segments use up the descriptors; the next one joins a flush."""
    env = await started(dut, 60000)
    random = env.random
    build = env.build
    count = build.held_descriptors - 1
    base, late, *held = run_of(random, 6, 0x7FFFFFF0, [5] * (count + 3))
    env.send(base)
    for segment in held:
        env.send(segment)
    await env.drain()
    assert env.counts["hold"] + env.counts["append"] == count
    assert env.counts["refuse_join"] == 1
    assert env.counts["flush_release"] == count + 1


# ============================================================================
# Random traffic
# ============================================================================

def reordered_traffic(env, flows, segments, duplicate_rate=0.05, keepalive_rate=0.05):
    """Per-flow streams with neighbours swapped, duplicates and keepalives."""
    random = env.random
    size = env.build.beat_bytes
    streams = {}
    for flow in flows:
        seq = random.getrandbits(32)
        lengths = [random.choice((1, size - 1, size, 2 * size + 3, 64, 65, 150, 300))
                   for _ in range(segments)]
        run = run_of(random, flow, seq, lengths)
        for index in range(1, len(run) - 1):
            if random.random() < 0.3:
                run[index], run[index + 1] = run[index + 1], run[index]
        extra = []
        for segment in run:
            extra.append(segment)
            if random.random() < duplicate_rate:
                extra.append(Segment(flow, segment.seq, segment.payload))
            if random.random() < keepalive_rate:
                extra.append(Segment(flow, (segment.seq - 1) & SEQ_MASK, b""))
            if random.random() < 0.05:
                extra[-1].empty_last = True
        streams[flow] = extra
    order = []
    while any(streams.values()):
        flow = random.choice([flow for flow, run in streams.items() if run])
        order.append(streams[flow].pop(0))
    return order


@cocotb.test()
async def random_with_backpressure(dut):
    """Reordered flows with the release stream held back at random."""
    env = await started(dut, 200000, ready_rate=0.6)
    flows = range(min(6, env.build.flows))
    for segment in reordered_traffic(env, flows, 40):
        env.send(segment, gap=env.random.choice((0, 0, 0, 2, 7)))
    await env.drain()
    dut._log.info("counts %s", dict(env.counts))
    assert env.counts["hold"] > 0 and env.counts["fill_release"] > 0
    assert not env.model.entries


@cocotb.test()
async def random_short_limit(dut):
    """Reordered flows with timeouts and a short window mixed in."""
    env = await started(dut, 200000, ready_rate=0.8, hold_limit=400, window=200)
    flows = range(min(10, env.build.flows))
    for segment in reordered_traffic(env, flows, 25, duplicate_rate=0.1):
        env.send(segment, gap=env.random.choice((0, 0, 30, 150)))
    await env.drain()
    dut._log.info("counts %s", dict(env.counts))
    assert env.counts["hold"] > 0
    assert not env.model.entries
