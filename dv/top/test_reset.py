# ============================================================================
# test_reset.py : reset in mid-traffic and transfers right after reset
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dmsn_env import (CHAIN_LIMIT, CTRL, RING_PRODUCER, CUR_GEN_LO, finish, offer_write,
                      start)
from dmsn_tables import Signature, add_descriptor


def random_signatures(count, rng, first_id=1):
    alphabet = b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789"
    return [Signature(first_id + index,
                      bytes(rng.choice(alphabet) for _ in range(rng.randint(2, 40))),
                      nocase=rng.random() < 0.5)
            for index in range(count)]


def mixed_traffic(env, signatures, rng, packets, flows=8):
    for _ in range(packets):
        parts = []
        for _ in range(rng.randint(0, 6)):
            parts.append(bytes(rng.choice(b".- xyz") for _ in range(rng.randint(0, 30))))
            parts.append(rng.choice(signatures).data)
        env.send_segment(rng.randrange(flows), b"".join(parts)[:600])


async def reset_with_transfers(env, beats=None, register=None):
    """Reset, then present a beat and a register write in the first cycle after it.

    The write is driven by hand because the register master would wait a cycle.
    Returns the number of cycles until the write address was taken.
    """
    dut = env.dut
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    env.flush()
    env.queue.clear()
    if beats is not None:
        env.send(beats)
    if register is not None:
        offer_write(dut, *register)
    env.present()
    dut.rst_n.value = 1
    if register is None:
        return None

    cycles = 0
    address_open = data_open = True
    taken = None
    while address_open or data_open or taken is None:
        await RisingEdge(dut.clk)
        cycles += 1
        if address_open and int(dut.s_axil_awready.value):
            address_open = False
            dut.s_axil_awvalid.value = 0
            taken = cycles
        if data_open and int(dut.s_axil_wready.value):
            data_open = False
            dut.s_axil_wvalid.value = 0
        if cycles > 200:
            raise AssertionError("register write after reset not taken in 200 cycles")
    while not int(dut.s_axil_bvalid.value):
        await RisingEdge(dut.clk)
        cycles += 1
        if cycles > 400:
            raise AssertionError("no write response after reset")
    if int(dut.s_axil_bresp.value) != 0:
        raise AssertionError(f"write after reset answered {int(dut.s_axil_bresp.value)}")
    await RisingEdge(dut.clk)
    env.axil.write_if.b_channel.clear()
    return taken


@cocotb.test()
async def reset_mid_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    signatures = random_signatures(60, rng)
    env = await start(dut, signatures)
    mixed_traffic(env, signatures, rng, 40)
    await ClockCycles(dut.clk, 700)
    if env.packets_checked == 0 or not env.slots:
        dut._log.warning(f"reset with {env.packets_checked} done, {len(env.slots)} in flight")

    quiet = env.traffic.beats(bytes(env.build.beat_bytes))
    taken = await reset_with_transfers(env, quiet, (CHAIN_LIMIT, 3))
    dut._log.info(f"register write after reset taken in cycle {taken}")
    await env.wait_init()
    if await env.read(CHAIN_LIMIT) != 3:
        raise AssertionError("CHAIN_LIMIT written in the first cycle after reset was lost")
    env.model.chain_limit = 3
    await env.configure(chain_limit=3)
    await env.reload()
    await ClockCycles(dut.clk, 50)
    mixed_traffic(env, signatures, rng, 40)
    await finish(env)
    if env.packets_checked != 41:
        raise AssertionError(f"{env.packets_checked} packets after reset, expected 41")


@cocotb.test()
async def ring_after_reset(dut):
    env = await start(dut)
    env.table.bases = [0] * env.build.channels
    env.ring_size = 0
    signature = Signature(77, b"right after reset", record=1, class_index=7, add_gen=1)
    row, new_row, head = env.table.add(signature)
    env.image.write(0, add_descriptor(env.table, signature, row, new_row, head, 1))
    env.generations = (0, 1)
    payload = b"xx right after reset yy"
    taken = await reset_with_transfers(env, env.traffic.beats(payload), (RING_PRODUCER, 1))
    dut._log.info(f"ring producer write after reset taken in cycle {taken}")
    env.ring_producer = 1
    await env.write(CTRL, 0x25)
    await env.wait_init()
    await env.wait_ring()
    generation = await env.read(CUR_GEN_LO)
    if generation != 1:
        raise AssertionError(f"CUR_GEN {generation} after the ring ADD")
    env.generations = (1,)
    env.send(env.traffic.beats(payload))
    await finish(env)
    found = [e for slot in env.done[1:] for e in slot.report["entries"]]
    if [sig for sig, _, _ in found] != [77]:
        raise AssertionError(f"signature added right after reset not found: {found}")
