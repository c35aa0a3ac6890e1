# ============================================================================
# test_random.py : random mixed traffic on the small build
# ============================================================================

import cocotb

import random_runs


@cocotb.test()
async def random_traffic(dut):
    await random_runs.traffic(dut)


@cocotb.test()
async def random_errors(dut):
    await random_runs.errors(dut)


@cocotb.test()
async def random_heavy_backpressure(dut):
    await random_runs.heavy_backpressure(dut)
