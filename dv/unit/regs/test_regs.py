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
COUNTER_BASE = 0x100
COUNTERS = 20
CAUSES = 5
CAUSE_DRAIN_REACHED = 2
STEP_BITS = 7

# Small build: 8 bytes per beat, 8 classes, 32 tracker entries
SMALL_BUILD = 8 | 8 << 8 | 32 << 16

RESET_VALUES = {
    ID: 0x444D534E,
    BUILD: SMALL_BUILD,
    CTRL: 0x1,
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
    VERSION: 0x0100,
}

# Read-write registers and their writable bits
WRITABLE = {
    CTRL: 0x7,
    INT_ENABLE: 0x1F,
    TABLE_BASE_LO: 0xFFFFFFFF,
    TABLE_BASE_HI: 0xFFFFFFFF,
    RING_BASE_LO: 0xFFFFFFFF,
    RING_BASE_HI: 0xFFFFFFFF,
    RING_SIZE: 0x1F,
    RING_PRODUCER: 0xFFFF,
    CHAIN_LIMIT: 0xFF,
    DRAIN_GEN_LO: 0xFFFFFFFF,
    DRAIN_GEN_HI: 0xFFFFFFFF,
}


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
                    step = random.choice((0, 0, 1, 2, 127, random.randrange(128)))
                    value |= step << (n * STEP_BITS)
            dut.counts.value = value
            # Steps driven now are counted at the next rising edge
            self.count_history.append(list(self.counts))
            for n in range(COUNTERS):
                self.counts[n] += value >> (n * STEP_BITS) & 0x7F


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
    dut.counts.value = 0
    dut.causes.value = 0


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
        assert await bench.read_ok(COUNTER_BASE + 8 * n) == 0
        assert await bench.read_ok(COUNTER_BASE + 8 * n + 4) == 0
    assert int(dut.scan_enable.value) == 1
    assert int(dut.engine_enable.value) == 0
    assert int(dut.chain_limit.value) == 4
    assert int(dut.drain_gen.value) == (1 << 64) - 1
    assert int(dut.irq.value) == 0


@cocotb.test()
async def read_write_and_strobes(dut):
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(1)
    bench = await start(dut)
    expected = {a: RESET_VALUES[a] for a in WRITABLE}
    for _ in range(150):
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

    # Read-only registers ignore writes, SNAPSHOT reads 0
    for address in (ID, BUILD, STATUS, RING_CONSUMER, CUR_GEN_LO, FILTER_MAP, SNAPSHOT, VERSION):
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


@cocotb.test()
async def interrupts(dut):
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(2)
    bench = await start(dut)
    await ClockCycles(dut.clk, 10)
    assert await bench.read_ok(INT_STATUS) == 0

    # Causes other than DRAIN_REACHED, one cycle each
    for bit in (0, 1, 3, 4):
        await FallingEdge(dut.clk)
        dut.causes.value = 1 << bit
        await FallingEdge(dut.clk)
        dut.causes.value = 0
    await ClockCycles(dut.clk, 4)
    assert await bench.read_ok(INT_STATUS) == 0b11011
    assert int(dut.irq.value) == 0, "irq without INT_ENABLE"

    await bench.write_ok(INT_ENABLE, 0b00010)
    await ClockCycles(dut.clk, 3)
    assert int(dut.irq.value) == 1

    # W1C clears only the bits written as 1
    await bench.write_ok(INT_STATUS, 0b00010)
    await ClockCycles(dut.clk, 3)
    assert await bench.read_ok(INT_STATUS) == 0b11001
    assert int(dut.irq.value) == 0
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
            low = await bench.read_ok(COUNTER_BASE + 8 * n)
            high = await bench.read_ok(COUNTER_BASE + 8 * n + 4)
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
    unmapped = [0x05C, 0x0FC, 0x100 + 8 * COUNTERS, 0x1FC, 0x200, 0x800, 0xFFC]
    unmapped += [random.randrange(0x60, 0x100) & ~3 for _ in range(5)]
    unmapped += [random.randrange(0x1A0, 0x1000) & ~3 for _ in range(5)]
    for address in unmapped:
        value, resp = await bench.read(address)
        assert resp == AxiResp.SLVERR, f"read 0x{address:03x} answered {resp}"
        assert value == 0
        resp = await bench.write(address, 0x12345678)
        assert resp == AxiResp.SLVERR, f"write 0x{address:03x} answered {resp}"
    # Mapped ones still answer OKAY
    assert await bench.read_ok(ID) == 0x444D534E
    assert await bench.read_ok(COUNTER_BASE + 8 * (COUNTERS - 1) + 4) == 0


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
        "VERSION": VERSION, "COUNTERS": COUNTER_BASE,
    }
    counters = ["PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES",
                "BUCKET_HITS", "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES", "DRAM_READS",
                "DRAM_ERRORS", "MATCHES", "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS",
                "OVERSIZE_PACKETS", "PROTOCOL_FAULTS", "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED",
                "INPUT_STALLS"]
    causes = ["SCAN_ERROR", "DESCRIPTOR_FAILED", "DRAIN_REACHED", "PROTOCOL_FAULT", "DRAM_ERROR"]
    errors = ["NONE", "OPCODE", "HEAD", "GENERATION", "RING_READ", "FULL", "NOT_FOUND", "CLASS",
              "REBUILD", "FLAGS", "ROW"]
    opcodes = ["NOP", "ADD", "DELETE", "UNLINK", "REBUILD", "INSERT", "SWAP"]
    expected = {f"DMSN_{name}": value for name, value in registers.items()}
    expected.update({f"DMSN_COUNT_{name}": n for n, name in enumerate(counters)})
    expected.update({f"DMSN_CAUSE_{name}": 1 << n for n, name in enumerate(causes)})
    expected.update({f"DMSN_ERR_{name}": n for n, name in enumerate(errors)})
    expected.update({f"DMSN_OP_{name}": n for n, name in enumerate(opcodes)})
    expected.update({
        "DMSN_ID_VALUE": 0x444D534E, "DMSN_VERSION_VALUE": 0x0100,
        "DMSN_VERSION_MAJOR_SHIFT": 8, "DMSN_VERSION_MAJOR_MASK": 0xFF00,
        "DMSN_VERSION_MINOR_SHIFT": 0, "DMSN_VERSION_MINOR_MASK": 0xFF,
        "DMSN_DESC_FLAGS_RESERVED": 0xF0, "DMSN_DESC_OPCODE": 0, "DMSN_DESC_FLAGS": 1,
        "DMSN_DESC_CLASS": 2, "DMSN_DESC_RECORD": 4, "DMSN_DESC_ROW": 6, "DMSN_DESC_HEAD": 8,
        "DMSN_DESC_GENERATION": 16, "DMSN_DESC_SUFFIX": 48, "DMSN_DESC_FLAG_COMMIT": 1,
        "DMSN_DESC_FLAG_NOCASE": 2, "DMSN_DESC_FLAG_NEW_ROW": 4, "DMSN_DESC_FLAG_ROW_UNLINK": 8,
        "DMSN_ROW_NONE": 0xFFFF, "DMSN_CTRL_SCAN_ENABLE": 1, "DMSN_CTRL_FIRST_MATCH": 2,
        "DMSN_CTRL_ENGINE_ENABLE": 4, "DMSN_CTRL_ENGINE_RESTART": 8,
        "DMSN_STATUS_INIT_DONE": 1, "DMSN_STATUS_ENGINE_SHIFT": 2,
        "DMSN_STATUS_ENGINE_MASK": 0xC, "DMSN_STATUS_ERROR_SHIFT": 4,
        "DMSN_STATUS_ERROR_MASK": 0xF0,
    })
    wrong = {name: (defines.get(name), value) for name, value in expected.items()
             if defines.get(name) != value}
    assert not wrong, f"header differs: {wrong}"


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
