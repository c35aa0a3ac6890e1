# ============================================================================
# figures.py : line-rate, latency and adversarial measurements
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dmsn_env import RING_ID, build_of, finish, start
from dmsn_tables import Signature

LINE_RATE_CYCLES = 20000
LINE_RATE_TARGET = 0.98
LATENCY_HIT = 48
LATENCY_DRAM = 250
LATENCY_PACKETS = 1200
RETIRE_TARGET = 1.0
FIRST_BEAT_LINES = 2
REFUSAL_CAUSES = ("gap", "debt", "credit", "output", "lines", "tags", "release_pending", "other")


# ============================================================================
# Workloads
# ============================================================================

def standard_workload(build, rng, total=16384):
    """16 in class 2, 256 in class 3, the rest even over the longer classes."""
    counts = [0] * build.classes
    counts[0] = 16
    counts[1] = 256
    rest = total - 272
    longer = build.classes - 2
    for index in range(longer):
        counts[2 + index] = rest // longer + (1 if index < rest % longer else 0)
    signatures = []
    for class_index, count in enumerate(counts):
        size = build.class_lengths[class_index]
        for _ in range(count):
            length = rng.randint(size, min(64, 2 * size + 2))
            signatures.append(Signature(len(signatures), rng.randbytes(length),
                                        nocase=rng.random() < 0.5, class_index=class_index))
    return signatures


def long_workload(build, rng, total=16384, long_count=12000):
    """Mostly signatures of 16 bytes or more, placed by the least-loaded rule.

    The short ones keep the line-rate mix's 16 of 2 bytes and 256 of 3 bytes,
    because every occurrence of a short signature in random payload is a true
    match that the output must carry.
    """
    lengths = [rng.randint(16, 64) for _ in range(long_count)]
    lengths += [2] * 16 + [3] * 256
    lengths += [rng.randint(4, 15) for _ in range(total - long_count - 272)]
    rng.shuffle(lengths)
    return [Signature(index, rng.randbytes(length), nocase=rng.random() < 0.5)
            for index, length in enumerate(lengths)]


def record_indices(signatures):
    for index, signature in enumerate(signatures):
        signature.record = index
        signature.sig_id = index
    return signatures


# ============================================================================
# Line rate
# ============================================================================

async def watch_refusals(env, counts):
    """Count the refused input cycles by cause, and the report beats given back.

    A refused cycle counts once, under the first cause that holds in this
    order: packet gap, report charges over the allowance, collector credit,
    output behind (m_axis_tready low or
    the output FIFO full), history lines, packet tags, release pending, other.
    The output comes ahead of lines and tags, because both are freed only as
    packets leave. Other holds the remaining terms (ready_q, init_done and
    scan enable).
    """
    dut = env.dut
    ingress = dut.u_top.u_ingress
    output_fifo = dut.u_top.u_release.u_egress.u_out
    # Designs without reassembly have no release pending term
    try:
        release_pending = ingress.release_pending
    except AttributeError:
        release_pending = None
    counts["release_pending"] = 0 if release_pending is not None else None

    edge = RisingEdge(dut.clk)
    while True:
        await edge
        if int(ingress.release_ingress_settle_valid.value):
            counts["settled_beats"] += int(ingress.release_ingress_settle_beats.value)
        if not int(dut.s_axis_tvalid.value) or int(dut.s_axis_tready.value):
            continue
        if int(ingress.gap_q.value):
            cause = "gap"
        elif not int(ingress.rate_ready.value):
            cause = "debt"
        elif not int(ingress.credits_q.value):
            cause = "credit"
        elif not int(dut.m_axis_tready.value) or not int(output_fifo.push_ready.value):
            cause = "output"
        elif not int(ingress.lines_ready.value):
            # Inside a packet lines_ready is low only with no line free
            if int(ingress.free_lines_q.value) < FIRST_BEAT_LINES:
                cause = "lines"
            elif not int(ingress.free_tags_q.value):
                cause = "tags"
            else:
                cause = "other"
        elif release_pending is not None and int(release_pending.value):
            cause = "release_pending"
        else:
            cause = "other"
        counts[cause] += 1


def refusal_text(counts, valid):
    """Refused cycles by cause, each as a count and a share of the valid cycles."""
    causes = [name for name in REFUSAL_CAUSES if counts.get(name) is not None]
    parts = [f"{name}={counts[name]} ({100 * counts[name] / max(1, valid):.2f}%)"
             for name in causes]
    found = ",".join(causes)
    if counts.get("release_pending") is None:
        found += " (no release_pending term)"
    return " ".join(parts) + f" causes={found}"


async def line_rate(dut, workload="standard", latency=250, cycles=LINE_RATE_CYCLES):
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=latency,
                      watchdog_cycles=cycles + 400000)
    build = env.build
    if workload == "long":
        signatures = record_indices(long_workload(build, rng))
    else:
        signatures = record_indices(standard_workload(build, rng))
    for signature in signatures:
        env.table.add(signature)
    await env.backdoor()
    load_time = time.time() - wall
    dut._log.info(f"class loads {env.table.class_load}, loaded in {load_time:.1f} s")

    env.saturate = True
    flows = 64
    queued = 0
    while queued < cycles * build.beat_bytes * 1.3:
        length = rng.randint(64, 9216)
        env.send_segment(rng.randrange(flows), rng.randbytes(length))
        queued += length
    refusals = dict.fromkeys(REFUSAL_CAUSES, 0) | {"settled_beats": 0}
    monitor = cocotb.start_soon(watch_refusals(env, refusals))
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    start_packets = env.packets_sent
    await ClockCycles(dut.clk, cycles)
    monitor.cancel()
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    packets = env.packets_sent - start_packets
    figure = accepted / max(1, valid)

    # Let the packet in progress finish, then drop the rest
    env.queue.clear()
    await finish(env)
    values = await env.counters(("CANDIDATES", "RECORDS_FETCHED", "CACHE_MISSES",
                                 "INPUT_STALLS"))
    print(f"LINE_RATE build={build.name} workload={workload} "
          f"dram={'fixed ' + str(latency) if isinstance(latency, int) else 'random %d-%d' % latency} "
          f"accepted={100 * figure:.2f}% cycles={cycles} valid={valid} "
          f"candidates={values['CANDIDATES']} fetched={values['RECORDS_FETCHED']} "
          f"misses={values['CACHE_MISSES']} wall={time.time() - wall:.0f}s")
    refused = sum(refusals[name] or 0 for name in REFUSAL_CAUSES)
    print(f"LINE_RATE_REFUSED build={build.name} workload={workload} "
          f"refused={refused} port_refused={valid - accepted} {refusal_text(refusals, valid)} "
          f"packets={packets} settled_beats={refusals['settled_beats']}")
    if valid < cycles - 10:
        raise AssertionError(f"source valid in only {valid} of {cycles} cycles")
    if figure < LINE_RATE_TARGET:
        raise AssertionError(f"line rate {100 * figure:.2f}% below {100 * LINE_RATE_TARGET}%")
    return figure


# ============================================================================
# Latency
# ============================================================================

def latency_signatures(build, rng, count):
    signatures = []
    for index in range(count):
        class_index = index % build.classes
        size = build.class_lengths[class_index]
        data = bytes(rng.choice(b"ghijklmnopqrstuvw") for _ in range(size + rng.randrange(6)))
        signatures.append(Signature(index, data, class_index=class_index, record=index))
    return signatures


def latency_traffic(env, rng, signatures, packets):
    """One-beat packets in runs, between packets of a few beats with matches."""
    width = env.build.beat_bytes
    for index in range(packets):
        if index % 4 == 3:
            parts = []
            for _ in range(rng.randint(1, 4)):
                parts.append(rng.choice(signatures).data + b".")
            env.send(env.traffic.beats(b"".join(parts)))
        else:
            text = rng.choice(signatures).data[-width:] if rng.random() < 0.5 else b"." * width
            env.send(env.traffic.beats(text[:width]))


def cold_signatures(build, rng, count):
    """Random signatures spread over the classes of 5 bytes or more."""
    classes = [c for c, size in enumerate(build.class_lengths) if size >= 5]
    alphabet = bytes(b for b in range(256) if b != ord("."))
    signatures = []
    for index in range(count):
        class_index = classes[index % len(classes)]
        size = build.class_lengths[class_index]
        data = bytes(rng.choice(alphabet) for _ in range(size + rng.randrange(6)))
        signatures.append(Signature(index, data, class_index=class_index, record=index))
    return signatures


def miss_traffic(env, rng, signatures):
    """One-beat packets in runs of three, then a longer packet with one cold match."""
    width = env.build.beat_bytes
    for signature in signatures:
        for _ in range(3):
            env.send(env.traffic.beats(rng.randbytes(width)))
        beats = rng.randint(12, 20)
        tail = rng.randrange(width)
        head = beats * width - len(signature.data) - tail
        env.send(env.traffic.beats(rng.randbytes(head) + signature.data + rng.randbytes(tail)))


async def watch_fills(env, cycles):
    """Cycle of every record fill request, a list per channel."""
    dut = env.dut
    edge = RisingEdge(dut.clk)
    ports = [(dut.m_axi_arvalid, dut.m_axi_arready, dut.m_axi_arid)]
    if env.build.channels == 2:
        ports.append((dut.m_axi1_arvalid, dut.m_axi1_arready, dut.m_axi1_arid))
    while True:
        await edge
        for channel, (valid, ready, arid) in enumerate(ports):
            if int(valid.value) and int(ready.value) and int(arid.value) != RING_ID:
                cycles[channel].append(env.cycle)


def peak_in_window(cycles, window):
    peak = 0
    first = 0
    for last, cycle in enumerate(cycles):
        while cycle - cycles[first] >= window:
            first += 1
        peak = max(peak, last - first + 1)
    return peak


async def latency(dut, misses):
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    dram = LATENCY_DRAM
    build = build_of(dut)
    if misses:
        signatures = cold_signatures(build, rng, LATENCY_PACKETS // 4 + 1)
    else:
        signatures = latency_signatures(build, rng, 48)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0, latency=dram)
    env.saturate = True
    width = build.beat_bytes

    if not misses:
        for signature in signatures:
            env.send(env.traffic.beats(b"." + signature.data + b"."))
        await finish(env, counters=False)

    # One packet alone gives the pipeline latency without queueing
    alone = signatures[0].data if misses else signatures[0].data[-width:]
    env.send(env.traffic.beats(alone))
    await finish(env, counters=False)
    isolated = env.latencies()[-1]

    before = await env.counters(("CACHE_MISSES", "RECORDS_FETCHED"))
    first = len(env.done)
    fills = [[] for _ in range(build.channels)]
    valid_start = env.valid_cycles
    if misses:
        monitor = cocotb.start_soon(watch_fills(env, fills))
        miss_traffic(env, rng, signatures[1:])
    else:
        latency_traffic(env, rng, signatures, LATENCY_PACKETS)
    await finish(env, counters=False)
    if misses:
        monitor.cancel()
    after = await env.counters(("CACHE_MISSES", "RECORDS_FETCHED"))

    measured = env.latencies()[first:]
    worst = max(measured)
    slots = env.done[first:]
    single = [slot.report_cycle - slot.last_cycle for slot in slots
              if len(slot.expected.payload) <= width]
    new_misses = after["CACHE_MISSES"] - before["CACHE_MISSES"]
    fetched = after["RECORDS_FETCHED"] - before["RECORDS_FETCHED"]
    bound = LATENCY_HIT + (2 * dram if misses else 0)
    line = (f"LATENCY build={build.name} cache={'miss' if misses else 'hit'} "
            f"max={worst} mean={sum(measured) / len(measured):.1f} min={min(measured)} "
            f"isolated={isolated} over={sum(v > bound for v in measured)} bound={bound} "
            f"max_one_beat={max(single)} "
            f"packets={len(measured)} fetched={fetched} misses={new_misses}")
    if misses:
        span = slots[-1].last_cycle - slots[0].first_cycle + 1
        valid = env.valid_cycles - valid_start
        peaks = [peak_in_window(channel, dram) for channel in fills]
        peak = max(peaks)
        capacity = build.fills
        lookups = sum(slot.expected.lookups for slot in slots)
        line += (f" input_cycles={span} input_valid={valid} model_lookups={lookups} "
                 f"peak_fills={'+'.join(map(str, peaks))}/{dram} capacity={capacity}")
    print(f"{line} wall={time.time() - wall:.0f}s")

    if not misses and new_misses:
        raise AssertionError(f"{new_misses} cache misses in the all-hit run")
    if misses:
        if not new_misses:
            raise AssertionError("no cache misses in the miss run")
        if valid < span:
            raise AssertionError(f"source valid in {valid} of {span} cycles")
        if lookups != len(signatures) - 1:
            raise AssertionError(f"{lookups} record lookups in the model for "
                                 f"{len(signatures) - 1} cold matches")
        if peak > capacity:
            raise AssertionError(f"{peak} fills of one channel in {dram} cycles, beyond "
                                 f"the {capacity} the figure applies to")
    if worst > bound:
        raise AssertionError(f"latency {worst} cycles above {bound}")


# ============================================================================
# Adversarial
# ============================================================================

async def adversarial(dut):
    wall = time.time()
    build = build_of(dut)
    signatures = [Signature(1, b"aa", nocase=False, class_index=0),
                  Signature(2, b"AA", nocase=True, class_index=0)]
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0)
    env.saturate = True

    # Warm the cache, then measure with the input saturated
    env.send(env.traffic.beats(b"a" * 64))
    await finish(env, counters=False)
    for _ in range(20):
        env.send(env.traffic.beats(b"a" * 512))
    await ClockCycles(dut.clk, 300)
    before = await env.counters(("CANDIDATES", "CACHE_MISSES", "PACKETS_IN"))
    start_cycle = env.snapshot_cycle
    start_valid = env.valid_cycles
    await ClockCycles(dut.clk, 3000)
    middle = await env.counters(("CANDIDATES", "CACHE_MISSES", "PACKETS_IN"))
    cycles = env.snapshot_cycle - start_cycle
    saturated = env.valid_cycles - start_valid >= cycles - 2
    await finish(env, counters=False)
    after = await env.counters(("CANDIDATES", "CACHE_MISSES"))

    rate = (middle["CANDIDATES"] - before["CANDIDATES"]) / cycles
    packets = middle["PACKETS_IN"] - before["PACKETS_IN"]
    expected = sum(slot.expected.candidates for slot in env.done)
    print(f"ADVERSARIAL build={build.name} retired_per_cycle={rate:.4f} cycles={cycles} "
          f"packets_in_window={packets} "
          f"candidates={after['CANDIDATES']} model_candidates={expected} "
          f"misses_while_measured={middle['CACHE_MISSES'] - before['CACHE_MISSES']} "
          f"wall={time.time() - wall:.0f}s")
    if not saturated:
        raise AssertionError("input ran dry while measuring")
    if after["CANDIDATES"] != expected:
        raise AssertionError(f"CANDIDATES {after['CANDIDATES']}, model {expected}")
    if rate < RETIRE_TARGET:
        raise AssertionError(f"{rate:.4f} candidates retired per cycle")
