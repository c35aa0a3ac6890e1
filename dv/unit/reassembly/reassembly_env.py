# ============================================================================
# reassembly_env.py : reassembly unit driven as ingress would drive it
# ============================================================================

import collections
import dataclasses

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from dmsn_tb import rng, start_clock
from reassembly_model import (HALF, HOLE_HOLD, HOLE_JOIN, HOLE_REFUSE_JOIN, LINE_BYTES,
                              ReassemblyModel, Segment, build_of, scanned_context, seq_distance)

OP_NAMES = {HOLE_HOLD: "hold", HOLE_JOIN: "join", HOLE_REFUSE_JOIN: "refuse_join"}


@dataclasses.dataclass
class PortPacket:
    """A port segment on its way through the ingress stages."""
    segment: Segment
    first: int
    last: int
    beats: list
    lookup: object = None
    op: object = None
    found: bool = False
    entry: int = 0
    stored: int = 0
    classed: object = None
    decided: int = 0


class ReassemblyEnv:
    """Plays ingress at the unit's ports and checks the unit against the model."""

    def __init__(self, dut, seed=0, ready_rate=1.0, window=0xFFFF, hold_limit=1 << 30):
        self.dut = dut
        self.build = build_of(dut)
        self.random = rng(seed)
        self.ready_rate = ready_rate
        self.window = window
        self.hold_limit = hold_limit
        self.enable = 1
        self.disable_on_hold = False
        self.model = ReassemblyModel(self.build)
        self.queue = collections.deque()
        self.events = collections.defaultdict(list)
        self.packets = []
        self.cycle = 0
        self.next_start = 0
        self.debt_until = 0
        self.contexts = {}
        self.enable_history = {}
        self.enable_plan = {}
        self.decided = []
        self.released_beats = []
        self.in_reset = False
        self.counts = collections.Counter()
        self.released = []
        self.timeouts = []
        self.skip_pending = 0

    # ---------------------------------------------------------------- setup

    def drive_idle(self):
        dut = self.dut
        for name in ("ingress_reassembly_lookup_valid", "ingress_reassembly_lookup_flow",
                     "ingress_reassembly_hold_valid", "ingress_reassembly_hold",
                     "ingress_reassembly_write_valid", "ingress_reassembly_write",
                     "ingress_reassembly_release_valid", "ingress_reassembly_release",
                     "ingress_reassembly_release_ready"):
            getattr(dut, name).value = 0
        dut.ingress_reassembly_quiet.value = 1
        self.drive_config()

    def drive_config(self):
        self.dut.regs_config.value = self.build.config().pack(
            scan_enable=1, reassembly_enable=self.enable, hold_window=self.window,
            hold_limit=self.hold_limit)

    async def start(self):
        start_clock(self.dut.clk, self.dut.rst_n)
        self.drive_idle()
        await self.reset()
        cocotb.start_soon(self.run())

    async def reset(self, cycles=4):
        """Reset the unit and forget everything in flight."""
        dut = self.dut
        self.in_reset = True
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.drive_idle()
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.events.clear()
        self.packets = []
        self.released_beats = []
        self.contexts = {}
        self.next_start = self.cycle + 2
        self.debt_until = 0
        self.in_reset = False

    # ---------------------------------------------------------------- traffic

    def send(self, segment, gap=0, at=0, classed=None):
        """Queue a segment, started no earlier than cycle at.

        classed overrides the reassembly enable the segment is classed with,
        which is otherwise the enable of the cycle that accepts it.
        """
        self.queue.append((segment, gap, at, classed))

    def plan_enable(self, cycle, value):
        self.enable_plan[cycle] = value

    def idle(self):
        return not self.queue and not self.packets and not self.events

    async def wait_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def wait_idle(self, settle=8):
        while not self.idle():
            await RisingEdge(self.dut.clk)
        await self.wait_cycles(settle)

    async def skip(self, cycles):
        """Skip time: move the unit's cycle counter forward at the next falling edge."""
        assert cycles % self.build.hole_entries == 0, "a skip must keep the age scan's phase"
        assert self.idle() and not self.model.releasing(), "a skip needs an idle unit"
        self.skip_pending = cycles
        while self.skip_pending:
            await RisingEdge(self.dut.clk)

    def skip_now(self, cycles):
        """Age the unit and the model as if it had stood idle for the given cycles.

        Only the stamp write and the age subtract read the counter, and the
        scan pointer returns to its place after a multiple of HOLE_ENTRIES
        cycles, so the skip is exactly an idle stretch of that length. The
        caller keeps every held age far below the limit, so the ages already
        in the scan pipeline expire nothing either way. The counter is taken
        at the width it has.
        """
        counter = self.dut.cycle_q
        counter.value = (int(counter.value) + cycles) % (1 << len(counter))
        for entry in self.model.entries.values():
            entry.created -= cycles

    async def drain(self):
        """Wait until every segment has been sent and every held one released."""
        await self.wait_idle()
        while self.model.entries or self.released_beats:
            await RisingEdge(self.dut.clk)
        await self.wait_cycles(8)

    # ---------------------------------------------------------------- cycle loop

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.in_reset:
                continue
            if self.skip_pending:
                self.skip_now(self.skip_pending)
                self.skip_pending = 0
            cycle = self.cycle
            if cycle in self.enable_plan:
                self.enable = self.enable_plan.pop(cycle)
            self.drive_idle()
            self.enable_history[cycle] = self.enable
            outputs = self.sample()

            for packet in list(self.packets):
                if packet.first + 1 == cycle and packet.segment.stream:
                    self.lookup(packet)
            self.check_state(outputs)
            self.release_side(outputs)
            for action in self.events.pop(cycle, []):
                action(outputs)
            self.port_side(outputs)
            self.dut.ingress_reassembly_quiet.value = int(not any(
                packet.first < cycle <= packet.last + 4 for packet in self.packets))
            self.packets = [packet for packet in self.packets if packet.last + 4 >= cycle]

    def sample(self):
        dut = self.dut
        build = self.build
        return {
            "found": int(dut.reassembly_ingress_found.value),
            "entry": int(dut.reassembly_ingress_entry.value),
            "hole": build.view().unpack(int(dut.reassembly_ingress_hole.value)),
            "room_new": int(dut.reassembly_ingress_room_new.value),
            "room_append": int(dut.reassembly_ingress_room_append.value),
            "pending": int(dut.reassembly_ingress_release_pending.value),
            "release_valid": int(dut.reassembly_ingress_release_valid.value),
            "release_beat": int(dut.reassembly_ingress_release_beat.value),
            "status": build.status().unpack(int(dut.reassembly_regs_status.value)),
            "valid": int(dut.entry_valid_q.value),
            "releasing": int(dut.entry_releasing_q.value),
            "busy": int(dut.reader_busy_q.value),
        }

    # ---------------------------------------------------------------- checks

    def check_state(self, outputs):
        """Entries, releases started by the unit itself, pending and status."""
        model = self.model
        build = self.build
        cycle = self.cycle
        flushed = model.clock_edge(self.enable_history.get(cycle - 1, 1), cycle - 1)
        self.counts["flush_all"] += len(flushed)
        valid = sum(1 << index for index in model.entries)
        assert outputs["valid"] == valid, \
            f"cycle {cycle}: entries {outputs['valid']:#x}, model {valid:#x}"
        for index, entry in model.entries.items():
            dut_releasing = (outputs["releasing"] >> index) & 1
            if dut_releasing and not entry.releasing:
                age = cycle - entry.created
                timed_out = build.hole_entries + self.hold_limit + 4 >= age >= self.hold_limit + 4
                assert timed_out, \
                    f"cycle {cycle}: entry {index} of flow {entry.flow} released at age {age} " \
                    f"with no cause"
                entry.releasing = True
                entry.flush = True
                self.counts["timeout"] += 1
                self.timeouts.append((entry.flow, age))
            assert dut_releasing or index not in flushed, \
                f"cycle {cycle}: entry {index} of flow {entry.flow} made in cycle " \
                f"{entry.created} still held in the flush-all"
            assert dut_releasing == int(entry.releasing), \
                f"cycle {cycle}: entry {index} releasing {dut_releasing}, model {entry.releasing}"
            if not entry.releasing:
                age = cycle - entry.created
                assert age <= self.hold_limit + build.hole_entries + 4, \
                    f"cycle {cycle}: entry {index} still held at age {age}"
        assert outputs["pending"] == int(model.releasing()), \
            f"cycle {cycle}: release pending {outputs['pending']}"
        status = outputs["status"]
        want = model.status()
        if outputs["busy"]:
            assert status["entries"] == want["entries"]
            assert status["lines"] <= want["lines"] and status["descriptors"] <= want["descriptors"]
        else:
            assert status == want, f"cycle {cycle}: status {status}, model {want}"
            assert outputs["room_new"] == int(model.room_new()), f"cycle {cycle}: room_new"
            assert outputs["room_append"] == int(model.room_append()), f"cycle {cycle}: room_append"

    # ---------------------------------------------------------------- port side

    def port_side(self, outputs):
        cycle = self.cycle
        if not self.queue or cycle < self.next_start or cycle < self.debt_until:
            return
        if outputs["pending"] or self.released_beats:
            return
        segment, gap, at, classed = self.queue[0]
        if cycle < at:
            return
        if gap:
            self.queue[0] = (segment, 0, at, classed)
            self.next_start = cycle + gap
            return
        self.queue.popleft()
        beats = segment.beats(self.build)
        packet = PortPacket(segment, cycle, cycle + len(beats) - 1, beats, classed=classed)
        self.packets.append(packet)
        self.next_start = packet.last + 1 + self.build.withhold
        self.debt_until = self.next_start
        self.events[cycle + 3].append(lambda outputs, packet=packet: self.decide(packet, outputs))

    def tracked(self, segment):
        return segment.stream and segment.flow < self.build.flows

    def lookup(self, packet):
        if not self.tracked(packet.segment):
            return
        self.dut.ingress_reassembly_lookup_valid.value = 1
        self.dut.ingress_reassembly_lookup_flow.value = packet.segment.flow
        packet.lookup = self.model.lookup(packet.segment.flow)

    def decide(self, packet, outputs):
        """Stage 3: check the unit's answer and make the hold decision."""
        segment = packet.segment
        model = self.model
        cycle = self.cycle
        found = outputs["found"]
        if self.tracked(segment):
            index = packet.lookup if packet.lookup in model.entries else None
            assert found == int(index is not None), \
                f"cycle {cycle}: found {found} for flow {segment.flow}, model entry {index}"
            if found:
                entry = model.entries[index]
                hole = outputs["hole"]
                assert outputs["entry"] == index, f"cycle {cycle}: entry {outputs['entry']}"
                assert hole == {"releasing": int(entry.releasing), "start": entry.start,
                                "tcp_end": entry.tcp_end}, f"cycle {cycle}: hole view {hole}"
        else:
            found = 0
        packet.found = bool(found)
        packet.entry = outputs["entry"]
        packet.decided = cycle
        self.decided.append(packet)
        op = self.hold_decision(packet, outputs) if self.tracked(segment) else None
        if op is None:
            self.scan(packet)
            return
        packet.op = op
        self.counts[OP_NAMES[op] if op != HOLE_HOLD or not found else "append"] += 1
        packet.entry = model.hold(op, packet.found, packet.entry, segment, cycle)
        if self.disable_on_hold and op == HOLE_HOLD and not packet.found:
            self.disable_on_hold = False
            self.enable = 0
            self.enable_history[cycle] = 0
            self.drive_config()
        self.dut.ingress_reassembly_hold_valid.value = 1
        user = self.build.user().pack(eos=int(len(packet.beats) == 1), **segment.user_fields())
        self.dut.ingress_reassembly_hold.value = self.build.hold().pack(
            op=op, found=int(packet.found), entry=outputs["entry"], user=user)
        self.write(packet, 0)
        for offset in range(1, len(packet.beats)):
            self.events[cycle + offset].append(
                lambda outputs, packet=packet, offset=offset: self.write(packet, offset))

    def hold_decision(self, packet, outputs):
        """The ingress hold rules, from the unit's answer and the flow context."""
        segment = packet.segment
        found = packet.found
        hole = outputs["hole"]
        classed = packet.classed
        if classed is None:
            classed = self.enable_history[packet.first]
        if found and hole["releasing"]:
            return None if segment.zero else HOLE_JOIN
        # With reassembly off a segment of a holding flow flushes it and joins,
        # so it never overtakes the held segments
        if found and not classed and not segment.zero:
            return HOLE_REFUSE_JOIN
        context = self.contexts.get(segment.flow)
        if not classed or context is None or segment.zero:
            return None
        ahead = seq_distance(segment.seq, context)
        if ahead == 0:
            return None
        if 1 <= ahead <= self.window:
            contiguous = not found or segment.seq == hole["tcp_end"]
            room = outputs["room_append"] if found else outputs["room_new"]
            if contiguous and room:
                return HOLE_HOLD
            self.counts["refused"] += 1
            return HOLE_REFUSE_JOIN if found else None
        if found and ahead < HALF:
            return HOLE_REFUSE_JOIN
        return None

    def write(self, packet, offset):
        data, count, last = packet.beats[offset]
        segment = packet.segment
        build = self.build
        if count and packet.stored % LINE_BYTES == 0:
            self.model.store_line()
        packet.stored += count
        if last:
            self.model.segment_end(packet.entry, segment, packet.op)
        self.dut.ingress_reassembly_write_valid.value = 1
        self.dut.ingress_reassembly_write.value = build.write().pack(
            last=int(last), data=int.from_bytes(data.ljust(build.beat_bytes, b"\0"), "little"),
            count=count, length=len(segment.kept(build)) if last else 0,
            cut=int(segment.cut(build)) if last else 0, tcp_end=segment.tcp_end if last else 0)

    def scan(self, packet):
        """A segment that is not diverted updates the context and may release."""
        segment = packet.segment
        if not self.tracked(segment):
            return
        self.contexts[segment.flow] = scanned_context(
            self.contexts.get(segment.flow), segment, self.build, self.window)
        if packet.found:
            self.events[packet.last + 4].append(
                lambda outputs, packet=packet: self.release_check(packet))

    def release_check(self, packet):
        """Stage 4 of a scanned last beat: fill, flush or nothing."""
        entry = self.model.entries.get(packet.entry)
        if entry is None or entry.releasing or entry.flow != packet.segment.flow:
            return
        context = self.contexts.get(packet.segment.flow)
        if context is None:
            fill = False
        elif context == entry.start:
            fill = True
        elif 0 < seq_distance(context, entry.start) < HALF:
            fill = False
        else:
            return
        self.model.start_release(packet.entry, fill)
        self.dut.ingress_reassembly_release_valid.value = 1
        self.dut.ingress_reassembly_release.value = self.build.release_request().pack(
            fill=int(fill), entry=packet.entry)

    # ---------------------------------------------------------------- release side

    def release_side(self, outputs):
        cycle = self.cycle
        port_busy = any(packet.first <= cycle <= packet.last for packet in self.packets)
        ready = (cycle >= self.debt_until and not port_busy
                 and self.random.random() < self.ready_rate)
        self.dut.ingress_reassembly_release_ready.value = int(ready)
        if not (outputs["release_valid"] and ready):
            return
        beat = self.build.release_beat().unpack(outputs["release_beat"])
        self.released_beats.append(beat)
        if beat["last"]:
            self.debt_until = cycle + 1 + self.build.withhold
            self.check_released(self.released_beats)
            self.released_beats = []

    def check_released(self, beats):
        build = self.build
        model = self.model
        user = build.user().unpack(beats[0]["user"])
        index = model.lookup(user["flow"])
        where = f"cycle {self.cycle}: released segment of flow {user['flow']} seq {user['seq']:#x}"
        assert index is not None and model.entries[index].releasing, f"{where}: no releasing entry"
        entry = model.entries[index]
        segment = entry.segments[0]
        kept = segment.kept(build)
        fields = segment.user_fields()
        assert {key: user[key] for key in fields} == fields, f"{where}: sideband {user}"
        count = max(1, -(-len(kept) // build.beat_bytes))
        assert len(beats) == count, f"{where}: {len(beats)} beats, expected {count}"
        data = b""
        for number, beat in enumerate(beats):
            last = number == count - 1
            size = min(build.beat_bytes, len(kept) - number * build.beat_bytes)
            beat_user = build.user().unpack(beat["user"])
            assert beat["keep"] == (1 << size) - 1, f"{where}: beat {number} keep {beat['keep']:#x}"
            assert beat["last"] == int(last) and beat_user["eos"] == int(last), f"{where}: last"
            assert beat["cut"] == int(last and segment.cut(build)), f"{where}: cut"
            assert beat["fill"] == int(not entry.flush), f"{where}: fill {beat['fill']}"
            data += beat["data"].to_bytes(build.beat_bytes, "little")[:size]
        assert data == kept, f"{where}: data differs"
        self.counts["fill_release" if not entry.flush else "flush_release"] += 1
        self.released.append((segment, not entry.flush))
        self.contexts[segment.flow] = scanned_context(
            self.contexts.get(segment.flow), segment, build, self.window)
        model.released(index, segment)
