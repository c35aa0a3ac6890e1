# ============================================================================
# test_attack_large.py : chosen collisions and key rotation, large build
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

from collide import false_windows, probe_rate
from dmsn_env import RING_ID, finish, start
from dmsn_tables import FAMILY_A, FAMILY_B, Signature, random_key
from figures import LINE_RATE_TARGET, record_indices, standard_workload
from keyed import BANK_NAMES, CLEAR_CYCLES, figure, load_key, rotate

ATTACK_CLASSES = (6, 7)
WINDOWS_PER_CLASS = 400
THROTTLED_CYCLES = 3000
ROTATED_CYCLES = 6000
REPLAY_CYCLES = 3000
THROTTLED_LIMIT = 0.8


# ============================================================================
# Setup and measurement
# ============================================================================

async def loaded_env(dut, rng, extra=()):
    """Line-rate workload loaded by backdoor under a random bank A key."""
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=250,
                      watchdog_cycles=2000000)
    env.dram.latency_by_id[RING_ID] = 20
    await load_key(env, FAMILY_A, random_key(rng))
    signatures = record_indices(standard_workload(env.build, rng))
    for signature in extra:
        signature.record = signature.sig_id = len(signatures)
        signatures.append(signature)
    for signature in signatures:
        env.table.add(signature)
    await env.backdoor()

    # A deposit leaves every holds flag clear, and a retired filter whose flag
    # is clear is not swept. One ADD per class through the ring sets the flag of
    # every loaded filter, so a rotation clears the filters it retires.
    marks = []
    for class_index, size in enumerate(env.build.class_lengths):
        data = bytes(rng.choice(b"0123456789abcdef") for _ in range(size + 4))
        marks.append(Signature(len(signatures) + class_index, data, class_index=class_index,
                               record=len(signatures) + class_index))
    await env.add_through_ring(marks, generation=1)
    env.generations = (1,)
    await env.check_key_status("after the load")
    return env, signatures + marks


def queue_payload(env, rng, make, volume, lengths):
    queued = 0
    while queued < volume:
        payload = make(rng.randint(*lengths))
        env.send_segment(rng.randrange(64), payload)
        queued += len(payload)


async def measure(env, cycles):
    """Candidates per accepted beat and beats accepted over a saturated window."""
    before = await env.counters(("CANDIDATES",))
    valid, accepted = env.valid_cycles, env.accepted_cycles
    await ClockCycles(env.dut.clk, cycles)
    after = await env.counters(("CANDIDATES",))
    valid = env.valid_cycles - valid
    accepted = env.accepted_cycles - accepted
    if valid < cycles - 10:
        raise AssertionError(f"source valid in only {valid} of {cycles} cycles")
    return (after["CANDIDATES"] - before["CANDIDATES"]) / max(1, accepted), accepted / valid


async def settle(env):
    """Drop what is still queued, drain, and check CANDIDATES against the model."""
    env.queue.clear()
    await finish(env)
    values = await env.counters(("CANDIDATES",))
    expected = sum(slot.expected.candidates for slot in env.done)
    if values["CANDIDATES"] != expected:
        raise AssertionError(f"CANDIDATES {values['CANDIDATES']}, model {expected}")
    return expected


def random_rate(env):
    """Candidates per beat that random payload raises with the filters as loaded."""
    width = env.build.beat_bytes
    return sum(width * probe_rate(env.table, c) for c in range(env.build.classes))


# ============================================================================
# Collisions under a known key, then rotation
# ============================================================================

@cocotb.test()
async def collision_attack(dut):
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 41)
    env, _ = await loaded_env(dut, rng)
    build = env.build
    env.saturate = True

    # Windows solved against the told key
    pools = []
    for class_index in ATTACK_CLASSES:
        length = build.class_lengths[class_index]
        keys = env.table.live_keys(class_index)
        windows, linear = false_windows(build, length, env.table.keys[FAMILY_A], keys, rng,
                                        WINDOWS_PER_CLASS)
        physical = env.table.map[class_index]
        bits = env.table.filters[physical]
        for window in windows:
            indices = env.table.filter_index(physical, window)
            if not all((bits[j] >> index) & 1 for j, index in enumerate(indices)):
                raise AssertionError(f"solved window {window.hex()} misses class "
                                     f"{class_index}'s filter")
        dut._log.info(f"class {class_index}: {len(windows)} colliding windows, map rank "
                      f"{linear.rank} of {8 * length} bits, null space {len(linear.null)}")
        pools.append(windows)
    dut._log.info(f"loaded and solved in {time.time() - wall:.0f} s")

    def attack(length):
        parts = []
        size = 0
        while size < length:
            window = rng.choice(rng.choice(pools))
            parts.append(window)
            size += len(window)
        return b"".join(parts)

    # Throttled under the told key
    queue_payload(env, rng, attack, THROTTLED_CYCLES * build.beat_bytes * 1.3, (2000, 4000))
    await ClockCycles(dut.clk, 200)
    known_rate, known_accepted = await measure(env, THROTTLED_CYCLES)
    await settle(env)
    dut._log.info(f"known key: {known_rate:.3f} candidates per beat, "
                  f"{100 * known_accepted:.2f}% of beats accepted, {time.time() - wall:.0f} s")

    # Rotation of the attacked classes into a random bank B key
    await load_key(env, FAMILY_B, random_key(rng))
    descriptors, cycles = await rotate(env, ATTACK_CLASSES, FAMILY_B)
    await ClockCycles(dut.clk, 2 * CLEAR_CYCLES)
    await env.check_key_status("after the rotation", settle=[env.table.spare])
    dut._log.info(f"rotated classes {ATTACK_CLASSES} with {descriptors} descriptors in "
                  f"{cycles} cycles, {time.time() - wall:.0f} s")

    # Same payload after rotation
    queue_payload(env, rng, attack, ROTATED_CYCLES * build.beat_bytes * 1.3, (6000, 9216))
    await ClockCycles(dut.clk, 200)
    rotated_rate, rotated_accepted = await measure(env, ROTATED_CYCLES)
    await settle(env)
    normal = random_rate(env)

    print(f"ATTACK build={build.name} known_key_candidates_per_beat={known_rate:.3f} "
          f"known_key_accepted={100 * known_accepted:.2f}% "
          f"rotated_candidates_per_beat={rotated_rate:.3f} "
          f"rotated_accepted={100 * rotated_accepted:.2f}% "
          f"random_payload_candidates_per_beat={normal:.3f} rotation_cycles={cycles} "
          f"wall={time.time() - wall:.0f}s")
    figure("collision_known_key_candidates_per_beat", f"{known_rate:.3f}")
    figure("collision_known_key_accepted", f"{100 * known_accepted:.2f}%")
    figure("collision_rotated_candidates_per_beat", f"{rotated_rate:.3f}")
    figure("collision_rotated_accepted", f"{100 * rotated_accepted:.2f}%")
    figure("rotation_cycles_large_classes_12_16", cycles)
    if known_accepted > THROTTLED_LIMIT:
        raise AssertionError(f"{100 * known_accepted:.2f}% accepted under the known key, "
                             f"so the solved windows did not load the collector")
    if rotated_accepted < LINE_RATE_TARGET:
        raise AssertionError(f"{100 * rotated_accepted:.2f}% accepted after rotation")
    if rotated_rate > 1.5 * normal + 0.05:
        raise AssertionError(f"{rotated_rate:.3f} candidates per beat after rotation, "
                             f"random payload gives {normal:.3f}")


# ============================================================================
# Payload repeating a loaded class key
# ============================================================================

@cocotb.test()
async def suffix_replay(dut):
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 42)
    prefix = bytes(rng.randint(1, 255) for _ in range(6))
    zeros = Signature(0, prefix + bytes(6), class_index=4)
    env, _ = await loaded_env(dut, rng, [zeros])
    await load_key(env, FAMILY_B, random_key(rng))
    env.saturate = True

    def replay(length):
        return bytes(length)

    queue_payload(env, rng, replay, 4 * REPLAY_CYCLES, (200, 400))
    await ClockCycles(dut.clk, 100)
    rate, accepted = await measure(env, REPLAY_CYCLES)
    await settle(env)
    print(f"SUFFIX_REPLAY build={env.build.name} bank={BANK_NAMES[FAMILY_A]} "
          f"candidates_per_beat={rate:.3f} accepted={100 * accepted:.2f}% "
          f"wall={time.time() - wall:.0f}s")
    figure("suffix_replay_candidates_per_beat", f"{rate:.3f}")
    figure("suffix_replay_accepted", f"{100 * accepted:.2f}%")
    dut._log.info("suffix replay is a listed weakness: only the reports are checked")

