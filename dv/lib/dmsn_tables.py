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

# Filter words: 32 data bits, even parity in stored bit 32
FILTER_WORD_BITS = 32
FILTER_WORD_MASK = (1 << FILTER_WORD_BITS) - 1
FILTER_PARITY_BIT = FILTER_WORD_BITS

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
FLAG_FAMILY_B = 0x10

# Filter families, one per key bank
FAMILY_A = 0
FAMILY_B = 1
FAMILIES = (FAMILY_A, FAMILY_B)


def fold(data):
    return bytes(data).translate(FOLD)


def parity(value):
    return bin(value).count("1") & 1


def filter_stored(data):
    """Stored filter word of 32 data bits, with its even-parity bit."""
    data &= FILTER_WORD_MASK
    return data | (parity(data) << FILTER_PARITY_BIT)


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
    held_lines: int
    held_descriptors: int
    hole_entries: int
    cache_records: int
    tracker_entries: int
    channels: int
    fills: int
    channel_waits: int

    cache_ways = 4
    record_bits = 16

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

    @property
    def segment_words(self):
        return self.segment_bits // FILTER_WORD_BITS

    @property
    def cache_sets(self):
        return self.cache_records // self.cache_ways

    @property
    def channel_records(self):
        return (1 << self.record_bits) // self.channels

    def channel_of(self, record):
        return record & 1 if self.channels == 2 else 0

    def cache_set(self, record):
        """Cache set of a record: bit 0 picks the channel in two-channel builds."""
        if self.channels == 2:
            record >>= 1
        return record & (self.cache_sets - 1)

    @property
    def set_stride(self):
        """Record step between records of one channel and one cache set."""
        return self.channels * self.cache_sets

    def record_in_set(self, set_index, channel=0):
        """Lowest record of a channel that falls in a cache set."""
        set_index &= self.cache_sets - 1
        return (set_index << 1) | channel if self.channels == 2 else set_index


LARGE = Build("large", 32, (2, 3, 4, 5, 6, 8, 12, 16), 4096, 16, 4096, 4096, 16, 1024, 9216, 512,
              2048, 256, 64, 1024, 128, 2, 64, 32)
SMALL = Build("small", 8, (2, 3, 4, 5, 6, 8, 12, 16), 4096, 4, 1024, 4096, 16, 1024, 9216, 128,
              1024, 64, 16, 256, 32, 1, 16, 8)
LAYOUT = Build("layout", 4, (2, 4), 256, 2, 16, 64, 4, 16, 1024, 16, 64, 8, 4, 16, 8, 2, 4, 4)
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


# ============================================================================
# Hash keys
# ============================================================================

KEY_WORDS = 2 * DISTANCES
KEY_FIELD = (1 << 28) - 1
IDENTITY_KEY = (0,) * KEY_WORDS
FILTER_PART = (1 << FILTER_WIDTH) - 1


def key_matrix(low, high):
    """K = L U over GF(2) as eight row bytes, bit c of row r being K[r][c]."""
    lower = [1 << row for row in range(8)]
    upper = [1 << row for row in range(8)]
    for row in range(8):
        for column in range(row):
            if (low >> (row * (row - 1) // 2 + column)) & 1:
                lower[row] |= 1 << column
            if (high >> (row * (row - 1) // 2 + column)) & 1:
                upper[column] |= 1 << row
    product = []
    for row in range(8):
        value = 0
        for inner in range(8):
            if (lower[row] >> inner) & 1:
                value ^= upper[inner]
        product.append(value)
    return tuple(product)


def key_matrices(words):
    """Sixteen key matrices from the 32 words of a bank, low word of each distance first."""
    if len(words) != KEY_WORDS:
        raise ValueError(f"a key has {KEY_WORDS} words, not {len(words)}")
    return [key_matrix(words[2 * d] & KEY_FIELD, words[2 * d + 1] & KEY_FIELD)
            for d in range(DISTANCES)]


def keyed_byte(matrix, value):
    result = 0
    for row, bits in enumerate(matrix):
        result |= (bin(bits & value).count("1") & 1) << row
    return result


def random_key(rng):
    return [rng.getrandbits(28) for _ in range(KEY_WORDS)]


_keyed_tables = {}


def keyed_tables(words):
    """COMBINED with each filter field taken through the key, the bucket field kept."""
    name = tuple(word & KEY_FIELD for word in words)
    if name == IDENTITY_KEY:
        return COMBINED
    if name not in _keyed_tables:
        tables = []
        for distance, matrix in enumerate(key_matrices(name)):
            row = COMBINED[distance]
            tables.append([(row[byte] & ~FILTER_PART)
                           | (row[keyed_byte(matrix, byte)] & FILTER_PART)
                           for byte in range(256)])
        _keyed_tables[name] = tables
    return _keyed_tables[name]


def keyed_window_hash(key, words=IDENTITY_KEY):
    """Combined hash of a folded window hashed with a bank's key words."""
    tables = keyed_tables(words)
    value = 0
    length = len(key)
    for distance in range(length):
        value ^= tables[distance][key[length - 1 - distance]]
    return value


def keyed_filter_indices(build, key, words=IDENTITY_KEY):
    """Eight filter bit indices of a class key, folded here, under a bank's key."""
    return filter_indices(build, keyed_window_hash(fold(key), words))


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


RECORD_BYTES = 128

# Bytes written over a record field by plant_record_faults: offset and value
FIELD_FAULTS = ((18, 1), (18, 65), (19, 8), (21, 16))


def suffix_chain(rng, alphabet, count=40, first_sig=2000, suffix=b"-shared-suffix16"):
    """Signatures of one class that share a long suffix, so that they chain."""
    return [Signature(first_sig + index, bytes(rng.choice(alphabet) for _ in range(4)) + suffix,
                      class_index=7) for index in range(count)]


def plant_record_faults(table, rng, signatures):
    """Three failing records on each channel, and four records with a field overwritten."""
    for parity_bit in (0, 1):
        for signature in rng.sample([s for s in signatures if s.record % 2 == parity_bit], 3):
            table.add_record_error(signature.record)
    for signature in rng.sample(signatures, 4):
        field = rng.choice(FIELD_FAULTS)
        table.write_record_bytes(signature.record, field[0], bytes([field[1]]))


def record_bytes(signature):
    length = len(signature.data)
    image = bytearray(RECORD_BYTES)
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

TABLE_BASES = (0x1000_0000, 0x3_4000_0000)


class Table:
    """Host view of records, bucket rows and filters, kept as the block holds them.

    Records live in one memory image per DRAM channel, each from its own base.
    """

    def __init__(self, build, images=None, bases=TABLE_BASES):
        self.build = build
        if images is None:
            images = [DramImage() for _ in range(build.channels)]
        self.images = list(images)
        self.bases = list(bases[:build.channels])
        self.rows = [Row(build.slots) for _ in range(build.rows)]
        self.filters = [[0] * 8 for _ in range(build.filters)]
        self.map = list(range(build.classes))
        self.spare = build.classes
        self.rebuilding = None
        self.signatures = {}
        self.class_load = [0] * build.classes
        self.next_extension = 0
        self.free_rows = []
        self.dirty_rows = set()
        self.dirty_filters = set()
        self.reset_block()

    def reset_block(self):
        """Keys, families, holds flags and row in-use bits as a reset leaves them."""
        self.keys = [list(IDENTITY_KEY), list(IDENTITY_KEY)]
        self.family = [FAMILY_A] * self.build.filters
        self.holds = [False] * self.build.filters
        self.row_in_use = [False] * self.build.extension_rows

    # ---------------------------------------------------------------- keys

    def set_key(self, bank, index, word):
        self.keys[bank][index] = word & 0xFFFFFFFF

    def bank_in_use(self, bank):
        """A filter of the bank's family holds bits.

        The block also counts a bank in use while an ADD or INSERT that sets
        bits with its family, or would if it passed its checks, executes, which
        the host view cannot see.
        """
        return any(self.holds[p] and self.family[p] == bank for p in range(self.build.filters))

    def key_status(self):
        """KEY_STATUS fields as the table predicts them."""
        return {"in_use": [self.bank_in_use(FAMILY_A), self.bank_in_use(FAMILY_B)],
                "family": list(self.family), "holds": list(self.holds)}

    def filter_index(self, physical, key):
        """Filter bit indices of a class key under the family of one filter."""
        return keyed_filter_indices(self.build, key, self.keys[self.family[physical]])

    # ---------------------------------------------------------------- records

    def record_address(self, record):
        """Channel and address of a record."""
        channel = self.build.channel_of(record)
        index = record >> 1 if self.build.channels == 2 else record
        return channel, self.bases[channel] + RECORD_BYTES * index

    def record_of(self, channel, address):
        """Record read by a fill at an address of a channel, or None."""
        if channel >= len(self.bases):
            return None
        index, offset = divmod(address - self.bases[channel], RECORD_BYTES)
        if offset or not 0 <= index < self.build.channel_records:
            return None
        return (index << 1) | channel if self.build.channels == 2 else index

    def record_image(self, record):
        """Memory image of the record's channel and the record's address in it."""
        channel, address = self.record_address(record)
        return self.images[channel], address

    def read_record(self, record, length=RECORD_BYTES):
        image, address = self.record_image(record)
        return image.read(address, length)

    def write_record_bytes(self, record, offset, data):
        image, address = self.record_image(record)
        image.write(address + offset, data)

    def add_record_error(self, record):
        """Answer every read of the record with SLVERR."""
        image, address = self.record_image(record)
        image.add_error(address, RECORD_BYTES)

    def record_has_error(self, record):
        image, address = self.record_image(record)
        return image.has_error(address, RECORD_BYTES)

    def write_record(self, signature):
        self.write_record_bytes(signature.record, 0, record_bytes(signature))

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
        head = NO_ROW if home.next is None else home.next - self.build.buckets
        if self.next_extension < self.build.extension_rows:
            extension = self.next_extension
            self.next_extension += 1
        elif self.free_rows:
            extension = self.free_rows.pop(0)
        else:
            raise RuntimeError("extension rows exhausted")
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
            self.row_in_use[row] = True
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
        self.holds[physical] = True
        self.dirty_filters.add(physical)

    def add(self, signature, write=True, plan=None, filtered=True):
        """Place, link and filter a signature. Returns the ADD descriptor fields.

        A plan of row, new row and expected head overrides the host's own choice.
        An ADD that fails with PARITY links its record and sets no filter bit,
        which filtered=False gives.
        """
        if signature.class_index is None:
            signature.class_index = self.choose_class(len(signature.data))
        if signature.record is None:
            signature.record = len(self.signatures)
        bucket, fingerprint, _ = self.placement(signature)
        row, new_row, head = plan if plan is not None else self.plan_link(bucket)
        signature.row = self.link(bucket, Slot(signature.record, fingerprint, signature.nocase),
                                  row, new_row)
        key = self.class_key(signature)
        physical = self.map[signature.class_index]
        if filtered:
            self.set_filter(physical, self.filter_index(physical, key))
            if self.rebuilding == signature.class_index:
                self.set_filter(self.spare, self.filter_index(self.spare, key))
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
        self.row_in_use[extension] = False
        self.dirty_rows.add(previous)
        return self.row_field(previous)

    def release_row(self, extension):
        """Let plan_link reuse an extension row once no packet can still walk it."""
        if self.row_in_use[extension]:
            raise RuntimeError(f"extension row {extension} is still in use")
        self.free_rows.append(extension)

    # ---------------------------------------------------------------- rebuild

    # Only a filter whose holds flag is set is cleared. Bits deposited by the
    # backdoor leave the flag clear, so they outlive a REBUILD or SWAP.
    def clear_filter(self, physical):
        if self.holds[physical]:
            self.filters[physical] = [0] * 8
            self.holds[physical] = False
            self.dirty_filters.add(physical)

    def rebuild(self, class_index, family=FAMILY_A):
        self.rebuilding = class_index
        self.clear_filter(self.spare)
        self.family[self.spare] = family

    def insert(self, class_index, key):
        self.set_filter(self.spare, self.filter_index(self.spare, key))

    def swap(self):
        """Give the rebuilding class the spare. The old filter is cleared as the new spare."""
        class_index = self.rebuilding
        self.map[class_index], self.spare = self.spare, self.map[class_index]
        self.rebuilding = None
        self.clear_filter(self.spare)

    def reset_map(self):
        self.map = list(range(self.build.classes))
        self.spare = self.build.classes
        self.rebuilding = None

    def refilter(self):
        """Filter bits of the live keys under the present keys and families."""
        for physical in range(self.build.filters):
            self.filters[physical] = [0] * 8
            self.dirty_filters.add(physical)
        for signature in self.signatures.values():
            key = self.class_key(signature)
            for physical in self.filters_of(signature.class_index):
                for j, index in enumerate(self.filter_index(physical, key)):
                    self.filters[physical][j] |= 1 << index

    def filters_of(self, class_index):
        if self.rebuilding == class_index:
            return (self.map[class_index], self.spare)
        return (self.map[class_index],)

    def live_keys(self, class_index):
        return [self.class_key(s) for s in self.signatures.values()
                if s.class_index == class_index]

    # ---------------------------------------------------------------- images

    def filter_words(self, physical, segment):
        """Stored words of one filter segment, parity included."""
        bits = self.filters[physical][segment]
        return [filter_stored(bits >> (FILTER_WORD_BITS * word))
                for word in range(self.build.segment_words)]

    def filter_bit(self, physical, segment, index):
        return (self.filters[physical][segment] >> index) & 1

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


def rebuild_descriptor(class_index, family=FAMILY_A):
    return descriptor(OP_REBUILD, FLAG_FAMILY_B if family == FAMILY_B else 0, class_index)


def insert_descriptor(class_index, key):
    return descriptor(OP_INSERT, class_index=class_index, suffix=key)


def swap_descriptor(class_index):
    return descriptor(OP_SWAP, class_index=class_index)


def rebuild_images(table, class_index, family=FAMILY_A):
    """REBUILD, an INSERT per live key and SWAP of one class, applied to the table."""
    images = [rebuild_descriptor(class_index, family)]
    table.rebuild(class_index, family)
    for key in table.live_keys(class_index):
        images.append(insert_descriptor(class_index, key))
        table.insert(class_index, key)
    images.append(swap_descriptor(class_index))
    table.swap()
    return images


def add_descriptor(table, signature, row, new_row, head, generation=None):
    flags = FLAG_NOCASE if signature.nocase else 0
    if new_row:
        flags |= FLAG_NEW_ROW
    if generation is not None:
        flags |= FLAG_COMMIT
    return descriptor(OP_ADD, flags, signature.class_index, signature.record, row, head,
                      generation or 0, table.class_key(signature))
