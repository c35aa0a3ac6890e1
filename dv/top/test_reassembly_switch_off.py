# ============================================================================
# test_reassembly_switch_off.py : reassembly turned off around held segments
# ============================================================================

import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_FIRST_MATCH, CTRL_SCAN, CTRL_SCRUB, Env, Slot,
                      build_of, offer_write, take_write, watchdog)
from dmsn_model import Model
from dmsn_tables import Signature
from test_reassembly_limits import Flow, stream_text
from test_reassembly_switch import Ports, ctrl_with_reassembly, falling_after, write_at

FLOW = 300
EXPECTED = 40
TEXT_BYTES = 160
HOLD_LIMIT = 1_000_000
LEAD = 10
SETTLE = 40
REPORT_LIMIT = 3000
RESPONSE_LIMIT = 100
SEQ_MASK = 0xFFFFFFFF
HELD_BIT = 12

SEAM = Signature(61, b"<seam>")
ACROSS = Signature(62, b"three-pieces!")

COUNTER_NAMES = ("PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "MATCHES",
                 "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS", "OVERSIZE_PACKETS",
                 "PROTOCOL_FAULTS", "INPUT_STALLS", "HELD_SEGMENTS", "RELEASED_SEGMENTS",
                 "FLUSHED_SEGMENTS", "REFUSED_HOLDS")

# Side of the write on which a segment is classed, by its first beat
ON = "on"
OFF = "off"
EITHER = "either"

FORMS = ("append", "fill", "new_entry")
HELD_FORMS = ("append", "new_entry")


# ============================================================================
# Segments and packets
# ============================================================================

@dataclasses.dataclass
class Piece:
    name: str
    beats: list
    edges: list = dataclasses.field(default_factory=list)

    @property
    def first(self):
        return self.edges[0] if self.edges else None

    @property
    def last(self):
        return self.edges[-1] if self.edges else None


def layout(form, length):
    """Byte spans of the segments, and the signatures written across their seams.

    A signature that runs from one segment through a short one into the next
    is found only when the three leave in sequence with their carried bytes.
    """
    gap = EXPECTED + 8
    if form == "append":
        spans = {"H": (gap, gap + 8), "A": (gap + 8, gap + 8 + length)}
        if length == 8:
            placed = [(gap + 12, ACROSS.data)]
        else:
            placed = [(gap + 8, SEAM.data), (gap + 8 + length, SEAM.data)]
    elif form == "fill":
        spans = {"A": (EXPECTED, EXPECTED + length), "H": (EXPECTED + length, gap + length)}
        placed = [(EXPECTED, SEAM.data), (gap + length - 4, ACROSS.data)]
    else:
        spans = {"A": (gap, gap + length)}
        placed = [(gap + length, SEAM.data)]
    end = max(span[1] for span in spans.values())
    return {"prime": (0, EXPECTED), **spans, "B": (end, end + 8)}, placed


class Recorder(Env):
    """Drives queued segments and keeps every packet that leaves, checked afterwards.

    The class of a segment taken around the write is free within the span
    that the specification allows, so packets are checked once the order in
    which they left is known.
    """

    def __init__(self, dut, **options):
        super().__init__(dut, seed=cocotb.RANDOM_SEED, **options)
        self.named = {}
        self.pieces = {}
        self.left = []

    def add(self, piece):
        self.pieces[piece.beats[0].seq] = piece
        self.send(piece.beats)

    def input_accepted(self):
        beat = self.current[self.beat_index]
        self.pieces[beat.seq].edges.append(self.cycle)
        if self.beat_index == 0:
            self.packets_sent += 1
        self.beat_index += 1
        self.in_valid = False
        if beat.last:
            self.current = None

    def output_beat(self, data, keep, last, user):
        self.output_beats.append((data, keep, last, user, self.cycle))
        if last:
            self.left.append(self.output_beats)
            self.output_beats = []

    def piece_of(self, beats):
        user = beats[0][3]
        return self.pieces.get((user >> 16) & SEQ_MASK) if user & 0xFFFF == FLOW else None


async def open_recorder(dut, signatures):
    env = Recorder(dut, input_pause=0.0, output_pause=0.0)
    env.saturate = True
    cocotb.start_soon(watchdog(dut, 100000))
    await env.reset()
    await env.configure()
    await env.set_reassembly(True, limit=HOLD_LIMIT)
    for signature in signatures:
        env.table.add(signature)
    await env.backdoor()
    return env


def ctrl_without_reassembly(env):
    value = CTRL_SCAN if env.ctrl_scan else 0
    value |= CTRL_ENGINE if env.ctrl_engine else 0
    value |= CTRL_SCRUB if env.ctrl_scrub else 0
    value |= CTRL_FIRST_MATCH if env.first_match else 0
    return value


async def reports_in(env, count, limit=REPORT_LIMIT):
    start = env.cycle
    while len(env.left) < count or env.queue or env.current is not None:
        if env.cycle - start > limit:
            env.fail(f"{len(env.left)} of {count} packets reported after {limit} cycles")
            return
        await ClockCycles(env.dut.clk, 8)
    await ClockCycles(env.dut.clk, SETTLE)


async def responses(env, log):
    """Write responses by the edge that took them, with their codes."""
    dut = env.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            log.append((env.cycle + 1, int(dut.s_axil_bresp.value)))


async def clear_and_set(env, edge, gap, answers):
    """CTRL writes that clear REASSEMBLY at an edge and set it again gap edges later.

    Both are driven by hand and s_axil_bready stays high, because the
    register master adds cycles of its own between writes. The first
    response can still be up when the second write is taken, so both are
    counted before the master's response queue is emptied.
    """
    dut = env.dut
    await falling_after(env, edge - 1)
    offer_write(dut, CTRL, ctrl_without_reassembly(env))
    await take_write(dut)
    await falling_after(env, edge + gap - 1)
    offer_write(dut, CTRL, ctrl_with_reassembly(env))
    await take_write(dut)
    for _ in range(RESPONSE_LIMIT):
        if len(answers) >= 2:
            break
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    env.axil.write_if.b_channel.clear()


async def poll_status(env, log, running):
    while running():
        status = await env.reassembly_status()
        log.append((env.cycle, status))


# ============================================================================
# Outcomes allowed by the class of each segment
# ============================================================================

def side(edge, written):
    if edge <= written - 3:
        return ON
    if edge >= written + 2:
        return OFF
    return EITHER


def allowed_orders(form, sides):
    """Orders of the flow's segments on the output after the primed bytes.

    A that fills the hole goes ahead of H when it is classed with reassembly
    on and scanned before the flush, and behind H otherwise. Every other
    form keeps the sequence.
    """
    if form == "new_entry":
        return [["A", "B"]]
    if form == "append":
        return [["H", "A", "B"]]
    orders = {ON: [["A", "H", "B"]], OFF: [["H", "A", "B"]]}
    return orders.get(sides["A"], [["A", "H", "B"], ["H", "A", "B"]])


def allowed_held(form, name, sides, order, held):
    """Held flags a segment may carry, given those of the segments ahead of it."""
    if name == "prime":
        return {False}
    if name == "H":
        return {True}
    if form == "fill" and name == "A":
        ahead = "H" in order and order.index("A") < order.index("H")
        return {False} if ahead else {True, False}
    if form == "new_entry":
        if name == "A" and sides[name] == OFF:
            return {False}
        if name == "B" and not held.get("A"):
            return {False}
    return {True} if sides[name] == ON else {True, False}


def allowed_after_set(form, name, sides, order, held):
    """As allowed_held, with B taken once reassembly is on again and the flow holds nothing."""
    if name == "B":
        return {False}
    return allowed_held(form, name, sides, order, held)


def held_span(form, name, sides, held):
    """Contribution of one segment to HELD_SEGMENTS, low and high."""
    if name == "H" or (held and form == "new_entry" and name == "A"):
        return 1, 1
    if not held or sides[name] == OFF or (form == "fill" and name == "A"):
        return 0, 0
    if sides[name] == ON and form != "fill":
        return 1, 1
    return 0, 1


# ============================================================================
# Checks
# ============================================================================

def check_placement(env, ports, pieces, planned, offset):
    written = ports.written()
    first, later = pieces["A"], pieces["B"]
    if written != planned:
        raise AssertionError(f"CTRL write taken at edge {written}, planned {planned}")
    if first.first is None or later.first is None:
        raise AssertionError(f"A taken at edges {first.edges}, B at {later.edges}")
    # From W + 2 on, A may wait behind the flush, which keeps the input low at a
    # packet boundary
    offered = written + offset
    waiting = sorted(edge for edge in ports.idle if offered <= edge <= first.first)
    late = first.first != offered and offset < 2
    if first.first < offered or waiting or late:
        raise AssertionError(f"A taken at W{first.first - written:+d}, offered from "
                             f"W{offset:+d}")
    if first.edges != list(range(first.first, first.first + len(first.beats))):
        raise AssertionError(f"beats of A taken at edges {first.edges}, not back to back")
    waiting = sorted(edge for edge in ports.idle if first.first < edge <= later.first)
    if waiting:
        raise AssertionError(f"input not valid at W{waiting[0] - written:+d}, between A and B")
    return written


def check_packets(env, form, sides, allowed_flags=allowed_held):
    """Every packet once, in an allowed order, each as the model gives it for that order."""
    names = {id(piece): name for name, piece in env.named.items()}
    seen = []
    for beats in env.left:
        piece = env.piece_of(beats)
        if piece is None:
            env.fail(f"report with tuser 0x{beats[0][3]:x} belongs to no segment sent")
            continue
        seen.append((names[id(piece)], beats))
    order = [name for name, _ in seen]
    for name in env.named:
        if order.count(name) != 1:
            env.fail(f"{name} reported {order.count(name)} times")
    if order[:1] != ["prime"] or order[1:] not in allowed_orders(form, sides):
        env.fail(f"segments left in the order {order}, allowed "
                 f"{[['prime'] + o for o in allowed_orders(form, sides)]}")

    # The model is run in the order seen, so a wrong order also shows in the reports
    model = Model(env.build, env.table, env.model.chain_limit)
    held = {}
    for number, (name, beats) in enumerate(seen):
        header = next((data for data, _, _, user, _ in beats if (user >> 66) & 1), None)
        held[name] = None if header is None else bool((header >> HELD_BIT) & 1)
        allowed = allowed_flags(form, name, sides, order[1:], held)
        if held[name] not in allowed:
            env.fail(f"{name} taken at {sides[name]} side of the write: held flag "
                     f"{held[name]}, allowed {sorted(allowed)}")
        slot = Slot(number)
        slot.expected = model.enter(model.port(env.named[name].beats),
                                    held=held[name] if held[name] in allowed else min(allowed))
        env.check_packet(slot, beats)
        env.done.append(slot)
    return order, held


async def check_counters_span(env, form, sides, held):
    values = await env.counters(COUNTER_NAMES)
    done = env.done
    want = {
        "PACKETS_IN": len(env.named),
        "PACKETS_OUT": len(done),
        "BYTES_IN": sum(len(slot.expected.payload) for slot in done),
        "BYTES_OUT": sum(len(slot.expected.payload) for slot in done),
        "MATCHES": sum(slot.report["count"] for slot in done),
        "SEQUENCE_GAPS": sum(slot.expected.gap for slot in done),
        "RELEASED_SEGMENTS+FLUSHED_SEGMENTS": sum(bool(flag) for flag in held.values()),
    }
    for name in ("REPORT_OVERFLOWS", "SCAN_ERRORS", "OVERSIZE_PACKETS", "PROTOCOL_FAULTS",
                 "REFUSED_HOLDS"):
        want[name] = 0
    if form != "fill" or sides["A"] == OFF:
        want["RELEASED_SEGMENTS"] = 0
    values["RELEASED_SEGMENTS+FLUSHED_SEGMENTS"] = (values["RELEASED_SEGMENTS"]
                                                    + values["FLUSHED_SEGMENTS"])
    for name, value in want.items():
        if values[name] != value:
            env.fail(f"counter {name} {values[name]}, expected {value}")

    spans = [held_span(form, name, sides, held[name]) for name in held if name != "prime"]
    low, high = sum(s[0] for s in spans), sum(s[1] for s in spans)
    if not low <= values["HELD_SEGMENTS"] <= high:
        env.fail(f"counter HELD_SEGMENTS {values['HELD_SEGMENTS']}, expected {low} to {high}")
    stalls = env.valid_cycles - env.accepted_cycles
    if not stalls - 4 <= values["INPUT_STALLS"] <= stalls:
        env.fail(f"counter INPUT_STALLS {values['INPUT_STALLS']}, expected {stalls}")
    return values


def check_writes(ports, answers, planned, gap):
    """Edges that took the clearing and the setting write, by the rule of the register port.

    The second write is taken at the later of its own handshakes and the
    edge that took the first write's response.
    """
    pairs = list(zip(ports.address, ports.data))
    taken = [max(pair) for pair in pairs]
    if len(pairs) == 2 and len(answers) >= 1:
        taken[1] = max(taken[1], answers[0][0])
    if (len(ports.address), len(ports.data), len(answers)) != (2, 2, 2) or (
            taken != [planned, planned + gap]):
        raise AssertionError(f"address at {ports.address}, data at {ports.data}, responses at "
                             f"{[edge for edge, _ in answers]}: writes taken at "
                             f"{[f'W{edge - planned:+d}' for edge in taken]}, planned W and "
                             f"W+{gap}")
    if any(code for _, code in answers):
        raise AssertionError(f"CTRL writes answered {[code for _, code in answers]}")
    return planned, planned + gap


def check_polls(env, log, written):
    for cycle, status in log:
        if status["entries"] > 1 or status["descriptors"] > 3:
            env.fail(f"REASSEMBLY_STATUS 0x{status['value']:08x} read at W{cycle - written:+d}: "
                     f"{status['entries']} hole entries and {status['descriptors']} "
                     f"descriptors for one flow")


# ============================================================================
# Cases
# ============================================================================

async def primed(dut, form, length):
    """Flow primed up to EXPECTED, with H held where the form has it."""
    rng = random.Random(cocotb.RANDOM_SEED)
    env = await open_recorder(dut, (SEAM, ACROSS))
    ports = Ports(env)
    spans, placed = layout(form, length)
    flow = Flow(env, FLOW, stream_text(rng, TEXT_BYTES, placed), rng.getrandbits(32))
    env.named.update({name: Piece(name, flow.beats(start, end))
                      for name, (start, end) in spans.items()})

    env.add(env.named["prime"])
    await reports_in(env, 1)
    holding = int("H" in env.named)
    if holding:
        env.add(env.named["H"])
        await ClockCycles(dut.clk, SETTLE)
    status = await env.reassembly_status()
    if (status["entries"], status["descriptors"], status["lines"]) != (holding,) * 3:
        raise AssertionError(f"REASSEMBLY_STATUS 0x{status['value']:08x} before the write, "
                             f"{holding} segments held")
    return env, ports


async def off_around(dut, offset, form, length):
    """CTRL.REASSEMBLY cleared at edge W while segments A and B of a flow are taken around it."""
    env, ports = await primed(dut, form, length)

    # Write at W, A from W + offset and B offered right behind it
    await FallingEdge(dut.clk)
    planned = env.cycle + LEAD
    writing = cocotb.start_soon(write_at(env, planned, CTRL, ctrl_without_reassembly(env)))
    log = []
    running = True
    steps = sorted([(planned + offset - 2, "send"), (planned + 1, "poll")])
    for edge, step in steps:
        await falling_after(env, edge)
        if step == "send":
            env.add(env.named["A"])
            env.add(env.named["B"])
        else:
            polling = cocotb.start_soon(poll_status(env, log, lambda: running))
    await writing
    await reports_in(env, len(env.named))
    running = False
    await polling
    written = check_placement(env, ports, env.named, planned, offset)

    # Order, reports, counters and the buffer emptied
    sides = {name: side(piece.first, written) for name, piece in env.named.items()}
    order, held = check_packets(env, form, sides)
    values = await check_counters_span(env, form, sides, held)
    check_polls(env, log, written)
    final = await env.reassembly_status()
    if final["value"]:
        env.fail(f"REASSEMBLY_STATUS 0x{final['value']:08x} after every report")
    most = max((status["entries"] for _, status in log), default=0)
    reported = ", ".join(f"W{beats[-1][4] - written:+d}" for beats in env.left[1:])
    dut._log.info(
        f"{form} offset {offset}: A at W{env.named['A'].first - written:+d}.."
        f"W{env.named['A'].last - written:+d}, B at W{env.named['B'].first - written:+d}, "
        f"order {order[1:]} reported at {reported}, held "
        f"{[held[name] for name in order[1:]]}, counters MATCHES {values['MATCHES']} HELD "
        f"{values['HELD_SEGMENTS']} RELEASED {values['RELEASED_SEGMENTS']} FLUSHED "
        f"{values['FLUSHED_SEGMENTS']}, {len(log)} status reads with at most {most} entries")
    env.check()


@cocotb.test()
@cocotb.parametrize(offset=list(range(-3, 4)), form=list(FORMS))
async def off_around_segments(dut, offset, form):
    """Reassembly turned off while one-beat segments A and B of a flow arrive.

    A is appended behind the flow's held segment, fills the hole in front of
    it, or is ahead of a flow that holds nothing and would open a hole entry.
    """
    await off_around(dut, offset, form, 8)


@cocotb.test()
@cocotb.parametrize(offset=[0, 1, 2], form=list(FORMS))
async def off_around_two_beat_segment(dut, offset, form):
    """As above with a two-beat A, whose beats fall on both sides of W + 2 at offset 1."""
    await off_around(dut, offset, form, build_of(dut).beat_bytes + 8)


@cocotb.test()
@cocotb.parametrize(offset=list(range(-3, 2)), form=list(HELD_FORMS), gap=[2, 3])
async def off_then_on(dut, offset, form, gap):
    """Reassembly turned off at edge W and on again at W + gap while a held-class A arrives.

    A is ahead of a flow that holds nothing, or appended behind the flow's
    held segment. Whatever its class, nothing of the flow may stay held once
    reassembly is on again, and B sent then at the flow's expected sequence
    is scanned at once.
    """
    env, ports = await primed(dut, form, 8)

    # Clear at W, set at W + gap, A from W + offset
    await FallingEdge(dut.clk)
    planned = env.cycle + LEAD
    answers = []
    watching = cocotb.start_soon(responses(env, answers))
    writing = cocotb.start_soon(clear_and_set(env, planned, gap, answers))
    await falling_after(env, planned + offset - 2)
    env.add(env.named["A"])
    await writing
    watching.cancel()
    written, restored = check_writes(ports, answers, planned, gap)
    first = env.named["A"]
    if first.edges != [written + offset]:
        raise AssertionError(f"A taken at edges {first.edges}, planned W{offset:+d}")

    # Buffer empty, then B at the flow's expected sequence
    await falling_after(env, restored + SETTLE)
    status = await env.reassembly_status()
    if status["value"]:
        env.fail(f"REASSEMBLY_STATUS 0x{status['value']:08x} at W+{gap}{SETTLE:+d}: "
                 f"{status['entries']} hole entries and {status['descriptors']} descriptors "
                 f"with reassembly on again")
    env.add(env.named["B"])
    await reports_in(env, len(env.named))
    later = env.named["B"]
    if later.first is None or later.first < restored + SETTLE:
        raise AssertionError(f"B taken at edges {later.edges}, reassembly set at W+{gap}")

    # Order, reports, counters and the buffer emptied
    sides = {name: side(piece.first, written) for name, piece in env.named.items()}
    sides["B"] = ON
    order, held = check_packets(env, form, sides, allowed_after_set)
    values = await check_counters_span(env, form, sides, held)
    final = await env.reassembly_status()
    if final["value"]:
        env.fail(f"REASSEMBLY_STATUS 0x{final['value']:08x} after every report")
    reported = ", ".join(f"W{beats[-1][4] - written:+d}" for beats in env.left[1:])
    dut._log.info(
        f"{form} offset {offset} gap {gap}: A at W{first.first - written:+d}, B at "
        f"W{later.first - written:+d}, order {order[1:]} reported at {reported}, held "
        f"{[held[name] for name in order[1:]]}, REASSEMBLY_STATUS 0x{status['value']:08x} at "
        f"W+{gap}{SETTLE:+d}, counters MATCHES {values['MATCHES']} HELD "
        f"{values['HELD_SEGMENTS']} FLUSHED {values['FLUSHED_SEGMENTS']}")
    env.check()
