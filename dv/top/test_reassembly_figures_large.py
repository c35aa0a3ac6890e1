# ============================================================================
# test_reassembly_figures_large.py : in-order reassembly figures, large build
# ============================================================================

import cocotb

import reassembly_figures


@cocotb.test()
async def line_rate(dut):
    await reassembly_figures.line_rate(dut)


@cocotb.test()
async def latency_hit(dut):
    await reassembly_figures.latency_hit(dut, stream=False)


@cocotb.test()
async def latency_hit_stream(dut):
    await reassembly_figures.latency_hit(dut)
