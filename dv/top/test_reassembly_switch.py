# ============================================================================
# test_reassembly_switch.py : reassembly turned on around held segments
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_FIRST_MATCH, CTRL_REASSEMBLY, CTRL_SCAN,
                      CTRL_SCRUB, check_counters, offer_write, start, take_write)
from dmsn_reassembly import HOLD, REFUSE_JOIN, SCAN
from test_reassembly_limits import (SIGNATURES, filler, finish_write_by_hand, open_flows,
                                    quiet)

FLOW = 200
SIDE_FLOW = 300
EXPECTED = 40
FIRST_START = 48
TEXT = 256
HOLD_LIMIT = 1000
LEAD = 10
SETTLE = 40
SEQ_MASK = 0xFFFFFFFF

# Input and output pressure
PRESSURE_ROUNDS = 12
PRESSURE_LEAD = 48
SIDE_PACKETS = 24
FIRST_RECOVERY = 12
LONGEST_RECOVERY = 24
EXTRA_PAUSE = 6

PLACEMENTS = ("append", "apart")


class Layout:
    """Byte offsets of the first segment and of the second one in each placement.

    The flow is primed up to EXPECTED, so the first segment starts ahead of
    its sequence. The second one either follows it directly or leaves a gap
    of its own length.
    """

    def __init__(self, first_length, second_length):
        self.first = (FIRST_START, FIRST_START + first_length)
        append = (self.first[1], self.first[1] + second_length)
        self.second = {"append": append, "apart": (append[1], append[1] + second_length)}
        self.step = second_length

    def fill(self, second, held, later_on):
        """Bytes of the hole in front of the held segments, or the next bytes when none is held."""
        if held:
            return EXPECTED, self.first[0]
        if second == "apart" and later_on:
            return self.second["append"]
        end = self.second[second][1]
        return end, end + self.step


ONE_BEAT = Layout(8, 8)


class Ports:
    """Input beats and register write handshakes, by the rising edge that takes them."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        self.idle = set()
        self.address = []
        self.data = []
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            edge = self.env.cycle + 1
            if not int(dut.s_axis_tvalid.value):
                self.idle.add(edge)
            elif int(dut.s_axis_tready.value):
                user = int(dut.s_axis_tuser.value)
                self.beats.append((edge, user & 0xFFFF, (user >> 16) & SEQ_MASK,
                                   bool(int(dut.s_axis_tlast.value))))
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.address.append(edge)
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                self.data.append(edge)

    def restart(self):
        """Forget the register writes seen so far."""
        self.address.clear()
        self.data.clear()

    def written(self):
        if len(self.address) != 1 or len(self.data) != 1:
            raise AssertionError(f"write handshakes at edges {self.address} (address) and "
                                 f"{self.data} (data), expected one each")
        return max(self.address[0], self.data[0])

    def segment(self, flow, seq):
        """Index and edge of the first and of the last beat of the one segment with a sequence."""
        found = [(index, edge, last)
                 for index, (edge, number, value, last) in enumerate(self.beats)
                 if number == flow and value == seq]
        ends = [index for index, (_, _, last) in enumerate(found) if last]
        if len(ends) != 1 or ends[0] != len(found) - 1:
            raise AssertionError(f"flow {flow} sequence 0x{seq:08x} taken as {len(ends)} "
                                 f"segments")
        return found[0][:2], found[-1][:2]


def ctrl_with_reassembly(env):
    value = CTRL_REASSEMBLY
    value |= CTRL_SCAN if env.ctrl_scan else 0
    value |= CTRL_ENGINE if env.ctrl_engine else 0
    value |= CTRL_SCRUB if env.ctrl_scrub else 0
    value |= CTRL_FIRST_MATCH if env.first_match else 0
    return value


async def falling_after(env, edge):
    """Wait for the falling edge that follows a rising edge."""
    while env.cycle < edge:
        await FallingEdge(env.dut.clk)
    if env.cycle != edge:
        raise AssertionError(f"edge {edge} passed before its step, now at {env.cycle}")


async def write_at(env, edge, address, value):
    """Offer a write by hand so that it can be taken at the given edge."""
    await falling_after(env, edge - 1)
    offer_write(env.dut, address, value)
    await take_write(env.dut)
    await finish_write_by_hand(env)


async def switch_on(env, planned, steps):
    """Write CTRL.REASSEMBLY at edge planned and run the other steps at their edges.

    A write that sets REASSEMBLY applies to segments whose first beat is
    taken two or more cycles after the write, so the model is switched on
    ahead of edge planned + 2. Steps of one edge run in the order given.
    """
    writing = cocotb.start_soon(write_at(env, planned, CTRL, ctrl_with_reassembly(env)))

    def model():
        env.make_slots(env.reassembly.configure(True, cycle=env.cycle))

    for edge, step in sorted([(planned + 1, model)] + steps, key=lambda item: item[0]):
        await falling_after(env, edge)
        step()
    await writing


def check_placement(ports, flow, layout, second, planned, offset=None):
    written = ports.written()
    if written != planned:
        raise AssertionError(f"CTRL write taken at edge {written}, planned {planned}")
    (index, first), (last_index, last) = ports.segment(flow.number, flow.seq(layout.first[0]))
    (later_index, later), _ = ports.segment(flow.number, flow.seq(layout.second[second][0]))
    if offset is not None and first != written + offset:
        raise AssertionError(f"first segment taken at W{first - written:+d}, planned "
                             f"W{offset:+d}")
    if later_index != last_index + 1:
        raise AssertionError("second segment not the next beat taken after the first")
    waiting = sorted(edge for edge in ports.idle if first < edge <= later)
    if waiting:
        raise AssertionError(f"input not valid at W{waiting[0] - written:+d}, between the "
                             f"segments")
    return written, first, last, later


def check_fates(flow, layout, second, held, later_on):
    """The model's classes must be those the placement calls for."""
    if held:
        want = (HOLD, HOLD if second == "append" else REFUSE_JOIN)
    elif later_on:
        want = (SCAN, SCAN if second == "append" else HOLD)
    else:
        want = (SCAN, SCAN)
    seen = (flow.slot(*layout.first).segment.fate,
            flow.slot(*layout.second[second]).segment.fate)
    if seen != want:
        raise AssertionError(f"model classed the segments {seen}, the placement calls for "
                             f"{want}")


async def check_after_switch(env, ports, flow, layout, second, planned, offset=None):
    """Hole entries once both segments are decided, then reports and counters after the fill.

    The flow must take at most one hole entry, and everything must follow
    the model, which classes each segment by the edge that took its first
    beat.
    """
    await quiet(env, SETTLE)
    written, first, last, later = check_placement(ports, flow, layout, second, planned,
                                                  offset)

    # One hole entry at most
    seen = await env.reassembly_status()
    want = env.reassembly.status()
    env.dut._log.info(f"{second}: first segment at W{first - written:+d}..W{last - written:+d}, "
                      f"second at W{later - written:+d}, REASSEMBLY_STATUS {seen}, "
                      f"model {want}")
    if seen["entries"] > 1:
        env.fail(f"REASSEMBLY_STATUS shows {seen['entries']} hole entries for one flow")
    if {name: seen[name] for name in want} != want:
        env.fail(f"REASSEMBLY_STATUS 0x{seen['value']:08x} after both segments: {seen}, "
                 f"expected {want}")

    # Fill, reports and counters
    held = first >= written + 2
    later_on = later >= written + 2
    flow.send(*layout.fill(second, held, later_on))
    await env.wait_released(limit=HOLD_LIMIT + 4 * env.build.hole_entries + 2000)
    if env.packets_checked != env.packets_sent:
        env.fail(f"{env.packets_checked} reports for {env.packets_sent} packets")
    values = await env.counters()
    await check_counters(env, values)
    check_fates(flow, layout, second, held, later_on)
    return written, first


async def started(dut, signatures=()):
    """Environment with reassembly off, HOLD_LIMIT set and the input ports watched."""
    env = await start(dut, signatures, hold_limit=HOLD_LIMIT, input_pause=0.0,
                      output_pause=0.0)
    env.saturate = True
    return env, Ports(env)


async def primed(env, rng, layout, signatures=False, number=FLOW):
    """The flow's context primed up to EXPECTED, with the ports quiet after it.

    With signatures, one straddles the start of the first segment and one
    its end, so the reports show which bytes were carried.
    """
    placed = ()
    if signatures:
        placed = ((layout.first[0], SIGNATURES[3].data), (layout.first[1], SIGNATURES[1].data))
    (flow,) = open_flows(env, rng, (number,), TEXT, placed, prime=EXPECTED)
    await env.drain()
    await ClockCycles(env.dut.clk, 20)
    return flow


@cocotb.test()
@cocotb.parametrize(offset=list(range(-3, 4)), second=list(PLACEMENTS))
async def on_around_segments(dut, offset, second):
    """CTRL.REASSEMBLY set while two one-beat segments of a flow arrive ahead of its sequence."""
    rng = random.Random(cocotb.RANDOM_SEED)
    env, ports = await started(dut)
    flow = await primed(env, rng, ONE_BEAT)

    await FallingEdge(dut.clk)
    planned = env.cycle + LEAD

    def send():
        flow.send(*ONE_BEAT.first)
        flow.send(*ONE_BEAT.second[second])

    await switch_on(env, planned, [(planned + offset - 2, send)])
    await check_after_switch(env, ports, flow, ONE_BEAT, second, planned, offset)


@cocotb.test()
@cocotb.parametrize(offset=list(range(-2, 4)), second=list(PLACEMENTS))
async def on_multi_beat(dut, offset, second):
    """CTRL.REASSEMBLY set while a two-beat segment and a one-beat one arrive ahead of sequence.

    The first beat of the longer segment falls from W-2 to W+3, so its last
    beat falls before, at or after W+2.
    """
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    env, ports = await started(dut, SIGNATURES)
    layout = Layout(2 * env.build.beat_bytes, env.build.beat_bytes)
    flow = await primed(env, rng, layout, signatures=True)

    await FallingEdge(dut.clk)
    planned = env.cycle + LEAD

    def send():
        flow.send(*layout.first)
        flow.send(*layout.second[second])

    await switch_on(env, planned, [(planned + offset - 2, send)])
    await check_after_switch(env, ports, flow, layout, second, planned, offset)


@cocotb.test()
@cocotb.parametrize(second=list(PLACEMENTS))
async def on_under_pressure(dut, second):
    """CTRL.REASSEMBLY set around two one-beat segments, with the output stalled at random.

    In each round, packets of another flow keep the input busy until a stop
    edge, and the segments are offered after a pause behind it, to be taken
    at a random target edge from W-1 to W+3. The rate match may keep them
    waiting after the stop. In half of the rounds the pause is at least the
    wait seen before, so the segments are taken at the target. In the others
    the stop is placed ahead of the target by that wait and the segments are
    offered earlier, so they wait at the port. The model classes the
    segments by the edges that took them.
    """
    rng = random.Random(f"{cocotb.RANDOM_SEED} pressure {second}")
    env, ports = await started(dut, SIGNATURES)
    recovery = FIRST_RECOVERY
    for round_number in range(PRESSURE_ROUNDS):
        if round_number:
            await env.set_reassembly(False)
        env.saturate = True
        env.output_pause = 0.0
        ports.restart()
        flow = await primed(env, rng, ONE_BEAT, signatures=True, number=FLOW + round_number)

        # Other flow's packets with random input pauses, output stalled at random
        await FallingEdge(dut.clk)
        env.saturate = False
        env.input_pause = rng.uniform(0.1, 0.5)
        env.output_pause = rng.uniform(0.3, 0.8)
        for _ in range(SIDE_PACKETS):
            env.send_segment(SIDE_FLOW + round_number,
                             filler(rng, rng.randint(1, 2 * env.build.beat_bytes)))
        planned = env.cycle + PRESSURE_LEAD
        target = rng.randint(-1, 3)
        if rng.random() < 0.5:
            stopped = target - recovery
            offered = stopped + rng.randint(0, recovery)
        else:
            stopped = target - recovery - rng.randint(0, EXTRA_PAUSE)
            offered = target

        def stop():
            env.paused = True

        # The other flow's packets not yet offered are dropped from the queue
        def send():
            env.queue.clear()
            flow.send(*ONE_BEAT.first)
            flow.send(*ONE_BEAT.second[second])
            env.saturate = True
            env.paused = False

        steps = [(planned + stopped - 2, stop), (planned + offered - 2, send)]
        await switch_on(env, planned, steps)
        written, first = await check_after_switch(env, ports, flow, ONE_BEAT, second, planned)
        taken = first - written
        dut._log.info(f"round {round_number}: input pause {env.input_pause:.2f}, output pause "
                      f"{env.output_pause:.2f}, other flow stopped at W{stopped:+d}, first "
                      f"segment offered at W{offered:+d} for W{target:+d} and taken at "
                      f"W{taken:+d}")

        # The wait after the stop is exactly known when the segments waited,
        # and bounded from above when they did not
        if taken > offered:
            recovery = min(taken - stopped, LONGEST_RECOVERY)
        else:
            recovery = min(recovery, offered - stopped)
