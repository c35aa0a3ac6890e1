# ============================================================================
# test_filter_accuracy.py : measured false-positive rate of the filters
# ============================================================================

import math
import os
import sys
import time

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, os.path.join(os.environ.get("DMSN_ROOT", "."), "dv", "unit", "hash"))

from dmsn_filter_model import (DISTANCES, HASHES, IDENTITY, KEY_WORDS, WORD_BITS,  # noqa: E402
                               build_of, fold, key_matrices, pack_keys)
from dmsn_tb import reset, rng, start_clock, watchdog  # noqa: E402

KEYS = 2048
BEATS = int(os.environ.get("FILTER_ACCURACY_BEATS", "32000"))
MARGIN = 0.15
FILTER_SET = 0
FILTER_FAMILY = 2
KEY_ENTRY_BITS = 28

# Filter words: data bits and even parity above them
PARITY_BIT = 1 << WORD_BITS


def target_rate(build):
    bits = HASHES * build.segment_bits
    return (1 - math.exp(-HASHES * KEYS / bits)) ** HASHES


def preload(dut, build, hashes_of_class):
    """Write every key's bits into both shadows and every copy of its filter."""
    count = build.segment_bits // WORD_BITS
    for c, key_hashes in enumerate(hashes_of_class):
        for j in range(HASHES):
            words = [0] * count
            for hashes in key_hashes:
                index = hashes[j]
                words[index // WORD_BITS] |= 1 << (index % WORD_BITS)
            words = [word | (PARITY_BIT if bin(word).count("1") & 1 else 0) for word in words]
            block = dut.u_bloom.g_filter[c].g_segment[j]
            handles = [block.u_shadow_a, block.u_shadow_b]
            for copy in range(build.beat_bytes // 2):
                for port in range(2):
                    handles.append(block.g_copy[copy].u_copy.g_copy[port].u_copy)
            for handle in handles:
                memory = handle.g_flops.memory
                for w in range(count):
                    memory[w].value = words[w]


def pack_write(build, op, filter_index, family, key):
    value = 0
    for j in range(HASHES):
        value |= key[j] << (j * build.hash_bits)
    base = HASHES * build.hash_bits
    value |= family << base
    value |= filter_index << (base + 1)
    value |= op << (base + 1 + build.filter_bits)
    return value


async def write(dut, build, op, filter_index, family, key=None):
    """One filter write through the port, held until accepted."""
    await FallingEdge(dut.clk)
    dut.command_bloom_write_valid.value = 1
    dut.command_bloom_write.value = pack_write(build, op, filter_index, family,
                                               key or [0] * HASHES)
    while True:
        await ReadOnly()
        accepted = int(dut.bloom_command_write_ready.value)
        await FallingEdge(dut.clk)
        if accepted:
            break
    dut.command_bloom_write_valid.value = 0


def short(value):
    mantissa, exponent = f"{value:.3e}".split("e")
    return f"{mantissa}e{int(exponent)}"


async def measure(dut, banks, families, name):
    """False-positive rate of every class with 2,048 keys loaded in each.

    banks holds the key matrices of banks A and B, or None for the zero key,
    and families the family of each physical filter.
    """
    build = build_of(dut.window_hash_window_valid)
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, BEATS + 8000))
    zero = [IDENTITY] * DISTANCES
    dut.regs_hash_key.value = pack_keys(banks or [zero, zero])
    dut.window_hash_valid.value = 0
    dut.window_hash_beat.value = 0
    dut.window_hash_window_valid.value = 0
    dut.command_bloom_write_valid.value = 0
    dut.command_bloom_write.value = 0
    dut.regs_bloom_scrub_enable.value = 1
    await reset(dut)
    for _ in range(6000):
        await RisingEdge(dut.clk)
        if int(dut.bloom_init_done.value):
            break
    else:
        raise AssertionError("bloom_init_done never rose")

    # Families go in while every filter is empty
    for f, family in enumerate(families):
        if family:
            await write(dut, build, FILTER_FAMILY, f, family)

    def hashes_of(key, c):
        return build.key_hashes(key, banks[families[c]] if banks else None)

    # Keys drawn like the payload: random bytes, folded
    random = rng()
    keys = []
    for length in build.lengths:
        chosen = set()
        while len(chosen) < KEYS:
            chosen.add(bytes(fold(random.getrandbits(8)) for _ in range(length)))
        keys.append(chosen)
    preload(dut, build, [[hashes_of(key, c) for key in chosen]
                         for c, chosen in enumerate(keys)])

    # One key of each class again through the port, so that the filters hold
    # bits and every probe is checked against its filter's family
    if banks:
        for c, chosen in enumerate(keys):
            await write(dut, build, FILTER_SET, c, families[c], hashes_of(min(chosen), c))
        await ClockCycles(dut.clk, 4)
        await ReadOnly()
        family_flags = int(dut.bloom_family.value)
        holds = int(dut.bloom_holds.value)
        for f, family in enumerate(families):
            assert family_flags >> f & 1 == family, f"family of filter {f}"
            assert holds >> f & 1 == (f < build.classes), f"holds of filter {f}"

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
        dut._log.info("class %d (length %d, family %s): %d false hits in %d probes, rate %.3e",
                      c, length, "AB"[families[c]], false_hits[c], probes[c],
                      false_hits[c] / probes[c])
    dut._log.info("%d windows held inserted keys, %.0f s of scanning", members,
                  time.monotonic() - started)
    print(f"{name} rate={short(rate)} probes={total} target={short(target)}")
    assert total >= 1_500_000 or "FILTER_ACCURACY_BEATS" in os.environ, "too few probes"
    assert abs(rate - target) <= MARGIN * target, \
        f"false-positive rate {rate:.3e} is outside {MARGIN:.0%} of {target:.3e}"


@cocotb.test()
async def false_positive_rate(dut):
    """Zero key in both banks, every filter family A."""
    build = build_of(dut.window_hash_window_valid)
    await measure(dut, None, [0] * build.filters, "FILTER_ACCURACY")


@cocotb.test()
async def keyed_false_positive_rate(dut):
    """Random keys in both banks, odd filters family B."""
    build = build_of(dut.window_hash_window_valid)
    random = rng(1)
    banks = [key_matrices([random.getrandbits(KEY_ENTRY_BITS) for _ in range(KEY_WORDS)])
             for _ in range(2)]
    families = [f % 2 for f in range(build.filters)]
    await measure(dut, banks, families, "FILTER_ACCURACY_KEYED")
