# ============================================================================
# test_reassembly_random.py : reordered random flows, small build
# ============================================================================

import collections
import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

import random_runs
from dmsn_env import finish, start
from dmsn_tables import plant_record_faults, suffix_chain

SEQ_MASK = 0xFFFFFFFF
HOLD_WINDOW = 4096
HOLD_LIMIT = 1 << 20
UNTRACKED_SHARE = 0.08
STICKY_SHARE = 0.3
QUIET_SHARE = 0.4
QUIET_BYTE = b"#"

# Segment lengths of the small build, and the line and beat corners of the large one
SMALL_LENGTHS = (1, 2, 7, 8, 9, 17, 40, 63, 64, 65, 100, 130, 300, 300, 600, 600)
LARGE_LENGTHS = (1, 31, 32, 33, 63, 64, 65, 95, 96, 97, 127, 128, 129, 300, 600)
LONG_LENGTHS = (1500, 2500, 3000)
LARGE_LONG_LENGTHS = (2500, 9216, 9217)


# ============================================================================
# Reordered flows
# ============================================================================

@dataclasses.dataclass
class Piece:
    flow: int
    seq: int
    data: bytes
    role: str
    groups: int = 0xFFFF
    follow: bool = False


@dataclasses.dataclass
class Planted:
    """A signature that starts in the hole and ends in the first held segment."""
    flow: int
    seq: int
    length: int
    sig_id: int
    end: int


class FlowStream:
    def __init__(self, flow, base):
        self.flow = flow
        self.base = base
        self.data = bytearray()
        self.pieces = collections.deque()
        self.episodes = 0

    def piece(self, offset, length, role, groups=0xFFFF):
        return Piece(self.flow, (self.base + offset) & SEQ_MASK,
                     bytes(self.data[offset:offset + length]), role, groups)


class ReorderedTraffic:
    """Flows whose segments arrive in order or reordered around one hole at a time.

    Every byte of a flow's stream is sent, so every hole is filled and nothing
    stays held. A hole and its run of held segments stay within the window,
    so that no fill piece or extra is farther behind than the window and
    rewinds the context. The far kinds go past the window on purpose, and
    each one sends what it needs to leave the context at the end of its run.
    """

    def __init__(self, rng, signatures, flows, window=HOLD_WINDOW, lengths=SMALL_LENGTHS,
                 long_lengths=LONG_LENGTHS, long_share=0.03, flows_in_range=1024):
        self.rng = rng
        self.signatures = signatures
        self.planted_pool = [s for s in signatures if not s.offset and not s.depth]
        self.window = window
        self.lengths = lengths
        self.long_lengths = long_lengths
        self.long_share = long_share
        self.flows_in_range = flows_in_range
        self.streams = {flow: FlowStream(flow, self.base()) for flow in flows}
        self.planted = []
        self.roles = collections.Counter()
        self.kinds = collections.Counter()
        self.last_flow = None
        self.follow = None

    def base(self):
        if self.rng.random() < 0.25:
            return (-self.rng.randint(1, 6000)) & SEQ_MASK
        return self.rng.getrandbits(32)

    def restart(self):
        """Start every flow again at a new sequence, as after a reset."""
        self.streams = {flow: FlowStream(flow, self.base()) for flow in self.streams}
        self.last_flow = None
        self.follow = None

    # ------------------------------------------------------------ bytes

    def length(self, long=True):
        if long and self.rng.random() < self.long_share:
            return self.rng.choice(self.long_lengths)
        return self.rng.choice(self.lengths)

    def text(self, count):
        rng = self.rng
        parts = bytearray()
        while len(parts) < count:
            parts += bytes(rng.choice(random_runs.ALPHABET) for _ in range(rng.randint(0, 40)))
            data = rng.choice(self.signatures).data
            parts += data.swapcase() if rng.random() < 0.3 else data
        return bytes(parts[:count])

    def plant(self, stream, boundary, floor, room):
        """Write a signature across boundary, starting at or after floor."""
        rng = self.rng
        signature = rng.choice(self.planted_pool)
        length = len(signature.data)
        low = max(1, length - room)
        high = min(length - 1, 63, boundary - floor)
        if low > high:
            return None
        before = rng.randint(low, high)
        stream.data[boundary - before:boundary - before + length] = signature.data
        return signature.sig_id, length - before - 1

    # ------------------------------------------------------------ episodes

    def lay_out(self, stream, lengths):
        """Append the bytes of segments of the given lengths, return their offsets."""
        offset = len(stream.data)
        stream.data += self.text(sum(lengths))
        segments = []
        for length in lengths:
            segments.append((offset, length))
            offset += length
        return segments

    def episode(self, stream):
        rng = self.rng
        stream.episodes += 1
        roll = rng.random()
        kind = ("in_order" if roll < 0.25 else "hole" if roll < 0.8
                else "far_run" if roll < 0.9 else "far_jump")
        prefix = [self.length() for _ in range(rng.randint(1, 3))]
        tail = [self.length() for _ in range(rng.randint(0, 3))]
        if kind == "far_jump":
            missing = [self.window // 2 + rng.randint(1, 600) for _ in range(2)]
        else:
            missing = [self.length(long=False) for _ in range(rng.randint(1, 2))]
        if kind == "far_run":
            run = [self.window // 3 + rng.randint(1, 400) for _ in range(4)]
        else:
            run = [self.length() for _ in range(rng.randint(1, 4))]
        if kind == "hole":
            # Keep every fill piece and extra of a hole within the window behind
            while len(run) > 1 and sum(missing) + sum(run) > self.window - 700:
                run.pop()
            if sum(missing) + sum(run) > self.window - 700:
                kind = "in_order"
        self.kinds[kind] += 1

        groups = 0xFFFF if kind != "in_order" or rng.random() < 0.7 else rng.getrandbits(16)
        segments = self.lay_out(stream, prefix + missing + run + tail)
        head = segments[:len(prefix)]
        gap = segments[len(prefix):len(prefix) + len(missing)]
        held = segments[len(prefix) + len(missing):len(prefix) + len(missing) + len(run)]
        rest = segments[len(prefix) + len(missing) + len(run):]
        hole_start = gap[0][0]
        run_start = held[0][0]
        run_end = held[-1][0] + held[-1][1]

        # A hole that ends in bytes no signature matches gives the filling piece a
        # report of one header, so the input is ready again at the earliest cycle
        # and the next piece of the flow, sent right behind it, meets the release
        # decision.
        quiet = 0
        if kind == "hole" and rng.random() < QUIET_SHARE:
            quiet = rng.randint(1, min(8, run_start - hole_start))
            stream.data[run_start - quiet:run_start] = QUIET_BYTE * quiet
        elif kind in ("hole", "in_order") and rng.random() < 0.7:
            planted = self.plant(stream, run_start, head[0][0], held[0][1])
            if planted is not None and kind == "hole":
                self.planted.append(Planted(stream.flow, (stream.base + run_start) & SEQ_MASK,
                                            held[0][1], *planted))

        def piece(offset, length, role):
            self.roles[role] += 1
            return stream.piece(offset, length, role, groups)

        order = [piece(o, n, "prefix") for o, n in head]
        if kind == "in_order":
            order += [piece(o, n, "in_order") for o, n in gap + held]
        elif kind == "far_jump":
            order.append(piece(*held[0], "far_ahead"))
            order += [piece(o, n, "far_fill") for o, n in gap]
            order.append(piece(*held[0], "retransmit"))
            order += [piece(o, n, "in_order") for o, n in held[1:]]
        else:
            order += [piece(o, n, "held") for o, n in held]
            order += self.hole_fill(head, hole_start, run_start, run_end, piece,
                                    kind == "hole", quiet)
            if kind == "hole" and rng.random() < 0.1:
                order.append(piece(*rng.choice(held), "late_duplicate"))
        order += [piece(o, n, "tail") for o, n in rest]
        stream.pieces.extend(order)

    def hole_fill(self, head, hole_start, run_start, run_end, piece, extras, quiet):
        """Extras against the hole, then the hole in one or more pieces."""
        rng = self.rng
        order = []
        start = hole_start
        if extras:
            if rng.random() < 0.15:
                order.append(piece(hole_start - 1, 0, "keepalive"))
            if rng.random() < 0.1:
                order.append(piece(hole_start, 0, "keepalive_at"))
            if rng.random() < 0.15 and head[-1][1] + run_end - hole_start < self.window - 100:
                order.append(piece(*head[-1], "duplicate"))
            roll = rng.random()
            back = rng.randint(1, min(200, hole_start - head[0][0]))
            if roll < 0.06:
                # Past the hole into the held bytes, so the run is flushed
                reach = run_start + rng.randint(1, min(400, run_end - run_start))
                order.append(piece(hole_start - back, reach - hole_start + back, "overlap_all"))
                return order
            if roll < 0.2 and run_start - hole_start > 1:
                reach = hole_start + rng.randint(1, run_start - hole_start - 1)
                order.append(piece(hole_start - back, reach - hole_start + back, "overlap"))
                start = reach
        end = max(start, run_start - quiet)
        cuts = sorted(rng.sample(range(start + 1, end), min(rng.randint(0, 3),
                                                            max(0, end - start - 1))))
        bounds = [start] + cuts + ([end] if start < end < run_start else []) + [run_start]
        for low, high in zip(bounds, bounds[1:]):
            order.append(piece(low, high - low, "fill"))
        order[-1].follow = bool(quiet)
        return order

    # ------------------------------------------------------------ arrival order

    def next_piece(self):
        rng = self.rng
        if self.follow is not None:
            flow = self.follow
        elif self.last_flow is not None and rng.random() < STICKY_SHARE:
            flow = self.last_flow
        else:
            flow = rng.choice(list(self.streams))
        stream = self.streams[flow]
        if not stream.pieces:
            self.episode(stream)
        self.last_flow = flow
        item = stream.pieces.popleft()
        self.follow = flow if item.follow else None
        return item

    def untracked(self, env):
        """A packet that is not a tracked stream segment: plain, or flow out of range."""
        rng = self.rng
        data = self.text(rng.choice((0, 8, 64, 300)))
        if rng.random() < 0.5:
            beats = env.traffic.beats(data, rng.randrange(64), rng.getrandbits(32), False,
                                      rng.choice((0xFFFF, rng.getrandbits(16))))
            self.roles["plain"] += 1
        else:
            beats = env.traffic.beats(data, self.flows_in_range + rng.randrange(100),
                                      rng.getrandbits(32), True)
            self.roles["out_of_range"] += 1
        return beats

    def queue(self, env, count, fault_share=0.0):
        """Queue count packets; faults go on untracked packets or keep the byte count."""
        rng = self.rng
        for _ in range(count):
            if self.follow is None and rng.random() < UNTRACKED_SHARE:
                beats = self.untracked(env)
                if rng.random() < fault_share * 4:
                    random_runs.inject_fault(rng, beats, self.flows_in_range)
            else:
                item = self.next_piece()
                beats = env.traffic.beats(item.data, item.flow, item.seq, True, item.groups)
                if len(beats) > 1 and rng.random() < fault_share:
                    sideband_fault(rng, beats)
            env.send(beats)

    def drain_pieces(self, env):
        """Queue what is left of every episode, so that every hole is filled."""
        for stream in self.streams.values():
            while stream.pieces:
                item = stream.pieces.popleft()
                env.send(env.traffic.beats(item.data, item.flow, item.seq, True, item.groups))


def sideband_fault(rng, beats):
    """A fault that leaves a segment's bytes and sequence as they were."""
    beat = beats[rng.randrange(1, len(beats))]
    field = rng.randrange(5)
    if field == 0:
        beat.flow ^= 1
    elif field == 1:
        beat.seq = (beat.seq + 1) & SEQ_MASK
    elif field == 2:
        beat.stream = not beat.stream
    elif field == 3:
        beat.groups ^= 0x8
    else:
        beat.eos = not beat.last


def pick_flows(rng, build, count):
    flows = {0, build.flows - 1}
    while len(flows) < count:
        flows.add(rng.randrange(build.flows))
    return sorted(flows)


# ============================================================================
# Checks
# ============================================================================

def fates(env):
    """Count of each hold decision and release kind over the reports received."""
    counts = collections.Counter()
    for slot in env.done:
        segment = slot.segment
        if segment is None:
            continue
        counts[segment.fate] += 1
        if segment.release:
            counts[segment.release] += 1
        counts["gap"] += slot.expected.gap
    return counts


def check_planted(env, planted):
    """Every signature split across a filled hole is listed in the held segment's report."""
    held = {}
    for slot in env.done:
        expected = slot.expected
        if slot.segment.fate == "hold" and slot.segment.release == "fill":
            held.setdefault((expected.flow, expected.seq, len(expected.payload)), slot)
    checked = 0
    missing = []
    for item in planted:
        slot = held.get((item.flow, item.seq, item.length))
        if slot is None or slot.report["overflow"] or slot.report["scan_error"]:
            continue
        checked += 1
        if (item.sig_id, item.end) not in {(s, e) for s, e, _ in slot.report["entries"]}:
            missing.append((slot.number, item.sig_id, item.end))
    env.dut._log.info(f"{checked} signatures split across a filled hole checked")
    if missing:
        env.fail(f"signatures split across a filled hole not listed (packet, id, end): "
                 f"{missing[:8]}")
    return checked


async def check_empty(env, what):
    """Nothing held in the model or in the block."""
    if env.reassembly.holes:
        env.fail(f"{what}: segments still held in the model for flows "
                 f"{sorted(env.reassembly.holes)[:8]}")
    await env.check_reassembly_status(what)
    env.check()


async def check_holding(env, checkpoints, limit=100000):
    """At each checkpoint of packets accepted, pause the input and compare the buffer.

    The held segments stay held while the input is paused, and the released
    ones have left once every owed report is out, so REASSEMBLY_STATUS then
    counts exactly the segments the model holds.
    """
    seen = []
    for checkpoint in checkpoints:
        while env.packets_sent < checkpoint:
            await ClockCycles(env.dut.clk, 16)
        await env.quiesce()
        start = env.cycle
        while env.slots or env.releases_pending():
            if env.cycle - start > limit:
                raise AssertionError(f"{len(env.slots)} reports owed {limit} cycles after "
                                     f"the input paused")
            await ClockCycles(env.dut.clk, 16)
        status = await env.check_reassembly_status(f"at packet {env.packets_sent}")
        seen.append(status["value"])
        env.resume()
    env.dut._log.info(f"REASSEMBLY_STATUS while paused: {[hex(v) for v in seen]}")
    return seen


def require(counts, names, what):
    absent = [name for name in names if not counts[name]]
    if absent:
        raise AssertionError(f"{what}: the stimulus reached none of {absent} ({dict(counts)})")


# ============================================================================
# Runs
# ============================================================================

async def traffic(dut, packets=1400, flows=40, lengths=SMALL_LENGTHS,
                  long_lengths=LONG_LENGTHS):
    rng = random.Random(cocotb.RANDOM_SEED + 400)
    signatures = random_runs.random_signatures(rng, 160)
    env = await start(dut, signatures, input_pause=0.2, output_pause=0.3,
                      reassembly=True, hold_window=HOLD_WINDOW, hold_limit=HOLD_LIMIT,
                      watchdog_cycles=1500000)
    build = env.build
    stimulus = ReorderedTraffic(rng, signatures, pick_flows(rng, build, flows),
                                lengths=lengths, long_lengths=long_lengths,
                                flows_in_range=build.flows)
    stimulus.queue(env, packets)
    stimulus.drain_pieces(env)
    held = await check_holding(env, [packets * share // 4 for share in (1, 2, 3)])
    await finish(env)
    await check_empty(env, "after the run")
    counts = fates(env)
    dut._log.info(f"kinds {dict(stimulus.kinds)}, roles {dict(stimulus.roles)}, "
                  f"decisions {dict(counts)}, counters {env.reassembly.counters}")
    checked = check_planted(env, stimulus.planted)
    env.check()
    require(counts, ("hold", "refuse_join", "fill", "flush", "gap"), "traffic")
    if not env.reassembly.counters["REFUSED_HOLDS"] or not checked or not any(held):
        raise AssertionError(f"no refusal, no split signature checked or nothing held at a "
                             f"pause ({env.reassembly.counters}, {checked}, {held})")


def oversize_segments(env, stimulus, spare_flow):
    """An oversize segment held at the head of a run, then one in order on a spare flow."""
    stream = stimulus.streams[min(stimulus.streams)]
    oversize = env.build.largest_packet + 84
    head, gap, held, tail = stimulus.lay_out(stream, [300, 200, oversize, 100])
    for (offset, length), role in ((head, "prefix"), (held, "held"), (gap, "fill"),
                                   (tail, "tail")):
        item = stream.piece(offset, length, role)
        env.send(env.traffic.beats(item.data, item.flow, item.seq, True))
    env.send(env.traffic.beats(stimulus.text(oversize), spare_flow,
                               stimulus.rng.getrandbits(32), True))


async def errors(dut, packets=300):
    rng = random.Random(cocotb.RANDOM_SEED + 500)
    signatures = random_runs.random_signatures(rng, 120)
    chain = suffix_chain(rng, random_runs.ALPHABET)
    env = await start(dut, signatures + chain, chain_limit=1, input_pause=0.1,
                      output_pause=0.4, reassembly=True, hold_window=HOLD_WINDOW,
                      hold_limit=HOLD_LIMIT, watchdog_cycles=1500000)
    build = env.build
    plant_record_faults(env.table, rng, signatures)
    stimulus = ReorderedTraffic(rng, signatures + chain, pick_flows(rng, build, 24),
                                flows_in_range=build.flows)

    spare = next(flow for flow in range(build.flows) if flow not in stimulus.streams)
    oversize_segments(env, stimulus, spare)

    for phase in range(2):
        stimulus.queue(env, packets // 2, fault_share=0.08)
        stimulus.drain_pieces(env)
        await finish(env)
        await check_empty(env, f"after error phase {phase}")
        await env.set_ctrl(first_match=True)

    await random_runs.check_faults(env)
    counts = fates(env)
    flagged = sum(slot.report["scan_error"] for slot in env.done)
    oversize_held = sum(slot.held and slot.expected.oversize for slot in env.done)
    dut._log.info(f"decisions {dict(counts)}, {flagged} reports with scan_error, "
                  f"{oversize_held} oversize released, counters {env.reassembly.counters}")
    require(counts, ("hold", "fill"), "errors")
    if not flagged or not oversize_held:
        raise AssertionError(f"{flagged} reports with scan_error and {oversize_held} oversize "
                             f"segments released")


async def held_in_flight(env, cycles, limit=20000):
    """Wait some cycles, then until segments are held and a packet is owed.

    The wait ends on a falling edge, so that a reset asserted at once lands
    before the next rising edge.
    """
    clock = FallingEdge(env.dut.clk)
    for _ in range(cycles):
        if not env.queue and env.current is None:
            break
        await clock
    for _ in range(limit):
        if env.slots and env.reassembly.holding():
            return len(env.reassembly.holding())
        await clock
    raise AssertionError(f"nothing held with a packet owed for {limit} cycles, "
                         f"{len(env.queue)} queued")


async def resets(dut, rounds=3, packets=120, flows=24, lengths=SMALL_LENGTHS,
                 long_lengths=LONG_LENGTHS):
    rng = random.Random(cocotb.RANDOM_SEED + 600)
    signatures = random_runs.random_signatures(rng, 120)
    env = await start(dut, signatures, input_pause=0.1, output_pause=0.3, reassembly=True,
                      hold_window=HOLD_WINDOW, hold_limit=HOLD_LIMIT, watchdog_cycles=1500000)
    build = env.build
    stimulus = ReorderedTraffic(rng, signatures, pick_flows(rng, build, flows),
                                lengths=lengths, long_lengths=long_lengths,
                                flows_in_range=build.flows)
    discarded = 0
    for _ in range(rounds):
        stimulus.queue(env, packets)
        held = await held_in_flight(env, rng.randint(300, 1500))
        dut._log.info(f"reset with {env.packets_checked} reports checked, {len(env.slots)} "
                      f"packets in flight, {held} segments held, {len(env.queue)} queued")
        discarded += held
        env.check()

        # Flows start again at new sequence numbers, because the reset drops their contexts
        env.queue.clear()
        stimulus.restart()
        await env.restart()
        await check_empty(env, "after reset")
    stimulus.queue(env, packets)
    stimulus.drain_pieces(env)
    await finish(env)
    await check_empty(env, "after the last round")
    await random_runs.check_faults(env)
    dut._log.info(f"{discarded} held segments discarded by resets, counters since the last "
                  f"{env.reassembly.counters}")


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def reordered_traffic(dut):
    await traffic(dut)


@cocotb.test()
async def reordered_errors(dut):
    await errors(dut)


@cocotb.test()
async def reordered_resets(dut):
    await resets(dut)
