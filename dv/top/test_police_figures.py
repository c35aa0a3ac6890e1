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
async def latency_seeds_1_to_5(dut):
    await police_figures.latency(dut, seeds=range(1, 6))


@cocotb.test()
async def latency_seeds_6_to_10(dut):
    await police_figures.latency(dut, seeds=range(6, 11))


@cocotb.test()
async def latency_seeds_11_to_15(dut):
    await police_figures.latency(dut, seeds=range(11, 16))


@cocotb.test()
async def latency_seeds_16_to_20(dut):
    await police_figures.latency(dut, seeds=range(16, 21))
