# ============================================================================
# test_rotation.py : key rotation of every class under traffic
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CHAIN_LIMIT, CUR_GEN_LO, FILTER_MAP, KEY_BASE, KEY_STATUS, OLDEST_GEN_LO,
                      RING_CONSUMER, RING_ID, STATUS, check_counters, start)
from dmsn_model import key_write_accepted
from dmsn_tables import (FAMILY_A, FAMILY_B, FLAG_COMMIT, FLAG_NOCASE, FLAG_ROW_UNLINK,
                         IDENTITY_KEY, KEY_WORDS, OP_DELETE, OP_UNLINK, Signature,
                         Table, add_descriptor, descriptor, insert_descriptor, random_key,
                         rebuild_descriptor, rebuild_images, swap_descriptor)
from test_reset import reset_with_transfers

ALPHABET = b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789/._-"
FILLER = b" .,;:=&"
RING_BATCH = 200


# ============================================================================
# Signatures and traffic
# ============================================================================

def text(rng, length):
    return bytes(rng.choice(ALPHABET) for _ in range(length))


def make_signatures(rng, build, count, first_id):
    """Random signatures for every class, plus a group that shares one class key."""
    longest = len(build.class_lengths) - 1
    suffix = text(rng, build.class_lengths[longest])
    signatures = []
    for index in range(count):
        length = rng.choice((2, 3)) if index % 12 == 0 else rng.randint(4, 40)
        signatures.append(Signature(first_id + index, text(rng, length),
                                    nocase=rng.random() < 0.5, group=rng.randrange(4)))
    for index in range(build.slots + 3):
        signatures.append(Signature(first_id + count + index, text(rng, 3 + index % 5) + suffix,
                                    nocase=False, class_index=longest))
    return signatures


class Feeder:
    """Keeps the input queue filled with stream segments and plain packets."""

    def __init__(self, env, rng, pool, depth=3, length=200):
        self.env = env
        self.random = rng
        self.pool = pool
        self.depth = depth
        self.length = length
        self.flows = min(env.build.flows, 24)
        self.tails = {}
        self.running = False
        self.sent = 0

    def payload(self):
        rng = self.random
        parts = []
        for _ in range(rng.randint(0, 5)):
            parts.append(bytes(rng.choice(FILLER) for _ in range(rng.randint(0, 20))))
            data = rng.choice(self.pool).data
            parts.append(data.swapcase() if rng.random() < 0.2 else data)
        parts.append(bytes(rng.choice(FILLER) for _ in range(rng.randint(0, 12))))
        return b"".join(parts)[:self.length]

    def packet(self):
        rng = self.random
        env = self.env
        roll = rng.random()
        if roll < 0.12:
            data = b"" if rng.random() < 0.2 else self.payload()
            env.send(env.traffic.beats(data, rng.randrange(self.flows), rng.getrandbits(32),
                                       False, rng.choice((0xFFFF, 0x5))))
            return

        # Stream segments that may split a signature across the boundary
        flow = rng.randrange(self.flows)
        data = self.tails.pop(flow, b"") + self.payload()
        if rng.random() < 0.3:
            head = rng.choice(self.pool).data
            cut = rng.randint(1, len(head) - 1)
            data += head[:cut]
            self.tails[flow] = head[cut:]
        seq = None
        if roll < 0.17 and flow in env.traffic.next_seq:
            seq = (env.traffic.next_seq[flow] + rng.randint(1, 5000)) & 0xFFFFFFFF
        env.send(env.traffic.segment(flow, data, seq=seq))

    async def run(self):
        env = self.env
        self.running = True
        while self.running:
            while len(env.queue) < self.depth:
                self.packet()
                self.sent += 1
            await ClockCycles(env.dut.clk, 8)

    def start(self):
        cocotb.start_soon(self.run())


# ============================================================================
# Rotation driver
# ============================================================================

class Rotation:
    """Host side of key rotation: ring batches, key writes and status checks."""

    def __init__(self, env, rng, signatures, spares):
        self.env = env
        self.table = env.table
        self.build = env.build
        self.random = rng
        self.live = list(signatures)
        self.spares = list(spares)
        self.deleted = []
        self.generation = 0
        self.pending = 0
        self.next_record = 0
        self.refusals = 0
        self.row_unlinks = 0
        self.late_writes = []

    # ---------------------------------------------------------------- ring

    async def post(self, images):
        """Post a batch and wait for it, with packets taking any generation it commits."""
        env = self.env
        newest = max(self.pending, self.generation)
        env.generations = tuple(range(self.generation, newest + 1))
        for start in range(0, len(images), RING_BATCH):
            await env.post(images[start:start + RING_BATCH], wait=False)
            await env.wait_ring()
        self.generation = newest
        env.generations = (self.generation,)

    async def load(self, signatures):
        for signature in signatures:
            signature.record = self.next_record
            self.next_record += 1
        self.generation = self.pending = self.generation + 1
        await self.env.add_through_ring(signatures, self.generation)
        self.env.generations = (self.generation,)

    # ---------------------------------------------------------------- updates

    def commit(self):
        self.pending = max(self.pending, self.generation) + 1
        return self.pending

    def add(self):
        signature = self.spares.pop(0)
        signature.record = self.next_record
        self.next_record += 1
        signature.add_gen = self.commit()
        row, new_row, head = self.table.add(signature)
        self.live.append(signature)
        return add_descriptor(self.table, signature, row, new_row, head, signature.add_gen)

    def extension_rows(self):
        rows = {}
        for live in self.live:
            if live.row >= self.build.buckets:
                rows.setdefault(live.row, []).append(live)
        return rows

    def delete(self, signature=None):
        # Records of the emptiest extension row go first, so that rows come off their chains
        if signature is None:
            rows = self.extension_rows()
            if rows and self.random.random() < 0.7:
                signature = self.random.choice(min(rows.values(), key=len))
            else:
                signature = self.random.choice(self.live)
        signature.delete_gen = self.commit()
        self.table.write_record(signature)
        self.live.remove(signature)
        self.deleted.append(signature)
        return descriptor(OP_DELETE, FLAG_COMMIT, signature.class_index, signature.record,
                          generation=signature.delete_gen)

    def empty_row(self):
        """DELETE of every live record of the emptiest extension row."""
        rows = self.extension_rows()
        if not rows:
            return []
        return [self.delete(signature) for signature in list(min(rows.values(), key=len))]

    def unlink(self, signature):
        flags = FLAG_NOCASE if signature.nocase else 0
        row = self.table.unlink(signature)
        return descriptor(OP_UNLINK, flags, signature.class_index, signature.record, row,
                          suffix=self.table.class_key(signature))

    def unlinks(self, oldest):
        """UNLINK of every deleted record that no packet can still report."""
        images = []
        ready = [s for s in self.deleted if s.delete_gen <= oldest]
        for signature in ready:
            self.deleted.remove(signature)
            images.append(self.unlink(signature))

            # An extension row left empty is taken off its chain
            row = signature.row
            if row >= self.build.buckets and not any(self.table.rows[row].slots):
                bucket = self.table.placement(signature)[0]
                extension = row - self.build.buckets
                head = self.table.unlink_row(bucket, extension)
                flags = FLAG_ROW_UNLINK | (FLAG_NOCASE if signature.nocase else 0)
                images.append(descriptor(OP_UNLINK, flags, signature.class_index,
                                         signature.record, extension, head,
                                         suffix=self.table.class_key(signature)))
                self.row_unlinks += 1
        return images

    async def unlink_deleted(self, limit=40000):
        """Wait until no packet can report a deleted record, then unlink them all."""
        env = self.env
        if not self.deleted:
            return
        newest = max(s.delete_gen for s in self.deleted)
        start_cycle = env.cycle
        while (oldest := await env.read64(OLDEST_GEN_LO)) < newest:
            if env.cycle - start_cycle > limit:
                raise AssertionError(f"OLDEST_GEN {oldest} below {newest} after {limit} cycles")
            await ClockCycles(env.dut.clk, 20)
        await self.post(self.unlinks(oldest))

    # ---------------------------------------------------------------- rebuild

    def plan(self, class_index, extras=0, oldest=None, inserts=True):
        """INSERT of every live key of a rebuilding class, with updates mixed in."""
        steps = []
        if inserts:
            steps = [("insert", key) for key in self.table.live_keys(class_index)]
        for _ in range(extras):
            steps.append(("add",) if self.spares and self.random.random() < 0.5 else ("delete",))
        if oldest is not None:
            steps.append(("unlink", oldest))
        self.random.shuffle(steps)
        return steps

    def apply(self, class_index, steps):
        """Images of planned steps, applied to the table in ring order."""
        images = []
        for step in steps:
            if step[0] == "insert":
                images.append(insert_descriptor(class_index, step[1]))
                self.table.insert(class_index, step[1])
            elif step[0] == "add":
                images.append(self.add())
            elif step[0] == "delete":
                images.append(self.delete())
            else:
                images += self.unlinks(step[1])
        return images

    def rebuild(self, class_index, family):
        """REBUILD and INSERTs of one class, SWAP left out."""
        images = [rebuild_descriptor(class_index, family)]
        self.table.rebuild(class_index, family)
        return images + self.apply(class_index, self.plan(class_index))

    async def rotate(self, new_bank, key, classes=None):
        """Rotate every class onto new_bank with the given key, as the host does."""
        env = self.env
        old_bank = 1 - new_bank
        status = await env.key_status()
        if status["in_use"][new_bank]:
            raise AssertionError(f"bank {'AB'[new_bank]} in use before the rotation: {status}")

        # The new key goes in while ADDs run on the old family
        adds = [self.add() for _ in range(2) if self.spares]
        newest = max(self.pending, self.generation)
        env.generations = tuple(range(self.generation, newest + 1))
        await env.post(adds, wait=False)
        want = key_write_accepted(self.table, new_bank)
        answers = await env.write_key(new_bank, key)
        if not want or not all(answers):
            env.fail(f"key write to bank {'AB'[new_bank]} answered {answers}, "
                     f"expected all OKAY")
        await env.wait_ring()
        self.generation = newest
        env.generations = (self.generation,)

        order = list(range(self.build.classes)) if classes is None else list(classes)
        self.random.shuffle(order)
        swap = []
        for position, class_index in enumerate(order):
            oldest = await env.read64(OLDEST_GEN_LO)
            extras = self.random.randint(1, 3) * (3 if self.build.classes <= 2 else 1)
            if position == 0:
                await self.behind_rebuild(class_index, new_bank)
                images = []
                steps = self.plan(class_index, extras, oldest, inserts=False)
            else:
                images = swap + [rebuild_descriptor(class_index, new_bank)]
                self.table.rebuild(class_index, new_bank)
                steps = self.plan(class_index, extras, oldest)

            # Part way through, the new bank holds bits and refuses a write. A
            # REBUILD right behind the previous SWAP waits for the retired
            # filter's clear before it gives the filter its new family.
            split = max(1, len(steps) // 2)
            await self.post(images + self.apply(class_index, steps[:split]))
            await env.check_key_status(f"in the rebuild of class {class_index}"
                                       f"{' behind a swap' if swap else ''}")
            await self.refused_write(new_bank)
            await self.post(self.apply(class_index, steps[split:]))

            retired = self.table.map[class_index]
            self.table.swap()
            swap = [swap_descriptor(class_index)]
            if position == len(order) - 1:
                await self.last_swap(class_index, old_bank, retired)
            elif self.random.random() < 0.5:
                await self.post(swap)
                await env.check_key_status(f"after the swap of class {class_index}",
                                           settle=(retired,))
                swap = []

    async def behind_rebuild(self, class_index, bank):
        """First REBUILD of a rotation behind an ordinary rebuild, with a key word written late.

        The REBUILD waits for the clear of the filter that the ordinary
        rebuild retired, while its INSERTs sit prefetched behind it. One word
        of the new key is written then: a write taken before the first INSERT
        starts has every INSERT hashed again with it, and a refused one
        changes nothing, so the table takes the INSERTs after the answer.
        """
        env = self.env
        table = self.table
        warm = self.random.choice([c for c in range(self.build.classes) if c != class_index])
        images = rebuild_images(table, warm, table.family[table.map[warm]])
        warmed = len(images)
        table.rebuild(class_index, bank)
        keys = table.live_keys(class_index)
        images.append(rebuild_descriptor(class_index, bank))
        images += [insert_descriptor(class_index, key) for key in keys]
        base = env.ring_producer
        await env.post(images, wait=False)
        while (await env.read(RING_CONSUMER) - base) & 0xFFFF < warmed:
            pass

        index = self.random.randrange(2 * max(self.build.class_lengths))
        word = table.keys[bank][index] ^ (1 << self.random.randrange(28))
        answers = await env.write_key(bank, [word], index)
        for key in keys:
            table.insert(class_index, key)
        await env.wait_ring()
        self.late_writes.append(answers[0])
        env.dut._log.info(f"key word {index} of bank {'AB'[bank]} written behind the REBUILD "
                          f"of class {class_index} {'taken' if answers[0] else 'refused'}")
        await env.check_key_status(f"after the first INSERTs of class {class_index}")

    async def refused_write(self, bank):
        env = self.env
        if key_write_accepted(self.table, bank):
            return
        index = self.random.randrange(KEY_WORDS)
        word = self.table.keys[bank][index] ^ (1 << self.random.randrange(28))
        answers = await env.write_key(bank, [word], index)
        if answers != [False]:
            env.fail(f"key word {index} of bank {'AB'[bank]} in use answered OKAY")

    async def last_swap(self, class_index, old_bank, retired):
        """Post the last SWAP and write the old bank until it is taken.

        Each write is checked against KEY_STATUS read around it: a write while
        the status still shows the bank in use afterwards must be refused, and
        one made after the status showed it free must be taken.
        """
        env = self.env
        await env.post([swap_descriptor(class_index)], wait=False)
        word = self.random.getrandbits(28)
        start_cycle = env.cycle
        refused = 0
        while True:
            before = await env.key_status()
            answers = await env.write_key(old_bank, [word], 0)
            after = await env.key_status()
            for status in (before, after):
                self.consistent(status)
            if answers == [True] and after["in_use"][old_bank]:
                env.fail(f"bank {'AB'[old_bank]} write taken while KEY_STATUS shows it in use "
                         f"(0x{after['value']:08x})")
            if answers == [False] and not before["in_use"][old_bank]:
                env.fail(f"bank {'AB'[old_bank]} write refused after KEY_STATUS showed it "
                         f"free (0x{before['value']:08x})")
            if answers == [True]:
                break
            refused += 1
            if env.cycle - start_cycle > 20000:
                raise AssertionError(f"bank {'AB'[old_bank]} still refused writes "
                                     f"{env.cycle - start_cycle} cycles after the last SWAP")
        env.dut._log.info(f"bank {'AB'[old_bank]} refused {refused} writes after the last SWAP "
                          f"was posted, taken after {env.cycle - start_cycle} cycles")
        if not refused:
            env.fail(f"bank {'AB'[old_bank]} was never seen refusing after the last SWAP")
        self.refusals += refused
        await env.wait_ring()
        env.generations = (self.generation,)
        await env.check_key_status("after the last swap", settle=(retired,))

    def consistent(self, status):
        """A filter of a family that holds bits puts its bank in use."""
        for bank in (FAMILY_A, FAMILY_B):
            holding = [f for f in range(self.build.filters)
                       if status["holds"][f] and status["family"][f] == bank]
            if holding and not status["in_use"][bank]:
                self.env.fail(f"KEY_STATUS 0x{status['value']:08x}: filters {holding} of "
                              f"family {'AB'[bank]} hold bits with the bank not in use")


def reached(seen, want, retired):
    """KEY_STATUS equals a table state, the retired filter perhaps still clearing."""
    if seen["family"] != want["family"]:
        return False
    for physical, holds in enumerate(seen["holds"]):
        if holds != want["holds"][physical] and not (holds and physical == retired):
            return False
    return True


async def check_map(env):
    seen = await env.read(FILTER_MAP)
    if seen != env.table.map_register():
        env.fail(f"FILTER_MAP 0x{seen:08x} expected 0x{env.table.map_register():08x}")


async def stop(env, feeder):
    """Stop the feeder, drain and check every report and the counters."""
    feeder.running = False
    await env.drain()
    env.check()
    if env.packets_checked != env.packets_sent:
        raise AssertionError(f"{env.packets_checked} reports for {env.packets_sent} packets")
    values = await env.counters()
    await check_counters(env, values)


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def rotate_all_classes(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 40)
    env = await start(dut, input_pause=0.1, output_pause=0.2, latency=(60, 200),
                      watchdog_cycles=1500000)
    env.dram.latency_by_id[RING_ID] = (20, 60)
    build = env.build
    count = 60 if build.classes > 2 else 30
    signatures = make_signatures(rng, build, count, 1)
    spares = [Signature(5000 + index, text(rng, rng.randint(4, 24)), nocase=rng.random() < 0.5)
              for index in range(24)]
    rotation = Rotation(env, rng, signatures, spares)

    # A random key in bank A before any signature, then the load
    await env.check_key_status("after reset")
    answers = await env.write_key(FAMILY_A, random_key(rng))
    if not all(answers):
        raise AssertionError(f"key write to bank A after reset answered {answers}")
    await rotation.load(signatures)
    await env.check_key_status("after the load")
    env.compare_tables()

    feeder = Feeder(env, rng, signatures + spares)
    feeder.start()
    await ClockCycles(dut.clk, 300)

    # A to B, then back to a new key in A
    await rotation.rotate(FAMILY_B, random_key(rng))
    env.compare_tables()
    await check_map(env)
    await ClockCycles(dut.clk, 2000)
    rest = [rng.getrandbits(28) for _ in range(KEY_WORDS - 1)]
    answers = await env.write_key(FAMILY_A, rest, 1)
    if not all(answers):
        env.fail(f"rest of the new bank A key answered {answers}")
    await rotation.rotate(FAMILY_A, env.table.keys[FAMILY_A])

    # The random updates need not empty a row, so the emptiest one is emptied
    # here and the unlink of an extension row is reached in every run
    await rotation.post(rotation.empty_row())
    await rotation.unlink_deleted()

    await ClockCycles(dut.clk, 2000)
    await stop(env, feeder)
    env.compare_tables()
    await check_map(env)
    await env.check_key_status("at the end")
    env.check()
    found = {sig for slot in env.done for sig, _, _ in slot.report["entries"]}
    dut._log.info(f"{len(env.done)} packets, {len(found)} signatures reported, "
                  f"{rotation.refusals} refused writes after the last SWAPs, "
                  f"{rotation.row_unlinks} rows unlinked, generation {rotation.generation}")
    if not rotation.row_unlinks:
        env.fail("no extension row was emptied and unlinked")
    env.check()
    if len(found) < len(signatures) // 2:
        raise AssertionError(f"only {len(found)} distinct signatures reported")


@cocotb.test()
async def reset_mid_rotation(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 41)
    env = await start(dut, input_pause=0.1, output_pause=0.2, latency=(60, 200),
                      watchdog_cycles=1500000)
    build = env.build
    count = 40 if build.classes > 2 else 24
    signatures = make_signatures(rng, build, count, 1)
    rotation = Rotation(env, rng, signatures, [])
    await env.write_key(FAMILY_A, random_key(rng))
    await rotation.load(signatures)
    feeder = Feeder(env, rng, signatures)
    feeder.start()
    await ClockCycles(dut.clk, 200)

    # Bank B and the rebuild of every class, reset after the first swap
    answers = await env.write_key(FAMILY_B, random_key(rng))
    if not all(answers):
        raise AssertionError(f"key write to bank B answered {answers}")
    images = []
    states = [(env.table.key_status(), None)]
    first_swap = None
    for class_index in rng.sample(range(build.classes), build.classes):
        for image in rotation.rebuild(class_index, FAMILY_B):
            images.append(image)
            states.append((env.table.key_status(), None))
        retired = env.table.map[class_index]
        images.append(swap_descriptor(class_index))
        env.table.swap()
        states.append((env.table.key_status(), retired))
        if first_swap is None:
            first_swap = len(images)
    base = env.ring_producer
    await env.post(images, wait=False)
    while True:
        consumer = (await env.read(RING_CONSUMER) - base) & 0xFFFF
        if consumer >= first_swap + 2:
            break
    if consumer >= len(images):
        raise AssertionError("the ring ran dry before the reset")
    status = await env.key_status()
    engine = await env.read(STATUS)
    dut._log.info(f"reset at descriptor {consumer} of {len(images)} (first class done at "
                  f"{first_swap}), STATUS 0x{engine:x}, KEY_STATUS 0x{status['value']:08x}, "
                  f"{len(env.slots)} packets in flight")
    if not env.slots:
        env.fail("no packet in flight at the reset")
    rotation.consistent(status)
    if not any(reached(status, want, retired) for want, retired in states[consumer:]):
        env.fail(f"KEY_STATUS 0x{status['value']:08x} before the reset matches no state the "
                 f"ring reaches from descriptor {consumer} on")
    env.check()

    # A key word written in the first cycle after the reset is taken in the sweep
    feeder.running = False
    word = rng.getrandbits(28) | 1
    taken = await reset_with_transfers(env, None, (KEY_BASE[FAMILY_A] + 4, word))
    during = await env.key_status()
    await env.wait_init()
    dut._log.info(f"key write after reset taken in cycle {taken}, KEY_STATUS in the sweep "
                  f"0x{during['value']:08x}")
    if during["value"] != 0:
        env.fail(f"KEY_STATUS 0x{during['value']:08x} in the initialization sweep")

    # Fresh host view: bank A the zero key but for that word, bank B the zero key
    env.table = Table(build, env.images, env.table.bases)
    env.model.table = env.table
    env.table.set_key(FAMILY_A, 1, word)
    await env.configure()
    for register, want in ((CUR_GEN_LO, 0), (FILTER_MAP, env.table.map_register()),
                           (CHAIN_LIMIT, 4), (KEY_STATUS, 0)):
        seen = await env.read(register)
        if seen != want:
            env.fail(f"register 0x{register:03x} reads 0x{seen:x} after reset, "
                     f"expected 0x{want:x}")
    if env.table.keys[FAMILY_B] != list(IDENTITY_KEY):
        raise AssertionError("host view of bank B is not the zero key")

    # Reload through the ring, compare, then move every class onto bank B
    for signature in signatures:
        signature.add_gen = 0
        signature.delete_gen = (1 << 64) - 1
    rotation = Rotation(env, rng, signatures, [])
    await rotation.load(signatures)
    await env.check_key_status("after the reload")
    env.compare_tables()
    feeder = Feeder(env, rng, signatures)
    feeder.start()
    await ClockCycles(dut.clk, 200)
    for class_index in range(build.classes):
        images = rotation.rebuild(class_index, FAMILY_B)
        retired = env.table.map[class_index]
        images.append(swap_descriptor(class_index))
        env.table.swap()
        await rotation.post(images)
        await env.check_key_status(f"after the swap of class {class_index}", settle=(retired,))
    await ClockCycles(dut.clk, 300)
    await stop(env, feeder)
    env.compare_tables()
    await check_map(env)
    found = {sig for slot in env.done for sig, _, _ in slot.report["entries"]}
    dut._log.info(f"{len(env.done)} packets after the reset, {len(found)} signatures reported")
    if len(found) < len(signatures) // 2:
        raise AssertionError(f"only {len(found)} distinct signatures reported after the reset")
