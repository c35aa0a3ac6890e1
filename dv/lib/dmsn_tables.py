# ============================================================================
# dmsn_tables.py : hashes, records, bucket rows and filter images
# ============================================================================

import dataclasses
import importlib.util
import pathlib

ROOT = pathlib.Path(__file__).resolve().parents[2]

FOLD = bytes((b + 0x20) if 0x41 <= b <= 0x5A else b for b in range(256))
ALL_ONES = (1 << 64) - 1
NO_ROW = 0xFFFF
LONG_CLASS = 3

# Descriptor opcodes
OP_NOP = 0
OP_ADD = 1
OP_DELETE = 2
OP_UNLINK = 3
OP_REBUILD = 4
OP_INSERT = 5
OP_SWAP = 6

# Descriptor flags
FLAG_COMMIT = 0x1
FLAG_NOCASE = 0x2
FLAG_NEW_ROW = 0x4
FLAG_ROW_UNLINK = 0x8


def fold(data):
    return bytes(data).translate(FOLD)


# ============================================================================
# Builds
# ============================================================================

@dataclasses.dataclass(frozen=True)
class Build:
    name: str
    beat_bytes: int
    class_lengths: tuple
    segment_bits: int
    copies: int
    flows: int
    buckets: int
    slots: int
    extension_rows: int
    largest_packet: int
    tags: int

    @property
    def classes(self):
        return len(self.class_lengths)

    @property
    def filters(self):
        return self.classes + 1

    @property
    def hash_bits(self):
        return (self.segment_bits - 1).bit_length()

    @property
    def bucket_bits(self):
        return (self.buckets - 1).bit_length()

    @property
    def rows(self):
        return self.buckets + self.extension_rows

    @property
    def row_bits(self):
        return (self.rows - 1).bit_length()

    @property
    def row_width(self):
        return 28 * self.slots + self.row_bits + 1


LARGE = Build("large", 32, (2, 3, 4, 5, 6, 8, 12, 16), 4096, 16, 4096, 4096, 16, 1024, 9216, 512)
SMALL = Build("small", 8, (2, 3, 4, 5, 6, 8, 12, 16), 4096, 4, 1024, 4096, 16, 1024, 9216, 128)
LAYOUT = Build("layout", 4, (2, 4), 256, 2, 16, 64, 4, 16, 1024, 16)
BUILDS = {build.name: build for build in (LARGE, SMALL, LAYOUT)}


# ============================================================================
# Hash constants
# ============================================================================

def _draw():
    spec = importlib.util.spec_from_file_location(
        "gen_hash_tables", ROOT / "scripts" / "gen_hash_tables.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.draw()


FILTER_MATRIX, BUCKET_MATRIX, CLASS_CONSTANT = _draw()
DISTANCES = 16
FILTER_FIELD = 12
FILTER_WIDTH = 8 * FILTER_FIELD


def _byte_table(rows, value_of):
    table = []
    for byte in range(256):
        value = 0
        for bit in range(8):
            if (byte >> bit) & 1:
                value ^= value_of(rows, bit)
        table.append(value)
    return table


def _combined_tables():
    # One integer per distance and byte: the eight filter hashes in 12-bit
    # fields, then the bucket hash above them, so a window is one XOR chain.
    tables = []
    for distance in range(DISTANCES):
        filters = [_byte_table(FILTER_MATRIX[j][distance], lambda rows, bit: rows[bit])
                   for j in range(8)]
        bucket = _byte_table(BUCKET_MATRIX[distance], lambda rows, bit: rows[bit])
        row = []
        for byte in range(256):
            value = bucket[byte] << FILTER_WIDTH
            for j in range(8):
                value |= filters[j][byte] << (FILTER_FIELD * j)
            row.append(value)
        tables.append(row)
    return tables


COMBINED = _combined_tables()
BUCKET_TABLE = [[value >> FILTER_WIDTH for value in row] for row in COMBINED]


def window_hash(key):
    """Combined hash of a window, last byte of key at distance 0."""
    value = 0
    length = len(key)
    for distance in range(length):
        value ^= COMBINED[distance][key[length - 1 - distance]]
    return value


def filter_indices(build, combined):
    mask = build.segment_bits - 1
    return [(combined >> (FILTER_FIELD * j)) & mask for j in range(8)]


def bucket_hash(class_index, key):
    value = CLASS_CONSTANT[class_index]
    length = len(key)
    for distance in range(length):
        value ^= BUCKET_TABLE[distance][key[length - 1 - distance]]
    return value


def key_placement(build, class_index, key, nocase):
    """Bucket, slot fingerprint and filter indices of a class key."""
    folded = fold(key)
    folded_hash = bucket_hash(class_index, folded)
    bucket = folded_hash & (build.buckets - 1)
    if nocase:
        fingerprint = (folded_hash >> 12) & 0x3FF
    else:
        fingerprint = (bucket_hash(class_index, key) >> 12) & 0x3FF
    return bucket, fingerprint, filter_indices(build, window_hash(folded))


# ============================================================================
# Memory image
# ============================================================================

class DramImage:
    """Byte-addressed sparse memory with address ranges that answer SLVERR."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}
        self.error_ranges = []

    def write(self, address, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            page, start = divmod(address + offset, self.PAGE)
            count = min(len(data) - offset, self.PAGE - start)
            buffer = self.pages.setdefault(page, bytearray(self.PAGE))
            buffer[start:start + count] = data[offset:offset + count]
            offset += count

    def read(self, address, length):
        out = bytearray()
        while len(out) < length:
            page, start = divmod(address + len(out), self.PAGE)
            count = min(length - len(out), self.PAGE - start)
            buffer = self.pages.get(page)
            out += buffer[start:start + count] if buffer else bytes(count)
        return bytes(out)

    def add_error(self, address, length):
        self.error_ranges.append((address, address + length))

    def clear_errors(self):
        self.error_ranges = []

    def has_error(self, address, length):
        end = address + length
        return any(low < end and address < high for low, high in self.error_ranges)


# ============================================================================
# Records
# ============================================================================

@dataclasses.dataclass
class Signature:
    sig_id: int
    data: bytes
    nocase: bool = False
    group: int = 0
    offset: int = 0
    depth: int = 0
    add_gen: int = 0
    delete_gen: int = ALL_ONES
    class_index: int = None
    record: int = None
    row: int = None


def record_bytes(signature):
    length = len(signature.data)
    image = bytearray(128)
    image[0:8] = signature.add_gen.to_bytes(8, "little")
    image[8:16] = signature.delete_gen.to_bytes(8, "little")
    image[16:18] = signature.sig_id.to_bytes(2, "little")
    image[18] = length
    image[19] = signature.class_index
    image[20] = 1 if signature.nocase else 0
    image[21] = signature.group
    image[22:24] = signature.offset.to_bytes(2, "little")
    image[24:26] = signature.depth.to_bytes(2, "little")
    image[96 - length:96] = signature.data
    return bytes(image)


# ============================================================================
# Bucket rows
# ============================================================================

@dataclasses.dataclass
class Slot:
    record: int
    fingerprint: int
    nocase: bool


class Row:
    def __init__(self, slots):
        self.slots = [None] * slots
        self.next = None

    def free_slot(self):
        for index, slot in enumerate(self.slots):
            if slot is None:
                return index
        return None

    def pack(self, build):
        value = 0
        for index, slot in enumerate(self.slots):
            if slot is not None:
                field = (slot.record | (slot.fingerprint << 16)
                         | (int(slot.nocase) << 26) | (1 << 27))
                value |= field << (28 * index)
        if self.next is not None:
            value |= self.next << (28 * build.slots)
            value |= 1 << (28 * build.slots + build.row_bits)
        return value


# ============================================================================
# Table
# ============================================================================

class Table:
    """Host view of records, bucket rows and filters, kept as the block holds them."""

    def __init__(self, build, dram=None, base=0x1000_0000):
        self.build = build
        self.dram = dram if dram is not None else DramImage()
        self.base = base
        self.rows = [Row(build.slots) for _ in range(build.rows)]
        self.filters = [[0] * 8 for _ in range(build.filters)]
        self.map = list(range(build.classes))
        self.spare = build.classes
        self.rebuilding = None
        self.signatures = {}
        self.class_load = [0] * build.classes
        self.next_extension = 0
        self.dirty_rows = set()
        self.dirty_filters = set()

    # ---------------------------------------------------------------- records

    def record_address(self, record):
        return self.base + 128 * record

    def write_record(self, signature):
        self.dram.write(self.record_address(signature.record), record_bytes(signature))

    def choose_class(self, length):
        lengths = self.build.class_lengths
        fitting = [c for c, size in enumerate(lengths) if size <= length]

        # Signatures of 3 bytes or more stay out of the 2-byte class, unless
        # the build has no longer class that fits
        long_classes = [c for c in fitting if lengths[c] >= LONG_CLASS]
        if long_classes:
            fitting = long_classes
        return min(fitting, key=lambda c: (self.class_load[c], -lengths[c]))

    def class_key(self, signature):
        return signature.data[-self.build.class_lengths[signature.class_index]:]

    def placement(self, signature):
        return key_placement(self.build, signature.class_index, self.class_key(signature),
                             signature.nocase)

    # ---------------------------------------------------------------- linking

    def plan_link(self, bucket):
        """Row choice for a new slot as the ADD descriptor names it."""
        home = self.rows[bucket]
        if home.free_slot() is not None:
            return NO_ROW, False, NO_ROW
        row = home.next
        while row is not None:
            if self.rows[row].free_slot() is not None:
                return row - self.build.buckets, False, NO_ROW
            row = self.rows[row].next
        if self.next_extension >= self.build.extension_rows:
            raise RuntimeError("extension rows exhausted")
        head = NO_ROW if home.next is None else home.next - self.build.buckets
        extension = self.next_extension
        self.next_extension += 1
        return extension, True, head

    def link(self, bucket, slot, row, new_row):
        if row == NO_ROW:
            target = bucket
        else:
            target = self.build.buckets + row
        if new_row:
            self.rows[target] = Row(self.build.slots)
            self.rows[target].next = self.rows[bucket].next
            self.rows[bucket].next = target
            self.dirty_rows.update((bucket, target))
        index = self.rows[target].free_slot()
        if index is None:
            raise RuntimeError(f"row {target} full")
        self.rows[target].slots[index] = slot
        self.dirty_rows.add(target)
        return target

    def set_filter(self, physical, indices):
        for j, index in enumerate(indices):
            self.filters[physical][j] |= 1 << index
        self.dirty_filters.add(physical)

    def add(self, signature, write=True, plan=None):
        """Place, link and filter a signature. Returns the ADD descriptor fields.

        A plan of row, new row and expected head overrides the host's own choice.
        """
        if signature.class_index is None:
            signature.class_index = self.choose_class(len(signature.data))
        if signature.record is None:
            signature.record = len(self.signatures)
        bucket, fingerprint, indices = self.placement(signature)
        row, new_row, head = plan if plan is not None else self.plan_link(bucket)
        signature.row = self.link(bucket, Slot(signature.record, fingerprint, signature.nocase),
                                  row, new_row)
        self.set_filter(self.map[signature.class_index], indices)
        if self.rebuilding == signature.class_index:
            self.set_filter(self.spare, indices)
        self.class_load[signature.class_index] += 1
        self.signatures[signature.record] = signature
        if write:
            self.write_record(signature)
        return row, new_row, head

    def row_field(self, row):
        return NO_ROW if row < self.build.buckets else row - self.build.buckets

    def unlink(self, signature):
        """Clear a signature's slot. Returns the row field of the UNLINK descriptor."""
        row = self.rows[signature.row]
        for index, slot in enumerate(row.slots):
            if slot is not None and slot.record == signature.record:
                row.slots[index] = None
                self.dirty_rows.add(signature.row)
                break
        self.class_load[signature.class_index] -= 1
        del self.signatures[signature.record]
        return self.row_field(signature.row)

    def unlink_row(self, bucket, extension):
        """Take an extension row off its chain. Returns the expected head field."""
        target = self.build.buckets + extension
        previous = bucket
        while self.rows[previous].next != target:
            previous = self.rows[previous].next
        self.rows[previous].next = self.rows[target].next
        self.dirty_rows.add(previous)
        return self.row_field(previous)

    # ---------------------------------------------------------------- rebuild

    def rebuild(self, class_index):
        self.rebuilding = class_index
        self.filters[self.spare] = [0] * 8
        self.dirty_filters.add(self.spare)

    def insert(self, class_index, key):
        folded = fold(key)
        self.set_filter(self.spare, filter_indices(self.build, window_hash(folded)))

    def swap(self):
        class_index = self.rebuilding
        self.map[class_index], self.spare = self.spare, self.map[class_index]
        self.rebuilding = None

    def live_keys(self, class_index):
        return [self.class_key(s) for s in self.signatures.values()
                if s.class_index == class_index]

    # ---------------------------------------------------------------- images

    def filter_words(self, physical, segment):
        bits = self.filters[physical][segment]
        return [(bits >> (64 * word)) & ((1 << 64) - 1)
                for word in range(self.build.segment_bits // 64)]

    def map_register(self):
        value = 0
        for c, physical in enumerate(self.map):
            value |= physical << (4 * c)
        return value


# ============================================================================
# Descriptors
# ============================================================================

def descriptor(opcode, flags=0, class_index=0, record=0, row=NO_ROW, head=NO_ROW,
               generation=0, suffix=b""):
    image = bytearray(64)
    image[0] = opcode
    image[1] = flags
    image[2] = class_index
    image[4:6] = record.to_bytes(2, "little")
    image[6:8] = row.to_bytes(2, "little")
    image[8:10] = head.to_bytes(2, "little")
    image[16:24] = generation.to_bytes(8, "little")
    if suffix:
        image[64 - len(suffix):64] = suffix
    return bytes(image)


def add_descriptor(table, signature, row, new_row, head, generation=None):
    flags = FLAG_NOCASE if signature.nocase else 0
    if new_row:
        flags |= FLAG_NEW_ROW
    if generation is not None:
        flags |= FLAG_COMMIT
    return descriptor(OP_ADD, flags, signature.class_index, signature.record, row, head,
                      generation or 0, table.class_key(signature))
