# ============================================================================
# test_police_latency_large.py : all-hit latency under policing, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def latency(dut):
    await police_figures.latency(dut, forms=("packets",))
