# ============================================================================
# test_axi_read.py : AXI read port arbitration, addresses and routing
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dmsn_tb import reset, rng, start_clock, watchdog

# Small build figures (package and interface specification)
FILLS = 16
RING_ID = 63
RECORD_BYTES = 128
FILL_LEN = 3
COUNT_STEP_BITS = 7
COUNT_DRAM_READS = 9
COUNT_DRAM_ERRORS = 10
CAUSE_DRAM_ERROR = 4
ADDRESS_MASK = (1 << 64) - 1


def count_step(value, index):
    return (value >> (COUNT_STEP_BITS * index)) & ((1 << COUNT_STEP_BITS) - 1)


class Bench:
    def __init__(self, dut, rnd, base):
        self.dut = dut
        self.rnd = rnd
        self.base = base
        self.cycle = 0
        self.fills = collections.deque()
        self.rings = collections.deque()
        self.fill_offer = None
        self.ring_offer = None
        self.arready_rate = 0.7
        self.ar = []
        self.bursts = []
        self.beat = None
        self.sent = []
        self.fill_seen = []
        self.ring_seen = []
        self.reads = 0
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
        # One burst per fill ID and at most four ring reads in flight, as the
        # cache and the command engine issue them
        busy = collections.Counter(b["id"] for b in self.bursts)
        busy.update(a["id"] for a in self.pending_ar)
        if self.beat is not None:
            busy[self.beat[0]["id"]] += 1
        if self.fill_offer is None and self.fills and not busy[self.fills[0][0]]:
            self.fill_offer = self.fills.popleft()
        if self.ring_offer is None and self.rings and busy[RING_ID] < 4:
            self.ring_offer = self.rings.popleft()
        dut.cache_axi_valid.value = int(self.fill_offer is not None)
        if self.fill_offer is not None:
            dut.cache_axi_id.value = self.fill_offer[0]
            dut.cache_axi_record.value = self.fill_offer[1]
        dut.command_axi_valid.value = int(self.ring_offer is not None)
        if self.ring_offer is not None:
            dut.command_axi_addr.value = self.ring_offer[0]
            dut.command_axi_len.value = self.ring_offer[1]
        dut.m_axi_arready.value = int(self.rnd.random() < self.arready_rate)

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
        cache_valid = int(dut.cache_axi_valid.value)
        ring_valid = int(dut.command_axi_valid.value)
        # Round robin is seen at the AR register, where the fill request
        # waits in its address stage
        fill_grant = int(dut.grant_fill.value)
        ring_grant = int(dut.grant_command.value)
        if fill_grant and ring_grant:
            self.errors.append(f"cycle {self.cycle}: both requesters granted")
        if fill_grant or ring_grant:
            side = "fill" if fill_grant else "ring"
            if int(dut.fill_valid_q.value) and ring_valid:
                self.contended += 1
                if side == self.last_grant:
                    self.errors.append(f"cycle {self.cycle}: {side} granted twice while both wait")
            self.last_grant = side
        if cache_valid and int(dut.axi_cache_ready.value):
            self.pending_ar.append(dict(id=self.fill_offer[0]))
            self.fill_offer = None
        if ring_valid and int(dut.axi_command_ready.value):
            self.pending_ar.append(dict(id=RING_ID))
            self.ring_offer = None
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
            ar = dict(id=int(dut.m_axi_arid.value), addr=int(dut.m_axi_araddr.value),
                      len=int(dut.m_axi_arlen.value), size=int(dut.m_axi_arsize.value),
                      burst=int(dut.m_axi_arburst.value), cache=int(dut.m_axi_arcache.value),
                      prot=int(dut.m_axi_arprot.value), cycle=self.cycle)
            self.ar.append(ar)
            match = next(p for p in self.pending_ar if p["id"] == ar["id"])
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
            self.ring_seen.append((RING_ID, int(dut.axi_command_data.value),
                                   int(dut.axi_command_last.value),
                                   int(dut.axi_command_error.value)))
        counts = int(dut.axi_counts.value)
        self.reads += count_step(counts, COUNT_DRAM_READS)
        self.error_steps += count_step(counts, COUNT_DRAM_ERRORS)
        self.cause_steps += (int(dut.axi_causes.value) >> CAUSE_DRAM_ERROR) & 1


async def setup(dut, seed_offset, base):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, 40000))
    bench = Bench(dut, rng(seed_offset), base)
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


def check_common(bench, fills, rings):
    assert not bench.errors, bench.errors[:5]
    fill_ars = [a for a in bench.ar if a["id"] != RING_ID]
    ring_ars = [a for a in bench.ar if a["id"] == RING_ID]
    for ar in bench.ar:
        assert (ar["size"], ar["burst"], ar["cache"], ar["prot"]) == (5, 1, 3, 0), ar
    expect_fill = [(i, (bench.base + RECORD_BYTES * r) & ADDRESS_MASK, FILL_LEN) for i, r in fills]
    got_fill = [(a["id"], a["addr"], a["len"]) for a in fill_ars]
    assert got_fill == expect_fill, "fill requests differ"
    expect_ring = [(RING_ID, addr, length) for addr, length in rings]
    got_ring = [(a["id"], a["addr"], a["len"]) for a in ring_ars]
    assert got_ring == expect_ring, "ring requests differ"
    assert bench.reads == len(bench.ar), f"DRAM_READS {bench.reads} against {len(bench.ar)}"
    errors = sum(beat[3] for beat in bench.sent)
    assert bench.error_steps == errors, f"DRAM_ERRORS {bench.error_steps} against {errors}"
    assert bench.cause_steps == errors, "DRAM_ERROR cause"
    fill_sent = [(i % FILLS, d, last, e) for i, d, last, e in bench.sent if i != RING_ID]
    ring_sent = [beat for beat in bench.sent if beat[0] == RING_ID]
    assert bench.fill_seen == fill_sent, "fill beats misrouted"
    assert bench.ring_seen == ring_sent, "ring beats misrouted"


@cocotb.test()
async def arbitration_and_routing(dut):
    """Fill and ring requests both pending: grants alternate, R beats go by ID."""
    base = 0x0000_0002_FFFF_C040
    bench = await setup(dut, 1, base)
    rnd = bench.rnd
    fills = [(index % FILLS, rnd.getrandbits(16)) for index in range(200)]
    rings = [(0x0000_0010_0000_0000 + 64 * index, rnd.choice((0, 1, 7))) for index in range(120)]
    bench.fills.extend(fills)
    bench.rings.extend(rings)
    await settle(bench)
    check_common(bench, fills, rings)
    assert bench.contended > 20, f"only {bench.contended} contended grants"


@cocotb.test()
async def fills_alone(dut):
    """Fill requests alone, with records at both ends of the index range."""
    base = 0xFFFF_FFFF_FFFF_0000
    bench = await setup(dut, 2, base)
    fills = [(index % FILLS, record) for index, record in
             enumerate([0, 1, 0xFFFF, 0x8000, 0x1FF, 0x200] + list(range(30, 60)))]
    bench.fills.extend(fills)
    await settle(bench)
    check_common(bench, fills, [])


@cocotb.test()
async def rings_alone(dut):
    """Ring reads alone, long bursts, arready mostly low."""
    bench = await setup(dut, 3, 0x1000)
    bench.arready_rate = 0.2
    rings = [(0x4000 + 64 * index, 1 + index % 4) for index in range(40)]
    bench.rings.extend(rings)
    await settle(bench)
    check_common(bench, [], rings)
