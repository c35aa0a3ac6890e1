# ============================================================================
# test_cache_parity.py : record cache parity checks, retries and scrub
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import cache_bench
from cache_bench import DATA_BITS, HIT_LATENCY, OP_INVALIDATE, OP_NONE, PARITY_WORD_BITS
from test_cache import (drain, finish, hold_fills, in_flight, lane_outcome, parked, reads_of,
                        release_fills, result, setup, wait_answers)

RECORD_MASK = (1 << cache_bench.RECORD_BITS) - 1
RETRY_CYCLES = 4


def records():
    return cache_bench.CACHE_SETS * cache_bench.CACHE_WAYS


async def fetch(bench, *keys_of):
    """Look up records once each so that they are installed."""
    keys = []
    for record in keys_of:
        keys += bench.lookup([record])
    await wait_answers(bench, keys)


async def invalidations_done(bench):
    while bench.invalidate_busy or bench.invalidations or bench.invalidate_offer is not None:
        await RisingEdge(bench.dut.clk)


async def quiet(bench, cycles=8):
    """Let the cache settle, then flip bits in the middle of a cycle."""
    await ClockCycles(bench.dut.clk, cycles)
    await FallingEdge(bench.dut.clk)


def only_event(bench, array, kind, location):
    assert len(bench.parity_events) == 1, f"events {bench.parity_events}"
    event = bench.parity_events[0]
    assert (event["array"], event["kind"], event["location"]) == (array, kind, location), \
        f"event {event}, expected {array} {kind} {location:#x}"


def last_event(bench, array, kind, location):
    assert bench.parity_events, "no parity event"
    event = bench.parity_events[-1]
    assert (event["array"], event["kind"], event["location"]) == (array, kind, location), \
        f"event {event}, expected {array} {kind} {location:#x}"


def s1_record(cache):
    return int(cache.s1_lookup_q.value) & RECORD_MASK


# ----------------------------------------------------------------------------
# Tag parity on use
# ----------------------------------------------------------------------------

@cocotb.test()
async def tag_parity_on_lookup(dut):
    """A lookup whose way fails tag parity misses, clears the way and refetches."""
    bench = await setup(dut, 21)
    bench.scrub(False)
    record = 600
    set_index = bench.set_of(record)
    for number, (field, bit) in enumerate((("tag", 0), ("tag", 3), ("valid", 0), ("parity", 0))):
        await fetch(bench, record)
        way = bench.way_of(record)
        assert way is not None, "record not installed"
        await quiet(bench)
        bench.flip_tag(set_index, way, field, bit)
        key = bench.lookup([record])
        await wait_answers(bench, key)
        answer = result(bench, key[0])
        assert answer["latency"] > HIT_LATENCY, f"{field}: failing way hit"
        assert answer["error"] == 0 and answer["version"] == 0
        assert bench.counts["tag_parity"] == number + 1
        last_event(bench, "cache_tag", "on_use", bench.location(set_index, way))
        assert bench.entry_even(set_index, way)
    assert len(reads_of(bench, record)) == 5
    assert bench.counts["corrected"] == 4 and bench.counts["hard"] == 0
    hit = bench.lookup([record])
    await wait_answers(bench, hit)
    assert result(bench, hit[0])["latency"] == HIT_LATENCY
    await drain(bench)
    finish(bench)


@cocotb.test()
async def tag_parity_other_way(dut):
    """A failing way beside the hit way is cleared while the lookup still hits."""
    bench = await setup(dut, 22)
    bench.scrub(False)
    record = 700
    set_index = bench.set_of(record)
    await fetch(bench, record)
    way = bench.way_of(record)
    other = (way + 1) % cache_bench.CACHE_WAYS
    assert not bench.tag_entry(set_index, other)[1], "other way in use"
    await quiet(bench)
    bench.flip_tag(set_index, other, "valid")
    key = bench.lookup([record])
    await wait_answers(bench, key)
    assert result(bench, key[0])["latency"] == HIT_LATENCY
    await ClockCycles(dut.clk, 2)
    assert bench.tag_entry(set_index, other)[1] == 0, "failing way left valid"
    assert bench.entry_even(set_index, other)
    assert bench.counts["tag_parity"] == 1
    only_event(bench, "cache_tag", "on_use", bench.location(set_index, other))
    await drain(bench)
    finish(bench)


@cocotb.test()
async def tag_parity_both_lanes(dut):
    """Every lane that finds a failing entry counts, and one event is logged
    a cycle."""
    bench = await setup(dut, 23)
    bench.scrub(False)
    first, second = bench.record_in(40 % cache_bench.CACHE_SETS, 2), \
        bench.record_in(40 % cache_bench.CACHE_SETS, 3, 1)
    third, fourth = bench.record_in(41 % cache_bench.CACHE_SETS, 2), \
        bench.record_in(42 % cache_bench.CACHE_SETS, 2, 1)
    await fetch(bench, first, second, third, fourth)
    set_index = bench.set_of(first)
    free = [w for w in range(cache_bench.CACHE_WAYS) if not bench.tag_entry(set_index, w)[1]]
    await quiet(bench)
    bench.flip_tag(set_index, free[0], "valid")
    pair = bench.lookup([first, second])
    await wait_answers(bench, pair)
    assert all(result(bench, k)["latency"] == HIT_LATENCY for k in pair)
    assert bench.counts["tag_parity"] == 2, "a lane's failure not counted"
    only_event(bench, "cache_tag", "on_use", bench.location(set_index, free[0]))
    assert bench.counts["corrected"] == 1

    # Two sets, one failing entry each, in one cycle: lane 0 is logged
    third_way, fourth_way = bench.way_of(third), bench.way_of(fourth)
    await quiet(bench)
    bench.flip_tag(bench.set_of(third), third_way, "tag", 1)
    bench.flip_tag(bench.set_of(fourth), fourth_way, "tag", 1)
    pair = bench.lookup([third, fourth])
    await wait_answers(bench, pair)
    assert all(result(bench, k)["latency"] > HIT_LATENCY for k in pair)
    assert bench.counts["tag_parity"] == 4, "a failure of one cycle lost"
    assert len(bench.parity_events) == 2, "more than one event in a cycle"
    last_event(bench, "cache_tag", "on_use", bench.location(bench.set_of(third), third_way))
    await drain(bench)
    finish(bench)


@cocotb.test()
async def tag_parity_replay_and_invalidation(dut):
    """Replays and invalidations check the tags of their set too."""
    bench = await setup(dut, 24)
    bench.scrub(False)
    bench.dram.latency = (200, 200)
    record = 900
    set_index = bench.set_of(record)
    key = bench.lookup([record])
    await ClockCycles(dut.clk, 40)
    await FallingEdge(dut.clk)
    bench.flip_tag(set_index, 2, "valid")
    await wait_answers(bench, key)
    assert bench.counts["tag_parity"] == 1, "replay did not check the set"
    only_event(bench, "cache_tag", "on_use", bench.location(set_index, 2))
    way = bench.way_of(record)
    assert way is not None, "record not installed"

    other = next(w for w in range(cache_bench.CACHE_WAYS)
                 if w != way and not bench.tag_entry(set_index, w)[1])
    await quiet(bench)
    bench.flip_tag(set_index, other, "valid")
    bench.update(record)
    await invalidations_done(bench)
    assert bench.counts["tag_parity"] == 2, "invalidation did not check the set"
    assert bench.way_of(record) is None
    after = bench.lookup([record])
    await wait_answers(bench, after)
    assert result(bench, after[0])["version"] == 1
    await drain(bench)
    finish(bench)


# ----------------------------------------------------------------------------
# Data parity on use
# ----------------------------------------------------------------------------

@cocotb.test()
async def data_parity_retry(dut):
    """A hit that fails data parity is dropped, the line invalidated, and the
    lookup answered from a new fill."""
    bench = await setup(dut, 25)
    bench.scrub(False)
    record, spare, other = 1200, 1201, 1202
    await fetch(bench, record, spare, other)
    set_index, way = bench.set_of(record), bench.way_of(record)

    # Lane 0 reads copy 0, so a flip in copy 1 goes unseen
    await quiet(bench)
    bench.flip_data(set_index, way, 100, copies=(1,))
    key = bench.lookup([record])
    await wait_answers(bench, key)
    assert result(bench, key[0])["latency"] == HIT_LATENCY
    assert bench.counts["data_parity"] == 0
    bench.flip_data(set_index, way, 100, copies=(1,))

    await quiet(bench)
    bench.flip_data(set_index, way, 200, copies=(0,))
    key = bench.lookup([record])
    await wait_answers(bench, key)
    answer = result(bench, key[0])
    assert answer["latency"] > HIT_LATENCY and answer["error"] == 0 and answer["version"] == 0
    assert len(reads_of(bench, record)) == 2, "retry did not refetch"
    assert bench.counts["data_parity"] == 1 and bench.counts["corrected"] == 1
    only_event(bench, "cache_data", "on_use", bench.location(set_index, way, 200 // 64))

    # Lane 1, parity column of word 5
    spare_set, spare_way = bench.set_of(spare), bench.way_of(spare)
    await quiet(bench)
    bench.flip_data(spare_set, spare_way, DATA_BITS + 5, copies=(1,))
    pair = bench.lookup([other, spare])
    await wait_answers(bench, pair)
    assert result(bench, pair[0])["latency"] == HIT_LATENCY
    late = result(bench, pair[1])
    assert late["latency"] > HIT_LATENCY and late["error"] == 0 and late["version"] == 0
    last_event(bench, "cache_data", "on_use", bench.location(spare_set, spare_way, 5))
    assert bench.counts["data_parity"] == 2

    hit = bench.lookup([record, spare])
    await wait_answers(bench, hit)
    assert all(result(bench, k)["latency"] == HIT_LATENCY for k in hit)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def data_parity_burst(dut):
    """Back-to-back lookups of a failing line each fail once and are each
    answered once from the refetch."""
    bench = await setup(dut, 26)
    bench.scrub(False)
    record, other = 1300, 1301
    await fetch(bench, record, other)
    set_index, way = bench.set_of(record), bench.way_of(record)
    other_set, other_way = bench.set_of(other), bench.way_of(other)
    await quiet(bench)
    bench.flip_data(set_index, way, 7)
    bench.flip_data(other_set, other_way, DATA_BITS - 1)
    keys = bench.lookup([record, record]) + bench.lookup([record]) + bench.lookup([other, record])
    await wait_answers(bench, keys)
    for key in keys:
        answer = result(bench, key)
        assert answer["error"] == 0 and answer["version"] == 0, f"{key}: {answer}"
        assert answer["latency"] > HIT_LATENCY, f"{key} answered from the failing line"
    assert bench.counts["data_parity"] >= 3, "failures not counted"
    assert bench.counts["data_parity"] <= 5
    assert bench.counts["hard"] == 0
    await drain(bench)
    finish(bench)


@cocotb.test()
async def data_parity_retry_latency(dut):
    """A failing hit is answered four cycles after a plain miss would be:
    the check, the queue, the invalidation and the retry each take a cycle."""
    bench = await setup(dut, 35)
    bench.scrub(False)
    bench.arready_rate = 1.0
    bench.dram.latency = (200, 200)
    miss = bench.lookup([1450])
    await wait_answers(bench, miss)
    await fetch(bench, 1451)
    await quiet(bench)
    bench.flip_data(bench.set_of(1451), bench.way_of(1451), 9)
    retried = bench.lookup([1451])
    await wait_answers(bench, retried)
    plain = result(bench, miss[0])["latency"]
    late = result(bench, retried[0])["latency"]
    dut._log.info("plain miss %d cycles, retried hit %d cycles", plain, late)
    assert late == plain + RETRY_CYCLES, f"retry {late} cycles against a miss of {plain}"
    await drain(bench)
    finish(bench)


async def restore_after_invalidation(bench, record, set_index, way, parity):
    """Make the line valid again right after its parity invalidation, so that
    the retry hits the failing data once more."""
    cache = bench.dut.u_cache
    while True:
        await RisingEdge(bench.dut.clk)
        await ReadOnly()
        if int(cache.s1_op_q.value) == OP_INVALIDATE and not int(cache.s1_command_q.value) \
                and s1_record(cache) == record:
            break
    await RisingEdge(bench.dut.clk)
    await FallingEdge(bench.dut.clk)
    bench.write_tag_entry(set_index, way, valid=1, parity=parity)


@cocotb.test()
async def data_parity_twice(dut):
    """A retried lookup that hits the failing data again gets the error flag."""
    bench = await setup(dut, 27)
    bench.scrub(False)
    record = 1400
    await fetch(bench, record)
    set_index, way = bench.set_of(record), bench.way_of(record)
    parity = bench.tag_entry(set_index, way)[2]
    await quiet(bench)
    bench.flip_data(set_index, way, 64 * 11 + 3)
    cocotb.start_soon(restore_after_invalidation(bench, record, set_index, way, parity))
    key = bench.lookup([record])
    bench.parity_error_keys.add(key[0])
    await wait_answers(bench, key)
    answer = result(bench, key[0])
    assert answer["error"] == 1, "second failure not flagged"
    assert bench.counts["parity_flagged"] == 1
    assert bench.counts["data_parity"] == 2 and bench.counts["hard"] == 1
    last_event(bench, "cache_data", "hard", bench.location(set_index, way, 11))
    assert [e["kind"] for e in bench.parity_events] == ["on_use", "hard"]
    assert len(reads_of(bench, record)) == 1, "retry reached DRAM"

    # The failing line is invalidated again, so the next lookup refetches
    await ClockCycles(dut.clk, 8)
    assert bench.way_of(record) is None, "failing line left valid"
    again = bench.lookup([record])
    await wait_answers(bench, again)
    answer = result(bench, again[0])
    assert answer["error"] == 0 and answer["latency"] > HIT_LATENCY and answer["version"] == 0
    await drain(bench)
    assert not bench.errors, "\n".join(bench.errors[:20])
    assert bench.counts["hits"] + bench.counts["misses"] == len(bench.responses)


@cocotb.test()
async def data_parity_full_fill_table(dut):
    """Retries wait for free fill and waiting entries instead of overflowing them."""
    bench = await setup(dut, 28)
    bench.scrub(False)
    fills = cache_bench.FILLS
    bad = [1500, 1501, 1502, 1503]
    await fetch(bench, *bad)
    bench.dram.latency = (300, 300)
    await quiet(bench)
    for record in bad:
        bench.flip_data(bench.set_of(record), bench.way_of(record), 500)
    # Records 1700 and 1701 take the last entry of each channel, or the last
    # two of the one channel
    channels = cache_bench.CHANNELS
    slow = []
    for index in range(channels * (fills - 1) if channels > 1 else fills - 2):
        slow += bench.lookup([1600 + index])
    keys = bench.lookup(bad[:2]) + bench.lookup([1700, 1701]) + bench.lookup(bad[2:])
    def tables_full():
        flight = int(dut.u_cache.fills_in_flight.value)
        return all((flight >> (c * fills.bit_length())) & ((1 << fills.bit_length()) - 1)
                   == fills for c in range(channels))

    for _ in range(250):
        await RisingEdge(dut.clk)
        if tables_full():
            break
    await ClockCycles(dut.clk, 20)
    assert tables_full(), f"fill tables not full: {int(dut.u_cache.fills_in_flight.value):#x}"
    assert int(dut.u_cache.repair_count.value) > 0, "no retry waiting"
    await wait_answers(bench, slow + keys, limit=4000)
    for key in keys:
        answer = result(bench, key)
        assert answer["error"] == 0 and answer["version"] == 0
    assert bench.counts["data_parity"] == 4
    await drain(bench)
    finish(bench)


@cocotb.test()
async def retry_after_joined_return(dut):
    """A lookup around a fill's return joins that fill or hits its line, so
    no second fill opens. A failing hit on the line is then retried from a
    fill issued after the failing hit."""
    bench = await setup(dut, 36, cycles=200000)
    bench.scrub(False)
    bench.arready_rate = 1.0
    bench.dram.latency = (120, 120)
    return_delay = 120 + 4
    next_record = iter(range(5000, 6000, 3))
    for offset in range(-6, 10):
        record = next(next_record)
        first = bench.lookup([record])
        while not reads_of(bench, record):
            await RisingEdge(dut.clk)
        second = []
        bench.timed[reads_of(bench, record)[0]["cycle"] + return_delay + offset].append(
            lambda r=record: second.extend(bench.lookup([r])))
        await wait_answers(bench, first)
        await ClockCycles(dut.clk, 8)
        await wait_answers(bench, first + second)
        assert len(reads_of(bench, record)) == 1, f"offset {offset}: second fill opened"
        assert result(bench, second[0])["version"] == 0

        while bench.way_of(record) is None:
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        bench.flip_data(bench.set_of(record), bench.way_of(record), 64 * 3 + 1)
        failures = bench.counts["data_parity"]
        sent = bench.cycle + 1
        failing = bench.lookup([record])
        await wait_answers(bench, failing)
        answer = result(bench, failing[0])
        reads = reads_of(bench, record)
        assert answer["error"] == 0 and answer["version"] == 0, f"offset {offset}: {answer}"
        assert bench.counts["data_parity"] == failures + 1, f"offset {offset}: failures"
        assert len(reads) == 2 and reads[-1]["cycle"] > sent, \
            f"offset {offset}: retry not served by a fill issued after the failing hit"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def second_failure_across_retry_fill(dut):
    """Two hits fail on one word of a way with a stuck bit. The first retry
    takes the channel's last fill entry, and the second invalidation passes
    while that fill is out, so the fill must not install and the second
    retry is answered from a fill of its own."""
    bench = await setup(dut, 40)
    bench.scrub(False)
    bench.arready_rate = 1.0
    cache = dut.u_cache
    fills = cache_bench.FILLS
    set_index = 2 % cache_bench.CACHE_SETS
    record = bench.record_in(set_index, 1, cache_bench.CHANNELS - 1)
    channel = cache_bench.channel_of(record)
    await fetch(bench, record)
    way = bench.way_of(record)
    held, held_keys = await hold_fills(bench, channel, fills - 1, 2000)
    invalidations = []

    def watch():
        if int(cache.s1_op_q.value) == OP_INVALIDATE and not int(cache.s1_command_q.value) \
                and s1_record(cache) == record:
            invalidations.append((bench.cycle, in_flight(bench, channel)))

    bench.monitors.append(watch)
    bench.dram.latency = (60, 60)
    bit = 64 * 4 + 9
    value = 1 - ((int(bench.data_word(set_index, way, 0).value) >> bit) & 1)
    await quiet(bench)
    fault = cocotb.start_soon(stuck_bit(bench, set_index, way, bit, value))
    failing = bench.lookup([record]) + bench.lookup([record])
    await wait_answers(bench, failing)
    for key in failing:
        answer = result(bench, key)
        assert answer["error"] == 0 and answer["version"] == 0, f"{key}: {answer}"
        assert answer["latency"] > HIT_LATENCY
    assert len(invalidations) == 2, f"parity invalidations {invalidations}"
    assert invalidations[1][1] == fills, \
        f"no retry fill out at the second invalidation: {invalidations}"
    reads = reads_of(bench, record)
    assert len(reads) == 3, f"{len(reads)} reads, so a retry was not served by a fill of its own"
    assert reads[2]["cycle"] > invalidations[1][0]
    assert bench.counts["data_parity"] == 2 and bench.counts["hard"] == 0
    assert bench.counts["retired"] == 0
    fault.cancel()
    await release_fills(bench, held, held_keys)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def retry_with_wait_list_full(dut):
    """A hit fails while every fill entry of its channel is in use, and the
    channel's wait list fills up behind it. The retry waits for a fill entry
    and never parks, and every lookup is answered once."""
    bench = await setup(dut, 41)
    bench.scrub(False)
    bench.arready_rate = 1.0
    cache = dut.u_cache
    waits = cache_bench.CHANNEL_WAITS
    record = bench.channel_records(cache_bench.CHANNELS - 1, 1, 2100)[0]
    channel = cache_bench.channel_of(record)
    await fetch(bench, record)
    set_index, way = bench.set_of(record), bench.way_of(record)
    held, held_keys = await hold_fills(bench, channel, cache_bench.FILLS, 2200)
    retries = []

    def watch():
        if int(cache.s1_retry_q.value):
            retries.append((parked(bench, channel), lane_outcome(cache, 0)))

    bench.monitors.append(watch)
    cold = bench.channel_records(channel, waits, 2400)
    keys = []
    for other in cold[:waits - 2]:
        keys += bench.lookup([other])
    for _ in range(20 * waits):
        if parked(bench, channel) == waits - 2:
            break
        await RisingEdge(dut.clk)
    assert parked(bench, channel) == waits - 2, "lookups did not park"
    await quiet(bench)
    bench.flip_data(set_index, way, 64 * 2 + 3, copies=(0,))
    failing = bench.lookup([record, cold[waits - 2]])
    keys += failing + bench.lookup([cold[waits - 1]])
    await ClockCycles(dut.clk, 30)
    assert parked(bench, channel) == waits, f"wait list holds {parked(bench, channel)}"
    assert int(cache.repair_count.value) > 0, "no retry waiting"
    assert not retries, f"retry entered with no fill entry free: {retries}"
    bench.dram.hold_records.discard(held[0])
    for _ in range(2000):
        if retries:
            break
        await RisingEdge(dut.clk)
    assert retries == [(waits, "alloc")], f"retries {retries}"
    await release_fills(bench, held, held_keys)
    await wait_answers(bench, keys, limit=4000)
    answer = result(bench, failing[0])
    assert answer["error"] == 0 and answer["version"] == 0 and answer["latency"] > HIT_LATENCY
    for key in keys:
        answer = result(bench, key)
        assert answer["error"] == 0 and answer["version"] == 0, f"{key}: {answer}"
    assert bench.counts["data_parity"] == 1
    await drain(bench)
    finish(bench)


# ----------------------------------------------------------------------------
# Retired ways
# ----------------------------------------------------------------------------

async def stuck_bit(bench, set_index, way, bit, value):
    """Hold one data bit of a line at a value in both copies, as a hard fault
    would, so that every install into the way fails its checks."""
    while True:
        await FallingEdge(bench.dut.clk)
        for copy in (0, 1):
            handle = bench.data_word(set_index, way, copy)
            word = int(handle.value)
            if (word >> bit) & 1 != value:
                handle.value = word ^ (1 << bit)


@cocotb.test()
async def retire_stuck_way(dut):
    """A way with a stuck data bit fails, is refilled with the same record,
    fails again and is retired: CACHE_RETIRED counts it, the log shows a
    hard data error, and later lookups are exact without using the way."""
    bench = await setup(dut, 37)
    bench.scrub(False)
    set_index = 1 % cache_bench.CACHE_SETS
    records = [bench.record_in(set_index, k + 1, k % 2) for k in range(cache_bench.CACHE_WAYS)]
    await fetch(bench, *records)
    target = records[0]
    way = bench.way_of(target)
    assert way is not None and all(bench.way_of(r) is not None for r in records)
    bit = 64 * 2 + 5
    value = 1 - (int(bench.data_word(set_index, way, 0).value) >> bit & 1)
    await quiet(bench)
    fault = cocotb.start_soon(stuck_bit(bench, set_index, way, bit, value))

    # The first failure makes the way suspect, and the retry refills it
    first = bench.lookup([target])
    await wait_answers(bench, first)
    answer = result(bench, first[0])
    assert answer["latency"] > HIT_LATENCY and answer["error"] == 0 and answer["version"] == 0
    await ClockCycles(dut.clk, 4)
    assert bench.way_of(target) == way, "refill went to another way"
    assert bench.counts["retired"] == 0 and bench.counts["hard"] == 0

    # The refilled data fails too, which retires the way
    second = bench.lookup([target])
    await wait_answers(bench, second)
    answer = result(bench, second[0])
    assert answer["latency"] > HIT_LATENCY and answer["error"] == 0 and answer["version"] == 0
    await ClockCycles(dut.clk, 4)
    assert bench.counts["retired"] == 1, f"{bench.counts['retired']} ways retired"
    assert bench.retired_register == (1 << 16) | (set_index << 2 | way), \
        f"CACHE_RETIRED {bench.retired_register:#x}"
    assert bench.counts["hard"] == 1 and bench.counts["data_parity"] == 2
    assert [e["kind"] for e in bench.parity_events] == ["on_use", "hard"]
    last_event(bench, "cache_data", "hard", bench.location(set_index, way, bit // 64))
    assert bench.way_of(target) not in (None, way), "record not moved off the retired way"

    # Later lookups of every record of the set are exact and never use the way
    for _ in range(3):
        keys = []
        for record in records:
            keys += bench.lookup([record])
        await wait_answers(bench, keys)
        for key in keys:
            answer = result(bench, key)
            assert answer["error"] == 0 and answer["version"] == 0, f"{key}: {answer}"
        assert all(bench.way_of(r) != way for r in records)
    await fetch(bench, target)
    hit = bench.lookup([target, target])
    await wait_answers(bench, hit)
    assert all(result(bench, k)["latency"] == HIT_LATENCY for k in hit)
    assert bench.counts["retired"] == 1 and bench.counts["data_parity"] == 2
    fault.cancel()
    await drain(bench)
    finish(bench)


# ----------------------------------------------------------------------------
# Scrub
# ----------------------------------------------------------------------------

@cocotb.test()
async def scrub_tag_failure(dut):
    """The scrub clears a way whose tag entry fails, valid or not."""
    bench = await setup(dut, 29)
    bench.scrub(False)
    record = 1800
    await fetch(bench, record)
    set_index, way = bench.set_of(record), bench.way_of(record)
    free = next(w for w in range(cache_bench.CACHE_WAYS) if not bench.tag_entry(set_index, w)[1])
    await quiet(bench)
    bench.flip_tag(set_index, way, "tag", 2)
    bench.scrub(True)
    await ClockCycles(dut.clk, 2 * records() + 8)
    assert bench.counts["tag_parity"] == 1
    only_event(bench, "cache_tag", "by_scrub", bench.location(set_index, way))
    assert bench.tag_entry(set_index, way)[1] == 0 and bench.entry_even(set_index, way)

    await FallingEdge(dut.clk)
    bench.flip_tag(set_index, free, "valid")
    await ClockCycles(dut.clk, 2 * records() + 8)
    assert bench.counts["tag_parity"] == 2
    last_event(bench, "cache_tag", "by_scrub", bench.location(set_index, free))
    assert bench.tag_entry(set_index, free)[1] == 0 and bench.entry_even(set_index, free)
    assert bench.counts["corrected"] == 2

    key = bench.lookup([record])
    await wait_answers(bench, key)
    answer = result(bench, key[0])
    assert answer["latency"] > HIT_LATENCY and answer["version"] == 0
    await drain(bench)
    finish(bench)


@cocotb.test()
async def scrub_data_failure(dut):
    """The scrub checks both copies and invalidates a failing line by record."""
    bench = await setup(dut, 30)
    bench.scrub(False)
    first, second = 1900, 1901
    await fetch(bench, first, second)
    first_set, first_way = bench.set_of(first), bench.way_of(first)
    second_set, second_way = bench.set_of(second), bench.way_of(second)
    await quiet(bench)
    bench.flip_data(first_set, first_way, 300, copies=(1,))
    bench.scrub(True)
    await ClockCycles(dut.clk, 2 * records() + 8)
    assert bench.counts["data_parity"] == 1
    only_event(bench, "cache_data", "by_scrub", bench.location(first_set, first_way, 300 // 64))
    assert bench.way_of(first) is None, "failing line left valid"
    assert bench.counts["invalidations"] == 0, "done pulse for a parity invalidation"

    # Both copies failing count once for the line
    await FallingEdge(dut.clk)
    bench.flip_data(second_set, second_way, 640)
    await ClockCycles(dut.clk, 2 * records() + 8)
    assert bench.counts["data_parity"] == 2
    last_event(bench, "cache_data", "by_scrub", bench.location(second_set, second_way, 10))
    assert bench.way_of(second) is None

    keys = bench.lookup([first, second])
    await wait_answers(bench, keys)
    for key in keys:
        answer = result(bench, key)
        assert answer["latency"] > HIT_LATENCY and answer["version"] == 0
    await drain(bench)
    finish(bench)


@cocotb.test()
async def scrub_passes(dut):
    """An idle cache passes one line a cycle, valid or not, and a disabled
    scrub stands still."""
    bench = await setup(dut, 31)
    bench.scrub(False)
    await fetch(bench, 2000, 2001, 2002)
    await ClockCycles(dut.clk, 3 * records())
    assert bench.counts["scrubs"] == 0, "disabled scrub made a pass"
    pointer = int(dut.u_cache.u_scrub.pointer_q.value)
    bench.scrub(True)
    await ClockCycles(dut.clk, 10 * records())
    bench.scrub(False)
    passes = bench.counts["scrubs"]
    assert 9 <= passes <= 11, f"{passes} passes in ten pass times"
    spans = {b - a for a, b in zip(bench.pass_cycles, bench.pass_cycles[1:])}
    assert spans == {records()}, f"passes {sorted(spans)} cycles apart"
    moved = (int(dut.u_cache.u_scrub.pointer_q.value) - pointer) % records()
    assert min(moved, records() - moved) <= 2, f"pointer {moved} lines off after ten passes"
    assert bench.counts["tag_parity"] == 0 and bench.counts["data_parity"] == 0
    await drain(bench)
    finish(bench)


@cocotb.test()
async def scrub_lookup_visits(dut):
    """Lookups on both lanes every cycle leave the scrub no read cycle, and
    lookups that hit the pointer's line still move it on."""
    bench = await setup(dut, 32, cycles=120000)
    bench.scrub(False)
    sets = cache_bench.CACHE_SETS
    warm = [3000 + index for index in range(min(sets, 32))]
    await fetch(bench, *warm)
    await quiet(bench)
    bench.scrub(True)

    async def stream(pairs):
        before = bench.counts["scrubs"]
        keys = []
        for index in range(pairs):
            keys += bench.lookup([warm[(2 * index) % len(warm)],
                                  warm[(2 * index + 1) % len(warm)]])
        accepted = []
        while bench.lookups or bench.offer is not None:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.lookup_valid.value) and int(dut.lookup_ready.value):
                accepted.append(bench.cycle)
        passes = bench.counts["scrubs"] - before
        await wait_answers(bench, keys)
        assert all(result(bench, k)["latency"] == HIT_LATENCY for k in keys)
        return accepted, passes

    # A pass skips every invalid line and waits at most half the warm list
    # at each valid one
    pairs = 3 * (records() + len(warm) * len(warm) // 2)
    accepted, passes = await stream(pairs)
    span = accepted[-1] - accepted[0] + 1
    assert span == pairs, f"{pairs} candidates took {span} cycles"
    assert passes >= 2, f"{passes} passes with every line looked up"

    # A valid line that no lookup hits holds the pointer while lookups run
    lonely = 3000 + sets * 3
    await fetch(bench, lonely)
    await quiet(bench)
    accepted, passes = await stream(pairs)
    assert accepted[-1] - accepted[0] + 1 == pairs
    assert passes <= 1, f"{passes} passes past a line never read"
    await ClockCycles(dut.clk, 2 * records() + 8)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def scrub_meets_command_invalidation(dut):
    """A scrub invalidation and an update's invalidation of one record, a few
    cycles apart in either order, both leave the line invalid."""
    bench = await setup(dut, 33, cycles=120000)
    bench.scrub(False)
    cache = dut.u_cache
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(cache.s1_op_q.value) == OP_INVALIDATE:
                seen.append((bench.cycle, int(cache.s1_command_q.value), s1_record(cache)))

    cocotb.start_soon(watch())
    for offset in range(-5, 6):
        record = 4000 + 7 * (offset + 5)
        await fetch(bench, record)
        await invalidations_done(bench)
        set_index, way = bench.set_of(record), bench.way_of(record)
        line = set_index * cache_bench.CACHE_WAYS + way
        await quiet(bench)

        # The pointer passes one line a cycle while the cache is idle. The
        # scrub reads the line, checks it a cycle later, and its invalidation
        # reaches the tag stage two cycles after that.
        distance = 8
        bench.scrub(True)
        while (line - int(cache.u_scrub.pointer_q.value)) % records() != distance:
            await FallingEdge(dut.clk)
        bench.flip_data(set_index, way, 64)
        bench.timed[bench.cycle + distance + 3 + offset].append(lambda r=record: bench.update(r))
        await ClockCycles(dut.clk, distance + 12 + max(offset, 0))
        await invalidations_done(bench)
        bench.scrub(False)
        assert bench.way_of(record) is None, f"offset {offset}: line left valid"
        after = bench.lookup([record])
        await wait_answers(bench, after)
        assert result(bench, after[0])["version"] == 1, f"offset {offset}: old line served"
    adjacent = [(a, b) for a, b in zip(seen, seen[1:])
                if b[0] == a[0] + 1 and a[2] == b[2] and a[1] != b[1]]
    orders = {first[1] for first, _ in adjacent}
    assert orders == {0, 1}, f"consecutive invalidations of one record, first command: {orders}"
    assert bench.counts["invalidations"] == 11
    await drain(bench)
    finish(bench)


# ----------------------------------------------------------------------------
# Random traffic with bit flips
# ----------------------------------------------------------------------------

@cocotb.test()
async def random_parity(dut):
    """Random traffic and updates with single bit flips in valid lines: every
    lookup is answered once with correct data."""
    bench = await setup(dut, 34, cycles=150000)
    random = bench.rnd
    cache = dut.u_cache
    sets = cache_bench.CACHE_SETS
    pool = [bench.record_in(set_index, k + 1, k % 2) for set_index in (0, 1, 2, 3)
            for k in range(6)]
    pending = {}
    flips = []

    def reported(line, since):
        return any(e["location"] >> 4 == (line[0] << 2 | line[1])
                   for e in bench.parity_events[since:])

    # A tag entry is flipped only when no write reached it at the last edge,
    # because the checker reads every written entry a cycle later.
    async def flipper():
        spacing = max(60, records() // 2)
        while True:
            await ClockCycles(dut.clk, random.randint(spacing // 2, spacing))
            await ReadOnly()
            idle = int(cache.s1_op_q.value) == OP_NONE and not int(cache.scrub_tag_bad.value)
            await RisingEdge(dut.clk)
            await FallingEdge(dut.clk)
            for line in list(pending):
                if not bench.tag_entry(*line)[1] or reported(line, pending[line]):
                    del pending[line]
            lines = [(s, w) for s in (bench.set_of(r) for r in pool[:4])
                     for w in range(cache_bench.CACHE_WAYS)
                     if bench.tag_entry(s, w)[1] and (s, w) not in pending]
            if not lines:
                continue
            line = random.choice(lines)
            if idle and random.random() < 0.3:
                field = random.choice(("tag", "valid", "parity"))
                bench.flip_tag(*line, field, random.randrange(2))
            else:
                bench.flip_data(*line, random.randrange(DATA_BITS + DATA_BITS // PARITY_WORD_BITS),
                                copies=random.choice(((0,), (1,), (0, 1))))
            pending[line] = len(bench.parity_events)
            flips.append(line)

    task = cocotb.start_soon(flipper())
    for _ in range(1500):
        choice = random.random()
        if choice < 0.02:
            bench.update(random.choice(pool))
        elif choice < 0.03:
            bench.scrub(random.random() < 0.8)
        elif choice < 0.45:
            bench.lookup(random.sample(pool, 2))
        else:
            bench.lookup([random.choice(pool)])
        await ClockCycles(dut.clk, random.choice((0, 0, 1, 2, 5)) + 1)
        while len(bench.lookups) > 4:
            await RisingEdge(dut.clk)
    task.cancel()
    bench.scrub(True)
    await drain(bench, limit=8000)
    finish(bench)
    found = bench.counts["tag_parity"] + bench.counts["data_parity"]
    dut._log.info("random parity: %d answers, %d flips, %d found, %d events, %d passes, "
                  "%d ways retired", len(bench.responses), len(flips), found,
                  len(bench.parity_events), bench.counts["scrubs"], bench.counts["retired"])
    assert flips and found > 0
    # A way whose refilled data fails before any check passes is retired, so
    # every hard failure here is a retirement
    hard_events = sum(1 for e in bench.parity_events if e["kind"] == "hard")
    assert bench.counts["hard"] == hard_events == bench.counts["retired"]
    assert bench.retired_register >> 16 == bench.counts["retired"]
