# ============================================================================
# test_fifo.py : FIFO against a Python queue
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import reset, rng, start_clock, watchdog


@cocotb.test()
async def random_push_pop(dut):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, 5000))
    dut.push_valid.value = 0
    dut.pop_ready.value = 0
    dut.push_data.value = 0
    await reset(dut)
    random = rng()
    expected = collections.deque()
    popped = 0
    for cycle in range(3000):
        push = random.random() < 0.6
        pop = random.random() < (0.3 if cycle < 1500 else 0.8)
        data = random.getrandbits(8)
        dut.push_valid.value = int(push)
        dut.push_data.value = data
        dut.pop_ready.value = int(pop)
        await ReadOnly()
        pushed = push and int(dut.push_ready.value)
        if pop and int(dut.pop_valid.value):
            assert int(dut.pop_data.value) == expected.popleft(), f"cycle {cycle}"
            popped += 1
        if pushed:
            expected.append(data)
        await RisingEdge(dut.clk)
    assert popped > 1000
