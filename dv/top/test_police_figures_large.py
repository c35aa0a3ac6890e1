# ============================================================================
# test_police_figures_large.py : suffix replay under policing, large build
# ============================================================================

import cocotb

import police_figures


@cocotb.test()
async def replay(dut):
    await police_figures.replay(dut)
