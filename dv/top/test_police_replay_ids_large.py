# ============================================================================
# test_police_replay_ids_large.py : replay of a literal of 16 IDs, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def replay_sixteen_ids(dut):
    await police_figures.replay(dut, copies=police_figures.REPLAY_IDS)
