# ============================================================================
# test_axi_read.py : AXI read port arbitration, addresses and routing
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dmsn_tb import reset, rng, start_clock, watchdog

# Package and interface specification figures
AXI_ID_BITS = 7
RECORD_BYTES = 128
FILL_LEN = 3
COUNT_STEP_BITS = 9
COUNT_DRAM_READS = 9
COUNT_DRAM_ERRORS = 10
COUNT_DRAM_BEATS = 31
COUNT_DRAM1_READS = 32
COUNT_DRAM1_BEATS = 33
COUNT_DRAM1_ERRORS = 34
CAUSE_DRAM_ERROR = 4
ADDRESS_MASK = (1 << 64) - 1


def count_step(value, index):
    return (value >> (COUNT_STEP_BITS * index)) & ((1 << COUNT_STEP_BITS) - 1)


class Build:
    """Channel figures of the instance under test, read from the design."""

    def __init__(self, dut):
        self.channel = int(dut.CHANNEL.value)
        self.interleave = int(dut.INTERLEAVE_SHIFT.value)
        self.id_bits = len(dut.m_axi_arid)
        self.fills = 1 << len(dut.cache_axi_id)
        self.ring_id = (1 << self.id_bits) - 1 if self.channel == 0 else None
        if self.channel == 0:
            self.counters = (COUNT_DRAM_READS, COUNT_DRAM_BEATS, COUNT_DRAM_ERRORS)
        else:
            self.counters = (COUNT_DRAM1_READS, COUNT_DRAM1_BEATS, COUNT_DRAM1_ERRORS)

    def record(self, index):
        """Record of this channel: bit 0 is the channel in two-channel builds."""
        if self.interleave:
            return (index << 1 | self.channel) & 0xFFFF
        return index & 0xFFFF

    def address(self, base, record):
        return (base + RECORD_BYTES * (record >> self.interleave)) & ADDRESS_MASK


class Bench:
    def __init__(self, dut, rnd, base):
        self.dut = dut
        self.build = Build(dut)
        self.rnd = rnd
        self.base = base
        self.base_churn = 0.0
        self.cycle = 0
        self.fills = collections.deque()
        self.rings = collections.deque()
        self.fill_offer = None
        self.ring_offer = None
        self.ring_stuck = False
        self.arready_rate = 0.7
        self.ar = []
        self.bursts = []
        self.beat = None
        self.sent = []
        self.fill_seen = []
        self.ring_seen = []
        self.expect_fill = []
        self.reads = 0
        self.beat_steps = 0
        self.error_steps = 0
        self.cause_steps = 0
        self.pending_ar = []
        self.last_grant = None
        self.contended = 0
        self.errors = []

    def init_inputs(self):
        dut = self.dut
        dut.regs_axi_table_base.value = self.base
        for name in ("cache_axi_valid", "cache_axi_id", "cache_axi_record", "command_axi_valid",
                     "command_axi_addr", "command_axi_len", "m_axi_arready", "m_axi_rid",
                     "m_axi_rdata", "m_axi_rresp", "m_axi_rlast", "m_axi_rvalid"):
            getattr(dut, name).value = 0

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        ring_id = self.build.ring_id
        # One burst per fill ID and at most four ring reads in flight, as the
        # cache and the command engine issue them
        busy = collections.Counter(b["id"] for b in self.bursts)
        busy.update(a["id"] for a in self.pending_ar)
        if self.beat is not None:
            busy[self.beat[0]["id"]] += 1
        if self.fill_offer is None and self.fills and not busy[self.fills[0][0]]:
            self.fill_offer = self.fills.popleft()
        if self.ring_offer is None and self.rings and busy[ring_id] < 4:
            self.ring_offer = self.rings.popleft()
        dut.cache_axi_valid.value = int(self.fill_offer is not None)
        if self.fill_offer is not None:
            dut.cache_axi_id.value = self.fill_offer[0]
            dut.cache_axi_record.value = self.fill_offer[1]
        # A channel without ring reads ignores its ring inputs, held here
        # as a ring request that is never taken
        if self.ring_stuck:
            dut.command_axi_valid.value = 1
            dut.command_axi_addr.value = 0x5555_0000_0000_0040
            dut.command_axi_len.value = 1
        else:
            dut.command_axi_valid.value = int(self.ring_offer is not None)
            if self.ring_offer is not None:
                dut.command_axi_addr.value = self.ring_offer[0]
                dut.command_axi_len.value = self.ring_offer[1]
        dut.m_axi_arready.value = int(self.rnd.random() < self.arready_rate)
        if self.base_churn and self.rnd.random() < self.base_churn:
            self.base = self.rnd.getrandbits(64) & ~0x7F
        dut.regs_axi_table_base.value = self.base

        if self.beat is None:
            oldest = {}
            for b in self.bursts:
                oldest.setdefault(b["id"], b)
            due = [b for b in oldest.values() if b["due"] <= self.cycle]
            if due:
                burst = self.rnd.choice(due)
                self.bursts.remove(burst)
                self.beat = [burst, 0]
        if self.beat is None or self.rnd.random() < 0.2:
            dut.m_axi_rvalid.value = 0
        else:
            burst, index = self.beat
            data = self.rnd.getrandbits(256)
            error = self.rnd.random() < 0.1
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = burst["id"]
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = self.rnd.choice((2, 3)) if error else 0
            dut.m_axi_rlast.value = int(index == burst["len"])
            self.current = (burst["id"], data, int(index == burst["len"]), int(error))

    def sample(self):
        dut = self.dut
        ring_id = self.build.ring_id
        cache_valid = int(dut.cache_axi_valid.value)
        ring_valid = int(dut.command_axi_valid.value) and not self.ring_stuck
        # Round robin is seen at the AR register, where the fill request
        # waits in its address stage
        fill_grant = int(dut.grant_fill.value)
        ring_grant = int(dut.grant_command.value)
        if fill_grant and ring_grant:
            self.errors.append(f"cycle {self.cycle}: both requesters granted")
        if self.ring_stuck and (ring_grant or int(dut.axi_command_ready.value)):
            self.errors.append(f"cycle {self.cycle}: ring request granted on channel 1")
        if fill_grant or ring_grant:
            side = "fill" if fill_grant else "ring"
            if int(dut.fill_valid_q.value) and ring_valid:
                self.contended += 1
                if side == self.last_grant:
                    self.errors.append(f"cycle {self.cycle}: {side} granted twice while both wait")
            self.last_grant = side
        if cache_valid and int(dut.axi_cache_ready.value):
            # The fill takes the base of its take cycle, both halves
            fill_id, record = self.fill_offer
            self.expect_fill.append((fill_id, self.build.address(self.base, record), FILL_LEN))
            self.pending_ar.append(dict(id=fill_id))
            self.fill_offer = None
        if ring_valid and int(dut.axi_command_ready.value):
            self.pending_ar.append(dict(id=ring_id))
            self.ring_offer = None
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            ar = dict(id=int(dut.m_axi_arid.value), addr=int(dut.m_axi_araddr.value),
                      len=int(dut.m_axi_arlen.value), size=int(dut.m_axi_arsize.value),
                      burst=int(dut.m_axi_arburst.value), cache=int(dut.m_axi_arcache.value),
                      prot=int(dut.m_axi_arprot.value), cycle=self.cycle)
            self.ar.append(ar)
            match = next((p for p in self.pending_ar if p["id"] == ar["id"]), None)
            if match is None:
                self.errors.append(f"cycle {self.cycle}: AR with ID {ar['id']} never requested")
            else:
                self.pending_ar.remove(match)
            self.bursts.append(dict(id=ar["id"], len=ar["len"],
                                    due=self.cycle + self.rnd.randint(5, 60)))
        if not int(dut.m_axi_rready.value):
            self.errors.append(f"cycle {self.cycle}: rready low")
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value):
            self.sent.append(self.current)
            burst, index = self.beat
            self.beat = None if index == burst["len"] else [burst, index + 1]
        if int(dut.axi_cache_valid.value):
            self.fill_seen.append((int(dut.axi_cache_id.value), int(dut.axi_cache_data.value),
                                   int(dut.axi_cache_last.value), int(dut.axi_cache_error.value)))
        if int(dut.axi_command_valid.value):
            self.ring_seen.append((ring_id, int(dut.axi_command_data.value),
                                   int(dut.axi_command_last.value),
                                   int(dut.axi_command_error.value)))
        counts = int(dut.axi_counts.value)
        reads, beats, errors = self.build.counters
        self.reads += count_step(counts, reads)
        self.beat_steps += count_step(counts, beats)
        self.error_steps += count_step(counts, errors)
        others = counts
        for index in self.build.counters:
            others &= ~(((1 << COUNT_STEP_BITS) - 1) << (COUNT_STEP_BITS * index))
        if others:
            self.errors.append(f"cycle {self.cycle}: steps on another channel's counters")
        self.cause_steps += (int(dut.axi_causes.value) >> CAUSE_DRAM_ERROR) & 1


async def setup(dut, seed_offset, base):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, 40000))
    bench = Bench(dut, rng(seed_offset), base)
    dut._log.info("channel %d, %d fills, %d-bit IDs, interleave %d", bench.build.channel,
                  bench.build.fills, bench.build.id_bits, bench.build.interleave)
    bench.init_inputs()
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    await ReadOnly()
    assert not int(dut.m_axi_rready.value), "rready high in reset"
    assert not int(dut.m_axi_arvalid.value), "arvalid high in reset"
    await RisingEdge(dut.clk)
    await reset(dut)
    cocotb.start_soon(bench.run())
    return bench


async def settle(bench, limit=20000):
    for _ in range(limit):
        if (not bench.fills and not bench.rings and bench.fill_offer is None
                and not bench.pending_ar
                and bench.ring_offer is None and not bench.bursts and bench.beat is None):
            break
        await RisingEdge(bench.dut.clk)
    await ClockCycles(bench.dut.clk, 6)


def check_common(bench, fill_count, rings):
    ring_id = bench.build.ring_id
    assert not bench.errors, bench.errors[:5]
    fill_ars = [a for a in bench.ar if a["id"] != ring_id]
    ring_ars = [a for a in bench.ar if a["id"] == ring_id]
    for ar in bench.ar:
        assert (ar["size"], ar["burst"], ar["cache"], ar["prot"]) == (5, 1, 3, 0), ar
    assert len(bench.expect_fill) == fill_count, "fill requests not all taken"
    got_fill = [(a["id"], a["addr"], a["len"]) for a in fill_ars]
    wrong = [(got, want) for got, want in zip(got_fill, bench.expect_fill) if got != want]
    assert got_fill == bench.expect_fill, f"fill requests differ, first (seen, expected) {wrong[:3]}"
    expect_ring = [(ring_id, addr, length) for addr, length in rings]
    got_ring = [(a["id"], a["addr"], a["len"]) for a in ring_ars]
    assert got_ring == expect_ring, "ring requests differ"
    assert bench.reads == len(bench.ar), f"reads counted {bench.reads} against {len(bench.ar)}"
    assert bench.beat_steps == len(bench.sent), \
        f"beats counted {bench.beat_steps} against {len(bench.sent)}"
    errors = sum(beat[3] for beat in bench.sent)
    assert bench.error_steps == errors, f"errors counted {bench.error_steps} against {errors}"
    assert bench.cause_steps == errors, "DRAM_ERROR cause"
    fill_sent = [(i % bench.build.fills, d, last, e) for i, d, last, e in bench.sent
                 if i != ring_id]
    ring_sent = [beat for beat in bench.sent if beat[0] == ring_id]
    assert bench.fill_seen == fill_sent, "fill beats misrouted"
    assert bench.ring_seen == ring_sent, "ring beats misrouted"


def ring_reads(bench, count, lengths=(0, 1, 7)):
    if bench.build.ring_id is None:
        return []
    rnd = bench.rnd
    return [(0x0000_0010_0000_0000 + 64 * index, rnd.choice(lengths)) for index in range(count)]


@cocotb.test()
async def arbitration_and_routing(dut):
    """Fill and ring requests both pending: grants alternate, R beats go by ID."""
    base = 0x0000_0002_FFFF_C040
    bench = await setup(dut, 1, base)
    # AR stalls keep both requesters waiting often enough to see the alternation
    bench.arready_rate = 0.5
    rnd = bench.rnd
    # More fill IDs drain the fills sooner, so larger builds get more of them
    # to keep fills and ring reads overlapping
    fills = [(index % bench.build.fills, bench.build.record(rnd.getrandbits(16)))
             for index in range(max(200, 12 * bench.build.fills))]
    rings = ring_reads(bench, 120)
    bench.fills.extend(fills)
    bench.rings.extend(rings)
    await settle(bench)
    check_common(bench, len(fills), rings)
    if rings:
        assert bench.contended > 20, f"only {bench.contended} contended grants"


@cocotb.test()
async def fills_alone(dut):
    """Fill requests alone, with records at both ends of the index range."""
    base = 0xFFFF_FFFF_FFFF_0000
    bench = await setup(dut, 2, base)
    indexes = [0, 1, 0xFFFF, 0x8000, 0x7FFF, 0x1FF, 0x200] + list(range(30, 60))
    fills = [(n % bench.build.fills, bench.build.record(index)) for n, index in enumerate(indexes)]
    bench.fills.extend(fills)
    await settle(bench)
    check_common(bench, len(fills), [])


@cocotb.test()
async def rings_alone(dut):
    """Ring reads alone, long bursts, arready mostly low."""
    bench = await setup(dut, 3, 0x1000)
    bench.arready_rate = 0.2
    if bench.build.ring_id is None:
        # Channel 1: a ring request held at its inputs is never taken
        bench.ring_stuck = True
        await ClockCycles(dut.clk, 200)
        check_common(bench, 0, [])
        assert not bench.ar, "AR issued without a fill"
        return
    rings = [(0x4000 + 64 * index, 1 + index % 4) for index in range(40)]
    bench.rings.extend(rings)
    await settle(bench)
    check_common(bench, 0, rings)


@cocotb.test()
async def base_write_between_take_and_ar(dut):
    """A base write after a fill is taken and before its AR leaves changes neither half."""
    old_base = 0x0000_0001_FFFF_FF80
    new_base = 0x0000_0007_0000_0100
    bench = await setup(dut, 4, old_base)
    bench.arready_rate = 0.0
    # The first fill fills the AR register, where it stalls; the second is
    # taken with the old base and waits in the address stage
    first = (1, bench.build.record(0))
    second = (2, bench.build.record(0x21))
    bench.fills.extend([first, second])
    for _ in range(50):
        await RisingEdge(dut.clk)
        if len(bench.expect_fill) == 2:
            break
    assert len(bench.expect_fill) == 2, "second fill not taken"
    await RisingEdge(dut.clk)
    await ReadOnly()
    assert int(dut.fill_valid_q.value), "second fill left the address stage"
    # The low half of the second address carries into the high half
    assert (old_base & 0xFFFF_FFFF) + RECORD_BYTES * (second[1] >> bench.build.interleave) \
        > 0xFFFF_FFFF
    bench.base = new_base
    await ClockCycles(dut.clk, 10)
    bench.arready_rate = 1.0
    await settle(bench)
    check_common(bench, 2, [])
    assert bench.ar[1]["addr"] == bench.build.address(old_base, second[1]), \
        f"address 0x{bench.ar[1]['addr']:016x} mixes two bases"

    # A base changed in every cycle, with AR stalls of every length
    bench.arready_rate = 0.5
    bench.base_churn = 1.0
    rnd = bench.rnd
    fills = [(index % bench.build.fills, bench.build.record(rnd.getrandbits(16)))
             for index in range(150)]
    rings = ring_reads(bench, 60)
    bench.fills.extend(fills)
    bench.rings.extend(rings)
    await settle(bench)
    check_common(bench, 2 + len(fills), rings)
