# ============================================================================
# test_random_large.py : random mixed traffic on the large build
# ============================================================================

import cocotb

import random_runs


@cocotb.test()
async def random_traffic(dut):
    await random_runs.traffic(dut, packets=250)


@cocotb.test()
async def random_errors(dut):
    await random_runs.errors(dut)


@cocotb.test()
async def random_resets(dut):
    await random_runs.resets(dut, rounds=2, packets=50)
