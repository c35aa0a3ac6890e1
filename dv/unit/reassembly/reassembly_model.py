# ============================================================================
# reassembly_model.py : held-segment buffer and ingress sequence rules
# ============================================================================

import dataclasses

from dmsn_tb import Layout

LINE_BYTES = 64
SEQ_MASK = 0xFFFFFFFF
HALF = 1 << 31
USER_FLOW_BITS = 16
LENGTH_BITS = 14

HOLE_HOLD = 0
HOLE_JOIN = 1
HOLE_REFUSE_JOIN = 2

# Holds of segments classed before reassembly was turned off can arrive this
# many cycles after it, so the flush-all outlasts the off cycles by as many
LATE_HOLD_CYCLES = 3


def clog2(value):
    return (value - 1).bit_length()


@dataclasses.dataclass(frozen=True)
class Build:
    name: str
    beat_bytes: int
    flows: int
    held_lines: int
    held_descriptors: int
    hole_entries: int
    largest_packet: int

    @property
    def flow_bits(self):
        return clog2(self.flows)

    @property
    def line_bits(self):
        return clog2(self.held_lines)

    @property
    def descriptor_bits(self):
        return clog2(self.held_descriptors)

    @property
    def hole_bits(self):
        return clog2(self.hole_entries)

    @property
    def count_bits(self):
        return self.beat_bytes.bit_length()

    @property
    def largest_lines(self):
        return self.largest_packet // LINE_BYTES

    @property
    def admit_lines(self):
        return 2 * self.largest_lines

    # Ingress spaces packets by the report header's beats, and by at least
    # two cycles while reassembly is on
    @property
    def withhold(self):
        return max(-(-16 // self.beat_bytes), 2)

    # Packed layouts, most significant field first
    def user(self):
        return Layout([("eos", 1), ("group_mask", 16), ("stream", 1), ("seq", 32),
                       ("flow", USER_FLOW_BITS)])

    def hold(self):
        return Layout([("op", 2), ("found", 1), ("entry", self.hole_bits), ("user", 66)])

    def write(self):
        return Layout([("last", 1), ("data", 8 * self.beat_bytes), ("count", self.count_bits),
                       ("length", LENGTH_BITS), ("cut", 1), ("tcp_end", 32)])

    def release_request(self):
        return Layout([("fill", 1), ("entry", self.hole_bits)])

    def view(self):
        return Layout([("releasing", 1), ("start", 32), ("tcp_end", 32)])

    def release_beat(self):
        return Layout([("data", 8 * self.beat_bytes), ("keep", self.beat_bytes), ("last", 1),
                       ("cut", 1), ("fill", 1), ("user", 66)])

    def status(self):
        return Layout([("lines", self.line_bits + 1), ("descriptors", self.descriptor_bits + 1),
                       ("entries", self.hole_bits + 1)])

    def config(self):
        return Layout([("scan_enable", 1), ("first_match_mode", 1), ("engine_enable", 1),
                       ("table_base", 64), ("table_base1", 64), ("ring_base", 64),
                       ("ring_size_log2", 5), ("ring_producer", 16), ("chain_limit", 8),
                       ("drain_gen", 64), ("reassembly_enable", 1), ("hold_window", 32),
                       ("hold_limit", 32), ("scrub_enable", 1), ("police_enable", 16),
                       ("police_rate", 16 * 16), ("police_burst", 16 * 8)])


BUILDS = {
    12: Build("large", 32, 4096, 2048, 256, 64, 9216),
    10: Build("small", 8, 1024, 1024, 64, 16, 9216),
    4: Build("layout", 4, 16, 64, 8, 4, 1024),
}


def build_of(dut):
    return BUILDS[len(dut.ingress_reassembly_lookup_flow)]


# ============================================================================
# Segments
# ============================================================================

@dataclasses.dataclass
class Segment:
    """A TCP segment as it arrives at the port."""
    flow: int
    seq: int
    payload: bytes
    stream: bool = True
    groups: int = 0xFFFF
    empty_last: bool = False

    @property
    def tcp_end(self):
        return (self.seq + len(self.payload)) & SEQ_MASK

    @property
    def zero(self):
        return not self.payload

    def kept(self, build):
        return self.payload[:build.largest_packet]

    def cut(self, build):
        return len(self.payload) > build.largest_packet

    def user_fields(self):
        return {"flow": self.flow, "seq": self.seq, "stream": int(self.stream),
                "group_mask": self.groups}

    def beats(self, build):
        """(data, count, last) of each beat, counts of zero past the cut."""
        size = build.beat_bytes
        chunks = [self.payload[i:i + size] for i in range(0, len(self.payload), size)] or [b""]
        if self.empty_last and self.payload:
            chunks.append(b"")
        out = []
        offset = 0
        for index, chunk in enumerate(chunks):
            count = len(chunk) if offset < build.largest_packet else 0
            offset += len(chunk)
            out.append((chunk, count, index == len(chunks) - 1))
        return out


def seq_distance(a, b):
    return (a - b) & SEQ_MASK


def scanned_context(context, segment, build, window):
    """Flow context after a scanned segment, from the reassembly table."""
    end = segment.tcp_end
    if segment.cut(build):
        return None
    if context is None:
        return end
    ahead = seq_distance(segment.seq, context)
    if ahead == 0:
        return end
    if segment.zero:
        return context
    behind = seq_distance(context, segment.seq)
    if 1 <= ahead <= window:
        return end
    if 1 <= behind <= window:
        return end if 0 < seq_distance(end, context) < HALF else context
    return end


# ============================================================================
# Buffer model
# ============================================================================

@dataclasses.dataclass
class Entry:
    flow: int
    start: int
    tcp_end: int
    created: int
    segments: list
    releasing: bool = False
    flush: bool = False


class ReassemblyModel:
    """Hole table, admission accounting and released segment lists."""

    def __init__(self, build):
        self.build = build
        self.reset()

    def reset(self):
        self.entries = {}
        self.lines_in_use = 0
        self.lines_reserved = 0
        self.descriptors = 0
        self.open_lines = 0
        self.off_history = [False] * LATE_HOLD_CYCLES

    # ---------------------------------------------------------------- flush-all

    def clock_edge(self, enable, cycle):
        """Apply the flush-all of the edge that ends the given cycle.

        Every entry valid before the edge and not releasing is flushed while
        reassembly is off or was off in one of the last LATE_HOLD_CYCLES
        edges. An entry created at this edge is flushed from the next one.
        Returns the entries flushed.
        """
        flush = not enable or any(self.off_history)
        self.off_history = self.off_history[1:] + [not enable]
        if not flush:
            return []
        flushed = [index for index, entry in self.entries.items()
                   if not entry.releasing and entry.created < cycle]
        for index in flushed:
            self.entries[index].releasing = True
            self.entries[index].flush = True
        return flushed

    # ---------------------------------------------------------------- views

    def lookup(self, flow):
        for index, entry in self.entries.items():
            if entry.flow == flow:
                return index
        return None

    def lines_free(self):
        return self.build.held_lines - self.lines_in_use - self.lines_reserved

    def room_append(self):
        return (self.lines_free() >= self.build.admit_lines
                and self.build.held_descriptors - self.descriptors >= 2)

    def room_new(self):
        return self.room_append() and len(self.entries) < self.build.hole_entries

    def free_entry(self):
        return min(set(range(self.build.hole_entries)) - set(self.entries))

    def releasing(self):
        return any(entry.releasing for entry in self.entries.values())

    def status(self):
        return {"lines": self.lines_in_use, "descriptors": self.descriptors,
                "entries": len(self.entries)}

    # ---------------------------------------------------------------- holds

    def hold(self, op, found, index, segment, cycle):
        """Apply a hold request; returns the entry the segment went to."""
        build = self.build
        if op == HOLE_HOLD and not found:
            assert self.room_new(), "model: new hold without room"
            index = self.free_entry()
            self.entries[index] = Entry(segment.flow, segment.seq, segment.seq, cycle, [])
        elif op == HOLE_HOLD:
            assert self.room_append(), "model: append without room"
        else:
            assert self.lines_free() >= build.largest_lines, "model: join without its reserve"
            assert self.descriptors < build.held_descriptors, "model: join without a descriptor"
        entry = self.entries[index]
        entry.segments.append(segment)
        if op == HOLE_REFUSE_JOIN and not entry.releasing:
            entry.releasing = True
            entry.flush = True
        self.descriptors += 1
        self.lines_reserved += build.largest_lines
        self.open_lines = 0
        return index

    def store_line(self):
        self.lines_reserved -= 1
        self.lines_in_use += 1
        self.open_lines += 1

    def segment_end(self, index, segment, op):
        self.lines_reserved -= self.build.largest_lines - self.open_lines
        if op == HOLE_HOLD:
            self.entries[index].tcp_end = segment.tcp_end

    def start_release(self, index, fill):
        entry = self.entries[index]
        if not entry.releasing:
            entry.releasing = True
            entry.flush = not fill

    # ---------------------------------------------------------------- releases

    def released(self, index, segment):
        """A released segment left; returns its entry's release kind."""
        entry = self.entries[index]
        held = entry.segments.pop(0)
        assert held is segment
        lines = -(-len(segment.kept(self.build)) // LINE_BYTES)
        self.lines_in_use -= lines
        self.descriptors -= 1
        if not entry.segments:
            del self.entries[index]
