# ============================================================================
# engine_model.py : command engine reference model and bus stand-ins
# ============================================================================

import dataclasses
import os
import pathlib
import re
import sys

sys.path.insert(0, os.path.join(os.environ.get("DMSN_ROOT", "."), "dv", "unit", "hash"))

from dmsn_filter_model import key_matrix as _key_matrix  # noqa: E402

# Opcodes, flags and error codes
OP_NOP, OP_ADD, OP_DELETE, OP_UNLINK, OP_REBUILD, OP_INSERT, OP_SWAP = range(7)
FLAG_COMMIT = 0x01
FLAG_NOCASE = 0x02
FLAG_NEW_ROW = 0x04
FLAG_ROW_UNLINK = 0x08
FLAG_FAMILY = 0x10
FLAGS_KNOWN = 0x1F
ROW_NONE = 0xFFFF
ERR_NONE = 0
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

ENGINE_IDLE, ENGINE_RUNNING, ENGINE_WAITING, ENGINE_STOPPED = range(4)
FILTER_SET, FILTER_CLEAR, FILTER_FAMILY = 0, 1, 2
FAMILY_A, FAMILY_B = 0, 1
ALL_ONES = (1 << 64) - 1

COUNT_DESCRIPTORS_DONE = 17
COUNT_DESCRIPTORS_FAILED = 18
COUNT_STEP_BITS = 9
CAUSE_DESCRIPTOR_FAILED = 1

FRONT_DRAIN_CYCLES = 24
SLOT_BITS = 28


def root():
    return pathlib.Path(os.environ.get("DMSN_ROOT", pathlib.Path(__file__).resolve().parents[3]))


# ==========================================================================
# Key matrices
# ==========================================================================

DISTANCES = 16
IDENTITY = tuple(1 << row for row in range(8))
ZERO_KEY = tuple(IDENTITY for _ in range(DISTANCES))


def key_matrix(low, high):
    """K = L U of one distance, as a tuple of eight row bytes."""
    return tuple(_key_matrix(low, high))


def random_key(random):
    """Matrices of a random key, one per distance."""
    return tuple(key_matrix(random.getrandbits(28), random.getrandbits(28))
                 for _ in range(DISTANCES))


def key_product(matrix, value):
    result = 0
    for row in range(8):
        if bin(matrix[row] & value).count("1") & 1:
            result |= 1 << row
    return result


def pack_key_banks(banks):
    """key_banks_t value, bank A first, matrix row r of distance d at byte 8d + r."""
    value = 0
    for bank, matrices in enumerate(banks):
        for d, matrix in enumerate(matrices):
            for row, bits in enumerate(matrix):
                value |= bits << (((bank * DISTANCES + d) * 8 + row) * 8)
    return value


# ==========================================================================
# Hashes
# ==========================================================================

class Hashes:
    """Filter and bucket hashes as the interface specification defines them."""

    def __init__(self, build):
        text = (root() / "include" / "dmsn_hash_table.h").read_text()

        def array(name):
            body = text.split(name, 1)[1].split("};", 1)[0]
            return [int(value, 16) for value in re.findall(r"0x[0-9a-fA-F]+", body)]

        flat = array("dmsn_filter_matrix")
        self.filter_matrix = [[[flat[(j * 16 + d) * 8 + b] for b in range(8)] for d in range(16)]
                              for j in range(8)]
        flat = array("dmsn_bucket_matrix")
        self.bucket_matrix = [[flat[d * 8 + b] for b in range(8)] for d in range(16)]
        self.class_constant = array("dmsn_class_constant")
        self.build = build

    @staticmethod
    def fold(value):
        return value + 0x20 if 0x41 <= value <= 0x5A else value

    def key(self, suffix, class_index):
        """Key bytes w[d], d = 0 being the last byte."""
        length = self.build.class_lengths[class_index]
        return [suffix[15 - d] for d in range(length)]

    def filter_indexes(self, suffix, class_index, matrices=ZERO_KEY):
        key = [key_product(matrices[d], self.fold(v))
               for d, v in enumerate(self.key(suffix, class_index))]
        indexes = []
        for j in range(8):
            value = 0
            for d, byte in enumerate(key):
                for b in range(8):
                    if byte >> b & 1:
                        value ^= self.filter_matrix[j][d][b]
            indexes.append(value & ((1 << self.build.hash_bits) - 1))
        return indexes

    def bucket_hash(self, key, class_index):
        value = self.class_constant[class_index]
        for d, byte in enumerate(key):
            for b in range(8):
                if byte >> b & 1:
                    value ^= self.bucket_matrix[d][b]
        return value

    def bucket(self, suffix, class_index):
        """Bucket, folded fingerprint, exact fingerprint."""
        exact = self.key(suffix, class_index)
        folded_hash = self.bucket_hash([self.fold(v) for v in exact], class_index)
        exact_hash = self.bucket_hash(exact, class_index)
        return (folded_hash & (self.build.buckets - 1), folded_hash >> 12 & 0x3FF,
                exact_hash >> 12 & 0x3FF)


# ==========================================================================
# Build figures, rows and descriptors
# ==========================================================================

@dataclasses.dataclass
class Build:
    classes: int
    filter_bits: int
    hash_bits: int
    row_bits: int
    slots: int
    buckets: int
    extension_rows: int

    @property
    def class_lengths(self):
        return [2, 3, 4, 5, 6, 8, 12, 16] if self.classes == 8 else [2, 4]

    @classmethod
    def from_dut(cls, dut):
        filter_bits = len(dut.bloom_filter)
        row_bits = len(dut.tracker_row)
        return cls(classes=len(dut.status_map) // filter_bits,
                   filter_bits=filter_bits,
                   hash_bits=len(dut.bloom_index) // 8,
                   row_bits=row_bits,
                   slots=(len(dut.tracker_data) - 1 - row_bits) // SLOT_BITS,
                   buckets=int(dut.build_buckets.value),
                   extension_rows=int(dut.build_extension_rows.value))


@dataclasses.dataclass(frozen=True)
class Slot:
    valid: int = 0
    nocase: int = 0
    fp: int = 0
    record: int = 0

    def pack(self):
        return self.record | self.fp << 16 | self.nocase << 26 | self.valid << 27

    @classmethod
    def unpack(cls, value):
        return cls(value >> 27 & 1, value >> 26 & 1, value >> 16 & 0x3FF, value & 0xFFFF)


@dataclasses.dataclass(frozen=True)
class Row:
    slots: tuple
    next_valid: int = 0
    next: int = 0

    @classmethod
    def empty(cls, build):
        return cls(tuple(Slot() for _ in range(build.slots)))

    def pack(self, build):
        value = 0
        for index, slot in enumerate(self.slots):
            value |= slot.pack() << (SLOT_BITS * index)
        value |= self.next << (SLOT_BITS * build.slots)
        value |= self.next_valid << (SLOT_BITS * build.slots + build.row_bits)
        return value

    @classmethod
    def unpack(cls, value, build):
        slots = tuple(Slot.unpack(value >> (SLOT_BITS * i) & ((1 << SLOT_BITS) - 1))
                      for i in range(build.slots))
        base = SLOT_BITS * build.slots
        return cls(slots, value >> (base + build.row_bits) & 1,
                   value >> base & ((1 << build.row_bits) - 1))

    def with_slot(self, index, slot):
        slots = list(self.slots)
        slots[index] = slot
        return dataclasses.replace(self, slots=tuple(slots))


@dataclasses.dataclass
class Descriptor:
    opcode: int = OP_NOP
    flags: int = 0
    class_index: int = 0
    record: int = 0
    row: int = ROW_NONE
    head: int = ROW_NONE
    generation: int = 0
    suffix: bytes = bytes(16)

    def pack(self):
        data = bytearray(64)
        data[0] = self.opcode
        data[1] = self.flags
        data[2] = self.class_index
        data[4:6] = self.record.to_bytes(2, "little")
        data[6:8] = self.row.to_bytes(2, "little")
        data[8:10] = self.head.to_bytes(2, "little")
        data[16:24] = self.generation.to_bytes(8, "little")
        data[48:64] = self.suffix
        return bytes(data)


# ==========================================================================
# Engine model
# ==========================================================================

class EngineModel:
    """Descriptor effects in order, as the interface specification states."""

    def __init__(self, build, hashes):
        self.build = build
        self.hashes = hashes
        self.current_gen = 0
        self.map = list(range(build.classes))
        self.spare = build.classes
        self.rebuilding = None
        self.keys = [ZERO_KEY, ZERO_KEY]
        self.family = [FAMILY_A] * (build.classes + 1)
        self.holds = [False] * (build.classes + 1)
        self.rows_in_use = set()
        self.consumer = 0
        self.table = {}
        self.invalidations = []
        self.row_writes = []
        self.filter_writes = []
        self.done = 0
        self.failed = 0
        self.completed_ops = []
        # Sets refused by the filter on a parity fault, as (filter, indexes)
        self.broken = set()

    def row(self, index):
        return self.table.get(index, Row.empty(self.build))

    def extension(self, number):
        return self.build.buckets + number

    def execute(self, descriptor, read_error=False):
        """Apply one descriptor. Returns the error code, 0 when it completes.

        A set that the filter refuses fails the descriptor with PARITY after
        every effect, the row link and the other sets included.
        """
        error, effects = self.plan(descriptor, read_error)
        if error:
            self.failed += 1
            return error
        refused = any(kind == "filter" and args[0] == FILTER_SET
                      and (args[1], tuple(args[3])) in self.broken for kind, *args in effects)
        for kind, *args in effects:
            if kind == "invalidate":
                self.invalidations.append(args[0])
            elif kind == "write":
                self.table[args[0]] = args[1]
                self.row_writes.append((args[0], args[1]))
            elif kind == "filter":
                op, number, family, _ = args
                self.filter_writes.append(tuple(args))
                if op == FILTER_SET:
                    self.holds[number] = True
                elif op == FILTER_CLEAR:
                    self.holds[number] = False
                else:
                    self.family[number] = family
            elif kind == "row_in_use":
                if args[1]:
                    self.rows_in_use.add(args[0])
                else:
                    self.rows_in_use.discard(args[0])
            elif kind == "rebuild":
                self.rebuilding = args[0]
            elif kind == "swap":
                old = self.map[args[0]]
                self.map[args[0]] = self.spare
                self.spare = old
                self.rebuilding = None
                if self.holds[old]:
                    self.filter_writes.append((FILTER_CLEAR, old, None, None))
                    self.holds[old] = False
        if refused:
            self.failed += 1
            return ERR_PARITY
        if descriptor.flags & FLAG_COMMIT:
            self.current_gen = descriptor.generation
        self.consumer = (self.consumer + 1) & 0xFFFF
        self.done += 1
        self.completed_ops.append(descriptor.opcode)
        return ERR_NONE

    @staticmethod
    def flags_fault(d):
        if d.flags & ~FLAGS_KNOWN:
            return True
        if d.flags & FLAG_NEW_ROW and (d.opcode != OP_ADD or d.row == ROW_NONE):
            return True
        if d.flags & FLAG_FAMILY and d.opcode != OP_REBUILD:
            return True
        return bool(d.flags & FLAG_ROW_UNLINK and (d.opcode != OP_UNLINK or d.row == ROW_NONE))

    def row_fault(self, d):
        """A row or expected head that names no row of the build, or a row
        whose in-use bit the descriptor does not accept."""
        def named(number):
            return number == ROW_NONE or number < self.build.extension_rows

        if d.opcode not in (OP_ADD, OP_UNLINK):
            return False
        links = d.flags & (FLAG_NEW_ROW if d.opcode == OP_ADD else FLAG_ROW_UNLINK)
        if not named(d.row) or bool(links) and not named(d.head):
            return True
        return bool(links) and (d.row in self.rows_in_use) == (d.opcode == OP_ADD)

    def plan(self, d, read_error):
        build = self.build
        uses_class = d.opcode in (OP_ADD, OP_UNLINK, OP_REBUILD, OP_INSERT, OP_SWAP)
        if read_error:
            return ERR_RING_READ, []
        if d.opcode > OP_SWAP:
            return ERR_OPCODE, []
        if self.flags_fault(d):
            return ERR_FLAGS, []
        if d.flags & FLAG_COMMIT and (d.generation <= self.current_gen or d.generation == ALL_ONES):
            return ERR_GENERATION, []
        if uses_class and d.class_index >= build.classes:
            return ERR_CLASS, []
        if self.row_fault(d):
            return ERR_ROW, []
        if d.opcode == OP_REBUILD and self.rebuilding is not None:
            return ERR_REBUILD, []
        if d.opcode in (OP_INSERT, OP_SWAP) and self.rebuilding != d.class_index:
            return ERR_REBUILD, []

        effects = []
        if uses_class:
            bucket, fp_folded, fp_exact = self.hashes.bucket(d.suffix, d.class_index)
            indexes = [tuple(self.hashes.filter_indexes(d.suffix, d.class_index, self.keys[f]))
                       for f in (FAMILY_A, FAMILY_B)]
        nocase = 1 if d.flags & FLAG_NOCASE else 0

        def set_bits(number):
            family = self.family[number]
            return ("filter", FILTER_SET, number, family, indexes[family])

        if d.opcode == OP_ADD:
            slot = Slot(1, nocase, fp_folded if nocase else fp_exact, d.record)
            if d.row != ROW_NONE and d.flags & FLAG_NEW_ROW:
                home = self.row(bucket)
                if d.head == ROW_NONE:
                    agrees = not home.next_valid
                else:
                    agrees = home.next_valid and home.next == self.extension(d.head)
                if not agrees:
                    return ERR_HEAD, []
                new = Row.empty(build).with_slot(0, slot)
                new = dataclasses.replace(new, next_valid=home.next_valid, next=home.next)
                linked = dataclasses.replace(home, next_valid=1, next=self.extension(d.row))
                writes = [("write", self.extension(d.row), new), ("write", bucket, linked),
                          ("row_in_use", d.row, True)]
            else:
                target = bucket if d.row == ROW_NONE else self.extension(d.row)
                row = self.row(target)
                free = [i for i, s in enumerate(row.slots) if not s.valid]
                if not free:
                    return ERR_FULL, []
                writes = [("write", target, row.with_slot(free[0], slot))]
            effects.append(("invalidate", d.record))
            effects += writes
            effects.append(set_bits(self.map[d.class_index]))
            if self.rebuilding == d.class_index:
                effects.append(set_bits(self.spare))
        elif d.opcode == OP_DELETE:
            effects.append(("invalidate", d.record))
        elif d.opcode == OP_UNLINK and d.flags & FLAG_ROW_UNLINK:
            before = bucket if d.head == ROW_NONE else self.extension(d.head)
            row = self.row(before)
            if not (row.next_valid and row.next == self.extension(d.row)):
                return ERR_HEAD, []
            removed = self.row(self.extension(d.row))
            effects.append(("write", before,
                            dataclasses.replace(row, next_valid=removed.next_valid,
                                                next=removed.next)))
            effects.append(("row_in_use", d.row, False))
        elif d.opcode == OP_UNLINK:
            target = bucket if d.row == ROW_NONE else self.extension(d.row)
            row = self.row(target)
            held = [i for i, s in enumerate(row.slots) if s.valid and s.record == d.record]
            if not held:
                return ERR_NOT_FOUND, []
            effects.append(("write", target, row.with_slot(held[0], Slot())))
        elif d.opcode == OP_REBUILD:
            if self.holds[self.spare]:
                effects.append(("filter", FILTER_CLEAR, self.spare, None, None))
            family = FAMILY_B if d.flags & FLAG_FAMILY else FAMILY_A
            effects.append(("filter", FILTER_FAMILY, self.spare, family, None))
            effects.append(("rebuild", d.class_index))
        elif d.opcode == OP_INSERT:
            effects.append(set_bits(self.spare))
        elif d.opcode == OP_SWAP:
            effects.append(("swap", d.class_index))
        return ERR_NONE, effects
