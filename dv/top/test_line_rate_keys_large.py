# ============================================================================
# test_line_rate_keys_large.py : line rate with random keys, large build
# ============================================================================

import cocotb

from keyed import keyed_line_rate


@cocotb.test()
async def line_rate_random_keys(dut):
    await keyed_line_rate(dut)
