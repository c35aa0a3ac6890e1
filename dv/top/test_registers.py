# ============================================================================
# test_registers.py : release, reassembly and parity registers
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CACHE_RETIRED, CAUSE_PARITY_CORRECTED, CAUSE_PARITY_HARD, COUNTERS, CTRL,
                      CTRL_SCRUB, HOLD_LIMIT, HOLD_WINDOW, INT_ENABLE, INT_STATUS, PARITY_LOG,
                      REASSEMBLY_STATUS, SNAPSHOT, TABLE_BASE1_HI, TABLE_BASE1_LO, TABLE_BASE_HI,
                      TABLE_BASE_LO, VERSION, Env, counter_address, watchdog)

RELEASE = 0x0106

RESET_VALUES = {
    CTRL: 0x21,
    HOLD_WINDOW: 0x0000FFFF,
    HOLD_LIMIT: 4096,
    REASSEMBLY_STATUS: 0,
    PARITY_LOG: 0,
    TABLE_BASE1_LO: 0,
    TABLE_BASE1_HI: 0,
    CACHE_RETIRED: 0,
}

REASSEMBLY_COUNTERS = range(20, 24)
PARITY_COUNTERS = range(24, 31)
ERROR_COUNTERS = ("PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD", "CACHE_TAG_PARITY",
                  "CACHE_DATA_PARITY")
PARITY_CAUSES = CAUSE_PARITY_CORRECTED | CAUSE_PARITY_HARD
SCRUB_WINDOW = 4000


@cocotb.test()
async def version_register(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 40000))
    seen = []

    async def reading(when):
        response = await env.axil.read(VERSION, 4)
        seen.append((when, int(response.resp), int.from_bytes(response.data, "little")))

    # During the initialization sweep and after it
    await env.reset(wait_init=False)
    await reading("in the sweep")
    await env.wait_init()
    await reading("after the sweep")

    # Whole-word and single-lane writes
    for offset, data in ((0, b"\xff" * 4), (0, bytes(4)), (1, b"\xab"), (0, b"\xcd")):
        response = await env.axil.write(VERSION + offset, data)
        await reading(f"after writing {data.hex()} at byte {offset} "
                      f"(answered {int(response.resp)})")
        seen[-1] += (int(response.resp),)

    wrong = [entry for entry in seen if entry[1:3] != (0, RELEASE) or entry[3:] not in ((), (0,))]
    for entry in seen:
        dut._log.info(f"VERSION {entry[0]}: response {entry[1]}, value 0x{entry[2]:x}")
    if wrong:
        raise AssertionError(f"VERSION differs from 0x{RELEASE:04x} with OKAY in {len(wrong)} of "
                             f"{len(seen)} accesses, first {wrong[0][0]}: response "
                             f"{wrong[0][1]}, value 0x{wrong[0][2]:x}")


@cocotb.test()
async def reassembly_registers(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 40000))
    await env.reset()

    wrong = []
    for address, value in RESET_VALUES.items():
        got = await env.read(address)
        if got != value:
            wrong.append(f"0x{address:03x} reads 0x{got:08x}, reset value 0x{value:08x}")
    await env.write(SNAPSHOT, 1)
    for n in REASSEMBLY_COUNTERS:
        low = await env.read(counter_address(n))
        high = await env.read(counter_address(n) + 4)
        if high << 32 | low:
            wrong.append(f"counter {n} reads {high << 32 | low} after reset")

    # Written values read back, bit 31 of HOLD_WINDOW stays clear
    for address, value, expected in ((HOLD_WINDOW, 0xFFFFFFFF, 0x7FFFFFFF),
                                     (HOLD_LIMIT, 0x12345678, 0x12345678),
                                     (CTRL, 0x11, 0x11), (CTRL, 0x1, 0x1),
                                     (CTRL, 0x21, 0x21)):
        await env.write(address, value)
        got = await env.read(address)
        if got != expected:
            wrong.append(f"0x{address:03x} reads 0x{got:08x} after writing 0x{value:08x}")
    assert not wrong, "; ".join(wrong)


async def read_counter(env, n):
    """Counter n as software reads it, with OKAY on both words."""
    low = await env.read(counter_address(n))
    high = await env.read(counter_address(n) + 4)
    return high << 32 | low


async def scrub_passes(env):
    await env.write(SNAPSHOT, 1)
    return [await read_counter(env, COUNTERS.index(name))
            for name in ("FILTER_SCRUBS", "CACHE_SCRUBS")]


@cocotb.test()
async def parity_registers(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 60000))
    await env.reset()
    wrong = []

    # Error counters stay at zero over clean arrays
    await env.write(SNAPSHOT, 1)
    for n in PARITY_COUNTERS:
        value = await read_counter(env, n)
        if COUNTERS[n] in ERROR_COUNTERS and value:
            wrong.append(f"counter {n} {COUNTERS[n]} reads {value} after reset")
    status = await env.read(INT_STATUS)
    if status & PARITY_CAUSES:
        wrong.append(f"INT_STATUS 0x{status:08x} holds a parity cause after reset")

    # PARITY_LOG ignores a clear while empty
    await env.write(PARITY_LOG, 0xFFFFFFFF)
    log = await env.read(PARITY_LOG)
    if log:
        wrong.append(f"PARITY_LOG reads 0x{log:08x} after writing ones while empty")

    # Both parity causes can be enabled
    await env.write(INT_ENABLE, PARITY_CAUSES)
    enabled = await env.read(INT_ENABLE)
    if enabled != PARITY_CAUSES:
        wrong.append(f"INT_ENABLE reads 0x{enabled:08x} after writing 0x{PARITY_CAUSES:08x}")
    await env.write(INT_ENABLE, 0)

    # Passes count while SCRUB_ENABLE is set, at most one a filter word or
    # cache line per cycle, and stop when it is cleared. A window of n
    # shortest passes can hold n + 1 pass ends
    before = await scrub_passes(env)
    start = env.cycle
    await ClockCycles(dut.clk, SCRUB_WINDOW)
    after = await scrub_passes(env)
    elapsed = env.cycle - start + 40
    limits = (elapsed // env.build.segment_words + 1, elapsed // env.build.cache_records + 1)
    for name, first, last, limit in zip(("FILTER_SCRUBS", "CACHE_SCRUBS"), before, after,
                                        limits):
        if not 0 < last - first <= limit:
            wrong.append(f"{name} stepped {last - first} times in {elapsed} cycles with the "
                         f"scrub enabled, 1 to {limit} expected")

    await env.write(CTRL, RESET_VALUES[CTRL] & ~CTRL_SCRUB)
    await ClockCycles(dut.clk, 20)
    before = await scrub_passes(env)
    await ClockCycles(dut.clk, SCRUB_WINDOW)
    after = await scrub_passes(env)
    for name, first, last in zip(("FILTER_SCRUBS", "CACHE_SCRUBS"), before, after):
        if last != first:
            wrong.append(f"{name} stepped {last - first} times with the scrub disabled")
    assert not wrong, "; ".join(wrong)


@cocotb.test()
async def channel_registers(dut):
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    cocotb.start_soon(watchdog(dut, 40000))
    await env.reset()
    wrong = []
    two = env.build.channels == 2

    # Both words of each base hold their own value, so a swapped word or base shows
    patterns = ((TABLE_BASE_LO, 0x89ABCDE0), (TABLE_BASE_HI, 0x00000012),
                (TABLE_BASE1_LO, 0x40000080), (TABLE_BASE1_HI, 0x00000003))
    for address, value in patterns:
        response = await env.axil.write(address, value.to_bytes(4, "little"))
        if int(response.resp):
            wrong.append(f"write of 0x{address:03x} answered {int(response.resp)}")
    for address, value in patterns:
        want = value if two or address in (TABLE_BASE_LO, TABLE_BASE_HI) else 0
        got = await env.read(address)
        if got != want:
            wrong.append(f"0x{address:03x} reads 0x{got:08x} after writing 0x{value:08x}, "
                         f"0x{want:08x} expected")

    # Single-lane writes
    response = await env.axil.write(TABLE_BASE1_LO + 2, b"\x5a")
    got = await env.read(TABLE_BASE1_LO)
    want = 0x405A0080 if two else 0
    if int(response.resp) or got != want:
        wrong.append(f"TABLE_BASE1_LO reads 0x{got:08x} after a byte write of 0x5a to byte 2 "
                     f"(answered {int(response.resp)}), 0x{want:08x} expected")

    # CACHE_RETIRED ignores writes
    await env.axil.write(CACHE_RETIRED, b"\xff" * 4)
    got = await env.read(CACHE_RETIRED)
    if got:
        wrong.append(f"CACHE_RETIRED reads 0x{got:08x} after a write of ones")

    # Counters from 31 on read zero after reset in their block, OKAY on both words
    await env.write(SNAPSHOT, 1)
    for n in range(COUNTERS.index("DRAM_BEATS"), len(COUNTERS)):
        value = await read_counter(env, n)
        if value:
            wrong.append(f"counter {n} {COUNTERS[n]} at 0x{counter_address(n):03x} reads "
                         f"{value} after reset")
    assert not wrong, "; ".join(wrong)
