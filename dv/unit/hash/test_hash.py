# ============================================================================
# test_hash.py : hash unit against a Python H3 model
# ============================================================================

import collections

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from dmsn_filter_model import KEY_WORDS, build_of, key_matrices, pack_keys
from dmsn_tb import CLOCK_NS, reset, rng, start_clock, watchdog

BEATS = 3000
KEYED_BEATS = 2000
KEY_CHANGE = 0.01
ZERO_KEY = key_matrices([0] * KEY_WORDS)


def random_key(random):
    return key_matrices([random.getrandbits(32) for _ in range(KEY_WORDS)])


async def check_stream(dut, build, random, beats, keyed):
    """Drive random beats and compare every output beat with the model.

    Keyed streams draw new keys for one bank now and then and give most beats
    a legal map. The other stream holds the zero key in both banks, and its
    hashes must be those of release 1.0 whatever the family bits.
    """
    beat_width = len(dut.window_hash_beat)
    mask_width = len(dut.window_hash_window_valid)
    banks = [random_key(random), random_key(random)] if keyed else [ZERO_KEY, ZERO_KEY]
    dut.regs_hash_key.value = pack_keys(banks)
    expected = collections.deque()
    latencies = set()
    checked = 0
    for cycle in range(beats + 10):
        await FallingEdge(dut.clk)
        if keyed and random.random() < KEY_CHANGE:
            banks[random.randrange(2)] = random_key(random)
            dut.regs_hash_key.value = pack_keys(banks)
        valid = cycle < beats and random.random() < 0.8
        beat = random.getrandbits(beat_width)
        if random.random() < 0.2:
            # Long runs of one byte value exercise the prefix structure
            value = random.getrandbits(8)
            beat = build.with_folded(beat, [value] * build.window_bytes)
        if keyed and random.random() < 0.9:
            beat = build.with_map(beat, random.sample(range(build.filters), build.classes))
        flags = random.getrandbits(build.filters)
        window_valid = random.getrandbits(mask_width)
        dut.window_hash_valid.value = int(valid)
        dut.window_hash_beat.value = beat
        dut.window_hash_window_valid.value = window_valid
        dut.bloom_hash_family.value = flags
        if valid:
            folded = build.folded_bytes(beat)
            families = build.class_families(build.map_field(beat), flags)
            if keyed:
                hashes = build.probe_hashes(folded, banks, families)
            else:
                hashes = build.window_hashes(folded)
            expected.append((cycle, beat, window_valid, build.pack_hashes(hashes), families))

        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.hash_bloom_valid.value):
            assert expected, f"cycle {cycle}: output beat without an input beat"
            sent, beat_in, window_in, hash_in, family_in = expected.popleft()
            latencies.add(cycle - sent + 1)
            assert int(dut.hash_bloom_beat.value) == beat_in, f"cycle {cycle}: beat"
            assert int(dut.hash_bloom_window_valid.value) == window_in, \
                f"cycle {cycle}: window valid"
            assert int(dut.hash_bloom_family.value) == family_in, \
                f"cycle {cycle}: families {int(dut.hash_bloom_family.value):#x} != {family_in:#x}"
            got = int(dut.hash_bloom_hash.value)
            if got != hash_in:
                ours = build.unpack_hashes(got)
                theirs = build.unpack_hashes(hash_in)
                for p in range(build.beat_bytes):
                    for c in range(build.classes):
                        assert ours[p][c] == theirs[p][c], \
                            f"cycle {cycle}: position {p} class {c}: {ours[p][c]} != {theirs[p][c]}"
            checked += 1

    assert not expected, f"{len(expected)} beats never left"
    assert len(latencies) == 1, f"latency varies: {sorted(latencies)}"
    dut._log.info("checked %d beats, latency %d cycles", checked, latencies.pop())
    assert checked > beats // 2


async def start(dut, cycles):
    build = build_of(dut.window_hash_window_valid)
    dut._log.info("build %s", build.name)
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, cycles))
    dut.window_hash_valid.value = 0
    dut.window_hash_beat.value = 0
    dut.window_hash_window_valid.value = 0
    dut.regs_hash_key.value = pack_keys([ZERO_KEY, ZERO_KEY])
    dut.bloom_hash_family.value = 0
    await reset(dut)
    return build


@cocotb.test()
async def random_windows(dut):
    build = await start(dut, BEATS + 200)
    await check_stream(dut, build, rng(), BEATS, keyed=False)


@cocotb.test()
async def keyed_windows(dut):
    build = await start(dut, KEYED_BEATS + 200)
    await check_stream(dut, build, rng(2), KEYED_BEATS, keyed=True)


# ============================================================================
# Idle after reset
# ============================================================================

RESET_ROUNDS = 20
IDLE_CYCLES = 8


@cocotb.test()
async def idle_after_reset(dut):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, RESET_ROUNDS * 60))
    random = rng(1)
    beat_width = len(dut.window_hash_beat)
    mask_width = len(dut.window_hash_window_valid)
    key_width = len(dut.regs_hash_key)
    flag_width = len(dut.bloom_hash_family)

    for round_index in range(RESET_ROUNDS):
        # Random traffic leaves the pipeline registers in a random state
        for _ in range(random.randrange(1, 12)):
            await FallingEdge(dut.clk)
            dut.window_hash_valid.value = int(random.random() < 0.7)
            dut.window_hash_beat.value = random.getrandbits(beat_width)
            dut.window_hash_window_valid.value = random.getrandbits(mask_width)
            dut.regs_hash_key.value = random.getrandbits(key_width)
            dut.bloom_hash_family.value = random.getrandbits(flag_width)

        # Reset lands mid-cycle, with the input idle from then on
        await Timer(random.randrange(1, 20) * CLOCK_NS / 20, unit="ns")
        dut.rst_n.value = 0
        dut.window_hash_valid.value = 0
        for _ in range(random.randrange(1, 4)):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.hash_bloom_valid.value), \
                f"round {round_index}: output valid during reset"
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1

        for cycle in range(IDLE_CYCLES):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert not int(dut.hash_bloom_valid.value), \
                f"round {round_index}: output valid {cycle + 1} cycles after reset"
            await FallingEdge(dut.clk)
            dut.window_hash_beat.value = random.getrandbits(beat_width)
            dut.window_hash_window_valid.value = random.getrandbits(mask_width)
