# ============================================================================
# test_rate_match_stream.py : rate match latency sweep in stream form, small build
# ============================================================================

import cocotb

import rate_match


@cocotb.test()
async def latency_sweep_seeds_1_to_5(dut):
    await rate_match.latency_sweep(dut, forms=("stream",), seeds=range(1, 6))


@cocotb.test()
async def latency_sweep_seeds_6_to_10(dut):
    await rate_match.latency_sweep(dut, forms=("stream",), seeds=range(6, 11))


@cocotb.test()
async def latency_sweep_seeds_11_to_15(dut):
    await rate_match.latency_sweep(dut, forms=("stream",), seeds=range(11, 16))


@cocotb.test()
async def latency_sweep_seeds_16_to_20(dut):
    await rate_match.latency_sweep(dut, forms=("stream",), seeds=range(16, 21))
