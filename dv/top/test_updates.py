# ============================================================================
# test_updates.py : command engine updates while packets are in flight
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CTRL, CTRL_ENGINE, CTRL_SCAN, CTRL_SCRUB, CUR_GEN_LO, FILTER_MAP, OLDEST_GEN_LO,
                      RING_CONSUMER, RING_ID, RING_PRODUCER, STATUS, finish, start)
from dmsn_tables import (FLAG_COMMIT, FLAG_ROW_UNLINK, OP_DELETE, OP_INSERT, OP_NOP,
                         OP_REBUILD, OP_SWAP, Signature, Table, add_descriptor, descriptor)
from test_command import (chain_signatures, check_map, embed, random_signatures,
                          rebuild_descriptors, unlink_descriptor)
from test_reset import reset_with_transfers


# ============================================================================
# Traffic and phases
# ============================================================================

class Updates:
    """Keeps packets flowing and posts descriptor batches into the traffic."""

    def __init__(self, env, rng, pool, depth=3, length=160, generation=1):
        self.env = env
        self.table = env.table
        self.random = rng
        self.pool = list(pool)
        self.depth = depth
        self.length = length
        self.generation = generation
        self.feeding = False
        self.phases = []

    async def feed(self):
        env = self.env
        self.feeding = True
        while self.feeding:
            while len(env.queue) < self.depth:
                env.send(env.traffic.beats(embed(self.random, self.pool, self.length, most=8)))
            await ClockCycles(env.dut.clk, 8)

    def start(self):
        cocotb.start_soon(self.feed())

    async def phase(self, name, images, commits=0):
        """Post a batch while packets are in flight and note what it met."""
        env = self.env
        newest = self.generation + commits
        env.generations = tuple(range(self.generation, newest + 1))
        accepted = env.packets_sent
        busy_at_post = bool(env.slots)
        await env.post(images, wait=False)
        await env.wait_ring()
        busy_at_end = bool(env.slots)
        self.generation = newest
        env.generations = (newest,)
        self.phases.append((name, busy_at_post, env.packets_sent - accepted, busy_at_end))

    def commit(self):
        return self.generation + 1

    async def wait_oldest(self, generation, limit=40000):
        """Let the packets older than a generation drain while traffic goes on."""
        env = self.env
        start_cycle = env.cycle
        while await env.read64(OLDEST_GEN_LO) < generation:
            if env.cycle - start_cycle > limit:
                raise AssertionError(f"OLDEST_GEN below {generation} after {limit} cycles")
            await ClockCycles(env.dut.clk, 20)

    async def stop(self):
        self.feeding = False
        await finish(self.env)
        env = self.env
        for name, busy_at_post, accepted, busy_at_end in self.phases:
            env.dut._log.info(f"{name}: packets in flight at post {busy_at_post}, "
                              f"{accepted} accepted meanwhile, in flight at the end "
                              f"{busy_at_end}")
        quiet = [name for name, busy_at_post, accepted, busy_at_end in self.phases
                 if not (busy_at_post and accepted and busy_at_end)]
        if quiet:
            raise AssertionError(f"phases that did not meet packets in flight: {quiet}")

    # ---------------------------------------------------------------- images

    def add(self, signature, commit=True):
        signature.add_gen = self.commit()
        row, new_row, head = self.table.add(signature)
        return add_descriptor(self.table, signature, row, new_row, head,
                              self.commit() if commit else None)

    def delete(self, signatures):
        generation = self.commit()
        images = []
        for index, signature in enumerate(signatures):
            signature.delete_gen = generation
            self.table.write_record(signature)
            last = index == len(signatures) - 1
            images.append(descriptor(OP_DELETE, FLAG_COMMIT if last else 0,
                                     signature.class_index, signature.record,
                                     generation=generation if last else 0))
        return images

    def unlink(self, signatures, commit=True):
        images = [unlink_descriptor(self.table, s, row=self.table.unlink(s)) for s in signatures]
        if commit:
            images.append(descriptor(OP_NOP, FLAG_COMMIT, generation=self.commit()))
        return images


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def every_opcode_under_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 10)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=(60, 200))
    signatures = random_signatures(70, rng, lengths=(3, 24))
    chain = chain_signatures(rng, env.build.slots)
    await env.add_through_ring(signatures + chain, generation=1)
    env.generations = (1,)

    record = len(signatures) + len(chain)
    newcomer = Signature(900, b"newcomer under load", record=record)
    overflow = Signature(901, b"XYZZY" + chain[0].data[-16:], class_index=7, record=record + 1)
    during = Signature(902, b"added mid-rebuild", record=record + 2)
    updates = Updates(env, rng, signatures + chain + [newcomer, overflow, during])
    env.saturate = True
    updates.start()
    await ClockCycles(dut.clk, 200)

    # Commit alone, ADD to a home row, ADD with a new extension row
    await updates.phase("NOP", [descriptor(OP_NOP, FLAG_COMMIT, generation=updates.commit())],
                        1)
    await updates.phase("ADD", [updates.add(newcomer)], 1)
    await updates.phase("ADD with new row", [updates.add(overflow)], 1)
    if overflow.row < env.build.buckets:
        raise AssertionError("the overflow record did not open an extension row")

    # DELETE, then UNLINK of the slots and of the emptied row once the old packets left
    leaving = [overflow, chain[1], signatures[0]]
    await updates.phase("DELETE", updates.delete(leaving), 1)
    await updates.wait_oldest(updates.generation)
    bucket = env.table.placement(chain[0])[0]
    extension = overflow.row - env.build.buckets
    images = updates.unlink(leaving, commit=False)
    head = env.table.unlink_row(bucket, extension)
    images.append(unlink_descriptor(env.table, overflow, FLAG_ROW_UNLINK | FLAG_COMMIT,
                                    extension, head, updates.commit()))
    await updates.phase("UNLINK", images, 1)

    # Rebuild of the busiest class, with an ADD between the inserts and the SWAP
    loads = env.table.class_load
    busiest = max(range(env.build.classes), key=lambda c: loads[c])
    during.class_index = busiest
    images = [descriptor(OP_REBUILD, class_index=busiest)]
    env.table.rebuild(busiest)
    for key in env.table.live_keys(busiest):
        images.append(descriptor(OP_INSERT, class_index=busiest, suffix=key))
        env.table.insert(busiest, key)
    images.append(updates.add(during))
    images.append(descriptor(OP_SWAP, class_index=busiest))
    env.table.swap()
    images.append(descriptor(OP_NOP, FLAG_COMMIT, generation=updates.generation + 2))
    await updates.phase("REBUILD, INSERT, ADD and SWAP", images, 2)

    # A second class takes the filter that the first one left as the spare
    second = max((c for c in range(env.build.classes) if c != busiest),
                 key=lambda c: loads[c])
    images = rebuild_descriptors(env.table, second)
    images.append(descriptor(OP_NOP, FLAG_COMMIT, generation=updates.commit()))
    await updates.phase("REBUILD, INSERT and SWAP into the old filter", images, 1)

    await ClockCycles(dut.clk, 300)
    await updates.stop()
    env.compare_tables()
    await check_map(env)
    generations = sorted({slot.report["generation"] for slot in env.done})
    dut._log.info(f"{len(env.done)} packets, generations {generations}, "
                  f"acceptance {env.accepted_cycles / max(env.valid_cycles, 1):.3f}")


@cocotb.test()
async def case_pair_under_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, input_pause=0.3, output_pause=0.3, latency=(60, 200))
    loose = Signature(1, b"select * from", nocase=True, class_index=6, record=0)
    exact = Signature(2, b"Select * From", class_index=6, record=1)
    again = Signature(3, b"SELECT * FROM", nocase=True, class_index=6, record=2)
    placements = [env.table.placement(s) for s in (loose, exact)]
    if placements[0][0] != placements[1][0] or placements[0][1] == placements[1][1]:
        raise AssertionError(f"the pair does not share a bucket with two fingerprints: "
                             f"{placements}")

    variants = [Signature(0, text) for text in (b"select * from", b"SELECT * FROM",
                                                 b"Select * From", b"sElEcT * fRoM",
                                                 b"Select * FROM")]
    updates = Updates(env, rng, variants, length=40, generation=0)
    updates.start()
    await ClockCycles(dut.clk, 200)

    # Both records into one row, the case-insensitive one out, then back under a new record
    await updates.phase("ADD case-sensitive", [updates.add(exact)], 1)
    await updates.phase("ADD case-insensitive", [updates.add(loose)], 1)
    await updates.phase("DELETE case-insensitive", updates.delete([loose]), 1)
    await updates.wait_oldest(updates.generation)
    await updates.phase("UNLINK case-insensitive", updates.unlink([loose]), 1)
    await updates.phase("ADD case-insensitive again", [updates.add(again)], 1)
    await updates.phase("DELETE case-sensitive", updates.delete([exact]), 1)
    await updates.wait_oldest(updates.generation)
    await updates.phase("UNLINK case-sensitive", updates.unlink([exact]), 1)
    await ClockCycles(dut.clk, 200)
    await updates.stop()
    env.compare_tables(filters=False)
    found = {sig for slot in env.done for sig, _, _ in slot.report["entries"]}
    if found != {1, 2, 3}:
        raise AssertionError(f"signatures reported {sorted(found)}, expected 1, 2 and 3")


@cocotb.test()
async def reset_mid_ring(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 12)
    env = await start(dut, input_pause=0.2, output_pause=0.2, latency=(60, 200))
    env.dram.latency_by_id[RING_ID] = 80
    signatures = random_signatures(48, rng, lengths=(4, 30))
    images = []
    for index, signature in enumerate(signatures):
        signature.record = index
        signature.add_gen = 1 + index // 8
        row, new_row, head = env.table.add(signature)
        commit = signature.add_gen if index % 8 == 7 else None
        images.append(add_descriptor(env.table, signature, row, new_row, head, commit))
    updates = Updates(env, rng, signatures)
    updates.start()
    env.generations = tuple(range(0, 7))
    await env.post(images, wait=False)

    # Reset with the ring part done, and a ring write in the first cycle after it.
    # The ring base and size are back at zero then, so the ring is one entry at
    # address zero.
    consumer = 0
    while consumer < 12:
        consumer = await env.read(RING_CONSUMER)
    if consumer >= len(images):
        raise AssertionError("the ring ran dry before the reset")
    updates.feeding = False
    env.image.write(0, descriptor(OP_NOP, FLAG_COMMIT, generation=1))
    write_taken = await reset_with_transfers(env, None, (RING_PRODUCER, 1))
    env.ring_producer = 1
    await env.write(CTRL, CTRL_SCAN | CTRL_SCRUB | CTRL_ENGINE)
    await env.wait_init()
    await env.wait_ring()
    after = {"RING_CONSUMER": await env.read(RING_CONSUMER),
             "CUR_GEN": await env.read64(CUR_GEN_LO),
             "STATUS": await env.read(STATUS),
             "FILTER_MAP": await env.read(FILTER_MAP)}
    values = await env.counters(("DESCRIPTORS_DONE", "DESCRIPTORS_FAILED"))
    dut._log.info(f"reset at descriptor {consumer}, write taken by cycle {write_taken}, "
                  f"then {after} {values}")
    want = {"RING_CONSUMER": 1, "CUR_GEN": 1, "STATUS": 0x1, "FILTER_MAP": 0x76543210}
    if after != want or values != {"DESCRIPTORS_DONE": 1, "DESCRIPTORS_FAILED": 0}:
        raise AssertionError(f"after the reset {after} {values}, expected {want}")

    # The sweep cleared every row and filter; a fresh ring adds half of the records
    env.table = Table(env.build, env.images, env.table.bases)
    env.model.table = env.table
    await env.configure()
    kept = signatures[::2]
    for signature in kept:
        signature.add_gen = 2
    updates = Updates(env, rng, signatures)
    env.generations = (1, 2)
    updates.start()
    await env.add_through_ring(kept, generation=2)
    env.generations = (2,)
    await ClockCycles(dut.clk, 600)
    await updates.stop()
    env.compare_tables()
    found = {sig for slot in env.done for sig, _, _ in slot.report["entries"]}
    wanted = {s.sig_id for s in kept}
    dut._log.info(f"{len(found)} of the {len(wanted)} records added after the reset reported")
    if not found or not found <= wanted:
        raise AssertionError(f"reported {sorted(found)} after the reset, expected only "
                             f"{sorted(wanted)}")
