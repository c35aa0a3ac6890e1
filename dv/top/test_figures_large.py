# ============================================================================
# test_figures_large.py : latency and adversarial figures on the large build
# ============================================================================

import cocotb

import figures


@cocotb.test()
async def latency_hit(dut):
    await figures.latency(dut, misses=False)


@cocotb.test()
async def latency_miss(dut):
    await figures.latency(dut, misses=True)


@cocotb.test()
async def adversarial(dut):
    await figures.adversarial(dut)
