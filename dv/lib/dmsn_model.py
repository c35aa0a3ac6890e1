# ============================================================================
# dmsn_model.py : transaction-level reference model of the scanner
# ============================================================================

import dataclasses

from dmsn_tables import (ALL_ONES, CLASS_CONSTANT, FILTER_FIELD, FILTER_WIDTH, FLAG_COMMIT,
                         FLAG_FAMILY_B, FLAG_NEW_ROW, FLAG_NOCASE, FLAG_ROW_UNLINK, NO_ROW,
                         OP_ADD, OP_INSERT, OP_REBUILD, OP_SWAP, OP_UNLINK, bucket_hash, fold,
                         key_placement, keyed_tables)

REPORT_CAP = 16
HEADER_BYTES = 16
ENTRY_BYTES = 4
CARRY_BYTES = 63

# Policing: levels in 2^-16 candidates, rates in level units per byte
GROUPS = 16
LEVEL_ONE = 1 << 16
POLICE_OPEN = "open"
POLICE_CHARGED = "charged"
POLICE_DROPPED = "dropped"
POLICE_COUNTERS = ("POLICED_PACKETS", *(f"DROPPED_{g}" for g in range(GROUPS)))
FILTER_WORD_SHIFT = 5

# Sequence arithmetic, modulo 2^32
SEQ_MASK = 0xFFFFFFFF
SEQ_HALF = 1 << 31
HOLD_WINDOW_RESET = 0xFFFF


def seq_distance(later, earlier):
    """How far later lies past earlier, modulo 2^32."""
    return (later - earlier) & SEQ_MASK


def seq_after(later, earlier):
    return 0 < seq_distance(later, earlier) < SEQ_HALF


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

    def user(self):
        eos = self.last if self.eos is None else self.eos
        return (self.flow | (self.seq << 16) | (int(self.stream) << 48)
                | (self.groups << 49) | (int(eos) << 65))


@dataclasses.dataclass
class Match:
    end: int
    sig_id: int
    record: int
    add_gen: int
    delete_gen: int
    group: int


@dataclasses.dataclass
class Policing:
    """What a packet took from the policing registers when it entered."""
    mode: str
    group: int = None
    rate: int = 0
    burst: int = 0
    fresh: bool = False


@dataclasses.dataclass
class Expected:
    """Everything about one packet that does not depend on its generation."""
    index: int
    flow: int
    seq: int
    stream: bool
    groups: int
    payload: bytes
    carried: bytes
    gap: bool
    oversize: bool
    faults: int
    matches: list = dataclasses.field(default_factory=list)
    scan_error: bool = False
    candidates: int = 0
    bucket_hits: int = 0
    lookups: int = 0
    generations: tuple = (0,)
    first_match: bool = False
    held: bool = False
    police: Policing = None
    policed: bool = False
    hits: int = 0
    kept: int = 0
    dropped: int = 0
    unpoliced: list = dataclasses.field(default_factory=list)
    unpoliced_error: bool = False
    loose: bool = False

    def user(self):
        return self.flow | (self.seq << 16) | (int(self.stream) << 48) | (self.groups << 49)

    @property
    def every_match(self):
        """Matches of every hit, as with policing off."""
        return self.matches + self.unpoliced

    def listed(self, generation, every=False):
        """Sorted matches live for a generation and enabled by the group mask."""
        matches = self.every_match if every else self.matches
        live = [m for m in matches
                if m.add_gen <= generation < m.delete_gen and (self.groups >> m.group) & 1]
        return sorted(live, key=lambda m: m.end)

    def report(self, generation, every=False):
        """Count, overflow and the full sorted list for one generation."""
        live = self.listed(generation, every)
        cap = 1 if self.first_match else REPORT_CAP
        return min(cap, len(live)), len(live) > cap, live


@dataclasses.dataclass
class Taken:
    """One packet as ingress takes it at the port, before the flow stage."""
    flow: int
    seq: int
    stream: bool
    groups: int
    payload: bytes
    length: int
    faults: int
    oversize: bool
    zero: bool

    @property
    def end(self):
        """TCP end of the segment, counting bytes past an oversize cut."""
        return (self.seq + self.length) & SEQ_MASK


class FlowContext:
    def __init__(self):
        self.valid = False
        self.expected = 0
        self.carried = b""


class Model:
    def __init__(self, build, table, chain_limit=4):
        self.build = build
        self.table = table
        self.chain_limit = chain_limit
        self.flows = [FlowContext() for _ in range(build.flows)]
        self.packets = 0
        self.class_order = sorted(range(build.classes), key=lambda c: build.class_lengths[c])
        self.reassembly = False
        self.hold_window = HOLD_WINDOW_RESET
        self.reset_police()

    def reset(self):
        self.flows = [FlowContext() for _ in range(self.build.flows)]
        self.reassembly = False
        self.hold_window = HOLD_WINDOW_RESET
        self.reset_police()

    # ------------------------------------------------------------ policing

    def reset_police(self):
        self.police_enable = 0
        self.police_rate = [0] * GROUPS
        self.police_burst = [0] * GROUPS
        self.police_level = [0] * GROUPS
        self.police_fresh = [False] * GROUPS
        self.police_counts = dict.fromkeys(POLICE_COUNTERS, 0)

        # The initialization sweep rewrites every filter word
        self.failing_words = set()

    def set_police(self, enable=None, rates=None, bursts=None):
        """Register writes, applied to the packets that enter after them.

        rates and bursts take a list of 16 or a dict of group to value.
        """
        if enable is not None:
            enable &= (1 << GROUPS) - 1
            rising = enable & ~self.police_enable
            for group in range(GROUPS):
                if (rising >> group) & 1:
                    self.police_fresh[group] = True
            self.police_enable = enable
        for values, target, mask in ((rates, self.police_rate, 0xFFFF),
                                     (bursts, self.police_burst, 0xFF)):
            if values is None:
                continue
            pairs = values.items() if isinstance(values, dict) else enumerate(values)
            for group, value in pairs:
                target[group] = value & mask

    def sample_police(self, groups):
        """Policing of a packet whose first beat is taken now."""
        if not groups:
            return Policing(POLICE_DROPPED)
        shared = groups & self.police_enable
        if not shared:
            return Policing(POLICE_OPEN)
        group = (shared & -shared).bit_length() - 1
        fresh = self.police_fresh[group]
        self.police_fresh[group] = False
        return Policing(POLICE_CHARGED, group, self.police_rate[group],
                        self.police_burst[group], fresh)

    def police_counters(self):
        return dict(self.police_counts)

    def charge(self, packet, beats):
        """Keep or drop every hit of a packet's beats, given as (bytes, hits, failing).

        Returns one flag per hit, in the order given.
        """
        police = packet.police
        hits = sum(len(found) for _, found, _ in beats)
        packet.hits = hits
        if police.mode == POLICE_OPEN:
            packet.kept = hits
            return [True] * hits
        if police.mode == POLICE_DROPPED:
            return [False] * hits

        group = police.group
        ceiling = police.burst * LEVEL_ONE
        level = ceiling if police.fresh else min(self.police_level[group], ceiling)
        decisions = []
        for count, found, failing in beats:
            level = min(level + police.rate * count, ceiling)
            if failing:
                decisions += [True] * len(found)
                continue
            for _ in found:
                keep = level >= LEVEL_ONE
                if keep:
                    level -= LEVEL_ONE
                decisions.append(keep)
        self.police_level[group] = level

        packet.kept = sum(decisions)
        packet.dropped = hits - packet.kept
        packet.policed = packet.dropped > 0
        self.police_counts["POLICED_PACKETS"] += packet.policed
        self.police_counts[f"DROPPED_{group}"] += packet.dropped
        return decisions

    # ------------------------------------------------------------ beat rules

    def take(self, beats):
        """Payload bytes and fault counts of one packet's beats."""
        full = (1 << self.build.beat_bytes) - 1
        first = beats[0]
        payload = bytearray()
        faults = 0
        for beat in beats:
            fault = False
            if not beat.last:
                if beat.keep != full:
                    fault = True
                else:
                    payload += beat.data
            else:
                count = 0
                while count < self.build.beat_bytes and (beat.keep >> count) & 1:
                    count += 1
                if beat.keep != (1 << count) - 1:
                    fault = True
                payload += beat.data[:count]
            if (beat.flow, beat.seq, beat.stream, beat.groups) != (
                    first.flow, first.seq, first.stream, first.groups):
                fault = True
            if beat.eos is not None and beat.eos != beat.last:
                fault = True
            if beat is first and first.stream and first.flow >= self.build.flows:
                fault = True
            faults += fault
        return bytes(payload), faults

    # ------------------------------------------------------------ flow context

    def port(self, beats):
        """Take one packet's beats at the port."""
        first = beats[0]
        payload, faults = self.take(beats)
        largest = self.build.largest_packet
        zero = first.last and not first.keep & 1
        return Taken(first.flow, first.seq, first.stream, first.groups, payload[:largest],
                     len(payload), faults, len(payload) > largest, zero)

    def tracked(self, taken):
        return taken.stream and taken.flow < self.build.flows

    def accept(self, beats, generations=(0,), first_match=False, police=None):
        """Run one packet through the flow stage and the scan."""
        return self.enter(self.port(beats), generations, first_match, police=police)

    def enter(self, taken, generations=(0,), first_match=False, held=False, police=None):
        """Class a packet at scanner entry, update its flow context and scan it.

        police is the sample taken when the packet's first beat was accepted,
        and is taken here when not given.
        """
        if police is None:
            police = self.sample_police(taken.groups)
        carried = b""
        gap = False
        if self.tracked(taken):
            context = self.flows[taken.flow]
            if self.reassembly and context.valid and taken.seq != context.expected:
                gap = True
                self.forward_only(context, taken)
            else:
                if context.valid and taken.seq == context.expected:
                    carried = context.carried
                elif context.valid:
                    gap = True
                context.valid = not taken.oversize
                context.expected = (taken.seq + len(taken.payload)) & SEQ_MASK
                context.carried = (carried + taken.payload)[-CARRY_BYTES:]

        expected = Expected(self.packets, taken.flow, taken.seq, taken.stream, taken.groups,
                            taken.payload, carried, gap, taken.oversize, taken.faults,
                            generations=tuple(generations), first_match=first_match, held=held,
                            police=police)
        self.packets += 1
        self.scan(expected)
        return expected

    def forward_only(self, context, taken):
        """Context rules with reassembly on for a valid context and a sequence gap.

        A zero-byte segment and a segment behind that ends at or before the
        expected sequence leave the context alone. One behind that ends after
        it restarts the context at its end, and every other one (ahead but not
        held, released, or farther than the window) restarts it as in release
        1.1. A cut packet leaves the context invalid when it restarts it, and
        alone when the row leaves it unchanged.
        """
        behind = seq_distance(context.expected, taken.seq)
        if taken.zero:
            restart = False
        elif 0 < behind <= self.hold_window:
            restart = seq_after(taken.end, context.expected)
        else:
            restart = True
        if restart:
            context.expected = taken.end
            context.carried = taken.payload[-CARRY_BYTES:]
            context.valid = not taken.oversize

    # ------------------------------------------------------------ scan

    def scan(self, packet):
        build = self.build
        table = self.table
        text = packet.carried + packet.payload
        folded = fold(text)
        carried = len(packet.carried)
        lengths = build.class_lengths
        field_mask = build.segment_bits - 1
        filters = [table.filters[table.map[c]] for c in range(build.classes)]
        failing_words = self.failing_words
        shifts = [FILTER_FIELD * j for j in range(8)]

        # One hash chain per family in use, each probing the classes of its family.
        # A chain hashes no further back than its longest class.
        chains = []
        for family in sorted({table.family[table.map[c]] for c in range(build.classes)}):
            stops = {}
            for c in range(build.classes):
                if table.family[table.map[c]] == family:
                    stops.setdefault(lengths[c] - 1, []).append(c)
            reach = max(stops) + 1
            chains.append((keyed_tables(table.keys[family]), [stops.get(distance, ())
                                                              for distance in range(reach)],
                           reach))

        # Hits and failing probes per beat. A window reaching before the carried
        # bytes is not hashed here, so a failing word that only such a window
        # reads is not seen.
        width = build.beat_bytes
        payload_length = len(packet.payload)
        beats = [[min(width, payload_length - start), [], False]
                 for start in range(0, payload_length, width)]
        for position in range(carried, len(text)):
            beat = beats[(position - carried) // width]
            for tables, stops, reach in chains:
                value = 0
                for distance in range(min(reach, position + 1)):
                    value ^= tables[distance][folded[position - distance]]
                    for c in stops[distance]:
                        segments = filters[c]
                        hit = True
                        for j, shift in enumerate(shifts):
                            index = (value >> shift) & field_mask
                            if failing_words and (table.map[c], j,
                                                  index >> FILTER_WORD_SHIFT) in failing_words:
                                beat[2] = True
                                continue
                            if not (segments[j] >> index) & 1:
                                hit = False
                                if not failing_words:
                                    break
                        if hit:
                            beat[1].append((position, c, value))
        for beat in beats:
            beat[1].sort(key=lambda found: found[:2])

        # Kept hits are verified, dropped ones only feed the loose check
        decisions = iter(self.charge(packet, beats))
        seen = set()
        unpoliced = set()
        for _, found, _ in beats:
            for position, c, value in found:
                if next(decisions):
                    self.candidate(packet, text, position, c, value, seen)
                else:
                    self.candidate(packet, text, position, c, value, unpoliced, kept=False)
        packet.unpoliced = [m for m in packet.unpoliced if (m.record, m.end) not in seen]

    def candidate(self, packet, text, position, class_index, value, seen, kept=True):
        """Look up one hit. A dropped hit only lists its matches in packet.unpoliced."""
        build = self.build
        table = self.table
        length = build.class_lengths[class_index]
        packet.candidates += kept
        folded_hash = (value >> FILTER_WIDTH) ^ CLASS_CONSTANT[class_index]
        bucket = folded_hash & (build.buckets - 1)
        folded_fp = (folded_hash >> 12) & 0x3FF
        exact_fp = (bucket_hash(class_index, text[position - length + 1:position + 1]) >> 12) & 0x3FF

        row = bucket
        walked = 0
        hit = False
        while True:
            for slot in table.rows[row].slots:
                if slot is None:
                    continue
                if slot.fingerprint != (folded_fp if slot.nocase else exact_fp):
                    continue
                hit = True
                packet.lookups += kept
                self.compare(packet, text, position, class_index, slot.record, seen, kept)
            following = table.rows[row].next
            if following is None:
                break
            if walked >= self.chain_limit:
                self.flag_scan_error(packet, kept)
                break
            row = following
            walked += 1
        if hit:
            packet.bucket_hits += kept

    @staticmethod
    def flag_scan_error(packet, kept):
        if kept:
            packet.scan_error = True
        else:
            packet.unpoliced_error = True

    def compare(self, packet, text, position, class_index, record, seen, kept=True):
        build = self.build
        if self.table.record_has_error(record):
            self.flag_scan_error(packet, kept)
            return
        image = self.table.read_record(record)
        length = image[18]
        record_class = image[19]
        group = image[21]
        if (length < 2 or length > 64 or record_class >= build.classes
                or build.class_lengths[record_class] > length or group > 15):
            self.flag_scan_error(packet, kept)
            return
        if record_class != class_index:
            return
        start = position - length + 1
        if start < 0:
            return
        signature = image[96 - length:96]
        window = text[start:position + 1]
        if image[20] & 1:
            if fold(window) != fold(signature):
                return
        elif window != signature:
            return
        carried = len(packet.carried)
        start_offset = start - carried
        end = position - carried
        offset = int.from_bytes(image[22:24], "little")
        depth = int.from_bytes(image[24:26], "little")
        if start_offset < 0:
            if offset or depth:
                return
        else:
            if start_offset < offset:
                return
            if depth and end >= offset + depth:
                return
        if (record, end) in seen:
            return
        seen.add((record, end))
        (packet.matches if kept else packet.unpoliced).append(Match(
            end, int.from_bytes(image[16:18], "little"), record,
            int.from_bytes(image[0:8], "little"), int.from_bytes(image[8:16], "little"), group))


# ============================================================================
# Report images
# ============================================================================

def report_bytes(count, overflow, gap, scan_error, oversize, length, generation, entries,
                 held=False, policed=False):
    header = (count | (int(overflow) << 8) | (int(gap) << 9) | (int(scan_error) << 10)
              | (int(oversize) << 11) | (int(held) << 12) | (int(policed) << 13)
              | (length << 16))
    image = header.to_bytes(8, "little") + generation.to_bytes(8, "little")
    for sig_id, end in entries:
        image += (sig_id | (end << 16)).to_bytes(4, "little")
    return image


def parse_report(image):
    header = int.from_bytes(image[0:8], "little")
    report = {
        "count": header & 0x1F,
        "overflow": bool((header >> 8) & 1),
        "gap": bool((header >> 9) & 1),
        "scan_error": bool((header >> 10) & 1),
        "oversize": bool((header >> 11) & 1),
        "held": bool((header >> 12) & 1),
        "policed": bool((header >> 13) & 1),
        "length": (header >> 16) & 0x3FFF,
        "reserved": (header & 0xE0) | ((header >> 14) & 0x3) | (header >> 30),
        "generation": int.from_bytes(image[8:16], "little"),
        "entries": [],
    }
    for index in range(report["count"]):
        word = int.from_bytes(image[16 + 4 * index:20 + 4 * index], "little")
        report["entries"].append((word & 0xFFFF, (word >> 16) & 0x3FFF, word >> 30))
    return report


def check_report(expected, report):
    """Return a list of differences between a parsed report and the model.

    A loose packet is one whose kept hits the model cannot know, because a
    filter change or a policing write met it or an earlier packet of its
    group. Its report must list every match when unflagged, and true matches
    only when flagged.
    """
    problems = []
    generation = report["generation"]
    if generation not in expected.generations:
        problems.append(f"generation {generation} not in {expected.generations}")
        generation = expected.generations[0]
    if expected.loose and report["policed"]:
        return problems + check_policed_subset(expected, report, generation)
    every = expected.loose
    count, overflow, live = expected.report(generation, every)
    policed = False if every else expected.policed
    scan_error = expected.scan_error or (every and expected.unpoliced_error)
    for name, want in (("count", count), ("overflow", overflow), ("gap", expected.gap),
                       ("scan_error", scan_error), ("oversize", expected.oversize),
                       ("held", expected.held), ("policed", policed),
                       ("length", len(expected.payload)), ("reserved", 0)):
        if report[name] != want:
            problems.append(f"{name} {report[name]} expected {want}")
    entries = report["entries"]
    if any(reserved for _, _, reserved in entries):
        problems.append("entry reserved bits set")
    ends = [end for _, end, _ in entries]
    if ends != sorted(ends):
        problems.append(f"entries out of order {ends}")
    if len(entries) == count and count:
        boundary = live[count - 1].end
        want_below = sorted((m.sig_id, m.end) for m in live if m.end < boundary)
        seen_below = sorted((s, e) for s, e, _ in entries if e < boundary)
        if want_below != seen_below:
            problems.append(f"entries {seen_below} expected {want_below}")
        pool = [(m.sig_id, m.end) for m in live if m.end == boundary]
        for sig_id, end, _ in entries:
            if end == boundary:
                if (sig_id, end) in pool:
                    pool.remove((sig_id, end))
                else:
                    problems.append(f"entry {(sig_id, end)} not among ties at {boundary}")
        if any(e > boundary for _, e, _ in entries):
            problems.append(f"entry beyond the cap boundary {boundary}")
    if problems:
        want = [(m.sig_id, m.end) for m in live]
        problems.append(f"model list {want[:24]}")
    return problems


def check_policed_subset(expected, report, generation):
    """A flagged report of a loose packet lists true matches only, in order, within the cap."""
    problems = []
    cap = 1 if expected.first_match else REPORT_CAP
    for name, want in (("gap", expected.gap), ("oversize", expected.oversize),
                       ("held", expected.held), ("length", len(expected.payload)),
                       ("reserved", 0)):
        if report[name] != want:
            problems.append(f"{name} {report[name]} expected {want}")
    entries = report["entries"]
    if report["count"] > cap:
        problems.append(f"count {report['count']} above the cap {cap}")
    if any(reserved for _, _, reserved in entries):
        problems.append("entry reserved bits set")
    ends = [end for _, end, _ in entries]
    if ends != sorted(ends):
        problems.append(f"entries out of order {ends}")
    pool = [(m.sig_id, m.end) for m in expected.listed(generation, every=True)]
    for sig_id, end, _ in entries:
        if (sig_id, end) in pool:
            pool.remove((sig_id, end))
        else:
            problems.append(f"flagged entry {(sig_id, end)} is no true match")
    return problems


# ============================================================================
# Command engine
# ============================================================================

# Descriptor error codes
ERR_OPCODE = 1
ERR_HEAD = 2
ERR_GENERATION = 3
ERR_RING_READ = 4
ERR_FULL = 5
ERR_NOT_FOUND = 6
ERR_CLASS = 7
ERR_REBUILD = 8
ERR_FLAGS = 9
ERR_ROW = 10
ERR_PARITY = 11
ERROR_NAMES = {
    0: "none",
    ERR_OPCODE: "OPCODE",
    ERR_HEAD: "HEAD",
    ERR_GENERATION: "GENERATION",
    ERR_RING_READ: "RING_READ",
    ERR_FULL: "FULL",
    ERR_NOT_FOUND: "NOT_FOUND",
    ERR_CLASS: "CLASS",
    ERR_REBUILD: "REBUILD",
    ERR_FLAGS: "FLAGS",
    ERR_ROW: "ROW",
    ERR_PARITY: "PARITY",
}

CLASS_OPCODES = (OP_ADD, OP_UNLINK, OP_REBUILD, OP_INSERT, OP_SWAP)
FLAGS_KNOWN = FLAG_COMMIT | FLAG_NOCASE | FLAG_NEW_ROW | FLAG_ROW_UNLINK | FLAG_FAMILY_B


@dataclasses.dataclass
class Descriptor:
    opcode: int
    flags: int
    class_index: int
    record: int
    row: int
    head: int
    generation: int
    suffix: bytes

    @classmethod
    def parse(cls, image):
        return cls(image[0], image[1], image[2], int.from_bytes(image[4:6], "little"),
                   int.from_bytes(image[6:8], "little"), int.from_bytes(image[8:10], "little"),
                   int.from_bytes(image[16:24], "little"), bytes(image[48:64]))

    @property
    def new_row(self):
        return self.opcode == OP_ADD and bool(self.flags & FLAG_NEW_ROW)

    @property
    def row_unlink(self):
        return self.opcode == OP_UNLINK and bool(self.flags & FLAG_ROW_UNLINK)


def descriptor_error(table, image, current_gen, read_error=False, parity_failure=False):
    """Error code of one descriptor against the table as it stands, 0 when it completes.

    The model cannot see the filter shadows, so a test that has failed both
    shadows of a word an ADD or INSERT sets says so with parity_failure. Such
    a descriptor fails with PARITY once every other check passes, and an ADD
    has linked its record by then.
    """
    build = table.build
    if read_error:
        return ERR_RING_READ
    d = Descriptor.parse(image)
    if d.opcode > OP_SWAP:
        return ERR_OPCODE

    # Flags the opcode does not take
    if d.flags & ~FLAGS_KNOWN & 0xFF:
        return ERR_FLAGS
    if d.flags & FLAG_NEW_ROW and (d.opcode != OP_ADD or d.row == NO_ROW):
        return ERR_FLAGS
    if d.flags & FLAG_ROW_UNLINK and (d.opcode != OP_UNLINK or d.row == NO_ROW):
        return ERR_FLAGS
    if d.flags & FLAG_FAMILY_B and d.opcode != OP_REBUILD:
        return ERR_FLAGS

    if d.flags & FLAG_COMMIT and (d.generation <= current_gen or d.generation == ALL_ONES):
        return ERR_GENERATION
    if d.opcode in CLASS_OPCODES and d.class_index >= build.classes:
        return ERR_CLASS

    # Row and expected head against the build's extension rows
    if d.opcode in (OP_ADD, OP_UNLINK):
        names = [d.row]
        if d.new_row or d.row_unlink:
            names.append(d.head)
        if any(name != NO_ROW and name >= build.extension_rows for name in names):
            return ERR_ROW
        if d.new_row and table.row_in_use[d.row]:
            return ERR_ROW
        if d.row_unlink and not table.row_in_use[d.row]:
            return ERR_ROW

    if d.opcode == OP_REBUILD and table.rebuilding is not None:
        return ERR_REBUILD
    if d.opcode in (OP_INSERT, OP_SWAP) and table.rebuilding != d.class_index:
        return ERR_REBUILD
    if d.opcode not in (OP_ADD, OP_UNLINK):
        return ERR_PARITY if parity_failure and d.opcode == OP_INSERT else 0

    key = d.suffix[16 - build.class_lengths[d.class_index]:]
    bucket = key_placement(build, d.class_index, key, bool(d.flags & FLAG_NOCASE))[0]
    rows = table.rows

    def absolute(name, home):
        return home if name == NO_ROW else build.buckets + name

    if d.new_row:
        link = rows[bucket].next
        if link != (None if d.head == NO_ROW else build.buckets + d.head):
            return ERR_HEAD
        return ERR_PARITY if parity_failure else 0
    if d.row_unlink:
        if rows[absolute(d.head, bucket)].next != build.buckets + d.row:
            return ERR_HEAD
        return 0
    target = rows[absolute(d.row, bucket)]
    if d.opcode == OP_ADD:
        if target.free_slot() is None:
            return ERR_FULL
        return ERR_PARITY if parity_failure else 0
    if not any(slot is not None and slot.record == d.record for slot in target.slots):
        return ERR_NOT_FOUND
    return 0


def key_write_accepted(table, bank):
    """Predicted outcome of a key write, True for OKAY.

    The prediction holds only with the engine idle (ring empty) and no clear
    running, because the block also counts a bank in use while an ADD or INSERT
    that sets bits with its family, or would if it passed its checks, executes,
    and a retired filter holds bits until its background clear ends.
    """
    return not table.bank_in_use(bank)
