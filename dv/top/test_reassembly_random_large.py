# ============================================================================
# test_reassembly_random_large.py : reordered random flows, large build
# ============================================================================

import cocotb

import test_reassembly_random as runs


@cocotb.test()
async def reordered_traffic(dut):
    await runs.traffic(dut, packets=500, flows=80, lengths=runs.LARGE_LENGTHS,
                       long_lengths=runs.LARGE_LONG_LENGTHS)


@cocotb.test()
async def reordered_resets(dut):
    await runs.resets(dut, rounds=2, packets=80, flows=40, lengths=runs.LARGE_LENGTHS,
                      long_lengths=runs.LARGE_LONG_LENGTHS)
