# ============================================================================
# test_add_cost.py : engine cycles per ADD with a full prefetch buffer
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from command_bench import start_bench
from command_host import Host, Workload
from dmsn_tb import rng, watchdog
from engine_model import (ENGINE_IDLE, FLAG_FAMILY, FLAG_NEW_ROW, OP_ADD, OP_INSERT, OP_REBUILD,
                          OP_SWAP, Descriptor, random_key)

ADD_COST_LIMIT = 32
ADDS = 400
ROTATIONS = 12


async def start(dut, seed):
    random = rng(seed)
    bench = await start_bench(dut, random, ring_size_log2=6, tracker_ready=0.9,
                              read_latency=(2, 2), invalidate_ready=0.9, done_latency=(2, 3),
                              ring_ready=0.8, ring_latency=(8, 24),
                              keys=(random_key(random), random_key(random)))
    host = Host(bench, random)
    return bench, host, Workload(host, random)


async def run_measured(bench, host, descriptors, planned=False):
    """Run descriptors that the model accepts, one cost per descriptor.

    Cost runs from the later of the descriptor entering the buffer and the
    engine finishing the one before, to the cycle the descriptor completes.
    With planned set the model has already executed them.
    """
    first_push = len(bench.push_cycles)
    first_done = len(bench.done_cycles)
    if not planned:
        for descriptor in descriptors:
            host.model.execute(descriptor)
    assert host.model.failed == 0
    await bench.feed(descriptors)
    await bench.wait_for(lambda: bench.consumer == host.model.consumer
                         and bench.state == ENGINE_IDLE, 60000, "descriptors")
    await ClockCycles(bench.dut.clk, 4)
    host.check_effects()

    pushes = bench.push_cycles[first_push:]
    dones = bench.done_cycles[first_done:]
    assert len(pushes) == len(descriptors) and len(dones) == len(descriptors)
    costs = []
    previous = bench.done_cycles[first_done - 1]
    for push, done in zip(pushes, dones):
        start = max(push + 1, previous + 1)
        costs.append(done - start + 1)
        previous = done
    return costs


def report(dut, name, costs):
    mean = sum(costs) / len(costs)
    dut._log.info("%s max=%d mean=%.2f over %d adds", name, max(costs), mean, len(costs))
    print(f"{name} max={max(costs)} mean={mean:.2f}")
    assert max(costs) <= ADD_COST_LIMIT, f"{name} {max(costs)} above {ADD_COST_LIMIT}"


@cocotb.test()
async def back_to_back_adds(dut):
    cocotb.start_soon(watchdog(dut.clk, 100000))
    bench, host, workload = await start(dut, 10)
    build = bench.build

    # One class rebuilding, so its adds write the spare as well
    rebuilt = build.classes - 1
    await host.run([Descriptor(OP_REBUILD, 0, rebuilt)])

    # New row adds take their expected head from the model as they are drawn
    descriptors = []
    for number in range(ADDS):
        kind = number % 4
        if kind == 3 and workload.free_rows:
            descriptor = workload.add()
            bucket = host.model.hashes.bucket(descriptor.suffix, descriptor.class_index)[0]
            descriptor.row = workload.free_rows.pop()
            descriptor.flags |= FLAG_NEW_ROW
            descriptor.head = workload.link_of(bucket)
        else:
            descriptor = workload.add(rebuilt if kind == 1 else None)
        host.model.execute(descriptor)
        descriptors.append(descriptor)
    costs = await run_measured(bench, host, descriptors, planned=True)
    assert all(d.opcode == OP_ADD for d in descriptors)
    report(dut, "ADD_COST", costs)
    report(dut, "ADD_COST rebuilding class",
           [c for d, c in zip(descriptors, costs) if d.class_index == rebuilt])
    dut._log.info("build %d classes, %d slots", build.classes, build.slots)


@cocotb.test()
async def adds_around_rebuild_and_swap(dut):
    """ADD right after a REBUILD that waited for the spare's clear, ADD to the
    class under rebuild, and ADD while the retired filter clears."""
    cocotb.start_soon(watchdog(dut.clk, 200000))
    bench, host, workload = await start(dut, 12)
    build = bench.build

    live = [workload.add(c % build.classes) for c in range(4 * build.classes)]
    await host.run(live)

    after_rebuild = []
    rebuilding_class = []
    after_swap = []
    family = FLAG_FAMILY
    for rotation in range(ROTATIONS):
        retired = rotation % build.classes
        rebuilt = (rotation + 1) % build.classes
        keys = [d for d in live if d.class_index == retired]
        descriptors = [Descriptor(OP_REBUILD, family, retired)]
        descriptors += [Descriptor(OP_INSERT, 0, retired, suffix=k.suffix) for k in keys]
        descriptors.append(Descriptor(OP_SWAP, 0, retired))

        # The spare is the retired filter, still being cleared
        descriptors.append(Descriptor(OP_REBUILD, family, rebuilt))
        marks = {"after_rebuild": len(descriptors)}
        descriptors.append(workload.add(rebuilt))
        descriptors.append(workload.add(rebuilt))
        descriptors.append(workload.add(retired))
        descriptors.append(Descriptor(OP_SWAP, 0, rebuilt))
        marks["after_swap"] = len(descriptors)
        descriptors.append(workload.add(rebuilt))
        descriptors.append(workload.add(retired))

        dropped = len(bench.dropped_clears)
        costs = await run_measured(bench, host, descriptors)
        assert len(bench.dropped_clears) > dropped, "REBUILD did not meet the running clear"
        after_rebuild.append(costs[marks["after_rebuild"]])
        rebuilding_class += costs[marks["after_rebuild"]:marks["after_rebuild"] + 2]
        after_swap += costs[marks["after_swap"]:marks["after_swap"] + 2]
        live += [d for d in descriptors if d.opcode == OP_ADD]
        family ^= FLAG_FAMILY

    report(dut, "ADD_COST after REBUILD", after_rebuild)
    report(dut, "ADD_COST during rebuild", rebuilding_class)
    report(dut, "ADD_COST after SWAP", after_swap)
