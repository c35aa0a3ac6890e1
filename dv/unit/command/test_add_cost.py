# ============================================================================
# test_add_cost.py : engine cycles per ADD with a full prefetch buffer
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from command_bench import start_bench
from dmsn_tb import rng, watchdog
from engine_model import ENGINE_IDLE, FLAG_NEW_ROW, OP_ADD, OP_REBUILD, Descriptor
from command_host import Host, Workload

ADD_COST_LIMIT = 32
ADDS = 400


@cocotb.test()
async def back_to_back_adds(dut):
    cocotb.start_soon(watchdog(dut.clk, 100000))
    random = rng(10)
    bench = await start_bench(dut, random, ring_size_log2=6, tracker_ready=0.9,
                              read_latency=(2, 2), bloom_ready=0.9, invalidate_ready=0.9,
                              done_latency=(2, 3), ring_ready=0.8, ring_latency=(8, 24))
    host = Host(bench, random)
    workload = Workload(host, random)
    build = bench.build

    # One class rebuilding, so its adds write the spare as well
    rebuilt = build.classes - 1
    await host.run([Descriptor(OP_REBUILD, 0, rebuilt)])
    first_push = len(bench.push_cycles)
    first_done = len(bench.done_cycles)

    descriptors = []
    for number in range(ADDS):
        kind = number % 4
        if kind == 3 and workload.free_rows:
            base = workload.add()
            bucket = host.model.hashes.bucket(base.suffix, base.class_index)[0]
            base.row = workload.free_rows.pop()
            base.flags |= FLAG_NEW_ROW
            base.head = workload.link_of(bucket)
            host.model.execute(base)
            descriptors.append(base)
        else:
            descriptor = workload.add(rebuilt if kind == 1 else None)
            host.model.execute(descriptor)
            descriptors.append(descriptor)
    assert host.model.failed == 0
    await bench.feed(descriptors)
    await bench.wait_for(lambda: bench.consumer == host.model.consumer
                         and bench.state == ENGINE_IDLE, 60000, "adds")
    await ClockCycles(dut.clk, 4)
    host.check_effects()

    # Cost runs from the later of the descriptor entering the buffer and the
    # engine finishing the one before, to the cycle the ADD completes
    pushes = bench.push_cycles[first_push:]
    dones = bench.done_cycles[first_done:]
    assert len(pushes) == ADDS and len(dones) == ADDS
    costs = []
    previous = bench.done_cycles[first_done - 1]
    for push, done in zip(pushes, dones):
        start = max(push + 1, previous + 1)
        costs.append(done - start + 1)
        previous = done
    assert all(d.opcode == OP_ADD for d in descriptors)
    mean = sum(costs) / len(costs)
    dut._log.info("ADD_COST max=%d mean=%.2f over %d adds (build %d classes, %d slots)",
                  max(costs), mean, len(costs), build.classes, build.slots)
    print(f"ADD_COST max={max(costs)} mean={mean:.2f}")
    assert max(costs) <= ADD_COST_LIMIT, f"ADD cost {max(costs)} above {ADD_COST_LIMIT}"
