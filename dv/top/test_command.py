# ============================================================================
# test_command.py : descriptor ring adds, deletes, rebuilds and swaps
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_RESTART, CTRL_SCAN, CTRL_SCRUB, CUR_GEN_LO, FILTER_MAP,
                      INT_STATUS, RING_CONSUMER, RING_ID, STATUS, finish, start)
from dmsn_tables import (FLAG_COMMIT, FLAG_NOCASE, FLAG_ROW_UNLINK, NO_ROW, OP_DELETE,
                         OP_INSERT, OP_REBUILD, OP_SWAP, OP_UNLINK, Signature, add_descriptor,
                         descriptor)

ALPHABET = b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789/._-"


def random_signatures(count, rng, first_id=1, lengths=(2, 64)):
    signatures = []
    for index in range(count):
        length = rng.randint(*lengths)
        data = bytes(rng.choice(ALPHABET) for _ in range(length))
        signatures.append(Signature(first_id + index, data, nocase=rng.random() < 0.5,
                                    group=rng.randrange(4)))
    return signatures


def embed(rng, signatures, count, filler=b" .,;:", most=6):
    parts = []
    for _ in range(rng.randint(0, most)):
        parts.append(bytes(rng.choice(filler) for _ in range(rng.randint(0, 24))))
        parts.append(rng.choice(signatures).data)
    parts.append(bytes(rng.choice(filler) for _ in range(rng.randint(0, count))))
    return b"".join(parts)


def rebuild_descriptors(table, class_index):
    images = [descriptor(OP_REBUILD, class_index=class_index)]
    table.rebuild(class_index)
    for key in table.live_keys(class_index):
        images.append(descriptor(OP_INSERT, class_index=class_index, suffix=key))
        table.insert(class_index, key)
    images.append(descriptor(OP_SWAP, class_index=class_index))
    table.swap()
    return images


async def check_map(env):
    filter_map = await env.read(FILTER_MAP)
    if filter_map != env.table.map_register():
        raise AssertionError(f"FILTER_MAP 0x{filter_map:08x} expected "
                             f"0x{env.table.map_register():08x}")


@cocotb.test()
async def ring_add_scan(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    env = await start(dut)
    signatures = random_signatures(300, rng)
    await env.add_through_ring(signatures, generation=1)
    if await env.read(CUR_GEN_LO) != 1:
        raise AssertionError("CUR_GEN not 1 after the commit")
    env.generations = (1,)
    for _ in range(60):
        env.send_segment(rng.randrange(16), embed(rng, signatures, 40),
                         groups=rng.choice((0xFFFF, 0x3, 0x5)))
    await finish(env)
    found = {sig for slot in env.done for sig, _, _ in slot.report["entries"]}
    dut._log.info(f"{len(found)} distinct signatures reported")


@cocotb.test()
async def delete_in_flight(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    env = await start(dut, latency=400)
    env.dram.latency_by_id[RING_ID] = 20
    target = Signature(9, b"delete-me-please", class_index=7)
    others = random_signatures(20, rng, first_id=100)
    await env.add_through_ring([target] + others, generation=1)
    env.generations = (1,)

    fills = []
    ring_reads = []
    cocotb.start_soon(env.watch_record(target.record, fills))
    cocotb.start_soon(env.watch_reads(env.ring_address(env.ring_producer), ring_reads))
    for index in range(40):
        env.send(env.traffic.beats(b"..." + target.data + embed(rng, others, 10, most=2)))
    while not env.done and env.packets_sent < 2:
        await ClockCycles(dut.clk, 1)
    while env.slots and env.slots[0].expected is None:
        await ClockCycles(dut.clk, 1)

    # The first packet's record fill is in flight when DELETE invalidates the line
    target.delete_gen = 2
    env.table.write_record(target)
    env.generations = (1, 2)
    await env.post([descriptor(OP_DELETE, FLAG_COMMIT, target.class_index, target.record,
                               generation=2)], wait=False)
    posted = env.cycle
    await env.wait_ring()
    completed = env.cycle
    env.generations = (2,)
    await finish(env)

    old = [s for s in env.done if s.report["generation"] == 1]
    new = [s for s in env.done if s.report["generation"] == 2]
    late = [s for s in old if s.report_cycle > posted]
    fetched = ring_reads[0][1] if ring_reads else None
    spanning = [f for f in fills if fetched is not None and f[0] < fetched
                and (f[1] is None or f[1] > completed)]
    dut._log.info(f"{len(old)} packets of generation 1 ({len(late)} reported after the "
                  f"DELETE was posted), {len(new)} of generation 2, record fills {fills}, "
                  f"DELETE fetched in cycle {fetched} and seen done by cycle {completed}")
    if not old or not new or not late:
        raise AssertionError("the delete did not meet packets in flight on both sides")
    if not spanning:
        raise AssertionError("no fill of the record was outstanding across the DELETE")


@cocotb.test()
async def rebuild_swap_under_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    signatures = random_signatures(400, rng)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0)
    env.saturate = True
    busiest = max(range(env.build.classes), key=lambda c: env.table.class_load[c])
    members = [s for s in signatures if s.class_index == busiest]
    for _ in range(30):
        env.send(env.traffic.beats(embed(rng, members, 200, most=10)))
    await ClockCycles(dut.clk, 300)

    await env.post(rebuild_descriptors(env.table, busiest), wait=False)
    for _ in range(60):
        env.send(env.traffic.beats(embed(rng, members, 200, most=10)))
    await env.wait_ring()
    for _ in range(20):
        env.send(env.traffic.beats(embed(rng, members, 200, most=10)))
    await finish(env)
    env.compare_tables()
    await check_map(env)


@cocotb.test()
async def add_after_swap(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    signatures = random_signatures(100, rng, lengths=(16, 40))
    env = await start(dut, signatures, input_pause=0.85)
    members = [s for s in signatures if s.class_index == 7]
    long_payload = (embed(rng, members, 100, most=40) * 4)[:9000]
    env.send(env.traffic.beats(long_payload))
    while env.packets_sent == 0:
        await ClockCycles(dut.clk, 10)

    newcomer = Signature(500, b"added after the swap", class_index=7, add_gen=1,
                         record=len(signatures))
    images = rebuild_descriptors(env.table, 7)
    row, new_row, head = env.table.add(newcomer)
    images.append(add_descriptor(env.table, newcomer, row, new_row, head, 1))
    env.generations = (0, 1)
    await env.post(images, wait=False)
    if not env.slots or env.slots[0].expected is not None:
        raise AssertionError("the long packet ended before the swap was posted")
    await env.wait_ring()
    env.generations = (1,)
    env.input_pause = 0.0
    for _ in range(8):
        env.send(env.traffic.beats(b"..." + newcomer.data + embed(rng, members, 30, most=2)))
    await finish(env)
    env.compare_tables()
    later = [s for s in env.done[1:] if s.report["generation"] == 1]
    if not later or not all(any(sig == 500 for sig, _, _ in s.report["entries"])
                            for s in later):
        raise AssertionError("signature added after the swap missing from later packets")


@cocotb.test()
async def refused_generation(dut):
    env = await start(dut)
    signature = Signature(41, b"all ones refused", class_index=7)
    row, new_row, head = env.table.add(signature, write=False)
    signature.add_gen = (1 << 64) - 1
    env.table.write_record(signature)
    image = add_descriptor(env.table, signature, row, new_row, head, (1 << 64) - 1)
    await env.post([image], wait=False)
    for _ in range(200):
        status = await env.read(STATUS)
        if (status >> 2) & 0x3 == 3:
            break
        await ClockCycles(dut.clk, 20)
    values = await env.counters(("DESCRIPTORS_FAILED", "DESCRIPTORS_DONE"))
    interrupts = await env.read(INT_STATUS)
    dut._log.info(f"STATUS 0x{status:x} INT_STATUS 0x{interrupts:x} {values}")
    if (status >> 4) & 0xF != 3 or values["DESCRIPTORS_FAILED"] != 1 or not interrupts & 0x2:
        raise AssertionError(f"refused generation: STATUS 0x{status:x} {values}")
    if await env.read(RING_CONSUMER) != 0:
        raise AssertionError("RING_CONSUMER moved past the failed descriptor")

    # Correct the descriptor in place and restart the engine
    signature.add_gen = 1
    env.table.write_record(signature)
    env.image.write(env.ring_address(0), add_descriptor(env.table, signature, row, new_row,
                                                         head, 1))
    await env.write(CTRL, CTRL_SCAN | CTRL_SCRUB | CTRL_ENGINE | CTRL_RESTART)
    await env.wait_ring()
    env.generations = (1,)
    env.send(env.traffic.beats(b"<" + signature.data + b">"))
    await finish(env)
    if [sig for sig, _, _ in env.done[0].report["entries"]] != [41]:
        raise AssertionError("signature from the restarted descriptor not found")


def chain_signatures(rng, count, suffix=b"/common/suffix16"):
    return [Signature(300 + index, bytes(rng.choice(b"QRSTUVWXYZ") for _ in range(3 + index))
                      + suffix, class_index=7) for index in range(count)]


def unlink_descriptor(table, signature, flags=0, row=None, head=NO_ROW, generation=0):
    if signature.nocase:
        flags |= FLAG_NOCASE
    return descriptor(OP_UNLINK, flags, signature.class_index, signature.record,
                      row, head, generation, table.class_key(signature))


@cocotb.test()
async def unlink_rows(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    env = await start(dut)
    signatures = chain_signatures(rng, 20)
    await env.add_through_ring(signatures, generation=1)
    env.compare_tables()

    # Delete the extension row's records and one home-row record
    bucket = env.table.placement(signatures[0])[0]
    extension_row = env.table.rows[bucket].next
    leaving = [s for s in signatures if s.row == extension_row] + [signatures[3]]
    images = []
    for index, signature in enumerate(leaving):
        signature.delete_gen = 2
        env.table.write_record(signature)
        commit = FLAG_COMMIT if index == len(leaving) - 1 else 0
        images.append(descriptor(OP_DELETE, commit, signature.class_index, signature.record,
                                 generation=2 if commit else 0))
    await env.post(images)
    env.generations = (2,)

    # Clear their slots, then take the empty row off the chain
    images = []
    for signature in leaving:
        images.append(unlink_descriptor(env.table, signature, row=env.table.unlink(signature)))
    head = env.table.unlink_row(bucket, extension_row - env.build.buckets)
    images.append(unlink_descriptor(env.table, leaving[0], FLAG_ROW_UNLINK | FLAG_COMMIT,
                                    extension_row - env.build.buckets, head, 3))
    await env.post(images)
    env.generations = (3,)

    # A new record with the same key takes the freed home slot
    newcomer = Signature(399, b"NEWCOMER" + b"/common/suffix16", class_index=7,
                         record=len(signatures))
    await env.add_through_ring([newcomer], generation=4)
    env.generations = (4,)
    if newcomer.row != bucket:
        raise AssertionError("host view put the newcomer outside the home row")
    env.compare_tables(filters=False)

    for start_index in range(0, 21, 4):
        batch = (signatures + [newcomer])[start_index:start_index + 4]
        env.send(env.traffic.beats(b"".join(b"<" + s.data + b">" for s in batch)))
    await finish(env)
    found = sorted(sig for slot in env.done for sig, _, _ in slot.report["entries"])
    wanted = sorted(s.sig_id for s in signatures + [newcomer] if s not in leaving)
    if found != wanted:
        raise AssertionError(f"after unlink found {found}, expected {wanted}")


@cocotb.test()
async def ring_read_error(dut):
    env = await start(dut)
    signature = Signature(42, b"behind a bad read", class_index=7)
    row, new_row, head = env.table.add(signature)
    signature.add_gen = 1
    env.table.write_record(signature)
    env.image.add_error(env.ring_address(0), 64)
    await env.post([add_descriptor(env.table, signature, row, new_row, head, 1)], wait=False)
    for _ in range(200):
        status = await env.read(STATUS)
        if (status >> 2) & 0x3 == 3:
            break
        await ClockCycles(dut.clk, 20)
    if (status >> 4) & 0xF != 4:
        raise AssertionError(f"ring read error gave STATUS 0x{status:x}")
    env.image.clear_errors()
    await env.write(CTRL, CTRL_SCAN | CTRL_SCRUB | CTRL_ENGINE | CTRL_RESTART)
    await env.wait_ring()
    env.generations = (1,)
    env.send(env.traffic.beats(b"(" + signature.data + b")"))
    await finish(env)
    if [sig for sig, _, _ in env.done[0].report["entries"]] != [42]:
        raise AssertionError("signature from the restarted descriptor not found")
