# ============================================================================
# test_parity.py : filter parity errors, repair and scrub
# ============================================================================

import math
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dmsn_backdoor import CACHE_DATA_BITS, Backdoor
from dmsn_env import (ARRAY_FILTER, ARRAY_SHADOW, CAUSE_DESCRIPTOR_FAILED,
                      CAUSE_PARITY_CORRECTED, CAUSE_PARITY_HARD, CTRL, CTRL_ENGINE,
                      CTRL_RESTART, CTRL_SCAN, CTRL_SCRUB, COUNTERS, CUR_GEN_LO, ENGINE_STOPPED,
                      INT_ENABLE, INT_STATUS, KIND_BY_SCRUB, KIND_HARD, KIND_ON_SET, KIND_ON_USE,
                      LOG_OVERFLOW, LOG_VALID, PARITY_LOG, RING_CONSUMER, STATUS, Env,
                      describe_parity_log, filter_location, finish, parity_log_value,
                      offer_write, parse_parity_log, start, take_write, watchdog)
from dmsn_model import ERR_PARITY, ERROR_NAMES, descriptor_error
from dmsn_tables import (FAMILY_B, FILTER_PARITY_BIT, FILTER_WORD_BITS, OP_NOP, Signature,
                         add_descriptor, descriptor, random_key, rebuild_images)

LETTERS = b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ"
ALPHABET = LETTERS + b"0123456789/_-"
FILLER = b" .,;:"
DIGITS = b"0123456789 "

PARITY_CAUSES = CAUSE_PARITY_CORRECTED | CAUSE_PARITY_HARD
ERROR_COUNTERS = ("PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD")
PARITY_COUNTERS = ERROR_COUNTERS + ("FILTER_SCRUBS", "DESCRIPTORS_FAILED")
ADD_COST_LIMIT = 32
COUNT_STEP_BITS = 9
COUNT_DESCRIPTORS_DONE = COUNTERS.index("DESCRIPTORS_DONE")
PASS_LIMIT = 40000
REPAIR_LEAD = 400
RESET_OFFSETS = 12
RESET_BEFORE_WRITE = 4

# After the filter and cache sweeps, before the tracker's
LATE_IN_SWEEP = 400


# ============================================================================
# Signatures and traffic
# ============================================================================

def text(rng, length, alphabet=ALPHABET):
    return bytes(rng.choice(alphabet) for _ in range(length))


def background(rng, count, first_id, alphabet=ALPHABET):
    return [Signature(first_id + index, text(rng, rng.randint(4, 32), alphabet),
                      nocase=rng.random() < 0.5, group=rng.randrange(4))
            for index in range(count)]


def every_lane(env, data, prefix=0):
    """Payload with data ending once in every byte lane, and in every beat.

    The copies are spaced by a period prime to the beat width, and no longer
    than a beat.
    """
    width = env.build.beat_bytes
    gap = 1
    while math.gcd(len(data) + gap, width) != 1:
        gap += 1
    if len(data) + gap > width:
        raise ValueError(f"{len(data)} bytes do not end in every beat of {width}")
    return b"." * prefix + (data + b"." * gap) * width


def send_every_lane(env, signature, packets=4):
    """Packets with the signature in every lane. Returns the number of beats sent."""
    beats = 0
    for number in range(packets):
        packet = env.traffic.beats(every_lane(env, signature.data, number % 3))
        env.send(packet)
        beats += len(packet)
    return beats


def random_payload(rng, pool, length=160):
    parts = []
    while sum(map(len, parts)) < length:
        parts.append(text(rng, rng.randint(0, 24), FILLER + LETTERS))
        if pool and rng.random() < 0.6:
            parts.append(rng.choice(pool).data)
    return b"".join(parts)[:length]


class Feeder:
    """Keeps a few packets queued until stopped."""

    def __init__(self, env, rng, pool, depth=3):
        self.env = env
        self.random = rng
        self.pool = pool
        self.depth = depth
        self.running = False

    async def run(self):
        env = self.env
        while self.running:
            while len(env.queue) < self.depth:
                flow = self.random.randrange(16)
                env.send_segment(flow, random_payload(self.random, self.pool))
            await ClockCycles(env.dut.clk, 8)

    def start(self):
        self.running = True
        cocotb.start_soon(self.run())

    def stop(self):
        self.running = False


# ============================================================================
# Host view of the parity registers
# ============================================================================

class Parity:
    """Counters, PARITY_LOG and causes as software reads them, and the backdoor."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.backdoor = Backdoor(env)

    async def counts(self):
        return await self.env.counters(PARITY_COUNTERS)

    async def log(self):
        return await self.env.read(PARITY_LOG)

    async def causes(self):
        return await self.env.read(INT_STATUS) & PARITY_CAUSES

    async def clear(self):
        """Clear PARITY_LOG and the parity causes."""
        await self.env.write(PARITY_LOG, LOG_VALID)
        await self.env.write(INT_STATUS, PARITY_CAUSES)

    async def scrub(self, enabled):
        env = self.env
        await env.set_ctrl(env.first_match, env.ctrl_engine, env.ctrl_scan, scrub=enabled)
        await ClockCycles(self.dut.clk, 8)

    # ---------------------------------------------------------------- checks

    def count(self, what, counts, name, low, high=None):
        value = counts[name]
        if value < low or (high is not None and value > high):
            limit = f"{low}" if high == low else f"{low} to {'any' if high is None else high}"
            self.env.fail(f"{what}: {name} {value}, expected {limit}")

    async def expect_clean(self, what):
        counts = await self.counts()
        for name in ERROR_COUNTERS:
            self.count(what, counts, name, 0, 0)
        log = await self.log()
        if log:
            self.env.fail(f"{what}: PARITY_LOG {describe_parity_log(log)}, expected empty")
        causes = await self.causes()
        if causes:
            self.env.fail(f"{what}: INT_STATUS parity causes 0x{causes:02x}, expected none")
        return counts

    async def expect_log(self, what, array, kind, location, overflow=None):
        value = await self.log()
        log = parse_parity_log(value)
        seen = (log["valid"], log["array"], log["kind"], log["location"])
        if seen != (True, array, kind, location) or (
                overflow is not None and log["overflow"] != overflow):
            want = describe_parity_log(parity_log_value(array, kind, location, bool(overflow)))
            either = " with or without overflow" if overflow is None else ""
            self.env.fail(f"{what}: PARITY_LOG {describe_parity_log(value)}, expected "
                          f"{want}{either}")
        return log

    async def expect_causes(self, what, want):
        seen = await self.causes()
        if seen != want:
            self.env.fail(f"{what}: INT_STATUS parity causes 0x{seen:02x}, expected 0x{want:02x}")

    def expect_word(self, what, physical, segment, word, rams=None):
        """Every RAM of a word holds the host view's word with good parity."""
        want = self.env.table.filter_words(physical, segment)[word]
        for ram in rams or self.backdoor.ram_names():
            seen = self.backdoor.filter_word(physical, segment, word, ram)
            if seen != want:
                self.env.fail(f"{what}: filter {physical} segment {segment} word {word} RAM "
                              f"{ram} holds 0x{seen:09x}, expected 0x{want:09x}")

    # ---------------------------------------------------------------- errors

    async def flip(self, *flips):
        """Flip bits given as (physical, segment, word, bit, ram) on one falling edge.

        The read-modify-write is kept away from the rising edge, so a write by
        the block in the same cycle is never merged with a stale word.
        """
        await FallingEdge(self.dut.clk)
        for physical, segment, word, bit, ram in flips:
            self.backdoor.flip_filter(physical, segment, word, bit, ram)

    async def stick(self, physical, segment, word, bit, value, ram):
        await FallingEdge(self.dut.clk)
        return self.backdoor.stick_filter(physical, segment, word, bit, value, ram)

    async def passes(self, count=2, limit=PASS_LIMIT):
        """Wait for count more scrub passes, so every word is visited once after now."""
        env = self.env
        first = (await env.counters(("FILTER_SCRUBS",)))["FILTER_SCRUBS"]
        start_cycle = env.cycle
        while True:
            await ClockCycles(self.dut.clk, 64)
            now = (await env.counters(("FILTER_SCRUBS",)))["FILTER_SCRUBS"]
            if now - first >= count:
                return
            if env.cycle - start_cycle > limit:
                raise AssertionError(f"FILTER_SCRUBS stepped {now - first} times in {limit} "
                                     f"cycles, {count} passes awaited")

    def copy_ram(self, rng):
        return rng.randrange(self.env.build.copies), rng.randrange(2)


def key_word(env, signature, segment):
    """Filter, word and bit of one segment's index of a signature's class key."""
    physical = env.table.map[signature.class_index]
    index = env.table.filter_index(physical, env.table.class_key(signature))[segment]
    word, bit = divmod(index, FILTER_WORD_BITS)
    return physical, word, bit


def placed(env, signature):
    """Give a new signature its class and record, as the table's ADD does."""
    signature.class_index = env.table.choose_class(len(signature.data))
    signature.record = len(env.table.signatures)
    return signature


async def ring_add(env, signatures):
    """ADD through the ring without a commit, so every record is live in generation 0.

    Callers keep the keys out of the packets in flight.
    """
    images = []
    for signature in signatures:
        row, new_row, head = env.table.add(signature)
        images.append(add_descriptor(env.table, signature, row, new_row, head))
    await env.post(images)
    env.table.dirty_rows.clear()
    env.table.dirty_filters.clear()


async def hold_bits(env, rng, first_id):
    """ADD one signature of every class through the ring.

    Backdoor loads leave the holds-bits flags clear, and only a filter that
    holds bits is cleared when it is retired.
    """
    signatures = []
    for class_index, length in enumerate(env.build.class_lengths):
        signatures.append(Signature(first_id + class_index,
                                    text(rng, max(length, 4) + rng.randint(0, 8), LETTERS),
                                    class_index=class_index))
    await ring_add(env, signatures)
    return signatures


async def setup(dut, seed, count=40, **options):
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    target = Signature(1, text(rng, 5, LETTERS))
    env = await start(dut, [target] + background(rng, count, 2), **options)
    await hold_bits(env, rng, 2 + count)
    parity = Parity(env)
    await parity.expect_clean("after the load")
    return env, parity, rng, target


async def expect_found(env, signature, numbers):
    missing = [s.number for s in env.done if s.number in numbers
               and not any(sig == signature.sig_id for sig, _, _ in s.report["entries"])]
    if missing:
        env.fail(f"signature {signature.sig_id} missing from packets {missing}")


# ============================================================================
# Command engine cost
# ============================================================================

class Engine:
    """Descriptor pushes into the prefetch buffer and completions, by cycle.

    An ADD's cost runs from the later of its push and the completion of the
    descriptor before it to its own completion, as in the command unit's
    add-cost figure.
    """

    def __init__(self, env):
        self.env = env
        command = env.dut.u_top.u_command
        self.push = command.u_fetch.buffer_push
        self.steps = command.command_counts
        self.pushes = []
        self.dones = []
        self.cycle = 0
        cocotb.start_soon(self.run())

    async def run(self):
        shift = COUNT_DESCRIPTORS_DONE * COUNT_STEP_BITS
        mask = (1 << COUNT_STEP_BITS) - 1
        while True:
            await RisingEdge(self.env.dut.clk)
            self.cycle += 1
            if int(self.push.value):
                self.pushes.append(self.cycle)
            if (int(self.steps.value) >> shift) & mask:
                self.dones.append(self.cycle)

    def mark(self):
        return len(self.pushes), len(self.dones)

    def costs(self, mark):
        pushes = self.pushes[mark[0]:]
        dones = self.dones[mark[1]:]
        previous = self.dones[mark[1] - 1] if mark[1] else 0
        costs = []
        for push, done in zip(pushes, dones):
            costs.append(done - max(push, previous))
            previous = done
        return costs


# ============================================================================
# Single errors
# ============================================================================

@cocotb.test()
async def set_bit_in_every_beat(dut):
    env, parity, rng, target = await setup(dut, 1)
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    ram = parity.copy_ram(rng)
    location = filter_location(physical, segment, word)

    # The copy reads the key's bit as 0 with the scrub held off
    await parity.scrub(False)
    await parity.flip((physical, segment, word, bit, ram))
    await ClockCycles(dut.clk, 2)
    stored = parity.backdoor.filter_word(physical, segment, word, ram)
    if (stored >> bit) & 1:
        raise AssertionError(f"backdoor flip of bit {bit} left 0x{stored:09x}")
    first = env.packets_sent
    beats = send_every_lane(env, target)
    await env.drain()
    env.check()
    await expect_found(env, target, range(first, env.packets_sent))
    counts = await parity.counts()
    parity.count("after the probes", counts, "PROBE_PARITY", 1, beats)
    parity.count("after the probes", counts, "FILTER_REPAIRS", 0, 0)
    await parity.expect_log("after the probes", ARRAY_FILTER, KIND_ON_USE,
                            filter_location(physical, segment, 0))

    # The scrub repairs the word
    await parity.clear()
    await parity.scrub(True)
    await parity.passes()
    parity.expect_word("after the scrub", physical, segment, word)
    counts = await parity.counts()
    parity.count("after the scrub", counts, "FILTER_REPAIRS", 1, 1)
    parity.count("after the scrub", counts, "FILTER_HARD", 0, 0)
    await parity.expect_log("after the scrub", ARRAY_FILTER, KIND_BY_SCRUB, location, False)
    await parity.expect_causes("after the scrub", CAUSE_PARITY_CORRECTED)
    await finish(env)


def low_word(env, signatures, limit=8):
    """Segment and key word of the first signature with a key word below limit."""
    for signature in signatures:
        if len(signature.data) > env.build.beat_bytes - 2:
            continue
        for segment in range(8):
            physical, word, bit = key_word(env, signature, segment)
            if word < limit:
                return signature, segment, physical, word, bit
    return None


def next_number(env):
    """Number that a packet queued now will take when its first beat is accepted."""
    waiting = env.current is not None and env.beat_index == 0
    return env.packets_sent + len(env.queue) + int(waiting)


async def watch_word(env, physical, segment, word, ram, want, seen):
    """Cycle in which a RAM word first reads want."""
    backdoor = Backdoor(env)
    while backdoor.filter_word(physical, segment, word, ram) != want:
        await FallingEdge(env.dut.clk)
    seen.append(env.cycle)


@cocotb.test()
async def repair_under_every_beat(dut):
    env, parity, rng, target = await setup(dut, 18)

    # A signature whose key word comes early in the scrub pass
    chosen = low_word(env, [target] + list(env.table.signatures.values()))
    number = 500
    while chosen is None:
        extras = [placed(env, Signature(number + index, text(rng, 5, LETTERS)))
                  for index in range(4)]
        number += len(extras)
        await ring_add(env, extras)
        chosen = low_word(env, extras)
    signature, segment, physical, word, bit = chosen
    ram = parity.copy_ram(rng)
    want = env.table.filter_words(physical, segment)[word]
    dut._log.info(f"signature {signature.sig_id}: filter {physical} segment {segment} word "
                  f"{word} bit {bit} in RAM {ram}")

    # The flip follows a pass step, so the pointer is near word 0
    await parity.scrub(True)
    before = await parity.counts()
    while (await parity.counts())["FILTER_SCRUBS"] == before["FILTER_SCRUBS"]:
        await ClockCycles(dut.clk, 4)
    await parity.flip((physical, segment, word, bit, ram))
    flip_cycle = env.cycle
    repaired = []
    cocotb.start_soon(watch_word(env, physical, segment, word, ram, want, repaired))

    # Every beat carries the signature until software sees the repair
    first = env.packets_sent
    counts = before
    while counts["FILTER_REPAIRS"] == before["FILTER_REPAIRS"]:
        if env.cycle - flip_cycle > 4 * PASS_LIMIT:
            raise AssertionError(f"no repair in {4 * PASS_LIMIT} cycles of traffic")
        while len(env.queue) < 3:
            send_every_lane(env, signature, 1)
        counts = await parity.counts()
    seen_cycle = env.snapshot_cycle
    last = next_number(env)
    send_every_lane(env, signature, 1)
    await env.drain()
    env.check()
    if not repaired:
        env.fail("FILTER_REPAIRS stepped, the RAM word still reads unrepaired")
    repair_cycle = repaired[0] if repaired else seen_cycle
    batch = [slot for slot in env.done if first <= slot.number < env.packets_sent]
    ahead = sum(slot.first_cycle <= repair_cycle for slot in batch)
    dut._log.info(f"flip in cycle {flip_cycle}, word repaired in cycle {repair_cycle}, "
                  f"FILTER_REPAIRS seen in the snapshot of cycle {seen_cycle}, and "
                  f"{ahead} packets probed before and {len(batch) - ahead} after the repair")
    last_slot = next(slot for slot in batch if slot.number == last)
    if not seen_cycle < last_slot.first_cycle:
        env.fail(f"packet {last} entered in cycle {last_slot.first_cycle}, not after the "
                 f"repair was read in cycle {seen_cycle}")
    if not ahead:
        env.fail("no packet was probed before the repair")

    # More traffic over the repaired word
    send_every_lane(env, signature, 4)
    await env.drain()
    env.check()
    await expect_found(env, signature, range(first, env.packets_sent))
    parity.expect_word("after the traffic", physical, segment, word)
    counts = await parity.counts()
    parity.count("after the traffic", counts, "FILTER_REPAIRS", before["FILTER_REPAIRS"] + 1,
                 before["FILTER_REPAIRS"] + 1)
    parity.count("after the traffic", counts, "FILTER_HARD", 0, 0)
    await finish(env)


async def flip_probed_bit(dut, seed, choose_bit):
    """Flip one bit of a word that a packet's windows read, then let the scrub repair it."""
    env, parity, rng, target = await setup(dut, seed)
    class_index = target.class_index
    physical = env.table.map[class_index]
    length = env.build.class_lengths[class_index]
    payload = text(rng, 40, DIGITS)
    window = payload[20 - length:20]
    segment = rng.randrange(8)
    index = env.table.filter_index(physical, window)[segment]
    word = index // FILTER_WORD_BITS
    bit = choose_bit(env.table.filter_words(physical, segment)[word], index % FILTER_WORD_BITS)
    ram = parity.copy_ram(rng)
    env.dut._log.info(f"flip of filter {physical} segment {segment} word {word} bit {bit} in "
                      f"RAM {ram}")

    await parity.scrub(False)
    await parity.flip((physical, segment, word, bit, ram))
    beats = 0
    for shift in range(env.build.beat_bytes):
        packet = env.traffic.beats(b" " * shift + payload)
        env.send(packet)
        beats += len(packet)
    packet = env.traffic.beats(every_lane(env, target.data))
    env.send(packet)
    beats += len(packet)
    await env.drain()
    env.check()
    await expect_found(env, target, [env.packets_sent - 1])
    counts = await parity.counts()
    parity.count("after the probes", counts, "PROBE_PARITY", 1, beats)
    await parity.expect_log("after the probes", ARRAY_FILTER, KIND_ON_USE,
                            filter_location(physical, segment, 0))

    # Probes may still fail ahead of the repair, which is the last event
    await parity.clear()
    await parity.scrub(True)
    for _ in range(3):
        env.send(env.traffic.beats(payload))
    await parity.passes()
    await env.drain()
    parity.expect_word("after the scrub", physical, segment, word)
    counts = await parity.counts()
    parity.count("after the scrub", counts, "FILTER_REPAIRS", 1, 1)
    parity.count("after the scrub", counts, "FILTER_HARD", 0, 0)
    await parity.expect_log("after the scrub", ARRAY_FILTER, KIND_BY_SCRUB,
                            filter_location(physical, segment, word))
    await parity.expect_causes("after the scrub", CAUSE_PARITY_CORRECTED)
    await finish(env)


@cocotb.test()
async def clear_bit_flip(dut):
    def clear_bit(stored, probed):
        if not (stored >> probed) & 1:
            return probed
        return next(b for b in range(FILTER_WORD_BITS) if not (stored >> b) & 1)
    await flip_probed_bit(dut, 2, clear_bit)


@cocotb.test()
async def parity_bit_flip(dut):
    await flip_probed_bit(dut, 3, lambda stored, probed: FILTER_PARITY_BIT)


@cocotb.test()
async def shadow_flip_add_cost(dut):
    env, parity, rng, _ = await setup(dut, 4)
    engine = Engine(env)
    added = []
    for number, scrub in enumerate((False, True, False, True)):
        await parity.scrub(scrub)
        signature = placed(env, Signature(200 + number, text(rng, rng.randint(6, 20), LETTERS)))
        segment = rng.randrange(8)
        physical, word, _ = key_word(env, signature, segment)
        ram = "a" if number % 2 == 0 else "b"
        await parity.flip((physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), ram))
        await ClockCycles(dut.clk, 4)

        before = await parity.counts()
        log = await parity.log()
        mark = engine.mark()
        await ring_add(env, [signature])
        await ClockCycles(dut.clk, 4)
        costs = engine.costs(mark)
        what = (f"ADD over shadow {ram.upper()} flipped at filter {physical} segment {segment} "
                f"word {word}, scrub {'on' if scrub else 'off'}")
        env.dut._log.info(f"{what}: cost {costs}")
        if len(costs) != 1:
            env.fail(f"{what}: {len(costs)} pushes and completions seen, one expected")
        elif costs[0] > ADD_COST_LIMIT:
            env.fail(f"{what}: cost {costs[0]} engine cycles, limit {ADD_COST_LIMIT}")
        for each in range(8):
            each_physical, each_word, _ = key_word(env, signature, each)
            parity.expect_word(what, each_physical, each, each_word)
        added.append(signature)

        # A set corrects a failed shadow without a count or log entry
        if not scrub:
            counts = await parity.counts()
            parity.count(what, counts, "FILTER_REPAIRS", before["FILTER_REPAIRS"],
                         before["FILTER_REPAIRS"])
            if await parity.log() != log:
                env.fail(f"{what}: PARITY_LOG {describe_parity_log(await parity.log())}, "
                         f"unchanged {describe_parity_log(log)} expected")

    counts = await parity.counts()
    parity.count("after the ADDs", counts, "FILTER_HARD", 0, 0)
    parity.count("after the ADDs", counts, "DESCRIPTORS_FAILED", 0, 0)
    first = env.packets_sent
    for signature in added:
        env.send(env.traffic.beats(b"<" + signature.data + b">"))
    await finish(env)
    for signature, number in zip(added, range(first, env.packets_sent)):
        await expect_found(env, signature, [number])
    env.compare_tables()


@cocotb.test()
async def two_copies(dut):
    env, parity, rng, target = await setup(dut, 5)

    # One word in two copies, then a word in one shadow only
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    rams = rng.sample(parity.backdoor.ram_names()[2:], 2)
    await parity.flip(*[(physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), ram)
                        for ram in rams])
    first = env.packets_sent
    send_every_lane(env, target, 2)
    await env.drain()
    await parity.passes()
    parity.expect_word("after two copies", physical, segment, word)
    counts = await parity.counts()
    parity.count("after two copies", counts, "FILTER_REPAIRS", 1, 1)
    await parity.expect_log("after two copies", ARRAY_FILTER, KIND_BY_SCRUB,
                            filter_location(physical, segment, word))
    await expect_found(env, target, range(first, env.packets_sent))

    await parity.clear()
    other = (segment + 1 + rng.randrange(7)) % 8
    shadow_word = rng.randrange(env.build.segment_words)
    await parity.flip((physical, other, shadow_word, rng.randrange(FILTER_WORD_BITS), "b"))
    await parity.passes()
    parity.expect_word("after shadow B", physical, other, shadow_word)
    counts = await parity.counts()
    parity.count("after shadow B", counts, "FILTER_REPAIRS", 2, 2)
    parity.count("after shadow B", counts, "FILTER_HARD", 0, 0)
    await parity.expect_log("after shadow B", ARRAY_SHADOW, KIND_BY_SCRUB,
                            filter_location(physical, other, shadow_word), False)
    await parity.expect_causes("after shadow B", CAUSE_PARITY_CORRECTED)
    await finish(env)


@cocotb.test()
async def repair_meets_set(dut):
    env, parity, rng, target = await setup(dut, 17)
    class_index = target.class_index
    segment = rng.randrange(8)
    signatures = [Signature(400 + number, text(rng, rng.randint(6, 14), LETTERS),
                            class_index=class_index) for number in range(48)]

    # Every word the ADDs set in one segment fails in one RAM as they run
    words = set()
    for signature in signatures:
        physical, word, _ = key_word(env, signature, segment)
        words.add((physical, segment, word))
    names = parity.backdoor.ram_names()
    await parity.flip(*[(*key, rng.randrange(FILTER_WORD_BITS + 1), rng.choice(names))
                        for key in sorted(words)])
    await ring_add(env, signatures)
    await parity.passes()
    for physical, each, word in sorted(words):
        parity.expect_word("after the ADDs", physical, each, word)
    counts = await parity.counts()
    env.dut._log.info(f"{len(words)} words flipped under {len(signatures)} ADDs, counts {counts}")
    parity.count("after the ADDs", counts, "FILTER_REPAIRS", 0, len(words))
    parity.count("after the ADDs", counts, "FILTER_HARD", 0, 0)
    parity.count("after the ADDs", counts, "DESCRIPTORS_FAILED", 0, 0)
    first = env.packets_sent
    for signature in signatures:
        env.send(env.traffic.beats(b"<" + signature.data + b">"))
    await finish(env)
    for signature, number in zip(signatures, range(first, env.packets_sent)):
        await expect_found(env, signature, [number])
    env.compare_tables(copies=True)


# ============================================================================
# Hard errors
# ============================================================================

@cocotb.test()
async def both_shadows_hard(dut):
    env, parity, rng, _ = await setup(dut, 6)
    signature = placed(env, Signature(300, text(rng, 12, LETTERS)))
    segment = rng.randrange(8)
    physical, word, _ = key_word(env, signature, segment)
    location = filter_location(physical, segment, word)
    await parity.flip((physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), "a"),
                      (physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), "b"))

    # The scrub finds the word and writes nothing
    await parity.passes()
    counts = await parity.counts()
    parity.count("after the scrub", counts, "FILTER_HARD", 1)
    parity.count("after the scrub", counts, "FILTER_REPAIRS", 0, 0)
    await parity.expect_log("after the scrub", ARRAY_SHADOW, KIND_HARD, location)
    await parity.expect_causes("after the scrub", CAUSE_PARITY_HARD)
    parity.expect_word("after the scrub", physical, segment, word,
                       parity.backdoor.ram_names()[2:])

    # An ADD that sets a bit in the word fails with PARITY and stays linked
    await parity.scrub(False)
    await parity.clear()
    await env.write(INT_STATUS, CAUSE_DESCRIPTOR_FAILED)
    before = await parity.counts()
    current = await env.read64(CUR_GEN_LO)
    plan = env.table.plan_link(env.table.placement(signature)[0])
    image = add_descriptor(env.table, signature, *plan)
    want = descriptor_error(env.table, image, current, parity_failure=True)
    env.table.add(signature, plan=plan, filtered=False)
    index = env.ring_producer
    await env.post([image], wait=False)
    status = await env.wait_stopped()
    error = (status >> 4) & 0xF
    if (status >> 2) & 0x3 != ENGINE_STOPPED or error != want:
        env.fail(f"ADD over both shadows: STATUS 0x{status:x} (error "
                 f"{ERROR_NAMES.get(error, error)}), expected stopped with "
                 f"{ERROR_NAMES[want]}")
    if want != ERR_PARITY:
        env.fail(f"model gave {ERROR_NAMES[want]} for the ADD, PARITY expected")
    consumer = await env.read(RING_CONSUMER)
    if consumer != index:
        env.fail(f"RING_CONSUMER {consumer} after the failed ADD, expected {index}")
    counts = await parity.counts()
    parity.count("after the failed ADD", counts, "FILTER_HARD", before["FILTER_HARD"] + 1,
                 before["FILTER_HARD"] + 1)
    parity.count("after the failed ADD", counts, "DESCRIPTORS_FAILED",
                 before["DESCRIPTORS_FAILED"] + 1, before["DESCRIPTORS_FAILED"] + 1)
    await parity.expect_log("after the failed ADD", ARRAY_SHADOW, KIND_ON_SET, location, False)
    causes = await env.read(INT_STATUS)
    if causes & (CAUSE_DESCRIPTOR_FAILED | PARITY_CAUSES) != (CAUSE_DESCRIPTOR_FAILED
                                                              | CAUSE_PARITY_HARD):
        env.fail(f"INT_STATUS 0x{causes:x} after the failed ADD")
    for each in range(8):
        each_physical, each_word, _ = key_word(env, signature, each)
        rams = parity.backdoor.ram_names()[2:] if each == segment else None
        parity.expect_word("after the failed ADD", each_physical, each, each_word, rams)
    env.compare_tables(filters=False)

    # The host skips the ADD and rebuilds the class into the spare
    env.image.write(env.ring_address(index), descriptor(OP_NOP))
    await env.write(CTRL, CTRL_SCAN | CTRL_ENGINE | CTRL_RESTART
                    | (CTRL_SCRUB if env.ctrl_scrub else 0))
    await env.wait_ring()
    await parity.scrub(True)
    await env.post(rebuild_images(env.table, signature.class_index))
    await env.check_key_status("after the rebuild", settle=[physical])
    await parity.passes()
    settled = await parity.counts()
    await parity.passes()
    counts = await parity.counts()
    parity.count("after the swap", counts, "FILTER_HARD", settled["FILTER_HARD"],
                 settled["FILTER_HARD"])
    parity.expect_word("after the swap", physical, segment, word)
    first = env.packets_sent
    env.send(env.traffic.beats(b"[" + signature.data + b"]"))
    await finish(env)
    await expect_found(env, signature, [first])
    env.compare_tables()


@cocotb.test()
async def refused_add_under_traffic(dut):
    env, parity, rng, target = await setup(dut, 19)
    pool = [target] + list(env.table.signatures.values())
    signature = placed(env, Signature(300, text(rng, 12, LETTERS)))
    segment = rng.randrange(8)
    physical, word, _ = key_word(env, signature, segment)
    location = filter_location(physical, segment, word)
    await parity.scrub(False)
    await parity.flip((physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), "a"),
                      (physical, segment, word, rng.randrange(FILTER_WORD_BITS + 1), "b"))
    await parity.clear()
    await env.write(INT_STATUS, CAUSE_DESCRIPTOR_FAILED)
    before = await parity.counts()

    # The ADD is posted and fails while packets stream through
    feeder = Feeder(env, rng, pool)
    feeder.start()
    await ClockCycles(dut.clk, 200)
    current = await env.read64(CUR_GEN_LO)
    plan = env.table.plan_link(env.table.placement(signature)[0])
    image = add_descriptor(env.table, signature, *plan)
    want = descriptor_error(env.table, image, current, parity_failure=True)
    env.table.add(signature, plan=plan, filtered=False)
    index = env.ring_producer
    sent = env.packets_sent
    await env.post([image], wait=False)
    status = await env.wait_stopped()
    during = env.packets_sent - sent
    await ClockCycles(dut.clk, 100)
    feeder.stop()
    await env.drain()
    env.check()
    error = (status >> 4) & 0xF
    dut._log.info(f"STATUS 0x{status:x} with {during} packets sent while the ADD ran")
    if (status >> 2) & 0x3 != ENGINE_STOPPED or error != want:
        env.fail(f"ADD over both shadows: STATUS 0x{status:x} (error "
                 f"{ERROR_NAMES.get(error, error)}), expected stopped with "
                 f"{ERROR_NAMES[want]}")
    if want != ERR_PARITY:
        env.fail(f"model gave {ERROR_NAMES[want]} for the ADD, PARITY expected")
    if not during:
        env.fail("no packet was sent while the ADD ran")
    consumer = await env.read(RING_CONSUMER)
    if consumer != index:
        env.fail(f"RING_CONSUMER {consumer} after the failed ADD, expected {index}")
    counts = await parity.counts()
    parity.count("after the failed ADD", counts, "FILTER_HARD", before["FILTER_HARD"] + 1,
                 before["FILTER_HARD"] + 1)
    parity.count("after the failed ADD", counts, "DESCRIPTORS_FAILED",
                 before["DESCRIPTORS_FAILED"] + 1, before["DESCRIPTORS_FAILED"] + 1)
    await parity.expect_log("after the failed ADD", ARRAY_SHADOW, KIND_ON_SET, location, False)
    causes = await env.read(INT_STATUS)
    if causes & (CAUSE_DESCRIPTOR_FAILED | PARITY_CAUSES) != (CAUSE_DESCRIPTOR_FAILED
                                                              | CAUSE_PARITY_HARD):
        env.fail(f"INT_STATUS 0x{causes:x} after the failed ADD")
    env.compare_tables(filters=False)

    # The host skips the ADD and the ring goes on
    env.image.write(env.ring_address(index), descriptor(OP_NOP))
    await env.write(CTRL, CTRL_SCAN | CTRL_ENGINE | CTRL_RESTART
                    | (CTRL_SCRUB if env.ctrl_scrub else 0))
    await env.wait_ring()
    await finish(env)


@cocotb.test()
async def filter_and_cache_events_together(dut):
    env, parity, rng, target = await setup(dut, 20)
    backdoor = parity.backdoor
    await parity.scrub(False)
    cached = next(s for s in env.table.signatures.values()
                  if s.sig_id != target.sig_id and len(s.data) >= 6)

    # Both records are cached before the errors
    for signature in (target, cached):
        env.send(env.traffic.beats(b"." + signature.data + b"."))
    await env.drain()
    env.check()
    line = backdoor.cache_line_of(cached.record)
    if line is None:
        raise AssertionError(f"record {cached.record} not cached after its lookup")

    # The key's bit fails in every read copy, so that every beat's probe fails, and a
    # data bit of the cached line fails
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    data_bit = rng.randrange(CACHE_DATA_BITS)
    await parity.clear()
    before = await parity.counts()
    cache_before = (await env.counters(("CACHE_DATA_PARITY",)))["CACHE_DATA_PARITY"]
    await parity.flip(*[(physical, segment, word, bit, ram)
                        for ram in backdoor.ram_names()[2:]])
    for copy in range(2):
        backdoor.flip_cache_data(*line, data_bit, copy)
    dut._log.info(f"filter {physical} segment {segment} word {word} bit {bit} in every read "
                  f"copy, cache line {line} bit {data_bit}")

    # The cached record's packet goes first, into an empty block, and goes on
    # with beats that all probe the word, so that no charge withholds input
    # and the line's failing hit meets a failing probe
    env.saturate = True
    first = env.packets_sent
    holder = next_number(env)
    probing = b"".join(every_lane(env, target.data, number % 3) for number in range(6))
    packet = env.traffic.beats(b"." + cached.data + b"." + probing)
    env.send(packet)
    beats = len(packet)
    beats += send_every_lane(env, target, 8)
    await env.drain()
    env.saturate = False
    env.check()
    await expect_found(env, target, [n for n in range(first, env.packets_sent) if n != holder])
    await expect_found(env, cached, [holder])

    counts = await parity.counts()
    cache_after = (await env.counters(("CACHE_DATA_PARITY",)))["CACHE_DATA_PARITY"]
    if cache_after - cache_before != 1:
        env.fail(f"CACHE_DATA_PARITY stepped {cache_after - cache_before}, expected 1")
    parity.count("after the traffic", counts, "PROBE_PARITY", before["PROBE_PARITY"] + 1)
    value = await parity.log()
    log = parse_parity_log(value)
    dut._log.info(f"PROBE_PARITY {counts['PROBE_PARITY'] - before['PROBE_PARITY']} over "
                  f"{beats} beats, PARITY_LOG {describe_parity_log(value)}")
    if not (log["valid"] and log["overflow"]):
        env.fail(f"PARITY_LOG {describe_parity_log(value)}, a valid event with OVERFLOW "
                 f"expected")
    await finish(env)


@cocotb.test()
async def stuck_filter_bit(dut):
    env, parity, rng, target = await setup(dut, 7)
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    ram = parity.copy_ram(rng)
    location = filter_location(physical, segment, word)
    stuck = await parity.stick(physical, segment, word, bit, 0, ram)

    # Repaired, failing again, hard, and the signature is still found
    first = env.packets_sent
    send_every_lane(env, target)
    await env.drain()
    await parity.passes()
    await expect_found(env, target, range(first, env.packets_sent))
    counts = await parity.counts()
    parity.count("with the bit stuck", counts, "FILTER_REPAIRS", 1)
    parity.count("with the bit stuck", counts, "FILTER_HARD", 1)
    log = parse_parity_log(await parity.log())
    if (not log["valid"] or log["array"] != ARRAY_FILTER or log["location"] != location
            or log["kind"] not in (KIND_BY_SCRUB, KIND_HARD) or not log["overflow"]):
        env.fail(f"with the bit stuck: PARITY_LOG {describe_parity_log(await parity.log())}, "
                 f"expected FILTER repairs and hard errors at 0x{location:04x} with overflow")
    await parity.expect_causes("with the bit stuck", PARITY_CAUSES)
    first = env.packets_sent
    send_every_lane(env, target, 2)
    await env.drain()
    await expect_found(env, target, range(first, env.packets_sent))

    # Released, the next visit repairs it for good
    stuck.release()
    await parity.passes()
    parity.expect_word("after the release", physical, segment, word)
    settled = await parity.counts()
    await parity.passes()
    counts = await parity.counts()
    for name in ("FILTER_REPAIRS", "FILTER_HARD"):
        parity.count("after the release", counts, name, settled[name], settled[name])
    await finish(env)


# ============================================================================
# Errors during filter updates
# ============================================================================

class Storm:
    """Single-bit flips at random cycles, each in a word of its own.

    Two flips never meet in one word, so every error stays correctable.
    """

    def __init__(self, parity, rng, filters, spacing=(10, 120)):
        self.parity = parity
        self.random = rng
        self.filters = filters
        self.spacing = spacing
        self.words = set()
        self.running = False

    async def run(self):
        env = self.parity.env
        names = self.parity.backdoor.ram_names()
        while self.running:
            await ClockCycles(env.dut.clk, self.random.randint(*self.spacing))
            key = (self.random.choice(self.filters), self.random.randrange(8),
                   self.random.randrange(env.build.segment_words))
            if key in self.words or not self.running:
                continue
            self.words.add(key)
            await self.parity.flip((*key, self.random.randrange(FILTER_WORD_BITS + 1),
                                    self.random.choice(names)))

    def start(self):
        self.running = True
        cocotb.start_soon(self.run())

    def stop(self):
        self.running = False


async def storm_start(dut, seed, count=120):
    env, parity, rng, target = await setup(dut, seed, count, input_pause=0.3)
    pool = [target] + list(env.table.signatures.values())
    feeder = Feeder(env, rng, pool)
    feeder.start()
    storm = Storm(parity, rng, list(range(env.build.filters)))
    return env, parity, rng, feeder, storm


async def storm_end(env, parity, feeder, storm, settle=()):
    """Stop, let clears and the scrub finish, and check every flipped word."""
    storm.stop()
    feeder.stop()
    await env.drain()
    if settle:
        await env.check_key_status("after the updates", settle=settle)
    await parity.passes()
    for physical, segment, word in sorted(storm.words):
        parity.expect_word("after the updates", physical, segment, word)
    counts = await parity.counts()
    env.dut._log.info(f"{len(storm.words)} flips, counts {counts}")
    parity.count("after the updates", counts, "FILTER_HARD", 0, 0)
    parity.count("after the updates", counts, "FILTER_REPAIRS", 0, len(storm.words))
    parity.count("after the updates", counts, "DESCRIPTORS_FAILED", 0, 0)
    if not storm.words:
        env.fail("no bit was flipped during the updates")
    await finish(env)
    env.compare_tables()


def busiest(env):
    return max(range(env.build.classes), key=lambda c: env.table.class_load[c])


@cocotb.test()
async def flips_during_rebuild(dut):
    env, parity, rng, feeder, storm = await storm_start(dut, 8)
    class_index = busiest(env)
    await ClockCycles(dut.clk, 200)
    storm.start()
    images = rebuild_images(env.table, class_index)
    await env.post(images[:-1])
    storm.stop()
    await env.post(images[-1:])
    await storm_end(env, parity, feeder, storm, settle=[env.table.spare])


@cocotb.test()
async def flips_during_swap(dut):
    env, parity, rng, feeder, storm = await storm_start(dut, 9)
    class_index = busiest(env)
    images = rebuild_images(env.table, class_index)
    await env.post(images[:-1])
    storm.spacing = (4, 40)
    storm.start()
    await env.post(images[-1:])
    await ClockCycles(dut.clk, 100)
    await storm_end(env, parity, feeder, storm, settle=[env.table.spare])


@cocotb.test()
async def flips_during_key_rotation(dut):
    env, parity, rng, feeder, storm = await storm_start(dut, 10)
    storm.start()
    answers = await env.write_key(FAMILY_B, random_key(rng))
    if not all(answers):
        env.fail(f"key write to bank B answered {answers}")
    retired = []
    for class_index in rng.sample(range(env.build.classes), 3):
        retired.append(env.table.map[class_index])
        await env.post(rebuild_images(env.table, class_index, FAMILY_B))
    await storm_end(env, parity, feeder, storm, settle=retired)


@cocotb.test()
async def flips_during_clear(dut):
    env, parity, rng, feeder, storm = await storm_start(dut, 11)
    class_index = busiest(env)
    retired = env.table.map[class_index]
    images = rebuild_images(env.table, class_index)
    await env.post(images[:-1])

    # Flips land in the retired filter while its background clear runs
    storm.filters = [retired]
    storm.spacing = (1, 6)
    storm.start()
    await env.post(images[-1:])
    await ClockCycles(dut.clk, 3 * env.build.segment_words)
    await storm_end(env, parity, feeder, storm, settle=[retired])


# ============================================================================
# Reset
# ============================================================================

@cocotb.test()
async def reset_during_repair(dut):
    env, parity, rng, target = await setup(dut, 12)
    backdoor = parity.backdoor
    for attempt, (moment, delay) in enumerate((("repair", 0), ("repair", 1), ("repair", 3),
                                               ("flip", rng.randint(1, 120)))):
        segment = rng.randrange(8)
        physical, word, bit = key_word(env, target, segment)
        ram = parity.copy_ram(rng)
        want = env.table.filter_words(physical, segment)[word]
        await parity.flip((physical, segment, word, bit, ram))
        if moment == "repair":
            start_cycle = env.cycle
            while backdoor.filter_word(physical, segment, word, ram) != want:
                if env.cycle - start_cycle > PASS_LIMIT:
                    raise AssertionError(f"attempt {attempt}: no repair of filter {physical} "
                                         f"segment {segment} word {word} seen")
                await FallingEdge(dut.clk)
        await ClockCycles(dut.clk, delay)
        dut._log.info(f"attempt {attempt}: reset {delay} cycles after the {moment}")
        await env.restart()

        what = f"attempt {attempt}, after the reset"
        await parity.expect_clean(what)
        first = env.packets_sent
        send_every_lane(env, target, 2)
        await env.drain()
        await expect_found(env, target, range(first, env.packets_sent))
        await parity.passes()
        parity.expect_word(what, physical, segment, word)
        counts = await parity.counts()
        for name in ("FILTER_REPAIRS", "FILTER_HARD"):
            parity.count(what, counts, name, 0, 0)
        env.check()
    await finish(env)


class RepairRun:
    """Runs from a reset to a filter repair under traffic, or to a reset placed before it.

    Every run starts with a reset and reseeds every random stream, so the
    traffic, the DRAM answers and the scrub repeat cycle for cycle, and the
    repair lands at the same cycle after the flip in every run.
    """

    def __init__(self, env, parity, chosen, ram, seed):
        self.env = env
        self.parity = parity
        self.signature, self.segment, self.physical, self.word, self.bit = chosen
        self.ram = ram
        self.seed = seed
        self.running = False
        self.random = random.Random(seed)
        self.want = env.table.filter_words(self.physical, self.segment)[self.word]
        self.first = 0

    def reseed(self):
        env = self.env
        env.random.seed(self.seed)
        env.traffic.random.seed(self.seed + 1)
        env.traffic.next_seq.clear()
        for channel, dram in enumerate(env.drams):
            dram.random.seed(self.seed + 2 + 97 * channel)
        self.random.seed(self.seed + 3)

    async def feed(self):
        env, rng = self.env, self.random
        while self.running:
            while len(env.queue) < 3:
                payload = (text(rng, rng.randint(0, 20), FILLER) + self.signature.data
                           + text(rng, rng.randint(1, 20), FILLER))
                env.send(env.traffic.beats(payload))
            await ClockCycles(env.dut.clk, 8)

    def stop(self):
        self.running = False
        self.env.queue.clear()

    async def reset(self, what):
        """Reset, check the sweep, reload, and run traffic up to the flip."""
        env, parity, backdoor = self.env, self.parity, self.parity.backdoor
        self.stop()
        await env.reset()
        await parity.expect_clean(f"{what}, after the sweep")

        # The sweep writes zero data with zero parity
        for segment in range(8):
            for ram in backdoor.ram_names():
                seen = backdoor.filter_word(self.physical, segment, self.word, ram)
                if seen:
                    env.fail(f"{what}: filter {self.physical} segment {segment} word "
                             f"{self.word} RAM {ram} holds 0x{seen:09x} after the sweep")

        await env.configure(env.model.chain_limit, env.first_match)
        await env.reload()
        await env.write(INT_ENABLE, PARITY_CAUSES)
        self.reseed()
        self.running = True
        cocotb.start_soon(self.feed())
        await ClockCycles(env.dut.clk, REPAIR_LEAD)

        # Traffic since the reset found the signature and met no parity event
        env.check()
        await expect_found(env, self.signature, range(env.packets_sent))
        if not any(slot.report["count"] for slot in env.done):
            env.fail(f"{what}: no report with a match ahead of the flip")
        await parity.expect_clean(f"{what}, ahead of the flip")
        parity.expect_word(f"{what}, ahead of the flip", self.physical, self.segment, self.word)
        self.first = env.packets_sent

    async def flip(self):
        await self.parity.flip((self.physical, self.segment, self.word, self.bit, self.ram))
        return self.env.cycle

    async def to_repair(self, what):
        """Flip, wait for irq, and return the cycles from the flip to the write and to irq.

        No register is read until irq rises, so that the run keeps the timing of
        the runs that are reset instead.
        """
        env, dut = self.env, self.env.dut
        flip_cycle = await self.flip()
        written = []
        watcher = cocotb.start_soon(watch_word(env, self.physical, self.segment, self.word,
                                               self.ram, self.want, written))
        while not int(dut.irq.value):
            if env.cycle - flip_cycle > PASS_LIMIT:
                raise AssertionError(f"{what}: irq still low {PASS_LIMIT} cycles after the "
                                     f"flip")
            await RisingEdge(dut.clk)
        raised = env.cycle - flip_cycle
        watcher.cancel()
        if not written:
            env.fail(f"{what}: irq raised with RAM {self.ram} still unrepaired")
        return (written[0] - flip_cycle if written else None), raised

    async def check_repair(self, what):
        env, parity = self.env, self.parity
        self.stop()
        await env.drain()
        env.check()
        await expect_found(env, self.signature, range(self.first, env.packets_sent))
        parity.expect_word(what, self.physical, self.segment, self.word)
        counts = await parity.counts()
        parity.count(what, counts, "FILTER_REPAIRS", 1, 1)
        parity.count(what, counts, "FILTER_HARD", 0, 0)
        location = filter_location(self.physical, self.segment, self.word)
        await parity.expect_log(what, ARRAY_FILTER, KIND_BY_SCRUB, location)
        await parity.expect_causes(what, CAUSE_PARITY_CORRECTED)


@cocotb.test()
async def reset_at_repair_under_traffic(dut):
    env, parity, rng, target = await setup(dut, 20, watchdog_cycles=2000000)
    chosen = low_word(env, [target] + list(env.table.signatures.values()), 16)
    if chosen is None:
        raise AssertionError("no signature with a key word in the first 16 words")
    run = RepairRun(env, parity, chosen, parity.copy_ram(rng), cocotb.RANDOM_SEED + 21)
    dut._log.info(f"signature {run.signature.sig_id}: filter {run.physical} segment "
                  f"{run.segment} word {run.word} bit {run.bit} in RAM {run.ram}")

    # A run to the repair fixes the reset cycles
    await run.reset("timing run")
    written, raised = await run.to_repair("timing run")
    await run.check_repair("timing run")
    dut._log.info(f"word written {written} and irq raised {raised} cycles after the flip")
    earliest = raised if written is None else min(raised, written - RESET_BEFORE_WRITE)
    offsets = range(min(raised - earliest + 1, RESET_OFFSETS))

    for offset in offsets:
        what = f"reset {offset} cycles ahead of irq"
        await run.reset(f"{what}, run")
        flip_cycle = await run.flip()
        await ClockCycles(dut.clk, raised - offset)

        # The failing word read as set for every report ahead of the reset
        env.check()
        await expect_found(env, run.signature, range(run.first, env.packets_sent))
        reported = sum(slot.number >= run.first for slot in env.done)
        dut._log.info(f"{what}: reset {env.cycle - flip_cycle} cycles after the flip, "
                      f"{reported} reports since the flip")

        # The reset of the next run is the one under test
        await run.reset(what)

    # The same timing after every reset
    timing = await run.to_repair("last timing run")
    await run.check_repair("last timing run")
    if timing != (written, raised):
        env.fail(f"last timing run: write and irq {timing} cycles after the flip, the first "
                 f"run took {(written, raised)}")
    await finish(env)


@cocotb.test()
async def first_access_after_reset(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 13)
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 400000))
    parity = Parity(env)

    # Packets and ADDs wait for the sweep, so both meet freshly cleared words
    await env.reset(wait_init=False)
    await env.configure()
    signatures = background(rng, 30, 1, LETTERS)
    for _ in range(6):
        env.send(env.traffic.beats(text(rng, 120, DIGITS)))
    await ring_add(env, signatures)
    await env.drain()
    env.check()
    await parity.expect_clean("after the first packets and ADDs")

    first = env.packets_sent
    for signature in signatures:
        env.send(env.traffic.beats(b"(" + signature.data + b")"))
    await env.drain()
    for signature, number in zip(signatures, range(first, env.packets_sent)):
        await expect_found(env, signature, [number])
    await parity.passes()
    await parity.expect_clean("after two scrub passes")
    await finish(env)
    env.compare_tables()


async def read_first_cycle(env, address):
    """Reset, with a register read driven from the first cycle after it.

    The read is driven by hand because the register master would wait a cycle.
    """
    dut = env.dut
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 8)
    env.flush()
    env.table.reset_block()
    dut.s_axil_araddr.value = address
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    dut.rst_n.value = 1
    address_open = True
    for _ in range(200):
        await RisingEdge(dut.clk)
        if address_open and int(dut.s_axil_arready.value):
            address_open = False
            dut.s_axil_arvalid.value = 0
        if not address_open and int(dut.s_axil_rvalid.value):
            value = int(dut.s_axil_rdata.value)
            response = int(dut.s_axil_rresp.value)
            await RisingEdge(dut.clk)
            env.axil.read_if.r_channel.clear()
            return value, response
    raise AssertionError(f"register read 0x{address:03x} after reset not answered")


@cocotb.test()
async def log_first_cycle_after_reset(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 100000))
    await env.reset(wait_init=False)
    await ClockCycles(dut.clk, 20)

    value, response = await read_first_cycle(env, PARITY_LOG)
    dut._log.info(f"PARITY_LOG read from the first cycle: 0x{value:08x}, response {response}")
    if response != 0 or value != 0:
        raise AssertionError(f"PARITY_LOG read in the first cycle after reset gave "
                             f"0x{value:08x} with response {response}, 0 expected")
    await env.wait_init()
    value = await env.read(PARITY_LOG)
    if value:
        raise AssertionError(f"PARITY_LOG {describe_parity_log(value)} after the sweep")


# ============================================================================
# Scrub control and the log
# ============================================================================

@cocotb.test()
async def scrub_disabled_in_sweep(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 100000))

    # Cleared at once, and late in the sweep after the filter and cache have
    # ended their own sweeps
    for delay in (0, LATE_IN_SWEEP):
        await env.reset(wait_init=False)
        await ClockCycles(dut.clk, delay)
        if await env.read(STATUS) & 1:
            raise AssertionError(f"INIT_DONE already set {delay} cycles after reset")
        await env.set_ctrl(scrub=False)
        await env.wait_init()
        await ClockCycles(dut.clk, 8 * env.build.cache_records)
        counts = await env.counters(("FILTER_SCRUBS", "CACHE_SCRUBS"))
        if any(counts.values()):
            raise AssertionError(f"scrub passes {counts} with SCRUB_ENABLE cleared "
                                 f"{delay} cycles into the sweep")


@cocotb.test()
async def scrub_disabled(dut):
    env, parity, rng, target = await setup(dut, 14)
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    ram = parity.copy_ram(rng)
    await parity.scrub(False)
    before = await parity.counts()
    await parity.flip((physical, segment, word, bit, ram))

    # No pass and no repair, and probes still take the word as set
    await ClockCycles(dut.clk, 6 * env.build.segment_words)
    first = env.packets_sent
    beats = send_every_lane(env, target)
    await env.drain()
    await expect_found(env, target, range(first, env.packets_sent))
    await ClockCycles(dut.clk, 6 * env.build.segment_words)
    counts = await parity.counts()
    parity.count("scrub disabled", counts, "FILTER_SCRUBS", before["FILTER_SCRUBS"],
                 before["FILTER_SCRUBS"])
    parity.count("scrub disabled", counts, "FILTER_REPAIRS", 0, 0)
    parity.count("scrub disabled", counts, "PROBE_PARITY", 1, beats)
    stored = parity.backdoor.filter_word(physical, segment, word, ram)
    if (stored >> bit) & 1:
        env.fail(f"scrub disabled: filter {physical} segment {segment} word {word} repaired")
    await parity.expect_log("scrub disabled", ARRAY_FILTER, KIND_ON_USE,
                            filter_location(physical, segment, 0))

    await parity.scrub(True)
    await parity.passes()
    parity.expect_word("scrub enabled", physical, segment, word)
    counts = await parity.counts()
    parity.count("scrub enabled", counts, "FILTER_REPAIRS", 1, 1)
    await parity.expect_log("scrub enabled", ARRAY_FILTER, KIND_BY_SCRUB,
                            filter_location(physical, segment, word), True)
    await finish(env)


@cocotb.test()
async def log_overflow(dut):
    env, parity, rng, _ = await setup(dut, 15)
    words = rng.sample([(physical, segment, word) for physical in range(env.build.filters)
                        for segment in range(8) for word in range(env.build.segment_words)], 3)
    rams = [parity.copy_ram(rng) for _ in words]
    bits = [rng.randrange(FILTER_WORD_BITS + 1) for _ in words]

    async def repair(number, overflow, repairs):
        physical, segment, word = words[number]
        await parity.flip((physical, segment, word, bits[number], rams[number]))
        await parity.passes()
        parity.expect_word(f"repair {number}", physical, segment, word)
        counts = await parity.counts()
        parity.count(f"repair {number}", counts, "FILTER_REPAIRS", repairs, repairs)
        await parity.expect_log(f"repair {number}", ARRAY_FILTER, KIND_BY_SCRUB,
                                filter_location(physical, segment, word), overflow)

    await repair(0, False, 1)
    await repair(1, True, 2)
    await env.write(PARITY_LOG, LOG_VALID)
    value = await parity.log()
    if value & (LOG_VALID | LOG_OVERFLOW):
        env.fail(f"PARITY_LOG {describe_parity_log(value)} after the clear, VALID and "
                 f"OVERFLOW clear expected")
    await repair(2, False, 3)

    # The clear needs bit 31, other bits written leave the log alone
    await env.write(PARITY_LOG, 0x7FFFFFFF)
    physical, segment, word = words[2]
    await parity.expect_log("after writing zero to bit 31", ARRAY_FILTER, KIND_BY_SCRUB,
                            filter_location(physical, segment, word), False)
    await finish(env)


async def write_by_hand(env, address, value):
    """Drive one register write. Returns the clock edges until both channels were taken."""
    dut = env.dut
    offer_write(dut, address, value)
    edges = await take_write(dut)
    for _ in range(100):
        if int(dut.s_axil_bvalid.value):
            await RisingEdge(dut.clk)
            env.axil.write_if.b_channel.clear()
            return edges
        await RisingEdge(dut.clk)
    raise AssertionError("no write response in 100 cycles")


@cocotb.test()
async def log_clear_meets_event(dut):
    env, parity, rng, target = await setup(dut, 16)
    segment = rng.randrange(8)
    physical, word, bit = key_word(env, target, segment)
    location = filter_location(physical, segment, 0)

    # Every read copy fails, so each one-beat packet gives one probe event
    await parity.scrub(False)
    await parity.flip(*[(physical, segment, word, bit, ram)
                        for ram in parity.backdoor.ram_names()[2:]])
    packet = env.traffic.beats(target.data.ljust(env.build.beat_bytes, b"."))
    if len(packet) != 1:
        raise AssertionError(f"signature of {len(target.data)} bytes takes {len(packet)} beats")

    # The clear is swept across the event, with the log holding an earlier one
    outcomes = []
    for delay in range(48):
        env.send(packet)
        await env.drain()
        env.send(packet)
        await RisingEdge(dut.clk)
        while not (int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value)):
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, delay)
        offset = delay + await write_by_hand(env, PARITY_LOG, LOG_VALID)
        await env.drain()
        value = await parity.log()
        log = parse_parity_log(value)
        outcomes.append((offset, log["valid"]))
        if log["overflow"] or (log["valid"] and (log["array"], log["kind"], log["location"])
                               != (ARRAY_FILTER, KIND_ON_USE, location)):
            env.fail(f"clear {offset} cycles after the beat: PARITY_LOG "
                     f"{describe_parity_log(value)}, expected empty or "
                     f"{describe_parity_log(parity_log_value(ARRAY_FILTER, KIND_ON_USE, location))}")

    # Clears ahead of the event leave it logged, later ones leave the log empty
    outcomes.sort()
    kept = [offset for offset, valid in outcomes if valid]
    cleared = [offset for offset, valid in outcomes if not valid]
    dut._log.info(f"event kept for clears {kept[:1]}..{kept[-1:]} cycles after the beat, "
                  f"cleared from {cleared[:1]}")
    if not kept or not cleared:
        env.fail(f"the clears did not cross the event: {outcomes}")
    elif max(kept) > min(cleared):
        env.fail(f"clears after the event kept it, or clears before it lost it: {outcomes}")
    await parity.scrub(True)
    await parity.passes()
    await finish(env)
