# ============================================================================
# channel_figures.py : fill rate and latency figures of the DRAM channels
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dmsn_env import RING_ID, build_of, finish, start
from dmsn_tb import simulator_errors
from figures import LATENCY_HIT, LATENCY_PACKETS, cold_signatures, miss_traffic, peak_in_window

PORT_PREFIXES = ("m_axi", "m_axi1")

FILL_RATE_RECORDS = 16384
FILL_RATE_LATENCY = 250
FILL_RATE_WARMUP = 3000
FILL_RATE_CYCLES = 20000
FILL_RATE_TARGET = {2: 0.4, 1: 0.2}
FILL_RATE_MARGIN = 1.4


# ============================================================================
# Port monitor
# ============================================================================

class ChannelPorts:
    """Read requests and last read beats at the AXI ports of every channel.

    Fills are kept per channel as (cycle, ID, address) at the request and
    (cycle, ID, address) at the last beat. Ring reads are kept apart.
    """

    def __init__(self, env):
        self.env = env
        self.channels = env.build.channels
        self.issued = [[] for _ in range(self.channels)]
        self.returned = [[] for _ in range(self.channels)]
        self.ring_reads = []
        self.open = [{} for _ in range(self.channels)]
        self.peak = [0] * self.channels
        self.line_peak = [{} for _ in range(self.channels)]
        self.violations = []
        self.task = cocotb.start_soon(self.run())

    def ports(self):
        dut = self.env.dut
        names = ("arvalid", "arready", "arid", "araddr", "rvalid", "rready", "rlast", "rid")
        return [{name: getattr(dut, f"{prefix}_{name}") for name in names}
                for prefix in PORT_PREFIXES[:self.channels]]

    async def run(self):
        env = self.env
        ports = self.ports()
        edge = RisingEdge(env.dut.clk)
        while True:
            await edge
            if not int(env.dut.rst_n.value):
                for table in self.open:
                    table.clear()
                continue
            for channel, port in enumerate(ports):
                if int(port["rvalid"].value) and int(port["rready"].value) and int(
                        port["rlast"].value):
                    rid = int(port["rid"].value)
                    if rid in self.open[channel]:
                        address = self.open[channel].pop(rid)
                        self.returned[channel].append((env.cycle, rid, address))
                if int(port["arvalid"].value) and int(port["arready"].value):
                    self.request(channel, int(port["arid"].value), int(port["araddr"].value))

    def request(self, channel, arid, address):
        cycle = self.env.cycle
        if arid == RING_ID and channel == 0:
            self.ring_reads.append(cycle)
            return
        table = self.open[channel]
        if arid in table:
            self.violations.append(f"cycle {cycle}: channel {channel} ID {arid} reused before "
                                   f"its last beat")
        table[arid] = address
        self.issued[channel].append((cycle, arid, address))
        self.peak[channel] = max(self.peak[channel], len(table))
        sharing = sum(1 for line in table.values() if line == address)
        lines = self.line_peak[channel]
        lines[address] = max(lines.get(address, 0), sharing)

    def stop(self):
        self.task.cancel()

    def record_of(self, channel, address):
        return self.env.table.record_of(channel, address)

    def fills_of(self, record):
        """Request cycles of every fill of a record."""
        channel, address = self.env.table.record_address(record)
        return [cycle for cycle, _, line in self.issued[channel] if line == address]

    def returns_of(self, record):
        channel, address = self.env.table.record_address(record)
        return [cycle for cycle, _, line in self.returned[channel] if line == address]

    def fills_between(self, channel, first, last):
        return sum(1 for cycle, _, _ in self.issued[channel] if first <= cycle < last)

    def doubled(self):
        """Lines read by two fills of one channel at once."""
        return [(channel, hex(address), count) for channel in range(self.channels)
                for address, count in self.line_peak[channel].items() if count > 1]

    def check(self):
        if self.violations:
            raise AssertionError(f"{len(self.violations)} ID faults at the ports, first: "
                                 f"{self.violations[0]}")


def check_assertions(first, what):
    failures = simulator_errors() - first
    if failures:
        raise AssertionError(f"{what}: {failures} assertion failures in the simulator log")


# ============================================================================
# Fill rate
# ============================================================================

def spread_signatures(build, rng, count, channel=None):
    """Cold signatures on records 0 to count-1, or on every record of one channel."""
    signatures = cold_signatures(build, rng, count)
    if channel is not None and build.channels == 2:
        for index, signature in enumerate(signatures):
            signature.record = 2 * index + channel
    return signatures


def match_packets(env, rng, signatures, matches):
    """Packets of 4 to 12 true matches drawn evenly, apart by one byte."""
    sent = 0
    while sent < matches:
        chosen = [rng.choice(signatures) for _ in range(rng.randint(4, 12))]
        env.send(env.traffic.beats(b"." + b".".join(s.data for s in chosen) + b"."))
        sent += len(chosen)
    return sent


async def fill_rate(dut, channel=None):
    """Records filled per cycle with lookups spread over far more records than the cache holds.

    With channel given, every record lives in that channel.
    """
    wall = time.time()
    first_error = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + 41)
    build = build_of(dut)
    used = 1 if channel is not None else build.channels
    target = FILL_RATE_TARGET[used]
    signatures = spread_signatures(build, rng, FILL_RATE_RECORDS, channel)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0,
                      latency=FILL_RATE_LATENCY, watchdog_cycles=1000000)
    load = time.time() - wall
    env.saturate = True

    # Enough matches to keep the input busy past the window at the ideal rate
    ideal = used * build.fills / FILL_RATE_LATENCY
    queued = match_packets(env, rng, signatures,
                           FILL_RATE_MARGIN * ideal * (FILL_RATE_WARMUP + FILL_RATE_CYCLES))
    await ClockCycles(dut.clk, FILL_RATE_WARMUP)

    names = ("CACHE_HITS", "CACHE_MISSES", "CANDIDATES")
    before = await env.counters(names)
    reads = [dram.reads for dram in env.drams]
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    breakdown = await env.breakdown(FILL_RATE_CYCLES)
    reads = [dram.reads - count for dram, count in zip(env.drams, reads)]
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    after = await env.counters(names)
    steps = {name: after[name] - before[name] for name in names}
    figure = sum(reads) / FILL_RATE_CYCLES

    env.queue.clear()
    await finish(env)
    lookups = sum(slot.expected.lookups for slot in env.done)
    pushes = [round(mean * FILL_RATE_CYCLES) for mean in breakdown["park_pushes"]]
    print(f"FILL_RATE build={build.name} channels_used={used} records={len(signatures)} "
          f"dram=fixed {FILL_RATE_LATENCY} filled_per_cycle={figure:.4f} target={target} "
          f"reads={reads} cycles={FILL_RATE_CYCLES} ideal={ideal:.3f} "
          f"wall={time.time() - wall:.0f}s load={load:.0f}s")
    print(f"FILL_RATE_BREAKDOWN build={build.name} channels_used={used} "
          f"busy_entries={breakdown['busy_entries']:.1f}/{build.tracker_entries} "
          f"(peak {breakdown['busy_entries_peak']}) "
          f"fills_in_flight={[round(v, 1) for v in breakdown['fills_in_flight']]} "
          f"(peak {breakdown['fills_in_flight_peak']}, {build.fills} a channel) "
          f"parked={[round(v, 2) for v in breakdown['parked']]} "
          f"(peak {breakdown['parked_peak']}) park_pushes={pushes} "
          f"hits={steps['CACHE_HITS']} misses={steps['CACHE_MISSES']} "
          f"candidates={steps['CANDIDATES']} input_valid={valid} accepted={accepted} "
          f"matches_queued={queued} packets={len(env.done)} model_lookups={lookups}")
    check_assertions(first_error, "fill rate")
    if valid < FILL_RATE_CYCLES - 10:
        raise AssertionError(f"input valid in only {valid} of {FILL_RATE_CYCLES} cycles")
    if channel is not None and any(reads[c] for c in range(build.channels) if c != channel):
        raise AssertionError(f"reads {reads} outside channel {channel}")
    if figure < target:
        raise AssertionError(f"{figure:.4f} records filled per cycle, below {target}")
    return figure


# ============================================================================
# Latency with misses
# ============================================================================

def record_channel(env, slot):
    records = {match.record for match in slot.expected.matches}
    channels = {env.build.channel_of(record) for record in records}
    return channels.pop() if len(channels) == 1 else None


async def latency_miss(dut, latencies):
    """Latency with misses, each channel at its own fixed DRAM latency.

    The workload is the one of the earlier releases' figure: runs of
    one-beat packets, each run followed by a packet with one cold match.
    """
    wall = time.time()
    first_error = simulator_errors()
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    build = build_of(dut)
    latencies = tuple(latencies[:build.channels])
    signatures = cold_signatures(build, rng, LATENCY_PACKETS // 4 + build.channels)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0,
                      latency=latencies[0])
    for dram, latency in zip(env.drams, latencies):
        dram.latency = latency
    env.saturate = True

    # One packet alone per channel gives the latency without queueing
    isolated = []
    for signature in signatures[:build.channels]:
        env.send(env.traffic.beats(signature.data))
        await finish(env, counters=False)
        isolated.append(env.latencies()[-1])

    before = await env.counters(("CACHE_MISSES", "RECORDS_FETCHED"))
    first = len(env.done)
    ports = ChannelPorts(env)
    valid_start = env.valid_cycles
    cold = signatures[build.channels:]
    miss_traffic(env, rng, cold)
    await finish(env)
    ports.stop()
    ports.check()
    after = await env.counters(("CACHE_MISSES", "RECORDS_FETCHED"))

    slots = env.done[first:]
    measured = env.latencies()[first:]
    worst = max(measured)
    bound = LATENCY_HIT + 2 * max(latencies)
    by_channel = [[] for _ in range(build.channels)]
    for slot, value in zip(slots, measured):
        channel = record_channel(env, slot)
        if channel is not None:
            by_channel[channel].append(value)
    peaks = [peak_in_window([cycle for cycle, _, _ in ports.issued[channel]], latency)
             for channel, latency in enumerate(latencies)]
    span = slots[-1].last_cycle - slots[0].first_cycle + 1
    valid = env.valid_cycles - valid_start
    lookups = sum(slot.expected.lookups for slot in slots)
    print(f"LATENCY_MISS build={build.name} dram={'/'.join(map(str, latencies))} "
          f"max={worst} mean={sum(measured) / len(measured):.1f} min={min(measured)} "
          f"over={sum(v > bound for v in measured)} bound={bound} "
          f"isolated={isolated} packets={len(measured)} "
          f"fetched={after['RECORDS_FETCHED'] - before['RECORDS_FETCHED']} "
          f"misses={after['CACHE_MISSES'] - before['CACHE_MISSES']} "
          f"wall={time.time() - wall:.0f}s")
    print(f"LATENCY_MISS_BREAKDOWN build={build.name} "
          f"max_by_channel={[max(v) if v else None for v in by_channel]} "
          f"mean_by_channel={[round(sum(v) / len(v), 1) if v else None for v in by_channel]} "
          f"cold_by_channel={[len(v) for v in by_channel]} "
          f"fills={[len(v) for v in ports.issued]} peak_fills={peaks} per latency, "
          f"capacity={build.fills} a channel, input_cycles={span} input_valid={valid} "
          f"model_lookups={lookups}")
    check_assertions(first_error, "latency with misses")
    if valid < span:
        raise AssertionError(f"source valid in {valid} of {span} cycles")
    if lookups != len(cold):
        raise AssertionError(f"{lookups} record lookups in the model for {len(cold)} cold "
                             f"matches")
    if any(peak > build.fills for peak in peaks):
        raise AssertionError(f"fills per latency {peaks} beyond the {build.fills} of a "
                             f"channel that the figure applies to")
    if worst > bound:
        raise AssertionError(f"latency {worst} cycles above {bound}")
    return worst
