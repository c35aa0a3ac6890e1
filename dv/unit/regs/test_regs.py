# ============================================================================
# test_regs.py : register file through an AXI4-Lite master
# ============================================================================

import os
import pathlib
import re

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from dmsn_tb import reset, rng, start_clock, watchdog

# Register map of the interface specification
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
INT_STATUS = 0x010
INT_ENABLE = 0x014
TABLE_BASE_LO = 0x018
TABLE_BASE_HI = 0x01C
RING_BASE_LO = 0x020
RING_BASE_HI = 0x024
RING_SIZE = 0x028
RING_PRODUCER = 0x02C
RING_CONSUMER = 0x030
CHAIN_LIMIT = 0x034
DRAIN_GEN_LO = 0x038
DRAIN_GEN_HI = 0x03C
CUR_GEN_LO = 0x040
CUR_GEN_HI = 0x044
OLDEST_GEN_LO = 0x048
OLDEST_GEN_HI = 0x04C
FILTER_MAP = 0x050
SNAPSHOT = 0x054
VERSION = 0x058
KEY_STATUS = 0x05C
HOLD_WINDOW = 0x060
HOLD_LIMIT = 0x064
REASSEMBLY_STATUS = 0x068
PARITY_LOG = 0x06C
TABLE_BASE1_LO = 0x070
TABLE_BASE1_HI = 0x074
CACHE_RETIRED = 0x078
POLICE_ENABLE = 0x07C
COUNTER_BASE = 0x100
KEY_A = 0x200
KEY_B = 0x280
COUNTER_BASE_HIGH = 0x300
POLICE_GROUP_BASE = 0x400
POLICE_GROUPS = [POLICE_GROUP_BASE + 4 * group for group in range(16)]
COUNTERS = 53
LOW_BANK_COUNTERS = 32
REASSEMBLY_COUNTERS = range(20, 24)
PARITY_COUNTERS = range(24, 31)
CTRL_REASSEMBLY = 0x10
CTRL_SCRUB_ENABLE = 0x20
CAUSES = 7
CAUSE_DRAIN_REACHED = 2
CAUSE_PARITY_CORRECTED = 5
CAUSE_PARITY_HARD = 6
STEP_BITS = 9
STEP_MASK = (1 << STEP_BITS) - 1

# PARITY_LOG fields, and the parity_event_t a unit drives: valid, array,
# kind and location from the top bit down
PARITY_KINDS = ["ON_USE", "BY_SCRUB", "HARD", "ON_SET"]
PARITY_ARRAYS = ["FILTER", "SHADOW", "CACHE_TAG", "CACHE_DATA"]
LOG_OVERFLOW = 1 << 30
LOG_VALID = 1 << 31
EVENT_VALID = 1 << 20

# Small build: 8 bytes per beat, 8 classes, 32 tracker entries
SMALL_BUILD = 8 | 8 << 8 | 32 << 16
FILTERS = 9
BANKS = 2
DISTANCES = 16

# Small build: 1,024 held lines, 64 descriptors, 16 hole entries
HELD_LINES = 1024
HELD_DESCRIPTORS = 64
HOLE_ENTRIES = 16

RESET_VALUES = {
    ID: 0x444D534E,
    BUILD: SMALL_BUILD,
    CTRL: 0x21,
    STATUS: 0,
    INT_STATUS: 0,
    INT_ENABLE: 0,
    TABLE_BASE_LO: 0,
    TABLE_BASE_HI: 0,
    RING_BASE_LO: 0,
    RING_BASE_HI: 0,
    RING_SIZE: 0,
    RING_PRODUCER: 0,
    RING_CONSUMER: 0,
    CHAIN_LIMIT: 4,
    DRAIN_GEN_LO: 0xFFFFFFFF,
    DRAIN_GEN_HI: 0xFFFFFFFF,
    CUR_GEN_LO: 0,
    CUR_GEN_HI: 0,
    OLDEST_GEN_LO: 0,
    OLDEST_GEN_HI: 0,
    FILTER_MAP: 0x76543210,
    SNAPSHOT: 0,
    VERSION: 0x0106,
    KEY_STATUS: 0,
    HOLD_WINDOW: 0x0000FFFF,
    HOLD_LIMIT: 4096,
    REASSEMBLY_STATUS: 0,
    PARITY_LOG: 0,
    TABLE_BASE1_LO: 0,
    TABLE_BASE1_HI: 0,
    CACHE_RETIRED: 0,
    POLICE_ENABLE: 0,
    **{address: 0 for address in POLICE_GROUPS},
}

# Read-write registers and their writable bits
WRITABLE = {
    CTRL: 0x37,
    INT_ENABLE: 0x7F,
    TABLE_BASE_LO: 0xFFFFFFFF,
    TABLE_BASE_HI: 0xFFFFFFFF,
    RING_BASE_LO: 0xFFFFFFFF,
    RING_BASE_HI: 0xFFFFFFFF,
    RING_SIZE: 0x1F,
    RING_PRODUCER: 0xFFFF,
    CHAIN_LIMIT: 0xFF,
    DRAIN_GEN_LO: 0xFFFFFFFF,
    DRAIN_GEN_HI: 0xFFFFFFFF,
    HOLD_WINDOW: 0x7FFFFFFF,
    HOLD_LIMIT: 0xFFFFFFFF,
    POLICE_ENABLE: 0xFFFF,
    **{address: 0x00FFFFFF for address in POLICE_GROUPS},
}


def counter_address(n):
    """Low word of counter n: 0 to 31 in the first bank, the rest above the keys."""
    if n < LOW_BANK_COUNTERS:
        return COUNTER_BASE + 8 * n
    return COUNTER_BASE_HIGH + 8 * (n - LOW_BANK_COUNTERS)


# ============================================================================
# Key banks
# ============================================================================

def key_address(bank, distance, high):
    return (KEY_A, KEY_B)[bank] + 8 * distance + 4 * high


def key_matrix(low, high):
    """K = L U over GF(2) as rows of column bits, from the two key words."""
    lower = [[int(r == c) for c in range(8)] for r in range(8)]
    upper = [[int(r == c) for c in range(8)] for r in range(8)]
    for r in range(8):
        for c in range(r):
            lower[r][c] = low >> (r * (r - 1) // 2 + c) & 1
    for c in range(8):
        for r in range(c):
            upper[r][c] = high >> (c * (c - 1) // 2 + r) & 1
    return [[sum(lower[r][k] & upper[k][c] for k in range(8)) % 2 for c in range(8)]
            for r in range(8)]


def matrix_bits(matrix):
    """Packed key_matrix_t: row r in bits 8r+7:8r, column c at bit c of the row."""
    return sum(matrix[r][c] << (8 * r + c) for r in range(8) for c in range(8))


def banks_in_use(claim, family, holds):
    in_use = claim
    for f in range(FILTERS):
        if holds >> f & 1:
            in_use |= 1 << (family >> f & 1)
    return in_use


class KeyModel:
    """Stored key words of both banks and the matrices they give."""

    def __init__(self):
        self.words = [[[0, 0] for _ in range(DISTANCES)] for _ in range(BANKS)]

    def write(self, bank, distance, high, value, strobe):
        mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        old = self.words[bank][distance][high]
        self.words[bank][distance][high] = (old & ~mask | value & mask) & 0x0FFFFFFF

    def packed(self):
        value = 0
        for bank in range(BANKS):
            for distance in range(DISTANCES):
                low, high = self.words[bank][distance]
                value |= matrix_bits(key_matrix(low, high)) << (64 * (DISTANCES * bank + distance))
        return value


def drive_use(dut, claim, family, holds):
    dut.key_claim.value = claim
    dut.family.value = family
    dut.holds.value = holds


class RegsBench:

    def __init__(self, dut):
        self.dut = dut
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)
        self.counts = [0] * COUNTERS
        self.count_history = []
        self.counting = False
        self.cycle = 0

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), response.resp

    async def read_ok(self, address):
        value, resp = await self.read(address)
        assert resp == AxiResp.OKAY, f"read 0x{address:03x} answered {resp}"
        return value

    async def write(self, address, value, length=4):
        response = await self.master.write(address, value.to_bytes(length, "little"))
        return response.resp

    async def write_ok(self, address, value, length=4):
        resp = await self.write(address, value, length)
        assert resp == AxiResp.OKAY, f"write 0x{address:03x} answered {resp}"

    async def drive_counts(self, random):
        """Random steps into every counter, totals kept per cycle."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            value = 0
            if self.counting:
                for n in range(COUNTERS):
                    step = random.choice((0, 0, 1, 2, STEP_MASK, random.randrange(STEP_MASK + 1)))
                    value |= step << (n * STEP_BITS)
            dut.counts.value = value
            # Steps driven now are counted at the next rising edge
            self.count_history.append(list(self.counts))
            for n in range(COUNTERS):
                self.counts[n] += value >> (n * STEP_BITS) & STEP_MASK


def drive_status(dut, lines, descriptors, entries):
    dut.held_lines.value = lines
    dut.held_descriptors.value = descriptors
    dut.hole_entries.value = entries


def status_word(lines, descriptors, entries):
    return lines | descriptors << 16 | entries << 25


def drive_inputs(dut):
    dut.s_axil_awaddr.value = 0
    dut.s_axil_awprot.value = 0
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wdata.value = 0
    dut.s_axil_wstrb.value = 0
    dut.s_axil_wvalid.value = 0
    dut.s_axil_bready.value = 0
    dut.s_axil_araddr.value = 0
    dut.s_axil_arprot.value = 0
    dut.s_axil_arvalid.value = 0
    dut.s_axil_rready.value = 0
    dut.init_done.value = 0
    dut.status_state.value = 0
    dut.status_error.value = 0
    dut.status_consumer.value = 0
    dut.status_gen.value = 0
    dut.status_map.value = 0x76543210
    dut.oldest_gen.value = 0
    drive_status(dut, 0, 0, 0)
    dut.counts.value = 0
    dut.causes.value = 0
    dut.bloom_parity_event.value = 0
    dut.cache_parity_event.value = 0
    dut.cache_retired.value = 0
    drive_use(dut, 0, 0, 0)


async def start(dut):
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    await reset(dut)
    return RegsBench(dut)


@cocotb.test()
async def reset_values(dut):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)
    for address, value in RESET_VALUES.items():
        got = await bench.read_ok(address)
        assert got == value, f"0x{address:03x} reads 0x{got:08x}, reset value 0x{value:08x}"
    for n in range(COUNTERS):
        assert await bench.read_ok(counter_address(n)) == 0
        assert await bench.read_ok(counter_address(n) + 4) == 0
    assert int(dut.scan_enable.value) == 1
    assert int(dut.engine_enable.value) == 0
    assert int(dut.chain_limit.value) == 4
    assert int(dut.drain_gen.value) == (1 << 64) - 1
    assert int(dut.reassembly_enable.value) == 0
    assert int(dut.scrub_enable.value) == 0, "scrub enabled before INIT_DONE"
    assert int(dut.hold_window.value) == 0x0000FFFF
    assert int(dut.hold_limit.value) == 4096
    assert int(dut.irq.value) == 0
    assert int(dut.key.value) == KeyModel().packed(), "both banks hold the identity"
    assert int(dut.key_flush.value) == 0


@cocotb.test()
async def read_write_and_strobes(dut):
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(1)
    bench = await start(dut)
    expected = {a: RESET_VALUES[a] for a in WRITABLE}
    for _ in range(300):
        address = random.choice(list(WRITABLE))
        value = random.getrandbits(32)
        lane = random.randrange(4)
        if random.random() < 0.5:
            await bench.write_ok(address, value)
            written = value
            keep = 0
        else:
            # One byte through its lane
            await bench.write_ok(address + lane, value & 0xFF, 1)
            written = (value & 0xFF) << (8 * lane)
            keep = ~(0xFF << (8 * lane)) & 0xFFFFFFFF
        expected[address] = ((expected[address] & keep) | (written & ~keep)) & WRITABLE[address]
        got = await bench.read_ok(address)
        assert got == expected[address], f"0x{address:03x}: 0x{got:08x} != 0x{expected[address]:08x}"

    # Configuration outputs follow the registers
    ctrl = expected[CTRL]
    assert int(dut.scan_enable.value) == ctrl & 1
    assert int(dut.first_match_mode.value) == ctrl >> 1 & 1
    assert int(dut.engine_enable.value) == ctrl >> 2 & 1
    assert int(dut.table_base.value) == expected[TABLE_BASE_HI] << 32 | expected[TABLE_BASE_LO]
    assert int(dut.ring_base.value) == expected[RING_BASE_HI] << 32 | expected[RING_BASE_LO]
    assert int(dut.ring_size_log2.value) == expected[RING_SIZE]
    assert int(dut.ring_producer.value) == expected[RING_PRODUCER]
    assert int(dut.chain_limit.value) == expected[CHAIN_LIMIT]
    assert int(dut.drain_gen.value) == expected[DRAIN_GEN_HI] << 32 | expected[DRAIN_GEN_LO]
    assert int(dut.reassembly_enable.value) == ctrl >> 4 & 1
    assert int(dut.scrub_enable.value) == 0, "scrub enabled before INIT_DONE"
    assert int(dut.hold_window.value) == expected[HOLD_WINDOW]
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    assert int(dut.scrub_enable.value) == ctrl >> 5 & 1
    assert int(dut.hold_limit.value) == expected[HOLD_LIMIT]

    # Read-only registers ignore writes, SNAPSHOT reads 0
    for address in (ID, BUILD, STATUS, RING_CONSUMER, CUR_GEN_LO, FILTER_MAP, SNAPSHOT, VERSION,
                    KEY_STATUS, REASSEMBLY_STATUS, CACHE_RETIRED):
        before = await bench.read_ok(address)
        await bench.write_ok(address, 0xA5A5A5A5)
        assert await bench.read_ok(address) == before

    # Engine status fields
    dut.status_state.value = 3
    dut.status_error.value = 6
    dut.status_consumer.value = 0xBEEF
    dut.status_gen.value = 0x0123456789ABCDEF
    dut.status_map.value = 0x01234567
    dut.oldest_gen.value = 0x1111111122222222
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    assert await bench.read_ok(STATUS) == 1 | 3 << 2 | 6 << 4
    assert await bench.read_ok(RING_CONSUMER) == 0xBEEF
    assert await bench.read_ok(FILTER_MAP) == 0x01234567
    assert await bench.read_ok(CUR_GEN_LO) == 0x89ABCDEF
    assert await bench.read_ok(CUR_GEN_HI) == 0x01234567
    assert await bench.read_ok(OLDEST_GEN_LO) == 0x22222222
    assert await bench.read_ok(OLDEST_GEN_HI) == 0x11111111

    # The high word read after a low word belongs with it
    assert await bench.read_ok(CUR_GEN_LO) == 0x89ABCDEF
    dut.status_gen.value = 0x7777777700000000
    await ClockCycles(dut.clk, 2)
    assert await bench.read_ok(CUR_GEN_HI) == 0x01234567
    assert await bench.read_ok(CUR_GEN_LO) == 0
    assert await bench.read_ok(CUR_GEN_HI) == 0x77777777


@cocotb.test()
async def restart_pulse(dut):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)
    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.restart.value):
                pulses.append(1)

    cocotb.start_soon(watch())
    await bench.write_ok(CTRL, 0x5)
    await ClockCycles(dut.clk, 5)
    assert not pulses
    await bench.write_ok(CTRL, 0xD)
    await ClockCycles(dut.clk, 5)
    assert len(pulses) == 1, f"{len(pulses)} restart cycles"
    assert await bench.read_ok(CTRL) == 0x5, "ENGINE_RESTART reads 0"
    assert int(dut.engine_enable.value) == 1

    # With REASSEMBLY in the same write
    await bench.write_ok(CTRL, 0x1D)
    await ClockCycles(dut.clk, 5)
    assert len(pulses) == 2, f"{len(pulses)} restart cycles"
    assert await bench.read_ok(CTRL) == 0x15
    assert int(dut.reassembly_enable.value) == 1


@cocotb.test()
async def reassembly_registers(dut):
    """HOLD_WINDOW bit 31, byte lanes of the reassembly registers and CTRL bit 4."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)

    # Bit 31 of HOLD_WINDOW reads 0 and never reaches the configuration
    await bench.write_ok(HOLD_WINDOW, 0xFFFFFFFF)
    assert await bench.read_ok(HOLD_WINDOW) == 0x7FFFFFFF
    assert int(dut.hold_window.value) == 0x7FFFFFFF
    await bench.write_ok(HOLD_WINDOW + 3, 0x80, 1)
    assert await bench.read_ok(HOLD_WINDOW) == 0x00FFFFFF
    await bench.write_ok(HOLD_WINDOW + 1, 0x12, 1)
    assert await bench.read_ok(HOLD_WINDOW) == 0x00FF12FF
    assert int(dut.hold_window.value) == 0x00FF12FF

    # Half-word lanes of HOLD_LIMIT
    await bench.write_ok(HOLD_LIMIT + 2, 0xBEEF, 2)
    assert await bench.read_ok(HOLD_LIMIT) == 0xBEEF1000
    await bench.write_ok(HOLD_LIMIT, 0x0001, 2)
    assert await bench.read_ok(HOLD_LIMIT) == 0xBEEF0001
    assert int(dut.hold_limit.value) == 0xBEEF0001

    # REASSEMBLY sits in byte 0 of CTRL, and bits 31:6 stay clear
    await bench.write_ok(CTRL + 1, 0xFF, 1)
    assert await bench.read_ok(CTRL) == 0x21
    await bench.write_ok(CTRL, 0xFFFFFFFF)
    assert await bench.read_ok(CTRL) == 0x37
    assert int(dut.reassembly_enable.value) == 1
    await bench.write_ok(CTRL, 0x01, 1)
    assert await bench.read_ok(CTRL) == 0x1
    assert int(dut.reassembly_enable.value) == 0

    # REASSEMBLY_STATUS ignores writes with OKAY
    await bench.write_ok(REASSEMBLY_STATUS, 0xFFFFFFFF)
    assert await bench.read_ok(REASSEMBLY_STATUS) == 0


@cocotb.test()
async def reassembly_enable_timing(dut):
    """The enable changes at the edge that raises the write response."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    await reset(dut)
    await ClockCycles(dut.clk, 2)

    async def ctrl_write(value, strobe):
        await FallingEdge(dut.clk)
        assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
        dut.s_axil_awaddr.value = CTRL
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wdata.value = value
        dut.s_axil_wstrb.value = strobe
        dut.s_axil_wvalid.value = 1
        # Both channels are taken at the next edge
        await FallingEdge(dut.clk)
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        seen = []
        for _ in range(3):
            seen.append((int(dut.s_axil_bvalid.value), int(dut.reassembly_enable.value)))
            await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 1
        await FallingEdge(dut.clk)
        dut.s_axil_bready.value = 0
        await ClockCycles(dut.clk, 2)
        return seen

    # Seen after the handshake edge, then after each edge that follows
    seen = await ctrl_write(0x11, 0xF)
    assert seen == [(0, 0), (1, 1), (1, 1)], f"turning on: {seen}"
    seen = await ctrl_write(0x01, 0xF)
    assert seen == [(0, 1), (1, 0), (1, 0)], f"turning off: {seen}"
    seen = await ctrl_write(0x10, 0x2)
    assert seen == [(0, 0), (1, 0), (1, 0)], f"lane 1 alone: {seen}"


@cocotb.test()
async def reassembly_status(dut):
    """Lines, descriptors and hole entries in their fields of REASSEMBLY_STATUS."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(13)
    bench = await start(dut)
    line_bits = HELD_LINES.bit_length()
    descriptor_bits = HELD_DESCRIPTORS.bit_length()
    entry_bits = HOLE_ENTRIES.bit_length()
    cases = [(0, 0, 0), (HELD_LINES, HELD_DESCRIPTORS, HOLE_ENTRIES),
             ((1 << line_bits) - 1, 0, 0), (0, (1 << descriptor_bits) - 1, 0),
             (0, 0, (1 << entry_bits) - 1), (1, 1, 1)]
    cases += [(random.randrange(HELD_LINES + 1), random.randrange(HELD_DESCRIPTORS + 1),
               random.randrange(HOLE_ENTRIES + 1)) for _ in range(30)]
    for lines, descriptors, entries in cases:
        await FallingEdge(dut.clk)
        drive_status(dut, lines, descriptors, entries)
        got = await bench.read_ok(REASSEMBLY_STATUS)
        assert got == status_word(lines, descriptors, entries), \
            f"{lines} lines, {descriptors} descriptors, {entries} entries read 0x{got:08x}"

    # A status changing every cycle reads as one of the values driven
    driven = []

    async def churn():
        while True:
            await FallingEdge(dut.clk)
            value = (random.randrange(HELD_LINES + 1), random.randrange(HELD_DESCRIPTORS + 1),
                     random.randrange(HOLE_ENTRIES + 1))
            drive_status(dut, *value)
            driven.append(status_word(*value))

    task = cocotb.start_soon(churn())
    for _ in range(20):
        got = await bench.read_ok(REASSEMBLY_STATUS)
        assert got in driven, f"0x{got:08x} was never driven"
    task.cancel()


async def count_round(dut, bench, random, counters, totals, most, round_number):
    """Random steps on some counters, then every counter checked through SNAPSHOT."""
    for _ in range(random.randrange(50, most)):
        await FallingEdge(dut.clk)
        value = 0
        for n in counters:
            step = random.choice((0, 0, 1, 1, 2, 127, STEP_MASK))
            value |= step << (n * STEP_BITS)
            totals[n] += step
        dut.counts.value = value
    await FallingEdge(dut.clk)
    dut.counts.value = 0
    await ClockCycles(dut.clk, 4)
    await bench.write_ok(SNAPSHOT, 1)
    for n in range(COUNTERS):
        low = await bench.read_ok(counter_address(n))
        high = await bench.read_ok(counter_address(n) + 4)
        assert high << 32 | low == totals[n], \
            f"round {round_number}: counter {n} reads {high << 32 | low}, counted {totals[n]}"


@cocotb.test()
async def reassembly_counters(dut):
    """HELD, RELEASED, FLUSHED and REFUSED counters through SNAPSHOT."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(14)
    bench = await start(dut)
    totals = [0] * COUNTERS
    for round_number in range(3):
        await count_round(dut, bench, random, REASSEMBLY_COUNTERS, totals, 300, round_number)


@cocotb.test()
async def interrupts(dut):
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(2)
    bench = await start(dut)
    await ClockCycles(dut.clk, 10)
    assert await bench.read_ok(INT_STATUS) == 0

    # Causes other than DRAIN_REACHED, one cycle each
    for bit in (0, 1, 3, 4, 5, 6):
        await FallingEdge(dut.clk)
        dut.causes.value = 1 << bit
        await FallingEdge(dut.clk)
        dut.causes.value = 0
    await ClockCycles(dut.clk, 4)
    assert await bench.read_ok(INT_STATUS) == 0b1111011
    assert int(dut.irq.value) == 0, "irq without INT_ENABLE"

    await bench.write_ok(INT_ENABLE, 0b0000010)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1

    # W1C clears only the bits written as 1
    await bench.write_ok(INT_STATUS, 0b0000010)
    await ClockCycles(dut.clk, 3)
    assert await bench.read_ok(INT_STATUS) == 0b1111001
    assert int(dut.irq.value) == 0

    # Each parity cause raises irq through its own enable bit
    for bit in (CAUSE_PARITY_CORRECTED, CAUSE_PARITY_HARD):
        await bench.write_ok(INT_ENABLE, 1 << bit)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 1, f"cause {bit} enabled"
        await bench.write_ok(INT_STATUS, 1 << bit)
        await ClockCycles(dut.clk, 3)
        assert int(dut.irq.value) == 0, f"cause {bit} cleared"
    assert await bench.read_ok(INT_STATUS) == 0b0011001
    await bench.write_ok(INT_ENABLE, 0)
    await bench.write_ok(INT_STATUS, 0xFFFFFFFF)
    assert await bench.read_ok(INT_STATUS) == 0

    # DRAIN_REACHED while OLDEST_GEN >= DRAIN_GEN, set again while true
    await bench.write_ok(DRAIN_GEN_HI, 0x5)
    await bench.write_ok(DRAIN_GEN_LO, 0x100)
    for oldest, reached in ((0x4_FFFFFFFF, False), (0x5_000000FF, False), (0x5_00000100, True),
                            (0x6_00000000, True), (0x5_00000000, False)):
        dut.oldest_gen.value = oldest
        await ClockCycles(dut.clk, 5)
        await bench.write_ok(INT_STATUS, 0x1F)
        await ClockCycles(dut.clk, 5)
        got = await bench.read_ok(INT_STATUS)
        assert got == (1 << CAUSE_DRAIN_REACHED if reached else 0), \
            f"oldest 0x{oldest:x}: INT_STATUS 0x{got:x}"
    await bench.write_ok(INT_ENABLE, 1 << CAUSE_DRAIN_REACHED)
    dut.oldest_gen.value = 0x5_00000100
    await ClockCycles(dut.clk, 6)
    assert int(dut.irq.value) == 1

    # A cause in the cycle of its clear stays set
    for _ in range(20):
        await bench.write_ok(INT_ENABLE, 0)
        dut.oldest_gen.value = 0
        await ClockCycles(dut.clk, 5)
        await bench.write_ok(INT_STATUS, 0x1F)
        await FallingEdge(dut.clk)
        dut.causes.value = 1
        await ClockCycles(dut.clk, random.randrange(1, 4))
        dut.causes.value = 0
        await ClockCycles(dut.clk, 4)
        assert await bench.read_ok(INT_STATUS) & 1


@cocotb.test()
async def counter_snapshot(dut):
    cocotb.start_soon(watchdog(dut.clk, 60000))
    random = rng(3)
    bench = await start(dut)
    cocotb.start_soon(bench.drive_counts(random))
    bench.counting = True
    for round_number in range(6):
        await ClockCycles(dut.clk, random.randrange(20, 200))
        first = bench.cycle
        await bench.write_ok(SNAPSHOT, 1)
        last = bench.cycle
        values = []
        for n in range(COUNTERS):
            low = await bench.read_ok(counter_address(n))
            high = await bench.read_ok(counter_address(n) + 4)
            values.append(high << 32 | low)
        # Every counter copied in one and the same cycle of the write
        cycles = [c for c in range(first, last + 1) if bench.count_history[c - 1] == values]
        assert cycles, f"round {round_number}: snapshot matches no single cycle"
        assert values != [0] * COUNTERS
        dut._log.info("snapshot %d taken in cycle %d of %d..%d", round_number, cycles[0],
                      first, last)
    # Reads without a new SNAPSHOT keep the old copy
    await ClockCycles(dut.clk, 50)
    assert await bench.read_ok(COUNTER_BASE) == values[0] & 0xFFFFFFFF


@cocotb.test()
async def counter_carry(dut):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)
    # Start counter 3 just below a carry into the high word
    low = dut.u_regs.u_counters.g_counter[3].low_q
    await FallingEdge(dut.clk)
    low.value = 0xFFFFFF00
    await FallingEdge(dut.clk)
    dut.counts.value = 100 << (3 * STEP_BITS)
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.counts.value = 0
    await ClockCycles(dut.clk, 3)
    await bench.write_ok(SNAPSHOT, 1)
    low_word = await bench.read_ok(COUNTER_BASE + 8 * 3)
    high_word = await bench.read_ok(COUNTER_BASE + 8 * 3 + 4)
    assert high_word << 32 | low_word == 0xFFFFFF00 + 5 * 100, \
        f"counter 3 reads 0x{high_word:08x}_{low_word:08x}"


@cocotb.test()
async def unmapped_slverr(dut):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    random = rng(4)
    bench = await start(dut)
    high_end = counter_address(COUNTERS)
    police_end = POLICE_GROUPS[-1] + 4
    unmapped = [0x080, 0x0FC, high_end, high_end + 4, 0x3FC, police_end, 0x4FC, 0x800, 0xFFC]
    unmapped += [random.randrange(0x80, 0x100) & ~3 for _ in range(5)]
    unmapped += [random.randrange(high_end, 0x400) & ~3 for _ in range(3)]
    unmapped += [random.randrange(police_end, 0x1000) & ~3 for _ in range(5)]
    for address in unmapped:
        value, resp = await bench.read(address)
        assert resp == AxiResp.SLVERR, f"read 0x{address:03x} answered {resp}"
        assert value == 0
        resp = await bench.write(address, 0x12345678)
        assert resp == AxiResp.SLVERR, f"write 0x{address:03x} answered {resp}"
    # Mapped ones still answer OKAY
    assert await bench.read_ok(ID) == 0x444D534E
    assert await bench.read_ok(counter_address(COUNTERS - 1) + 4) == 0
    assert await bench.read_ok(COUNTER_BASE + 8 * (LOW_BANK_COUNTERS - 1) + 4) == 0


@cocotb.test()
async def first_cycle_after_reset(dut):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    for name in ("awready", "wready", "arready", "bvalid", "rvalid"):
        assert int(getattr(dut, f"s_axil_{name}").value) == 0, f"{name} high in reset"

    # Release reset and present a write and a read in the same cycle
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.s_axil_awaddr.value = CTRL
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = 0x6
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1
    dut.s_axil_araddr.value = ID
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    response = read_data = None
    for _ in range(20):
        await FallingEdge(dut.clk)
        aw_fire = int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value)
        w_fire = int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value)
        ar_fire = int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value)
        if int(dut.s_axil_bvalid.value):
            response = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_rvalid.value):
            read_data = int(dut.s_axil_rdata.value)
        await RisingEdge(dut.clk)
        if aw_fire:
            dut.s_axil_awvalid.value = 0
        if w_fire:
            dut.s_axil_wvalid.value = 0
        if ar_fire:
            dut.s_axil_arvalid.value = 0
        if response is not None and read_data is not None:
            break
    assert response == 0, "write in the first cycle after reset"
    assert read_data == 0x444D534E
    dut.s_axil_bready.value = 0
    dut.s_axil_rready.value = 0

    # Stored during the initialization sweep
    assert int(dut.init_done.value) == 0
    assert int(dut.engine_enable.value) == 1
    assert int(dut.first_match_mode.value) == 1
    assert int(dut.scan_enable.value) == 0
    bench = RegsBench(dut)
    assert await bench.read_ok(CTRL) == 0x6
    assert await bench.read_ok(STATUS) & 1 == 0
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    assert await bench.read_ok(STATUS) & 1 == 1


@cocotb.test()
async def c_header_agrees(dut):
    """The C register header holds the offsets and codes of the specification."""
    text = (pathlib.Path(os.environ["DMSN_ROOT"]) / "include" / "dmsn_regs.h").read_text()
    defines = {name: int(value, 16 if value.lower().startswith("0x") else 10)
               for name, value in re.findall(r"#define\s+(DMSN_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u", text)}
    registers = {
        "ID": ID, "BUILD": BUILD, "CTRL": CTRL, "STATUS": STATUS, "INT_STATUS": INT_STATUS,
        "INT_ENABLE": INT_ENABLE, "TABLE_BASE_LO": TABLE_BASE_LO, "TABLE_BASE_HI": TABLE_BASE_HI,
        "RING_BASE_LO": RING_BASE_LO, "RING_BASE_HI": RING_BASE_HI, "RING_SIZE": RING_SIZE,
        "RING_PRODUCER": RING_PRODUCER, "RING_CONSUMER": RING_CONSUMER,
        "CHAIN_LIMIT": CHAIN_LIMIT, "DRAIN_GEN_LO": DRAIN_GEN_LO, "DRAIN_GEN_HI": DRAIN_GEN_HI,
        "CUR_GEN_LO": CUR_GEN_LO, "CUR_GEN_HI": CUR_GEN_HI, "OLDEST_GEN_LO": OLDEST_GEN_LO,
        "OLDEST_GEN_HI": OLDEST_GEN_HI, "FILTER_MAP": FILTER_MAP, "SNAPSHOT": SNAPSHOT,
        "VERSION": VERSION, "KEY_STATUS": KEY_STATUS, "HOLD_WINDOW": HOLD_WINDOW,
        "HOLD_LIMIT": HOLD_LIMIT, "REASSEMBLY_STATUS": REASSEMBLY_STATUS,
        "PARITY_LOG": PARITY_LOG, "COUNTERS": COUNTER_BASE,
        "KEY_A": KEY_A, "KEY_B": KEY_B, "TABLE_BASE1_LO": TABLE_BASE1_LO,
        "TABLE_BASE1_HI": TABLE_BASE1_HI, "CACHE_RETIRED": CACHE_RETIRED,
        "COUNTERS_HIGH": COUNTER_BASE_HIGH, "POLICE_ENABLE": POLICE_ENABLE,
        "POLICE_GROUPS_BASE": POLICE_GROUP_BASE,
    }
    counters = ["PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES",
                "BUCKET_HITS", "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES", "DRAM_READS",
                "DRAM_ERRORS", "MATCHES", "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS",
                "OVERSIZE_PACKETS", "PROTOCOL_FAULTS", "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED",
                "INPUT_STALLS", "HELD_SEGMENTS", "RELEASED_SEGMENTS", "FLUSHED_SEGMENTS",
                "REFUSED_HOLDS", "PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD",
                "CACHE_TAG_PARITY", "CACHE_DATA_PARITY", "FILTER_SCRUBS", "CACHE_SCRUBS",
                "DRAM_BEATS", "DRAM1_READS", "DRAM1_BEATS", "DRAM1_ERRORS", "CACHE_RETIRED",
                "POLICED_PACKETS"] + [f"DROPPED_{group}" for group in range(16)]
    causes = ["SCAN_ERROR", "DESCRIPTOR_FAILED", "DRAIN_REACHED", "PROTOCOL_FAULT", "DRAM_ERROR",
              "PARITY_CORRECTED", "PARITY_HARD"]
    errors = ["NONE", "OPCODE", "HEAD", "GENERATION", "RING_READ", "FULL", "NOT_FOUND", "CLASS",
              "REBUILD", "FLAGS", "ROW", "PARITY"]
    opcodes = ["NOP", "ADD", "DELETE", "UNLINK", "REBUILD", "INSERT", "SWAP"]
    expected = {f"DMSN_{name}": value for name, value in registers.items()}
    expected.update({f"DMSN_COUNT_{name}": n for n, name in enumerate(counters)})
    expected.update({f"DMSN_CAUSE_{name}": 1 << n for n, name in enumerate(causes)})
    expected.update({f"DMSN_ERR_{name}": n for n, name in enumerate(errors)})
    expected.update({f"DMSN_OP_{name}": n for n, name in enumerate(opcodes)})
    expected.update({f"DMSN_PARITY_{name}": n for n, name in enumerate(PARITY_KINDS)})
    expected.update({f"DMSN_PARITY_{name}": n for n, name in enumerate(PARITY_ARRAYS)})
    expected.update({
        "DMSN_ID_VALUE": 0x444D534E, "DMSN_VERSION_VALUE": 0x0106,
        "DMSN_VERSION_MAJOR_SHIFT": 8, "DMSN_VERSION_MAJOR_MASK": 0xFF00,
        "DMSN_VERSION_MINOR_SHIFT": 0, "DMSN_VERSION_MINOR_MASK": 0xFF,
        "DMSN_DESC_FLAGS_RESERVED": 0xE0, "DMSN_DESC_OPCODE": 0, "DMSN_DESC_FLAGS": 1,
        "DMSN_DESC_CLASS": 2, "DMSN_DESC_RECORD": 4, "DMSN_DESC_ROW": 6, "DMSN_DESC_HEAD": 8,
        "DMSN_DESC_GENERATION": 16, "DMSN_DESC_SUFFIX": 48, "DMSN_DESC_FLAG_COMMIT": 1,
        "DMSN_DESC_FLAG_NOCASE": 2, "DMSN_DESC_FLAG_NEW_ROW": 4, "DMSN_DESC_FLAG_ROW_UNLINK": 8,
        "DMSN_DESC_FLAG_FAMILY_B": 0x10,
        "DMSN_ROW_NONE": 0xFFFF, "DMSN_CTRL_SCAN_ENABLE": 1, "DMSN_CTRL_FIRST_MATCH": 2,
        "DMSN_CTRL_ENGINE_ENABLE": 4, "DMSN_CTRL_ENGINE_RESTART": 8,
        "DMSN_CTRL_REASSEMBLY": CTRL_REASSEMBLY, "DMSN_CTRL_SCRUB_ENABLE": CTRL_SCRUB_ENABLE,
        "DMSN_CTRL_RESET": RESET_VALUES[CTRL], "DMSN_CAUSES": CAUSES,
        "DMSN_COUNTERS_USED": COUNTERS,
        "DMSN_HOLD_WINDOW_MASK": 0x7FFFFFFF, "DMSN_HOLD_WINDOW_RESET": 0xFFFF,
        "DMSN_HOLD_LIMIT_RESET": 4096, "DMSN_REASSEMBLY_LINES_SHIFT": 0,
        "DMSN_REASSEMBLY_LINES_MASK": 0xFFFF, "DMSN_REASSEMBLY_DESCRIPTORS_SHIFT": 16,
        "DMSN_REASSEMBLY_DESCRIPTORS_MASK": 0x01FF0000, "DMSN_REASSEMBLY_ENTRIES_SHIFT": 25,
        "DMSN_REASSEMBLY_ENTRIES_MASK": 0xFE000000,
        "DMSN_REPORT_COUNT_MASK": 0x1F, "DMSN_REPORT_OVERFLOW": 1 << 8, "DMSN_REPORT_GAP": 1 << 9,
        "DMSN_REPORT_SCAN_ERROR": 1 << 10, "DMSN_REPORT_OVERSIZE": 1 << 11,
        "DMSN_REPORT_HELD": 1 << 12, "DMSN_REPORT_POLICED": 1 << 13,
        "DMSN_REPORT_LENGTH_SHIFT": 16,
        "DMSN_REPORT_LENGTH_MASK": 0x3FFF0000,
        "DMSN_STATUS_INIT_DONE": 1, "DMSN_STATUS_ENGINE_SHIFT": 2,
        "DMSN_STATUS_ENGINE_MASK": 0xC, "DMSN_STATUS_ERROR_SHIFT": 4,
        "DMSN_STATUS_ERROR_MASK": 0xF0, "DMSN_KEY_STATUS_IN_USE_A": 1,
        "DMSN_KEY_STATUS_IN_USE_B": 2, "DMSN_KEY_STATUS_FAMILY_SHIFT": 4,
        "DMSN_KEY_STATUS_HOLDS_SHIFT": 16, "DMSN_KEY_DISTANCES": DISTANCES,
        "DMSN_KEY_WORD_MASK": 0x0FFFFFFF,
        "DMSN_PARITY_LOG_LOCATION_SHIFT": 0, "DMSN_PARITY_LOG_LOCATION_MASK": 0xFFFF,
        "DMSN_PARITY_LOG_KIND_SHIFT": 16, "DMSN_PARITY_LOG_KIND_MASK": 0x30000,
        "DMSN_PARITY_LOG_ARRAY_SHIFT": 18, "DMSN_PARITY_LOG_ARRAY_MASK": 0xC0000,
        "DMSN_PARITY_LOG_OVERFLOW": 1 << 30, "DMSN_PARITY_LOG_VALID": 1 << 31,
        "DMSN_PARITY_FILTER_WORD_SHIFT": 0, "DMSN_PARITY_FILTER_WORD_MASK": 0x7F,
        "DMSN_PARITY_FILTER_SEGMENT_SHIFT": 7, "DMSN_PARITY_FILTER_SEGMENT_MASK": 0x380,
        "DMSN_PARITY_FILTER_FILTER_SHIFT": 10, "DMSN_PARITY_FILTER_FILTER_MASK": 0x3C00,
        "DMSN_PARITY_CACHE_WORD_SHIFT": 0, "DMSN_PARITY_CACHE_WORD_MASK": 0xF,
        "DMSN_PARITY_CACHE_WAY_SHIFT": 4, "DMSN_PARITY_CACHE_WAY_MASK": 0x30,
        "DMSN_PARITY_CACHE_SET_SHIFT": 6, "DMSN_PARITY_CACHE_SET_MASK": 0xFFC0,
        "DMSN_CACHE_RETIRED_LINE_SHIFT": 0, "DMSN_CACHE_RETIRED_LINE_MASK": 0xFFFF,
        "DMSN_CACHE_RETIRED_COUNT_SHIFT": 16, "DMSN_CACHE_RETIRED_COUNT_MASK": 0xFFFF0000,
        "DMSN_POLICE_ENABLE_MASK": 0xFFFF, "DMSN_POLICE_GROUPS": 16,
        "DMSN_POLICE_RATE_SHIFT": 0, "DMSN_POLICE_RATE_MASK": 0xFFFF,
        "DMSN_POLICE_BURST_SHIFT": 16, "DMSN_POLICE_BURST_MASK": 0xFF0000,
    })
    wrong = {name: (defines.get(name), value) for name, value in expected.items()
             if defines.get(name) != value}
    assert not wrong, f"header differs: {wrong}"

    # Function-like macros, evaluated with unsigned suffixes dropped
    macros = {name: (arguments, body) for name, arguments, body
              in re.findall(r"#define\s+(DMSN_\w+)\(([^)]*)\)\s+(.+)", text)}

    def expand(name, *values):
        arguments, body = macros[name]
        names = [argument.strip() for argument in arguments.split(",")]
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", body).replace("/", "//")
        body = re.sub(r"\b(DMSN_\w+)\b", lambda m: str(defines.get(m.group(1), m.group(1))), body)
        return eval(body, {}, dict(zip(names, values)))

    for bank, base in enumerate((KEY_A, KEY_B)):
        for distance in range(DISTANCES):
            assert expand("DMSN_KEY_LO", base, distance) == key_address(bank, distance, 0)
            assert expand("DMSN_KEY_HI", base, distance) == key_address(bank, distance, 1)
    for f in range(FILTERS):
        assert expand("DMSN_KEY_STATUS_FAMILY", f) == 1 << (4 + f)
        assert expand("DMSN_KEY_STATUS_HOLDS", f) == 1 << (16 + f)
    for r in range(8):
        for c in range(r):
            assert expand("DMSN_KEY_LOWER_BIT", r, c) == r * (r - 1) // 2 + c
            assert expand("DMSN_KEY_UPPER_BIT", c, r) == r * (r - 1) // 2 + c
    for group, address in enumerate(POLICE_GROUPS):
        assert expand("DMSN_POLICE_GROUP", group) == address
        assert expand("DMSN_COUNT_DROPPED", group) == 37 + group


@cocotb.test()
async def write_channels_apart(dut):
    """Data ahead of its address, and a second write held behind an unread response."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    # Driven by hand, the master's own drivers would hold the valids low
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    await reset(dut)
    await ClockCycles(dut.clk, 2)

    async def offer(prefix, fields):
        # Raise valid with the fields and hold it until the handshake
        await FallingEdge(dut.clk)
        for name, value in fields.items():
            getattr(dut, f"s_axil_{name}").value = value
        getattr(dut, f"s_axil_{prefix}valid").value = 1
        # Ready is a register, so the value seen now decides the next edge
        while not int(getattr(dut, f"s_axil_{prefix}ready").value):
            await FallingEdge(dut.clk)
        await RisingEdge(dut.clk)
        getattr(dut, f"s_axil_{prefix}valid").value = 0

    # Data first, address twenty cycles later
    await offer("w", {"wdata": 0x0BAD_F00D, "wstrb": 0xF})
    await ClockCycles(dut.clk, 20)
    assert int(dut.s_axil_bvalid.value) == 0
    assert int(dut.table_base.value) == 0
    await offer("aw", {"awaddr": TABLE_BASE_LO})
    await ClockCycles(dut.clk, 3)
    assert int(dut.s_axil_bvalid.value) == 1
    assert int(dut.table_base.value) == 0x0BAD_F00D

    # With the response unread a second write waits whole
    await offer("aw", {"awaddr": TABLE_BASE_HI})
    await offer("w", {"wdata": 0x1234_5678, "wstrb": 0x3})
    await ClockCycles(dut.clk, 10)
    assert int(dut.s_axil_bvalid.value) == 1
    assert int(dut.s_axil_awready.value) == 0 and int(dut.s_axil_wready.value) == 0
    assert int(dut.table_base.value) >> 32 == 0
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    await ClockCycles(dut.clk, 3)
    assert int(dut.s_axil_bvalid.value) == 1
    assert int(dut.table_base.value) >> 32 == 0x5678
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.s_axil_bvalid.value) == 0


@cocotb.test()
async def key_matrix_model(dut):
    """The model's L U on single entries, and every key matrix invertible."""
    identity = [[int(r == c) for c in range(8)] for r in range(8)]
    assert key_matrix(0, 0) == identity
    # L[1][0] alone adds row 0 into row 1, U[0][1] alone adds column 0 into column 1
    assert key_matrix(1, 0)[1][:2] == [1, 1] and key_matrix(1, 0)[0][:2] == [1, 0]
    assert key_matrix(0, 1)[0][:2] == [1, 1] and key_matrix(0, 1)[1][:2] == [0, 1]
    # L[7][6] and U[6][7] are the last entries of their words
    assert key_matrix(1 << 27, 0)[7][6] == 1
    assert key_matrix(0, 1 << 27)[6][7] == 1
    # Every key gives an invertible matrix
    random = rng(10)
    for _ in range(200):
        rows = [sum(bit << c for c, bit in enumerate(row))
                for row in key_matrix(random.getrandbits(32), random.getrandbits(32))]
        rank = 0
        for column in range(8):
            pivot = next((i for i in range(rank, 8) if rows[i] >> column & 1), None)
            if pivot is None:
                continue
            rows[rank], rows[pivot] = rows[pivot], rows[rank]
            for i in range(8):
                if i != rank and rows[i] >> column & 1:
                    rows[i] ^= rows[rank]
            rank += 1
        assert rank == 8


@cocotb.test()
async def key_write_accept_refuse(dut):
    """Key writes against driven bank use, with strobes, status, matrices and flushes."""
    cocotb.start_soon(watchdog(dut.clk, 60000))
    random = rng(11)
    bench = await start(dut)
    model = KeyModel()
    flushes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.key_flush.value):
                flushes.append(1)

    cocotb.start_soon(watch())
    accepted = refused = 0
    for step in range(400):
        # Filters mostly empty so that both outcomes are frequent
        holds = random.getrandbits(FILTERS) if random.random() < 0.4 else 0
        holds &= random.getrandbits(FILTERS)
        family = random.getrandbits(FILTERS)
        claim = random.getrandbits(BANKS) if random.random() < 0.3 else 0
        await FallingEdge(dut.clk)
        drive_use(dut, claim, family, holds)
        in_use = banks_in_use(claim, family, holds)

        bank = random.randrange(BANKS)
        distance = random.randrange(DISTANCES)
        high = random.randrange(2)
        value = random.getrandbits(32)
        address = key_address(bank, distance, high)
        shape = random.randrange(3)
        if shape == 0:
            resp = await bench.write(address, value)
            strobe = 0xF
        elif shape == 1:
            lane = random.randrange(4)
            resp = await bench.write(address + lane, value & 0xFF, 1)
            value <<= 8 * lane
            strobe = 1 << lane
        else:
            lane = random.choice((0, 2))
            resp = await bench.write(address + lane, value & 0xFFFF, 2)
            value <<= 8 * lane
            strobe = 0x3 << lane
        if in_use >> bank & 1:
            assert resp == AxiResp.SLVERR, f"step {step}: bank {bank} in use answered {resp}"
            refused += 1
        else:
            assert resp == AxiResp.OKAY, f"step {step}: write to free bank {bank} answered {resp}"
            model.write(bank, distance, high, value, strobe)
            accepted += 1
        assert int(dut.key.value) == model.packed(), f"step {step}: key matrices differ"

        if step % 8 == 0:
            status = await bench.read_ok(KEY_STATUS)
            assert status == in_use | family << 4 | holds << 16, \
                f"step {step}: KEY_STATUS 0x{status:08x}"
            assert await bench.read_ok(address) == 0, "key words read as 0"

    await ClockCycles(dut.clk, 3)
    assert len(flushes) == accepted, f"{len(flushes)} flushes for {accepted} accepted writes"
    assert accepted > 100 and refused > 50, f"{accepted} accepted, {refused} refused"

    # Write-only: every key word reads 0 with OKAY
    drive_use(dut, 0, 0, 0)
    for bank in range(BANKS):
        for distance in range(DISTANCES):
            for high in range(2):
                value, resp = await bench.read(key_address(bank, distance, high))
                assert resp == AxiResp.OKAY and value == 0


@cocotb.test()
async def key_word_layout(dut):
    """One entry at a time, bits 31:28 ignored, other words and bank untouched."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    bench = await start(dut)
    model = KeyModel()
    identity = matrix_bits(key_matrix(0, 0))

    def matrix_of(bank, distance):
        return int(dut.key.value) >> (64 * (DISTANCES * bank + distance)) & (1 << 64) - 1

    for bank, distance in ((0, 0), (1, 15), (0, 7)):
        for high in range(2):
            for bit in range(28):
                await bench.write_ok(key_address(bank, distance, high), 0xF0000000 | 1 << bit)
                model.write(bank, distance, high, 1 << bit, 0xF)
                # With one entry set the product is that triangle alone
                r = next(r for r in range(1, 8) if r * (r + 1) // 2 > bit)
                c = bit - r * (r - 1) // 2
                row, column = (r, c) if not high else (c, r)
                expected = identity | 1 << (8 * row + column)
                assert matrix_of(bank, distance) == expected, \
                    f"bank {bank} distance {distance} {'high' if high else 'low'} bit {bit}"
            await bench.write_ok(key_address(bank, distance, high), 0xF0000000)
            model.write(bank, distance, high, 0, 0xF)
        assert int(dut.key.value) == model.packed()

    # Both words set give the product, not the sum
    await bench.write_ok(key_address(1, 3, 0), 0x0FFFFFFF)
    await bench.write_ok(key_address(1, 3, 1), 0x0FFFFFFF)
    model.write(1, 3, 0, 0x0FFFFFFF, 0xF)
    model.write(1, 3, 1, 0x0FFFFFFF, 0xF)
    assert matrix_of(1, 3) == matrix_bits(key_matrix(0x0FFFFFFF, 0x0FFFFFFF))
    assert int(dut.key.value) == model.packed()


async def hand_write(dut, address, data, strobe, decision_use, other_use):
    """One write driven by hand; bank use given for its decision cycle and around it.

    Returns the response with the key and flush seen before and after the decision.
    """
    drive_use(dut, *other_use)
    await FallingEdge(dut.clk)
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
    assert int(dut.s_axil_bvalid.value) == 0
    dut.s_axil_awaddr.value = address
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = data
    dut.s_axil_wstrb.value = strobe
    dut.s_axil_wvalid.value = 1

    # Both channels are taken at the next edge, and the write is decided in
    # the cycle after it
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    drive_use(dut, *decision_use)
    key_before = int(dut.key.value)
    flush_before = int(dut.key_flush.value)
    assert int(dut.s_axil_bvalid.value) == 0

    await FallingEdge(dut.clk)
    drive_use(dut, *other_use)
    assert int(dut.s_axil_bvalid.value) == 1, "response one cycle after the decision"
    resp = int(dut.s_axil_bresp.value)
    key_after = int(dut.key.value)
    flush_after = int(dut.key_flush.value)
    dut.s_axil_bready.value = 1

    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    flush_later = int(dut.key_flush.value)
    await ClockCycles(dut.clk, 2)
    return resp, key_before, key_after, (flush_before, flush_after, flush_later)


@cocotb.test()
async def key_write_timing(dut):
    """Bank use is taken in the decision cycle; the key and flush follow in the next."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    await reset(dut)
    await ClockCycles(dut.clk, 2)
    model = KeyModel()
    free = (0, 0, 0)
    okay, slverr = int(AxiResp.OKAY), int(AxiResp.SLVERR)

    # Accepted during the initialization sweep: new matrix and one flush
    # cycle from the cycle after the decision
    assert int(dut.init_done.value) == 0
    resp, before, after, flush = await hand_write(dut, key_address(0, 2, 0), 0x0ABCDEF1, 0xF,
                                                  free, free)
    model.write(0, 2, 0, 0x0ABCDEF1, 0xF)
    assert resp == okay
    assert before == KeyModel().packed() and after == model.packed()
    assert flush == (0, 1, 0), f"flush cycles {flush}"

    # Claimed only in the decision cycle: refused, nothing changes
    resp, before, after, flush = await hand_write(dut, key_address(0, 2, 1), 0x01234567, 0xF,
                                                  (0b01, 0, 0), free)
    assert resp == slverr and after == before == model.packed()
    assert flush == (0, 0, 0)

    # Claimed in every cycle but the decision: accepted
    resp, before, after, flush = await hand_write(dut, key_address(0, 2, 1), 0x01234567, 0xF,
                                                  free, (0b01, 0, 0))
    model.write(0, 2, 1, 0x01234567, 0xF)
    assert resp == okay and after == model.packed() and flush == (0, 1, 0)

    # A filter of family B holding bits refuses bank B and leaves bank A free
    holds_b = (0, 1 << 4, 1 << 4)
    resp, before, after, flush = await hand_write(dut, key_address(1, 9, 0), 0x00FF00FF, 0xF,
                                                  holds_b, free)
    assert resp == slverr and after == before and flush == (0, 0, 0)
    resp, before, after, flush = await hand_write(dut, key_address(0, 9, 0), 0x00FF00FF, 0x5,
                                                  holds_b, holds_b)
    model.write(0, 9, 0, 0x00FF00FF, 0x5)
    assert resp == okay and after == model.packed() and flush == (0, 1, 0)

    # Holding bits with family A refuses bank A; a claim of B alone refuses B
    resp, _, after, flush = await hand_write(dut, key_address(0, 0, 0), 1, 0xF,
                                             (0, 0, 1), (0, 0, 1))
    assert resp == slverr and after == model.packed() and flush == (0, 0, 0)
    resp, _, after, flush = await hand_write(dut, key_address(1, 0, 0), 1, 0xF,
                                             (0b10, 0, 0), (0b10, 0, 0))
    assert resp == slverr and after == model.packed() and flush == (0, 0, 0)
    resp, _, after, flush = await hand_write(dut, key_address(1, 0, 0), 1, 0xF,
                                             (0b01, 0, 0), (0b01, 0, 0))
    model.write(1, 0, 0, 1, 0xF)
    assert resp == okay and after == model.packed() and flush == (0, 1, 0)

    # The key stays in force when the sweep ends
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 3)
    assert int(dut.key.value) == model.packed()


@cocotb.test()
async def key_back_to_back(dut):
    """Accepted writes one after another give one flush cycle each."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    random = rng(12)
    bench = await start(dut)
    model = KeyModel()
    flush_cycles = []
    cycle = 0

    async def watch():
        nonlocal cycle
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            if int(dut.key_flush.value):
                flush_cycles.append(cycle)

    cocotb.start_soon(watch())
    writes = []
    for _ in range(24):
        bank = random.randrange(BANKS)
        distance = random.randrange(DISTANCES)
        high = random.randrange(2)
        value = random.getrandbits(32)
        writes.append(cocotb.start_soon(bench.write_ok(key_address(bank, distance, high), value)))
        model.write(bank, distance, high, value, 0xF)
    for write in writes:
        await write
    await ClockCycles(dut.clk, 3)
    assert int(dut.key.value) == model.packed()
    assert len(flush_cycles) == 24, f"{len(flush_cycles)} flush cycles"



# ============================================================================
# Parity log
# ============================================================================

def parity_event(array, kind, location):
    return EVENT_VALID | array << 18 | kind << 16 | location


def log_fields(event):
    """PARITY_LOG bits 19:0 of an event."""
    return event & (EVENT_VALID - 1)


class ParityLogModel:
    """PARITY_LOG as the register specification states it, one step per cycle."""

    def __init__(self):
        self.value = 0

    def step(self, bloom, cache, clear):
        valid = bool(self.value & LOG_VALID)
        if bloom or cache:
            kept = cache if cache else bloom
            overflow = bool(bloom and cache) or valid and not clear
            self.value = LOG_VALID | (LOG_OVERFLOW if overflow else 0) | log_fields(kept)
        elif clear:
            self.value = 0


async def pulse_events(dut, bloom=0, cache=0):
    """Both unit events for one cycle, from this falling edge."""
    await FallingEdge(dut.clk)
    dut.bloom_parity_event.value = bloom
    dut.cache_parity_event.value = cache
    await FallingEdge(dut.clk)
    dut.bloom_parity_event.value = 0
    dut.cache_parity_event.value = 0


@cocotb.test()
async def parity_log_fields(dut):
    """Latest event, OVERFLOW, the cache kept on a tie, and the W1C of bit 31."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)

    # Fields in place, one event into an empty log
    first = parity_event(1, 3, 0x2A5B)
    await pulse_events(dut, bloom=first)
    assert await bench.read_ok(PARITY_LOG) == LOG_VALID | 1 << 18 | 3 << 16 | 0x2A5B

    # A second event replaces the first and sets OVERFLOW
    second = parity_event(3, 1, 0x0123)
    await pulse_events(dut, cache=second)
    assert await bench.read_ok(PARITY_LOG) == LOG_VALID | LOG_OVERFLOW | log_fields(second)

    # Bits other than 31, or bit 31 without its byte lane, clear nothing
    for address, value, length in ((PARITY_LOG, 0x7FFFFFFF, 4), (PARITY_LOG, 0xFFFFFF, 3),
                                   (PARITY_LOG + 3, 0x40, 1)):
        await bench.write_ok(address, value, length)
        assert await bench.read_ok(PARITY_LOG) == LOG_VALID | LOG_OVERFLOW | log_fields(second)

    # Bit 31 written 1 empties the log, the byte alone too
    await bench.write_ok(PARITY_LOG, LOG_VALID)
    assert await bench.read_ok(PARITY_LOG) == 0
    await pulse_events(dut, bloom=first)
    await bench.write_ok(PARITY_LOG + 3, 0x80, 1)
    assert await bench.read_ok(PARITY_LOG) == 0

    # Both units in one cycle into an empty log: the cache event and OVERFLOW
    filter_event = parity_event(0, 2, 0x3FFF)
    cache_event = parity_event(2, 0, 0x0FF0)
    await pulse_events(dut, bloom=filter_event, cache=cache_event)
    assert await bench.read_ok(PARITY_LOG) == LOG_VALID | LOG_OVERFLOW | log_fields(cache_event)
    await bench.write_ok(PARITY_LOG, LOG_VALID)

    # Every array and kind, with the location at both ends
    for array in range(4):
        for kind in range(4):
            for location in (0, 0xFFFF):
                event = parity_event(array, kind, location)
                await pulse_events(dut, bloom=event if array < 2 else 0,
                                   cache=event if array >= 2 else 0)
                assert await bench.read_ok(PARITY_LOG) == LOG_VALID | log_fields(event), \
                    f"array {array} kind {kind} location 0x{location:04x}"
                await bench.write_ok(PARITY_LOG, LOG_VALID)

    # Other registers leave the log alone
    await pulse_events(dut, bloom=first)
    await bench.write_ok(INT_STATUS, 0xFFFFFFFF)
    await bench.write_ok(CTRL, 0x1)
    assert await bench.read_ok(PARITY_LOG) == LOG_VALID | log_fields(first)


async def hand_clear(dut, decision_events, before_events=(0, 0), after_events=(0, 0)):
    """A W1C of PARITY_LOG driven by hand, with unit events in the cycle
    before its decision, in the decision cycle and in the cycle after.

    A cleared log reads 0, as after reset.
    """
    await FallingEdge(dut.clk)
    assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
    dut.s_axil_awaddr.value = PARITY_LOG
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wdata.value = LOG_VALID
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_wvalid.value = 1
    dut.bloom_parity_event.value, dut.cache_parity_event.value = before_events

    # Both channels are taken at the next edge, and the write is decided in
    # the cycle after it
    await FallingEdge(dut.clk)
    dut.s_axil_awvalid.value = 0
    dut.s_axil_wvalid.value = 0
    dut.bloom_parity_event.value, dut.cache_parity_event.value = decision_events
    await FallingEdge(dut.clk)
    assert int(dut.s_axil_bvalid.value) == 1, "response one cycle after the decision"
    dut.s_axil_bready.value = 1
    dut.bloom_parity_event.value, dut.cache_parity_event.value = after_events
    await FallingEdge(dut.clk)
    dut.s_axil_bready.value = 0
    dut.bloom_parity_event.value = 0
    dut.cache_parity_event.value = 0
    await ClockCycles(dut.clk, 2)


async def hand_read(dut, address):
    """One read driven by hand, with RREADY held high."""
    await FallingEdge(dut.clk)
    assert int(dut.s_axil_arready.value)
    dut.s_axil_araddr.value = address
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await FallingEdge(dut.clk)
    dut.s_axil_arvalid.value = 0
    while not int(dut.s_axil_rvalid.value):
        await FallingEdge(dut.clk)
    value = int(dut.s_axil_rdata.value)
    await FallingEdge(dut.clk)
    dut.s_axil_rready.value = 0
    return value


@cocotb.test()
async def parity_log_clear_timing(dut):
    """An event in the cycle of the clearing write is kept, VALID set and OVERFLOW clear."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    start_clock(dut.clk, dut.rst_n)
    drive_inputs(dut)
    await reset(dut)
    await ClockCycles(dut.clk, 2)
    old = parity_event(0, 0, 0x0401)
    new = parity_event(1, 2, 0x0402)
    other = parity_event(3, 1, 0x0043)
    cases = [
        # (decision, before, after): expected log after the write
        (((new, 0), (0, 0), (0, 0)), LOG_VALID | log_fields(new)),
        (((0, new), (0, 0), (0, 0)), LOG_VALID | log_fields(new)),
        (((0, 0), (new, 0), (0, 0)), 0),
        (((0, 0), (0, 0), (new, 0)), LOG_VALID | log_fields(new)),
        (((0, 0), (new, 0), (0, other)), LOG_VALID | log_fields(other)),
        (((new, other), (0, 0), (0, 0)), LOG_VALID | LOG_OVERFLOW | log_fields(other)),
    ]
    for number, ((decision, before, after), expected) in enumerate(cases):
        # A full log with OVERFLOW set ahead of every case
        await pulse_events(dut, bloom=old)
        await pulse_events(dut, bloom=old)
        got = await hand_read(dut, PARITY_LOG)
        assert got == LOG_VALID | LOG_OVERFLOW | log_fields(old), \
            f"case {number}: PARITY_LOG 0x{got:08x} ahead of the write"
        await hand_clear(dut, decision, before, after)
        got = await hand_read(dut, PARITY_LOG)
        assert got == expected, \
            f"case {number}: PARITY_LOG 0x{got:08x}, expected 0x{expected:08x}"
        await hand_clear(dut, (0, 0))
        assert await hand_read(dut, PARITY_LOG) == 0, "a cleared log reads 0"


@cocotb.test()
async def parity_log_random(dut):
    """Random events of both units and clearing writes against a per-cycle model."""
    cocotb.start_soon(watchdog(dut.clk, 200000))
    random = rng(15)
    bench = await start(dut)
    model = ParityLogModel()
    mismatches = []
    seen = {"tie": 0, "overflow": 0, "clear_meets_event": 0, "reads": 0}

    def draw():
        if random.random() < 0.85:
            return 0
        return parity_event(random.randrange(4), random.randrange(4), random.getrandbits(16))

    async def drive():
        while True:
            await FallingEdge(dut.clk)
            dut.bloom_parity_event.value = draw()
            dut.cache_parity_event.value = draw()

    async def follow():
        while True:
            await RisingEdge(dut.clk)
            regs = dut.u_regs
            bloom = int(dut.bloom_parity_event.value)
            cache = int(dut.cache_parity_event.value)
            clear = bool(int(regs.write_fire.value)) \
                and int(regs.write_address_q.value) == PARITY_LOG \
                and int(regs.write_strobe_q.value) >> 3 & 1 \
                and int(regs.write_data_q.value) >> 31 & 1
            read = bool(int(regs.read_fire.value)) \
                and int(regs.read_address_q.value) == PARITY_LOG
            expected_read = model.value
            if bloom and cache:
                seen["tie"] += 1
            if (bloom or cache) and model.value & LOG_VALID and not clear:
                seen["overflow"] += 1
            if (bloom or cache) and clear:
                seen["clear_meets_event"] += 1
            model.step(bloom, cache, clear)
            if read:
                await ReadOnly()
                got = int(regs.rdata_q.value)
                seen["reads"] += 1
                if got != expected_read:
                    mismatches.append((got, expected_read))

    # Inputs and register state are read at the edge, before it updates them
    await FallingEdge(dut.clk)
    cocotb.start_soon(follow())
    cocotb.start_soon(drive())
    for _ in range(600):
        if random.random() < 0.4:
            value = random.choice((LOG_VALID, LOG_VALID, 0x7FFFFFFF, 0xFFFFFFFF))
            await bench.write_ok(PARITY_LOG, value)
        else:
            await bench.read_ok(PARITY_LOG)
    assert not mismatches, f"{len(mismatches)} reads differ, first {mismatches[:3]}"
    dut._log.info("parity log: %s", seen)
    assert all(count > 5 for count in seen.values()), f"too few of some case: {seen}"


@cocotb.test()
async def parity_counters_and_scrub(dut):
    """Counters 24 to 30 through SNAPSHOT, and CTRL.SCRUB_ENABLE."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(16)
    bench = await start(dut)
    totals = [0] * COUNTERS
    for round_number in range(2):
        await count_round(dut, bench, random, PARITY_COUNTERS, totals, 200, round_number)

    # SCRUB_ENABLE is set after reset, and the scrubs follow bit 5 of CTRL
    # from the cycle after INIT_DONE
    assert int(dut.scrub_enable.value) == 0
    dut.init_done.value = 1
    await ClockCycles(dut.clk, 2)
    assert int(dut.scrub_enable.value) == 1
    await bench.write_ok(CTRL, 0x1)
    await ClockCycles(dut.clk, 1)
    assert int(dut.scrub_enable.value) == 0
    assert await bench.read_ok(CTRL) == 0x1
    await bench.write_ok(CTRL, CTRL_SCRUB_ENABLE, 1)
    await ClockCycles(dut.clk, 1)
    assert int(dut.scrub_enable.value) == 1
    assert int(dut.scan_enable.value) == 0
    assert await bench.read_ok(CTRL) == CTRL_SCRUB_ENABLE


@cocotb.test()
async def second_channel_base_one_channel(dut):
    """TABLE_BASE1 reads 0 and ignores writes without SLVERR in a one-channel build."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)
    for address in (TABLE_BASE1_LO, TABLE_BASE1_HI):
        await bench.write_ok(address, 0xDEADBEEF)
        await bench.write_ok(address + 2, 0x5A, 1)
        assert await bench.read_ok(address) == 0, f"0x{address:03x} holds a write"
    assert int(dut.table_base1.value) == 0
    # The channel 0 base is not disturbed
    await bench.write_ok(TABLE_BASE_LO, 0x12345680)
    await bench.write_ok(TABLE_BASE1_LO, 0xFFFFFFFF)
    assert await bench.read_ok(TABLE_BASE_LO) == 0x12345680


@cocotb.test()
async def cache_retired_register(dut):
    """CACHE_RETIRED shows the cache's count and latest {set, way}, read only."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    random = rng(17)
    bench = await start(dut)
    assert await bench.read_ok(CACHE_RETIRED) == 0
    for _ in range(20):
        value = random.getrandbits(32)
        dut.cache_retired.value = value
        await ClockCycles(dut.clk, 2)
        assert await bench.read_ok(CACHE_RETIRED) == value
    await bench.write_ok(CACHE_RETIRED, ~value & 0xFFFFFFFF)
    assert await bench.read_ok(CACHE_RETIRED) == value


@cocotb.test()
async def high_counter_bank(dut):
    """Counters 31 to 52, the last of the first bank and the bank above the keys."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(18)
    bench = await start(dut)
    totals = [0] * COUNTERS
    for round_number in range(2):
        await count_round(dut, bench, random, range(31, COUNTERS), totals, 200, round_number)
    # Counter 32 is not aliased into the first bank or the key banks
    assert await bench.read_ok(COUNTER_BASE_HIGH) == totals[32] & 0xFFFFFFFF
    assert await bench.read_ok(COUNTER_BASE) == 0


# ============================================================================
# Policing registers
# ============================================================================


def police_outputs(dut):
    """POLICE_ENABLE and the 16 POLICE_GROUP words as the configuration drives them."""
    rates = int(dut.police_rate.value)
    bursts = int(dut.police_burst.value)
    words = {address: (rates >> 16 * group & 0xFFFF) | (bursts >> 8 * group & 0xFF) << 16
             for group, address in enumerate(POLICE_GROUPS)}
    words[POLICE_ENABLE] = int(dut.police_enable.value)
    return words


@cocotb.test()
async def police_registers(dut):
    """Read-back, strobes and reserved bits of the policing registers, and the outputs."""
    cocotb.start_soon(watchdog(dut.clk, 60000))
    random = rng(31)
    bench = await start(dut)
    addresses = [POLICE_ENABLE] + POLICE_GROUPS
    expected = {address: 0 for address in addresses}
    assert police_outputs(dut) == expected
    for address in addresses:
        assert await bench.read_ok(address) == 0, f"0x{address:03x} after reset"
    for _ in range(200):
        address = random.choice(addresses)
        value = random.getrandbits(32)
        # A run of byte lanes, as the master forms strobes from address and length
        first = random.randrange(4)
        last = random.randrange(first, 4)
        data = value.to_bytes(4, "little")
        response = await bench.master.write(address + first, data[first:last + 1])
        assert response.resp == AxiResp.OKAY
        mask = sum(0xFF << 8 * lane for lane in range(first, last + 1))
        expected[address] = (expected[address] & ~mask | value & mask) & WRITABLE[address]
        got = await bench.read_ok(address)
        assert got == expected[address], f"0x{address:03x}: 0x{got:08x} != 0x{expected[address]:08x}"
        assert police_outputs(dut) == expected
    # Reserved bits read zero after all ones
    await bench.write_ok(POLICE_ENABLE, 0xFFFFFFFF)
    assert await bench.read_ok(POLICE_ENABLE) == 0xFFFF
    await bench.write_ok(POLICE_GROUPS[7], 0xFFFFFFFF)
    assert await bench.read_ok(POLICE_GROUPS[7]) == 0x00FFFFFF
    await bench.write_ok(POLICE_GROUPS[7] + 3, 0xAB, 1)
    assert await bench.read_ok(POLICE_GROUPS[7]) == 0x00FFFFFF


@cocotb.test()
async def police_write_timing(dut):
    """A policing write is in force by the cycle its response is raised."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    random = rng(32)
    bench = await start(dut)
    for _ in range(20):
        address = random.choice([POLICE_ENABLE] + POLICE_GROUPS)
        value = random.getrandbits(32) & WRITABLE[address]
        before = police_outputs(dut)[address]
        write = cocotb.start_soon(bench.write_ok(address, value))
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axil_bvalid.value):
                break
            assert police_outputs(dut)[address] == before, "write in force before its acceptance"
        assert police_outputs(dut)[address] == value, \
            f"0x{address:03x} not in force with its response"
        await write


@cocotb.test()
async def key_words_read_zero(dut):
    """Key words are write-only and read zero beside the counters of the high bank."""
    cocotb.start_soon(watchdog(dut.clk, 20000))
    bench = await start(dut)
    value = 0
    for n in range(LOW_BANK_COUNTERS, COUNTERS):
        value |= 5 << (n * STEP_BITS)
    await FallingEdge(dut.clk)
    dut.counts.value = value
    await FallingEdge(dut.clk)
    dut.counts.value = 0
    await ClockCycles(dut.clk, 4)
    await bench.write_ok(SNAPSHOT, 1)
    for bank in range(BANKS):
        for distance in range(DISTANCES):
            for high in range(2):
                address = key_address(bank, distance, high)
                assert await bench.read_ok(address) == 0, f"key word 0x{address:03x} reads non-zero"
    for n in range(LOW_BANK_COUNTERS, COUNTERS):
        assert await bench.read_ok(counter_address(n)) == 5
