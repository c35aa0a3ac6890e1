# ============================================================================
# test_police_large.py : policing of 256-hit beats on the large build
# ============================================================================

import cocotb

from test_police import full_beats_case


@cocotb.test()
async def full_beats_large(dut):
    await full_beats_case(dut)
