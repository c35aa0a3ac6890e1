# ============================================================================
# dmsn_tb.py : clock, reset and watchdog helpers for cocotb tests
# ============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer

CLOCK_NS = 2.5


def start_clock(clock, reset):
    """Start the clock with the active-low reset asserted before its first edge."""
    # From a random start the simulator's first evaluation can see a rising
    # clock edge, and the bound checkers would then sample the random state.
    # Clock and reset are driven low at once, ahead of that evaluation.
    clock.value = Immediate(0)
    reset.value = Immediate(0)
    cocotb.start_soon(_power_on(clock, reset))


async def _power_on(clock, reset):
    # A reset input that started low gives the asynchronous resets no falling
    # edge before the first clock edge, where the bound checkers sample. The
    # reset is pulsed high and low within the first picoseconds, and the
    # clock starts low after it.
    await Timer(1, unit="ps")
    reset.value = 1
    await Timer(1, unit="ps")
    reset.value = 0
    Clock(clock, CLOCK_NS, unit="ns").start(start_high=False)


async def reset(dut, cycles=5, reset_name="rst_n"):
    """Hold the active-low reset for a few cycles, then release it."""
    signal = getattr(dut, reset_name)
    signal.value = 0
    await ClockCycles(dut.clk, cycles)
    signal.value = 1
    await RisingEdge(dut.clk)


async def watchdog(clock, cycles, what="test"):
    """Fail the test when it runs past a cycle budget."""
    await ClockCycles(clock, cycles)
    raise AssertionError(f"cycle watchdog: {what} ran past {cycles} cycles")


def rng(seed_offset=0):
    return random.Random(cocotb.RANDOM_SEED + seed_offset)


def simulator_errors():
    """Errors the simulator has logged so far, such as failed assertions.

    The log line format belongs to the simulator, so its pattern is kept with
    the tool scripts.
    """
    import os
    import re

    root = os.environ["DMSN_ROOT"]
    with open(os.path.join(root, "tools", "sim_error_pattern")) as handle:
        pattern = re.compile(handle.read().strip())
    path = os.path.join(os.getcwd(), "sim.log")
    if not os.path.exists(path):
        raise AssertionError("simulator log not found, assertion results unknown")
    with open(path, errors="replace") as log:
        return sum(1 for line in log if pattern.search(line))


class Layout:
    """Packed struct with fields listed from the most significant down."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)
        self.offsets = {}
        position = self.width
        for name, width in fields:
            position -= width
            self.offsets[name] = (position, width)

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            position, width = self.offsets[name]
            word |= (value & ((1 << width) - 1)) << position
        return word

    def unpack(self, word):
        return {name: (word >> position) & ((1 << width) - 1)
                for name, (position, width) in self.offsets.items()}
