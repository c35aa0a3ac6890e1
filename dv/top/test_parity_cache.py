# ============================================================================
# test_parity_cache.py : record cache parity and scrub, small build
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_backdoor import CACHE_DATA_BITS, Backdoor, cache_tag_of, record_of_tag
from dmsn_env import CACHE_RETIRED, INT_STATUS, build_of, finish, start
from dmsn_model import check_report
from dmsn_tables import FLAG_COMMIT, OP_DELETE, Signature, add_descriptor, descriptor
from dmsn_tb import simulator_errors
from figures import LATENCY_HIT
from dmsn_parity import (CAUSE_CORRECTED, CAUSE_HARD, PARITY_COUNTERS, clear_log, differences,
                         expect_log, fills_after, log_text, lookup, parity_counts, read_log,
                         tag_flip_lookups, text_of)
from parity_runs import (CACHE_WORD_BITS, RING_ID, cache_line_sound, cache_location,
                         check_assertions, data_bit_word, locate, set_scrub, spread_signatures,
                         wait_drop, warm, watch_valid)

ALPHABET = b"ghijklmnopqrstuvwxyz"
DRAM_LATENCY = 200


async def cache_start(dut, count, seed, **options):
    assertions = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    signatures = spread_signatures(build_of(dut), rng, count)
    options.setdefault("latency", DRAM_LATENCY)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.2, **options)
    env.assertions = assertions
    return env, Backdoor(env), signatures, rng


def raise_problems(env, problems):
    for problem in problems[:10]:
        env.dut._log.error(problem)
    if problems:
        raise AssertionError(f"{len(problems)} problems, first: {problems[0]}")
    check_assertions(env.assertions)


# ============================================================================
# Detection on use
# ============================================================================

@cocotb.test()
async def data_flip_refetch(dut):
    env, bd, signatures, rng = await cache_start(dut, 4, 1, latency=DRAM_LATENCY)
    env.output_pause = 0.0
    env.saturate = True
    await set_scrub(env, False)
    await warm(env, signatures)
    lines = locate(bd, signatures)
    others = [s for s in signatures if s is not signatures[0]]
    problems = []

    # Data bits, a parity bit and the last data word, each in both copies
    bits = [rng.randrange(CACHE_DATA_BITS), CACHE_DATA_BITS + rng.randrange(12),
            CACHE_DATA_BITS - 1 - rng.randrange(CACHE_WORD_BITS)]
    for target, bit in zip(signatures[1:], bits):
        line = lines[target.record]
        await clear_log(env)
        before = await parity_counts(env)
        for copy in range(2):
            bd.flip_cache_data(*line, bit, copy)

        # The failing hit, then cached hits right behind it
        log = []
        watcher = cocotb.start_soon(env.watch_record(target.record, log))
        first = len(env.done)
        env.send(env.traffic.beats(text_of(target)))
        for other in others:
            env.send(env.traffic.beats(text_of(other)[-env.build.beat_bytes:]))
        await finish(env, counters=False)
        watcher.cancel()
        slot = env.done[first]
        latencies = env.latencies()[first:]
        steps = differences(before, await parity_counts(env))
        parity_log = await read_log(env)
        status = await env.read(INT_STATUS)
        dut._log.info(f"bit {bit} of line {line}: report count {slot.report['count']}, "
                      f"{len(log)} fills, latencies {latencies}, steps {steps}, "
                      f"log {log_text(parity_log)}, INT_STATUS 0x{status:x}")
        what = f"data bit {bit} of record {target.record}"
        if slot.report["count"] != 1:
            problems.append(f"{what}: match not reported")
        if not log:
            problems.append(f"{what}: no refetch of the record")
        if max(latencies) > LATENCY_HIT + 2 * DRAM_LATENCY:
            problems.append(f"{what}: latencies {latencies} above "
                            f"{LATENCY_HIT + 2 * DRAM_LATENCY} cycles")
        if steps["CACHE_DATA_PARITY"] != 1 or steps["CACHE_TAG_PARITY"]:
            problems.append(f"{what}: CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, "
                            f"CACHE_TAG_PARITY {steps['CACHE_TAG_PARITY']}, expected 1 and 0")
        problems += expect_log(parity_log, "CACHE_DATA", "ON_USE",
                               cache_location(*line, data_bit_word(bit)), what)
        if status & (CAUSE_CORRECTED | CAUSE_HARD) != CAUSE_CORRECTED:
            problems.append(f"{what}: INT_STATUS 0x{status:x}, PARITY_CORRECTED alone "
                            f"expected")

        # The refetched line serves the next lookup without a failure
        before = await parity_counts(env)
        fills, slot = await lookup(env, target)
        steps = differences(before, await parity_counts(env))
        if slot.report["count"] != 1 or steps["CACHE_DATA_PARITY"]:
            problems.append(f"{what}: lookup after the refetch gave count "
                            f"{slot.report['count']} and {steps['CACHE_DATA_PARITY']} "
                            f"failures")
        dut._log.info(f"{what}: latency {env.latencies()[-1]} on the next hit")
    print(f"PARITY_HIT_LATENCY build={env.build.name} max={max(env.latencies())} "
          f"bound={LATENCY_HIT + 2 * DRAM_LATENCY} dram={DRAM_LATENCY}")
    await finish(env)
    raise_problems(env, problems)


@cocotb.test()
async def refetch_with_misses_latency(dut):
    env, bd, signatures, rng = await cache_start(dut, 6, 4, latency=DRAM_LATENCY)
    env.output_pause = 0.0
    env.saturate = True
    await set_scrub(env, False)
    failing, missing = signatures[:2]
    behind = signatures[2:]
    await warm(env, [failing] + behind)
    line = locate(bd, [failing])[failing.record]
    if bd.cache_line_of(missing.record) is not None:
        raise AssertionError(f"record {missing.record} cached before its first lookup")
    bound = LATENCY_HIT + 3 * DRAM_LATENCY
    problems = []

    # One candidate hits the failing line, the other misses
    bit = rng.randrange(CACHE_DATA_BITS)
    await clear_log(env)
    before = await parity_counts(env)
    for copy in range(2):
        bd.flip_cache_data(*line, bit, copy)
    first = len(env.done)
    env.send(env.traffic.beats(text_of(failing) + text_of(missing)))
    for other in behind:
        env.send(env.traffic.beats(text_of(other)[-env.build.beat_bytes:]))
    await finish(env, counters=False)
    slot = env.done[first]
    latencies = env.latencies()[first:]
    steps = differences(before, await parity_counts(env))
    parity_log = await read_log(env)
    dut._log.info(f"bit {bit} of line {line} with record {missing.record} missing: report "
                  f"count {slot.report['count']}, latencies {latencies}, bound {bound}, "
                  f"steps {steps}, log {log_text(parity_log)}")
    found = {entry[0] for entry in slot.report["entries"]}
    if {failing.sig_id, missing.sig_id} - found:
        problems.append(f"signatures {sorted({failing.sig_id, missing.sig_id} - found)} "
                        f"missing from the report")
    if max(latencies) > bound:
        problems.append(f"latencies {latencies} above {bound} cycles")
    if steps["CACHE_DATA_PARITY"] != 1 or steps["CACHE_TAG_PARITY"]:
        problems.append(f"CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, CACHE_TAG_PARITY "
                        f"{steps['CACHE_TAG_PARITY']}, expected 1 and 0")
    problems += expect_log(parity_log, "CACHE_DATA", "ON_USE",
                           cache_location(*line, data_bit_word(bit)), f"data bit {bit}")
    await finish(env)
    raise_problems(env, problems)


@cocotb.test()
async def tag_flip(dut):
    build = build_of(dut)
    env, bd, signatures, rng = await cache_start(dut, 4, 2)
    await set_scrub(env, False)

    # An impostor whose tag differs from the target's in the flipped bit
    target = signatures[0]
    flipped = 1
    impostor = Signature(90, bytes(rng.choice(ALPHABET) for _ in range(12)), class_index=5,
                         record=record_of_tag(build, build.cache_set(target.record),
                                              cache_tag_of(build, target.record) ^ 1 << flipped))
    env.table.add(impostor)
    await env.backdoor()
    problems = []

    for field in ("tag", "valid", "parity"):
        await warm(env, [target])
        line = locate(bd, [target])[target.record]
        tag = bd.cache_tag(*line, "tag")
        aimed = field == "tag" and tag == cache_tag_of(build, target.record) and (
            line[0] == build.cache_set(target.record))
        what = f"{field} bit of line {line}"
        found, _, fills, steps, log = await tag_flip_lookups(
            env, bd, line, field, flipped if field == "tag" else 0, target,
            impostor if field == "tag" else None, what)
        problems += found
        dut._log.info(f"{what}: tag 0x{tag:x} aimed at the impostor {aimed}, target fills "
                      f"{len(fills)}, steps {steps}, log {log_text(log)}")
        if field == "tag" and not aimed:
            dut._log.warning("the cache set and tag are not the record index fields, so the "
                             "impostor does not share the flipped line's set")
    await finish(env)
    raise_problems(env, problems)


@cocotb.test()
async def stuck_data_bit(dut):
    env, bd, signatures, rng = await cache_start(dut, 6, 3, latency=(100, 300))
    env.output_pause = 0.3
    await warm(env, signatures)
    target = signatures[2]
    line = locate(bd, [target])[target.record]
    bit = rng.randrange(CACHE_DATA_BITS)
    await clear_log(env)
    before = await parity_counts(env)
    scan_before = (await env.counters(("SCAN_ERRORS",)))["SCAN_ERRORS"]
    stored = bd.cache_data(*line, 0)
    stuck = bd.stick_cache_data(*line, bit, ((stored >> bit) & 1) ^ 1, 0)
    env.expected_retired = 1

    # Repeated hits at every offset, so that both lanes read the line
    env.check_reports = False
    first = len(env.done)
    for index in range(240):
        parts = [bytes(rng.choice(b".,;") for _ in range(rng.randint(0, 9)))]
        for _ in range(rng.randint(1, 3)):
            chosen = target if rng.random() < 0.7 else rng.choice(signatures)
            parts += [chosen.data, b"." * rng.randint(1, 4)]
        env.send(env.traffic.beats(b"".join(parts)))
    await finish(env, counters=False)
    env.check_reports = True

    steps = differences(before, await parity_counts(env))
    scans = (await env.counters(("SCAN_ERRORS",)))["SCAN_ERRORS"] - scan_before
    status = await env.read(INT_STATUS)
    retired = await env.read(CACHE_RETIRED)
    retirements = (await env.counters(("CACHE_RETIRED",)))["CACHE_RETIRED"]
    problems = []
    flagged = 0
    for slot in env.done[first:]:
        found = check_report(slot.expected, slot.report)
        if not found:
            continue
        wanted = {(m.sig_id, m.end) for m in slot.expected.listed(slot.report["generation"])}
        listed = {(s, e) for s, e, _ in slot.report["entries"]}
        if slot.report["scan_error"] and not slot.expected.scan_error and listed <= wanted:
            flagged += 1
            continue
        problems.append(f"packet {slot.number}: {found}")
    dut._log.info(f"stuck bit {bit} of line {line} copy 0: {len(env.done) - first} reports, "
                  f"{flagged} with scan_error, steps {steps}, SCAN_ERRORS {scans}, "
                  f"INT_STATUS 0x{status:x}")
    if not steps["CACHE_DATA_PARITY"]:
        problems.append("CACHE_DATA_PARITY did not move under the stuck bit")
    if flagged and not (status & CAUSE_HARD and scans >= flagged):
        problems.append(f"{flagged} reports flagged with PARITY_HARD "
                        f"{int(bool(status & CAUSE_HARD))} and SCAN_ERRORS {scans}")

    # The way is retired at its second failure after a refill, so the
    # failures stop long before the hits do
    set_index, way = line
    dut._log.info(f"CACHE_RETIRED 0x{retired:08x}, counter {retirements}")
    if retired != (1 << 16 | set_index << 2 | way) or retirements != 1:
        problems.append(f"CACHE_RETIRED 0x{retired:x} and counter {retirements}, expected "
                        f"one way retired at set {set_index} way {way}")
    if not status & CAUSE_HARD:
        problems.append("PARITY_HARD not raised by the retirement")
    if steps["CACHE_DATA_PARITY"] > 8:
        problems.append(f"{steps['CACHE_DATA_PARITY']} data failures with the way retired")

    # Still stuck, the retired way is never used and every report is exact
    for signature in signatures:
        env.send(env.traffic.beats(text_of(signature)))
    for _ in range(40):
        env.send(env.traffic.beats(target.data + b"." + target.data))
    await finish(env)
    after = differences(before, await parity_counts(env))
    if after["CACHE_DATA_PARITY"] != steps["CACHE_DATA_PARITY"]:
        problems.append("a data failure after the way was retired")
    stuck.release()
    raise_problems(env, problems)


# ============================================================================
# Scrub
# ============================================================================

@cocotb.test()
async def scrub_finds_idle_line(dut):
    env, bd, signatures, rng = await cache_start(dut, 4, 4)
    await warm(env, signatures)
    lines = locate(bd, signatures)
    target = signatures[3]
    line = lines[target.record]
    await clear_log(env)
    before = await parity_counts(env)
    drops = {}
    watcher = cocotb.start_soon(watch_valid(env, bd, [line], drops))
    bit = rng.randrange(CACHE_DATA_BITS)
    flipped = env.cycle
    bd.flip_cache_data(*line, bit, 1)
    found = await wait_drop(env, drops, line, 4 * env.build.cache_records, "scrub")
    watcher.cancel()
    steps = differences(before, await parity_counts(env))
    log = await read_log(env)
    status = await env.read(INT_STATUS)
    fills, slot = await lookup(env, target)
    dut._log.info(f"bit {bit} of line {line} copy 1 found {found - flipped} cycles after the "
                  f"flip, steps {steps}, log {log_text(log)}, {len(fills)} fills on next use")

    problems = expect_log(log, "CACHE_DATA", "BY_SCRUB", cache_location(*line, bit // 64),
                          "idle line")
    if steps["CACHE_DATA_PARITY"] != 1:
        problems.append(f"CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, expected 1")
    if not status & CAUSE_CORRECTED:
        problems.append("PARITY_CORRECTED cause not raised")
    if not fills or slot.report["count"] != 1:
        problems.append(f"next use: {len(fills)} fills, {slot.report['count']} matches")
    await finish(env)
    raise_problems(env, problems)


@cocotb.test()
async def scrub_disabled(dut):
    env, bd, signatures, rng = await cache_start(dut, 4, 5)
    await warm(env, signatures)
    await set_scrub(env, False)
    line = locate(bd, signatures)[signatures[0].record]
    build = env.build
    await clear_log(env)
    before = await parity_counts(env)
    bd.flip_cache_data(*line, rng.randrange(CACHE_DATA_BITS), 0)
    filter_word = (build.classes, rng.randrange(8), rng.randrange(build.segment_words))
    bd.flip_filter(*filter_word, rng.randrange(33), "a")
    await ClockCycles(dut.clk, 6 * max(build.cache_records, build.segment_words))
    steps = differences(before, await parity_counts(env))
    log = await read_log(env)
    valid = bd.cache_tag(*line, "valid")
    dut._log.info(f"scrub disabled: steps {steps}, log {log_text(log)}, line valid {valid}")
    problems = [f"{name} moved by {steps[name]} with the scrub disabled" for name in steps
                if steps[name]]
    if log["valid"] or not valid:
        problems.append(f"log {log_text(log)} and line valid {valid}")

    # Enabled again, both scrubs find their word
    await set_scrub(env, True)
    await ClockCycles(dut.clk, 6 * max(build.cache_records, build.segment_words))
    steps = differences(before, await parity_counts(env))
    dut._log.info(f"scrub enabled again: steps {steps}")
    if steps["CACHE_DATA_PARITY"] != 1 or steps["FILTER_REPAIRS"] != 1:
        problems.append(f"after enabling: CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, "
                        f"FILTER_REPAIRS {steps['FILTER_REPAIRS']}, expected 1 each")
    await finish(env)
    raise_problems(env, problems)


@cocotb.test()
async def scrub_pass_counts(dut):
    env, bd, signatures, rng = await cache_start(dut, 8, 6)
    env.input_pause = 0.9
    await warm(env, signatures)
    build = env.build
    before = await parity_counts(env)
    start_cycle = env.snapshot_cycle
    window = 12 * build.cache_records
    while env.cycle - start_cycle < window:
        if len(env.queue) < 2:
            chosen = rng.choice(signatures)
            env.send(env.traffic.beats(b"." * rng.randint(0, 40) + chosen.data))
        await ClockCycles(dut.clk, 20)
    after = await parity_counts(env)
    cycles = env.snapshot_cycle - start_cycle
    steps = differences(before, after)
    dut._log.info(f"light load over {cycles} cycles: {steps['CACHE_SCRUBS']} cache passes, "
                  f"{steps['FILTER_SCRUBS']} filter passes")
    print(f"SCRUB_PASSES build={build.name} cycles={cycles} "
          f"cache_passes={steps['CACHE_SCRUBS']} filter_passes={steps['FILTER_SCRUBS']}")
    problems = []
    if not 1 <= steps["CACHE_SCRUBS"] <= cycles // build.cache_records:
        problems.append(f"COUNT_CACHE_SCRUBS moved by {steps['CACHE_SCRUBS']} in {cycles} "
                        f"cycles over {build.cache_records} lines")
    if not 1 <= steps["FILTER_SCRUBS"] <= cycles // build.segment_words:
        problems.append(f"COUNT_FILTER_SCRUBS moved by {steps['FILTER_SCRUBS']} in {cycles} "
                        f"cycles over {build.segment_words} words")
    await finish(env)
    raise_problems(env, problems)


# ============================================================================
# Scrub invalidation against ADD and DELETE
# ============================================================================

class Meeting:
    """Times a scrub finding of one line against a command invalidation of it.

    S is a line the scrub visits well before the target T. Flipping S and
    waiting for its invalidation fixes the scrub pointer, and T is then
    visited a fixed number of cycles later, as long as the cache stays idle.
    """

    def __init__(self, env, bd, rng, signatures):
        self.env = env
        self.bd = bd
        self.random = rng
        self.signatures = signatures
        self.generation = 0
        self.next_id = 500

    def lines(self):
        return locate(self.bd, [self.scout, self.target])

    async def order(self):
        """Visit order from one flip of every line, the first and last kept."""
        env, bd = self.env, self.bd
        await warm(env, self.signatures)
        lines = locate(bd, self.signatures)
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, list(lines.values()), drops))
        for line in lines.values():
            bd.flip_cache_data(*line, 0, 0)
        for line in lines.values():
            await wait_drop(env, drops, line, 4 * env.build.cache_records, "ordering")
        watcher.cancel()
        ordered = sorted(self.signatures, key=lambda s: drops[lines[s.record]][0])
        self.scout, self.target = ordered[0], ordered[-1]

    async def command(self, operation):
        """Descriptor images of a DELETE or of an ADD that reuses the target's record."""
        env = self.env
        self.generation += 1
        env.generations = (self.generation - 1, self.generation)
        if operation == "DELETE":
            self.target.delete_gen = self.generation
            env.table.write_record(self.target)
            return [descriptor(OP_DELETE, FLAG_COMMIT, self.target.class_index,
                               self.target.record, generation=self.generation)]
        fresh = Signature(self.next_id, bytes(self.random.choice(ALPHABET) for _ in range(10)),
                          class_index=5, record=self.target.record, add_gen=self.generation)
        self.next_id += 1
        row, new_row, head = env.table.add(fresh)
        self.target = fresh
        return [add_descriptor(env.table, fresh, row, new_row, head, self.generation)]

    async def post(self, images):
        await self.env.post(images, wait=False)
        await self.env.wait_ring()
        self.env.generations = (self.generation,)

    async def latency(self, operation):
        """Cycles from the post to the target's invalidation."""
        env, bd = self.env, self.bd
        await warm(env, [self.scout, self.target])
        line = self.lines()[self.target.record]
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, [line], drops))
        images = await self.command(operation)
        posted = env.cycle
        await self.post(images)
        watcher.cancel()
        if not drops.get(line):
            raise AssertionError(f"{operation} did not invalidate line {line}")
        return drops[line][0] - posted

    # Each trial flips the scout and target again after their refill. A scrub
    # pass over the idle cache first passes both lines and clears their suspect
    # bits, or the flip would retire their ways.
    async def pass_checks(self):
        await ClockCycles(self.env.dut.clk, 4 * self.env.build.cache_records)

    async def distance(self):
        """Cycles from the scrub finding S to its visit of T."""
        env, bd = self.env, self.bd
        await warm(env, [self.scout, self.target])
        lines = self.lines()
        scout, target = lines[self.scout.record], lines[self.target.record]
        await self.pass_checks()
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, [scout, target], drops))
        bd.flip_cache_data(*scout, 1, 0)
        found = await wait_drop(env, drops, scout, 4 * env.build.cache_records, "distance")
        bd.flip_cache_data(*target, 1, 0)
        visited = await wait_drop(env, drops, target, 4 * env.build.cache_records, "distance")
        watcher.cancel()
        return visited - found, lines

    async def trial(self, operation, offset, latency, distance, lines):
        """Aim the invalidation at the scrub's visit of T plus offset cycles."""
        env, bd = self.env, self.bd
        await warm(env, [self.scout, self.target])
        if self.lines() != lines:
            return None
        scout, target = lines[self.scout.record], lines[self.target.record]
        await self.pass_checks()
        await clear_log(env)
        before = await parity_counts(env)
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, [scout, target], drops))
        bd.flip_cache_data(*scout, 2, 1)
        found = await wait_drop(env, drops, scout, 4 * env.build.cache_records, "trial")
        post_at = found + distance + offset - latency
        if post_at <= env.cycle + 1:
            raise AssertionError(f"scrub distance {distance} too short for an invalidation "
                                 f"latency of {latency}")
        await ClockCycles(env.dut.clk, post_at - 1 - env.cycle)
        bit = self.random.randrange(CACHE_DATA_BITS)
        bd.flip_cache_data(*target, bit, 0)
        images = await self.command(operation)
        posted = env.cycle
        await self.post(images)
        dropped = drops.get(target, [None])[0]
        still_valid = bd.cache_tag(*target, "valid")
        watcher.cancel()
        steps = differences(before, await parity_counts(env))
        log = await read_log(env)
        fills, slot = await lookup(env, self.target)

        problems = []
        what = f"{operation} aimed {offset:+d}"
        scrub_found = steps["CACHE_DATA_PARITY"] - 1
        if still_valid:
            problems.append(f"{what}: line {target} valid after the descriptor")
        if scrub_found not in (0, 1):
            problems.append(f"{what}: CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, "
                            f"expected 1 or 2")
        if scrub_found == 1:
            problems += expect_log(log, "CACHE_DATA", "BY_SCRUB",
                                   cache_location(*target, data_bit_word(bit)), what)
        if not fills:
            problems.append(f"{what}: the lookup after the invalidation did not refetch")
        text = (f"{what}: invalidated {dropped - posted if dropped else None} cycles after "
                f"the post (command alone {latency}), scrub found it {scrub_found}, "
                f"{len(fills)} fills, report count {slot.report['count']}")
        return scrub_found, text, problems


@cocotb.test()
async def scrub_meets_invalidation(dut):
    assertions = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    build = build_of(dut)
    signatures = spread_signatures(build, rng, 8)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0, latency=DRAM_LATENCY)
    env.assertions = assertions
    env.dram.latency_by_id[RING_ID] = 20
    meeting = Meeting(env, Backdoor(env), rng, signatures)
    await meeting.order()
    latency = {operation: await meeting.latency(operation) for operation in ("DELETE", "ADD")}
    distance, lines = await meeting.distance()
    dut._log.info(f"scout record {meeting.scout.record}, target record "
                  f"{meeting.target.record}, lines {lines}, scrub distance {distance}, "
                  f"invalidation latency {latency}")

    problems = []
    outcomes = {"DELETE": set(), "ADD": set()}
    for offset in range(-5, 6):
        for operation in ("DELETE", "ADD"):
            result = await meeting.trial(operation, offset, latency[operation], distance,
                                         lines)
            if result is None:
                distance, lines = await meeting.distance()
                result = await meeting.trial(operation, offset, latency[operation],
                                             distance, lines)
            if result is None:
                raise AssertionError("the cached lines moved between trials")
            found, text, found_problems = result
            dut._log.info(text)
            outcomes[operation].add(found)
            problems += found_problems
    await finish(env)

    # Both outcomes at some offset show that the sweep crossed the meeting cycle
    for operation, seen in outcomes.items():
        if seen != {0, 1}:
            problems.append(f"{operation}: scrub outcomes {sorted(seen)} over the sweep, the "
                            f"meeting cycle was not crossed")
    raise_problems(env, problems)


# ============================================================================
# Lookups in flight at a scrub invalidation
# ============================================================================

IN_FLIGHT_OFFSETS = range(-8, 9)


class InFlight:
    """Times a lookup against the scrub's finding of a failing line.

    The Meeting's scout fixes the scrub pointer, so the scrub reaches the
    target line a fixed number of cycles after the scout's invalidation. The
    packet is sent so that a failing hit on the line alone would invalidate it
    offset cycles after the scrub's own invalidation would. The reader is the
    target, or a neighbour in another way of the target's set.
    """

    def __init__(self, env, bd, meeting, reader):
        self.env = env
        self.bd = bd
        self.meeting = meeting
        self.reader = reader

    def lines(self):
        return locate(self.bd, [self.meeting.scout, self.meeting.target, self.reader])

    async def warm(self):
        meeting = self.meeting
        await warm(self.env, [meeting.scout, meeting.target, self.reader])
        await ClockCycles(self.env.dut.clk, 8)

    async def send_at(self, cycle, signature):
        env = self.env
        if cycle <= env.cycle + 1:
            raise AssertionError(f"send cycle {cycle} already passed at cycle {env.cycle}")
        await ClockCycles(env.dut.clk, cycle - env.cycle)
        env.send(env.traffic.beats(text_of(signature)))

    async def hit_latency(self):
        """Cycles from the send to the invalidation by a failing hit of the target."""
        env, bd = self.env, self.bd
        target = self.meeting.target
        await set_scrub(env, False)

        # The ordering flips left every line suspect, so the hits of a second
        # warming pass the refilled lines before the flip, or it would retire
        # the target's way
        await self.warm()
        await self.warm()
        line = self.lines()[target.record]
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, [line], drops))
        for copy in range(2):
            bd.flip_cache_data(*line, 5, copy)
        sent = env.cycle + 4
        await self.send_at(sent, target)
        await finish(env, counters=False)
        watcher.cancel()
        await set_scrub(env, True)
        if not drops.get(line):
            raise AssertionError(f"failing hit did not invalidate line {line}")
        return drops[line][0] - sent

    # Each trial flips the scout and target again after their refill. A scrub
    # pass over the idle cache first passes both lines and clears their suspect
    # bits, or the flip would retire their ways.
    async def pass_checks(self):
        await ClockCycles(self.env.dut.clk, 4 * self.env.build.cache_records)

    async def distance(self):
        await self.warm()
        distance, lines = await self.meeting.distance()
        lines.update(locate(self.bd, [self.reader]) if self.reader.record not in lines else {})
        return distance, lines

    async def trial(self, offset, hit, distance, lines):
        env, bd, meeting = self.env, self.bd, self.meeting
        await self.warm()
        if self.lines() != lines:
            return None
        scout, target, reader = (lines[meeting.scout.record], lines[meeting.target.record],
                                 lines[self.reader.record])
        await self.pass_checks()
        before = await parity_counts(env, PARITY_COUNTERS + ("SCAN_ERRORS",))
        drops = {}
        watcher = cocotb.start_soon(watch_valid(env, bd, [scout, target], drops))
        fills = []
        reads = cocotb.start_soon(env.watch_record(self.reader.record, fills))
        bd.flip_cache_data(*scout, 2, 1)
        found = await wait_drop(env, drops, scout, 4 * env.build.cache_records, "scout")

        # The scout's event is cleared, so that OVERFLOW tells of two events
        await clear_log(env)
        bit = meeting.random.randrange(CACHE_DATA_BITS)
        flipped = env.cycle
        for copy in range(2):
            bd.flip_cache_data(*target, bit, copy)
        first = len(env.done)
        await self.send_at(found + distance - hit + offset, self.reader)
        await finish(env, counters=False)
        watcher.cancel()
        reads.cancel()
        steps = differences(before, await parity_counts(env, PARITY_COUNTERS + ("SCAN_ERRORS",)))
        steps["CACHE_DATA_PARITY"] -= 1
        log = await read_log(env)
        status = await env.read(INT_STATUS)
        slot = env.done[first]
        latency = env.latencies()[first]
        refetches = len(fills_after(fills, flipped))
        dropped = drops.get(target, [None])[0]

        what = f"record {self.reader.record} at offset {offset:+d}"
        found_by = steps["CACHE_DATA_PARITY"]
        problems = []
        if slot.report["count"] != 1:
            problems.append(f"{what}: report count {slot.report['count']}, expected 1")
        if slot.report["scan_error"] or steps["SCAN_ERRORS"]:
            problems.append(f"{what}: scan error flag {slot.report['scan_error']}, "
                            f"SCAN_ERRORS {steps['SCAN_ERRORS']}")
        if found_by not in (1, 2) or steps["CACHE_TAG_PARITY"]:
            problems.append(f"{what}: CACHE_DATA_PARITY {found_by} and CACHE_TAG_PARITY "
                            f"{steps['CACHE_TAG_PARITY']} for the target, expected 1 or 2 "
                            f"and 0")
        if dropped is None:
            problems.append(f"{what}: line {target} not invalidated")
        kinds = ("ON_USE", "BY_SCRUB") if self.reader is meeting.target else ("BY_SCRUB",)
        location = cache_location(*target, data_bit_word(bit))
        if log["kind"] not in kinds:
            problems.append(f"{what}: PARITY_LOG {log_text(log)}, expected one of {kinds}")
        else:
            problems += expect_log(log, "CACHE_DATA", log["kind"], location, what)
        if log["overflow"] != (found_by == 2):
            problems.append(f"{what}: PARITY_LOG overflow {int(log['overflow'])} after "
                            f"{found_by} events")
        if status & (CAUSE_CORRECTED | CAUSE_HARD) != CAUSE_CORRECTED:
            problems.append(f"{what}: INT_STATUS 0x{status:x}, PARITY_CORRECTED alone expected")
        if self.reader is meeting.target:
            outcome = {2: "both"}.get(found_by, "lookup" if log["kind"] == "ON_USE" else "scrub")
            if refetches != 1:
                problems.append(f"{what}: {refetches} fills of the record, expected 1")
            if latency > LATENCY_HIT + 2 * DRAM_LATENCY:
                problems.append(f"{what}: latency {latency} above "
                                f"{LATENCY_HIT + 2 * DRAM_LATENCY} cycles")
        else:
            outcome = "scrub" if dropped == found + distance else "scrub moved"
            if found_by != 1:
                problems.append(f"{what}: {found_by} data failures, the scrub's alone expected")
            if refetches or latency > LATENCY_HIT:
                problems.append(f"{what}: neighbour in line {reader} took {refetches} fills "
                                f"and {latency} cycles, a hit expected")

        # The next lookup of the reader hits a sound line
        for way in range(self.env.build.cache_ways):
            problems += [f"{what}: {p}" for p in cache_line_sound(env, bd, target[0], way)]
        before = await parity_counts(env)
        fills, slot = await lookup(env, self.reader)
        after = differences(before, await parity_counts(env))
        if slot.report["count"] != 1 or after["CACHE_DATA_PARITY"] or after["CACHE_TAG_PARITY"]:
            problems.append(f"{what}: next lookup gave count {slot.report['count']} with "
                            f"steps {after}")
        text = (f"{what}: {outcome}, {found_by} data failures, log {log_text(log)}, "
                f"{refetches} fills, latency {latency}, target invalidated "
                f"{dropped - found if dropped else None} cycles after the scout")
        return outcome, text, problems


async def in_flight_sweep(dut, seed, neighbour):
    assertions = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    build = build_of(dut)
    signatures = spread_signatures(build, rng, 8)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0, latency=DRAM_LATENCY,
                      watchdog_cycles=1000000)
    env.assertions = assertions
    bd = Backdoor(env)
    meeting = Meeting(env, bd, rng, signatures)
    await meeting.order()
    reader = meeting.target
    if neighbour:
        reader = Signature(90, bytes(rng.choice(ALPHABET) for _ in range(12)), class_index=5,
                           record=meeting.target.record + build.set_stride)
        env.table.add(reader)
        await env.backdoor()
    flight = InFlight(env, bd, meeting, reader)
    hit = await flight.hit_latency()
    distance, lines = await flight.distance()
    if neighbour and lines[reader.record][0] != lines[meeting.target.record][0]:
        raise AssertionError(f"neighbour line {lines[reader.record]} outside the set of "
                             f"{lines[meeting.target.record]}")
    dut._log.info(f"scout record {meeting.scout.record}, target record {meeting.target.record}, "
                  f"reader record {reader.record}, lines {lines}, scrub distance {distance}, "
                  f"failing hit invalidates {hit} cycles after the send")

    problems = []
    outcomes = set()
    for offset in IN_FLIGHT_OFFSETS:
        result = await flight.trial(offset, hit, distance, lines)
        if result is None:
            distance, lines = await flight.distance()
            result = await flight.trial(offset, hit, distance, lines)
        if result is None:
            raise AssertionError("the cached lines moved between trials")
        outcome, text, found_problems = result
        dut._log.info(text)
        outcomes.add(outcome)
        problems += found_problems
    await finish(env)
    dut._log.info(f"outcomes over the sweep: {sorted(outcomes)}")
    return env, outcomes, problems


@cocotb.test()
async def lookup_meets_scrub_invalidation(dut):
    env, outcomes, problems = await in_flight_sweep(dut, 8, neighbour=False)

    # The lookup found the failure at the early offsets and the scrub at the late ones
    if not {"lookup", "scrub"} <= outcomes:
        problems.append(f"outcomes {sorted(outcomes)} over the sweep, the scrub's visit was "
                        f"not crossed")
    raise_problems(env, problems)


@cocotb.test()
async def neighbour_lookup_meets_scrub(dut):
    env, outcomes, problems = await in_flight_sweep(dut, 9, neighbour=True)

    # A neighbour's lookup in the scrub's read cycle moves the scrub's invalidation
    if "scrub moved" not in outcomes:
        problems.append(f"outcomes {sorted(outcomes)} over the sweep, no lookup took the "
                        f"scrub's read cycle")
    raise_problems(env, problems)
