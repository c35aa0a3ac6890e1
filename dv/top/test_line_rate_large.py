# ============================================================================
# test_line_rate_large.py : line-rate figure on the large build
# ============================================================================

import cocotb

import figures


@cocotb.test()
async def line_rate(dut):
    await figures.line_rate(dut)
