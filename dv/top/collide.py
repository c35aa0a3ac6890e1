# ============================================================================
# collide.py : chosen filter collisions under a known key
# ============================================================================

from dmsn_tables import FILTER_MATRIX, fold

UPPER = range(0x41, 0x5B)


# ============================================================================
# Key matrices
# ============================================================================

def key_columns(low, high):
    """Columns of K = L U for one distance, bit r of column c being K[r][c]."""
    lower = [[int(r == c) for c in range(8)] for r in range(8)]
    upper = [[int(r == c) for c in range(8)] for r in range(8)]
    for r in range(8):
        for c in range(8):
            if r > c:
                lower[r][c] = (low >> (r * (r - 1) // 2 + c)) & 1
            elif r < c:
                upper[r][c] = (high >> (c * (c - 1) // 2 + r)) & 1
    columns = []
    for c in range(8):
        value = 0
        for r in range(8):
            bit = 0
            for k in range(8):
                bit ^= lower[r][k] & upper[k][c]
            value |= bit << r
        columns.append(value)
    return columns


# ============================================================================
# Linear hash
# ============================================================================

class LinearHash:
    """The eight keyed filter hashes of one window length as a GF(2) map.

    Input bit 8d + c is bit c of the folded byte at distance d (distance 0 is
    the window's last byte). The output packs index j at bit hash_bits * j.
    """

    def __init__(self, build, length, words):
        self.build = build
        self.length = length
        self.field = build.hash_bits
        mask = build.segment_bits - 1
        self.columns = []
        for distance in range(length):
            low = words[2 * distance] & 0x0FFFFFFF
            high = words[2 * distance + 1] & 0x0FFFFFFF
            for keyed in key_columns(low, high):
                value = 0
                for j in range(8):
                    part = 0
                    for bit in range(8):
                        if (keyed >> bit) & 1:
                            part ^= FILTER_MATRIX[j][distance][bit]
                    value |= (part & mask) << (self.field * j)
                self.columns.append(value)

        # Column elimination, keeping the input combination of every basis vector
        self.basis = {}
        self.null = []
        for index, column in enumerate(self.columns):
            vector, combination = self._reduce(column, 1 << index)
            if vector:
                self.basis[vector.bit_length() - 1] = (vector, combination)
            else:
                self.null.append(combination)

    def _reduce(self, vector, combination):
        while vector:
            pivot = vector.bit_length() - 1
            if pivot not in self.basis:
                break
            basis_vector, basis_combination = self.basis[pivot]
            vector ^= basis_vector
            combination ^= basis_combination
        return vector, combination

    @property
    def rank(self):
        return len(self.basis)

    def apply(self, bits):
        value = 0
        index = 0
        while bits:
            if bits & 1:
                value ^= self.columns[index]
            bits >>= 1
            index += 1
        return value

    def window_bits(self, window):
        bits = 0
        for distance in range(self.length):
            bits |= window[self.length - 1 - distance] << (8 * distance)
        return bits

    def window(self, bits):
        return bytes((bits >> (8 * distance)) & 0xFF for distance in reversed(range(self.length)))

    def indices(self, window):
        value = self.apply(self.window_bits(fold(window)))
        mask = (1 << self.field) - 1
        return [(value >> (self.field * j)) & mask for j in range(8)]

    def pack(self, indices):
        value = 0
        for j, index in enumerate(indices):
            value |= index << (self.field * j)
        return value

    def solve(self, indices, rng):
        """A random folded window with these eight indices, or None."""
        residue, combination = self._reduce(self.pack(indices), 0)
        if residue:
            return None
        for vector in self.null:
            if rng.getrandbits(1):
                combination ^= vector
        return self.window(combination)


# ============================================================================
# False candidates
# ============================================================================

def false_windows(build, length, words, keys, rng, count, limit=200000):
    """Windows whose every index is that of a loaded key, none equal to a key.

    Half the targets take all eight indices from one key, which needs the map
    to have a null space, and the rest mix the indices of eight keys. A window
    with a byte in 0x41 to 0x5A is dropped, because no payload folds to it.
    """
    linear = LinearHash(build, length, words)
    folded = {fold(key) for key in keys}
    targets = [linear.indices(key) for key in keys]
    windows = []
    tries = 0
    while len(windows) < count:
        tries += 1
        if tries > limit:
            raise RuntimeError(f"{len(windows)} colliding windows of {length} bytes after "
                               f"{limit} tries (rank {linear.rank})")
        if linear.null and rng.getrandbits(1):
            indices = rng.choice(targets)
        else:
            indices = [rng.choice(targets)[j] for j in range(8)]
        window = linear.solve(indices, rng)
        if window is None or window in folded or any(byte in UPPER for byte in window):
            continue
        windows.append(window)
    return windows, linear


def segment_fill(table, physical):
    """Fraction of set bits in each segment of one physical filter."""
    return [bin(bits).count("1") / table.build.segment_bits for bits in table.filters[physical]]


def probe_rate(table, class_index):
    """Chance that a random window passes a class's filter."""
    rate = 1.0
    for fill in segment_fill(table, table.map[class_index]):
        rate *= fill
    return rate
