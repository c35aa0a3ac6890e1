# ============================================================================
# test_rate_match.py : rate match latency cases, small build
# ============================================================================

import cocotb

import rate_match


@cocotb.test()
async def latency_sweep(dut):
    await rate_match.latency_sweep(dut, forms=("packets",))


@cocotb.test()
async def burst_then_short(dut):
    await rate_match.burst_then_short(dut)


@cocotb.test()
async def short_reports(dut):
    await rate_match.short_reports(dut)


@cocotb.test()
async def settle_up(dut):
    await rate_match.settle_up(dut)
