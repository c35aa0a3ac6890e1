# ============================================================================
# dmsn_reassembly.py : reference model of the TCP reassembly buffer
# ============================================================================

import dataclasses

from dmsn_model import HOLD_WINDOW_RESET, SEQ_HALF, seq_after, seq_distance

LINE_BYTES = 64
HOLD_LIMIT_RESET = 4096
HOLD_DECISION_STAGE = 3
RELEASE_DECISION_STAGE = 4
HOLD_ADMIT_DESCRIPTORS = 2

# Fate of a port segment at its hold decision
SCAN = "scan"
HOLD = "hold"
JOIN = "join"
REFUSE_JOIN = "refuse_join"

# Release kinds
FILL = "fill"
FLUSH = "flush"

COUNTER_NAMES = ("HELD_SEGMENTS", "RELEASED_SEGMENTS", "FLUSHED_SEGMENTS", "REFUSED_HOLDS")


def lines_of(length):
    return -(-length // LINE_BYTES)


@dataclasses.dataclass
class Segment:
    """A port segment from its first beat until it enters the scanner."""
    number: int
    flow: int
    seq: int
    stream: bool
    groups: int
    zero: bool
    first_cycle: int
    last_cycle: int = None
    taken: object = None
    fate: str = None
    held: bool = False
    release: str = None
    group: int = None
    floating: bool = False
    generations: tuple = (0,)
    first_match: bool = False
    expected: object = None

    @property
    def complete(self):
        return self.taken is not None

    @property
    def lines(self):
        return lines_of(len(self.taken.payload)) if self.complete else 0


@dataclasses.dataclass
class Hole:
    flow: int
    start: int
    tcp_end: int
    created: int
    segments: list = dataclasses.field(default_factory=list)
    release: str = None
    decision: int = None
    floating: bool = False
    group: int = None


class Reassembly:
    """Hole table, admission, releases and scanner order of the reassembly buffer.

    Port segments are given in acceptance order, at their first and last beat.
    Each call returns the segments that enter the scanner as a result, in
    scanner order, with their Expected filled in once their last beat is in.
    """

    def __init__(self, model):
        self.model = model
        self.build = model.build
        self.largest_lines = self.build.largest_packet // LINE_BYTES
        self.packet_state = lambda: ((0,), False)
        self.reset()

    def reset(self):
        self.enabled = False
        self.window = HOLD_WINDOW_RESET
        self.limit = HOLD_LIMIT_RESET
        self.holes = {}
        self.open = None
        self.groups = 0
        self.expired = {}
        self.counters = dict.fromkeys(COUNTER_NAMES, 0)
        self.warnings = []
        self.model.reassembly = False
        self.model.hold_window = self.window

    # ---------------------------------------------------------------- settings

    def configure(self, enabled=None, window=None, limit=None, cycle=0):
        """Apply register writes; turning reassembly off flushes every entry."""
        if window is not None:
            self.window = window & 0x7FFFFFFF
            self.model.hold_window = self.window
        if limit is not None:
            self.limit = limit & 0xFFFFFFFF
        if enabled is not None:
            self.enabled = bool(enabled)
            self.model.reassembly = self.enabled
            if not self.enabled:
                for hole in self.holes.values():
                    if hole.release is None:
                        self.start_release(hole, FLUSH, cycle)
        return self.advance(cycle)

    # ---------------------------------------------------------------- status

    def holding(self, flow=None):
        """Segments in the buffer, of one flow or of all."""
        holes = self.holes.values() if flow is None else [self.holes.get(flow)]
        return [s for hole in holes if hole for s in hole.segments]

    def status(self):
        segments = self.holding()
        return {"lines": sum(s.lines for s in segments), "descriptors": len(segments),
                "entries": len(self.holes)}

    def status_word(self):
        status = self.status()
        return status["lines"] | (status["descriptors"] << 16) | (status["entries"] << 25)

    def room(self):
        status = self.status()
        free_lines = self.build.held_lines - status["lines"]
        free_descriptors = self.build.held_descriptors - status["descriptors"]
        return (free_lines >= 2 * self.largest_lines
                and free_descriptors >= HOLD_ADMIT_DESCRIPTORS)

    # ---------------------------------------------------------------- port side

    def first_beat(self, segment, cycle):
        entering = self.advance(cycle)
        segment.first_cycle = cycle
        self.open = segment
        fate = self.classify(segment)
        segment.fate = fate
        hole = self.holes.get(segment.flow)
        if fate == SCAN:
            entering.append(self.emit(segment))
        elif fate == HOLD:
            if hole is None:
                hole = Hole(segment.flow, segment.seq, segment.seq, cycle + HOLD_DECISION_STAGE)
                self.holes[segment.flow] = hole
            hole.segments.append(segment)
            self.counters["HELD_SEGMENTS"] += 1
        elif fate == JOIN:
            hole.segments.append(segment)
        else:
            hole.segments.append(segment)
            self.counters["REFUSED_HOLDS"] += 1
            self.start_release(hole, FLUSH, cycle + HOLD_DECISION_STAGE)
        return entering

    def last_beat(self, segment, taken, cycle):
        segment.last_cycle = cycle
        segment.taken = taken
        self.open = None
        hole = self.holes.get(segment.flow)
        if segment.fate == SCAN:
            self.scan(segment)
            if hole is not None and hole.release is None and self.enabled:
                context = self.model.flows[segment.flow]
                if not context.valid or seq_after(context.expected, hole.start):
                    self.start_release(hole, FLUSH, cycle + RELEASE_DECISION_STAGE)
                elif context.expected == hole.start:
                    self.start_release(hole, FILL, cycle + RELEASE_DECISION_STAGE)
        elif segment.fate == HOLD:
            hole.tcp_end = taken.end
        return self.advance(cycle)

    def classify(self, segment):
        build = self.build
        if not (segment.stream and segment.flow < build.flows):
            return SCAN
        hole = self.holes.get(segment.flow)

        # A flow whose held segments are being released keeps its order,
        # also after reassembly has been turned off
        if hole is not None and hole.release is not None:
            return SCAN if segment.zero else JOIN
        if not self.enabled:
            return SCAN
        self.check_timeout(segment, hole)
        context = self.model.flows[segment.flow]
        if not context.valid or segment.seq == context.expected or segment.zero:
            return SCAN
        ahead = seq_distance(segment.seq, context.expected)
        if ahead >= SEQ_HALF:
            return SCAN
        if hole is not None:
            if ahead <= self.window and segment.seq == hole.tcp_end and self.room():
                return HOLD
            return REFUSE_JOIN
        if ahead > self.window:
            return SCAN
        if len(self.holes) < build.hole_entries and self.room():
            return HOLD
        self.counters["REFUSED_HOLDS"] += 1
        return SCAN

    def check_timeout(self, segment, hole):
        # The age scan visits one entry a cycle, so a timeout is decided
        # anywhere in a span of the hole table's size after HOLD_LIMIT. A
        # segment of the flow accepted in that span can be scanned before or
        # after the flush, and the model cannot tell which.
        created = hole.created if hole is not None else self.expired.get(segment.flow)
        if created is None:
            return
        age = segment.first_cycle - created
        if self.limit - 2 <= age <= self.limit + self.build.hole_entries + 10:
            self.warnings.append(f"segment {segment.number} of flow {segment.flow} accepted "
                                 f"{age} cycles after its hole was made, within the timeout "
                                 f"span")

    # ---------------------------------------------------------------- releases

    def start_release(self, hole, kind, decision, floating=False):
        hole.release = kind
        hole.decision = decision
        hole.floating = floating

    def advance(self, cycle):
        """Time out old entries and send every decided release whose segments are all in."""
        for hole in self.holes.values():
            busy = self.open is not None and self.open.flow == hole.flow
            if hole.release is None and cycle - hole.created > self.limit and not busy:
                self.start_release(hole, FLUSH, cycle - 1, floating=True)
                self.expired[hole.flow] = hole.created
        # A release is read only once ingress is quiet, so a segment accepted
        # before its decision is scanned first and may start a release of its own
        before = self.open.first_cycle if self.open is not None else None
        ready = [hole for hole in self.holes.values()
                 if hole.release is not None and hole.decision < cycle
                 and all(s.complete for s in hole.segments)
                 and (before is None or before > hole.decision)]
        pending = [hole for hole in self.holes.values()
                   if hole.release is not None and hole not in ready]
        entering = []

        # Releases pending together may enter in either order
        group = next((hole.group for hole in ready if hole.group is not None), None)
        if group is None and ready and len(ready) + len(pending) > 1:
            self.groups += 1
            group = self.groups
        for hole in pending:
            hole.group = group if ready else hole.group
        for hole in ready:
            del self.holes[hole.flow]
            name = "RELEASED_SEGMENTS" if hole.release == FILL else "FLUSHED_SEGMENTS"
            for segment in hole.segments:
                segment.held = True
                segment.release = hole.release
                segment.group = group
                segment.floating = hole.floating
                self.counters[name] += 1
                entering.append(self.emit(segment))
                self.scan(segment)
        return entering

    # ---------------------------------------------------------------- scanner entry

    def emit(self, segment):
        segment.generations, segment.first_match = self.packet_state()
        return segment

    def scan(self, segment):
        segment.expected = self.model.enter(segment.taken, segment.generations,
                                            segment.first_match, held=segment.held)


def schedule(model, arrivals, window=HOLD_WINDOW_RESET, limit=HOLD_LIMIT_RESET,
             enabled=True):
    """Scanner order of port segments given as (beats, first cycle, last cycle).

    Returns the segments in the order they enter the scanner, and the
    reassembly model, which still holds the segments not yet released.
    """
    reassembly = Reassembly(model)
    reassembly.configure(enabled, window, limit)
    order = []
    last = 0
    for number, (beats, first, last) in enumerate(arrivals):
        head = beats[0]
        segment = Segment(number, head.flow, head.seq, head.stream, head.groups,
                          head.last and not head.keep & 1, first)
        order += reassembly.first_beat(segment, first)
        order += reassembly.last_beat(segment, model.port(beats), last)
    order += reassembly.advance(last + RELEASE_DECISION_STAGE + 1)
    return order, reassembly
