# ============================================================================
# command_bench.py : command engine testbench, DRAM ring and unit stand-ins
# ============================================================================

import collections

import cocotb
from cocotb.triggers import FallingEdge

from dmsn_tb import reset, start_clock
from engine_model import (CAUSE_DESCRIPTOR_FAILED, COUNT_DESCRIPTORS_DONE,
                          COUNT_DESCRIPTORS_FAILED, COUNT_STEP_BITS, ENGINE_STOPPED,
                          FILTER_CLEAR, Build, Row)


class CommandBench:
    """Drives the engine's ports every falling edge and records what it does."""

    def __init__(self, dut, random, ring_base=0x1_FFFF_FE00, ring_size_log2=4,
                 tracker_ready=0.7, read_latency=(1, 3), bloom_ready=0.8, clear_cycles=20,
                 invalidate_ready=0.7, done_latency=(0, 3), ring_ready=0.6,
                 ring_latency=(4, 30), map_delay=3):
        self.dut = dut
        self.random = random
        self.build = Build.from_dut(dut)
        self.ring_base = ring_base
        self.ring_size_log2 = ring_size_log2
        self.producer = 0
        self.tracker_ready = tracker_ready
        self.read_latency = read_latency
        self.bloom_ready = bloom_ready
        self.clear_cycles = clear_cycles
        self.invalidate_ready = invalidate_ready
        self.done_latency = done_latency
        self.ring_ready = ring_ready
        self.ring_latency = ring_latency
        self.map_delay = map_delay

        self.cycle = 0
        self.dram = {}
        self.ring_errors = {}
        self.table = {}
        self.beats = collections.deque()
        self.reads = collections.deque()
        self.dones = []
        self.clear_wait = 0
        self.map_history = collections.deque()
        self.map_hold_until = 0
        self.map_active = 0
        self.map_active_changes = []
        self.restart_pending = False
        self.init_done = False

        self.requests = []
        self.invalidations = []
        self.row_writes = []
        self.filter_writes = []
        self.done_cycles = []
        self.failed_cycles = []
        self.cause_cycles = []
        self.push_cycles = []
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
        dut.axi_command_ready.value = 0
        dut.axi_command_valid.value = 0
        dut.axi_command_data.value = 0
        dut.axi_command_last.value = 0
        dut.axi_command_error.value = 0
        dut.bloom_ready.value = 0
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
        build = self.build
        random = self.random
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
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

            # Counts and causes
            counts = int(dut.counts.value)
            step_mask = (1 << COUNT_STEP_BITS) - 1
            if counts >> (COUNT_DESCRIPTORS_DONE * COUNT_STEP_BITS) & step_mask:
                self.done_cycles.append(cycle)
            if counts >> (COUNT_DESCRIPTORS_FAILED * COUNT_STEP_BITS) & step_mask:
                self.failed_cycles.append(cycle)
            if int(dut.causes.value) >> CAUSE_DESCRIPTOR_FAILED & 1:
                self.cause_cycles.append(cycle)
            if int(dut.u_command.u_fetch.buffer_push.value):
                self.push_cycles.append(cycle)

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

            # Filter writes, a clear holds ready low while it sweeps
            ready = 0
            if int(dut.bloom_valid.value):
                op = int(dut.bloom_op.value)
                if op == FILTER_CLEAR:
                    self.clear_wait += 1
                    ready = int(self.clear_wait >= self.clear_cycles)
                else:
                    ready = int(random.random() < self.bloom_ready)
                if ready:
                    self.clear_wait = 0
                    index = int(dut.bloom_index.value)
                    indexes = tuple(index >> (j * build.hash_bits) & ((1 << build.hash_bits) - 1)
                                    for j in range(8))
                    self.filter_writes.append((cycle, op, int(dut.bloom_filter.value),
                                               None if op == FILTER_CLEAR else indexes))
            dut.bloom_ready.value = ready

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


async def start_bench(dut, random, **options):
    bench = CommandBench(dut, random, **options)
    await bench.start()
    return bench
