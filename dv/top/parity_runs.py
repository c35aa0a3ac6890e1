# ============================================================================
# parity_runs.py : parity and scrub checks and figures
# ============================================================================

import collections
import random
import time

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import figures
from dmsn_backdoor import CACHE_DATA_BITS, CACHE_PARITY_BITS, Backdoor
from dmsn_env import (COUNTERS, CTRL, CTRL_SCRUB, CUR_GEN_LO, INT_ENABLE, INT_STATUS, PARITY_LOG,
                      RING_ID, SNAPSHOT, build_of, cache_location, counter_address,
                      filter_location, finish, start)
from dmsn_parity import (CAUSE_CORRECTED, CAUSE_HARD, PARITY_COUNTERS, clear_log, differences,
                         log_text, parity_counts, parse_log, read_log, text_of)
from dmsn_tables import FILTER_WORD_BITS, add_descriptor, parity
from dmsn_tb import simulator_errors
from random_runs import random_packets, random_signatures
from test_updates import Updates

DRAIN_GEN_LO = 0x038
CAUSE_DRAIN_REACHED = 0x4
CACHE_WORD_BITS = 64
TAG_BITS_FLIPPED = 4
ADD_COST_LIMIT = 32
LARGEST_PACKET = 9216

# Filter scrub pass at full load (interface specification, section Scrub passes)
FILTER_PASS_BOUND = {"large": 37376, "small": 147968}


# ============================================================================
# Registers
# ============================================================================

async def set_scrub(env, enabled):
    await env.set_ctrl(env.first_match, env.ctrl_engine, env.ctrl_scan, None, enabled)
    if bool(await env.read(CTRL) & CTRL_SCRUB) != enabled:
        raise AssertionError(f"CTRL.SCRUB_ENABLE does not read back {int(enabled)}")


async def scrub_enabled(env):
    return bool(await env.read(CTRL) & CTRL_SCRUB)


async def counter_low(env, name):
    return await env.read(counter_address(COUNTERS.index(name)))


def check_assertions(first):
    """Fail on concurrent assertions that failed since the count was first taken."""
    failures = simulator_errors() - first
    if failures:
        raise AssertionError(f"{failures} assertion failures in the simulator log")


async def checked(run):
    """Await a measurement, then check the assertions it met."""
    first = simulator_errors()
    result = await run
    check_assertions(first)
    return result


# ============================================================================
# Record cache lines
# ============================================================================

def spread_signatures(build, rng, count, first_sig=0):
    """Cold signatures whose records fall in different cache sets, alternating channels."""
    signatures = figures.cold_signatures(build, rng, count)
    stride = max(1, build.cache_sets // count)
    for index, signature in enumerate(signatures):
        signature.sig_id = first_sig + index
        signature.record = build.record_in_set(1 + index * stride, index % build.channels)
    return signatures


async def warm(env, signatures):
    for signature in signatures:
        env.send(env.traffic.beats(text_of(signature)))
    await finish(env, counters=False)


def locate(bd, signatures):
    lines = {}
    for signature in signatures:
        line = bd.cache_line_of(signature.record)
        if line is None:
            raise AssertionError(f"record {signature.record} not cached after its lookup")
        lines[signature.record] = line
    return lines


def cache_line_sound(env, bd, set_index, way):
    """Problems of one line: none when invalid, else tag and data parity of both copies."""
    if not bd.cache_tag(set_index, way, "valid"):
        return []
    problems = []
    tag = bd.cache_tag(set_index, way, "tag")
    if bd.cache_tag(set_index, way, "parity") != parity(tag) ^ 1:
        problems.append(f"line ({set_index}, {way}) valid with a failing tag entry")
    for copy in range(2):
        stored = bd.cache_data(set_index, way, copy)
        for word in range(CACHE_PARITY_BITS):
            data = (stored >> (CACHE_WORD_BITS * word)) & ((1 << CACHE_WORD_BITS) - 1)
            if parity(data) != (stored >> (CACHE_DATA_BITS + word)) & 1:
                problems.append(f"line ({set_index}, {way}) copy {copy} valid with word "
                                f"{word} failing")
                break
    return problems


def data_bit_word(bit):
    return bit // CACHE_WORD_BITS if bit < CACHE_DATA_BITS else bit - CACHE_DATA_BITS


async def watch_valid(env, bd, lines, drops):
    """Cycle of every fall of a line's valid bit."""
    state = {line: bd.cache_tag(*line, "valid") for line in lines}
    edge = RisingEdge(env.dut.clk)
    while True:
        await edge
        for line in lines:
            valid = bd.cache_tag(*line, "valid")
            if state[line] and not valid:
                drops.setdefault(line, []).append(env.cycle)
            state[line] = valid


async def wait_drop(env, drops, line, limit, what):
    start_cycle = env.cycle
    while not drops.get(line):
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"{what}: line {line} still valid after {limit} cycles")
        await ClockCycles(env.dut.clk, 1)
    return drops[line][-1]


# ============================================================================
# Parity log and causes against the flips
# ============================================================================

FILTER_EVENTS = ("PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD")
CACHE_EVENTS = ("CACHE_TAG_PARITY", "CACHE_DATA_PARITY")
CORRECTING_EVENTS = ("FILTER_REPAIRS", "CACHE_TAG_PARITY", "CACHE_DATA_PARITY")
EVENT_COUNTERS = FILTER_EVENTS + CACHE_EVENTS


def flip_events(flipper):
    """PARITY_LOG entries (array, kind, location) that the single flips can give.

    A read copy fails on a probe, logged at word 0, or at its repair; a shadow
    only at its repair. A cache line fails on a lookup or on the scrub. A
    single flip gives no hard error.
    """
    events = set()
    for _, physical, segment, word, ram, _ in flipper.filter_flips:
        location = filter_location(physical, segment, word)
        if ram in ("a", "b"):
            events.add(("SHADOW", "BY_SCRUB", location))
        else:
            events.add(("FILTER", "BY_SCRUB", location))
            events.add(("FILTER", "ON_USE", filter_location(physical, segment, 0)))
    for _, line, field, _, bit in flipper.cache_flips:
        if field == "data":
            array, location = "CACHE_DATA", cache_location(*line, data_bit_word(bit))
        else:
            array, location = "CACHE_TAG", cache_location(*line)
        events |= {(array, kind, location) for kind in ("ON_USE", "BY_SCRUB")}
    return events


async def check_log(env, flipper, base=None, settled=False):
    """Problems of PARITY_LOG and the parity causes for the flips since base.

    The event counters are read before and after the log, so an event between
    the reads is neither missed nor charged. With settled every flip has been
    found, and repairs at two word addresses come in two visits of the
    pointer, so the second sets OVERFLOW.
    """
    base = base or dict.fromkeys(EVENT_COUNTERS, 0)
    first = differences(base, await parity_counts(env, EVENT_COUNTERS))
    log = await read_log(env)
    causes = await env.read(INT_STATUS) & (CAUSE_CORRECTED | CAUSE_HARD)
    last = differences(base, await parity_counts(env, EVENT_COUNTERS))
    counted = " ".join(f"{name}={last[name]}" for name in EVENT_COUNTERS)
    seen = f"PARITY_LOG {log_text(log)} with {counted}"

    problems = []
    if any(first.values()) and not log["valid"]:
        problems.append(f"{seen}: VALID clear after an event")
    if log["overflow"] and not log["valid"]:
        problems.append(f"{seen}: OVERFLOW without VALID")
    if log["valid"] and not any(last.values()):
        problems.append(f"{seen}: VALID with no event counted")
    if log["overflow"] and sum(last.values()) < 2:
        problems.append(f"{seen}: OVERFLOW with fewer than two events counted")
    entry = (log["array"], log["kind"], log["location"])
    if log["valid"] and entry not in flip_events(flipper):
        problems.append(f"{seen}: entry matches none of the {len(flipper.filter_flips)} "
                        f"filter and {len(flipper.cache_flips)} cache flips")
    both_units = (any(first[name] for name in FILTER_EVENTS)
                  and any(first[name] for name in CACHE_EVENTS))
    if both_units and not log["overflow"]:
        problems.append(f"{seen}: OVERFLOW clear after filter and cache events")
    words = {flip[3] for flip in flipper.filter_flips}
    if settled and len(words) > 1 and not log["overflow"]:
        problems.append(f"{seen}: OVERFLOW clear after repairs at {len(words)} word addresses")
    if any(first[name] for name in CORRECTING_EVENTS) and not causes & CAUSE_CORRECTED:
        problems.append(f"{seen}: PARITY_CORRECTED clear after a corrected event")
    if causes & CAUSE_CORRECTED and not any(last[name] for name in CORRECTING_EVENTS):
        problems.append(f"{seen}: PARITY_CORRECTED set with no repair or invalidation")
    if causes & CAUSE_HARD:
        problems.append(f"{seen}: PARITY_HARD set after single flips")
    return problems, log


# ============================================================================
# Random regression with bit flips
# ============================================================================

class Flipper:
    """Single-bit flips in filter words and cache lines, each word flipped once."""

    def __init__(self, env, bd, rng, avoided):
        self.env = env
        self.bd = bd
        self.random = rng
        self.avoided = set(avoided)
        self.filter_flips = []
        self.cache_flips = []
        self.words = set()

    def filter_flip(self, word=None):
        build = self.env.build
        chosen = word
        while True:
            physical = self.random.randrange(build.filters)
            segment = self.random.randrange(8)
            word = self.random.randrange(build.segment_words) if chosen is None else chosen
            if (physical, segment, word) not in self.words | self.avoided:
                break
        self.words.add((physical, segment, word))
        ram = self.random.choice(self.bd.ram_names())
        bit = self.random.randrange(FILTER_WORD_BITS + 1)
        self.bd.flip_filter(physical, segment, word, bit, ram)
        self.filter_flips.append((self.env.cycle, physical, segment, word, ram, bit))
        return self.filter_flips[-1]

    def cache_flip(self):
        build = self.env.build
        valid = [(s, w) for s in range(build.cache_sets) for w in range(build.cache_ways)
                 if self.bd.cache_tag(s, w, "valid")]
        valid = [line for line in valid if line not in {f[1] for f in self.cache_flips}]
        if not valid:
            return False
        line = self.random.choice(valid)
        if self.random.random() < 0.6:
            copy = self.random.randrange(2)
            bit = self.random.randrange(CACHE_DATA_BITS + CACHE_PARITY_BITS)
            self.bd.flip_cache_data(*line, bit, copy)
            self.cache_flips.append((self.env.cycle, line, "data", copy, bit))
        else:
            field = self.random.choice(("tag", "valid", "parity"))
            bit = self.random.randrange(TAG_BITS_FLIPPED) if field == "tag" else 0
            self.bd.flip_cache_tag(*line, field, bit)
            self.cache_flips.append((self.env.cycle, line, field, None, bit))
        return True

    def line_flip(self, line):
        """One data bit flipped in both copies, so that a hit on either lane fails."""
        bit = self.random.randrange(CACHE_DATA_BITS + CACHE_PARITY_BITS)
        for copy in range(2):
            self.bd.flip_cache_data(*line, bit, copy)
            self.cache_flips.append((self.env.cycle, line, "data", copy, bit))

    async def run(self, flips, spacing):
        for _ in range(flips):
            await ClockCycles(self.env.dut.clk, self.random.randint(*spacing))
            if self.random.random() < 0.55 or not self.cache_flip():
                self.filter_flip()

    def filter_problems(self):
        problems = []
        table = self.env.table
        for _, physical, segment, word, flipped, _ in self.filter_flips:
            want = table.filter_words(physical, segment)[word]
            for ram in self.bd.ram_names():
                seen = self.bd.filter_word(physical, segment, word, ram)
                if seen != want:
                    problems.append(f"filter {physical} segment {segment} word {word} "
                                    f"(flipped in {flipped}) ram {ram}: 0x{seen:09x}, "
                                    f"expected 0x{want:09x}")
        return problems

    def cache_problems(self):
        problems = []
        for _, line, _, _, _ in self.cache_flips:
            problems += cache_line_sound(self.env, self.bd, *line)
        return problems


def words_set_by(table, signatures):
    """Filter words (physical, segment, word) that ADDs of the signatures write."""
    words = set()
    for signature in signatures:
        if signature.class_index is None:
            signature.class_index = table.choose_class(len(signature.data))
        physical = table.map[signature.class_index]
        for segment, index in enumerate(table.filter_index(physical,
                                                           table.class_key(signature))):
            words.add((physical, segment, index // FILTER_WORD_BITS))
    return words


async def wait_passes(env, passes=2, limit=200000):
    """Let both scrubs finish whole passes with the block idle."""
    start_cycle = env.cycle
    first = await parity_counts(env, ("FILTER_SCRUBS", "CACHE_SCRUBS"))
    while True:
        await ClockCycles(env.dut.clk, 200)
        now = await parity_counts(env, ("FILTER_SCRUBS", "CACHE_SCRUBS"))
        if all(now[name] - first[name] > passes for name in now):
            return env.cycle - start_cycle
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"scrub passes {differences(first, now)} in {limit} cycles")


async def settled_checks(env, flipper, before):
    """Counts, causes and PARITY_LOG once every flip of a flipper has been found."""
    after = await parity_counts(env)
    steps = differences(before, after)
    status = await env.read(INT_STATUS)
    log = await read_log(env)
    data_flips = sum(1 for f in flipper.cache_flips if f[2] == "data")
    tag_flips = len(flipper.cache_flips) - data_flips
    filter_flips = len(flipper.filter_flips)
    shadows = sum(1 for f in flipper.filter_flips if f[4] in ("a", "b"))
    text = (f"filter_flips={filter_flips} (shadows {shadows}) "
            f"cache_data_flips={data_flips} cache_tag_flips={tag_flips} "
            + " ".join(f"{name}={steps[name]}" for name in PARITY_COUNTERS)
            + f" int_status=0x{status:02x} log=({log_text(log)})")

    problems = flipper.filter_problems() + flipper.cache_problems()
    if steps["FILTER_REPAIRS"] + steps["FILTER_HARD"] < filter_flips:
        problems.append(f"FILTER_REPAIRS {steps['FILTER_REPAIRS']} and FILTER_HARD "
                        f"{steps['FILTER_HARD']} for {filter_flips} flipped filter words")
    if steps["FILTER_REPAIRS"] > filter_flips or steps["FILTER_HARD"]:
        problems.append(f"FILTER_REPAIRS {steps['FILTER_REPAIRS']} and FILTER_HARD "
                        f"{steps['FILTER_HARD']} for {filter_flips} single flips, one "
                        f"repair each")
    if steps["CACHE_DATA_PARITY"] > data_flips or steps["CACHE_TAG_PARITY"] > 2 * tag_flips:
        problems.append(f"CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']} for {data_flips} "
                        f"data flips, CACHE_TAG_PARITY {steps['CACHE_TAG_PARITY']} for "
                        f"{tag_flips} tag flips")
    if flipper.cache_flips and not steps["CACHE_DATA_PARITY"] + steps["CACHE_TAG_PARITY"]:
        problems.append(f"no cache parity failure counted for {len(flipper.cache_flips)} "
                        f"flips")
    if filter_flips and not status & CAUSE_CORRECTED:
        problems.append("PARITY_CORRECTED cause not raised")
    if status & CAUSE_HARD:
        problems.append("PARITY_HARD cause raised without a double failure")
    if steps["FILTER_SCRUBS"] < 2 or steps["CACHE_SCRUBS"] < 2:
        problems.append(f"scrub passes {steps['FILTER_SCRUBS']} filter, "
                        f"{steps['CACHE_SCRUBS']} cache")
    problems += (await check_log(env, flipper, before, settled=True))[0]
    return problems, text


async def random_start(dut, seed_offset, watchdog_cycles):
    """Random generator, the 120 signatures loaded, the 30 left to add, and the environment."""
    rng = random.Random(cocotb.RANDOM_SEED + seed_offset)
    signatures = random_signatures(rng, 150)
    loaded, added = signatures[:120], signatures[120:]
    for index, signature in enumerate(signatures):
        signature.record = index
    env = await start(dut, loaded, input_pause=0.2, output_pause=0.3, latency=(100, 400),
                      watchdog_cycles=watchdog_cycles)
    return rng, loaded, added, env


async def random_flips(dut, packets, flips, spacing=(60, 400), seed_offset=400,
                       phases=3, watchdog_cycles=3000000):
    """Random traffic with ADD and DELETE updates while single bits flip."""
    wall = time.time()
    assertions = simulator_errors()
    rng, loaded, added, env = await random_start(dut, seed_offset, watchdog_cycles)
    if not await scrub_enabled(env):
        raise AssertionError("CTRL.SCRUB_ENABLE clear after configuration")
    await clear_log(env)
    bd = Backdoor(env)
    before = await parity_counts(env)
    await env.write(INT_STATUS, 0xFFFFFFFF)

    # ADD writes every word it sets, so flips stay out of those words and each
    # flip must end in exactly one repair
    flipper = Flipper(env, bd, rng, words_set_by(env.table, added))
    updates = Updates(env, rng, loaded, generation=0)
    random_packets(env, rng, loaded + added, packets)
    flipping = cocotb.start_soon(flipper.run(flips, spacing))

    batch = len(added) // phases
    deleted = []
    for phase in range(phases):
        await ClockCycles(dut.clk, rng.randint(500, 3000))
        chosen = added[phase * batch:(phase + 1) * batch]
        images = [updates.add(s, commit=s is chosen[-1]) for s in chosen]
        await updates.phase(f"ADD {len(images)}", images, 1)
        victims = rng.sample([s for s in loaded if s not in deleted], 3)
        deleted += victims
        await updates.phase("DELETE 3", updates.delete(victims), 1)
    await flipping
    await finish(env)
    passes_wait = await wait_passes(env)

    problems, text = await settled_checks(env, flipper, before)
    print(f"PARITY_RANDOM build={env.build.name} seed_offset={seed_offset} "
          f"packets={len(env.done)} {text} settle={passes_wait} "
          f"wall={time.time() - wall:.0f}s")
    for problem in problems[:10]:
        dut._log.error(problem)
    if problems:
        raise AssertionError(f"{len(problems)} problems, first: {problems[0]}")
    check_assertions(assertions)


# ============================================================================
# Random regression with resets at flips, repairs and cache retries
# ============================================================================

RESET_MOMENTS = ("repair", "near", "retry", "counter")
MOMENT_LIMIT = 30000
CTRL_RESET = 0x21
MOMENT_COUNTERS = ("FILTER_REPAIRS", "PROBE_PARITY", "CACHE_DATA_PARITY")


class Feeder:
    """Random packets kept queued, held back while the block is reset."""

    def __init__(self, env, rng, pool, depth=4):
        self.env = env
        self.random = rng
        self.pool = pool
        self.depth = depth
        self.held = False
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        while True:
            if not self.held and len(self.env.queue) < self.depth:
                oversize = (0,) if self.random.random() < 0.02 else ()
                random_packets(self.env, self.random, self.pool, self.depth, oversize)
            await ClockCycles(self.env.dut.clk, 16)


async def repair_seen(env, flipper, limit=MOMENT_LIMIT):
    """Wait on falling edges until a failing flipped filter word is written back.

    Returns the flip, or None after limit cycles.
    """
    bd = flipper.bd
    wanted = {}
    failing = set()
    start_cycle = env.cycle
    while env.cycle - start_cycle < limit:
        await FallingEdge(env.dut.clk)
        for flip in flipper.filter_flips:
            _, physical, segment, word, ram, _ = flip
            if flip not in wanted:
                wanted[flip] = env.table.filter_words(physical, segment)[word]
            if bd.filter_word(physical, segment, word, ram) != wanted[flip]:
                failing.add(flip)
            elif flip in failing:
                return flip
    return None


def cached_line(env, bd, pool, rng, taken):
    """Set and way of a cached record of the pool on a line not flipped yet, or None."""
    for signature in rng.sample(pool, min(12, len(pool))):
        line = bd.cache_line_of(signature.record)
        if line is not None and line not in taken:
            return signature, line
    return None, None


async def valid_falls(env, bd, line, limit=MOMENT_LIMIT):
    start_cycle = env.cycle
    while env.cycle - start_cycle < limit:
        await FallingEdge(env.dut.clk)
        if not bd.cache_tag(*line, "valid"):
            return True
    return False


async def counter_steps(env, limit=MOMENT_LIMIT):
    """Poll the low words of the moment counters until one of them steps."""
    start_cycle = env.cycle
    first = None
    while env.cycle - start_cycle < limit:
        await env.write(SNAPSHOT, 1)
        values = [await counter_low(env, name) for name in MOMENT_COUNTERS]
        if first is None:
            first = values
        elif values != first:
            return MOMENT_COUNTERS[next(i for i, v in enumerate(values) if v != first[i])]
    return None


async def reach_moment(env, flipper, moment, rng, pool):
    """Make a flip and wait for the moment of the reset. Returns what was met, or None."""
    bd = flipper.bd
    await FallingEdge(env.dut.clk)
    if moment in ("repair", "near"):
        flipper.filter_flip()
        flip = await repair_seen(env, flipper)
        if flip is None:
            return None
        if moment == "repair":
            delay = rng.randint(0, 3)
            await ClockCycles(env.dut.clk, delay)
            return f"repair of word {flip[3]} +{delay}"

        # The pointer is at the repaired word, so it reaches the new flip
        # within a few visits
        word = (flip[3] + rng.randint(1, 2)) % env.build.segment_words
        flipper.filter_flip(word)
        delay = rng.randint(0, 40)
        await ClockCycles(env.dut.clk, delay)
        return f"flip of word {word} +{delay} after the repair of word {flip[3]}"

    if moment == "retry":
        signature, line = cached_line(env, bd, pool, rng, {f[1] for f in flipper.cache_flips})
        if line is None:
            return None
        flipper.line_flip(line)
        env.queue.appendleft(env.traffic.beats(text_of(signature)))
        if not await valid_falls(env, bd, line):
            return None
        delay = rng.randint(0, 12)
        await ClockCycles(env.dut.clk, delay)
        return f"invalidation of line {line} +{delay}"

    flipper.filter_flip()
    if rng.random() < 0.5:
        flipper.cache_flip()
    name = await counter_steps(env)
    return None if name is None else f"step of {name}"


async def held_in_reset(env, flipper):
    """Flipped words read early and late while rst_n is low, and those still failing."""
    bd = flipper.bd
    filters = [(physical, segment, word, ram)
               for _, physical, segment, word, _, _ in flipper.filter_flips
               for ram in bd.ram_names()]
    lines = sorted({flip[1] for flip in flipper.cache_flips if flip[2] == "data"})

    def read():
        words = {key: bd.filter_word(*key) for key in filters}
        words.update({(line, copy): bd.cache_data(*line, copy) for line in lines
                      for copy in range(2)})
        return words

    await ClockCycles(env.dut.clk, 2)
    early = read()
    await ClockCycles(env.dut.clk, 4)
    late = read()
    failing = sum(1 for _, physical, segment, word, ram, _ in flipper.filter_flips
                  if early[(physical, segment, word, ram)]
                  != env.table.filter_words(physical, segment)[word])
    return early, late, failing


def swept(env, flipper):
    """Problems left after the initialization sweep: flipped words and valid tag entries."""
    bd = flipper.bd
    problems = []
    for _, physical, segment, word, _, _ in flipper.filter_flips:
        for ram in bd.ram_names():
            value = bd.filter_word(physical, segment, word, ram)
            if value:
                problems.append(f"filter {physical} segment {segment} word {word} ram {ram} "
                                f"holds 0x{value:09x} after the sweep, expected 0")
    for set_index in range(env.build.cache_sets):
        for way in range(env.build.cache_ways):
            valid = bd.cache_tag(set_index, way, "valid")
            sound = bd.cache_tag(set_index, way, "parity") == parity(
                bd.cache_tag(set_index, way, "tag")) ^ valid
            if valid or not sound:
                problems.append(f"cache tag entry ({set_index}, {way}) valid {valid} with "
                                f"parity {'sound' if sound else 'failing'} after the sweep")
    return problems


async def reset_values(env):
    problems = []
    ctrl = await env.read(CTRL)
    if ctrl != CTRL_RESET:
        problems.append(f"CTRL 0x{ctrl:02x}, expected 0x{CTRL_RESET:02x}")
    log = await env.read(PARITY_LOG)
    if log:
        problems.append(f"PARITY_LOG {log_text(parse_log(log))}, expected 0")
    causes = await env.read(INT_STATUS) & (CAUSE_CORRECTED | CAUSE_HARD)
    if causes:
        problems.append(f"parity causes 0x{causes:02x}, expected none")
    generation = await env.read64(CUR_GEN_LO)
    if generation:
        problems.append(f"CUR_GEN {generation}, expected 0")
    counts = await parity_counts(env, EVENT_COUNTERS)
    problems += [f"{name} {value}, expected 0" for name, value in counts.items() if value]
    return problems


async def restart_checked(env, flipper, feeder):
    """Reset under traffic, check what the reset keeps and clears, then reload.

    RAM contents are not reset, so every flipped word keeps its value while
    rst_n is low. The sweep then writes every filter word as zero with its
    parity and invalidates every cache tag entry, so no flip made before the
    reset can give an event after it, and CTRL, CUR_GEN, PARITY_LOG, the
    parity causes and the parity counters read their reset values.
    """
    env.check()
    feeder.held = True
    waiting = env.queue
    env.queue = collections.deque()
    sampler = cocotb.start_soon(held_in_reset(env, flipper))
    await env.reset()
    early, late, failing = await sampler

    problems = [f"{key} changed from 0x{early[key]:x} to 0x{late[key]:x} in reset"
                for key in early if early[key] != late[key]]
    problems += swept(env, flipper)
    problems += await reset_values(env)
    await env.configure(env.model.chain_limit, env.first_match)
    await env.reload()
    env.generations = (0,)
    env.queue = waiting
    feeder.held = False
    return problems, failing


async def scrub_restarted(env, limit):
    """Wait until both scrubs have completed a pass since the reset."""
    start_cycle = env.cycle
    while True:
        values = await parity_counts(env, ("FILTER_SCRUBS", "CACHE_SCRUBS"))
        if all(values.values()):
            return env.cycle - start_cycle
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"scrub passes {values} in {limit} cycles after the reset")
        await ClockCycles(env.dut.clk, 200)


async def random_flip_resets(dut, resets, flips=6, last_flips=18, spacing=(60, 400),
                             seed_offset=600, watchdog_cycles=3000000):
    """Random traffic with updates and single flips, reset at flips, repairs and retries.

    Each interval between resets gets its own flips, and PARITY_LOG and the
    causes are checked against them. After the last reset the run settles
    and every flip of the last interval must be repaired once.
    """
    wall = time.time()
    assertions = simulator_errors()
    rng, loaded, added, env = await random_start(dut, seed_offset, watchdog_cycles)
    await clear_log(env)
    bd = Backdoor(env)
    avoided = words_set_by(env.table, added)
    updates = Updates(env, rng, loaded, generation=0)
    feeder = Feeder(env, rng, loaded + added)
    moments = [RESET_MOMENTS[index % len(RESET_MOMENTS)] for index in range(resets)]
    rng.shuffle(moments)
    scrub_limit = FILTER_PASS_BOUND[env.build.name] + 20000

    batch = len(added) // (resets + 1)
    deleted = []
    met = []
    for interval in range(resets + 1):
        before = await parity_counts(env)
        flipper = Flipper(env, bd, rng, avoided)
        count = last_flips if interval == resets else flips
        flipping = cocotb.start_soon(flipper.run(count, spacing))

        # Updates and a log check under flips
        chosen = added[interval * batch:(interval + 1) * batch]
        images = [updates.add(s, commit=s is chosen[-1]) for s in chosen]
        await updates.phase(f"ADD {len(images)}", images, 1)
        victims = rng.sample([s for s in loaded if s not in deleted], 2)
        deleted += victims
        await updates.phase("DELETE 2", updates.delete(victims), 1)
        await ClockCycles(dut.clk, rng.randint(200, 1500))
        problems, log = await check_log(env, flipper, before)
        for problem in problems:
            env.fail(f"interval {interval}: {problem}")
        if interval == resets:
            break

        # Reset at the moment
        moment = moments[interval]
        reached = await reach_moment(env, flipper, moment, rng, loaded)
        flipping.cancel()
        flips_made = len(flipper.filter_flips) + len(flipper.cache_flips)
        problems, failing = await restart_checked(env, flipper, feeder)
        for problem in problems:
            env.fail(f"reset {interval} ({moment}): {problem}")
        updates.generation = 0
        restart = await scrub_restarted(env, scrub_limit)
        met.append((moment, reached))
        print(f"PARITY_RESET build={env.build.name} reset={interval} moment={moment} "
              f"at=({reached or 'not reached'}) flips={flips_made} failing_at_reset={failing} "
              f"log_before=({log_text(log)}) scrub_restart={restart} cycle={env.cycle}")

    await flipping
    feeder.held = True
    feeder.task.cancel()
    await finish(env)
    passes_wait = await wait_passes(env)
    problems, text = await settled_checks(env, flipper, before)
    reached = sorted({moment for moment, reached in met if reached})
    print(f"PARITY_RANDOM_RESETS build={env.build.name} seed_offset={seed_offset} "
          f"resets={resets} moments_reached={reached} last_interval_packets={len(env.done)} "
          f"{text} settle={passes_wait} wall={time.time() - wall:.0f}s")
    missed = sorted(set(moments) - set(reached))
    if missed:
        problems.append(f"reset moments never reached: {missed}")
    for problem in problems[:10]:
        dut._log.error(problem)
    if problems:
        raise AssertionError(f"{len(problems)} problems, first: {problems[0]}")
    check_assertions(assertions)


# ============================================================================
# Scrub pass times
# ============================================================================

async def poll_counters(env, names, samples):
    """Sample the low words of counters back to back, as (cycle, values)."""
    while True:
        await env.write(SNAPSHOT, 1)
        cycle = env.cycle
        values = [await counter_low(env, name) for name in names]
        samples.append((cycle, values))


def step_cycles(samples, index):
    """Cycle of the first sample after each change of one counter."""
    steps = []
    for earlier, later in zip(samples, samples[1:]):
        if later[1][index] != earlier[1][index]:
            steps.append((later[0], later[1][index] - earlier[1][index]))
    return steps


def pass_text(name, steps, window):
    if len(steps) < 2:
        return f"{name}_steps={len(steps)} in {window} cycles"
    cycles = [later[0] - earlier[0] for earlier, later in zip(steps, steps[1:])]
    passes = sum(count for _, count in steps[1:])
    return (f"{name}_pass_mean={(steps[-1][0] - steps[0][0]) / passes:.0f} "
            f"{name}_pass_max={max(cycles)} {name}_steps={len(steps)}")


def pass_mean(steps):
    if len(steps) < 2:
        return None
    return (steps[-1][0] - steps[0][0]) / sum(count for _, count in steps[1:])


async def line_rate(dut, cycles=figures.LINE_RATE_CYCLES, pass_limit=0):
    """The line-rate figure of the standard workload, with both scrubs sampled.

    The acceptance is taken over the first cycles. Traffic then goes on for
    up to pass_limit more cycles until the filter scrub has stepped twice.
    """
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=250,
                      watchdog_cycles=cycles + pass_limit + 400000)
    build = env.build
    for signature in figures.record_indices(figures.standard_workload(build, rng)):
        env.table.add(signature)
    await env.backdoor()
    if not await scrub_enabled(env):
        raise AssertionError("CTRL.SCRUB_ENABLE clear after configuration")
    env.saturate = True

    def feed(beats):
        queued = 0
        while queued < beats * build.beat_bytes * 1.3:
            length = rng.randint(64, LARGEST_PACKET)
            env.send_segment(rng.randrange(64), rng.randbytes(length))
            queued += length

    feed(cycles)
    samples = []
    names = ("FILTER_SCRUBS", "CACHE_SCRUBS")
    poller = cocotb.start_soon(poll_counters(env, names, samples))
    start_cycle = env.cycle
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    await ClockCycles(dut.clk, cycles)
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    figure = accepted / max(1, valid)
    while len(step_cycles(samples, 0)) < 2 and env.cycle - start_cycle < cycles + pass_limit:
        if len(env.queue) < 4:
            feed(2000)
        await ClockCycles(dut.clk, 500)
    poller.cancel()
    window = env.cycle - start_cycle
    env.queue.clear()
    await finish(env)

    filter_steps = step_cycles(samples, 0)
    cache_steps = step_cycles(samples, 1)
    bound = FILTER_PASS_BOUND[build.name]
    print(f"LINE_RATE_SCRUB build={build.name} accepted={100 * figure:.2f}% cycles={cycles} "
          f"valid={valid} scrub_window={window} "
          f"{pass_text('filter_scrub', filter_steps, window)} "
          f"{pass_text('cache_scrub', cache_steps, window)} filter_pass_bound={bound} "
          f"poll_gap={poll_gap(samples)} wall={time.time() - wall:.0f}s")
    if valid < cycles - 10:
        raise AssertionError(f"source valid in only {valid} of {cycles} cycles")
    if figure < figures.LINE_RATE_TARGET:
        raise AssertionError(f"line rate {100 * figure:.2f}% below "
                             f"{100 * figures.LINE_RATE_TARGET}% with the scrub on")
    for name, steps in (("filter", filter_steps), ("cache", cache_steps)):
        if len(steps) < 2:
            raise AssertionError(f"no whole {name} scrub pass within {window} cycles of "
                                 f"line rate")
    check_pass_bound(filter_steps, samples, bound, "line rate")
    return filter_steps


def poll_gap(samples):
    return max((later[0] - earlier[0] for earlier, later in zip(samples, samples[1:])),
               default=None)


def check_pass_bound(steps, samples, bound, what):
    """Fail when a pass is certainly longer than the bound.

    A step is seen at the first sample after it, so each interval is known
    to within the longest gap between samples.
    """
    intervals = [later[0] - earlier[0] for earlier, later in zip(steps, steps[1:])]
    gap = poll_gap(samples) or 0
    over = [interval for interval in intervals if interval - gap > bound]
    if over:
        raise AssertionError(f"filter scrub pass of {max(over)} cycles (sampled every "
                             f"{gap} cycles at most) at {what}, above {bound}")
    return intervals


async def full_load(dut, passes=1):
    """Largest packets back to back, with the filter scrub's passes timed."""
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 13)
    build = build_of(dut)
    bound = FILTER_PASS_BOUND[build.name]
    limit = (passes + 1) * bound + 5000
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=250,
                      watchdog_cycles=limit + 100000)
    env.saturate = True
    samples = []
    poller = cocotb.start_soon(poll_counters(env, ("FILTER_SCRUBS",), samples))
    start_cycle = env.cycle
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    while len(step_cycles(samples, 0)) < passes + 1 and env.cycle - start_cycle < limit:
        while len(env.queue) < 2:
            env.send(env.traffic.beats(rng.randbytes(LARGEST_PACKET)))
        await ClockCycles(dut.clk, 200)
    poller.cancel()
    cycles = env.cycle - start_cycle
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    env.queue.clear()
    await finish(env)

    steps = step_cycles(samples, 0)
    intervals = [later[0] - earlier[0] for earlier, later in zip(steps, steps[1:])]
    print(f"FILTER_SCRUB_FULL_LOAD build={build.name} packet_bytes={LARGEST_PACKET} "
          f"cycles={cycles} accepted={100 * accepted / max(1, valid):.2f}% "
          f"input_idle={cycles - accepted} pass_cycles={intervals} bound={bound} "
          f"poll_gap={poll_gap(samples)} packets={len(env.done)} "
          f"wall={time.time() - wall:.0f}s")
    if not intervals:
        raise AssertionError(f"{len(steps)} filter scrub steps in {cycles} cycles of "
                             f"largest packets, a pass is bounded by {bound}")
    return check_pass_bound(steps, samples, bound, "full load")


async def cache_passes(dut, cycles=20000, idle_passes=40):
    """Cache scrub passes with no traffic, then at light load."""
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 14)
    build = build_of(dut)
    lines = build.cache_records
    signatures = figures.latency_signatures(build, rng, 48)
    env = await start(dut, signatures, input_pause=0.8, output_pause=0.1, latency=250,
                      watchdog_cycles=2 * cycles + 200000)
    await warm(env, signatures)

    # No lookups: one line a cycle
    samples = []
    poller = cocotb.start_soon(poll_counters(env, ("CACHE_SCRUBS",), samples))
    await ClockCycles(dut.clk, idle_passes * lines)
    poller.cancel()
    idle_steps = step_cycles(samples, 0)
    idle_mean = pass_mean(idle_steps)
    idle_gap = poll_gap(samples)

    # Light load
    samples = []
    poller = cocotb.start_soon(poll_counters(env, ("CACHE_SCRUBS", "FILTER_SCRUBS"), samples))
    start_cycle = env.cycle
    start_accepted = env.accepted_cycles
    while env.cycle - start_cycle < cycles:
        while len(env.queue) < 4:
            if rng.random() < 0.3:
                env.send(env.traffic.beats(text_of(rng.choice(signatures))))
            else:
                env.send(env.traffic.beats(rng.randbytes(rng.randint(16, 200))))
        await ClockCycles(dut.clk, 50)
    poller.cancel()
    beats = env.accepted_cycles - start_accepted
    await finish(env)

    cache_steps = step_cycles(samples, 0)
    filter_steps = step_cycles(samples, 1)
    mean = pass_mean(cache_steps)
    print(f"CACHE_SCRUB_PASS build={build.name} lines={lines} "
          f"idle_pass_mean={idle_mean} over {len(idle_steps) - 1} passes (poll gap "
          f"{idle_gap}) bound={lines} light_cycles={cycles} "
          f"input_load={100 * beats / cycles:.1f}% "
          f"{pass_text('cache_scrub', cache_steps, cycles)} "
          f"{pass_text('filter_scrub', filter_steps, cycles)} wall={time.time() - wall:.0f}s")
    problems = []
    if idle_mean is None or abs(idle_mean - lines) > 2 * idle_gap / (len(idle_steps) - 1):
        problems.append(f"cache scrub pass of {idle_mean} cycles with no lookups, "
                        f"{lines} expected")
    # Each step is seen up to one poll gap late, so the mean is known to within
    # a gap over the number of passes
    light_gap = poll_gap(samples)
    if mean is None:
        problems.append(f"fewer than two cache scrub steps in {cycles} cycles at light load")
    elif mean < lines - light_gap / (len(cache_steps) - 1):
        problems.append(f"cache scrub pass of {mean:.0f} cycles at light load, shorter than "
                        f"one cycle per line")
    if problems:
        raise AssertionError("; ".join(problems))
    return mean


# ============================================================================
# Figures measured by the shared runs with the scrub on
# ============================================================================

def record_starts(module):
    """Keep every environment that a shared measurement starts."""
    envs = []
    original = start

    async def recorded(dut, *args, **kwargs):
        env = await original(dut, *args, **kwargs)
        envs.append(env)
        return env

    module.start = recorded
    return envs


async def check_scrub_ran(env, what, names=("FILTER_SCRUBS", "CACHE_SCRUBS")):
    values = await parity_counts(env, names)
    enabled = await scrub_enabled(env)
    env.dut._log.info(f"{what}: scrub enabled {enabled}, passes {values}")
    if not enabled:
        raise AssertionError(f"{what}: CTRL.SCRUB_ENABLE clear")
    if not any(values.values()):
        raise AssertionError(f"{what}: no scrub pass completed")
    return values


async def adversarial(dut):
    envs = record_starts(figures)
    await figures.adversarial(dut)
    values = await check_scrub_ran(envs[-1], "adversarial")
    print(f"ADVERSARIAL_SCRUB build={build_of(dut).name} "
          f"filter_passes={values['FILTER_SCRUBS']} cache_passes={values['CACHE_SCRUBS']}")


# ============================================================================
# One bad filter word
# ============================================================================

async def bad_word_candidates(dut, payload_bytes=64 * 1024):
    """CANDIDATES for one payload with every copy of one filter word clean, then failing.

    Every read port holds the flipped word, so every probe of it reads the
    failing word as all ones, and the model predicts the extra candidates by
    seeing the word's 32 bits set.
    """
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 15)
    build = build_of(dut)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=250,
                      watchdog_cycles=2000000)
    for signature in figures.record_indices(figures.standard_workload(build, rng)):
        env.table.add(signature)
    await env.backdoor()
    await set_scrub(env, False)
    bd = Backdoor(env)
    env.saturate = True

    # The word with the most bits set in the busiest class's filter
    busiest = max(range(build.classes), key=lambda c: env.table.class_load[c])
    physical = env.table.map[busiest]
    segment = rng.randrange(8)
    words = env.table.filter_words(physical, segment)
    word = max(range(len(words)), key=lambda w: bin(words[w]).count("1"))
    packets = [rng.randbytes(rng.randint(512, 2048)) for _ in range(
        payload_bytes // 1280 + 1)]

    counts = []
    for failing in (False, True):
        if failing:
            for ram in bd.ram_names()[2:]:
                bd.flip_filter(physical, segment, word, rng.randrange(FILTER_WORD_BITS), ram)
            clean = env.table.filters[physical][segment]
            env.table.filters[physical][segment] |= ((1 << FILTER_WORD_BITS) - 1) << (
                FILTER_WORD_BITS * word)
        before = await env.counters(("CANDIDATES",))
        first = len(env.done)
        for data in packets:
            env.send(env.traffic.beats(data))
        await finish(env, counters=False)
        after = await env.counters(("CANDIDATES",))
        model = sum(slot.expected.candidates for slot in env.done[first:])
        counts.append((after["CANDIDATES"] - before["CANDIDATES"], model))
        if failing:
            env.table.filters[physical][segment] = clean
    repairs = (await parity_counts(env, ("FILTER_REPAIRS",)))["FILTER_REPAIRS"]
    probes = (await parity_counts(env, ("PROBE_PARITY",)))["PROBE_PARITY"]

    (clean_count, clean_model), (bad_count, bad_model) = counts
    print(f"BAD_WORD_CANDIDATES build={build.name} class={busiest} filter={physical} "
          f"segment={segment} word={word} bits_set={bin(words[word]).count('1') - 1} "
          f"rams_flipped={len(bd.ram_names()) - 2} payload_bytes={sum(map(len, packets))} "
          f"candidates_clean={clean_count} candidates_bad={bad_count} "
          f"extra={bad_count - clean_count} model_extra={bad_model - clean_model} "
          f"probe_parity={probes} repairs={repairs} wall={time.time() - wall:.0f}s")
    problems = []
    if clean_count != clean_model:
        problems.append(f"CANDIDATES {clean_count} with clean filters, model {clean_model}")
    if bad_count != bad_model:
        problems.append(f"CANDIDATES {bad_count} with the failing word, model {bad_model}")
    if repairs:
        problems.append(f"{repairs} repairs with the scrub disabled")
    if bad_count > clean_count and not probes:
        problems.append("PROBE_PARITY did not move although the failing word was probed")
    if problems:
        raise AssertionError("; ".join(problems))


# ============================================================================
# ADD cost with a failed shadow word
# ============================================================================

async def watch_add(env, marks):
    """Cycle of every descriptor read's last beat and of every rise of irq."""
    dut = env.dut
    edge = RisingEdge(dut.clk)
    irq = 0
    while True:
        await edge
        if (int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value)
                and int(dut.m_axi_rlast.value) and int(dut.m_axi_rid.value) == RING_ID):
            marks["fetched"].append(env.cycle)
        level = int(dut.irq.value)
        if level and not irq:
            marks["irq"].append(env.cycle)
        irq = level


async def add_cost(dut):
    """Engine cycles of one ADD, clean and with one shadow of a set word failing.

    The ADD commits a generation equal to DRAIN_GEN, so the DRAIN_REACHED
    interrupt rises once it completes. The cost is taken from the last beat of
    its descriptor read to that rise, which also holds the cycles from the
    commit to irq, so it is an upper bound of the engine cycles.
    """
    rng = random.Random(cocotb.RANDOM_SEED + 16)
    build = build_of(dut)
    env = await start(dut, spread_signatures(build, rng, 8), input_pause=0.0,
                      output_pause=0.0, latency=200)
    await set_scrub(env, False)
    bd = Backdoor(env)
    env.dram.latency_by_id[RING_ID] = 20
    marks = {"fetched": [], "irq": []}
    cocotb.start_soon(watch_add(env, marks))
    await env.write(INT_ENABLE, CAUSE_DRAIN_REACHED)

    results = []
    generation = 0
    for case in ("clean", "shadow A failing", "shadow B failing", "clean"):
        signature = figures.cold_signatures(build, rng, 1)[0]
        signature.sig_id = signature.record = 1000 + generation
        generation += 1
        signature.add_gen = generation
        physical = env.table.map[signature.class_index]
        indices = env.table.filter_index(physical, env.table.class_key(signature))
        segment = rng.randrange(8)
        word = indices[segment] // FILTER_WORD_BITS
        if case != "clean":
            bd.flip_filter(physical, segment, word, rng.randrange(FILTER_WORD_BITS),
                           "a" if "A" in case else "b")
        hard_before = (await parity_counts(env, ("FILTER_HARD",)))["FILTER_HARD"]

        await env.write64(DRAIN_GEN_LO, generation)
        await env.write(INT_STATUS, 0xFFFFFFFF)
        first_fetch, first_irq = len(marks["fetched"]), len(marks["irq"])
        row, new_row, head = env.table.add(signature)
        image = add_descriptor(env.table, signature, row, new_row, head, generation)
        await env.post([image])
        env.generations = (generation,)
        await ClockCycles(dut.clk, 10)
        fetched = marks["fetched"][first_fetch:]
        raised = marks["irq"][first_irq:]
        if len(fetched) != 1 or len(raised) != 1:
            raise AssertionError(f"{case}: descriptor reads {fetched}, irq rises {raised}")
        cost = raised[0] - fetched[0]

        # The set writes the word whole, shadows included
        want = env.table.filter_words(physical, segment)[word]
        wrong = [ram for ram in bd.ram_names()
                 if bd.filter_word(physical, segment, word, ram) != want]
        hard = (await parity_counts(env, ("FILTER_HARD",)))["FILTER_HARD"] - hard_before
        results.append((case, cost, wrong, hard))
        env.send(env.traffic.beats(text_of(signature)))
        await finish(env, counters=False)
        if not env.done[-1].report["count"]:
            raise AssertionError(f"{case}: the added signature is not reported")

    text = " ".join(f"{case.replace(' ', '_')}={cost}" for case, cost, _, _ in results)
    print(f"ADD_COST_PARITY build={build.name} {text} limit={ADD_COST_LIMIT} "
          f"(descriptor read to DRAIN_REACHED irq)")
    problems = [f"{case}: {cost} cycles above {ADD_COST_LIMIT}"
                for case, cost, _, _ in results if cost > ADD_COST_LIMIT]
    problems += [f"{case}: word left wrong in {wrong}" for case, _, wrong, _ in results if wrong]
    problems += [f"{case}: FILTER_HARD moved by {hard}" for case, _, _, hard in results if hard]
    if problems:
        raise AssertionError("; ".join(problems))
