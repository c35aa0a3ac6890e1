# ============================================================================
# test_registers.py : release register reset value and write protection
# ============================================================================

import cocotb

from dmsn_env import VERSION, Env, watchdog

RELEASE = 0x0101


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
