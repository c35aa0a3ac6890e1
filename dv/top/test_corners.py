# ============================================================================
# test_corners.py : full queues and fill hazards on the small build
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dmsn_env import CUR_GEN_LO, RING_ID, build_of, finish, start
from dmsn_tables import FLAG_COMMIT, OP_DELETE, Signature, descriptor
from figures import LATENCY_HIT, cold_signatures

RECORD_BEATS = 4

# Queue figures per build
REORDER_ENTRIES = {"large": 512, "small": 128, "layout": 16}
BEATS_AWAITING = {"large": 64, "small": 32, "layout": 16}


def pending_fill(env, signature):
    return env.fill_pending(signature.record)


def joined(signatures, separator=b"."):
    return separator + separator.join(s.data for s in signatures) + separator


# ============================================================================
# Record fills at the ports
# ============================================================================

class FillMonitor:
    """Record fill requests and last read beats seen on the AXI masters.

    IDs and lines are kept as (channel, ID) and (channel, address).
    """

    def __init__(self, env):
        self.env = env
        self.limit = env.build.fills
        self.open = {}
        self.issued = []
        self.returned = []
        self.peak = 0
        self.line_peak = {}
        self.violations = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk)
        prefixes = ("m_axi", "m_axi1")[:self.env.build.channels]
        ports = [{name: getattr(dut, f"{prefix}_{name}")
                  for name in ("arvalid", "arready", "arid", "araddr", "arlen", "rvalid",
                               "rready", "rlast", "rid")} for prefix in prefixes]
        while True:
            await edge
            if not int(dut.rst_n.value):
                self.open.clear()
                continue

            # A request in the cycle of the last beat of its ID reuses the ID too early
            for channel, port in enumerate(ports):
                if int(port["arvalid"].value) and int(port["arready"].value):
                    arid = int(port["arid"].value)
                    if arid != RING_ID:
                        self.request(channel, arid, int(port["araddr"].value),
                                     int(port["arlen"].value))
                if (int(port["rvalid"].value) and int(port["rready"].value)
                        and int(port["rlast"].value)):
                    rid = (channel, int(port["rid"].value))
                    if rid in self.open:
                        self.returned.append((self.env.cycle, rid, self.open.pop(rid),
                                              self.env.accepted_cycles))

    def request(self, channel, arid, address, length):
        cycle = self.env.cycle
        if arid >= self.limit:
            self.violations.append(f"cycle {cycle}: fill under ID {arid} on channel {channel}")
        if (channel, arid) in self.open:
            self.violations.append(f"cycle {cycle}: ID {arid} on channel {channel} reused "
                                   f"before its last beat")
        if length + 1 != RECORD_BEATS or self.env.table.record_of(channel, address) is None:
            self.violations.append(f"cycle {cycle}: fill of {length + 1} beats at "
                                   f"0x{address:x} on channel {channel}")
        line = (channel, address)
        self.open[(channel, arid)] = line
        self.issued.append((cycle, (channel, arid), line))
        self.peak = max(self.peak, sum(1 for c, _ in self.open if c == channel))
        sharing = sum(1 for other in self.open.values() if other == line)
        self.line_peak[line] = max(self.line_peak.get(line, 0), sharing)

    def of(self, signature):
        address = self.env.table.record_address(signature.record)
        return [cycle for cycle, _, line in self.issued if line == address]

    def returns_of(self, signature):
        """Cycle of each returned fill of a record and the input beats accepted by then."""
        address = self.env.table.record_address(signature.record)
        returns = [(cycle, beats) for cycle, _, line, beats in self.returned if line == address]
        if not returns:
            raise AssertionError(f"no fill of record {signature.record} returned")
        return returns

    def check(self):
        if self.violations:
            raise AssertionError(f"{len(self.violations)} fill requests break the ID rules, "
                                 f"first: {self.violations[0]}")


# ============================================================================
# Full queues
# ============================================================================

@cocotb.test()
async def reorder_full(dut):
    # One slow fill holds the oldest reorder entry while every later position is
    # a cached true match, so the reorder buffer, the beats awaiting candidates
    # and then the input fill up behind it.
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    slow = 3000
    hot = [Signature(1, b"aa", class_index=0), Signature(2, b"AA", nocase=True, class_index=0)]
    cold = cold_signatures(build_of(dut), rng, 1)[0]
    cold.sig_id = cold.record = 3
    env = await start(dut, hot + [cold], input_pause=0.0, output_pause=0.0, latency=slow)
    build = env.build
    width = build.beat_bytes
    entries = REORDER_ENTRIES[build.name]
    monitor = FillMonitor(env)
    env.saturate = True
    env.send(env.traffic.beats(b"aaaa"))
    await finish(env, counters=False)
    warm = (await env.counters(("CANDIDATES",)))["CANDIDATES"]

    text = b"." + cold.data + b"."
    run = b"a" * 512
    base = env.accepted_cycles + len(env.traffic.beats(text))
    env.send(env.traffic.beats(text))
    for _ in range(8):
        env.send(env.traffic.beats(run))
    samples = []
    await ClockCycles(dut.clk, 200)
    while pending_fill(env, cold):
        values = await env.counters(("CANDIDATES", "INPUT_STALLS"))
        samples.append((env.snapshot_cycle, values["CANDIDATES"], values["INPUT_STALLS"]))
        await ClockCycles(dut.clk, 200)
    await finish(env)
    monitor.check()
    accepted = monitor.returns_of(cold)[0][1] - base

    # The cold packet takes one entry for its match, and one more for its end
    # when its last beat holds only the closing byte
    raised = [slot.expected.candidates for slot in env.done[1:3]]
    if raised != [1, len(run) - 1]:
        raise AssertionError(f"model candidates {raised} in the cold packet and the first run")
    mark = int(len(text) % width == 1)
    held = entries - 1 - mark
    per_beat = [width - 1 if index % (len(run) // width) == 0 else width
                for index in range(8 * len(run) // width)]
    whole = 0
    while held >= per_beat[whole]:
        held -= per_beat[whole]
        whole += 1
    bound = whole + BEATS_AWAITING[build.name]
    flat = [later for earlier, later in zip(samples, samples[1:])
            if later[1] == earlier[1] and later[2] > earlier[2]]
    dut._log.info(f"candidates and input stalls while the fill was out: {samples}")
    dut._log.info(f"{accepted} beats accepted behind the slow fill (at most {bound}), "
                  f"candidates held at {flat[-1][1] - warm if flat else None} past {warm} "
                  f"(full at {entries - mark})")
    if not flat:
        raise AssertionError("candidates never stopped behind the slow fill")
    if accepted > bound:
        raise AssertionError(f"{accepted} beats accepted behind the slow fill, at most "
                             f"{whole} to fill the reorder entries and "
                             f"{BEATS_AWAITING[build.name]} awaiting candidates")
    if any(count - warm > entries for _, count, _ in samples):
        raise AssertionError(f"CANDIDATES grew by {max(c for _, c, _ in samples) - warm} "
                             f"behind the slow fill, beyond the {entries} reorder entries")
    if flat[-1][1] - warm != entries - mark:
        raise AssertionError(f"input stalled with {flat[-1][1] - warm} candidates behind the "
                             f"slow fill, not with every reorder entry held")


@cocotb.test()
async def tracker_full(dut):
    # Far more cold records at once than the tracker has entries or fills
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    cold = cold_signatures(build_of(dut), rng, 96)
    env = await start(dut, cold, input_pause=0.0, output_pause=0.3, latency=800)
    monitor = FillMonitor(env)
    env.saturate = True
    for first in range(0, len(cold), 12):
        env.send(env.traffic.beats(joined(cold[first:first + 12])))
    await finish(env)
    monitor.check()

    listed = sum(slot.report["count"] for slot in env.done)
    lookups = sum(slot.expected.lookups for slot in env.done)
    counts = [len(monitor.of(signature)) for signature in cold]
    dut._log.info(f"{len(monitor.issued)} fills, at most {monitor.peak} outstanding "
                  f"({monitor.limit} allowed), {listed} matches listed")
    if listed != len(cold) or lookups != len(cold):
        raise AssertionError(f"{listed} matches listed and {lookups} model lookups for "
                             f"{len(cold)} cold signatures")
    if counts != [1] * len(cold) or len(monitor.issued) != len(cold):
        raise AssertionError(f"{len(monitor.issued)} fills for {len(cold)} records read once "
                             f"each, per record {counts}")
    if monitor.peak != monitor.limit:
        raise AssertionError(f"at most {monitor.peak} fills outstanding, expected the "
                             f"build's {monitor.limit}")


# ============================================================================
# Fill hazards
# ============================================================================

@cocotb.test()
async def miss_merged_into_fill(dut):
    # Later candidates for a record whose fill is still out
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    cold = cold_signatures(build_of(dut), rng, 2)
    cold[1].nocase = True
    env = await start(dut, cold, latency=400)
    monitor = FillMonitor(env)
    exact, loose = cold
    env.send(env.traffic.beats(b"." + exact.data + b".." + exact.data + b"."))
    env.send(env.traffic.beats(exact.data))
    env.send(env.traffic.beats(b"..." + exact.data + b"." + loose.data.swapcase()))
    env.send(env.traffic.beats(loose.data + loose.data.upper() + loose.data.lower()))
    await finish(env)
    monitor.check()

    listed = [slot.report["count"] for slot in env.done]
    fills = [len(monitor.of(exact)), len(monitor.of(loose))]
    dut._log.info(f"fills {fills} for {listed} matches listed")
    if listed != [2, 1, 2, 3]:
        raise AssertionError(f"matches listed {listed}, expected [2, 1, 2, 3]")

    # Every later lookup must come while the first fill is out
    for signature, last in ((exact, env.done[2]), (loose, env.done[3])):
        margin = monitor.returns_of(signature)[0][0] - last.last_cycle
        dut._log.info(f"record {signature.record}: fill returned {margin} cycles after "
                      f"the last packet that needs it")
        if margin < LATENCY_HIT:
            raise AssertionError(f"record {signature.record}: fill returned {margin} cycles "
                                 f"after its last packet, too soon to share it")
    if fills != [1, 1]:
        raise AssertionError(f"fills per record {fills}, expected one shared fill each")


@cocotb.test()
async def delete_during_fill(dut):
    # The record line is invalidated while its fill is out with the old image.
    # Lookups after the DELETE must not take that fill, and it must not be
    # installed.
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    target = cold_signatures(build_of(dut), rng, 1)[0]
    env = await start(dut, [target], latency=1500)
    monitor = FillMonitor(env)
    env.dram.latency_by_id[RING_ID] = 20
    for dram in env.drams:
        dram.snapshot = True
    text = b".." + target.data + b".."

    env.send(env.traffic.beats(text))
    await wait_for_fill(env, target)

    env.table.write_record_bytes(target.record, 8, (1).to_bytes(8, "little"))
    await env.post([descriptor(OP_DELETE, FLAG_COMMIT, target.class_index, target.record,
                               generation=1)])
    generation = await env.read(CUR_GEN_LO)
    invalidated = env.cycle
    if generation != 1 or not pending_fill(env, target):
        raise AssertionError(f"CUR_GEN {generation}, fill still out {pending_fill(env, target)}")
    env.generations = (1,)
    env.send(env.traffic.beats(b"-" + text))
    await finish(env, counters=False)
    after = env.done[-1].report_cycle
    env.send(env.traffic.beats(b"+" + text))
    await finish(env)
    monitor.check()

    listed = [slot.report["count"] for slot in env.done]
    fills = monitor.of(target)
    dut._log.info(f"record fills at cycles {fills}, DELETE done by {invalidated}, "
                  f"matches listed {listed}")
    if listed[-2:] != [0, 0]:
        raise AssertionError(f"deleted record still listed: {listed}")
    if not [cycle for cycle in fills if invalidated < cycle < after]:
        raise AssertionError(f"no fill issued between the DELETE at {invalidated} and the "
                             f"report at {after}: fills at {fills}")


async def wait_for_fill(env, signature, limit=2000):
    for _ in range(limit // 10):
        if pending_fill(env, signature):
            return
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"no fill of record {signature.record} in {limit} cycles")
