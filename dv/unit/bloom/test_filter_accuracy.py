# ============================================================================
# test_filter_accuracy.py : measured false-positive rate of the filters
# ============================================================================

import math
import os
import sys
import time

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.environ.get("DMSN_ROOT", "."), "dv", "unit", "hash"))

from dmsn_filter_model import HASHES, WORD_BITS, build_of, fold  # noqa: E402
from dmsn_tb import reset, rng, start_clock, watchdog  # noqa: E402

KEYS = 2048
BEATS = int(os.environ.get("FILTER_ACCURACY_BEATS", "32000"))
MARGIN = 0.15


def target_rate(build):
    bits = HASHES * build.segment_bits
    return (1 - math.exp(-HASHES * KEYS / bits)) ** HASHES


def preload(dut, build, hashes_of_class):
    """Write every key's bits into the shadow and every copy of its filter."""
    for c, key_hashes in enumerate(hashes_of_class):
        for j in range(HASHES):
            words = [0] * build.words
            for hashes in key_hashes:
                index = hashes[j]
                words[index // WORD_BITS] |= 1 << (index % WORD_BITS)
            block = dut.u_bloom.g_filter[c].g_segment[j]
            handles = [block.u_shadow]
            for copy in range(build.beat_bytes // 2):
                for port in range(2):
                    handles.append(block.g_copy[copy].u_copy.g_copy[port].u_copy)
            for handle in handles:
                memory = handle.g_flops.memory
                for w in range(build.words):
                    memory[w].value = words[w]


def short(value):
    mantissa, exponent = f"{value:.3e}".split("e")
    return f"{mantissa}e{int(exponent)}"


@cocotb.test()
async def false_positive_rate(dut):
    build = build_of(dut.window_hash_window_valid)
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, BEATS + 8000))
    dut.window_hash_valid.value = 0
    dut.window_hash_beat.value = 0
    dut.window_hash_window_valid.value = 0
    dut.command_bloom_write_valid.value = 0
    dut.command_bloom_write.value = 0
    await reset(dut)
    for _ in range(6000):
        await RisingEdge(dut.clk)
        if int(dut.bloom_init_done.value):
            break
    else:
        raise AssertionError("bloom_init_done never rose")

    # Keys drawn like the payload: random bytes, folded
    random = rng()
    keys = []
    for length in build.lengths:
        chosen = set()
        while len(chosen) < KEYS:
            chosen.add(bytes(fold(random.getrandbits(8)) for _ in range(length)))
        keys.append(chosen)
    preload(dut, build, [[build.key_hashes(key) for key in chosen] for chosen in keys])

    # Identity map, every window valid
    identity = build.with_map(0, list(range(build.classes)))
    every_window = (1 << (build.beat_bytes * build.classes)) - 1
    base = 8 * build.window_bytes
    stream = bytearray(fold(random.getrandbits(8)) for _ in range(build.history))
    sent = []
    probes = [0] * build.classes
    false_hits = [0] * build.classes
    members = 0
    started = time.monotonic()

    async def take_result():
        nonlocal members
        if not int(dut.bloom_collector_valid.value):
            return
        window = sent.pop(0)
        hit = int(dut.bloom_collector_hit.value)
        for p in range(build.beat_bytes):
            end = build.history + p + 1
            for c, length in enumerate(build.lengths):
                key = window[end - length:end]
                got = hit >> (p * build.classes + c) & 1
                if key in keys[c]:
                    assert got, f"inserted key {key.hex()} of class {c} missed"
                    members += 1
                    continue
                probes[c] += 1
                false_hits[c] += got

    for beat_index in range(BEATS):
        await FallingEdge(dut.clk)
        payload = bytes(fold(random.getrandbits(8)) for _ in range(build.beat_bytes))
        window = bytes(stream[-build.history:]) + payload
        stream = bytearray(window)
        beat = identity | (int.from_bytes(window, "little") << base)
        dut.window_hash_valid.value = 1
        dut.window_hash_beat.value = beat
        dut.window_hash_window_valid.value = every_window
        sent.append(window)
        await RisingEdge(dut.clk)
        await ReadOnly()
        await take_result()

    await FallingEdge(dut.clk)
    dut.window_hash_valid.value = 0
    for _ in range(12):
        await RisingEdge(dut.clk)
        await ReadOnly()
        await take_result()
    assert not sent, f"{len(sent)} beats never answered"

    total = sum(probes)
    rate = sum(false_hits) / total
    target = target_rate(build)
    for c, length in enumerate(build.lengths):
        dut._log.info("class %d (length %d): %d false hits in %d probes, rate %.3e", c, length,
                      false_hits[c], probes[c], false_hits[c] / probes[c])
    dut._log.info("%d windows held inserted keys, %.0f s of scanning", members,
                  time.monotonic() - started)
    print(f"FILTER_ACCURACY rate={short(rate)} probes={total} target={short(target)}")
    assert total >= 1_500_000 or "FILTER_ACCURACY_BEATS" in os.environ, "too few probes"
    assert abs(rate - target) <= MARGIN * target, \
        f"false-positive rate {rate:.3e} is outside {MARGIN:.0%} of {target:.3e}"
