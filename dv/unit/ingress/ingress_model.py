# ============================================================================
# ingress_model.py : ingress reference model from the interface document
# ============================================================================

import collections
import dataclasses

LINE_BYTES = 64
TAIL_BYTES = 63
POS_BITS = 14
LENGTH_BITS = 14
CARRY_BITS = 6
GEN_BITS = 64
USER_BITS = 66
FULL_SEQ = 0xFFFFFFFF
HALF_SEQ = 1 << 31
REPORT_HEADER_BYTES = 16
REPORT_CAP = 16
REPORT_ENTRY_BYTES = 4

COUNTERS = ("PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES", "BUCKET_HITS",
            "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES", "DRAM_READS", "DRAM_ERRORS",
            "MATCHES", "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS", "OVERSIZE_PACKETS",
            "PROTOCOL_FAULTS", "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED", "INPUT_STALLS",
            "HELD_SEGMENTS", "RELEASED_SEGMENTS", "FLUSHED_SEGMENTS", "REFUSED_HOLDS")
COUNT_STEP_BITS = 9
CAUSE_PROTOCOL_FAULT = 3

# Hold request operations
HOLE_HOLD = 0
HOLE_JOIN = 1
HOLE_REFUSE_JOIN = 2


def clog2(value):
    return (value - 1).bit_length()


@dataclasses.dataclass(frozen=True)
class Build:
    name: str
    beat_bytes: int
    classes: int
    flows: int
    tags: int
    history_lines: int
    largest_packet: int
    collector_depth: int
    hole_entries: int
    output_allowance: int

    @property
    def history_bytes(self):
        return 15 if self.classes == 8 else 3

    @property
    def header_beats(self):
        return -(-REPORT_HEADER_BYTES // self.beat_bytes)

    def report_beats(self, matches):
        return -(-(REPORT_HEADER_BYTES + REPORT_ENTRY_BYTES * matches) // self.beat_bytes)

    @property
    def report_beats_max(self):
        return self.report_beats(REPORT_CAP)

    @property
    def packet_gap(self):
        return self.header_beats

    @property
    def hold_gap(self):
        return max(self.header_beats, 2)

    @property
    def beats_per_line(self):
        return LINE_BYTES // self.beat_bytes

    @property
    def tag_bits(self):
        return clog2(self.tags)

    @property
    def line_bits(self):
        return clog2(self.history_lines)

    @property
    def count_bits(self):
        return clog2(self.beat_bytes + 1)

    @property
    def beat_index_bits(self):
        return max(1, clog2(self.beats_per_line))

    @property
    def filter_bits(self):
        return clog2(self.classes + 1)

    @property
    def hole_bits(self):
        return clog2(self.hole_entries)

    # Packed layouts, most significant field first
    def meta_fields(self):
        return [("police_mode", 2), ("police_group", 4), ("police_fresh", 1),
                ("police_burst", 8), ("police_refill", 24), ("tag", self.tag_bits), ("offset", POS_BITS), ("count", self.count_bits),
                ("first", 1), ("last", 1), ("carried", CARRY_BITS),
                ("map", self.filter_bits * self.classes)]

    def beat_fields(self):
        return [("meta", width(self.meta_fields())), ("data", 8 * self.beat_bytes),
                ("carry", 8 * self.history_bytes)]

    def write_fields(self):
        return [("line", self.line_bits), ("beat", self.beat_index_bits),
                ("data", 8 * self.beat_bytes)]

    def info_fields(self):
        return [("generation", GEN_BITS), ("group_mask", 16), ("carried", CARRY_BITS),
                ("first_match", 1), ("gap", 1), ("held", 1), ("first_line", self.line_bits),
                ("user", USER_BITS)]

    def end_fields(self):
        return [("length", LENGTH_BITS), ("oversize", 1)]

    # Reassembly interface
    def hole_fields(self):
        return [("releasing", 1), ("start", 32), ("tcp_end", 32)]

    def hold_fields(self):
        return [("op", 2), ("found", 1), ("entry", self.hole_bits), ("user", USER_BITS)]

    def held_beat_fields(self):
        return [("last", 1), ("data", 8 * self.beat_bytes), ("count", self.count_bits),
                ("length", LENGTH_BITS), ("cut", 1), ("tcp_end", 32)]

    def release_request_fields(self):
        return [("fill", 1), ("entry", self.hole_bits)]

    def release_beat_fields(self):
        return [("data", 8 * self.beat_bytes), ("keep", self.beat_bytes), ("last", 1),
                ("cut", 1), ("fill", 1), ("user", USER_BITS)]


BUILDS = {
    32: Build("large", 32, 8, 4096, 512, 1024, 9216, 64, 64, 2),
    8: Build("small", 8, 8, 1024, 128, 512, 9216, 32, 16, 1),
    4: Build("layout", 4, 2, 16, 16, 32, 1024, 16, 4, 4),
}


def build_of(dut):
    return BUILDS[len(dut.s_axis_tkeep)]


def width(fields):
    return sum(bits for _, bits in fields)


def unpack(value, fields):
    out = {}
    for name, bits in reversed(fields):
        out[name] = value & ((1 << bits) - 1)
        value >>= bits
    return out


def pack(values, fields):
    value = 0
    for name, bits in fields:
        value = (value << bits) | (values.get(name, 0) & ((1 << bits) - 1))
    return value


def to_bytes(value, count):
    return value.to_bytes(count, "little")


# ============================================================================
# Input beats
# ============================================================================

@dataclasses.dataclass
class Beat:
    data: bytes
    keep: int
    last: bool
    flow: int = 0
    seq: int = 0
    stream: bool = False
    groups: int = 0xFFFF
    eos: bool = None

    @property
    def user(self):
        eos = self.last if self.eos is None else self.eos
        return (self.flow | (self.seq << 16) | (int(self.stream) << 48)
                | (self.groups << 49) | (int(eos) << 65))

    @staticmethod
    def from_user(data, keep, last, user):
        return Beat(data, keep, bool(last), flow=user & 0xFFFF, seq=(user >> 16) & FULL_SEQ,
                    stream=bool((user >> 48) & 1), groups=(user >> 49) & 0xFFFF,
                    eos=bool((user >> 65) & 1))


def segment(build, payload, flow=0, seq=0, stream=True, groups=0xFFFF, filler=0):
    """Beats of one well-formed segment."""
    size = build.beat_bytes
    beats = []
    chunks = [payload[i:i + size] for i in range(0, len(payload), size)] or [b""]
    for index, chunk in enumerate(chunks):
        last = index == len(chunks) - 1
        keep = (1 << len(chunk)) - 1
        data = chunk + bytes([filler]) * (size - len(chunk))
        beats.append(Beat(data, keep, last, flow, seq, stream, groups))
    return beats


# ============================================================================
# Reference model
# ============================================================================

@dataclasses.dataclass
class Context:
    valid: bool = False
    expected: int = 0
    carried: bytes = b""


@dataclasses.dataclass
class Accepted:
    beats: list
    generation: int
    filter_map: int
    first_match: bool
    released: bool = False
    reassembly: bool = False


@dataclasses.dataclass
class Held:
    """A segment kept by the reassembly buffer."""
    user: int
    payload: bytes
    cut: bool
    tcp_end: int


@dataclasses.dataclass
class Hole:
    index: int
    flow: int
    start: int
    tcp_end: int
    releasing: bool = False
    fill: bool = False
    segments: list = dataclasses.field(default_factory=list)


class Settings:
    """Reassembly inputs as driven at the ingress ports.

    A segment is classed with the enable driven in the cycle that accepts
    its first beat, which the bench records in Accepted.reassembly.
    """

    def __init__(self):
        self.enable = False
        self.hold_window = 0xFFFF
        self.room_new = True
        self.room_append = True


class IngressModel:
    """Expected port activity for packets in acceptance order.

    Port packets arrive at their last beat's acceptance, released packets at
    theirs. The model keeps its own hole table, which the buffer stub must
    agree with for the decisions to match.
    """

    def __init__(self, build, settings=None):
        self.build = build
        self.settings = settings or Settings()
        self.contexts = {}
        self.holes = {}
        self.next_tag = 0
        self.next_line = 0
        self.window = []
        self.tails = []
        self.writes = []
        self.starts = []
        self.ends = []
        self.holds = []
        self.held = []
        self.release_requests = []
        self.decisions = []
        self.counts = {name: 0 for name in COUNTERS}
        self.fault_beats = 0

    def beat_bytes(self, beat, first):
        """Bytes a beat contributes and whether it is faulty."""
        build = self.build
        full = (1 << build.beat_bytes) - 1
        fault = False
        if not beat.last:
            taken = beat.data if beat.keep == full else b""
            fault = beat.keep != full
        else:
            run = 0
            while run < build.beat_bytes and (beat.keep >> run) & 1:
                run += 1
            taken = beat.data[:run]
            fault = beat.keep != (1 << run) - 1
        if (beat.flow, beat.seq, beat.stream, beat.groups) != (
                first.flow, first.seq, first.stream, first.groups):
            fault = True
        if beat.eos != beat.last:
            fault = True
        if beat is first and first.stream and first.flow >= build.flows:
            fault = True
        return taken, fault

    def payload(self, beats):
        """Kept payload, TCP length, cut flag and faulty beats of a packet."""
        first = beats[0]
        payload = bytearray()
        tcp_length = 0
        cut = False
        faults = 0
        for beat in beats:
            taken, fault = self.beat_bytes(beat, first)
            room = self.build.largest_packet - len(payload)
            kept = taken[:max(0, room)]
            cut = cut or len(kept) < len(taken)
            payload += kept
            tcp_length += len(taken)
            faults += int(fault)
        return bytes(payload), tcp_length, cut, faults

    # ------------------------------------------------------------ decisions

    def free_index(self):
        used = {hole.index for hole in self.holes.values()}
        for index in range(self.build.hole_entries):
            if index not in used:
                return index
        return None

    def decide(self, first, tcp_length, zero, enable):
        """Hold decision of a port segment: (op or None, found, refused)."""
        settings = self.settings
        hole = self.holes.get(first.flow)
        if hole is not None and hole.releasing:
            return (None if zero else HOLE_JOIN), True, False
        # With reassembly off, a flow that still holds segments flushes them
        if hole is not None and not enable and not zero:
            return HOLE_REFUSE_JOIN, True, False
        context = self.contexts.get(first.flow, Context())
        if not enable or not context.valid or zero:
            return None, hole is not None, False
        ahead = (first.seq - context.expected) & FULL_SEQ
        if 1 <= ahead <= settings.hold_window:
            if hole is None and settings.room_new and self.free_index() is not None:
                return HOLE_HOLD, False, False
            if hole is not None and first.seq == hole.tcp_end and settings.room_append:
                return HOLE_HOLD, True, False
            return (HOLE_REFUSE_JOIN if hole is not None else None), hole is not None, True
        if hole is not None and 1 <= ahead < HALF_SEQ:
            return HOLE_REFUSE_JOIN, True, True
        return None, hole is not None, False

    def packet(self, accepted):
        beats = accepted.beats
        first = beats[0]
        payload, tcp_length, cut, faults = self.payload(beats)
        if accepted.released:
            self.released(accepted, payload)
            return
        self.fault_beats += faults
        self.counts["PACKETS_IN"] += 1
        self.counts["BYTES_IN"] += len(payload)
        self.counts["OVERSIZE_PACKETS"] += int(cut)
        self.counts["PROTOCOL_FAULTS"] = self.fault_beats

        tracked = first.stream and first.flow < self.build.flows
        zero = len(beats) == 1 and tcp_length == 0
        op, found, refused = None, False, False
        if tracked:
            op, found, refused = self.decide(first, tcp_length, zero, accepted.reassembly)
        self.counts["REFUSED_HOLDS"] += int(refused)
        self.decisions.append(op)
        if op is None:
            holding = found and not self.holes[first.flow].releasing
            after = self.scan(accepted, payload, cut, tcp_length)
            if holding:
                self.release_compare(self.holes[first.flow], after)
            return

        # Diverted to the buffer
        tcp_end = (first.seq + tcp_length) & FULL_SEQ
        hole = self.holes.get(first.flow)
        if op == HOLE_HOLD and hole is None:
            hole = Hole(self.free_index(), first.flow, first.seq, tcp_end)
            self.holes[first.flow] = hole
        if op == HOLE_HOLD:
            hole.tcp_end = tcp_end
            self.counts["HELD_SEGMENTS"] += 1
        if op == HOLE_REFUSE_JOIN:
            hole.releasing = True
            hole.fill = False
        hole.segments.append(Held(first.user, payload, cut, tcp_end))
        # The stub drives entry 0 when the flow has none
        self.holds.append({"op": op, "found": int(found), "entry": hole.index if found else 0,
                           "user": first.user})
        self.held.append({"data": payload, "length": len(payload), "cut": int(cut),
                          "tcp_end": tcp_end})

    def release_compare(self, hole, after):
        valid, expected = after
        distance = (expected - hole.start) & FULL_SEQ
        fill = valid and distance == 0
        flush = not valid or 1 <= distance < HALF_SEQ
        if fill or flush:
            hole.releasing = True
            hole.fill = fill
            self.release_requests.append({"fill": int(fill), "entry": hole.index})

    def released(self, accepted, payload):
        first = accepted.beats[0]
        hole = self.holes.get(first.flow)
        assert hole is not None and hole.releasing and hole.segments, \
            f"released packet of flow {first.flow} with no release pending in the model"
        held = hole.segments.pop(0)
        assert payload == held.payload, f"released payload of flow {first.flow} differs"
        assert first.user & ((1 << 65) - 1) == held.user & ((1 << 65) - 1), "released sideband"
        cut = accepted.beats[-1].cut
        assert cut == held.cut, "released cut flag"
        self.counts["RELEASED_SEGMENTS" if hole.fill else "FLUSHED_SEGMENTS"] += 1
        if not hole.segments:
            del self.holes[first.flow]
        self.scan(accepted, payload, cut, len(payload))

    # ------------------------------------------------------------ scan

    def scan(self, accepted, payload, oversize, tcp_length):
        """Outputs of a scanned packet; returns the context after it."""
        build = self.build
        beats = accepted.beats
        first = beats[0]
        tag = self.next_tag
        tail_line = self.next_line

        # Flow context at the first beat
        tracked = first.stream and first.flow < build.flows
        carried = b""
        gap = False
        context = Context()
        if tracked:
            context = self.contexts.setdefault(first.flow, Context())
            if context.valid and context.expected == first.seq:
                carried = context.carried
            elif context.valid:
                gap = True

        # Beats, with the payload split as it was kept
        offset = 0
        for index, beat in enumerate(beats):
            if accepted.released:
                taken = beat.data[:bin(beat.keep).count("1")]
            else:
                taken, _ = self.beat_bytes(beat, first)
            kept = taken[:max(0, build.largest_packet - offset)]
            self.window.append({
                "tag": tag, "offset": offset, "count": len(kept), "first": index == 0,
                "last": beat.last, "carried": len(carried), "map": accepted.filter_map,
                "data": kept, "carry": carried[-build.history_bytes:] if index == 0 else None,
            })
            if kept:
                line = (tail_line + 1 + offset // LINE_BYTES) % build.history_lines
                position = (offset % LINE_BYTES) // build.beat_bytes
                self.writes.append({"line": line, "beat": position, "data": kept})
            offset += len(kept)

        # History and packet table
        line_data = bytes(LINE_BYTES - len(carried)) + carried
        self.tails.append({"line": tail_line, "data": line_data})
        self.starts.append({
            "tag": tag, "generation": accepted.generation, "group_mask": first.groups,
            "carried": len(carried), "first_match": int(accepted.first_match), "gap": int(gap),
            "held": int(accepted.released), "first_line": tail_line, "user": first.user,
        })
        self.ends.append({"tag": tag, "length": len(payload), "oversize": int(oversize)})
        self.counts["SEQUENCE_GAPS"] += int(gap)

        # Context after the packet
        before = (context.valid, context.expected)
        if tracked and not self.unchanged(first, context, tcp_length, len(beats) == 1,
                                          accepted.reassembly):
            context.valid = not oversize
            context.expected = (first.seq + len(payload)) & FULL_SEQ
            context.carried = (carried + payload)[-TAIL_BYTES:]
        after = (context.valid, context.expected) if tracked else before

        lines = 1 + -(-len(payload) // LINE_BYTES)
        self.next_line = (self.next_line + lines) % build.history_lines
        self.next_tag = (self.next_tag + 1) % build.tags
        return after

    def unchanged(self, first, context, tcp_length, one_beat, enable):
        """Rows of the reassembly table that leave a valid context alone."""
        settings = self.settings
        if not enable or not context.valid or first.seq == context.expected:
            return False
        if one_beat and tcp_length == 0:
            return True
        behind = (context.expected - first.seq) & FULL_SEQ
        return 1 <= behind <= settings.hold_window and tcp_length <= behind


# ============================================================================
# Report charges
# ============================================================================

@dataclasses.dataclass
class Charge:
    beats: int
    paid: int = 0
    tag: int = None

    @property
    def unpaid(self):
        return max(0, self.beats - self.paid)


class ChargeModel:
    """Report charges of the rate match, each repaid oldest first.

    A charge is pending from its last beat's acceptance until that beat
    reaches stage 3, and is then kept by its packet's tag while any of it
    is unpaid.
    """

    def __init__(self, build):
        self.build = build
        self.pending = collections.deque()
        self.records = {}
        self.stats = collections.Counter()

    @property
    def debt(self):
        return (sum(charge.unpaid for charge in self.pending)
                + sum(charge.unpaid for charge in self.records.values()))

    def within_allowance(self):
        return self.debt <= self.build.output_allowance

    def oldest(self):
        for charge in list(self.records.values()) + list(self.pending):
            if charge.unpaid:
                return charge
        return None

    def change(self, tag, beats, kind):
        """Apply a lowering or settlement and return the charge it met, if any."""
        charge = self.records.get(tag)
        if charge is None:
            self.stats[f"{kind}_after_paid"] += 1
            return None
        before = charge.unpaid
        charge.beats = beats
        refund = before - charge.unpaid
        self.stats[f"{kind}_unpaid"] += 1
        self.stats["refunded_beats"] += refund
        if charge.paid and refund:
            self.stats["refund_after_part_paid"] += 1
        return charge

    def step(self, accepted, accepted_last, stage3=None, lower=None, settle=None):
        """Charges after one cycle.

        stage3 is (tag, diverted) of a last beat at stage 3, lower is a tag
        and settle a (tag, beats) pair.
        """
        build = self.build

        # Given-up cycle
        target = None if accepted else self.oldest()

        # Lowering and settlement
        self.stats["lower_with_settle"] += int(lower is not None and settle is not None)
        met = []
        if lower is not None:
            met.append(self.change(lower, build.header_beats, "lower"))
        if settle is not None:
            met.append(self.change(settle[0], settle[1], "settle"))

        # The repayment goes to the oldest unpaid charge as the cycle starts.
        # When an event of the same cycle leaves that charge paid, it is lost
        # rather than passed on, so the input errs towards withholding.
        if target is not None:
            if any(charge is target for charge in met):
                self.stats["event_with_repayment"] += 1
            if target.unpaid:
                target.paid += 1
            else:
                self.stats["repayment_lost"] += 1
                self.stats["repayment_lost_before_younger"] += int(self.oldest() is not None)
        for tag in [tag for tag, charge in self.records.items() if not charge.unpaid]:
            del self.records[tag]

        # Stage 3 takes the oldest pending charge
        if stage3 is not None:
            tag, diverted = stage3
            assert self.pending, "last beat at stage 3 with no pending charge"
            self.stats["two_pending"] += int(len(self.pending) == 2)
            charge = self.pending.popleft()
            self.stats["pending_repaid"] += int(charge.paid > 0)
            if diverted:
                self.stats["diverted_refund"] += int(charge.unpaid > 0)
            elif charge.unpaid:
                assert tag not in self.records, f"tag {tag} charged twice"
                charge.tag = tag
                self.records[tag] = charge
            else:
                self.stats["paid_before_stage3"] += 1

        if accepted_last:
            self.pending.append(Charge(build.report_beats_max))
