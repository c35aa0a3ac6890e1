# ============================================================================
# test_gate_scan.py : directed scan of the layout build's gate netlist
# ============================================================================

import cocotb
from cocotb.triggers import Timer

from dmsn_env import Env, finish, watchdog
from dmsn_tb import CLOCK_NS
from dmsn_tables import BUILDS, Signature


async def clocks_in_reset(dut, cycles=4):
    # The netlist starts from X, and the bus models sample the outputs on the
    # first edge, so a few edges are given in reset before they start.
    dut.rst_n.value = 0
    for _ in range(cycles):
        dut.clk.value = 0
        await Timer(CLOCK_NS / 2, "ns")
        dut.clk.value = 1
        await Timer(CLOCK_NS / 2, "ns")
    dut.clk.value = 0


def expect_found(env, number, wanted):
    entries = [s.report["entries"] for s in env.done if s.number == number][0]
    found = sorted((sig, end) for sig, end, _ in entries)
    if found != sorted(wanted):
        raise AssertionError(f"packet {number}: found {found}, expected {sorted(wanted)}")


# The netlist has no RAM or register names to deposit into, so signatures are
# loaded through the command ring. The workload keeps to the layout build's
# figures: 4-byte beats, classes of 2 and 4 bytes, 16 flows.
@cocotb.test()
async def ring_add_scan(dut):
    await clocks_in_reset(dut)
    env = Env(dut, seed=cocotb.RANDOM_SEED, build=BUILDS["layout"])
    cocotb.start_soon(watchdog(dut, 200000))
    await env.reset()
    await env.configure()

    signatures = [Signature(7, b"attack"), Signature(3, b"xy"),
                  Signature(5, b"EVIL_PAYLOAD"), Signature(9, b"Mixed", nocase=True)]
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)

    env.send(env.traffic.beats(b"an attack here"))
    env.send(env.traffic.beats(b"nothing to see"))
    env.send(env.traffic.beats(b"1234567xy"))
    env.send_segment(9, b"GET / EVIL_PAY")
    env.send_segment(9, b"LOAD and MIXED case")
    await finish(env)

    expect_found(env, 0, [(7, 8)])
    expect_found(env, 1, [])
    expect_found(env, 2, [(3, 8)])
    expect_found(env, 3, [])
    expect_found(env, 4, [(5, 3), (9, 13)])
