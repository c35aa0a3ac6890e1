# ============================================================================
# test_corners.py : full queues and fill hazards on the small build
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import CUR_GEN_LO, build_of, finish, start
from dmsn_tables import FLAG_COMMIT, OP_DELETE, Signature, descriptor
from figures import cold_signatures, peak_in_window

RING_ID = 63


def fills_of(env, signature=None):
    """Cycles of the record fills, all of them or those of one record."""
    low = env.table.record_address(signature.record) if signature else 0
    high = low + 128 if signature else 1 << 64
    return [cycle for cycle, arid, address in env.dram.requests
            if arid != RING_ID and low <= address < high]


def pending_fill(env, signature):
    low = env.table.record_address(signature.record)
    return any(r.arid != RING_ID and low <= r.address < low + 128 for r in env.dram.pending)


def joined(signatures, separator=b"."):
    return separator + separator.join(s.data for s in signatures) + separator


# ============================================================================
# Full queues
# ============================================================================

@cocotb.test()
async def reorder_full(dut):
    # One slow fill holds the oldest reorder slot while every later position is
    # a cached true match, so the reorder buffer, the collector and then the
    # input fill up behind it.
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    slow = 3000
    hot = [Signature(1, b"aa", class_index=0), Signature(2, b"AA", nocase=True, class_index=0)]
    cold = cold_signatures(build_of(dut), rng, 1)[0]
    cold.sig_id = cold.record = 3
    env = await start(dut, hot + [cold], input_pause=0.0, output_pause=0.0, latency=slow)
    env.saturate = True
    env.send(env.traffic.beats(b"aaaa"))
    await finish(env, counters=False)

    env.send(env.traffic.beats(b"." + cold.data + b"."))
    for _ in range(8):
        env.send(env.traffic.beats(b"a" * 512))
    samples = []
    await ClockCycles(dut.clk, 200)
    while pending_fill(env, cold):
        values = await env.counters(("CANDIDATES", "INPUT_STALLS"))
        samples.append((env.snapshot_cycle, values["CANDIDATES"], values["INPUT_STALLS"]))
        await ClockCycles(dut.clk, 200)
    await finish(env)

    flat = [later[0] for earlier, later in zip(samples, samples[1:])
            if later[1] == earlier[1] and later[2] > earlier[2]]
    dut._log.info(f"candidates and input stalls while the fill was out: {samples}")
    if not flat:
        raise AssertionError("candidates never stopped behind the slow fill")


@cocotb.test()
async def tracker_full(dut):
    # Far more cold records at once than the tracker has entries or fills
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    cold = cold_signatures(build_of(dut), rng, 96)
    env = await start(dut, cold, input_pause=0.0, output_pause=0.3, latency=800)
    env.saturate = True
    for first in range(0, len(cold), 12):
        env.send(env.traffic.beats(joined(cold[first:first + 12])))
    await finish(env)
    fills = fills_of(env)
    listed = sum(slot.report["count"] for slot in env.done)
    dut._log.info(f"{len(fills)} fills, at most {peak_in_window(fills, 800)} in 800 cycles, "
                  f"{listed} matches listed")
    if listed != len(cold):
        raise AssertionError(f"{listed} matches listed for {len(cold)} cold signatures")


# ============================================================================
# Fill hazards
# ============================================================================

@cocotb.test()
async def miss_merged_into_fill(dut):
    # Later candidates for a record whose fill is still out
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    cold = cold_signatures(build_of(dut), rng, 2)
    cold[1].nocase = True
    env = await start(dut, cold, latency=400)
    exact, loose = cold
    env.send(env.traffic.beats(b"." + exact.data + b".." + exact.data + b"."))
    env.send(env.traffic.beats(exact.data))
    env.send(env.traffic.beats(b"..." + exact.data + b"." + loose.data.swapcase()))
    env.send(env.traffic.beats(loose.data + loose.data.upper() + loose.data.lower()))
    await finish(env)
    listed = [slot.report["count"] for slot in env.done]
    dut._log.info(f"fills {len(fills_of(env, exact))} and {len(fills_of(env, loose))} "
                  f"for {listed} matches listed")
    if listed != [2, 1, 2, 3]:
        raise AssertionError(f"matches listed {listed}, expected [2, 1, 2, 3]")


@cocotb.test()
async def delete_during_fill(dut):
    # The record line is invalidated while its fill is out with the old image.
    # Lookups after the DELETE must not take that fill, and it must not be
    # installed.
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    target = cold_signatures(build_of(dut), rng, 1)[0]
    env = await start(dut, [target], latency=1500)
    env.dram.latency_by_id[RING_ID] = 20
    env.dram.snapshot = True
    text = b".." + target.data + b".."

    env.send(env.traffic.beats(text))
    await wait_for_fill(env, target)

    address = env.table.record_address(target.record)
    env.image.write(address + 8, (1).to_bytes(8, "little"))
    await env.post([descriptor(OP_DELETE, FLAG_COMMIT, target.class_index, target.record,
                               generation=1)])
    generation = await env.read(CUR_GEN_LO)
    if generation != 1 or not pending_fill(env, target):
        raise AssertionError(f"CUR_GEN {generation}, fill still out {pending_fill(env, target)}")
    env.generations = (1,)
    env.send(env.traffic.beats(b"-" + text))
    await finish(env, counters=False)
    env.send(env.traffic.beats(b"+" + text))
    await finish(env)
    listed = [slot.report["count"] for slot in env.done]
    dut._log.info(f"record fills at cycles {fills_of(env, target)}, matches listed {listed}")
    if listed[-2:] != [0, 0]:
        raise AssertionError(f"deleted record still listed: {listed}")


async def wait_for_fill(env, signature, limit=2000):
    for _ in range(limit // 10):
        if pending_fill(env, signature):
            return
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"no fill of record {signature.record} in {limit} cycles")
