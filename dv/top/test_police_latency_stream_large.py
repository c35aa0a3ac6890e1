# ============================================================================
# test_police_latency_stream_large.py : stream latency under policing, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def latency_seeds_1_to_5(dut):
    await police_figures.latency(dut, forms=("stream",), seeds=range(1, 6))


@cocotb.test()
async def latency_seeds_6_to_10(dut):
    await police_figures.latency(dut, forms=("stream",), seeds=range(6, 11))


@cocotb.test()
async def latency_seeds_11_to_15(dut):
    await police_figures.latency(dut, forms=("stream",), seeds=range(11, 16))


@cocotb.test()
async def latency_seeds_16_to_20(dut):
    await police_figures.latency(dut, forms=("stream",), seeds=range(16, 21))
