# ============================================================================
# collector_model.py : candidate list and bucket hash reference
# ============================================================================

import importlib.util
import os
import pathlib

ROOT = pathlib.Path(os.environ.get("DMSN_ROOT", pathlib.Path(__file__).resolve().parents[3]))

FP_BITS = 10
POS_BITS = 14
CLASS_BITS = 3
CARRY_BITS = 6
COUNT_STEP_BITS = 9
COUNT_CANDIDATES = 4
COUNT_POLICED_PACKETS = 36
COUNT_DROPPED_0 = 37

POLICE_OPEN, POLICE_CHARGED, POLICE_DROPPED = 0, 1, 2
GROUPS = 16
FRACTION_BITS = 16
LEVEL_BITS = 24
OPEN_POLICE = {"mode": POLICE_OPEN, "group": 0, "fresh": 0, "burst": 0, "rate": 0}


def load_tables():
    spec = importlib.util.spec_from_file_location(
        "gen_hash_tables", ROOT / "scripts" / "gen_hash_tables.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    _, bucket_rows, class_constants = module.draw()
    return bucket_rows, class_constants


BUCKET_ROWS, CLASS_CONSTANTS = load_tables()


class Build:
    """Figures of one build, as listed in the interface specification."""

    def __init__(self, name):
        self.name = name
        self.lengths = [2, 3, 4, 5, 6, 8, 12, 16]
        self.bucket_bits = 12
        if name == "large":
            self.beat_bytes, self.tags, self.reorder, self.depth = 32, 512, 512, 64
        elif name == "small":
            self.beat_bytes, self.tags, self.reorder, self.depth = 8, 128, 128, 32
        elif name == "layout":
            self.beat_bytes, self.tags, self.reorder, self.depth = 4, 16, 16, 16
            self.lengths = [2, 4]
            self.bucket_bits = 6
        else:
            raise ValueError(name)
        self.classes = len(self.lengths)
        self.history = max(self.lengths) - 1
        self.window = self.beat_bytes + self.history
        self.tag_bits = (self.tags - 1).bit_length()
        self.slot_bits = (self.reorder - 1).bit_length()
        self.count_bits = self.beat_bytes.bit_length()
        self.filter_bits = self.classes.bit_length()

    @classmethod
    def from_dut(cls, dut):
        return cls({256: "large", 64: "small", 8: "layout"}[len(dut.bloom_collector_hit)])

    # Packed layouts of scan_beat_t and candidate_t, last field lowest
    def pack_beat(self, beat):
        police = beat.get("police", OPEN_POLICE)
        meta_fields = [
            (police["mode"], 2),
            (police["group"], 4),
            (police["fresh"], 1),
            (police["burst"], 8),
            (police["rate"] * beat["count"], LEVEL_BITS),
            (beat["tag"], self.tag_bits),
            (beat["offset"], POS_BITS),
            (beat["count"], self.count_bits),
            (beat["first"], 1),
            (beat["last"], 1),
            (0, CARRY_BITS),
            (0, self.classes * self.filter_bits),
        ]
        value = 0
        for field, width in meta_fields:
            value = (value << width) | (field & ((1 << width) - 1))
        for window in (beat["folded"], beat["raw"]):
            value <<= 8 * self.window
            value |= int.from_bytes(bytes(window), "little")
        return value

    def unpack_candidate(self, value):
        fields = {}
        for name, width in reversed([
            ("mark", 1),
            ("last", 1),
            ("tag", self.tag_bits),
            ("end_pos", POS_BITS),
            ("class_index", CLASS_BITS),
            ("bucket", self.bucket_bits),
            ("fp_folded", FP_BITS),
            ("fp_exact", FP_BITS),
            ("slot", self.slot_bits),
        ]):
            fields[name] = value & ((1 << width) - 1)
            value >>= width
        return fields

    def pack_hit(self, hits):
        value = 0
        for position, class_index in hits:
            value |= 1 << (position * self.classes + class_index)
        return value


class Police:
    """Charging rules of the interface specification, beat by beat in scan order."""

    def __init__(self):
        self.levels = [0] * GROUPS
        self.level = 0
        self.flagged = False
        self.dropped = [0] * GROUPS
        self.policed = 0
        self.pulses = []

    def beat(self, beat, hits, fail=False):
        """The kept hits of one beat, in collector order."""
        police = beat.get("police", OPEN_POLICE)
        hits = sorted(hits)
        kept = hits
        if police["mode"] == POLICE_DROPPED:
            kept = []
        elif police["mode"] == POLICE_CHARGED:
            group = police["group"]
            cap = police["burst"] << FRACTION_BITS
            if beat["first"]:
                self.level = cap if police["fresh"] else min(self.levels[group], cap)
            self.level = min(self.level + police["rate"] * beat["count"], cap)
            if not fail:
                budget = self.level >> FRACTION_BITS
                kept = hits[:budget]
                self.level -= len(kept) << FRACTION_BITS
                if len(kept) < len(hits):
                    self.flagged = True
                    self.dropped[group] += len(hits) - len(kept)
            if beat["last"]:
                self.levels[group] = self.level
        if beat["last"]:
            self.pulses.append((beat["tag"], int(self.flagged)))
            self.policed += int(self.flagged)
            self.flagged = False
        return kept


def bucket_hash(key, class_index):
    """key[d] is the byte d before the window's last byte."""
    value = CLASS_CONSTANTS[class_index]
    for distance, byte in enumerate(key):
        for bit in range(8):
            if byte >> bit & 1:
                value ^= BUCKET_ROWS[distance][bit]
    return value


def expected_items(build, beat, hits):
    """Candidates of one kept beat in position and class order.

    The final candidate of a packet's last beat ends the packet, and a last
    beat without hits gives a bare end mark instead.
    """
    items = []
    for position, class_index in sorted(hits):
        length = build.lengths[class_index]
        entry = build.history + position
        folded_key = [beat["folded"][entry - d] for d in range(length)]
        raw_key = [beat["raw"][entry - d] for d in range(length)]
        folded = bucket_hash(folded_key, class_index)
        exact = bucket_hash(raw_key, class_index)
        items.append({
            "mark": 0,
            "last": 0,
            "tag": beat["tag"],
            "end_pos": beat["offset"] + position,
            "class_index": class_index,
            "bucket": folded & ((1 << build.bucket_bits) - 1),
            "fp_folded": folded >> 12 & 0x3FF,
            "fp_exact": exact >> 12 & 0x3FF,
        })
    if beat["last"] and items:
        items[-1]["last"] = 1
    elif beat["last"]:
        items.append({"mark": 1, "last": 1, "tag": beat["tag"]})
    return items
