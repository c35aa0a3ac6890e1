# ============================================================================
# test_police_latency_stream_large.py : stream latency under policing, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def latency(dut):
    await police_figures.latency(dut, forms=("stream",))
