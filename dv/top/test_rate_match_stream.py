# ============================================================================
# test_rate_match_stream.py : rate match latency sweep in stream form, small build
# ============================================================================

import cocotb

import rate_match


@cocotb.test()
async def latency_sweep(dut):
    await rate_match.latency_sweep(dut, forms=("stream",))
