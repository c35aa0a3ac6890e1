# ============================================================================
# reassembly_figures.py : line rate and latency with reassembly on
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import build_of, finish, start
from figures import (LATENCY_DRAM, LATENCY_HIT, LATENCY_PACKETS, LINE_RATE_CYCLES,
                     LINE_RATE_TARGET, latency_signatures, latency_traffic, record_indices,
                     standard_workload)

LINE_RATE_FLOWS = 64
LATENCY_FLOWS = 16
REORDERED_CYCLES = {"small": 100000, "large": 30000}

# In-order figures of this run, for the loss per point of beats held
measured = {}


def figure(name, value):
    print(f"FIGURE {name}: {value}")


# ============================================================================
# Line rate
# ============================================================================

def queue_segments(env, rng, cycles, reordered):
    """The line-rate segments, with a share of them sent one place early.

    A reordered segment is sent just ahead of the segment before it in its
    flow, so it is held until that one fills the hole. The reordered segments
    are spread evenly over the queue, the first half a spacing in. Returns the
    fills, which must not be dropped once their held segment has gone in.
    """
    build = env.build
    fills = set()
    queued = 0
    count = 0
    while queued < cycles * build.beat_bytes * 1.3:
        flow = rng.randrange(LINE_RATE_FLOWS)
        length = rng.randint(64, 9216)
        count += 1
        if int(count * reordered + 0.5) > int((count - 1) * reordered + 0.5):
            early_length = rng.randint(64, 9216)
            fill = env.traffic.segment(flow, rng.randbytes(length))
            early = env.traffic.segment(flow, rng.randbytes(early_length))
            env.send(early)
            env.send(fill)
            fills.add(id(fill))
            queued += length + early_length
            count += 1
        else:
            env.send_segment(flow, rng.randbytes(length))
            queued += length
    return fills


def held_share(env, first, last):
    """Segments accepted in a span of cycles, those held, and the share of beats held."""
    width = env.build.beat_bytes
    segments = [slot.segment for slot in env.done
                if slot.segment is not None and first <= slot.segment.first_cycle < last]
    beats = [max(1, -(-len(s.taken.payload) // width)) for s in segments]
    held = [b for s, b in zip(segments, beats) if s.held]
    return len(segments), len(held), sum(held) / max(1, sum(beats))


async def line_rate(dut, reordered=0.0, cycles=None):
    wall = time.time()
    build = build_of(dut)
    if cycles is None:
        cycles = REORDERED_CYCLES[build.name] if reordered else LINE_RATE_CYCLES
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=250,
                      watchdog_cycles=cycles + 400000, reassembly=True)
    for signature in record_indices(standard_workload(build, rng)):
        env.table.add(signature)
    await env.backdoor()

    env.saturate = True
    fills = queue_segments(env, rng, cycles, reordered)
    start_cycle = env.cycle
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    await ClockCycles(dut.clk, cycles)
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    rate = accepted / max(1, valid)
    end_cycle = env.cycle

    # Let the packet in progress finish and keep a fill whose segment is held
    keep = [env.queue[0]] if env.queue and id(env.queue[0]) in fills else []
    env.queue.clear()
    env.queue.extend(keep)
    await finish(env)
    segments, held, beats_held = held_share(env, start_cycle, end_cycle)
    counters = env.reassembly.counters
    print(f"REASSEMBLY_LINE_RATE build={build.name} reordered={100 * reordered:.0f}% "
          f"accepted={100 * rate:.2f}% cycles={cycles} valid={valid} "
          f"segments={segments} segments_held={held} beats_held={100 * beats_held:.2f}% "
          f"held={counters['HELD_SEGMENTS']} released={counters['RELEASED_SEGMENTS']} "
          f"flushed={counters['FLUSHED_SEGMENTS']} refused={counters['REFUSED_HOLDS']} "
          f"wall={time.time() - wall:.0f}s")
    if valid < cycles - 10:
        raise AssertionError(f"source valid in only {valid} of {cycles} cycles")

    if not reordered:
        measured[build.name] = rate
        figure(f"reassembly_line_rate_{build.name}", f"{100 * rate:.2f}%")
        if any(counters.values()):
            raise AssertionError(f"in-order traffic reached the buffer: {counters}")
        if rate < LINE_RATE_TARGET:
            raise AssertionError(f"line rate {100 * rate:.2f}% below "
                                 f"{100 * LINE_RATE_TARGET}%")
        return rate

    text = (f"{100 * rate:.2f}% ({held} of {segments} segments and {100 * beats_held:.2f}% "
            f"of beats held)")
    if build.name in measured and beats_held:
        loss = 100 * (measured[build.name] - rate)
        text += f", {loss / (100 * beats_held):.2f} points lost per point held"
    figure(f"reassembly_line_rate_reordered_{100 * reordered:.0f}pct_{build.name}", text)
    if not counters["RELEASED_SEGMENTS"] or counters["FLUSHED_SEGMENTS"]:
        raise AssertionError(f"swapped segments were not all filled in sequence: {counters}")
    return rate


# ============================================================================
# Latency
# ============================================================================

def stream_traffic(env, rng, signatures, packets):
    """The all-hit latency packets as in-order segments of a few tracked flows."""
    width = env.build.beat_bytes
    for index in range(packets):
        flow = index % LATENCY_FLOWS
        if index % 4 == 3:
            parts = []
            for _ in range(rng.randint(1, 4)):
                parts.append(rng.choice(signatures).data + b".")
            env.send_segment(flow, b"".join(parts))
        else:
            text = rng.choice(signatures).data[-width:] if rng.random() < 0.5 else b"." * width
            env.send_segment(flow, text[:width])


async def latency_hit(dut, stream=True):
    """All-hit latency of the release 1.1 packets, or of the same as in-order segments."""
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    build = build_of(dut)
    signatures = latency_signatures(build, rng, 48)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0, latency=LATENCY_DRAM,
                      reassembly=True)
    env.saturate = True
    width = build.beat_bytes

    # Warm the cache with every record
    for signature in signatures:
        env.send(env.traffic.beats(b"." + signature.data + b"."))
    await finish(env, counters=False)

    if stream:
        env.send_segment(LATENCY_FLOWS, signatures[0].data[-width:])
    else:
        env.send(env.traffic.beats(signatures[0].data[-width:]))
    await finish(env, counters=False)
    isolated = env.latencies()[-1]

    before = await env.counters(("CACHE_MISSES",))
    first = len(env.done)
    if stream:
        stream_traffic(env, rng, signatures, LATENCY_PACKETS)
    else:
        latency_traffic(env, rng, signatures, LATENCY_PACKETS)
    await finish(env)
    after = await env.counters(("CACHE_MISSES",))

    slots = env.done[first:]
    latencies = [slot.report_cycle - slot.last_cycle for slot in slots]
    worst = max(latencies)
    misses = after["CACHE_MISSES"] - before["CACHE_MISSES"]
    counters = env.reassembly.counters
    name = "stream" if stream else "packets"
    print(f"REASSEMBLY_LATENCY build={build.name} traffic={name} max={worst} "
          f"mean={sum(latencies) / len(latencies):.1f} min={min(latencies)} "
          f"isolated={isolated} over={sum(v > LATENCY_HIT for v in latencies)} "
          f"bound={LATENCY_HIT} packets={len(latencies)} flows={LATENCY_FLOWS} "
          f"gaps={sum(slot.expected.gap for slot in slots)} misses={misses} "
          f"wall={time.time() - wall:.0f}s")
    figure(f"reassembly_latency_hit_{name}_{build.name}", f"{worst} cycles")
    if any(slot.held for slot in slots) or any(counters.values()):
        raise AssertionError(f"in-order traffic reached the buffer: {counters}")
    if misses:
        raise AssertionError(f"{misses} cache misses in the all-hit run")
    if worst > LATENCY_HIT:
        raise AssertionError(f"latency {worst} cycles above {LATENCY_HIT}")
