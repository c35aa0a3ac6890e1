# ============================================================================
# test_figures.py : line rate, latency and adversarial figures, small build
# ============================================================================

import cocotb

import figures


@cocotb.test()
async def line_rate(dut):
    await figures.line_rate(dut)


@cocotb.test()
async def line_rate_out_of_order(dut):
    await figures.line_rate(dut, latency=(100, 400))


@cocotb.test()
async def line_rate_long_signatures(dut):
    await figures.line_rate(dut, workload="long")


@cocotb.test()
async def latency_hit(dut):
    await figures.latency(dut, misses=False)


@cocotb.test()
async def latency_miss(dut):
    await figures.latency(dut, misses=True)


@cocotb.test()
async def adversarial(dut):
    await figures.adversarial(dut)
