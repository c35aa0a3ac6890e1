# ============================================================================
# command_bench.py : command engine testbench, DRAM ring and unit stand-ins
# ============================================================================

import collections

import cocotb
from cocotb.triggers import FallingEdge, Timer

from dmsn_tb import reset, start_clock
from engine_model import (CAUSE_DESCRIPTOR_FAILED, COUNT_DESCRIPTORS_DONE,
                          COUNT_DESCRIPTORS_FAILED, COUNT_STEP_BITS, ENGINE_STOPPED,
                          FILTER_CLEAR, FILTER_FAMILY, FILTER_SET, OP_ADD, OP_INSERT,
                          OP_REBUILD, OP_SWAP, ZERO_KEY, Build, Row, pack_key_banks)

# Inputs are driven at the falling edge, and outputs that follow them
# combinationally are read this long after it
SETTLE_PS = 200


class KeyWrite:
    """One key write as the register file would take it."""

    def __init__(self, bank, matrices, at_take):
        self.bank = bank
        self.matrices = matrices
        self.at_take = at_take
        self.accepted = None
        self.cycle = None
        self.flush_cycle = None


class CommandBench:
    """Drives the engine's ports every falling edge and records what it does."""

    def __init__(self, dut, random, ring_base=0x1_FFFF_FE00, ring_size_log2=4,
                 tracker_ready=0.7, read_latency=(1, 3), clear_cycles=None,
                 invalidate_ready=0.7, done_latency=(0, 3), ring_ready=0.6,
                 ring_latency=(4, 30), map_delay=3, keys=(ZERO_KEY, ZERO_KEY), flush_rate=0.0):
        self.dut = dut
        self.random = random
        self.build = Build.from_dut(dut)
        self.ring_base = ring_base
        self.ring_size_log2 = ring_size_log2
        self.producer = 0
        self.tracker_ready = tracker_ready
        self.read_latency = read_latency
        self.clear_cycles = clear_cycles or (1 << self.build.hash_bits) // 64
        self.invalidate_ready = invalidate_ready
        self.done_latency = done_latency
        self.ring_ready = ring_ready
        self.ring_latency = ring_latency
        self.map_delay = map_delay
        self.flush_rate = flush_rate

        self.cycle = 0
        self.dram = {}
        self.ring_errors = {}
        self.table = {}
        self.beats = collections.deque()
        self.reads = collections.deque()
        self.dones = []
        self.map_history = collections.deque()
        self.map_hold_until = 0
        self.map_active = 0
        self.map_active_changes = []
        self.restart_pending = False
        self.init_done = False

        # Bloom write port
        filters = self.build.classes + 1
        self.family = [0] * filters
        self.holds = [0] * filters
        self.sweep = None
        self.taken_write = None

        # Set reports two cycles after each set taken, refused for the
        # (filter, indexes) pairs listed
        self.broken = set()
        self.set_reports = collections.deque()
        self.set_cycles = []

        # Keys and claims
        self.keys = list(keys)
        self.key_requests = collections.deque()
        self.key_pending = None
        self.executing = None
        self.rebuilding = None

        self.requests = []
        self.invalidations = []
        self.row_writes = []
        self.filter_writes = []
        self.dropped_clears = []
        self.family_waits = 0
        self.done_cycles = []
        self.failed_cycles = []
        self.cause_cycles = []
        self.push_cycles = []
        self.take_cycles = []
        self.flush_cycles = []
        self.claims = []
        self.errors = []

    # ----------------------------------------------------------------------
    # Start-up
    # ----------------------------------------------------------------------

    async def start(self, init_cycles=40):
        dut = self.dut
        start_clock(dut.clk, dut.rst_n)
        dut.init_done.value = 0
        dut.engine_enable.value = 1
        dut.ring_base.value = self.ring_base
        dut.ring_size_log2.value = self.ring_size_log2
        dut.ring_producer.value = 0
        dut.restart.value = 0
        dut.key.value = pack_key_banks(self.keys)
        dut.key_flush.value = 0
        dut.bloom_family.value = 0
        dut.bloom_holds.value = 0
        dut.axi_command_ready.value = 0
        dut.axi_command_valid.value = 0
        dut.axi_command_data.value = 0
        dut.axi_command_last.value = 0
        dut.axi_command_error.value = 0
        dut.bloom_ready.value = 0
        dut.bloom_set_done.value = 0
        dut.bloom_set_failed.value = 0
        dut.tracker_ready.value = 0
        dut.tracker_read_valid.value = 0
        dut.tracker_read_data.value = 0
        dut.invalidate_ready.value = 0
        dut.invalidate_done.value = 0
        self.map_active = int(self.identity_map())
        dut.map_active.value = self.map_active
        await reset(dut)
        cocotb.start_soon(self.run())
        self.init_at = init_cycles

    def identity_map(self):
        value = 0
        for c in range(self.build.classes):
            value |= c << (c * self.build.filter_bits)
        return value

    def unpack_map(self, value):
        mask = (1 << self.build.filter_bits) - 1
        return [value >> (c * self.build.filter_bits) & mask for c in range(self.build.classes)]

    # ----------------------------------------------------------------------
    # Host side
    # ----------------------------------------------------------------------

    def slot_address(self, index):
        return self.ring_base + 64 * (index & ((1 << self.ring_size_log2) - 1))

    def write_descriptor(self, index, descriptor):
        self.dram[self.slot_address(index)] = descriptor.pack()

    def post(self, descriptors):
        for descriptor in descriptors:
            self.write_descriptor(self.producer, descriptor)
            self.producer = (self.producer + 1) & 0xFFFF
        self.dut.ring_producer.value = self.producer

    async def feed(self, descriptors):
        """Post descriptors as ring slots free up."""
        size = 1 << self.ring_size_log2
        for descriptor in descriptors:
            while (self.producer - self.consumer) & 0xFFFF >= size:
                await FallingEdge(self.dut.clk)
            self.post([descriptor])

    def inject_ring_error(self, index):
        self.ring_errors[self.slot_address(index)] = self.random.randrange(2)

    def restart(self):
        self.restart_pending = True

    async def write_key(self, bank, matrices, at_take=False):
        """Write a whole key bank. Returns the write, refused when the bank is in use.

        With at_take the write waits for a cycle in which the engine takes a
        descriptor from its prefetch buffer.
        """
        request = KeyWrite(bank, matrices, at_take)
        self.key_requests.append(request)
        while request.accepted is None or request.accepted and request.flush_cycle is None:
            await FallingEdge(self.dut.clk)
        return request

    def bank_in_use(self, bank, claim):
        held = any(self.holds[f] and self.family[f] == bank for f in range(len(self.holds)))
        return held or bool(claim >> bank & 1)

    @property
    def consumer(self):
        return int(self.dut.status_consumer.value)

    @property
    def state(self):
        return int(self.dut.status_state.value)

    async def wait_for(self, condition, budget, what):
        for _ in range(budget):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what} at cycle {self.cycle}")

    async def wait_stopped_or(self, consumer, budget=20000):
        await self.wait_for(lambda: self.state == ENGINE_STOPPED or self.consumer == consumer,
                            budget, f"consumer {consumer} or a stop")

    # ----------------------------------------------------------------------
    # Stand-ins, one step per cycle
    # ----------------------------------------------------------------------

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive_phase()
            await Timer(SETTLE_PS, unit="ps")
            self.settled_phase()

    def drive_phase(self):
        dut = self.dut
        build = self.build
        random = self.random
        cycle = self.cycle

        if not self.init_done and cycle >= self.init_at:
            self.init_done = True
            dut.init_done.value = 1
        if not self.init_done:
            if int(dut.command_axi_valid.value) or int(dut.tracker_valid.value) \
                    or int(dut.bloom_valid.value) or int(dut.invalidate_valid.value):
                self.errors.append(f"cycle {cycle}: engine active before init_done")

        # Restart pulse
        dut.restart.value = int(self.restart_pending)
        self.restart_pending = False

        # Key accepted in the cycle before, in force from this cycle on. Flush
        # pulses of their own stress the refetch and change no hash.
        flush = self.key_pending is not None \
            or bool(self.flush_rate) and self.random.random() < self.flush_rate
        dut.key_flush.value = int(flush)
        if flush:
            self.flush_cycles.append(cycle)
        if self.key_pending is not None:
            self.keys[self.key_pending.bank] = self.key_pending.matrices
            dut.key.value = pack_key_banks(self.keys)
            self.key_pending.flush_cycle = cycle
            self.key_pending = None

        # Ring reads
        ready = 0
        if int(dut.command_axi_valid.value) and random.random() < self.ring_ready:
            ready = 1
            address = int(dut.command_axi_addr.value)
            length = int(dut.command_axi_len.value) + 1
            self.requests.append((cycle, address, length))
            ring_end = self.ring_base + (64 << self.ring_size_log2)
            if (address & 0xFFF) + 32 * length > 0x1000:
                self.errors.append(f"cycle {cycle}: burst at 0x{address:x} crosses 4 KB")
            if not self.ring_base <= address or address + 32 * length > ring_end \
                    or address % 64 or length % 2:
                self.errors.append(f"cycle {cycle}: burst 0x{address:x}+{length} "
                                   "is not whole descriptors of the ring")
            when = max(cycle + random.randint(*self.ring_latency),
                       self.beats[-1][0] + 1 if self.beats else 0)
            for beat in range(length):
                beat_address = address + 32 * beat
                line = beat_address & ~63
                data = self.dram.get(line, bytes(64))[beat_address & 32:(beat_address & 32) + 32]
                error = 0
                if line in self.ring_errors and self.ring_errors[line] == (beat_address >> 5 & 1):
                    error = 1
                    del self.ring_errors[line]
                self.beats.append((when + beat, int.from_bytes(data, "little"),
                                   int(beat == length - 1), error))
        dut.axi_command_ready.value = ready
        if self.beats and self.beats[0][0] <= cycle:
            _, data, last, error = self.beats.popleft()
            dut.axi_command_valid.value = 1
            dut.axi_command_data.value = data
            dut.axi_command_last.value = last
            dut.axi_command_error.value = error
        else:
            dut.axi_command_valid.value = 0

        # Bucket table
        ready = 0
        if int(dut.tracker_valid.value) and random.random() < self.tracker_ready:
            ready = 1
            row = int(dut.tracker_row.value)
            if int(dut.tracker_write.value):
                value = Row.unpack(int(dut.tracker_data.value), build)
                self.table[row] = value
                self.row_writes.append((cycle, row, value))
            else:
                data = self.table.get(row, Row.empty(build)).pack(build)
                when = max(cycle + random.randint(*self.read_latency),
                           self.reads[-1][0] + 1 if self.reads else 0)
                self.reads.append((when, data))
        dut.tracker_ready.value = ready
        if self.reads and self.reads[0][0] <= cycle:
            _, data = self.reads.popleft()
            dut.tracker_read_valid.value = 1
            dut.tracker_read_data.value = data
        else:
            dut.tracker_read_valid.value = 0

        # Cache invalidation
        ready = 0
        if int(dut.invalidate_valid.value) and random.random() < self.invalidate_ready:
            ready = 1
            self.invalidations.append((cycle, int(dut.invalidate_record.value)))
            self.dones.append(cycle + random.randint(*self.done_latency))
        dut.invalidate_ready.value = ready
        done = cycle in self.dones
        if done:
            self.dones.remove(cycle)
        dut.invalidate_done.value = int(done)

        # Map in force at ingress, late while a long packet holds it
        published = int(dut.ingress_map.value)
        self.map_history.append(published)
        if len(self.map_history) > self.map_delay:
            delayed = self.map_history.popleft()
            if cycle >= self.map_hold_until and delayed != self.map_active:
                self.map_active = delayed
                self.map_active_changes.append((cycle, delayed))
        dut.map_active.value = self.map_active

        self.bloom_step()

    def bloom_step(self):
        """Families, holds and the clear sweep after the write taken at the last edge."""
        dut = self.dut

        # The failed flag is noise outside a report
        if self.set_reports and self.set_reports[0][0] == self.cycle:
            _, failed = self.set_reports.popleft()
            dut.bloom_set_done.value = 1
            dut.bloom_set_failed.value = int(failed)
        else:
            dut.bloom_set_done.value = 0
            dut.bloom_set_failed.value = self.random.randrange(2)

        set_taken = False
        if self.taken_write is not None:
            op, number, family = self.taken_write
            self.taken_write = None
            if op == FILTER_SET:
                self.holds[number] = 1
                set_taken = True
            elif op == FILTER_FAMILY:
                self.family[number] = family
            elif self.sweep is None:
                self.sweep = [number, self.clear_cycles + 1]

        # The sweep yields its write cycle to a set
        if self.sweep is not None and not set_taken:
            self.sweep[1] -= 1
            if self.sweep[1] == 0:
                self.holds[self.sweep[0]] = 0
                self.sweep = None
        dut.bloom_family.value = sum(bit << f for f, bit in enumerate(self.family))
        dut.bloom_holds.value = sum(bit << f for f, bit in enumerate(self.holds))

    def settled_phase(self):
        dut = self.dut
        build = self.build
        cycle = self.cycle

        # Counts and causes
        counts = int(dut.counts.value)
        step_mask = (1 << COUNT_STEP_BITS) - 1
        done = counts >> (COUNT_DESCRIPTORS_DONE * COUNT_STEP_BITS) & step_mask
        failed = counts >> (COUNT_DESCRIPTORS_FAILED * COUNT_STEP_BITS) & step_mask
        if done:
            self.done_cycles.append(cycle)
        if failed:
            self.failed_cycles.append(cycle)
        if int(dut.causes.value) >> CAUSE_DESCRIPTOR_FAILED & 1:
            self.cause_cycles.append(cycle)
        if int(dut.u_command.u_fetch.buffer_push.value):
            self.push_cycles.append(cycle)

        # Filter writes. Sets and family changes are taken at once, and a
        # clear of another filter waits for the running sweep.
        ready = 0
        if int(dut.bloom_valid.value):
            op = int(dut.bloom_op.value)
            number = int(dut.bloom_filter.value)
            family = int(dut.bloom_write_family.value)
            sweeping = self.sweep[0] if self.sweep is not None else None
            if not self.init_done:
                ready = 0
            elif op == FILTER_CLEAR:
                ready = int(sweeping is None or sweeping == number)
            else:
                ready = 1
            if op == FILTER_SET and family != self.family[number]:
                self.errors.append(f"cycle {cycle}: set of filter {number} with family {family}")
            if op != FILTER_CLEAR and sweeping == number:
                self.errors.append(f"cycle {cycle}: op {op} on filter {number} while it clears")
            if op == FILTER_FAMILY and self.holds[number]:
                self.errors.append(f"cycle {cycle}: family of filter {number} holding bits")
            if ready:
                self.taken_write = (op, number, family)
                if op == FILTER_CLEAR and sweeping == number:
                    self.dropped_clears.append(cycle)
                elif op == FILTER_SET:
                    index = int(dut.bloom_index.value)
                    indexes = tuple(index >> (j * build.hash_bits) & ((1 << build.hash_bits) - 1)
                                    for j in range(8))
                    self.filter_writes.append((cycle, op, number, family, indexes))
                    self.set_cycles.append(cycle)
                    self.set_reports.append((cycle + 2, (number, indexes) in self.broken))
                elif op == FILTER_FAMILY:
                    self.filter_writes.append((cycle, op, number, family, None))
                else:
                    self.filter_writes.append((cycle, op, number, None, None))
        dut.bloom_ready.value = ready

        # Claims against the descriptor taken or in execution
        take = int(dut.u_command.engine_fetch_pop.value)
        claim = int(dut.key_claim.value)
        if take:
            self.take_cycles.append(cycle)
            data = self.dram.get(self.slot_address(self.consumer), bytes(64))
            self.executing = (data[0], data[2])
        expected = 0
        if self.executing is not None and not failed:
            expected = self.banks_written(*self.executing)
        if claim != expected:
            self.errors.append(f"cycle {cycle}: claim {claim:02b}, expected {expected:02b} "
                               f"for {self.executing}")
        self.claims.append((cycle, claim))
        if done or failed:
            if done and self.executing[0] == OP_REBUILD:
                self.rebuilding = self.executing[1] & 7
            elif done and self.executing[0] == OP_SWAP:
                self.rebuilding = None
            self.executing = None

        # Key writes, refused for a bank in use
        self.key_step(take, claim)

    def banks_written(self, opcode, class_index):
        classes = self.build.classes
        live_map = self.unpack_map(int(self.dut.status_map.value))
        spare = next(f for f in range(classes + 1) if f not in live_map)
        banks = 0
        if opcode == OP_ADD:
            banks |= 1 << self.family[live_map[class_index & (classes - 1)]]
            if self.rebuilding == class_index & 7:
                banks |= 1 << self.family[spare]
        elif opcode == OP_INSERT:
            banks |= 1 << self.family[spare]
        return banks

    def key_step(self, take, claim):
        if not self.key_requests or self.key_pending is not None:
            return
        request = self.key_requests[0]
        if request.at_take and not take:
            return
        self.key_requests.popleft()
        request.cycle = self.cycle
        request.accepted = not self.bank_in_use(request.bank, claim)
        if request.accepted:
            self.key_pending = request


async def start_bench(dut, random, **options):
    bench = CommandBench(dut, random, **options)
    await bench.start()
    return bench
