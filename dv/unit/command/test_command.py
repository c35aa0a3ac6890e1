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
                          ERR_REBUILD, ERR_RING_READ, ERROR_NAMES, FLAG_COMMIT, FLAG_NEW_ROW,
                          FLAG_ROW_UNLINK, FRONT_DRAIN_CYCLES, OP_ADD, OP_INSERT, OP_NOP,
                          OP_REBUILD, OP_SWAP, OP_UNLINK, ROW_NONE, Descriptor)

# ==========================================================================
# Tests
# ==========================================================================

@cocotb.test()
async def descriptor_sequence(dut):
    cocotb.start_soon(watchdog(dut.clk, 400000))
    random = rng(1)
    bench = await start_bench(dut, random)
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
    await expect([Descriptor(OP_UNLINK, FLAG_ROW_UNLINK, last, 0, 9, 7, 0, suffix)], ERR_HEAD)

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
