# ============================================================================
# keyed.py : key banks, rotations and keyed line-rate runs
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from dmsn_env import RING_ID, finish, start
from dmsn_tables import (FAMILY_A, FAMILY_B, random_key, rebuild_descriptor, rebuild_images,
                         swap_descriptor)
from figures import LINE_RATE_CYCLES, LINE_RATE_TARGET, record_indices, standard_workload

BANK_NAMES = "AB"
CLEAR_CYCLES = 128
RING_BATCH = 192


def figure(name, value):
    print(f"FIGURE {name} {value}")


def noisy_key(rng):
    """A random key with bits 31:28 of every word set at random, which the block ignores."""
    return [word | (rng.getrandbits(4) << 28) for word in random_key(rng)]


# ============================================================================
# Banks and rings
# ============================================================================

async def load_key(env, bank, words):
    """Write a whole bank and require every word to be accepted."""
    answers = await env.write_key(bank, words)
    refused = [index for index, accepted in enumerate(answers) if not accepted]
    if refused:
        raise AssertionError(f"bank {BANK_NAMES[bank]} refused key words {refused}")


async def post_all(env, images, batch=RING_BATCH, limit=400000):
    """Post more descriptors than the ring holds, one batch at a time."""
    for first in range(0, len(images), batch):
        await env.post(images[first:first + batch], wait=False)
        await env.wait_ring(limit)


async def rotate(env, classes, family, batch=RING_BATCH):
    """Rebuild every listed class into the given family through the ring."""
    images = []
    for class_index in classes:
        images += rebuild_images(env.table, class_index, family)
    start_cycle = env.cycle
    await post_all(env, images, batch)
    return len(images), env.cycle - start_cycle


async def set_families(env, classes_b):
    """Give the listed classes a family B filter while every filter is still empty.

    Each class takes an empty spare through REBUILD and SWAP, so a backdoor
    load afterwards finds the family flags that its bits are hashed with.
    """
    images = []
    for class_index in classes_b:
        if env.table.live_keys(class_index):
            raise RuntimeError(f"class {class_index} holds keys")
        images.append(rebuild_descriptor(class_index, FAMILY_B))
        env.table.rebuild(class_index, FAMILY_B)
        images.append(swap_descriptor(class_index))
        env.table.swap()
    await env.post(images)
    await ClockCycles(env.dut.clk, 4 * CLEAR_CYCLES)


async def watch_ring_reads(env, log):
    """Append (cycle, first byte, end byte) of every descriptor ring read."""
    dut = env.dut
    edge = RisingEdge(dut.clk)
    while True:
        await edge
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and int(
                dut.m_axi_arid.value) == RING_ID:
            address = int(dut.m_axi_araddr.value)
            beats = int(dut.m_axi_arlen.value) + 1
            log.append((env.cycle, address, address + 32 * beats))


def read_between(log, address, first, last=None):
    """Whether a ring read covering a descriptor was issued in [first, last]."""
    return any(first <= cycle and (last is None or cycle <= last) and low <= address < high
               for cycle, low, high in log)


# ============================================================================
# Line rate with random keys
# ============================================================================

async def keyed_line_rate(dut, cycles=LINE_RATE_CYCLES, latency=250):
    """The line-rate workload with random keys in both banks and half the classes in B."""
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 31)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=latency,
                      watchdog_cycles=cycles + 400000)
    build = env.build
    env.dram.latency_by_id[RING_ID] = 20
    await load_key(env, FAMILY_A, random_key(rng))
    await load_key(env, FAMILY_B, random_key(rng))
    classes_b = [c for c in range(build.classes) if c % 2 == 0]
    await set_families(env, classes_b)
    env.dram.latency_by_id.pop(RING_ID)

    signatures = record_indices(standard_workload(build, rng))
    for signature in signatures:
        env.table.add(signature)
    await env.backdoor()
    families = "".join(BANK_NAMES[env.table.family[env.table.map[c]]]
                       for c in range(build.classes))
    dut._log.info(f"class loads {env.table.class_load}, families {families}, "
                  f"loaded in {time.time() - wall:.1f} s")

    env.saturate = True
    queued = 0
    while queued < cycles * build.beat_bytes * 1.3:
        length = rng.randint(64, 9216)
        env.send_segment(rng.randrange(64), rng.randbytes(length))
        queued += length
    start_valid, start_accepted = env.valid_cycles, env.accepted_cycles
    await ClockCycles(dut.clk, cycles)
    valid = env.valid_cycles - start_valid
    accepted = env.accepted_cycles - start_accepted
    rate = accepted / max(1, valid)

    env.queue.clear()
    await finish(env)
    values = await env.counters(("CANDIDATES", "RECORDS_FETCHED", "CACHE_MISSES"))
    expected = sum(slot.expected.candidates for slot in env.done)
    beats = sum(-(-len(slot.expected.payload) // build.beat_bytes) for slot in env.done)
    print(f"LINE_RATE_KEYED build={build.name} families={families} accepted={100 * rate:.2f}% "
          f"cycles={cycles} valid={valid} candidates={values['CANDIDATES']} "
          f"model_candidates={expected} candidates_per_beat={values['CANDIDATES'] / beats:.3f} "
          f"fetched={values['RECORDS_FETCHED']} misses={values['CACHE_MISSES']} "
          f"wall={time.time() - wall:.0f}s")
    figure(f"line_rate_random_keys_{build.name}", f"{100 * rate:.2f}%")
    if values["CANDIDATES"] != expected:
        raise AssertionError(f"CANDIDATES {values['CANDIDATES']}, model {expected}")
    if valid < cycles - 10:
        raise AssertionError(f"source valid in only {valid} of {cycles} cycles")
    if rate < LINE_RATE_TARGET:
        raise AssertionError(f"line rate {100 * rate:.2f}% below {100 * LINE_RATE_TARGET}%")
    return env, rate
