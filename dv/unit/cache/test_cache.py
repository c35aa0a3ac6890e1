# ============================================================================
# test_cache.py : record cache and AXI read port against a DRAM model
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import cache_bench
from cache_bench import HIT_LATENCY, CacheBench
from dmsn_tb import reset, rng, start_clock, watchdog

INIT_LIMIT = 6000


async def setup(dut, seed_offset=0, cycles=60000):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, cycles))
    bench = CacheBench(dut, rng(seed_offset))
    bench.init_inputs()
    await reset(dut)
    waited = 0
    while not int(dut.init_done.value):
        assert not int(dut.lookup_ready.value), "lookup ready before init done"
        assert not int(dut.invalidate_ready.value), "invalidate ready before init done"
        await RisingEdge(dut.clk)
        waited += 1
        assert waited < INIT_LIMIT, "init sweep did not finish"
    cocotb.start_soon(bench.run())
    return bench


async def drain(bench, limit=4000):
    for _ in range(limit):
        if bench.idle():
            break
        await RisingEdge(bench.dut.clk)
    await ClockCycles(bench.dut.clk, 8)
    if not bench.idle():
        cache = bench.dut.u_cache
        bench.dut._log.info("outstanding %s, queued %d, bursts %s, cycle %d", bench.outstanding,
                            len(bench.lookups), [(b["id"], b["record"], b["due"]) for b in bench.bursts],
                            bench.cycle)
        for name in ("fills_valid", "fills_in_flight", "parked_count", "wait_valid", "walking",
                     "wait_free", "completion_count", "request_count"):
            bench.dut._log.info("%s = %s", name, getattr(cache, name).value)
    assert bench.idle(), f"not drained: {len(bench.outstanding)} lookups outstanding"


def finish(bench):
    assert not bench.errors, "\n".join(bench.errors[:20])
    answered = len(bench.responses)
    hits = sum(1 for r in bench.responses if r["latency"] == HIT_LATENCY)
    assert bench.counts["hits"] == hits, f"CACHE_HITS {bench.counts['hits']} against {hits}"
    assert bench.counts["hits"] + bench.counts["misses"] == answered, "hit and miss counts"
    assert bench.counts["reads"] == len(bench.requests), "DRAM_READS"
    reads1 = sum(1 for r in bench.requests if r["channel"] == 1)
    assert bench.counts["reads1"] == reads1, "DRAM1_READS"
    error_beats = 4 * sum(1 for r in bench.requests if r["error"])
    assert bench.counts["errors"] == error_beats, "DRAM_ERRORS"
    assert bench.counts["error_cause"] == error_beats, "DRAM_ERROR cause"


async def wait_answers(bench, keys, limit=2000):
    for _ in range(limit):
        answered = {r["key"] for r in bench.responses}
        if all(k in answered for k in keys):
            return
        await RisingEdge(bench.dut.clk)
    raise AssertionError(f"lookups {keys} not answered")


def result(bench, key):
    found = [r for r in bench.responses if r["key"] == key]
    assert len(found) == 1, f"{key} answered {len(found)} times"
    return found[0]


def reads_of(bench, record):
    return [r for r in bench.requests if r["record"] == record]


@cocotb.test()
async def two_lane_hits(dut):
    """Two records fetched once, then looked up together on both lanes."""
    bench = await setup(dut, 1)
    a, b = 5, 9
    keys = bench.lookup([a]) + bench.lookup([b])
    await wait_answers(bench, keys)
    pair = bench.lookup([a, b])
    await wait_answers(bench, pair)
    first, second = result(bench, pair[0]), result(bench, pair[1])
    assert first["latency"] == HIT_LATENCY and second["latency"] == HIT_LATENCY
    assert first["cycle"] == second["cycle"], "lanes of one candidate apart"
    assert first["lane"] == 0 and second["lane"] == 1
    assert len(reads_of(bench, a)) == 1 and len(reads_of(bench, b)) == 1
    await drain(bench)
    finish(bench)


@cocotb.test()
async def merged_misses(dut):
    """Lookups of one record while its fill is out share that fill."""
    bench = await setup(dut, 2)
    record = 77
    keys = []
    for _ in range(5):
        keys += bench.lookup([record])
    keys += bench.lookup([record, record])
    await wait_answers(bench, keys)
    assert len(reads_of(bench, record)) == 1, "merged misses read DRAM more than once"
    replays = [result(bench, k) for k in keys]
    assert all(r["latency"] > HIT_LATENCY for r in replays)
    assert len({r["cycle"] for r in replays}) == len(replays), "replays share a cycle"
    key = bench.lookup([record])
    await wait_answers(bench, key)
    assert result(bench, key[0])["latency"] == HIT_LATENCY
    await drain(bench)
    finish(bench)


@cocotb.test()
async def error_fill(dut):
    """An error response answers every waiting lookup with error and installs nothing."""
    bench = await setup(dut, 3)
    record = 300
    bench.dram.fail_next[record] = 1
    keys = bench.lookup([record]) + bench.lookup([record]) + bench.lookup([record, 301])
    await wait_answers(bench, keys)
    for key in keys[:3]:
        assert result(bench, key)["error"] == 1, f"{key} not flagged"
    assert result(bench, keys[3])["error"] == 0
    again = bench.lookup([record])
    await wait_answers(bench, again)
    answer = result(bench, again[0])
    assert answer["error"] == 0 and answer["latency"] > HIT_LATENCY, "error fill was installed"
    assert len(reads_of(bench, record)) == 2
    hit = bench.lookup([record])
    await wait_answers(bench, hit)
    assert result(bench, hit[0])["latency"] == HIT_LATENCY
    await drain(bench)
    finish(bench)


@cocotb.test()
async def invalidate_cached_line(dut):
    """An invalidation removes a cached line, so the next lookup reads DRAM again."""
    bench = await setup(dut, 9)
    record = 500
    first = bench.lookup([record])
    await wait_answers(bench, first)
    hit = bench.lookup([record])
    await wait_answers(bench, hit)
    assert result(bench, hit[0])["latency"] == HIT_LATENCY
    bench.update(record)
    while bench.invalidate_busy or bench.invalidations or bench.invalidate_offer is not None:
        await RisingEdge(dut.clk)
    after = bench.lookup([record])
    await wait_answers(bench, after)
    answer = result(bench, after[0])
    assert answer["latency"] > HIT_LATENCY and answer["version"] == 1, "old line still cached"
    assert len(reads_of(bench, record)) == 2
    await drain(bench)
    finish(bench)


@cocotb.test()
async def invalidate_racing_fill(dut):
    """A fill out at an invalidation serves only earlier lookups, a later lookup
    starts its own fill, and the older fill returning last is not installed."""
    bench = await setup(dut, 4)
    record = 1000
    bench.dram.latency = (400, 400)
    early = bench.lookup([record])
    await ClockCycles(dut.clk, 30)
    assert len(reads_of(bench, record)) == 1
    bench.update(record)
    while bench.invalidate_busy or bench.invalidations or bench.invalidate_offer is not None:
        await RisingEdge(dut.clk)
    bench.dram.latency = (100, 100)
    late = bench.lookup([record])
    await wait_answers(bench, early + late)
    first, second = result(bench, early[0]), result(bench, late[0])
    assert len(reads_of(bench, record)) == 2, "later lookup did not start its own fill"
    assert second["cycle"] < first["cycle"], "fills did not return out of order"
    assert first["version"] == 0 and second["version"] == 1
    check = bench.lookup([record])
    await wait_answers(bench, check)
    answer = result(bench, check[0])
    assert answer["latency"] == HIT_LATENCY and answer["version"] == 1, "stale fill installed"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def invalidate_at_fill_return(dut):
    """Invalidation accepted on every cycle around a fill's return: the fill
    must not be installed once it is stale (stale mark read early)."""
    bench = await setup(dut, 5)
    bench.dram.latency = (120, 120)
    for offset in range(-6, 10):
        record = 2000 + offset + 6
        key = bench.lookup([record])
        while not reads_of(bench, record):
            await RisingEdge(dut.clk)
        ar_cycle = reads_of(bench, record)[0]["cycle"]
        # The last beat leaves DRAM at due + 3 and reaches the cache a cycle later
        bench.timed[ar_cycle + 120 + 4 + offset].append(lambda r=record: bench.update(r))
        await wait_answers(bench, key)
        while bench.invalidate_busy or bench.invalidations or bench.invalidate_offer is not None:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 4)
        check = bench.lookup([record])
        await wait_answers(bench, check)
        assert result(bench, check[0])["version"] == 1, f"offset {offset}: old line served"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def lookup_at_fill_return(dut):
    """A lookup accepted on every cycle around a fill's return is answered once,
    and the record ends up in one way only."""
    bench = await setup(dut, 6)
    bench.dram.latency = (120, 120)
    for offset in range(-6, 10):
        record = 3000 + offset + 6
        key = bench.lookup([record])
        while not reads_of(bench, record):
            await RisingEdge(dut.clk)
        ar_cycle = reads_of(bench, record)[0]["cycle"]
        extra = []
        bench.timed[ar_cycle + 120 + 4 + offset].append(
            lambda r=record: extra.extend(bench.lookup([r])))
        await ClockCycles(dut.clk, 140)
        await wait_answers(bench, key + extra)
        assert extra, f"offset {offset}: lookup not issued"
        for _ in range(2):
            hit = bench.lookup([record])
            await wait_answers(bench, hit)
            assert result(bench, hit[0])["latency"] == HIT_LATENCY
        # A second copy of the line in another way would survive the invalidation
        bench.update(record)
        while bench.invalidate_busy or bench.invalidations or bench.invalidate_offer is not None:
            await RisingEdge(dut.clk)
        check = bench.lookup([record])
        await wait_answers(bench, check)
        assert result(bench, check[0])["version"] == 1, f"offset {offset}: copy left in the set"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def fill_table_full(dut):
    """More distinct misses than fill entries hold the tracker back, then all return."""
    bench = await setup(dut, 7)
    keys = []
    for index in range(24):
        keys += bench.lookup([4000 + 2 * index, 4001 + 2 * index])
    await wait_answers(bench, keys, limit=8000)
    assert len(bench.requests) == 48
    await drain(bench)
    finish(bench)


@cocotb.test()
async def random_traffic(dut):
    """Random lookups, updates and error responses over sets that overflow their ways."""
    bench = await setup(dut, 8, cycles=80000)
    random = bench.rnd
    records = [bench.record_in(set_index, k + 2, k % 2) for set_index in (0, 1, 2, 3)
               for k in range(6)]
    for _ in range(1500):
        choice = random.random()
        if choice < 0.03:
            bench.update(random.choice(records))
        elif choice < 0.05:
            bench.dram.fail_next[random.choice(records)] += 1
        elif choice < 0.45:
            bench.lookup(random.sample(records, 2))
        else:
            bench.lookup([random.choice(records)])
        await ClockCycles(dut.clk, random.choice((0, 0, 1, 2, 5)) + 1)
        while len(bench.lookups) > 4:
            await RisingEdge(dut.clk)
    await drain(bench, limit=8000)
    finish(bench)
    hits = sum(1 for r in bench.responses if r["latency"] == HIT_LATENCY)
    dut._log.info("random traffic: %d answers, %d hits, %d DRAM reads, %d invalidations",
                  len(bench.responses), hits, len(bench.requests), bench.counts["invalidations"])
    assert hits > 100 and len(bench.requests) > 50


@cocotb.test()
async def random_interleaved(dut):
    """Random traffic with R beats of different fills interleaved and gaps in rvalid."""
    bench = await setup(dut, 10, cycles=80000)
    both = []
    bench.monitors.append(lambda: both.append(bench.cycle)
                          if int(dut.u_cache.complete.value) == 3 else None)
    bench.interleave = True
    bench.arready_rate = 0.5
    bench.dram.latency = (20, 400)
    random = bench.rnd
    # The layout build has four fills, so it gets fewer misses to serve
    small_table = cache_bench.FILLS < 16
    records = [random.getrandbits(16) for _ in range(40 if small_table else 400)]
    for _ in range(400 if small_table else 1200):
        choice = random.random()
        if choice < 0.03:
            bench.update(random.choice(records))
        elif choice < 0.06:
            bench.dram.fail_next[random.choice(records)] += 1
        elif choice < 0.5:
            bench.lookup(random.sample(records, 2))
        else:
            bench.lookup([random.choice(records)])
        await ClockCycles(dut.clk, random.choice((0, 1, 3)) + 1)
        while len(bench.lookups) > 4:
            await RisingEdge(dut.clk)
    await drain(bench, limit=8000)
    finish(bench)
    interleaved = bench.counts["interleaved"]
    dut._log.info("interleaved traffic: %d answers, %d DRAM reads, %d interleaved beats, "
                  "%d cycles with both channels completing", len(bench.responses),
                  len(bench.requests), interleaved, len(both))
    assert interleaved > (10 if small_table else 50)
    if cache_bench.CHANNELS > 1:
        assert both, "the channels never completed fills in one cycle"


# ----------------------------------------------------------------------------
# Two channels
# ----------------------------------------------------------------------------

def field(value, channel, width):
    """One channel's count out of a packed probe net."""
    return (int(value) >> (channel * width)) & ((1 << width) - 1)


def count_width(limit):
    return limit.bit_length()


@cocotb.test()
async def back_to_back_cold_lines(dut):
    """Lookups of one cold line on consecutive cycles, on each channel and on
    both at once, read DRAM once per line."""
    bench = await setup(dut, 11)
    bench.arready_rate = 1.0
    lines = [bench.channel_records(channel, 2, 600)
             for channel in range(cache_bench.CHANNELS)]
    keys = []
    for channel_lines in lines:
        for _ in range(4):
            keys += bench.lookup([channel_lines[0]])
        keys += bench.lookup([channel_lines[0], channel_lines[0]])
    pairs = [line[1] for line in lines]
    for _ in range(3):
        keys += bench.lookup([pairs[0], pairs[-1]])
    await wait_answers(bench, keys)
    for channel_lines in lines:
        for record in channel_lines:
            reads = reads_of(bench, record)
            assert len(reads) == 1, f"record {record} read {len(reads)} times"
            assert reads[0]["channel"] == cache_bench.channel_of(record)
    for key in keys:
        answer = result(bench, key)
        assert answer["error"] == 0 and answer["version"] == 0
    await drain(bench)
    finish(bench)


@cocotb.test()
async def lookup_at_install_start(dut):
    """A lookup that merges onto a fill in the cycle the fill's replay starts
    is served by that fill's walk, on each channel."""
    bench = await setup(dut, 12)
    bench.arready_rate = 1.0
    bench.dram.latency = (120, 120)
    cache = dut.u_cache
    forwarded = []
    bench.monitors.append(lambda: forwarded.append(bench.cycle)
                          if int(cache.merge_start.value) else None)
    for channel in range(cache_bench.CHANNELS):
        records = iter(bench.channel_records(channel, 40, 700))
        seen = len(forwarded)
        for offset in range(-4, 10):
            record = next(records)
            key = bench.lookup([record])
            while not reads_of(bench, record):
                await RisingEdge(dut.clk)
            ar_cycle = reads_of(bench, record)[0]["cycle"]
            extra = []
            bench.timed[ar_cycle + 120 + 4 + offset].append(
                lambda r=record: extra.extend(bench.lookup([r, r])))
            await ClockCycles(dut.clk, 140)
            await wait_answers(bench, key + extra)
            assert len(reads_of(bench, record)) == 1, f"offset {offset}: second read"
            for answer in (result(bench, k) for k in key + extra):
                assert answer["error"] == 0 and answer["version"] == 0
            hit = bench.lookup([record])
            await wait_answers(bench, hit)
            assert result(bench, hit[0])["latency"] == HIT_LATENCY
        assert len(forwarded) > seen, f"channel {channel}: no merge at an install start"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def invalidate_at_install_start(dut):
    """An invalidation in the tag stage in the cycle a fill's replay starts
    stops the install, on each channel."""
    bench = await setup(dut, 13)
    bench.arready_rate = 1.0
    bench.dram.latency = (120, 120)
    cache = dut.u_cache
    met = []
    mask = (1 << cache_bench.RECORD_BITS) - 1

    def watch():
        if int(cache.replay_start.value) and int(cache.s1_op_q.value) == cache_bench.OP_INVALIDATE \
                and int(cache.s1_lookup_q.value) & mask == int(cache.replay_lookup.value) & mask:
            met.append(int(cache.replay_lookup.value) & mask)

    bench.monitors.append(watch)
    for channel in range(cache_bench.CHANNELS):
        records = iter(bench.channel_records(channel, 40, 800))
        seen = len(met)
        for offset in range(-4, 8):
            record = next(records)
            key = bench.lookup([record])
            while not reads_of(bench, record):
                await RisingEdge(dut.clk)
            ar_cycle = reads_of(bench, record)[0]["cycle"]
            bench.timed[ar_cycle + 120 + 2 + offset].append(lambda r=record: bench.update(r))
            await wait_answers(bench, key)
            while bench.invalidate_busy or bench.invalidations or \
                    bench.invalidate_offer is not None:
                await RisingEdge(dut.clk)
            await ClockCycles(dut.clk, 4)
            check = bench.lookup([record])
            await wait_answers(bench, check)
            assert result(bench, check[0])["version"] == 1, f"offset {offset}: old line served"
        assert len(met) > seen, f"channel {channel}: no invalidation at an install start"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def full_table_one_channel(dut):
    """More cold lines on channel 0 than it has fill entries: lookups park,
    re-enter as entries free, hit, merge or allocate, and every one is
    answered once while channel 1 keeps serving."""
    bench = await setup(dut, 14, cycles=120000)
    bench.dram.latency = (200, 300)
    cache = dut.u_cache
    fills = cache_bench.FILLS
    width = count_width(cache_bench.CHANNEL_WAITS)
    seen = collections.Counter()

    def watch():
        parked = field(cache.parked_count.value, 0, width)
        seen["parked_max"] = max(seen["parked_max"], parked)
        if int(cache.s1_reentry_q.value) and int(cache.s1_op_q.value) == 1:
            seen["reentries"] += 1
            hit = int(cache.hit.value) & 1
            seen["reentry_hits"] += hit
            seen["reentry_merges"] += int(cache.lane_merge.value) & 1
            seen["reentry_allocs"] += int(cache.lane_alloc.value) & 1

    bench.monitors.append(watch)
    cold = bench.channel_records(0, fills + cache_bench.CHANNEL_WAITS + 8, 1000)
    other = bench.channel_records(cache_bench.CHANNELS - 1, 6, 1000)
    keys = []
    for index, record in enumerate(cold):
        keys += bench.lookup([record])
        if index % 2 == 0:
            keys += bench.lookup([record])
        if index % 8 == 0 and cache_bench.CHANNELS > 1:
            keys += bench.lookup([other[(index // 8) % len(other)]])
    await wait_answers(bench, keys, limit=20000)
    again = []
    for record in cold[:4]:
        again += bench.lookup([record])
    await wait_answers(bench, again)
    dut._log.info("full table: %s", dict(seen))
    assert seen["parked_max"] > 0, "nothing parked"
    assert seen["reentries"] > 0, "nothing re-entered"
    assert seen["reentry_allocs"] > 0, "no re-entry allocated"
    assert seen["reentry_merges"] > 0, "no re-entry merged"
    for record in cold:
        assert len(reads_of(bench, record)) >= 1
    await drain(bench, limit=8000)
    finish(bench)


@cocotb.test()
async def reentry_hits_installed_line(dut):
    """Two lookups of one line park behind a full table. The first re-enters
    and allocates, and the second re-enters when that fill frees its entry,
    after the install, so it hits."""
    bench = await setup(dut, 17)
    bench.arready_rate = 1.0
    bench.dram.latency = (20, 20)
    cache = dut.u_cache
    outcomes = []

    def watch():
        if int(cache.s1_reentry_q.value) and int(cache.s1_op_q.value) == 1:
            outcomes.append("hit" if int(cache.hit.value) & 1 else
                            "merge" if int(cache.lane_merge.value) & 1 else
                            "alloc" if int(cache.lane_alloc.value) & 1 else "park")

    bench.monitors.append(watch)
    held = bench.channel_records(0, cache_bench.FILLS, 1300)
    bench.dram.hold_records.update(held)
    keys = []
    for record in held:
        keys += bench.lookup([record])
    await ClockCycles(dut.clk, 2 * cache_bench.FILLS + 40)
    line = bench.channel_records(0, 1, 1400)[0]
    parked = bench.lookup([line]) + bench.lookup([line])
    await ClockCycles(dut.clk, 20)
    assert field(cache.parked_count.value, 0, count_width(cache_bench.CHANNEL_WAITS)) == 2
    bench.dram.hold_records.discard(held[0])
    await wait_answers(bench, parked)
    assert outcomes == ["alloc", "hit"], f"re-entries {outcomes}"
    assert result(bench, parked[1])["version"] == 0
    bench.dram.hold_records.clear()
    await wait_answers(bench, keys)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def ar_held_on_one_channel(dut):
    """With channel 0's AR held low, channel 1 serves its lookups; channel 0's
    are answered once AR is released."""
    bench = await setup(dut, 15)
    bench.arready_rate = 1.0
    held = bench.channel_records(0, 3, 1100)
    served = bench.channel_records(cache_bench.CHANNELS - 1, 6, 1100)
    bench.ports[0].hold_ar = True
    held_keys = []
    for record in held:
        held_keys += bench.lookup([record])
    await ClockCycles(dut.clk, 20)
    served_keys = []
    for record in served:
        served_keys += bench.lookup([record])
    if cache_bench.CHANNELS > 1:
        await wait_answers(bench, served_keys)
        answered = {r["key"] for r in bench.responses}
        assert not any(k in answered for k in held_keys), "held channel answered"
        assert int(dut.m_axi_arvalid.value), "held channel shows no request"
    else:
        await ClockCycles(dut.clk, 600)
        assert not bench.responses, "answered with AR held"
    bench.ports[0].hold_ar = False
    await wait_answers(bench, held_keys + served_keys)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def error_on_one_channel(dut):
    """An error response on one channel answers that fill's lookups with the
    error and leaves the other channel's lookups alone."""
    bench = await setup(dut, 16)
    failing = bench.channel_records(cache_bench.CHANNELS - 1, 1, 1200)[0]
    healthy = bench.channel_records(0, 2, 1200)[1]
    bench.dram.fail_next[failing] = 1
    keys = bench.lookup([failing, healthy]) + bench.lookup([failing]) + bench.lookup([healthy])
    await wait_answers(bench, keys)
    for key in keys:
        answer = result(bench, key)
        assert answer["error"] == int(answer["record"] == failing), f"{key}: {answer}"
    again = bench.lookup([failing])
    await wait_answers(bench, again)
    assert result(bench, again[0])["error"] == 0
    errors = [r for r in bench.requests if r["error"]]
    assert [r["channel"] for r in errors] == [cache_bench.channel_of(failing)]
    await drain(bench)
    finish(bench)


@cocotb.test()
async def set_occupancy_one_channel(dut):
    """A whole cache of records of one channel stays cached, so every set
    holds four of them and no set is left unused."""
    bench = await setup(dut, 21)
    bench.arready_rate = 1.0
    lines = cache_bench.CACHE_SETS * cache_bench.CACHE_WAYS
    records = bench.channel_records(0, lines, 0)
    first = []
    for record in records:
        first += bench.lookup([record])
    await wait_answers(bench, first, limit=40 * lines + 4000)
    reads = len(bench.requests)
    keys = []
    for record in records:
        keys += bench.lookup([record])
    await wait_answers(bench, keys, limit=4 * lines + 2000)
    for key in keys:
        assert result(bench, key)["latency"] == HIT_LATENCY, f"lookup {key} missed"
    assert len(bench.requests) == reads, "a record of a full cache was read again"
    await drain(bench)
    finish(bench)


# ----------------------------------------------------------------------------
# Fill table and wait list corners
# ----------------------------------------------------------------------------

RECORD_MASK = (1 << cache_bench.RECORD_BITS) - 1


def in_flight(bench, channel):
    return field(bench.dut.u_cache.fills_in_flight.value, channel,
                 count_width(cache_bench.FILLS))


def parked(bench, channel):
    return field(bench.dut.u_cache.parked_count.value, channel,
                 count_width(cache_bench.CHANNEL_WAITS))


def s1_lookups(bench):
    """Records of the lookups in the tag stage, lane 0 first."""
    cache = bench.dut.u_cache
    if int(cache.s1_op_q.value) != cache_bench.OP_LOOKUP:
        return []
    width = len(bench.dut.lookup_0)
    value = int(cache.s1_lookup_q.value)
    valid = int(cache.s1_valid_q.value)
    return [(value >> (lane * width)) & RECORD_MASK for lane in range(2) if (valid >> lane) & 1]


def lane_outcome(cache, lane):
    for name in ("hit", "lane_merge", "lane_alloc", "lane_park"):
        if (int(getattr(cache, name).value) >> lane) & 1:
            return name.replace("lane_", "")
    return "none"


async def hold_fills(bench, channel, count, start):
    """Open count fills on a channel whose data DRAM holds back."""
    records = bench.channel_records(channel, count, start)
    bench.dram.hold_records.update(records)
    keys = []
    for record in records:
        keys += bench.lookup([record])
    for _ in range(40 * count + 200):
        if in_flight(bench, channel) >= count:
            break
        await RisingEdge(bench.dut.clk)
    assert in_flight(bench, channel) >= count, f"channel {channel}: held fills not open"
    return records, keys


async def release_fills(bench, records, keys):
    bench.dram.hold_records.difference_update(records)
    await wait_answers(bench, keys, limit=4000)


@cocotb.test()
async def lookup_at_install_start_full_table(dut):
    """With every fill entry of a channel in use, a lookup of another record
    of the channel meets the cycle in which a fill's replay starts. It parks
    and re-enters after the walk, and the walk serves its own waiters only,
    on each channel."""
    bench = await setup(dut, 18, cycles=200000)
    bench.arready_rate = 1.0
    latency = 120
    bench.dram.latency = (latency, latency)
    cache = dut.u_cache
    fills = cache_bench.FILLS
    met = collections.Counter()

    def watch():
        if not int(cache.replay_start.value):
            return
        channel = int(cache.replay_channel.value)
        replayed = int(cache.replay_lookup.value) & RECORD_MASK
        if in_flight(bench, channel) == fills and any(
                cache_bench.channel_of(r) == channel and r != replayed
                for r in s1_lookups(bench)):
            met[channel] += 1

    bench.monitors.append(watch)
    for channel in range(cache_bench.CHANNELS):
        held, held_keys = await hold_fills(bench, channel, fills - 1, 1500)
        records = iter(bench.channel_records(channel, 40, 1600))
        for offset in range(-3, 5):
            record, other = next(records), next(records)
            key = bench.lookup([record, record])
            while not reads_of(bench, record):
                await RisingEdge(dut.clk)
            ar_cycle = reads_of(bench, record)[0]["cycle"]
            extra = []
            bench.timed[ar_cycle + latency + 4 + offset].append(
                lambda r=other: extra.extend(bench.lookup([r])))
            await ClockCycles(dut.clk, latency + 12)
            await wait_answers(bench, key + extra)
            for answer in (result(bench, k) for k in key + extra):
                assert answer["error"] == 0 and answer["version"] == 0, f"offset {offset}: {answer}"
            assert len(reads_of(bench, record)) == 1 and len(reads_of(bench, other)) == 1, \
                f"offset {offset}: reads"
            await ClockCycles(dut.clk, 4)
        assert met[channel] > 0, f"channel {channel}: no lookup at a full table's install start"
        await release_fills(bench, held, held_keys)
    dut._log.info("install starts met with a full table: %s", dict(met))
    await drain(bench)
    finish(bench)


@cocotb.test()
async def lookup_beside_reentry(dut):
    """A new lookup of another record of the channel reaches the tag stage
    as a freed fill entry lets the head of the wait list re-enter. The new
    lookup parks behind the head, and the re-entry takes the entry, on each
    channel."""
    bench = await setup(dut, 19, cycles=200000)
    bench.arready_rate = 1.0
    latency = 120
    bench.dram.latency = (latency, latency)
    cache = dut.u_cache
    fills = cache_bench.FILLS
    met = collections.Counter()
    reentries = []
    overtaking = []

    def watch():
        if int(cache.s1_op_q.value) != cache_bench.OP_LOOKUP:
            return
        if int(cache.s1_reentry_q.value):
            reentries.append(lane_outcome(cache, 0))
            return
        if int(cache.s1_retry_q.value):
            return
        for lane, record in enumerate(s1_lookups(bench)):
            channel = cache_bench.channel_of(record)
            if parked(bench, channel) and in_flight(bench, channel) < fills:
                met[channel] += 1
                outcome = lane_outcome(cache, lane)
                if outcome == "alloc":
                    overtaking.append((bench.cycle, record))

    bench.monitors.append(watch)
    for channel in range(cache_bench.CHANNELS):
        held, held_keys = await hold_fills(bench, channel, fills - 1, 1700)
        records = iter(bench.channel_records(channel, 40, 1800))
        for offset in range(-3, 5):
            record, waiting, other = next(records), next(records), next(records)
            key = bench.lookup([record])
            while not reads_of(bench, record):
                await RisingEdge(dut.clk)
            ar_cycle = reads_of(bench, record)[0]["cycle"]
            key += bench.lookup([waiting])
            extra = []
            # The walk of one waiter frees the entry two cycles after the
            # last beat reaches the cache
            bench.timed[ar_cycle + latency + 6 + offset].append(
                lambda r=other: extra.extend(bench.lookup([r])))
            await ClockCycles(dut.clk, latency + 12)
            await wait_answers(bench, key + extra)
            for answer in (result(bench, k) for k in key + extra):
                assert answer["error"] == 0 and answer["version"] == 0, f"offset {offset}: {answer}"
            await ClockCycles(dut.clk, 4)
        assert met[channel] > 0, f"channel {channel}: no new lookup beside a re-entry"
        await release_fills(bench, held, held_keys)
    dut._log.info("new lookups beside parked ones: %s, re-entries: %s", dict(met),
                  collections.Counter(reentries))
    assert not overtaking, f"new lookups allocated past parked ones: {overtaking}"
    assert reentries and "park" not in reentries, f"re-entries {reentries}"
    await drain(bench)
    finish(bench)


@cocotb.test()
async def same_index_on_both_channels(dut):
    """Records 0 and 1, at the same index of each channel, are in flight at
    once, and every lookup joins its own channel's fill only. The second
    round takes other fill IDs on channel 0."""
    bench = await setup(dut, 20)
    bench.arready_rate = 1.0
    bench.dram.latency = (150, 150)
    for first, second, before in ((0, 1, None), (3, 2, 4)):
        keys = []
        if before is not None:
            keys += bench.lookup([before])
        keys += bench.lookup([first])
        while not reads_of(bench, first):
            await RisingEdge(dut.clk)
        keys += bench.lookup([second]) + bench.lookup([first, second]) \
            + bench.lookup([second, first])
        await wait_answers(bench, keys)
        for record in (first, second):
            reads = reads_of(bench, record)
            assert len(reads) == 1, f"record {record} read {len(reads)} times"
            assert reads[0]["channel"] == cache_bench.channel_of(record)
        for key in keys:
            answer = result(bench, key)
            assert answer["error"] == 0 and answer["version"] == 0, f"{key}: {answer}"
            assert answer["latency"] > HIT_LATENCY, f"{key} hit before its fill returned"
        hits = bench.lookup([first, second])
        await wait_answers(bench, hits)
        assert all(result(bench, k)["latency"] == HIT_LATENCY for k in hits)
    await drain(bench)
    finish(bench)


@cocotb.test()
async def scrub_tag_stays_cleared(dut):
    """A tag entry that the scrub finds failing is cleared once and stays
    clear over later passes, and its record is read again at its next use."""
    bench = await setup(dut, 22)
    bench.scrub(False)
    bench.arready_rate = 1.0
    record = bench.channel_records(1 % cache_bench.CHANNELS, 1, 700)[0]
    await wait_answers(bench, bench.lookup([record]))
    set_index, way = bench.set_of(record), bench.way_of(record)
    await ClockCycles(dut.clk, 8)
    await FallingEdge(dut.clk)
    bench.flip_tag(set_index, way, "tag", 1)
    bench.scrub(True)
    lines = cache_bench.CACHE_SETS * cache_bench.CACHE_WAYS
    await ClockCycles(dut.clk, 6 * lines + 16)
    assert bench.counts["tag_parity"] == 1, f"tag failures counted {bench.counts['tag_parity']}"
    assert bench.tag_entry(set_index, way)[1] == 0, "failing way left valid"
    assert bench.entry_even(set_index, way), "cleared entry fails parity"
    reads = len(reads_of(bench, record))
    key = bench.lookup([record])
    await wait_answers(bench, key)
    assert result(bench, key[0])["latency"] > HIT_LATENCY, "cleared line hit"
    assert len(reads_of(bench, record)) == reads + 1
    await drain(bench)
    finish(bench)


@cocotb.test()
async def wait_pool_full(dut):
    """Every fill entry of every channel is held open, and lookups merging
    onto the held fills take the rest of the waiting pool. While the pool is
    full the cache holds new lookups at its input, and once the fills return
    every lookup is answered from its one read."""
    bench = await setup(dut, 24, cycles=120000)
    bench.arready_rate = 1.0
    cache = dut.u_cache
    slots = cache_bench.CHANNELS * cache_bench.FILLS
    pool = min(2 * slots, slots + 32)
    assert len(cache.wait_valid) == pool, f"pool of {len(cache.wait_valid)} entries"
    seen = collections.Counter()

    def watch():
        free = int(cache.wait_free.value)
        if free == 0:
            seen["full"] += 1
            seen["ready"] += int(dut.lookup_ready.value)
            seen["offered"] += int(int(dut.lookup_valid.value) != 0)
        seen["top"] |= (int(cache.wait_valid.value) >> (pool - 1)) & 1

    bench.monitors.append(watch)

    # One waiting entry for each held fill
    held, keys = [], []
    for channel in range(cache_bench.CHANNELS):
        records, opened = await hold_fills(bench, channel, cache_bench.FILLS, 2000)
        held += records
        keys += opened

    # Merges take the rest, and one more candidate waits at the input
    for index in range(pool - slots):
        keys += bench.lookup([held[index % len(held)]])
    late = bench.lookup([held[0], held[-1]])
    for _ in range(40 * pool):
        if seen["full"] >= 64:
            break
        await RisingEdge(dut.clk)
    dut._log.info("waiting pool of %d entries: %s", pool, dict(seen))
    assert seen["full"] >= 64, "waiting pool never full"
    assert seen["top"], f"entry {pool - 1} never used"
    assert seen["offered"] > 0 and seen["ready"] == 0, "lookup taken with the pool full"
    assert not any(r["key"] in late for r in bench.responses), "late lookup answered early"

    await release_fills(bench, held, keys + late)
    for record in held:
        assert len(reads_of(bench, record)) == 1, f"record {record} read again"
    for key in late:
        assert result(bench, key)["error"] == 0
    await drain(bench)
    finish(bench)
