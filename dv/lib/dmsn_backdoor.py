# ============================================================================
# dmsn_backdoor.py : bit errors in the filter and record cache arrays
# ============================================================================

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

RECORD_KEPT_BYTES = 96
CACHE_DATA_BITS = 8 * RECORD_KEPT_BYTES
CACHE_PARITY_BITS = CACHE_DATA_BITS // 64
TAG_FIELDS = ("tag", "valid", "parity")


# ============================================================================
# Cache tag layout
# ============================================================================

# Two-channel builds take the set index from record bits S:1 and keep the
# channel bit, record bit 0, as bit 0 of the tag, so that a flip of tag bit 0
# names the record of the other channel at the same index.
def cache_set_bits(build):
    return (build.cache_sets - 1).bit_length()


def cache_tag_of(build, record):
    set_bits = cache_set_bits(build)
    if build.channels == 2:
        return (record >> (set_bits + 1)) << 1 | (record & 1)
    return record >> set_bits


def record_of_tag(build, set_index, tag):
    set_bits = cache_set_bits(build)
    if build.channels == 2:
        return (tag >> 1) << (set_bits + 1) | set_index << 1 | (tag & 1)
    return tag << set_bits | set_index


def cache_tag_bits(build):
    return build.record_bits - cache_set_bits(build)


class Bits:
    """A value in the simulator, whole or as a slice of a packed vector.

    Writes take effect at once. A write in the cycle of a rising edge is then
    overwritten by a block write of that edge, never merged with a stale read.
    """

    def __init__(self, handle, low=0, width=None):
        self.handle = handle
        self.low = low
        self.width = len(handle) if width is None else width

    @property
    def mask(self):
        return (1 << self.width) - 1

    def read(self):
        return (int(self.handle.value) >> self.low) & self.mask

    def write(self, value):
        if self.low == 0 and self.width == len(self.handle):
            self.handle.value = Immediate(value & self.mask)
            return
        whole = int(self.handle.value) & ~(self.mask << self.low)
        self.handle.value = Immediate(whole | ((value & self.mask) << self.low))

    def element(self, index, count):
        """Element index of count, by handle where the simulator gives one."""
        if self.low == 0 and self.width == len(self.handle):
            try:
                return Bits(self.handle[index])
            except (IndexError, TypeError, AttributeError, NotImplementedError):
                pass
        width = self.width // count
        return Bits(self.handle, self.low + width * index, width)


class Stuck:
    """A bit held at one value until released."""

    def __init__(self, bits, bit, value, clock):
        self.bits = bits
        self.bit = bit
        self.value = value
        self.clock = clock
        self.hold()
        self.task = cocotb.start_soon(self.run())

    def hold(self):
        word = self.bits.read()
        held = (word & ~(1 << self.bit)) | (self.value << self.bit)
        if held != word:
            self.bits.write(held)

    # The bit is written back on the falling edge, so the write of a rising
    # edge is overridden before the next one reads the RAM.
    async def run(self):
        while True:
            await FallingEdge(self.clock)
            self.hold()

    def release(self):
        self.task.cancel()


class Backdoor:
    def __init__(self, env):
        self.env = env
        self.build = env.build
        self.top = env.dut.u_top

    # ------------------------------------------------------------ filters

    def filter_ram(self, physical, segment, ram):
        """RAM of shadow 'a' or 'b', or of read port (copy, port)."""
        node = self.top.u_bloom.g_filter[physical].g_segment[segment]
        if ram == "a":
            return node.u_shadow_a
        if ram == "b":
            return node.u_shadow_b
        copy, port = ram
        return node.g_copy[copy].u_copy.g_copy[port].u_copy

    def filter_bits(self, physical, segment, word, ram):
        return Bits(self.filter_ram(physical, segment, ram).g_flops.memory[word])

    def filter_word(self, physical, segment, word, ram):
        return self.filter_bits(physical, segment, word, ram).read()

    def flip_filter(self, physical, segment, word, bit, ram):
        bits = self.filter_bits(physical, segment, word, ram)
        bits.write(bits.read() ^ (1 << bit))

    def stick_filter(self, physical, segment, word, bit, value, ram):
        return Stuck(self.filter_bits(physical, segment, word, ram), bit, value,
                     self.env.dut.clk)

    def ram_names(self):
        """Every RAM of a segment: both shadows, then every read port."""
        return ["a", "b"] + [(copy, port) for copy in range(self.build.copies)
                             for port in range(2)]

    # ------------------------------------------------------------ record cache

    def cache_data_bits(self, set_index, way, copy):
        memory = self.top.u_cache.u_data.g_copy[copy].u_copy.g_flops.memory
        return Bits(memory[set_index * self.build.cache_ways + way])

    def cache_data(self, set_index, way, copy):
        return self.cache_data_bits(set_index, way, copy).read()

    def flip_cache_data(self, set_index, way, bit, copy):
        bits = self.cache_data_bits(set_index, way, copy)
        bits.write(bits.read() ^ (1 << bit))

    def stick_cache_data(self, set_index, way, bit, value, copy):
        return Stuck(self.cache_data_bits(set_index, way, copy), bit, value, self.env.dut.clk)

    def cache_tag_bits(self, set_index, way, field):
        handle = {"tag": self.top.u_cache.tag_q, "valid": self.top.u_cache.tag_valid_q,
                  "parity": self.top.u_cache.tag_parity_q}[field]
        sets = Bits(handle).element(set_index, self.build.cache_sets)
        return sets.element(way, self.build.cache_ways)

    def cache_tag(self, set_index, way, field):
        return self.cache_tag_bits(set_index, way, field).read()

    def flip_cache_tag(self, set_index, way, field, bit=0):
        if field not in TAG_FIELDS:
            raise ValueError(f"tag field {field!r}, not one of {TAG_FIELDS}")
        bits = self.cache_tag_bits(set_index, way, field)
        bits.write(bits.read() ^ (1 << bit))

    def cache_way_of(self, record):
        """Set and way whose valid tag entry names the record, or None."""
        set_index = self.build.cache_set(record)
        tag = cache_tag_of(self.build, record)
        for way in range(self.build.cache_ways):
            valid = self.cache_tag(set_index, way, "valid")
            if valid and self.cache_tag(set_index, way, "tag") == tag:
                return set_index, way
        return None

    def cache_line_of(self, record):
        """Set and way of the valid line that holds a record, or None.

        A line is taken as the record's when it is valid and its kept bytes
        equal the record's image in memory.
        """
        image = self.env.table.read_record(record, RECORD_KEPT_BYTES)
        want = int.from_bytes(image, "little")
        mask = (1 << CACHE_DATA_BITS) - 1
        for set_index in range(self.build.cache_sets):
            for way in range(self.build.cache_ways):
                if not self.cache_tag(set_index, way, "valid"):
                    continue
                if self.cache_data(set_index, way, 0) & mask == want:
                    return set_index, way
        return None
