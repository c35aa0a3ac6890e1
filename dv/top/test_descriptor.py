# ============================================================================
# test_descriptor.py : descriptor field checks and failure recovery
# ============================================================================

import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles

from dmsn_env import (CAUSE_DESCRIPTOR_FAILED, CTRL, CTRL_ENGINE, CTRL_RESTART, CTRL_SCAN, CTRL_SCRUB,
                      CUR_GEN_LO, ENGINE_STOPPED, FILTER_MAP, INT_ENABLE, INT_STATUS,
                      RING_CONSUMER, STATUS, start)
from dmsn_model import (ERR_CLASS, ERR_FLAGS, ERR_GENERATION, ERR_HEAD, ERR_OPCODE,
                        ERR_RING_READ, ERR_ROW, ERROR_NAMES, descriptor_error)
from dmsn_tables import (ALL_ONES, FLAG_COMMIT, FLAG_NEW_ROW, FLAG_NOCASE, FLAG_ROW_UNLINK,
                         NO_ROW, OP_ADD, OP_DELETE, OP_INSERT, OP_NOP, OP_REBUILD, OP_SWAP,
                         OP_UNLINK, Signature, add_descriptor, descriptor)

SUFFIX = b"/common/suffix16"
LETTERS = b"abcdefghijklmnopqrstuvwxyz"


@dataclasses.dataclass
class Case:
    name: str
    image: bytes
    intended: int
    fix: object = None
    probes: tuple = ()
    rows: tuple = ()
    read_error: bool = False
    effect: object = None


# ============================================================================
# Failure checker
# ============================================================================

class Checker:
    """Posts one descriptor at a time and checks the engine against the model."""

    def __init__(self, env, seed):
        self.env = env
        self.table = env.table
        self.build = env.build
        self.random = random.Random(seed)
        self.generation = 0
        self.failed = 0
        self.done = 0
        self.next_record = 2000
        self.chain = []
        self.others = []
        self.created = []
        self.outcomes = []
        self.recoveries = 0

    # ---------------------------------------------------------------- setup

    async def setup(self):
        """Twenty records on one bucket's chain and a few others, added at generation 1."""
        env = self.env
        self.chain = [Signature(300 + index, self.text(4 + index) + SUFFIX, class_index=7,
                                record=index) for index in range(20)]
        self.others = [Signature(400 + index, self.text(length), nocase=index % 2 == 1,
                                 record=20 + index)
                       for index, length in enumerate((2, 3, 5, 7, 9, 13, 20, 33))]
        await env.add_through_ring(self.chain + self.others, generation=1)
        self.generation = 1
        self.done = len(self.chain + self.others)
        env.generations = (1,)
        await env.write(INT_ENABLE, CAUSE_DESCRIPTOR_FAILED)

    def text(self, length):
        return bytes(self.random.choice(LETTERS) for _ in range(length))

    def fresh(self, class_index=None, chained=False):
        """A new record in DRAM that no bucket row names yet."""
        data = self.text(6) + SUFFIX if chained else b"new-" + self.text(10)
        signature = Signature(self.next_record, data, class_index=class_index,
                              record=self.next_record)
        if signature.class_index is None:
            signature.class_index = self.table.choose_class(len(data))
        self.next_record += 1
        self.table.write_record(signature)
        self.created.append(signature)
        return signature

    @property
    def bucket(self):
        return self.table.placement(self.chain[0])[0]

    @property
    def extension(self):
        return self.table.rows[self.bucket].next - self.build.buckets

    def alias(self, row):
        """A row number past the build's rows that wraps onto the given absolute row."""
        return row - self.build.buckets + (1 << self.build.row_bits)

    def in_extension(self):
        return [s for s in self.chain if s.row == self.build.buckets + self.extension][0]

    # ---------------------------------------------------------------- images

    def keyed(self, signature, flags=0, row=NO_ROW, head=NO_ROW, class_index=None,
              opcode=OP_ADD, generation=0):
        """Descriptor image that carries a signature's record, key and case flag."""
        if signature.nocase:
            flags |= FLAG_NOCASE
        return descriptor(opcode, flags,
                          signature.class_index if class_index is None else class_index,
                          signature.record, row, head, generation,
                          self.table.class_key(signature))

    def fix_add(self, signature, plan=None):
        def fix(generation):
            row, new_row, head = self.table.add(signature, plan=plan)
            return add_descriptor(self.table, signature, row, new_row, head, generation)
        return fix

    # ---------------------------------------------------------------- one case

    async def run(self, case):
        env = self.env
        code = descriptor_error(self.table, case.image, self.generation, case.read_error)
        if code != case.intended:
            message = (f"model gives {ERROR_NAMES[code]}, the case was written for "
                       f"{ERROR_NAMES[case.intended]}")
            if not self.recoveries:
                raise AssertionError(f"{case.name}: {message}")

            # A reset after an earlier failing case took every extension row out of use
            env.dut._log.warning(f"{case.name}: not run, {message} after a reset")
            self.outcomes.append((case.name, [f"not run after a reset, {message}"]))
            return
        problems = []
        index = env.ring_producer
        if case.read_error:
            env.image.add_error(env.ring_address(index), 64)
        trailer = descriptor(OP_NOP, FLAG_COMMIT, generation=self.generation + 2)
        await env.post([case.image, trailer], wait=False)
        status = await env.wait_stopped()

        # Expected when the descriptor fails
        stopped = (status >> 2) & 0x3 == ENGINE_STOPPED
        if code:
            if stopped:
                first, status = status, await env.read(STATUS)
                if not first >> 4 & 0xF:
                    env.dut._log.warning(f"{case.name}: STATUS 0x{first:x} stopped with no "
                                         f"error, then 0x{status:x}")
            error = (status >> 4) & 0xF
            if not stopped or error != code:
                problems.append(f"STATUS 0x{status:x} (state {(status >> 2) & 0x3}, error "
                                f"{ERROR_NAMES.get(error, error)}), expected stopped with "
                                f"{ERROR_NAMES[code]}")
            await self.expect_register(problems, RING_CONSUMER, index)
            seen = await self.expect_register(problems, CUR_GEN_LO, self.generation)
            await self.expect_register(problems, FILTER_MAP, self.table.map_register())
            self.failed += 1
            await self.expect_counters(problems)
            await self.expect_interrupt(problems)
        else:
            self.done += 2
            self.generation += 2
            healthy = await self.settled(problems, status)
            if case.effect:
                case.effect()
                self.table.dirty_rows.clear()
                self.table.dirty_filters.clear()
            if case.image[0] == OP_SWAP:
                await self.cleared(problems, self.table.spare)

        # Tables as the model holds them
        probes = list(case.probes) + self.chain[:1] + self.others[:2]
        await self.scan(problems, probes, case.rows, seen if code else self.generation)

        # A failing descriptor that ran may have changed the tables, so the block
        # is reset and reloaded. One that stopped the engine is corrected in place.
        if code:
            healthy = stopped and await self.restart(problems, index, case)
        env.dut._log.info(f"{case.name}: {ERROR_NAMES[code]}, "
                          f"{'; '.join(problems) if problems else 'as expected'}")
        self.outcomes.append((case.name, problems))
        if not healthy:
            await self.recover()

    async def expect_register(self, problems, address, want):
        seen = await self.env.read(address)
        if seen != want:
            problems.append(f"register 0x{address:03x} reads 0x{seen:x}, expected 0x{want:x}")
        return seen

    async def cleared(self, problems, physical, limit=2000):
        """Wait for the background clear of a retired filter."""
        start = self.env.cycle
        while (await self.env.key_status())["holds"][physical]:
            if self.env.cycle - start > limit:
                problems.append(f"filter {physical} still holds bits {limit} cycles after SWAP")
                return
            await ClockCycles(self.env.dut.clk, 10)

    async def expect_counters(self, problems):
        values = await self.env.counters(("DESCRIPTORS_DONE", "DESCRIPTORS_FAILED"))
        want = {"DESCRIPTORS_DONE": self.done, "DESCRIPTORS_FAILED": self.failed}
        if values != want:
            problems.append(f"counters {values}, expected {want}")

    async def expect_interrupt(self, problems):
        env = self.env
        status = await env.read(INT_STATUS)
        irq = int(env.dut.irq.value)
        if not status & CAUSE_DESCRIPTOR_FAILED or not irq:
            problems.append(f"INT_STATUS 0x{status:x} irq {irq} after the failure")
        await env.write(INT_STATUS, CAUSE_DESCRIPTOR_FAILED)
        status = await env.read(INT_STATUS)
        if status & CAUSE_DESCRIPTOR_FAILED or int(env.dut.irq.value):
            problems.append(f"INT_STATUS 0x{status:x} after clearing the cause")

    async def settled(self, problems, status):
        """Check that the ring ran dry, and return whether it did."""
        emptied = await self.env.read(RING_CONSUMER) == self.env.ring_producer
        if (status >> 4) & 0xF or not emptied:
            problems.append(f"STATUS 0x{status:x} with the ring not emptied")
        await self.expect_register(problems, CUR_GEN_LO, self.generation)
        await self.expect_counters(problems)
        return emptied and not (status >> 4) & 0xF

    async def scan(self, problems, probes, rows=(), generation=None):
        # Packets take the generation that the block reports, so that a wrong
        # commit shows once, in the CUR_GEN check, and not in every report.
        env = self.env
        env.generations = (self.generation if generation is None else generation,)
        try:
            env.compare_tables(extra_rows=[r for r in rows if r < self.build.rows])
        except AssertionError:
            pass
        env.send(env.traffic.beats(b"".join(b"<" + s.data + b">" for s in probes)))
        try:
            await env.drain(limit=20000)
        except AssertionError as error:
            env.errors.append(str(error))
        problems += env.errors[:3]
        env.errors = []

    async def restart(self, problems, index, case):
        """Correct the descriptor in place and restart the engine on it."""
        env = self.env
        env.image.clear_errors()
        generation = self.generation + 1
        fix = case.fix(generation) if case.fix else descriptor(OP_NOP, FLAG_COMMIT,
                                                                generation=generation)
        env.image.write(env.ring_address(index), fix)
        await env.write(CTRL, CTRL_SCAN | CTRL_SCRUB | CTRL_ENGINE | CTRL_RESTART)
        status = await env.wait_stopped()
        self.done += 2
        self.generation += 2
        return await self.settled(problems, status)

    async def recover(self):
        """Reset the block and reload the host view after a failed case."""
        env = self.env
        self.recoveries += 1
        await env.reset()
        await env.configure()
        await env.write(INT_ENABLE, CAUSE_DESCRIPTOR_FAILED)
        self.failed = self.done = 0
        table = self.table
        if table.map != list(range(self.build.classes)):
            raise AssertionError("a swap has moved a class off its reset filter")
        table.dirty_rows = {row for row, r in enumerate(table.rows)
                            if any(r.slots) or r.next is not None}
        table.dirty_filters = set(range(self.build.classes))
        await env.backdoor()
        if self.generation:
            await env.post([descriptor(OP_NOP, FLAG_COMMIT, generation=self.generation)])
            self.done = 1
        if table.rebuilding is not None:
            keys = table.live_keys(table.rebuilding)
            await env.post([descriptor(OP_REBUILD, class_index=table.rebuilding)]
                           + [descriptor(OP_INSERT, class_index=table.rebuilding, suffix=key)
                              for key in keys])
            self.done += 1 + len(keys)

    async def finish(self):
        env = self.env
        problems = []
        await self.scan(problems, self.chain + self.others + self.created)
        self.outcomes.append(("final scan", problems))
        failing = [(name, p) for name, p in self.outcomes if p]
        for name, case_problems in failing:
            env.dut._log.error(f"case {name}: {case_problems[0]}")
        if failing:
            raise AssertionError(f"{len(failing)} of {len(self.outcomes)} cases differ, first "
                                 f"{failing[0][0]}: {failing[0][1][0]}")


async def checker(dut, seed_offset):
    env = await start(dut, latency=(20, 80), watchdog_cycles=2000000)
    check = Checker(env, cocotb.RANDOM_SEED + seed_offset)
    await check.setup()
    return check


# ============================================================================
# Tests
# ============================================================================

@cocotb.test()
async def flag_checks(dut):
    check = await checker(dut, 0)
    build = check.build

    # Flag bits 4 to 7, on ADD and on NOP
    for bit in range(4, 8):
        signature = check.fresh()
        await check.run(Case(f"ADD with flag bit {bit}",
                             check.keyed(signature, flags=1 << bit), ERR_FLAGS,
                             check.fix_add(signature), (signature,)))
    await check.run(Case("NOP with flag bit 7", descriptor(OP_NOP, 0x80 | FLAG_COMMIT,
                                                           generation=check.generation + 1),
                         ERR_FLAGS))

    # New row off ADD, and on ADD with the home row
    member = check.chain[0]
    for opcode in (OP_NOP, OP_DELETE, OP_UNLINK, OP_REBUILD, OP_INSERT, OP_SWAP):
        await check.run(Case(f"new row on opcode {opcode}",
                             check.keyed(member, FLAG_NEW_ROW, row=5, opcode=opcode),
                             ERR_FLAGS))
    signature = check.fresh()
    await check.run(Case("ADD with new row and row 0xFFFF",
                         check.keyed(signature, FLAG_NEW_ROW, row=NO_ROW), ERR_FLAGS,
                         check.fix_add(signature), (signature,)))

    # Row unlink off UNLINK, and on UNLINK with the home row
    signature = check.fresh()
    await check.run(Case("ADD with row unlink", check.keyed(signature, FLAG_ROW_UNLINK),
                         ERR_FLAGS, check.fix_add(signature), (signature,)))
    for opcode in (OP_NOP, OP_DELETE, OP_REBUILD, OP_INSERT, OP_SWAP):
        await check.run(Case(f"row unlink on opcode {opcode}",
                             check.keyed(member, FLAG_ROW_UNLINK, row=check.extension,
                                       opcode=opcode), ERR_FLAGS))
    holder = check.in_extension()
    await check.run(Case("UNLINK with row unlink and row 0xFFFF",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=NO_ROW), ERR_FLAGS,
                         probes=(holder,)))

    # New row and row unlink together on ADD and UNLINK
    signature = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row and row unlink",
                         check.keyed(signature, FLAG_NEW_ROW | FLAG_ROW_UNLINK, row=1,
                                   head=check.extension), ERR_FLAGS,
                         probes=(signature,), rows=(build.buckets + 1,)))
    await check.run(Case("UNLINK with new row and row unlink",
                         check.keyed(holder, FLAG_NEW_ROW | FLAG_ROW_UNLINK,
                                   row=check.extension), ERR_FLAGS, probes=(holder,)))
    await check.finish()


@cocotb.test()
async def row_checks(dut):
    check = await checker(dut, 1)
    build = check.build
    limit = build.extension_rows

    # ADD to a named row at and past the build's extension rows
    for row in (limit, limit + 1, 0xFFFE):
        signature = check.fresh()
        await check.run(Case(f"ADD to row 0x{row:x}", check.keyed(signature, row=row), ERR_ROW,
                             check.fix_add(signature), (signature,)))
    signature = check.fresh()
    home = check.table.placement(signature)[0]
    await check.run(Case("ADD to a row that wraps onto the home row",
                         check.keyed(signature, row=check.alias(home)), ERR_ROW,
                         check.fix_add(signature), (signature,), (home,)))

    # ADD with new row, the row or the expected head out of range
    link = check.extension
    signature = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row to row 0x400",
                         check.keyed(signature, FLAG_NEW_ROW, row=limit, head=link), ERR_ROW,
                         check.fix_add(signature), (signature,)))
    for head in (limit, check.alias(build.buckets + link), 0xFFFE):
        signature = check.fresh(7, chained=True)
        await check.run(Case(f"ADD with new row and head 0x{head:x}",
                             check.keyed(signature, FLAG_NEW_ROW, row=1, head=head), ERR_ROW,
                             check.fix_add(signature), (signature,),
                             (build.buckets + 1, check.bucket)))

    # UNLINK of a slot in a row out of range, one wrapping onto the holder's row
    holder = check.in_extension()
    for row in (limit, check.alias(holder.row), 0xFFFE):
        await check.run(Case(f"UNLINK in row 0x{row:x}", check.keyed(holder, row=row,
                                                                   opcode=OP_UNLINK),
                             ERR_ROW, probes=(holder,), rows=(holder.row,)))

    # UNLINK of a row, the row or the expected head out of range
    for row in (limit, check.alias(build.buckets + link), 0xFFFE):
        await check.run(Case(f"row unlink of row 0x{row:x}",
                             check.keyed(holder, FLAG_ROW_UNLINK, row=row, opcode=OP_UNLINK),
                             ERR_ROW, probes=(holder,), rows=(check.bucket,)))
    for head in (limit, check.alias(check.bucket), 0xFFFE):
        await check.run(Case(f"row unlink with head 0x{head:x}",
                             check.keyed(holder, FLAG_ROW_UNLINK, row=link, head=head,
                                       opcode=OP_UNLINK),
                             ERR_ROW, probes=(holder,), rows=(check.bucket,)))

    # The last extension row is accepted
    signature = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row to the last row",
                         check.keyed(signature, FLAG_NEW_ROW, row=limit - 1, head=link), 0,
                         effect=lambda: check.table.add(signature, plan=(limit - 1, True, link)),
                         probes=(signature,)))
    await check.finish()


@cocotb.test()
async def class_checks(dut):
    check = await checker(dut, 2)
    build = check.build
    member = check.chain[0]
    for class_index in (build.classes, 0xFF):
        signature = check.fresh()
        await check.run(Case(f"ADD of class {class_index}",
                             check.keyed(signature, class_index=class_index), ERR_CLASS,
                             check.fix_add(signature), (signature,)))
        for opcode in (OP_UNLINK, OP_REBUILD, OP_INSERT, OP_SWAP):
            await check.run(Case(f"opcode {opcode} of class {class_index}",
                                 check.keyed(member, class_index=class_index, opcode=opcode),
                                 ERR_CLASS, probes=(member,)))
    await check.finish()


@cocotb.test()
async def code_order(dut):
    check = await checker(dut, 3)
    build = check.build
    limit = build.extension_rows
    member = check.chain[0]
    holder = check.in_extension()
    link = check.extension
    current = check.generation

    cases = [
        ("read error and opcode 9", descriptor(9, 0xF0), ERR_RING_READ, True),
        ("opcode 7 and flag bit 4", descriptor(7, 0x10), ERR_OPCODE, False),
        ("opcode 0xFF, class 0xFF and an old commit",
         descriptor(0xFF, FLAG_COMMIT, 0xFF, generation=current), ERR_OPCODE, False),
        ("flag bit 5 and an old commit",
         descriptor(OP_NOP, 0x20 | FLAG_COMMIT, generation=current), ERR_FLAGS, False),
        ("row unlink on UNLINK of the home row and class 9",
         check.keyed(holder, FLAG_ROW_UNLINK, class_index=9, opcode=OP_UNLINK), ERR_FLAGS, False),
        ("new row with row 0xFFFF and head 0x7D0",
         check.keyed(member, FLAG_NEW_ROW, head=2000), ERR_FLAGS, False),
        ("flag bit 6 and REBUILD during a rebuild", None, ERR_FLAGS, False),
        ("commit of all ones and class 8",
         check.keyed(member, FLAG_COMMIT, class_index=build.classes, generation=ALL_ONES),
         ERR_GENERATION, False),
        ("old commit and SWAP without a rebuild", None, ERR_GENERATION, False),
        ("class 8 and row 0x400", check.keyed(member, class_index=build.classes, row=limit),
         ERR_CLASS, False),
        ("class 8 and INSERT without a rebuild",
         check.keyed(member, class_index=build.classes, opcode=OP_INSERT), ERR_CLASS, False),
        ("row 0x400 and a wrong head",
         check.keyed(member, FLAG_NEW_ROW, row=limit, head=5), ERR_ROW, False),
        ("row 0x7D0 and a record that no slot holds",
         check.keyed(check.fresh(7, chained=True), row=2000, opcode=OP_UNLINK), ERR_ROW, False),
        ("head 0x400 and row unlink of a row off the chain",
         check.keyed(holder, FLAG_ROW_UNLINK, row=link + 1, head=limit, opcode=OP_UNLINK),
         ERR_ROW, False),
    ]
    for name, image, intended, read_error in cases:
        if intended == ERR_GENERATION and image is None:
            image = descriptor(OP_SWAP, FLAG_COMMIT, 1, generation=check.generation)
        elif image is None:
            # A rebuild in progress on class 0, so the second REBUILD also faults
            await check.env.post([descriptor(OP_REBUILD, class_index=0)])
            check.table.rebuild(0)
            for key in check.table.live_keys(0):
                await check.env.post([descriptor(OP_INSERT, class_index=0, suffix=key)])
                check.table.insert(0, key)
            check.done += 1 + len(check.table.live_keys(0))
            check.table.dirty_filters.clear()
            image = descriptor(OP_REBUILD, 0x40, 1)
        await check.run(Case(name, image, intended, read_error=read_error,
                             probes=(member, holder)))
    await check.finish()


@cocotb.test()
async def unused_fields(dut):
    check = await checker(dut, 4)
    member = check.chain[0]
    holder = check.in_extension()
    wild = 0x2000

    def noisy(image):
        # Reserved bytes and fields that the opcode ignores are set
        image = bytearray(image)
        image[3] = 0xA5
        image[10:16] = b"\x5a" * 6
        image[24:48] = bytes(range(24))
        return bytes(image)

    await check.run(Case("NOP with class, row and head out of range",
                         noisy(descriptor(OP_NOP, 0, 0xFF, 7, wild, wild)), 0))
    await check.run(Case("DELETE with class, row and head out of range",
                         noisy(descriptor(OP_DELETE, 0, 0xFF, member.record, wild, wild)), 0,
                         probes=(member,)))
    signature = check.fresh()
    await check.run(Case("ADD without new row and head 0x2000",
                         noisy(check.keyed(signature, head=wild)), 0,
                         effect=lambda: check.table.add(signature), probes=(signature,)))

    # Delete, then clear the slot with the expected head ignored
    signature.delete_gen = check.generation + 1
    check.table.write_record(signature)
    await check.run(Case("DELETE with commit, row and head out of range",
                         noisy(descriptor(OP_DELETE, FLAG_COMMIT, 0xFF, signature.record, wild,
                                          wild, signature.delete_gen)), 0,
                         probes=(signature,)))
    await check.run(Case("UNLINK of a slot with head 0x2000",
                         noisy(check.keyed(signature, head=wild, opcode=OP_UNLINK)), 0,
                         effect=lambda: check.table.unlink(signature),
                         probes=(signature, holder)))

    # A whole rebuild with every row and head out of range
    await check.run(Case("REBUILD with row and head out of range",
                         noisy(descriptor(OP_REBUILD, 0, 2, 0, wild, wild)), 0,
                         effect=lambda: check.table.rebuild(2)))
    for key in check.table.live_keys(2):
        await check.run(Case("INSERT with row and head out of range",
                             noisy(descriptor(OP_INSERT, 0, 2, 0, wild, wild, suffix=key)), 0,
                             effect=lambda key=key: check.table.insert(2, key)))
    await check.run(Case("SWAP with row and head out of range",
                         noisy(descriptor(OP_SWAP, 0, 2, 0, wild, wild)), 0,
                         effect=check.table.swap))
    await check.finish()


@cocotb.test()
async def row_ownership(dut):
    check = await checker(dut, 5)
    build = check.build
    table = check.table
    limit = build.extension_rows
    link = check.extension
    holder = check.in_extension()

    # New row on a row in use, from another bucket and from the row's own chain
    signature = check.fresh()
    home = table.placement(signature)[0]
    await check.run(Case("ADD with new row on a row of another chain",
                         check.keyed(signature, FLAG_NEW_ROW, row=link), ERR_ROW,
                         check.fix_add(signature), (signature, holder),
                         (build.buckets + link, home)))
    signature = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row on the row its head names",
                         check.keyed(signature, FLAG_NEW_ROW, row=link, head=link), ERR_ROW,
                         check.fix_add(signature), (signature, holder),
                         (build.buckets + link,)))

    # A failing new-row ADD leaves its row free, a failing row unlink leaves it in use
    spare = limit - 3
    signature = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row and a wrong head",
                         check.keyed(signature, FLAG_NEW_ROW, row=spare), ERR_HEAD,
                         check.fix_add(signature), (signature,), (build.buckets + spare,)))
    await check.run(Case("row unlink of the row that ADD failed to take",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=spare, opcode=OP_UNLINK),
                         ERR_ROW, probes=(holder,), rows=(build.buckets + spare,)))
    await check.run(Case("row unlink of a row in use with a wrong head",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=link, head=spare,
                                   opcode=OP_UNLINK),
                         ERR_HEAD, probes=(holder,), rows=(check.bucket,)))
    signature = check.fresh()
    await check.run(Case("ADD with new row on the row that unlink failed to free",
                         check.keyed(signature, FLAG_NEW_ROW, row=link), ERR_ROW,
                         check.fix_add(signature), (signature, holder),
                         (build.buckets + link,)))

    # Take a row, empty it, free it and give it to another bucket
    taken = limit - 5
    member = check.fresh(7, chained=True)
    await check.run(Case("ADD with new row on a free row",
                         check.keyed(member, FLAG_NEW_ROW, row=taken, head=link), 0,
                         effect=lambda: table.add(member, plan=(taken, True, link)),
                         probes=(member, holder)))
    await check.run(Case("UNLINK of the slot in the taken row",
                         check.keyed(member, row=taken, opcode=OP_UNLINK), 0,
                         effect=lambda: table.unlink(member), probes=(member, holder)))
    await check.run(Case("row unlink of the taken row",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=taken, opcode=OP_UNLINK), 0,
                         effect=lambda: table.unlink_row(check.bucket, taken),
                         probes=(holder,), rows=(check.bucket,)))
    await check.run(Case("row unlink of the freed row",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=taken, opcode=OP_UNLINK),
                         ERR_ROW, probes=(holder,), rows=(check.bucket,)))
    stranger = check.fresh()
    await check.run(Case("ADD with new row on the freed row from another bucket",
                         check.keyed(stranger, FLAG_NEW_ROW, row=taken), 0,
                         effect=lambda: table.add(stranger, plan=(taken, True, NO_ROW)),
                         probes=(stranger, holder)))

    # Rows that were never taken
    for row in (0 if link else 1, limit - 2, limit - 1):
        await check.run(Case(f"row unlink of row 0x{row:x}, never taken",
                             check.keyed(holder, FLAG_ROW_UNLINK, row=row, opcode=OP_UNLINK),
                             ERR_ROW, probes=(holder,), rows=(build.buckets + row,)))

    # A reset leaves every row out of use, linked or not
    await check.recover()
    await check.run(Case("row unlink of a linked row after reset",
                         check.keyed(holder, FLAG_ROW_UNLINK, row=link, opcode=OP_UNLINK),
                         ERR_ROW, probes=(holder, stranger), rows=(check.bucket,)))
    await check.run(Case("row unlink of the stranger's row after reset",
                         check.keyed(stranger, FLAG_ROW_UNLINK, row=taken, opcode=OP_UNLINK),
                         ERR_ROW, probes=(holder, stranger),
                         rows=(table.placement(stranger)[0],)))
    await check.finish()
