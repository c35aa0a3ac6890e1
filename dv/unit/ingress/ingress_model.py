# ============================================================================
# ingress_model.py : ingress reference model from the interface document
# ============================================================================

import dataclasses

LINE_BYTES = 64
TAIL_BYTES = 63
POS_BITS = 14
LENGTH_BITS = 14
CARRY_BITS = 6
GEN_BITS = 64
USER_BITS = 66
FULL_SEQ = 0xFFFFFFFF

COUNTERS = ("PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES", "BUCKET_HITS",
            "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES", "DRAM_READS", "DRAM_ERRORS",
            "MATCHES", "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS", "OVERSIZE_PACKETS",
            "PROTOCOL_FAULTS", "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED", "INPUT_STALLS")
COUNT_STEP_BITS = 7
CAUSE_PROTOCOL_FAULT = 3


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

    @property
    def history_bytes(self):
        return 15 if self.classes == 8 else 3

    @property
    def header_beats(self):
        return -(-16 // self.beat_bytes)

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

    # Packed layouts, most significant field first
    def meta_fields(self):
        return [("tag", self.tag_bits), ("offset", POS_BITS), ("count", self.count_bits),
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
                ("first_match", 1), ("gap", 1), ("first_line", self.line_bits),
                ("user", USER_BITS)]

    def end_fields(self):
        return [("length", LENGTH_BITS), ("oversize", 1)]


BUILDS = {
    32: Build("large", 32, 8, 4096, 512, 1024, 9216, 64),
    8: Build("small", 8, 8, 1024, 128, 512, 9216, 32),
    4: Build("layout", 4, 2, 16, 16, 32, 1024, 16),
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


class IngressModel:
    """Expected port activity for packets in acceptance order."""

    def __init__(self, build):
        self.build = build
        self.contexts = {}
        self.next_tag = 0
        self.next_line = 0
        self.window = []
        self.tails = []
        self.writes = []
        self.starts = []
        self.ends = []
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

    def packet(self, accepted):
        build = self.build
        beats = accepted.beats
        first = beats[0]
        tag = self.next_tag
        tail_line = self.next_line

        # Flow context at the first beat
        tracked = first.stream and first.flow < build.flows
        carried = b""
        gap = False
        if tracked:
            context = self.contexts.setdefault(first.flow, Context())
            if context.valid and context.expected == first.seq:
                carried = context.carried
            elif context.valid:
                gap = True

        # Beats
        payload = bytearray()
        oversize = False
        for index, beat in enumerate(beats):
            taken, fault = self.beat_bytes(beat, first)
            room = build.largest_packet - len(payload)
            kept = taken[:max(0, room)]
            if len(kept) < len(taken):
                oversize = True
            offset = len(payload)
            self.window.append({
                "tag": tag, "offset": offset, "count": len(kept), "first": index == 0,
                "last": beat.last, "carried": len(carried), "map": accepted.filter_map,
                "data": kept, "carry": carried[-build.history_bytes:] if index == 0 else None,
            })
            if kept:
                line = (tail_line + 1 + offset // LINE_BYTES) % build.history_lines
                position = (offset % LINE_BYTES) // build.beat_bytes
                self.writes.append({"line": line, "beat": position, "data": kept})
            payload += kept
            self.fault_beats += int(fault)

        # History and packet table
        line_data = bytes(LINE_BYTES - len(carried)) + carried
        self.tails.append({"line": tail_line, "data": line_data})
        self.starts.append({
            "tag": tag, "generation": accepted.generation, "group_mask": first.groups,
            "carried": len(carried), "first_match": int(accepted.first_match), "gap": int(gap),
            "first_line": tail_line, "user": first.user,
        })
        self.ends.append({"tag": tag, "length": len(payload), "oversize": int(oversize)})

        # Context after the packet
        if tracked:
            context.valid = not oversize
            context.expected = (first.seq + len(payload)) & FULL_SEQ
            context.carried = (carried + bytes(payload))[-TAIL_BYTES:]

        lines = 1 + -(-len(payload) // LINE_BYTES)
        self.next_line = (self.next_line + lines) % build.history_lines
        self.next_tag = (self.next_tag + 1) % build.tags
        self.counts["PACKETS_IN"] += 1
        self.counts["BYTES_IN"] += len(payload)
        self.counts["SEQUENCE_GAPS"] += int(gap)
        self.counts["OVERSIZE_PACKETS"] += int(oversize)
        self.counts["PROTOCOL_FAULTS"] = self.fault_beats
