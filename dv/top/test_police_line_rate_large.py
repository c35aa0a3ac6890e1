# ============================================================================
# test_police_line_rate_large.py : line rate with every group policed, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def line_rate(dut):
    await police_figures.line_rate(dut)
