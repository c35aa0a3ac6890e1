# ============================================================================
# test_reassembly_switch.py : reassembly turned on around held segments
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_FIRST_MATCH, CTRL_REASSEMBLY, CTRL_SCAN,
                      CTRL_SCRUB, check_counters, offer_write, start, take_write)
from dmsn_reassembly import HOLD, REFUSE_JOIN, SCAN
from test_reassembly_limits import finish_write_by_hand, open_flows, quiet

FLOW = 200
EXPECTED = 40
HOLD_LIMIT = 1000
LEAD = 10
SETTLE = 40
SEQ_MASK = 0xFFFFFFFF

# Byte offsets in the flow, primed up to EXPECTED
FIRST = (48, 56)
SECOND = {"append": (56, 64), "apart": (64, 72)}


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
                self.beats.append((edge, (int(dut.s_axis_tuser.value) >> 16) & SEQ_MASK))
            if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
                self.address.append(edge)
            if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
                self.data.append(edge)

    def written(self):
        if len(self.address) != 1 or len(self.data) != 1:
            raise AssertionError(f"write handshakes at edges {self.address} (address) and "
                                 f"{self.data} (data), expected one each")
        return max(self.address[0], self.data[0])

    def accepted(self, seq):
        """Index and edge of the one beat taken with a sequence number."""
        found = [(index, edge) for index, (edge, value) in enumerate(self.beats) if value == seq]
        if len(found) != 1:
            raise AssertionError(f"sequence 0x{seq:08x} taken {len(found)} times")
        return found[0]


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


def check_placement(ports, flow, planned, offset, second):
    written = ports.written()
    if written != planned:
        raise AssertionError(f"CTRL write taken at edge {written}, planned {planned}")
    index, first = ports.accepted(flow.seq(FIRST[0]))
    later_index, later = ports.accepted(flow.seq(SECOND[second][0]))
    if first != written + offset:
        raise AssertionError(f"first segment taken at W{first - written:+d}, planned "
                             f"W{offset:+d}")
    if later_index != index + 1:
        raise AssertionError("second segment not the next beat taken after the first")
    waiting = sorted(edge for edge in ports.idle if first < edge <= later)
    if waiting:
        raise AssertionError(f"input not valid at W{waiting[0] - written:+d}, between the "
                             f"segments")
    return written, first, later


def fill_of(second, held):
    """Bytes of the hole in front of the held segments, or the next bytes when none is held."""
    if held:
        return EXPECTED, FIRST[0]
    if second == "apart":
        return SECOND["append"]
    return SECOND["apart"]


def check_fates(flow, second, held):
    """The model's classes must be those the placement was built for."""
    if held:
        want = (HOLD, HOLD if second == "append" else REFUSE_JOIN)
    else:
        want = (SCAN, SCAN if second == "append" else HOLD)
    seen = (flow.slot(*FIRST).segment.fate, flow.slot(*SECOND[second]).segment.fate)
    if seen != want:
        raise AssertionError(f"model classed the segments {seen}, the stimulus was built for "
                             f"{want}")


@cocotb.test()
@cocotb.parametrize(offset=list(range(-3, 3)), second=list(SECOND))
async def on_around_segments(dut, offset, second):
    """CTRL.REASSEMBLY set while two one-beat segments of a flow arrive ahead of its sequence.

    The flow must take at most one hole entry, and its reports and counters
    after the fill must follow the model.
    """
    rng = random.Random(cocotb.RANDOM_SEED)
    env = await start(dut, hold_limit=HOLD_LIMIT, input_pause=0.0, output_pause=0.0)
    env.saturate = True
    ports = Ports(env)

    # Context primed with reassembly off
    (flow,) = open_flows(env, rng, (FLOW,), 200, prime=EXPECTED)
    await env.drain()
    await ClockCycles(dut.clk, 20)

    # Write at W, segments from W + offset
    await FallingEdge(dut.clk)
    planned = env.cycle + LEAD
    writing = cocotb.start_soon(write_at(env, planned, CTRL, ctrl_with_reassembly(env)))

    # The block classes a segment whose first beat is taken at W - 1 with
    # reassembly on, so the model is switched on ahead of that edge.
    steps = sorted([(planned - 2, "model"), (planned + offset - 2, "send")])
    for edge, step in steps:
        await falling_after(env, edge)
        if step == "model":
            env.make_slots(env.reassembly.configure(True, cycle=env.cycle))
        else:
            flow.send(*FIRST)
            flow.send(*SECOND[second])
    await writing
    await quiet(env, SETTLE)
    written, first, later = check_placement(ports, flow, planned, offset, second)

    # One hole entry at most
    seen = await env.reassembly_status()
    want = env.reassembly.status()
    dut._log.info(f"offset {offset} {second}: first segment at W{first - written:+d}, second "
                  f"at W{later - written:+d}, REASSEMBLY_STATUS {seen}, model {want}")
    if seen["entries"] > 1:
        env.fail(f"REASSEMBLY_STATUS shows {seen['entries']} hole entries for one flow")
    if {name: seen[name] for name in want} != want:
        env.fail(f"REASSEMBLY_STATUS 0x{seen['value']:08x} after both segments: {seen}, "
                 f"expected {want}")

    # Fill, reports and counters
    held = first >= written - 1
    flow.send(*fill_of(second, held))
    await env.wait_released(limit=HOLD_LIMIT + 4 * env.build.hole_entries + 2000)
    if env.packets_checked != env.packets_sent:
        env.fail(f"{env.packets_checked} reports for {env.packets_sent} packets")
    values = await env.counters()
    await check_counters(env, values)
    check_fates(flow, second, held)
