# ============================================================================
# test_rate_match_stream_large.py : stream-form latency sweep, large build
# ============================================================================

import cocotb

import rate_match


@cocotb.test()
async def latency_sweep(dut):
    await rate_match.latency_sweep(dut, forms=("stream",))
