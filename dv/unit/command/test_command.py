# ============================================================================
# test_command.py : command engine against its reference model
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from check_cases import CASES
from command_bench import start_bench
from command_host import Host, Workload, random_suffix, run_workload
from dmsn_tb import rng, watchdog
from engine_model import (ALL_ONES, ENGINE_IDLE, ENGINE_RUNNING, ENGINE_WAITING, ERR_CLASS,
                          ERR_FULL, ERR_GENERATION, ERR_HEAD, ERR_NONE, ERR_NOT_FOUND, ERR_OPCODE,
                          ERR_PARITY, ERR_REBUILD, ERR_RING_READ, ERR_ROW, ERROR_NAMES, FAMILY_A,
                          FAMILY_B, FILTER_CLEAR,
                          FILTER_FAMILY, FILTER_SET, FLAG_COMMIT, FLAG_FAMILY, FLAG_NEW_ROW,
                          FLAG_ROW_UNLINK, FRONT_DRAIN_CYCLES, OP_ADD, OP_INSERT, OP_NOP,
                          OP_REBUILD, OP_SWAP, OP_UNLINK, ROW_NONE, ZERO_KEY, Descriptor,
                          random_key)

# ==========================================================================
# Tests
# ==========================================================================

@cocotb.test()
async def descriptor_sequence(dut):
    cocotb.start_soon(watchdog(dut.clk, 400000))
    random = rng(1)

    # Distinct keys in both banks, and now and then the same key written
    # again, which flushes the prefetch buffer and changes no hash
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)),
                              flush_rate=0.01)
    host = Host(bench, random)

    # Nothing happens before the sweep ends even with work posted
    bench.post([Descriptor(OP_NOP, FLAG_COMMIT, generation=5)])
    host.model.execute(Descriptor(OP_NOP, FLAG_COMMIT, generation=5))
    await ClockCycles(dut.clk, 30)
    assert not bench.requests, "ring read before init_done"
    await bench.wait_for(lambda: bench.consumer == 1, 2000, "first NOP")
    assert int(dut.status_gen.value) == 5

    workload = Workload(host, random)
    await run_workload(host, workload, 300, 12)
    dut._log.info("%d key flushes", len(bench.flush_cycles))
    assert len(bench.flush_cycles) > 10


@cocotb.test()
async def failure_codes(dut):
    cocotb.start_soon(watchdog(dut.clk, 200000))
    random = rng(2)
    bench = await start_bench(dut, random)
    host = Host(bench, random)
    build = bench.build
    workload = Workload(host, random)

    async def expect(descriptors, error, ring_errors=()):
        stops = await host.run(descriptors, ring_errors=ring_errors)
        assert stops == [error], f"stops {stops}, expected {ERROR_NAMES[error]}"
        dut._log.info("%s stops the engine and restarts", ERROR_NAMES[error])

    good = [workload.add() for _ in range(3)]
    await host.run(good)

    await expect([workload.add(), Descriptor(7), workload.add()], ERR_OPCODE)
    await expect([Descriptor(OP_NOP, FLAG_COMMIT, generation=host.model.current_gen)],
                 ERR_GENERATION)
    await expect([Descriptor(OP_NOP, FLAG_COMMIT, generation=ALL_ONES)], ERR_GENERATION)
    await expect([Descriptor(OP_NOP, FLAG_COMMIT, generation=1)], ERR_GENERATION)
    await expect([workload.add(), workload.add()], ERR_RING_READ, ring_errors=(1,))
    await expect([Descriptor(OP_ADD, 0, build.classes, 5)], ERR_CLASS)

    last = build.classes - 1

    # HEAD: new row with a head that is not the home row's link
    suffix = random_suffix(random)
    first = workload.add(last, suffix, row=7, flags=FLAG_NEW_ROW, head=ROW_NONE)
    wrong = workload.add(last, suffix, row=9, flags=FLAG_NEW_ROW, head=ROW_NONE)
    await expect([first, wrong], ERR_HEAD)
    await expect([Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, last, 0, 7, 7, 0, suffix)], ERR_HEAD)

    # FULL: one slot more than the home row holds
    suffix = random_suffix(random)
    await expect([workload.add(1, suffix) for _ in range(build.slots + 1)], ERR_FULL)

    # NOT_FOUND: a record that no slot holds
    await expect([Descriptor(OP_UNLINK, 0, 1, 0xBEEF, ROW_NONE, ROW_NONE, 0, suffix)],
                 ERR_NOT_FOUND)

    # REBUILD: insert without a rebuild, a second rebuild, a swap of another class
    await expect([Descriptor(OP_INSERT, 0, 0, 0, ROW_NONE, ROW_NONE, 0, suffix)], ERR_REBUILD)
    await expect([Descriptor(OP_REBUILD, 0, 0), Descriptor(OP_REBUILD, 0, last)], ERR_REBUILD)
    await expect([Descriptor(OP_SWAP, 0, last)], ERR_REBUILD)
    await host.run([Descriptor(OP_SWAP, 0, 0)])

    assert int(dut.status_error.value) == ERR_NONE


@cocotb.test()
async def swap_waits_for_map(dut):
    cocotb.start_soon(watchdog(dut.clk, 100000))
    random = rng(3)
    bench = await start_bench(dut, random)
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model

    rebuilt = 1
    keys = [workload.add(rebuilt) for _ in range(4)]
    await host.run(keys)
    rebuild = [Descriptor(OP_REBUILD, 0, rebuilt)]
    rebuild += [Descriptor(OP_INSERT, 0, rebuilt, 0, ROW_NONE, ROW_NONE, 0, k.suffix)
                for k in keys]
    rebuild.append(workload.add(rebuilt))
    await host.run(rebuild)
    assert bench.filter_writes[-1][2] == build.classes, "add during rebuild sets the spare too"

    # A long packet holds the old map at ingress
    bench.map_hold_until = bench.cycle + 400
    swap = Descriptor(OP_SWAP, FLAG_COMMIT, rebuilt, generation=host.next_gen())
    model.execute(swap)
    after = workload.add(rebuilt)
    model.execute(after)
    old_writes = len(bench.filter_writes)
    await bench.feed([swap, after])
    await ClockCycles(dut.clk, 300)
    assert bench.state == ENGINE_WAITING
    assert bench.consumer == model.consumer - 2, "SWAP completed under a long packet"
    assert len(bench.filter_writes) == old_writes, "ADD ran before its SWAP completed"
    assert bench.unpack_map(int(dut.ingress_map.value))[rebuilt] == build.classes

    await bench.wait_for(lambda: bench.consumer == model.consumer and bench.state == ENGINE_IDLE,
                         5000, "SWAP and ADD")
    change_cycle = bench.map_active_changes[-1][0]
    swap_done = bench.done_cycles[-2]
    assert swap_done - change_cycle >= FRONT_DRAIN_CYCLES, \
        f"SWAP completed {swap_done - change_cycle} cycles after the map reached ingress"
    add_filter = bench.filter_writes[-1]
    assert add_filter[2] == build.classes, f"ADD after SWAP wrote filter {add_filter[2]}"
    assert add_filter[0] > swap_done
    await ClockCycles(dut.clk, 4)
    host.check_effects()
    dut._log.info("SWAP completed %d cycles after ingress took the map",
                  swap_done - change_cycle)


@cocotb.test()
async def disable_and_state(dut):
    cocotb.start_soon(watchdog(dut.clk, 50000))
    random = rng(4)
    bench = await start_bench(dut, random)
    host = Host(bench, random)
    workload = Workload(host, random)
    await ClockCycles(dut.clk, 60)
    assert bench.state == ENGINE_IDLE

    # Cleared ENGINE_ENABLE holds the ring, setting it runs the ring
    dut.engine_enable.value = 0
    descriptors = [workload.add() for _ in range(6)]
    await bench.feed(descriptors)
    await ClockCycles(dut.clk, 200)
    assert bench.consumer == 0
    assert bench.state == ENGINE_IDLE
    dut.engine_enable.value = 1
    await ClockCycles(dut.clk, 2)
    for descriptor in descriptors:
        host.model.execute(descriptor)
    await bench.wait_for(lambda: bench.state == ENGINE_RUNNING or bench.consumer == 6, 100,
                         "running")
    await bench.wait_for(lambda: bench.consumer == 6, 5000, "six adds")
    await ClockCycles(dut.clk, 4)
    host.check_effects()


@cocotb.test()
async def ring_index_wrap(dut):
    cocotb.start_soon(watchdog(dut.clk, 50000))
    random = rng(5)
    bench = await start_bench(dut, random, ring_base=0x7FFF_F800, ring_size_log2=5)
    host = Host(bench, random)
    workload = Workload(host, random)

    # Start the indexes just below their 16-bit wrap while the sweep runs
    start = 0xFFE8
    dut.u_command.consumer_q.value = start
    dut.u_command.u_fetch.fetch_index_q.value = start
    bench.producer = start
    host.model.consumer = start
    await ClockCycles(dut.clk, 2)
    dut.ring_producer.value = start
    await bench.wait_for(lambda: bench.init_done, 100, "init_done")
    assert bench.consumer == start

    await host.run([workload.add() for _ in range(60)])
    assert bench.consumer == (start + 60) & 0xFFFF
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
@cocotb.parametrize(case=[cocotb.Param(name, name) for name in CASES])
async def descriptor_check(dut, case):
    cocotb.start_soon(watchdog(dut.clk, 20000))
    random = rng(6)
    bench = await start_bench(dut, random)
    host = Host(bench, random)
    workload = Workload(host, random)
    check = CASES[case](workload)
    assert await host.run(check.setup) == [], "setup stopped the engine"

    # A stop is awaited briefly, since an engine that misses the fault runs on
    stops = await host.run(check.probe, ring_errors=check.ring_errors, budget=2000)
    expected = [check.error] if check.error else []
    assert stops == expected, \
        f"stops {[ERROR_NAMES[s] for s in stops]}, expected {[ERROR_NAMES[e] for e in expected]}"
    assert host.model.failed == len(expected)


# ==========================================================================
# Key banks, families and claims
# ==========================================================================

def rebuild_of(class_index, keys, family, after=()):
    """REBUILD naming a family, an INSERT for every key, the given descriptors and SWAP."""
    flags = FLAG_FAMILY if family == FAMILY_B else 0
    descriptors = [Descriptor(OP_REBUILD, flags, class_index)]
    descriptors += [Descriptor(OP_INSERT, 0, class_index, suffix=k.suffix) for k in keys]
    descriptors += list(after)
    descriptors.append(Descriptor(OP_SWAP, 0, class_index))
    return descriptors


@cocotb.test()
async def rebuild_family(dut):
    cocotb.start_soon(watchdog(dut.clk, 100000))
    random = rng(7)

    # A slow clear, so that the layout build's REBUILD meets it too
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)),
                              clear_cycles=100)
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model

    rebuilt = build.classes - 1
    keys = [workload.add(rebuilt) for _ in range(4)]
    await host.run(keys)
    spare = model.spare
    old_filter = model.map[rebuilt]

    # Family B on the spare, inserts and the class's adds hashed with bank B
    during = workload.add(rebuilt)
    after = workload.add(rebuilt)
    first = len(bench.filter_writes)
    await host.run(rebuild_of(rebuilt, keys, FAMILY_B, [during]) + [after])
    writes = [w[1:] for w in bench.filter_writes[first:]]
    assert writes[0] == (FILTER_FAMILY, spare, FAMILY_B, None), writes[0]
    inserts = writes[1:1 + len(keys)]
    for key, (op, number, family, indexes) in zip(keys, inserts):
        assert (op, number, family) == (FILTER_SET, spare, FAMILY_B)
        keyed = model.hashes.filter_indexes(key.suffix, rebuilt, bench.keys[FAMILY_B])
        other = model.hashes.filter_indexes(key.suffix, rebuilt, bench.keys[FAMILY_A])
        assert indexes == tuple(keyed) and keyed != other
    live, spare_set = writes[1 + len(keys):3 + len(keys)]
    assert live[1:3] == (old_filter, FAMILY_A) and spare_set[1:3] == (spare, FAMILY_B)
    assert writes[-2] == (FILTER_CLEAR, old_filter, None, None), "SWAP clears the old filter"
    assert writes[-1][1:3] == (spare, FAMILY_B), "ADD after SWAP"
    assert bench.family[model.map[rebuilt]] == FAMILY_B

    # Back to family A at once: REBUILD waits for the old filter's clear
    assert bench.sweep is not None and bench.sweep[0] == old_filter
    dropped = len(bench.dropped_clears)
    first = len(bench.filter_writes)
    await host.run(rebuild_of(rebuilt, keys, FAMILY_A))
    assert len(bench.dropped_clears) == dropped + 1, "REBUILD asks for the running clear"
    family_write = bench.filter_writes[first]
    assert family_write[1:4] == (FILTER_FAMILY, old_filter, FAMILY_A)
    assert family_write[0] > bench.dropped_clears[-1]
    assert bench.family[model.map[rebuilt]] == FAMILY_A
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
async def key_flush_refetch(dut):
    """A key write flushes prefetched descriptors, which are hashed again."""
    cocotb.start_soon(watchdog(dut.clk, 100000))
    random = rng(8)
    bench = await start_bench(dut, random, keys=(random_key(random), ZERO_KEY))
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model

    rebuilt = 0
    keys = [workload.add(rebuilt) for _ in range(4)]
    await host.run(keys)

    # An ADD held at its row read while the rest is prefetched behind it
    bench.tracker_ready = 0.0
    held = workload.add(build.classes - 1)
    descriptors = [held] + rebuild_of(rebuilt, keys, FAMILY_B)
    new_key = random_key(random)
    model.execute(held)
    model.keys[FAMILY_B] = new_key
    for descriptor in descriptors[1:]:
        model.execute(descriptor)
    await bench.feed(descriptors)
    buffer_count = dut.u_command.u_fetch.buffer_count_q
    await bench.wait_for(lambda: int(buffer_count.value) >= len(keys) + 1, 2000, "prefetch")
    assert bench.executing[0] == OP_ADD
    write = await bench.write_key(FAMILY_B, new_key)
    assert write.accepted, "bank B is not in use"
    flush_cycle = bench.flush_cycles[-1]
    assert flush_cycle == write.cycle + 1
    assert bench.consumer == model.consumer - len(descriptors)

    bench.tracker_ready = 0.7
    await bench.wait_for(lambda: bench.consumer == model.consumer and bench.state == ENGINE_IDLE,
                         5000, "rebuild")
    await ClockCycles(dut.clk, 4)
    host.check_effects()
    assert flush_cycle not in bench.take_cycles
    inserts = [w for w in bench.filter_writes if w[1] == FILTER_SET and w[3] == FAMILY_B]
    for key, insert in zip(keys, inserts):
        stale = model.hashes.filter_indexes(key.suffix, rebuilt, ZERO_KEY)
        assert insert[4] == tuple(model.hashes.filter_indexes(key.suffix, rebuilt, new_key))
        assert insert[4] != tuple(stale)


@cocotb.test()
async def key_claims(dut):
    """Claims from the cycle a descriptor is taken, checked every cycle by the bench."""
    cocotb.start_soon(watchdog(dut.clk, 100000))
    random = rng(9)
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)))
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model
    rebuilt = 0

    async def write_at_take(bank, descriptor, matrices):
        model.execute(descriptor)
        task = cocotb.start_soon(bench.write_key(bank, matrices, at_take=True))
        bench.post([descriptor])
        write = await task
        await bench.wait_for(lambda: bench.consumer == model.consumer, 2000, "descriptor")
        assert write.cycle == bench.take_cycles[-1]
        return write

    # Refused by the claim alone, since no filter holds bits yet
    assert not any(bench.holds)
    keys = [workload.add(rebuilt), workload.add(rebuilt)]
    write = await write_at_take(FAMILY_A, keys[0], random_key(random))
    assert not write.accepted, "ADD taken in the write's cycle claims bank A"

    # The other bank is written in the cycle an ADD is taken, and the ADD
    # keeps its hashes
    new_key = random_key(random)
    write = await write_at_take(FAMILY_B, keys[1], new_key)
    assert write.accepted
    model.keys[FAMILY_B] = new_key
    await ClockCycles(dut.clk, 4)
    host.check_effects()

    # Both banks claimed by an ADD to the class under rebuild with family B
    await host.run(rebuild_of(rebuilt, keys, FAMILY_B, [workload.add(rebuilt)]))
    assert any(claim == 0b11 for _, claim in bench.claims)

    # A failing ADD drops its claim as it stops
    full = random_suffix(random)
    stops = await host.run([workload.add(1, full) for _ in range(build.slots + 1)])
    assert stops == [ERR_FULL]

    # Bank A frees once the retired filters are cleared, bank B holds bits
    for class_index in range(build.classes):
        if class_index != rebuilt:
            live = [d for d in host.accepted if d.opcode == OP_ADD and d.class_index == class_index]
            await host.run(rebuild_of(class_index, live, FAMILY_B))
    await bench.wait_for(lambda: bench.sweep is None, 1000, "last clear")
    assert not (await bench.write_key(FAMILY_B, random_key(random))).accepted
    write = await bench.write_key(FAMILY_A, random_key(random))
    assert write.accepted, f"bank A in use: holds {bench.holds}, families {bench.family}"
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
async def key_rotation(dut):
    """Every class rebuilt into the other family and back, with adds in between."""
    cocotb.start_soon(watchdog(dut.clk, 400000))
    random = rng(11)
    bench = await start_bench(dut, random, keys=(random_key(random), ZERO_KEY), clear_cycles=100)
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model

    adds = [workload.add() for _ in range(6 * build.classes)]
    await host.run(adds)
    live = list(host.accepted)

    for family in (FAMILY_B, FAMILY_A):
        key = random_key(random)
        write = await bench.write_key(family, key)
        assert write.accepted, f"bank {family} in use"
        await ClockCycles(dut.clk, 2)
        model.keys[family] = key

        # One batch, so that every REBUILD follows a SWAP at once
        descriptors = []
        for class_index in range(build.classes):
            keys = [d for d in live if d.class_index == class_index]
            between = [workload.add(class_index)]
            descriptors += rebuild_of(class_index, keys, family, between)
            descriptors.append(workload.add(class_index))
        host.accepted = []
        assert await host.run(descriptors) == []
        live += [d for d in host.accepted if d.opcode == OP_ADD]
        assert all(bench.family[model.map[c]] == family for c in range(build.classes))
        await bench.wait_for(lambda: bench.sweep is None, 1000, "last clear")
        other = 1 - family
        assert not any(bench.holds[f] and bench.family[f] == other
                       for f in range(build.classes + 1)), "old family still holds bits"
        dut._log.info("rotated to family %d, %d clear requests dropped", family,
                      len(bench.dropped_clears))
    assert bench.dropped_clears, "no REBUILD met a running clear"
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
async def empty_filter_retired(dut):
    """SWAP of a class that never set a bit retires its filter without a clear."""
    cocotb.start_soon(watchdog(dut.clk, 50000))
    random = rng(12)
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)))
    host = Host(bench, random)
    workload = Workload(host, random)
    model = host.model
    empty = 0
    other = bench.build.classes - 1

    keys = [workload.add(other) for _ in range(3)]
    await host.run(keys)
    retired = model.map[empty]
    first = len(bench.filter_writes)
    await host.run(rebuild_of(empty, [], FAMILY_B) + rebuild_of(other, keys, FAMILY_B))
    writes = [w[1:3] for w in bench.filter_writes[first:]]
    assert (FILTER_CLEAR, retired) not in writes, "empty filter cleared"
    assert writes[1] == (FILTER_FAMILY, retired), "REBUILD takes the empty filter at once"
    assert not bench.errors, bench.errors[:3]


# ==========================================================================
# Sets refused on parity
# ==========================================================================

def refuse(host, descriptor, number):
    """The set of the descriptor's key into filter number is refused from now on."""
    model = host.model
    family = model.family[number]
    indexes = tuple(model.hashes.filter_indexes(descriptor.suffix, descriptor.class_index,
                                                model.keys[family]))
    model.broken.add((number, indexes))
    host.bench.broken.add((number, indexes))


def repair(host):
    host.model.broken.clear()
    host.bench.broken.clear()


@cocotb.test()
async def parity_refused_sets(dut):
    """A refused set fails its ADD or INSERT with PARITY once every set of it is
    reported, and the row link and the other sets stay made."""
    cocotb.start_soon(watchdog(dut.clk, 200000))
    random = rng(13)
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)))
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build
    model = host.model
    last = build.classes - 1

    async def expect(descriptors, error):
        stops = await host.run(descriptors)
        expected = [error] if error else []
        names = [ERROR_NAMES[s] for s in stops]
        assert stops == expected, f"stops {names}, expected {[ERROR_NAMES[e] for e in expected]}"

    await host.run([workload.add() for _ in range(6)])

    # Home row ADD with commit: stopped at it, CUR_GEN kept, the record
    # linked, and an UNLINK finds it
    refused = workload.add(0, flags=FLAG_COMMIT)
    refuse(host, refused, model.map[0])
    generation = model.current_gen
    failed_before = len(bench.failed_cycles)
    await expect([refused], ERR_PARITY)
    assert model.current_gen == generation
    assert len(bench.failed_cycles) == failed_before + 1
    stop = bench.failed_cycles[-1]
    last_set = bench.set_cycles[-1]
    assert stop >= last_set + 3, f"stopped at {stop}, set taken at {last_set}"
    repair(host)
    await expect([Descriptor(OP_UNLINK, FLAG_COMMIT, 0, refused.record, ROW_NONE, ROW_NONE,
                             host.next_gen(), refused.suffix)], ERR_NONE)

    # New row ADD: the row is linked and in use, so the row unlink works and
    # a second new row ADD on it fails ROW
    row = workload.free_rows.pop()
    linked = workload.add(last, row=row, flags=FLAG_NEW_ROW, nocase=False)
    refuse(host, linked, model.map[last])
    await expect([linked], ERR_PARITY)
    assert row in model.rows_in_use
    repair(host)
    again = workload.add(last, linked.suffix, False, row, FLAG_NEW_ROW, row)
    await expect([again], ERR_ROW)
    await expect([Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, last, 0, row, ROW_NONE, 0,
                             linked.suffix)], ERR_NONE)
    assert row not in model.rows_in_use

    # A class under rebuild: the spare's set alone refused, then the live
    # filter's alone, each ADD making both sets
    keys = [workload.add(last) for _ in range(3)]
    await host.run(keys)
    await expect([Descriptor(OP_REBUILD, 0, last)], ERR_NONE)
    for spare_refused in (True, False):
        add = workload.add(last)
        refuse(host, add, model.spare if spare_refused else model.map[last])
        first = len(bench.filter_writes)
        await expect([add], ERR_PARITY)
        sets = [w for w in bench.filter_writes[first:] if w[1] == FILTER_SET]
        assert [w[2] for w in sets] == [model.map[last], model.spare], sets
        repair(host)

    # INSERT refused, then the rebuild goes on to its SWAP
    insert = Descriptor(OP_INSERT, 0, last, suffix=keys[0].suffix)
    refuse(host, insert, model.spare)
    await expect([insert], ERR_PARITY)
    repair(host)
    await expect([Descriptor(OP_INSERT, 0, last, suffix=k.suffix) for k in keys]
                 + [Descriptor(OP_SWAP, 0, last)], ERR_NONE)
    assert not bench.errors, bench.errors[:3]


@cocotb.test()
async def parity_refused_random(dut):
    """The descriptor sequence with some keys refused in every filter."""
    cocotb.start_soon(watchdog(dut.clk, 400000))
    random = rng(14)
    bench = await start_bench(dut, random, keys=(random_key(random), random_key(random)))
    host = Host(bench, random)
    workload = Workload(host, random)
    model = host.model
    filters = bench.build.classes + 1
    parity_stops = 0
    for _ in range(20):
        descriptors = [workload.step() for _ in range(12)]
        for descriptor in descriptors:
            if descriptor.opcode in (OP_ADD, OP_INSERT) and random.random() < 0.15:
                for number in range(filters):
                    refuse(host, descriptor, number)
        host.accepted = []
        stops = await host.run(descriptors)
        for descriptor in host.accepted:
            workload.note(descriptor)
        parity_stops += stops.count(ERR_PARITY)
        repair(host)
    dut._log.info("%d PARITY stops, %d descriptors done", parity_stops, model.done)
    assert parity_stops >= 5, f"{parity_stops} PARITY stops"
    assert not bench.errors, bench.errors[:3]
