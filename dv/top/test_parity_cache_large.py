# ============================================================================
# test_parity_cache_large.py : cache tag parity on both channels
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from dmsn_backdoor import cache_tag_bits, cache_tag_of, record_of_tag
from dmsn_env import INT_STATUS, build_of, finish
from dmsn_parity import (CAUSE_CORRECTED, CAUSE_HARD, KINDS, clear_log, differences, log_text,
                         parity_counts, tag_flip_lookups, text_of)
from dmsn_tables import Signature
from parity_runs import Feeder, cache_line_sound, set_scrub, warm
from test_parity_cache import ALPHABET, cache_start, raise_problems

ARRAY_CACHE_TAG = 2
TRAFFIC_FLIPS = 24
DETECT_LIMIT = 6000


def impostor_of(build, record, bit, sig_id, rng):
    """Signature of the record whose tag differs from the record's in one bit."""
    tag = cache_tag_of(build, record) ^ 1 << bit
    return Signature(sig_id, bytes(rng.choice(ALPHABET) for _ in range(12)), class_index=5,
                     record=record_of_tag(build, build.cache_set(record), tag))


def layout_problems(env, bd, record, line):
    """The line of a record sits in its set and carries its tag."""
    build = env.build
    tag = bd.cache_tag(*line, "tag")
    if line[0] == build.cache_set(record) and tag == cache_tag_of(build, record):
        return []
    return [f"record {record} in line {line} with tag 0x{tag:x}, expected set "
            f"{build.cache_set(record)} and tag 0x{cache_tag_of(build, record):x}"]


# ============================================================================
# Directed flips
# ============================================================================

@cocotb.test()
async def tag_flip_both_channels(dut):
    """A flip of tag bit 0 aims the line at the other channel's record of
    the same index, and flips of a middle and the top tag bit, the valid bit
    and the parity bit follow, on a line of each channel. The impostor is
    read from its own channel, and the target is fetched again."""
    build = build_of(dut)
    env, bd, signatures, rng = await cache_start(dut, 4, 5)
    await set_scrub(env, False)
    bits = (0, 1, cache_tag_bits(build) - 1)
    targets = [next(s for s in signatures if build.channel_of(s.record) == channel)
               for channel in range(build.channels)]
    impostors = {}
    for target in targets:
        for bit in bits:
            impostor = impostor_of(build, target.record, bit, 90 + len(impostors), rng)
            impostors[target.record, bit] = impostor
            env.table.add(impostor)
    await env.backdoor()
    cases = [("tag", bit) for bit in bits] + [("valid", 0), ("parity", 0)]
    problems = []

    for target in targets:
        channel = build.channel_of(target.record)
        for field, bit in cases:
            await warm(env, [target])
            line = bd.cache_way_of(target.record)
            what = f"channel {channel} {field} bit {bit}"
            if line is None:
                problems.append(f"{what}: record {target.record} not cached under its tag")
                continue
            problems += layout_problems(env, bd, target.record, line)

            # The impostor must miss and be read from its own channel
            impostor = impostors[target.record, bit] if field == "tag" else None
            found, impostor_fills, fills, steps, log = await tag_flip_lookups(
                env, bd, line, field, bit, target, impostor, what)
            problems += found
            if impostor is not None:
                dut._log.info(f"{what}: impostor {impostor.record} on channel "
                              f"{build.channel_of(impostor.record)}, {len(impostor_fills)} fills")
            dut._log.info(f"{what} of line {line}: target fills {len(fills)}, steps {steps}, "
                          f"log {log_text(log)}")
            problems += cache_line_sound(env, bd, *line)
    await finish(env)
    raise_problems(env, problems)


# ============================================================================
# Flips under traffic
# ============================================================================

async def tag_events(env, events):
    """Cycle, set, way and kind of every tag failure that the cache reports."""
    port = env.dut.u_top.u_cache.cache_regs_parity_event
    while True:
        await RisingEdge(env.dut.clk)
        await ReadOnly()
        value = int(port.value)
        if value >> 20 & 1 and value >> 18 & 3 == ARRAY_CACHE_TAG:
            location = value & 0xFFFF
            events.append((env.cycle, location >> 6, location >> 4 & 3, KINDS[value >> 16 & 3]))


@cocotb.test()
async def tag_flips_under_traffic(dut):
    """Random traffic over records of both channels while tag entries of
    cached records flip, one at a time and each set once, alternating the
    channels. Every flip must be found at its line, by a lookup or by the
    scrub, and every report is checked."""
    build = build_of(dut)
    env, bd, signatures, rng = await cache_start(dut, 48, 6, latency=(100, 400))
    await warm(env, signatures)
    await clear_log(env)
    await env.write(INT_STATUS, 0xFFFFFFFF)
    before = await parity_counts(env)
    events = []
    watcher = cocotb.start_soon(tag_events(env, events))
    feeder = Feeder(env, rng, signatures)
    cases = [("tag", 0), ("tag", None), ("valid", 0), ("parity", 0)]
    flipped_sets = set()
    found = [0] * build.channels
    problems = []

    for index in range(TRAFFIC_FLIPS):
        channel = index % build.channels
        field, bit = cases[(index // build.channels) % len(cases)]
        if bit is None:
            bit = rng.randrange(1, cache_tag_bits(build))
        pool = [s for s in signatures if build.channel_of(s.record) == channel
                and build.cache_set(s.record) not in flipped_sets]
        rng.shuffle(pool)

        # A cached record of the channel, flipped between clock edges
        line = None
        for _ in range(50):
            await FallingEdge(dut.clk)
            chosen = next((s for s in pool if bd.cache_way_of(s.record) is not None), None)
            if chosen is not None:
                line = bd.cache_way_of(chosen.record)
                break
            await ClockCycles(dut.clk, 20)
        what = f"flip {index}: channel {channel} {field} bit {bit}"
        if line is None:
            problems.append(f"{what}: no cached record of the channel")
            continue
        problems += layout_problems(env, bd, chosen.record, line)
        flipped_sets.add(line[0])
        start_cycle = env.cycle
        bd.flip_cache_tag(*line, field, bit)

        # The scrub skips a line whose valid bit is clear, so a lookup of the
        # record follows that flip. Others wait for traffic or the scrub on
        # every other run of eight flips.
        if field == "valid" or index // 8 % 2:
            env.send(env.traffic.beats(text_of(chosen)))

        # Found at its line, and no other line reported
        while not any(e[0] >= start_cycle and e[1:3] == line for e in events):
            if env.cycle - start_cycle > DETECT_LIMIT:
                problems.append(f"{what}: line {line} not reported in {DETECT_LIMIT} cycles")
                break
            await ClockCycles(dut.clk, 8)
        else:
            found[channel] += 1
        stray = [e for e in events if e[0] >= start_cycle and e[1:3] != line]
        if stray:
            problems.append(f"{what}: tag failures reported at other lines {stray[:4]}")
        await ClockCycles(dut.clk, rng.randint(100, 600))

    feeder.held = True
    feeder.task.cancel()
    await finish(env)
    watcher.cancel()
    steps = differences(before, await parity_counts(env))
    status = await env.read(INT_STATUS)
    kinds = {kind: sum(1 for e in events if e[3] == kind) for kind in ("ON_USE", "BY_SCRUB")}
    print(f"PARITY_TAG_CHANNELS build={build.name} flips={TRAFFIC_FLIPS} found={found} "
          f"events={kinds} CACHE_TAG_PARITY={steps['CACHE_TAG_PARITY']} "
          f"CACHE_DATA_PARITY={steps['CACHE_DATA_PARITY']} packets={len(env.done)}")
    if not TRAFFIC_FLIPS <= steps["CACHE_TAG_PARITY"] <= 2 * TRAFFIC_FLIPS:
        problems.append(f"CACHE_TAG_PARITY {steps['CACHE_TAG_PARITY']} for {TRAFFIC_FLIPS} "
                        f"flips")
    if steps["CACHE_DATA_PARITY"]:
        problems.append(f"CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']} with no data flip")
    if status & (CAUSE_CORRECTED | CAUSE_HARD) != CAUSE_CORRECTED:
        problems.append(f"INT_STATUS 0x{status:x}, PARITY_CORRECTED alone expected")
    for signature in signatures:
        line = bd.cache_way_of(signature.record)
        if line is not None:
            problems += layout_problems(env, bd, signature.record, line)
            problems += cache_line_sound(env, bd, *line)
    raise_problems(env, problems)
