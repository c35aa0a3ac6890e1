# ============================================================================
# test_registers.py : release and reassembly registers at the top level
# ============================================================================

import cocotb

from dmsn_env import (COUNTER_BASE, CTRL, HOLD_LIMIT, HOLD_WINDOW, REASSEMBLY_STATUS, SNAPSHOT,
                      VERSION, Env, watchdog)

RELEASE = 0x0103

RESET_VALUES = {
    CTRL: 0x1,
    HOLD_WINDOW: 0x0000FFFF,
    HOLD_LIMIT: 4096,
    REASSEMBLY_STATUS: 0,
}

REASSEMBLY_COUNTERS = range(20, 24)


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
                                     (CTRL, 0x11, 0x11), (CTRL, 0x1, 0x1)):
        await env.write(address, value)
        got = await env.read(address)
        if got != expected:
            wrong.append(f"0x{address:03x} reads 0x{got:08x} after writing 0x{value:08x}")
    assert not wrong, "; ".join(wrong)
