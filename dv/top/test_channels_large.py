# ============================================================================
# test_channels_large.py : record fills on both DRAM channels
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from channel_figures import ChannelPorts, check_assertions
from dmsn_env import (CUR_GEN_LO, INT_ENABLE, INT_STATUS, RING_ID, TABLE_BASE1_HI,
                      TABLE_BASE1_LO, build_of, finish, start)
from dmsn_tables import FLAG_COMMIT, OP_DELETE, Signature, descriptor
from dmsn_tb import simulator_errors
from figures import LATENCY_HIT

ALPHABET = b"ghijklmnopqrstuvwxyz"
SHORT_CLASS = 3
KEY_CLASS = 5
CHANNEL_RECORDS = 512

CAUSE_SCAN_ERROR = 0x01
CAUSE_DRAM_ERROR = 0x10
ALL_CAUSES = 0x7F

DRAM_COUNTERS = ("DRAM_READS", "DRAM_BEATS", "DRAM_ERRORS", "DRAM1_READS", "DRAM1_BEATS",
                 "DRAM1_ERRORS")
ERROR_COUNTERS = {0: "DRAM_ERRORS", 1: "DRAM1_ERRORS"}

BACK_TO_BACK_GAPS = (0, 1, 3, 7, 12, 20, 27, 33)
INSTALL_LATENCY = 100
INSTALL_OFFSETS = range(-48, 8)
COMPLETION_LATENCY = 150
COMPLETION_SKEWS = range(-4, 5)
HOLD_CYCLES = 5000
FULL_TABLE_LATENCY = 600
RING_LATENCY = 60
DELETE_LATENCY = 1500
MOVED_BASE1 = 0x5_8000_0000


# ============================================================================
# Records and text
# ============================================================================

class Records:
    """Fresh records of each channel, taken in order so that they fall in distinct sets."""

    def __init__(self, build, rng):
        self.build = build
        self.random = rng
        self.next = [0] * build.channels
        self.signatures = []

    def take(self, channel, class_index=SHORT_CLASS, data=None):
        record = self.next[channel] * self.build.channels + channel
        self.next[channel] += 1
        if self.next[channel] > CHANNEL_RECORDS:
            raise RuntimeError(f"more than {CHANNEL_RECORDS} records of channel {channel}")
        if data is None:
            size = self.build.class_lengths[class_index]
            size += self.random.randrange(3)
            data = bytes(self.random.choice(ALPHABET) for _ in range(size))
        signature = Signature(record, data, class_index=class_index, record=record)
        self.signatures.append(signature)
        return signature

    def many(self, channels, count):
        """Count records, cycling over the channels given."""
        return [self.take(channels[index % len(channels)]) for index in range(count)]

    def keyed(self, channels):
        """Signatures whose class keys are one, so one candidate looks all of them up."""
        key = bytes(self.random.choice(ALPHABET) for _ in range(
            self.build.class_lengths[KEY_CLASS]))
        signatures = []
        for channel in channels:
            prefix = bytes(self.random.choice(ALPHABET) for _ in range(3))
            signatures.append(self.take(channel, KEY_CLASS, prefix + key))
        return signatures


def text_of(*signatures, gap=b"."):
    return b"." + gap.join(s.data for s in signatures) + b"."


def packets_of(env, rng, signatures, count, per_packet=8):
    """Packets of true matches drawn from signatures."""
    for _ in range(count):
        env.send(env.traffic.beats(text_of(*rng.sample(signatures, per_packet))))


def channel_of(env, signature):
    return env.build.channel_of(signature.record)


async def begin(dut, seed, plan, **options):
    """Environment with the records that plan takes, and the port monitor."""
    first_error = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    records = Records(build_of(dut), rng)
    plan(records)
    options.setdefault("input_pause", 0.0)
    options.setdefault("output_pause", 0.0)
    env = await start(dut, records.signatures, **options)
    if env.build.channels != 2:
        raise AssertionError(f"{env.build.name} build has {env.build.channels} channel")
    env.saturate = True
    return env, ChannelPorts(env), records, rng, first_error


def open_at(ports, channel, cycle):
    """Fills of a channel out at a cycle, for a run without a reset."""
    issued = sum(1 for issue, _, _ in ports.issued[channel] if issue <= cycle)
    return issued - sum(1 for back, _, _ in ports.returned[channel] if back <= cycle)


def fills_each(env, ports, signatures, want, what):
    """Every signature's record read want times, each on its own channel."""
    counts = {s.record: len(ports.fills_of(s.record)) for s in signatures}
    wrong = {record: count for record, count in counts.items() if count != want}
    if wrong:
        env.fail(f"{what}: fills per record {wrong}, expected {want} each")


async def finish_all(env, ports, first_error, what, single_reads=True):
    """Finish, and check candidates, assertions and that no line was read twice at once."""
    await finish(env)
    ports.check()
    doubled = ports.doubled()
    if single_reads and doubled:
        env.fail(f"{what}: lines read twice at once {doubled[:4]}")
    values = await env.counters(("CANDIDATES",))
    want = sum(slot.expected.candidates for slot in env.done)
    if values["CANDIDATES"] != want:
        env.fail(f"{what}: CANDIDATES {values['CANDIDATES']}, model {want}")
    env.check()
    check_assertions(first_error, what)


# ============================================================================
# Cold lines
# ============================================================================

@cocotb.test()
async def back_to_back_cold_lookups(dut):
    cases = []

    def plan(records):
        for channel in (0, 1):
            for gap in BACK_TO_BACK_GAPS:
                signature = records.take(channel)
                payload = b"." + signature.data + b"." * (gap + 1) + signature.data + b"."
                cases.append((f"channel {channel} gap {gap}", [signature], payload))
        pair = [records.take(0), records.take(1)]
        cases.append(("one set on both channels", pair, text_of(*pair)))

        # Only the first signature of each keyed group is in the text
        for channels in ((0, 1), (0, 0), (1, 1)):
            keyed = records.keyed(channels)
            cases.append((f"two lanes on channels {channels}", keyed, text_of(keyed[0])))

    env, ports, records, rng, first_error = await begin(dut, 1, plan, latency=150)
    for name, signatures, payload in cases:
        first = len(env.done)
        env.send(env.traffic.beats(payload))
        env.send(env.traffic.beats(payload))
        await finish(env, counters=False)
        fills_each(env, ports, signatures, 1, name)
        slots = env.done[first:]
        lookups = [s.expected.lookups for s in slots]
        dut._log.info(f"{name}: records {[s.record for s in signatures]}, counts "
                      f"{[s.report['count'] for s in slots]}, model lookups {lookups}, "
                      f"latencies {env.latencies()[first:]}")
        if lookups[0] < len(signatures):
            env.fail(f"{name}: {lookups[0]} model lookups for {len(signatures)} cold records")
    await finish_all(env, ports, first_error, "back to back")


@cocotb.test()
async def lookup_at_install(dut):
    trials = {}

    def plan(records):
        for channel in (0, 1):
            trials[channel] = [records.take(channel) for _ in range(len(INSTALL_OFFSETS) + 2)]

    env, ports, records, rng, first_error = await begin(dut, 2, plan, latency=INSTALL_LATENCY)
    problems = []
    for channel in (0, 1):
        signatures = trials[channel]

        # A cold lookup fixes the return of a fill, a second one the hit latency
        calibration = signatures[0]
        packet = env.traffic.beats(text_of(calibration))
        if len(packet) != 1:
            raise AssertionError(f"calibration packet of {len(packet)} beats")
        sent = env.cycle
        env.send(packet)
        await finish(env, counters=False)
        returned = ports.returns_of(calibration.record)[0] - sent
        env.send(env.traffic.beats(text_of(calibration)))
        await finish(env, counters=False)
        hit = env.latencies()[-1]
        dut._log.info(f"channel {channel}: fill returned {returned} cycles after the send, "
                      f"hit latency {hit}")

        outcomes = {}
        for offset, signature in zip(INSTALL_OFFSETS, signatures[2:]):
            first = len(env.done)
            sent = env.cycle
            env.send(env.traffic.beats(text_of(signature)))
            await ClockCycles(dut.clk, returned + offset)
            env.send(env.traffic.beats(text_of(signature)))
            await finish(env, counters=False)
            back = ports.returns_of(signature.record)
            fills = ports.fills_of(signature.record)
            second = env.done[first + 1]
            latency = env.latencies()[first + 1]
            measured = second.last_cycle - back[0] if back else None
            outcome = "hit" if latency <= hit else "fill"
            outcomes.setdefault(outcome, []).append(measured)
            what = (f"channel {channel} record {signature.record}: second packet "
                    f"{measured:+d} cycles from the fill's last beat")
            dut._log.info(f"{what}: latency {latency}, {outcome}, {len(fills)} fills")
            if len(fills) != 1:
                problems.append(f"{what}: {len(fills)} fills, expected 1")
            if latency > LATENCY_HIT + 2 * INSTALL_LATENCY:
                problems.append(f"{what}: latency {latency}")
            if [s.report["count"] for s in env.done[first:]] != [1, 1]:
                problems.append(f"{what}: counts {[s.report['count'] for s in env.done[first:]]}")
        summary = {name: (min(v), max(v), len(v)) for name, v in outcomes.items()}
        dut._log.info(f"channel {channel}: outcomes by offset (first, last, trials) {summary}")
        if set(outcomes) != {"hit", "fill"}:
            problems.append(f"channel {channel}: outcomes {sorted(outcomes)}, the sweep did not "
                            f"cross the install")
    for problem in problems[:20]:
        env.fail(problem)
    await finish_all(env, ports, first_error, "lookup at install")


@cocotb.test()
async def completions_in_one_cycle(dut):
    pairs = []

    def plan(records):
        for _ in COMPLETION_SKEWS:
            pairs.append((records.take(0), records.take(1)))

    env, ports, records, rng, first_error = await begin(dut, 3, plan,
                                                        latency=COMPLETION_LATENCY)
    skews = []
    for skew, (even, odd) in zip(COMPLETION_SKEWS, pairs):
        env.drams[1].latency = COMPLETION_LATENCY + skew
        first = len(env.done)
        env.send(env.traffic.beats(text_of(even, odd)))
        env.send(env.traffic.beats(text_of(odd, even)))
        await finish(env, counters=False)
        fills_each(env, ports, (even, odd), 1, f"skew {skew}")
        returns = [ports.returns_of(s.record) for s in (even, odd)]
        measured = returns[1][0] - returns[0][0] if all(returns) else None
        skews.append(measured)
        counts = [s.report["count"] for s in env.done[first:]]
        if counts != [2, 2]:
            env.fail(f"skew {skew}: counts {counts}")
    dut._log.info(f"channel 1 last beat minus channel 0 last beat over the sweep: {skews}")
    if 0 not in skews:
        env.fail(f"no pair of fills completed in one cycle: {skews}")
    await finish_all(env, ports, first_error, "completions")


# ============================================================================
# Errors
# ============================================================================

@cocotb.test()
async def error_on_one_channel(dut):
    rounds = {}

    def plan(records):
        for bad in (1, 0):
            rounds[bad] = (records.many((0, 1), 16), [records.take(bad) for _ in range(2)])

    env, ports, records, rng, first_error = await begin(dut, 4, plan)
    await env.write(INT_ENABLE, ALL_CAUSES)
    for bad in (1, 0):
        good, failing = rounds[bad]
        what = f"errors on channel {bad}"
        env.drams[bad].latency = 120
        env.drams[1 - bad].latency = 260
        for signature in failing:
            env.table.add_record_error(signature.record)
        await env.write(INT_STATUS, ALL_CAUSES)
        before = await env.counters(DRAM_COUNTERS + ("SCAN_ERRORS",))
        errors_before = [dram.errors for dram in env.drams]
        first = len(env.done)

        # Good records of both channels around the failing ones
        same = [s for s in good if channel_of(env, s) == bad]
        other = [s for s in good if channel_of(env, s) != bad]
        payloads = [text_of(*good[:8]), text_of(other[0], failing[0], other[1]),
                    text_of(*same[:4]), text_of(failing[1], *other[2:6], failing[0]),
                    text_of(*good[8:]), text_of(failing[0])]
        for payload in payloads:
            env.send(env.traffic.beats(payload))
        await finish(env, counters=False)
        after = await env.counters(DRAM_COUNTERS + ("SCAN_ERRORS",))
        steps = {name: after[name] - before[name] for name in after}
        status = await env.read(INT_STATUS)
        errors = [dram.errors - count for dram, count in zip(env.drams, errors_before)]
        flags = [s.report["scan_error"] for s in env.done[first:]]
        occurrences = sum(p.count(s.data) for p in payloads for s in failing)
        dut._log.info(f"{what}: counter steps {steps}, error beats sent {errors}, "
                      f"INT_STATUS 0x{status:02x}, scan error flags {flags}")
        if flags != [False, True, False, True, False, True]:
            env.fail(f"{what}: scan error flags {flags}")
        if steps[ERROR_COUNTERS[bad]] != errors[bad] or not errors[bad]:
            env.fail(f"{what}: {ERROR_COUNTERS[bad]} rose by {steps[ERROR_COUNTERS[bad]]}, "
                     f"{errors[bad]} error beats sent")
        if steps[ERROR_COUNTERS[1 - bad]] or errors[1 - bad]:
            env.fail(f"{what}: {ERROR_COUNTERS[1 - bad]} rose by "
                     f"{steps[ERROR_COUNTERS[1 - bad]]} with {errors[1 - bad]} error beats")
        if steps["SCAN_ERRORS"] != occurrences:
            env.fail(f"{what}: SCAN_ERRORS rose by {steps['SCAN_ERRORS']}, {occurrences} "
                     f"candidates read a failing record")
        if status & (CAUSE_SCAN_ERROR | CAUSE_DRAM_ERROR) != CAUSE_SCAN_ERROR | CAUSE_DRAM_ERROR:
            env.fail(f"{what}: INT_STATUS 0x{status:02x}")
        if not int(dut.irq.value):
            env.fail(f"{what}: irq low")
        fills_each(env, ports, same[:4] + other[:6], 1, what)

        # The other channel had fills out while the failing fills were answered
        answered = [cycle for s in failing for cycle in ports.returns_of(s.record)]
        beside = [open_at(ports, 1 - bad, cycle) for cycle in answered]
        dut._log.info(f"{what}: channel {1 - bad} fills out at each failing answer {beside}")
        if not any(beside):
            env.fail(f"{what}: no channel {1 - bad} fill out while the errors were answered")

        # Once the memory answers, the failing records match: nothing was installed
        env.images[bad].clear_errors()
        first = len(env.done)
        env.send(env.traffic.beats(text_of(*failing)))
        await finish(env, counters=False)
        if env.done[first].report["count"] != 2:
            env.fail(f"{what}: {env.done[first].report['count']} matches once the errors "
                     f"cleared")
        await env.write(INT_STATUS, ALL_CAUSES)
    await finish_all(env, ports, first_error, "errors")


# ============================================================================
# Backpressure and full tables
# ============================================================================

@cocotb.test()
async def address_held_on_one_channel(dut):
    pool = []

    def plan(records):
        pool.extend(records.many((0, 1), 320))

    env, ports, records, rng, first_error = await begin(dut, 5, plan, latency=250,
                                                        watchdog_cycles=600000)
    packets_of(env, rng, pool, 60)
    await ClockCycles(dut.clk, 400)
    env.drams[1].hold(HOLD_CYCLES)
    held = env.cycle
    breakdown = await env.breakdown(HOLD_CYCLES)
    released = env.cycle
    during = [ports.fills_between(channel, held + 1, released) for channel in (0, 1)]
    last = max((cycle for cycle, _, _ in ports.issued[0] if held < cycle <= released),
               default=None)
    sent_during = env.packets_sent
    await finish(env, counters=False)
    dut._log.info(f"fills during the {HOLD_CYCLES}-cycle hold by channel {during}, last "
                  f"channel 0 fill {None if last is None else last - held} cycles in, "
                  f"breakdown {breakdown}")
    dut._log.info(f"{sent_during} packets accepted by the end of the hold, {len(env.done)} "
                  f"reports in all")
    if during[1]:
        env.fail(f"{during[1]} channel 1 reads taken while its AR was held")
    if not during[0]:
        env.fail("no channel 0 fill while channel 1 was held")
    if max(breakdown["parked_peak"]) > env.build.channel_waits:
        env.fail(f"wait lists held {breakdown['parked_peak']}, above "
                 f"{env.build.channel_waits}")
    if max(breakdown["fills_in_flight_peak"]) > env.build.fills:
        env.fail(f"fills in flight {breakdown['fills_in_flight_peak']}")
    # The records fall in distinct sets, so each is read exactly once
    looked_up = {m.record for slot in env.done for m in slot.expected.matches}
    fills_each(env, ports, [s for s in pool if s.record in looked_up], 1, "AR held")
    await finish_all(env, ports, first_error, "AR held")


@cocotb.test()
async def full_fill_table(dut):
    pool = []

    def plan(records):
        pool.extend(records.many((0,), 200))

    env, ports, records, rng, first_error = await begin(dut, 6, plan,
                                                        latency=FULL_TABLE_LATENCY)
    order = list(pool)
    rng.shuffle(order)
    for first in range(0, len(order), 8):
        env.send(env.traffic.beats(text_of(*order[first:first + 8])))
    breakdown = await env.breakdown(4 * FULL_TABLE_LATENCY)
    await finish(env, counters=False)
    pushes = [round(mean * breakdown["cycles"]) for mean in breakdown["park_pushes"]]
    dut._log.info(f"peak reads out by channel {ports.peak}, breakdown {breakdown}, "
                  f"park pushes {pushes}")
    fills_each(env, ports, pool, 1, "full table")
    if ports.peak[0] != env.build.fills or ports.issued[1]:
        env.fail(f"peak reads out {ports.peak}, expected {env.build.fills} on channel 0 and "
                 f"none on channel 1")
    if not pushes[0]:
        env.fail("no lookup parked on channel 0's full table")
    if breakdown["fills_in_flight_peak"][0] != env.build.fills:
        env.fail(f"fill entries in use peaked at {breakdown['fills_in_flight_peak']}")
    if max(breakdown["parked_peak"]) > env.build.channel_waits:
        env.fail(f"wait lists held {breakdown['parked_peak']}")
    await finish_all(env, ports, first_error, "full table")


@cocotb.test()
async def ring_reads_meet_fills(dut):
    pool = []
    added = []

    def plan(records):
        pool.extend(records.many((0, 0, 0, 1), 200))

    env, ports, records, rng, first_error = await begin(dut, 7, plan, latency=300)
    env.drams[0].latency_by_id[RING_ID] = RING_LATENCY
    added.extend(records.many((0, 1), 48))
    env.generations = (0, 1)
    before = await env.counters(("DESCRIPTORS_DONE",))
    packets_of(env, rng, pool, 40)
    await ClockCycles(dut.clk, 150)
    await env.add_through_ring(added, generation=1, batch=8)
    await finish(env, counters=False)
    env.generations = (1,)
    after = await env.counters(("DESCRIPTORS_DONE",))

    burst = [cycle for cycle, _, _ in ports.issued[0]]
    inside = [cycle for cycle in ports.ring_reads if burst[0] < cycle < burst[-1]]
    dut._log.info(f"{len(ports.ring_reads)} ring reads, {len(inside)} among the "
                  f"{len(burst)} channel 0 fills of cycles {burst[0]}..{burst[-1]}")
    if after["DESCRIPTORS_DONE"] - before["DESCRIPTORS_DONE"] != len(added):
        env.fail(f"DESCRIPTORS_DONE rose by "
                 f"{after['DESCRIPTORS_DONE'] - before['DESCRIPTORS_DONE']}")
    if not inside:
        env.fail("no ring read met the burst of fills")

    # The records added through the ring are found on both channels
    first = len(env.done)
    packets_of(env, rng, added, 6)
    await finish(env, counters=False)
    found = {m.record for slot in env.done[first:] for m in slot.expected.matches}
    listed = sum(slot.report["count"] for slot in env.done[first:])
    if listed != 48 or len({env.build.channel_of(r) for r in found}) != 2:
        env.fail(f"{listed} matches listed of the added records, {len(found)} records")
    await finish_all(env, ports, first_error, "ring reads")


# ============================================================================
# Invalidation, reset and the table base
# ============================================================================

@cocotb.test()
async def delete_with_fills_in_flight(dut):
    targets = []

    def plan(records):
        targets.extend([records.take(0), records.take(1)])

    env, ports, records, rng, first_error = await begin(dut, 8, plan, latency=DELETE_LATENCY,
                                                        output_pause=0.3)
    env.saturate = False
    env.drams[0].latency_by_id[RING_ID] = 20
    for dram in env.drams:
        dram.snapshot = True
    env.send(env.traffic.beats(text_of(*targets)))
    for _ in range(100):
        if all(env.fill_pending(s.record) for s in targets):
            break
        await ClockCycles(dut.clk, 10)
    else:
        raise AssertionError("fills of both targets not out in 1,000 cycles")

    images = []
    for index, signature in enumerate(targets):
        signature.delete_gen = 1
        env.table.write_record(signature)
        last = index == len(targets) - 1
        images.append(descriptor(OP_DELETE, FLAG_COMMIT if last else 0, signature.class_index,
                                 signature.record, generation=1 if last else 0))
    await env.post(images)
    invalidated = env.cycle
    generation = await env.read(CUR_GEN_LO)
    pending = [env.fill_pending(s.record) for s in targets]
    if generation != 1 or not all(pending):
        raise AssertionError(f"CUR_GEN {generation}, fills still out {pending}")
    env.generations = (1,)
    env.send(env.traffic.beats(b"-" + text_of(*targets)))
    await finish(env, counters=False)
    after = env.done[-1].report_cycle
    env.send(env.traffic.beats(b"+" + text_of(*reversed(targets))))
    await finish(env, counters=False)

    listed = [slot.report["count"] for slot in env.done]
    dut._log.info(f"fills {[ports.fills_of(s.record) for s in targets]}, DELETE done by "
                  f"{invalidated}, matches listed {listed}")
    if listed != [2, 0, 0]:
        env.fail(f"matches listed {listed}, expected [2, 0, 0]")
    for signature in targets:
        later = [c for c in ports.fills_of(signature.record) if invalidated < c < after]
        if not later:
            env.fail(f"record {signature.record} on channel {channel_of(env, signature)}: no "
                     f"fill between the DELETE at {invalidated} and the report at {after}")
    # The fills after the DELETE meet the stale ones still out
    await finish_all(env, ports, first_error, "DELETE", single_reads=False)


async def wait_moment(env, moment, limit=5000):
    dut = env.dut
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if (moment == "requests out" and all(d.outstanding() >= 8 for d in env.drams)
                and not int(dut.m_axi_rvalid.value) and not int(dut.m_axi1_rvalid.value)):
            return
        if moment == "beats returning" and int(dut.m_axi_rvalid.value) and int(
                dut.m_axi1_rvalid.value):
            return
        if moment == "channel 1 request" and int(dut.m_axi1_arvalid.value) and int(
                dut.m_axi1_arready.value):
            return
    raise AssertionError(f"{moment} not seen in {limit} cycles")


@cocotb.test()
async def reset_with_fills_in_flight(dut):
    pool = []

    def plan(records):
        pool.extend(records.many((0, 1), 160))

    env, ports, records, rng, first_error = await begin(dut, 9, plan, latency=(150, 350))
    for moment in ("requests out", "beats returning", "channel 1 request"):
        packets_of(env, rng, pool, 12)
        await wait_moment(env, moment)
        outstanding = [len(table) for table in ports.open]
        dut._log.info(f"reset with {moment}: reads out by channel {outstanding}, "
                      f"{len(env.slots)} packets owed")
        await env.restart()
        packets_of(env, rng, pool, 6)
        await finish(env)
        ports.check()
    await finish_all(env, ports, first_error, "reset")


@cocotb.test()
async def table_base1_moved(dut):
    pool = []

    def plan(records):
        pool.extend(records.many((0, 1), 40))

    env, ports, records, rng, first_error = await begin(dut, 10, plan, latency=200)
    warm = pool[:20]
    env.send(env.traffic.beats(text_of(*warm[:10])))
    env.send(env.traffic.beats(text_of(*warm[10:])))
    await finish(env, counters=False)

    # Idle: the channel 1 table moves and its old place answers with errors
    old = env.table.bases[1]
    await env.write(TABLE_BASE1_LO, MOVED_BASE1 & 0xFFFFFFFF)
    await env.write(TABLE_BASE1_HI, MOVED_BASE1 >> 32)
    seen = await env.read64(TABLE_BASE1_LO)
    if seen != MOVED_BASE1:
        raise AssertionError(f"TABLE_BASE1 reads 0x{seen:x} after writing 0x{MOVED_BASE1:x}")
    env.table.bases[1] = MOVED_BASE1
    for signature in pool:
        if channel_of(env, signature) == 1:
            env.table.write_record(signature)
    env.images[1].add_error(old, CHANNEL_RECORDS * 128)
    moved = env.cycle

    first = len(env.done)
    env.send(env.traffic.beats(text_of(*pool[20:30])))
    env.send(env.traffic.beats(text_of(*pool[30:])))
    env.send(env.traffic.beats(text_of(*pool[:10])))
    env.send(env.traffic.beats(text_of(*pool[10:20])))
    await finish(env, counters=False)
    later = [(cycle, address) for cycle, _, address in ports.issued[1] if cycle > moved]
    outside = [hex(a) for _, a in later if not MOVED_BASE1 <= a < MOVED_BASE1 + 128 * 65536]
    dut._log.info(f"{len(later)} channel 1 fills after the move, outside the new table "
                  f"{outside[:4]}")
    if outside or not later:
        env.fail(f"channel 1 fills after the move: {len(later)}, outside the new table "
                 f"{outside[:4]}")
    listed = [slot.report["count"] for slot in env.done[first:]]
    if listed != [10] * 4:
        env.fail(f"matches listed {listed}, expected 10 in each packet")
    await finish_all(env, ports, first_error, "TABLE_BASE1 move")
