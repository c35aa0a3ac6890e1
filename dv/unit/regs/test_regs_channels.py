# ============================================================================
# test_regs_channels.py : registers of the second DRAM channel
# ============================================================================

import cocotb

from dmsn_tb import rng, watchdog
from test_regs import (COUNTER_BASE_HIGH, COUNTERS, TABLE_BASE1_HI, TABLE_BASE1_LO, TABLE_BASE_HI,
                       TABLE_BASE_LO, VERSION, count_round, counter_address, start)


@cocotb.test()
async def second_channel_base(dut):
    """TABLE_BASE1 is read-write with byte strobes and drives the channel 1 base."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(21)
    bench = await start(dut)
    assert await bench.read_ok(VERSION) == 0x0106
    expected = {TABLE_BASE1_LO: 0, TABLE_BASE1_HI: 0, TABLE_BASE_LO: 0, TABLE_BASE_HI: 0}
    for address in expected:
        assert await bench.read_ok(address) == 0, f"0x{address:03x} after reset"
    for _ in range(80):
        address = random.choice(list(expected))
        value = random.getrandbits(32)
        if random.random() < 0.5:
            await bench.write_ok(address, value)
            expected[address] = value
        else:
            lane = random.randrange(4)
            await bench.write_ok(address + lane, value & 0xFF, 1)
            mask = 0xFF << (8 * lane)
            expected[address] = expected[address] & ~mask | (value & 0xFF) << (8 * lane)
        got = await bench.read_ok(address)
        assert got == expected[address], f"0x{address:03x}: 0x{got:08x}"
        base1 = expected[TABLE_BASE1_HI] << 32 | expected[TABLE_BASE1_LO]
        base0 = expected[TABLE_BASE_HI] << 32 | expected[TABLE_BASE_LO]
        assert int(dut.table_base1.value) == base1
        assert int(dut.table_base.value) == base0


@cocotb.test()
async def second_channel_counters(dut):
    """Counters 31 to 35 of a two-channel build through SNAPSHOT."""
    cocotb.start_soon(watchdog(dut.clk, 40000))
    random = rng(22)
    bench = await start(dut)
    totals = [0] * COUNTERS
    for round_number in range(2):
        await count_round(dut, bench, random, range(31, COUNTERS), totals, 200, round_number)
    assert await bench.read_ok(COUNTER_BASE_HIGH + 4) == totals[32] >> 32
    assert await bench.read_ok(counter_address(COUNTERS - 1)) == totals[-1] & 0xFFFFFFFF
