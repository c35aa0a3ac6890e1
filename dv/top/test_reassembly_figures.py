# ============================================================================
# test_reassembly_figures.py : reassembly figures, small build
# ============================================================================

import cocotb

import reassembly_figures


@cocotb.test()
async def line_rate(dut):
    await reassembly_figures.line_rate(dut)


@cocotb.test()
async def line_rate_reordered_1pct(dut):
    await reassembly_figures.line_rate(dut, reordered=0.01)


@cocotb.test()
async def line_rate_reordered_5pct(dut):
    await reassembly_figures.line_rate(dut, reordered=0.05)


@cocotb.test()
async def latency_hit(dut):
    await reassembly_figures.latency_hit(dut, stream=False)


@cocotb.test()
async def latency_hit_stream(dut):
    await reassembly_figures.latency_hit(dut)
