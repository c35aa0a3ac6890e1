# ============================================================================
# dmsn_filter_model.py : keyed filter hash reference and build figures
# ============================================================================

import importlib.util
import os
import pathlib

ROOT = pathlib.Path(os.environ.get("DMSN_ROOT", pathlib.Path(__file__).resolve().parents[3]))

HASHES = 8
WORD_BITS = 32

# Build figures from the interface specification, keyed by bytes per beat
BUILDS = {
    32: dict(name="large", beat_bytes=32, lengths=[2, 3, 4, 5, 6, 8, 12, 16], hash_bits=12),
    8: dict(name="small", beat_bytes=8, lengths=[2, 3, 4, 5, 6, 8, 12, 16], hash_bits=12),
    4: dict(name="layout", beat_bytes=4, lengths=[2, 4], hash_bits=8),
}


def load_matrix():
    """FILTER_MATRIX[j][d][b] as drawn by the table generator."""
    spec = importlib.util.spec_from_file_location(
        "gen_hash_tables", ROOT / "scripts" / "gen_hash_tables.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    filter_rows, _, _ = module.draw()
    return filter_rows


def fold(value):
    return value + 0x20 if 0x41 <= value <= 0x5A else value


# ============================================================================
# Hash keys
# ============================================================================

DISTANCES = 16
KEY_WORDS = 2 * DISTANCES
IDENTITY = [1 << row for row in range(8)]
KEYED_TABLES_KEPT = 16


def key_matrix(low, high):
    """K = L U over GF(2) as eight row bytes, bit c of row r being K[r][c]."""
    lower = list(IDENTITY)
    upper = list(IDENTITY)
    for row in range(8):
        for column in range(row):
            if low >> (row * (row - 1) // 2 + column) & 1:
                lower[row] |= 1 << column
    for column in range(8):
        for row in range(column):
            if high >> (column * (column - 1) // 2 + row) & 1:
                upper[row] |= 1 << column
    result = []
    for row in range(8):
        total = 0
        for inner in range(8):
            if lower[row] >> inner & 1:
                total ^= upper[inner]
        result.append(total)
    return result


def key_matrices(words):
    """Sixteen key matrices from the 32 words of a bank, low word first."""
    assert len(words) == KEY_WORDS
    return [key_matrix(words[2 * d], words[2 * d + 1]) for d in range(DISTANCES)]


def key_product(matrix, value):
    result = 0
    for row in range(8):
        if bin(matrix[row] & value).count("1") & 1:
            result |= 1 << row
    return result


def pack_keys(banks):
    """key_banks_t value of per-bank matrix lists, bank A first."""
    value = 0
    for bank, matrices in enumerate(banks):
        for d, matrix in enumerate(matrices):
            for row, row_bits in enumerate(matrix):
                value |= row_bits << (((bank * DISTANCES + d) * 8 + row) * 8)
    return value


class FilterModel:
    """Figures of one build and its hash tables."""

    def __init__(self, beat_bytes):
        figures = BUILDS[beat_bytes]
        self.name = figures["name"]
        self.beat_bytes = beat_bytes
        self.lengths = figures["lengths"]
        self.classes = len(self.lengths)
        self.filters = self.classes + 1
        self.hash_bits = figures["hash_bits"]
        self.segment_bits = 1 << self.hash_bits
        self.words = self.segment_bits // WORD_BITS
        self.history = max(self.lengths) - 1
        self.window_bytes = self.beat_bytes + self.history
        self.filter_bits = (self.filters - 1).bit_length()
        mask = (1 << self.hash_bits) - 1
        matrix = load_matrix()
        # product[j][d][byte] is the XOR of the rows picked by the byte's bits
        self.product = []
        for j in range(HASHES):
            per_distance = []
            for d in range(max(self.lengths)):
                table = []
                for value in range(256):
                    total = 0
                    for b in range(8):
                        if value >> b & 1:
                            total ^= matrix[j][d][b]
                    table.append(total & mask)
                per_distance.append(table)
            self.product.append(per_distance)
        self.keyed = {}

    def tables(self, keys=None):
        """Products of the folded byte through K[d] and then FILTER_MATRIX."""
        if keys is None:
            return self.product
        name = tuple(tuple(matrix) for matrix in keys[:max(self.lengths)])
        if name not in self.keyed:
            if len(self.keyed) >= KEYED_TABLES_KEPT:
                self.keyed.clear()
            keyed = [[key_product(matrix, value) for value in range(256)] for matrix in name]
            self.keyed[name] = [
                [[self.product[j][d][keyed[d][value]] for value in range(256)]
                 for d in range(len(name))]
                for j in range(HASHES)]
        return self.keyed[name]

    def key_hashes(self, key, keys=None):
        """Eight hashes of a folded key, key[-1] being the window's last byte.

        keys holds the key_matrices() of the family's bank, and None stands
        for the zero key.
        """
        product = self.tables(keys)
        result = []
        for j in range(HASHES):
            total = 0
            for d in range(len(key)):
                total ^= product[j][d][key[len(key) - 1 - d]]
            result.append(total)
        return result

    def window_hashes(self, folded, keys=None):
        """hashes[p][c][j] for window bytes folded[0 .. window_bytes - 1].

        keys as for key_hashes.
        """
        product = self.tables(keys)
        result = []
        for p in range(self.beat_bytes):
            per_class = [[0] * HASHES for _ in range(self.classes)]
            for j in range(HASHES):
                total = 0
                index = 0
                table = product[j]
                for d in range(max(self.lengths)):
                    total ^= table[d][folded[self.history + p - d]]
                    if d + 1 == self.lengths[index]:
                        per_class[index][j] = total
                        index += 1
            result.append(per_class)
        return result

    def probe_hashes(self, folded, banks, families):
        """window_hashes with class c hashed by banks[bit c of families]."""
        per_bank = [self.window_hashes(folded, keys) for keys in banks]
        return [[per_bank[families >> c & 1][p][c] for c in range(self.classes)]
                for p in range(self.beat_bytes)]

    def class_families(self, mapping, flags):
        """Family bit of every class, family A where the map names no filter."""
        return sum((flags >> filter_index & 1) << index
                   for index, filter_index in enumerate(mapping) if filter_index < self.filters)

    def pack_hashes(self, hashes):
        value = 0
        for p in range(self.beat_bytes):
            for c in range(self.classes):
                for j in range(HASHES):
                    shift = ((p * self.classes + c) * HASHES + j) * self.hash_bits
                    value |= hashes[p][c][j] << shift
        return value

    def unpack_hashes(self, value):
        mask = (1 << self.hash_bits) - 1
        return [[[value >> (((p * self.classes + c) * HASHES + j) * self.hash_bits) & mask
                  for j in range(HASHES)] for c in range(self.classes)]
                for p in range(self.beat_bytes)]

    def folded_bytes(self, beat):
        """Window bytes of the folded field of a packed scan beat."""
        base = 8 * self.window_bytes
        return [beat >> (base + 8 * i) & 0xFF for i in range(self.window_bytes)]

    def with_folded(self, beat, folded):
        base = 8 * self.window_bytes
        field = 0
        for i, value in enumerate(folded):
            field |= value << (8 * i)
        mask = ((1 << base) - 1) << base
        return (beat & ~mask) | (field << base)

    def map_field(self, beat):
        """Class-to-filter map of a packed scan beat (the low meta field)."""
        base = 16 * self.window_bytes
        return [beat >> (base + c * self.filter_bits) & ((1 << self.filter_bits) - 1)
                for c in range(self.classes)]

    def with_map(self, beat, mapping):
        base = 16 * self.window_bytes
        width = self.classes * self.filter_bits
        field = 0
        for c, filter_index in enumerate(mapping):
            field |= filter_index << (c * self.filter_bits)
        mask = ((1 << width) - 1) << base
        return (beat & ~mask) | (field << base)


def build_of(window_valid_port):
    """Pick the build from the width of a probe mask port."""
    for beat_bytes, figures in BUILDS.items():
        if beat_bytes * len(figures["lengths"]) == len(window_valid_port):
            return FilterModel(beat_bytes)
    raise ValueError(f"no build has a probe mask of {len(window_valid_port)} bits")
