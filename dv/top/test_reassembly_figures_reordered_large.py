# ============================================================================
# test_reassembly_figures_reordered_large.py : reordered line rates, large build
# ============================================================================

import cocotb

import reassembly_figures


@cocotb.test()
async def line_rate_reordered_1pct(dut):
    await reassembly_figures.line_rate(dut, reordered=0.01)


@cocotb.test()
async def line_rate_reordered_5pct(dut):
    await reassembly_figures.line_rate(dut, reordered=0.05)
