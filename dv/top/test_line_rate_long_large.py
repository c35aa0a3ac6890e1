# ============================================================================
# test_line_rate_long_large.py : long-signature line rate on the large build
# ============================================================================

import cocotb

import figures


@cocotb.test()
async def line_rate_long_signatures(dut):
    await figures.line_rate(dut, workload="long")
