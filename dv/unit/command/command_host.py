# ============================================================================
# command_host.py : host side of the command engine tests
# ============================================================================

import cocotb
from cocotb.triggers import ClockCycles

from engine_model import (ENGINE_IDLE, ENGINE_STOPPED, ERR_NONE, ERROR_NAMES, FLAG_COMMIT,
                          FLAG_FAMILY, FLAG_NEW_ROW, FLAG_NOCASE, FLAG_ROW_UNLINK, OP_ADD,
                          OP_DELETE, OP_INSERT, OP_NOP, OP_REBUILD, OP_SWAP, OP_UNLINK, ROW_NONE,
                          Descriptor, EngineModel, Hashes)

LETTERS = b"abcdefghijklmnopqrstuvwxyzABCDEFGHIJKLMNOPQRSTUVWXYZ0123456789-_./"


def random_suffix(random):
    return bytes(random.choice(LETTERS) for _ in range(16))


class Host:
    """Posts descriptors, runs the model alongside and checks each stop."""

    def __init__(self, bench, random):
        self.bench = bench
        self.random = random
        self.model = EngineModel(bench.build, Hashes(bench.build))
        self.model.keys = list(bench.keys)
        self.generation = 0
        self.accepted = []

    def next_gen(self):
        self.generation = max(self.generation, self.model.current_gen) + self.random.randint(1, 5)
        return self.generation

    async def run(self, descriptors, ring_errors=(), fix=None, budget=40000):
        """Post and run descriptors. A failing one is checked, fixed and restarted."""
        bench = self.bench
        model = self.model
        fix = fix or (lambda d: Descriptor())
        first = bench.producer
        cocotb.start_soon(bench.feed(descriptors))
        errors_left = set(first + i for i in ring_errors)
        for offset in ring_errors:
            bench.inject_ring_error(first + offset)
        stops = []
        for offset, descriptor in enumerate(descriptors):
            index = (first + offset) & 0xFFFF
            while True:
                read_error = index in errors_left
                errors_left.discard(index)
                error = model.execute(descriptor, read_error)
                if error == ERR_NONE:
                    if descriptor is descriptors[offset]:
                        self.accepted.append(descriptor)
                    break
                await bench.wait_stopped_or(-1, budget)
                await ClockCycles(bench.dut.clk, 3)
                stops.append(error)
                self.check_stop(index, error)
                descriptor = fix(descriptor)
                bench.write_descriptor(index, descriptor)
                bench.restart()
                await bench.wait_for(lambda: bench.state != ENGINE_STOPPED, 100, "restart")
        await bench.wait_for(lambda: bench.consumer == model.consumer and bench.state == ENGINE_IDLE,
                             budget, f"consumer {model.consumer}")
        await ClockCycles(bench.dut.clk, 4)
        self.check_effects()
        return stops

    def check_stop(self, index, error):
        bench = self.bench
        dut = bench.dut
        assert bench.state == ENGINE_STOPPED
        assert int(dut.status_error.value) == error, \
            f"error {int(dut.status_error.value)}, expected {ERROR_NAMES[error]}"
        assert bench.consumer == index, f"consumer {bench.consumer}, expected {index}"
        self.check_effects()

    def check_effects(self):
        bench = self.bench
        model = self.model
        dut = bench.dut
        assert not bench.errors, bench.errors[:3]
        got = [r for _, r in bench.invalidations]
        assert got == model.invalidations, \
            f"invalidations: got {len(got)} ending {got[-4:]}, expected " \
            f"{len(model.invalidations)} ending {model.invalidations[-4:]}, " \
            f"{[(i, a, b) for i, (a, b) in enumerate(zip(got, model.invalidations)) if a != b][:3]} " \
            f"state {bench.state} error {int(dut.status_error.value)} consumer {bench.consumer}"
        got_rows = [(row, value) for _, row, value in bench.row_writes]
        for number, (got, want) in enumerate(zip(got_rows, model.row_writes)):
            assert got == want, f"row write {number}: got {got}, expected {want}"
        assert len(got_rows) == len(model.row_writes), "row write count"
        got_filters = [write[1:] for write in bench.filter_writes]
        for number, (got, want) in enumerate(zip(got_filters, model.filter_writes)):
            assert got == want, f"filter write {number}: got {got}, expected {want}"
        assert len(got_filters) == len(model.filter_writes), \
            f"{len(got_filters)} filter writes, expected {len(model.filter_writes)}: " \
            f"got {got_filters[-3:]}, expected {model.filter_writes[-3:]}"
        assert bench.family == model.family, f"families {bench.family}, expected {model.family}"
        if bench.sweep is None:
            assert bench.holds == [int(h) for h in model.holds], \
                f"holds {bench.holds}, expected {model.holds}"
        in_use = int(dut.u_command.u_rows.in_use_q.value)
        expected_rows = sum(1 << row for row in model.rows_in_use)
        assert in_use == expected_rows, \
            f"rows in use {bin(in_use ^ expected_rows)} differ from the model"
        assert int(dut.status_gen.value) == model.current_gen
        assert int(dut.ingress_generation.value) == model.current_gen
        assert bench.unpack_map(int(dut.status_map.value)) == model.map
        assert bench.unpack_map(int(dut.ingress_map.value)) == model.map
        assert len(bench.done_cycles) == model.done, \
            f"{len(bench.done_cycles)} done, expected {model.done}"
        assert len(bench.failed_cycles) == model.failed
        assert len(bench.cause_cycles) == model.failed
        self.check_link_order()
        self.check_set_reports()

    def check_link_order(self):
        """Every filter write of an ADD comes after a row write of that ADD."""
        bench = self.bench
        ends = sorted(bench.done_cycles + bench.failed_cycles)
        for number, opcode in enumerate(self.model.completed_ops):
            if opcode != OP_ADD:
                continue
            end = bench.done_cycles[number]
            start = max([0] + [c for c in ends if c < end])
            links = [c for c, *_ in bench.row_writes if start < c <= end]
            for cycle, *_ in bench.filter_writes:
                if start < cycle <= end:
                    assert links and links[-1] < cycle, f"filter write at {cycle} before its link"

    def check_set_reports(self):
        """No descriptor ends before the report of a set it made, two cycles
        after the set was taken."""
        bench = self.bench
        sets = set(bench.set_cycles)
        for end in bench.done_cycles + bench.failed_cycles:
            early = [end - lag for lag in range(3) if end - lag in sets]
            assert not early, f"descriptor ended at {end} with a set taken at {early[0]}"


# ==========================================================================
# Sequence generation from the model's state
# ==========================================================================

class Workload:

    def __init__(self, host, random):
        self.host = host
        self.random = random
        self.build = host.bench.build
        self.live = []
        self.free_rows = list(range(self.build.extension_rows))
        random.shuffle(self.free_rows)
        self.next_record = 1
        self.rebuild_queue = []

    def record(self):
        self.next_record += 1
        return self.next_record & 0xFFFF

    def add(self, class_index=None, suffix=None, nocase=None, row=ROW_NONE, flags=0, head=ROW_NONE):
        random = self.random
        class_index = random.randrange(self.build.classes) if class_index is None else class_index
        suffix = random_suffix(random) if suffix is None else suffix
        nocase = random.random() < 0.5 if nocase is None else nocase
        flags |= FLAG_NOCASE if nocase else 0
        if random.random() < 0.7:
            flags |= FLAG_COMMIT
        return Descriptor(OP_ADD, flags, class_index, self.record(), row, head,
                          self.host.next_gen(), suffix)

    def link_of(self, row):
        value = self.host.model.row(row)
        return value.next - self.build.buckets if value.next_valid else ROW_NONE

    def step(self):
        """One descriptor that the model will usually accept."""
        random = self.random
        model = self.host.model
        if self.rebuild_queue:
            return self.rebuild_queue.pop(0)
        choice = random.random()
        if choice < 0.04:
            # Rebuild one class from its live keys, with adds in between
            class_index = random.randrange(self.build.classes)
            keys = [e.suffix for e in self.live if e.class_index == class_index]
            self.rebuild_queue = [Descriptor(OP_INSERT, 0, class_index, suffix=k)
                                  for k in keys[:6]]
            self.rebuild_queue.insert(random.randrange(len(self.rebuild_queue) + 1),
                                      self.add(class_index))
            self.rebuild_queue.append(Descriptor(OP_SWAP, FLAG_COMMIT, class_index,
                                                 generation=self.host.next_gen()))
            family = FLAG_FAMILY if random.random() < 0.5 else 0
            descriptor = Descriptor(OP_REBUILD, family, class_index)
        elif choice < 0.35 or not self.live:
            descriptor = self.add()
        elif choice < 0.5 and self.free_rows:
            base = self.add()
            bucket = model.hashes.bucket(base.suffix, base.class_index)[0]
            base.row = self.free_rows.pop()
            base.flags |= FLAG_NEW_ROW
            base.head = self.link_of(bucket)
            descriptor = base
        elif choice < 0.6:
            # Another record in an extension row already linked
            chained = [entry for entry in self.live if entry.row != ROW_NONE]
            if not chained:
                return self.add()
            source = random.choice(chained)
            descriptor = self.add(source.class_index, source.suffix, row=source.row)
        elif choice < 0.75:
            source = self.live.pop(random.randrange(len(self.live)))
            descriptor = Descriptor(OP_UNLINK, FLAG_COMMIT, source.class_index, source.record,
                                    source.row, ROW_NONE, self.host.next_gen(), source.suffix)
        elif choice < 0.82:
            descriptor = self.unlink_row()
        elif choice < 0.9:
            descriptor = Descriptor(OP_DELETE, FLAG_COMMIT, 0, self.record(), ROW_NONE, ROW_NONE,
                                    self.host.next_gen())
        else:
            descriptor = Descriptor(OP_NOP, FLAG_COMMIT if random.random() < 0.5 else 0,
                                    generation=self.host.next_gen())
        return descriptor

    def unlink_row(self):
        """Remove an extension row found by walking a chain from its home row."""
        model = self.host.model
        buckets = self.build.buckets
        for entry in self.random.sample(self.live, len(self.live)):
            home = model.hashes.bucket(entry.suffix, entry.class_index)[0]
            before = home
            row = model.row(home)
            pairs = []
            while row.next_valid:
                pairs.append((before, row.next))
                before = row.next
                row = model.row(before)
            if not pairs:
                continue
            before, removed = self.random.choice(pairs)
            head = ROW_NONE if before == home else before - buckets
            self.live = [e for e in self.live if e.row != removed - buckets]
            self.free_rows.insert(0, removed - buckets)
            return Descriptor(OP_UNLINK, FLAG_ROW_UNLINK | FLAG_COMMIT, entry.class_index, 0,
                              removed - buckets, head, self.host.next_gen(), entry.suffix)
        return Descriptor(OP_NOP)

    def note(self, descriptor):
        if descriptor.opcode == OP_ADD:
            self.live.append(descriptor)


async def run_workload(host, workload, count, batch):
    done = 0
    while done < count:
        descriptors = []
        for _ in range(batch):
            descriptor = workload.step()
            descriptors.append(descriptor)
        # The model decides the outcome, so note adds only as the host runs them
        host.accepted = []
        stops = await host.run(descriptors)
        for descriptor in host.accepted:
            workload.note(descriptor)
        done += len(descriptors)
        host.bench.dut._log.info("ran %d descriptors, stops %s", done,
                                 [ERROR_NAMES[s] for s in stops])
    names = ["NOP", "ADD", "DELETE", "UNLINK", "REBUILD", "INSERT", "SWAP"]
    completed = host.model.completed_ops
    host.bench.dut._log.info("completed %s", {name: completed.count(op)
                                              for op, name in enumerate(names)})
