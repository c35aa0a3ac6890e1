# ============================================================================
# test_parity_random.py : random traffic with bit flips, small build
# ============================================================================

import cocotb

import parity_runs


@cocotb.test()
async def random_flips(dut):
    await parity_runs.random_flips(dut, packets=500, flips=60)


@cocotb.test()
async def random_flips_second_seed(dut):
    await parity_runs.random_flips(dut, packets=300, flips=40, spacing=(30, 200),
                                   seed_offset=500)


@cocotb.test()
async def random_flip_resets(dut):
    await parity_runs.random_flip_resets(dut, resets=12)
