# ============================================================================
# test_channel_figures_large.py : fill rate and miss latency, two channels
# ============================================================================

import cocotb

import channel_figures


@cocotb.test()
async def fill_rate_both_channels(dut):
    await channel_figures.fill_rate(dut)


@cocotb.test()
async def fill_rate_one_channel(dut):
    await channel_figures.fill_rate(dut, channel=0)


@cocotb.test()
async def latency_miss_both_250(dut):
    await channel_figures.latency_miss(dut, (250, 250))


@cocotb.test()
async def latency_miss_100_400(dut):
    await channel_figures.latency_miss(dut, (100, 400))
