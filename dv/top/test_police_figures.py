# ============================================================================
# test_police_figures.py : candidate policing figures, small build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def replay(dut):
    await police_figures.replay(dut)


@cocotb.test()
async def replay_sixteen_ids(dut):
    await police_figures.replay(dut, copies=police_figures.REPLAY_IDS)


@cocotb.test()
async def line_rate(dut):
    await police_figures.line_rate(dut)


@cocotb.test()
async def latency(dut):
    await police_figures.latency(dut)
