# ============================================================================
# test_parity_random_large.py : random traffic with bit flips, large build
# ============================================================================

import cocotb

import parity_runs


@cocotb.test()
async def random_flips(dut):
    await parity_runs.random_flips(dut, packets=150, flips=24, phases=2)


@cocotb.test()
async def random_flip_resets(dut):
    await parity_runs.random_flip_resets(dut, resets=4)
