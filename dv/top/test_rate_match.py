# ============================================================================
# test_rate_match.py : rate match latency cases, small build
# ============================================================================

import cocotb

import rate_match


@cocotb.test()
async def latency_sweep_seeds_1_to_5(dut):
    await rate_match.latency_sweep(dut, forms=("packets",), seeds=range(1, 6))


@cocotb.test()
async def latency_sweep_seeds_6_to_10(dut):
    await rate_match.latency_sweep(dut, forms=("packets",), seeds=range(6, 11))


@cocotb.test()
async def latency_sweep_seeds_11_to_15(dut):
    await rate_match.latency_sweep(dut, forms=("packets",), seeds=range(11, 16))


@cocotb.test()
async def latency_sweep_seeds_16_to_20(dut):
    await rate_match.latency_sweep(dut, forms=("packets",), seeds=range(16, 21))


@cocotb.test()
async def burst_then_short(dut):
    await rate_match.burst_then_short(dut)


@cocotb.test()
async def short_reports(dut):
    await rate_match.short_reports(dut)


@cocotb.test()
async def settle_up(dut):
    await rate_match.settle_up(dut)
