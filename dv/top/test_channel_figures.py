# ============================================================================
# test_channel_figures.py : miss latency at two DRAM latencies, small build
# ============================================================================

import cocotb

import channel_figures


@cocotb.test()
async def latency_miss_100(dut):
    await channel_figures.latency_miss(dut, (100,))


@cocotb.test()
async def latency_miss_400(dut):
    await channel_figures.latency_miss(dut, (400,))
