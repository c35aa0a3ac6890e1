# ============================================================================
# test_parity_figures_large.py : figures with parity and scrub, large build
# ============================================================================

import cocotb

import parity_runs


@cocotb.test()
async def line_rate_scrub(dut):
    await parity_runs.checked(parity_runs.line_rate(dut, pass_limit=40000))


@cocotb.test()
async def filter_scrub_full_load(dut):
    await parity_runs.checked(parity_runs.full_load(dut))


@cocotb.test()
async def cache_scrub_passes(dut):
    await parity_runs.checked(parity_runs.cache_passes(dut, cycles=8000, idle_passes=12))


@cocotb.test()
async def adversarial_scrub(dut):
    await parity_runs.checked(parity_runs.adversarial(dut))


@cocotb.test()
async def bad_word_candidates(dut):
    await parity_runs.checked(parity_runs.bad_word_candidates(dut))


@cocotb.test()
async def add_cost_failed_shadow(dut):
    await parity_runs.checked(parity_runs.add_cost(dut))
