# ============================================================================
# test_registers.py : release, reassembly and parity registers
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CAUSE_PARITY_CORRECTED, CAUSE_PARITY_HARD, COUNTER_BASE, COUNTERS, CTRL,
                      CTRL_SCRUB, HOLD_LIMIT, HOLD_WINDOW, INT_ENABLE, INT_STATUS, PARITY_LOG,
                      REASSEMBLY_STATUS, SNAPSHOT, VERSION, Env, watchdog)

RELEASE = 0x0104

RESET_VALUES = {
    CTRL: 0x21,
    HOLD_WINDOW: 0x0000FFFF,
    HOLD_LIMIT: 4096,
    REASSEMBLY_STATUS: 0,
    PARITY_LOG: 0,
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
        low = await env.read(COUNTER_BASE + 8 * n)
        high = await env.read(COUNTER_BASE + 8 * n + 4)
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
    low = await env.read(COUNTER_BASE + 8 * n)
    high = await env.read(COUNTER_BASE + 8 * n + 4)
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
