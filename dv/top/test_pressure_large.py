# ============================================================================
# test_pressure_large.py : backpressure and second-seed traffic, large build
# ============================================================================

import cocotb

import random_runs


@cocotb.test()
async def heavy_backpressure(dut):
    await random_runs.heavy_backpressure(dut)


@cocotb.test()
async def random_traffic(dut):
    await random_runs.traffic(dut)
