# ============================================================================
# dmsn_env.py : top-level testbench environment for the scanner
# ============================================================================

import collections
import logging
import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from scapy.layers.inet import IP, TCP
from scapy.packet import Raw

from dmsn_dram import RING_ID, DmsnDram
from dmsn_model import GROUPS, POLICE_COUNTERS, Beat, Model, check_report, parse_report
from dmsn_reassembly import COUNTER_NAMES, RELEASE_DECISION_STAGE, Reassembly, Segment
from dmsn_tables import (BUILDS, FAMILY_A, FAMILY_B, TABLE_BASES, DramImage, Table,
                         add_descriptor)
from dmsn_tb import start_clock

INIT_CYCLES = 6000

# Register offsets
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
INT_STATUS = 0x010
INT_ENABLE = 0x014
TABLE_BASE_LO = 0x018
TABLE_BASE_HI = 0x01C
RING_BASE_LO = 0x020
RING_BASE_HI = 0x024
RING_SIZE = 0x028
RING_PRODUCER = 0x02C
RING_CONSUMER = 0x030
CHAIN_LIMIT = 0x034
CUR_GEN_LO = 0x040
CUR_GEN_HI = 0x044
OLDEST_GEN_LO = 0x048
FILTER_MAP = 0x050
SNAPSHOT = 0x054
VERSION = 0x058
KEY_STATUS = 0x05C
HOLD_WINDOW = 0x060
HOLD_LIMIT = 0x064
REASSEMBLY_STATUS = 0x068
PARITY_LOG = 0x06C
TABLE_BASE1_LO = 0x070
TABLE_BASE1_HI = 0x074
CACHE_RETIRED = 0x078
POLICE_ENABLE = 0x07C
COUNTER_BASE = 0x100
COUNTER_HIGH_BASE = 0x300
KEY_BASE = {FAMILY_A: 0x200, FAMILY_B: 0x280}
POLICE_GROUP = 0x400

CTRL_SCAN = 0x1
CTRL_FIRST_MATCH = 0x2
CTRL_ENGINE = 0x4
CTRL_RESTART = 0x8
CTRL_REASSEMBLY = 0x10
CTRL_SCRUB = 0x20

ENGINE_STOPPED = 3
CAUSE_DESCRIPTOR_FAILED = 0x2
CAUSE_PARITY_CORRECTED = 0x20
CAUSE_PARITY_HARD = 0x40

COUNTERS = ("PACKETS_IN", "BYTES_IN", "PACKETS_OUT", "BYTES_OUT", "CANDIDATES", "BUCKET_HITS",
            "RECORDS_FETCHED", "CACHE_HITS", "CACHE_MISSES", "DRAM_READS", "DRAM_ERRORS",
            "MATCHES", "REPORT_OVERFLOWS", "SEQUENCE_GAPS", "SCAN_ERRORS", "OVERSIZE_PACKETS",
            "PROTOCOL_FAULTS", "DESCRIPTORS_DONE", "DESCRIPTORS_FAILED", "INPUT_STALLS",
            *COUNTER_NAMES, "PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD",
            "CACHE_TAG_PARITY", "CACHE_DATA_PARITY", "FILTER_SCRUBS", "CACHE_SCRUBS",
            "DRAM_BEATS", "DRAM1_READS", "DRAM1_BEATS", "DRAM1_ERRORS", "CACHE_RETIRED",
            *POLICE_COUNTERS)

# Channel 1's base differs from channel 0's in both words
TABLE_BASE, TABLE_BASE1 = TABLE_BASES
RING_BASE = 0x2000_0000

# PARITY_LOG fields
LOG_VALID = 1 << 31
LOG_OVERFLOW = 1 << 30
ARRAY_FILTER = 0
ARRAY_SHADOW = 1
ARRAY_CACHE_TAG = 2
ARRAY_CACHE_DATA = 3
KIND_ON_USE = 0
KIND_BY_SCRUB = 1
KIND_HARD = 2
KIND_ON_SET = 3
ARRAY_NAMES = ("FILTER", "SHADOW", "CACHE_TAG", "CACHE_DATA")
KIND_NAMES = ("ON_USE", "BY_SCRUB", "HARD", "ON_SET")


def counter_address(number):
    """Low word of counter number. Counters from 32 on sit in a second block."""
    if number < 32:
        return COUNTER_BASE + 8 * number
    return COUNTER_HIGH_BASE + 8 * (number - 32)


def build_of(dut):
    name = os.environ.get("DMSN_BUILD")
    if name is None:
        name = next((n for n in ("large", "layout") if n in dut._name), "small")
    return BUILDS[name]


def parse_reassembly_status(value):
    return {"lines": value & 0xFFFF, "descriptors": (value >> 16) & 0x1FF,
            "entries": value >> 25}


def parse_parity_log(value):
    return {"valid": bool(value & LOG_VALID), "overflow": bool(value & LOG_OVERFLOW),
            "array": (value >> 18) & 0x3, "kind": (value >> 16) & 0x3,
            "location": value & 0xFFFF}


def parity_log_value(array, kind, location, overflow=False):
    return LOG_VALID | (LOG_OVERFLOW if overflow else 0) | (array << 18) | (kind << 16) | location


def describe_parity_log(value):
    log = parse_parity_log(value)
    if not log["valid"]:
        return f"0x{value:08x} (empty)"
    return (f"0x{value:08x} ({ARRAY_NAMES[log['array']]} {KIND_NAMES[log['kind']]} at "
            f"0x{log['location']:04x}{', overflow' if log['overflow'] else ''})")


def filter_location(physical, segment, word):
    return (physical << 10) | (segment << 7) | word


def cache_location(set_index, way, word=0):
    return (set_index << 6) | (way << 4) | word


def offer_write(dut, address, value):
    """Drive a register write's address and data by hand, with the response taken."""
    dut.s_axil_awaddr.value = address
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = value
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_bready.value = 1

async def take_write(dut):
    """Clock edges until the address and data of a write offered by hand were both taken."""
    address_open = data_open = True
    edges = 0
    while address_open or data_open:
        await RisingEdge(dut.clk)
        edges += 1
        if address_open and int(dut.s_axil_awready.value):
            address_open = False
            dut.s_axil_awvalid.value = 0
        if data_open and int(dut.s_axil_wready.value):
            data_open = False
            dut.s_axil_wvalid.value = 0
    return edges


def police_group_value(rate, burst):
    return (rate & 0xFFFF) | ((burst & 0xFF) << 16)


def parse_key_status(value, filters):
    return {"in_use": [bool(value & 1), bool(value & 2)],
            "family": [(value >> (4 + f)) & 1 for f in range(filters)],
            "holds": [bool((value >> (16 + f)) & 1) for f in range(filters)]}


# ============================================================================
# Traffic
# ============================================================================

class Traffic:
    """TCP segment streams per flow, cut into input beats."""

    def __init__(self, build, seed=0):
        self.build = build
        self.random = random.Random(seed)
        self.next_seq = {}

    def segment(self, flow, payload, seq=None, stream=True, groups=0xFFFF):
        if seq is None:
            seq = self.next_seq.setdefault(flow, self.random.getrandbits(32))
        packet = IP(src="10.0.0.1", dst="10.0.0.2") / TCP(
            sport=1024 + flow % 60000, dport=80, seq=seq, flags="PA") / Raw(load=payload)
        data = bytes(packet[TCP].payload)
        seq = int(packet[TCP].seq)
        self.next_seq[flow] = (seq + len(data)) & 0xFFFFFFFF
        return self.beats(data, flow, seq, stream, groups)

    def beats(self, data, flow=0, seq=0, stream=False, groups=0xFFFF):
        width = self.build.beat_bytes
        beats = []
        for start in range(0, max(len(data), 1), width):
            chunk = data[start:start + width]
            beats.append(Beat(chunk.ljust(width, b"\0"), (1 << len(chunk)) - 1,
                              start + width >= len(data), flow, seq, stream, groups))
        return beats


# ============================================================================
# Environment
# ============================================================================

def describe(slot):
    """Packet number, flow, fate and port cycles, for ordering messages."""
    segment = slot.segment
    return (f"packet {slot.number} (flow {segment.flow} {segment.fate}"
            f"{' ' + segment.release if segment.release else ''}, port cycles "
            f"{segment.first_cycle}..{segment.last_cycle})")


class Slot:
    def __init__(self, number):
        self.number = number
        self.expected = None
        self.first_cycle = None
        self.last_cycle = None
        self.segment = None
        self.key = None
        self.held = False
        self.floating = False
        self.group = None


class Env:
    def __init__(self, dut, seed=1, latency=(100, 400), input_pause=0.0, output_pause=0.3,
                 build=None, channel_latency=None):
        self.dut = dut
        self.build = build or build_of(dut)
        self.random = random.Random(seed)
        self.images = [DramImage() for _ in range(self.build.channels)]
        self.image = self.images[0]
        self.table = Table(self.build, self.images, TABLE_BASES)
        self.model = Model(self.build, self.table)
        self.traffic = Traffic(self.build, seed + 1)
        self.input_pause = input_pause
        self.output_pause = output_pause
        self.generations = (0,)
        self.first_match = False
        self.check_reports = True
        self.errors = []
        self.cycle = 0
        self.dram_snapshot = None
        self.expected_retired = 0
        self.ring_size = 8
        self.ring_producer = 0
        self.police_writes = []
        self.filter_handles = {}

        self.queue = collections.deque()
        self.current = None
        self.beat_index = 0
        self.in_valid = False
        self.valid_driven = False
        self.out_ready = False
        self.slots = collections.deque()
        self.open_slot = None
        self.done = []
        self.output_beats = []
        self.packets_sent = 0
        self.packets_checked = 0
        self.valid_cycles = 0
        self.accepted_cycles = 0
        self.saturate = False

        # Reassembly: once it has been turned on, slots are made in scanner order
        self.reassembly = Reassembly(self.model)
        self.reassembly.packet_state = lambda: (self.generations, self.first_match)
        self.reassembly_used = False
        self.open_segment = None
        self.paused = False
        self.ctrl_engine = True
        self.ctrl_scan = True
        self.ctrl_scrub = True

        self.input_ports = (dut.s_axis_tdata, dut.s_axis_tkeep, dut.s_axis_tlast, dut.s_axis_tuser,
                            dut.s_axis_tvalid)
        self.keep_mask = (1 << self.build.beat_bytes) - 1
        self.zero_inputs()
        start_clock(dut.clk, dut.rst_n)
        # A latency is a range of cycles or a fixed count, and channel_latency
        # gives one for each channel
        latencies = channel_latency or [latency] * self.build.channels
        self.drams = [DmsnDram(dut, image, dut.clk, dut.rst_n, latencies[channel],
                               seed + 2 + 97 * channel, prefix=("m_axi", "m_axi1")[channel],
                               channel=channel, fills=self.build.fills, ring=channel == 0,
                               record_of=self.record_of)
                      for channel, image in enumerate(self.images)]
        self.dram = self.drams[0]
        # The register master has no reset input, so that a test can drive the
        # port by hand around a reset without the master clearing it.
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk)
        self.axil.write_if.log.setLevel(logging.WARNING)
        self.axil.read_if.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._run())

    def zero_inputs(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.s_axis_tvalid.value = 0
        self.valid_driven = False
        dut.s_axis_tdata.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.m_axis_tready.value = 0
        # Every valid into the block starts low, because the simulator starts
        # from random values and a channel model only lowers valid after a
        # handshake or once it runs.
        names = ["m_axi_arready", "m_axi_rvalid", "s_axil_awvalid", "s_axil_wvalid",
                 "s_axil_bready", "s_axil_arvalid", "s_axil_rready"]
        if self.build.channels == 2:
            names += ["m_axi1_arready", "m_axi1_rvalid"]
        for name in names:
            getattr(dut, name).value = 0

    def record_of(self, channel, address):
        """Record a fill reads, for the DRAM channels' checks. The table can be replaced."""
        return self.table.record_of(channel, address)

    def fail(self, message):
        self.errors.append(message)
        if len(self.errors) <= 20:
            self.dut._log.error(message)

    # ---------------------------------------------------------------- reset

    async def reset(self, cycles=8, wait_init=True):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        self.flush()
        self.table.reset_block()
        self.dut.rst_n.value = 1
        if wait_init:
            await self.wait_init()

    async def restart(self, cycles=8):
        """Reset under traffic, then configure and reload before the queue goes on."""
        waiting = self.queue
        self.queue = collections.deque()
        settings = (self.reassembly.enabled, self.reassembly.window, self.reassembly.limit)
        await self.reset(cycles)
        await self.configure(self.model.chain_limit, self.first_match)
        if settings[0]:
            await self.set_reassembly(*settings)
        await self.reload()
        self.queue = waiting

    def flush(self):
        """Drop everything in flight, as a reset does."""
        self.current = None
        self.in_valid = False
        self.dut.s_axis_tvalid.value = 0
        self.valid_driven = False
        self.slots.clear()
        self.open_slot = None
        self.open_segment = None
        self.output_beats = []
        self.model.reset()
        self.reassembly.reset()
        self.ring_producer = 0
        self.done = []
        self.packets_sent = 0
        self.packets_checked = 0
        self.valid_cycles = 0
        self.accepted_cycles = 0

    async def wait_init(self, limit=INIT_CYCLES + 100):
        start = self.cycle
        while True:
            status = await self.read(STATUS)
            if status & 1:
                return self.cycle - start
            if self.cycle - start > limit:
                raise AssertionError(f"STATUS.INIT_DONE not set after {limit} cycles")
            await ClockCycles(self.dut.clk, 50)

    # ---------------------------------------------------------------- registers

    async def write(self, address, value):
        response = await self.axil.write(address, int(value).to_bytes(4, "little"))
        if int(response.resp) != 0:
            raise AssertionError(f"register write 0x{address:03x} answered {response.resp}")

    async def read(self, address, allow_error=False):
        response = await self.axil.read(address, 4)
        if int(response.resp) != 0 and not allow_error:
            raise AssertionError(f"register read 0x{address:03x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def write64(self, address, value):
        await self.write(address, value & 0xFFFFFFFF)
        await self.write(address + 4, value >> 32)

    async def read64(self, address):
        low = await self.read(address)
        return low | (await self.read(address + 4) << 32)

    def dram_counts(self):
        """DRAM counters as the channel models count them, or None while a read is out."""
        if any(dram.outstanding() or dram.pending for dram in self.drams):
            return None
        counts = {}
        for channel, prefix in enumerate(("DRAM", "DRAM1")):
            seen = self.drams[channel].since_reset() if channel < len(self.drams) else (0, 0, 0)
            counts.update(zip((f"{prefix}_READS", f"{prefix}_BEATS", f"{prefix}_ERRORS"), seen))
        return counts

    async def counters(self, names=COUNTERS):
        """Counters after a SNAPSHOT write.

        When no DRAM read was out across the write, the DRAM counts the channel
        models saw are kept in dram_snapshot, else it is None.
        """
        before = self.dram_counts()
        await self.write(SNAPSHOT, 1)
        self.snapshot_cycle = self.cycle
        after = self.dram_counts()
        self.dram_snapshot = before if before == after else None
        values = {}
        for name in names:
            values[name] = await self.read64(counter_address(COUNTERS.index(name)))
        return values

    async def configure(self, chain_limit=4, first_match=False):
        identity = await self.read(ID)
        build = await self.read(BUILD)
        if identity != 0x444D534E or build & 0xFF != self.build.beat_bytes or (
                (build >> 8) & 0xF) != self.build.classes:
            raise AssertionError(f"ID 0x{identity:08x} BUILD 0x{build:08x} for the "
                                 f"{self.build.name} build")
        await self.write64(TABLE_BASE_LO, self.table.bases[0])
        if self.build.channels == 2:
            await self.write64(TABLE_BASE1_LO, self.table.bases[1])
        await self.write64(RING_BASE_LO, RING_BASE)
        await self.write(RING_SIZE, self.ring_size)
        await self.set_chain_limit(chain_limit)
        await self.set_ctrl(first_match=first_match)

    async def set_ctrl(self, first_match=False, engine=True, scan=True, reassembly=None,
                       scrub=None):
        """Write CTRL. Reassembly and scrub keep their state unless given.

        Use set_reassembly to change reassembly.
        """
        if reassembly is None:
            reassembly = self.reassembly.enabled
        if scrub is None:
            scrub = self.ctrl_scrub
        value = (CTRL_SCAN if scan else 0) | (CTRL_FIRST_MATCH if first_match else 0)
        value |= CTRL_ENGINE if engine else 0
        value |= CTRL_REASSEMBLY if reassembly else 0
        value |= CTRL_SCRUB if scrub else 0
        await self.write(CTRL, value)
        self.first_match = first_match
        self.ctrl_engine = engine
        self.ctrl_scan = scan
        self.ctrl_scrub = scrub

    # ---------------------------------------------------------------- reassembly

    async def quiesce(self, cycles=RELEASE_DECISION_STAGE + 4):
        """Stop offering packets at the next boundary and let every decision settle."""
        self.paused = True
        while self.current is not None:
            await ClockCycles(self.dut.clk, 1)
        await ClockCycles(self.dut.clk, cycles)

    def resume(self):
        self.paused = False

    async def set_reassembly(self, enabled=True, window=None, limit=None):
        """Turn reassembly on or off and set HOLD_WINDOW and HOLD_LIMIT, with the input paused.

        The input stays paused while the change takes effect, so the model
        knows which side of it every segment falls on. Turning reassembly off
        flushes every entry. The flush is visited by the age scan, so the
        input waits a pass of the hole table before it goes on.
        """
        self.reassembly_used = True
        await self.quiesce()
        if window is not None:
            await self.write(HOLD_WINDOW, window)
        if limit is not None:
            await self.write(HOLD_LIMIT, limit)
        if enabled is not None:
            await self.set_ctrl(self.first_match, self.ctrl_engine, self.ctrl_scan, enabled)
        self.make_slots(self.reassembly.configure(enabled, window, limit, self.cycle))
        if enabled is False:
            await ClockCycles(self.dut.clk, self.build.hole_entries + 16)
        self.resume()

    async def reassembly_status(self):
        value = await self.read(REASSEMBLY_STATUS)
        status = parse_reassembly_status(value)
        status["value"] = value
        return status

    async def check_reassembly_status(self, what=""):
        """Compare REASSEMBLY_STATUS with the model, with the input quiet."""
        seen = await self.reassembly_status()
        want = self.reassembly.status()
        if {name: seen[name] for name in want} != want:
            self.fail(f"REASSEMBLY_STATUS{' ' + what if what else ''} 0x{seen['value']:08x}: "
                      f"{seen}, expected {want}")
        return seen

    def releases_pending(self):
        return any(hole.release is not None for hole in self.reassembly.holes.values())

    async def wait_released(self, limit=None):
        """Wait until the buffer holds nothing, timeouts included, and every report is in."""
        if limit is None:
            limit = self.reassembly.limit + 4 * self.build.hole_entries + 20000
        start = self.cycle
        while self.reassembly.holes or self.queue or self.current is not None or self.slots:
            if self.cycle - start > limit:
                raise AssertionError(f"wait_released: {len(self.reassembly.holding())} held "
                                     f"and {len(self.slots)} packets owed after {limit} "
                                     f"cycles")
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, 4)

    # ---------------------------------------------------------------- keys

    async def write_key(self, bank, words, first=0):
        """Write key words from word index first on. True for each write answered OKAY.

        Only accepted words change the table's copy of the bank.
        """
        answers = []
        for index, word in enumerate(words, first):
            response = await self.axil.write(KEY_BASE[bank] + 4 * index,
                                             int(word).to_bytes(4, "little"))
            accepted = int(response.resp) == 0
            if accepted:
                self.table.set_key(bank, index, int(word))
            answers.append(accepted)
        return answers

    async def key_status(self):
        """KEY_STATUS as a dict of bank in use (A, B), family and holds per filter."""
        value = await self.read(KEY_STATUS)
        status = parse_key_status(value, self.build.filters)
        status["value"] = value
        return status

    async def check_key_status(self, what="", settle=None, limit=4000):
        """Compare KEY_STATUS with the table, letting filters in settle finish a clear.

        A filter listed in settle may still show its holds flag until its
        background clear ends, and the bank in-use bits may lag with it. Returns
        the number of cycles the status took to settle.
        """
        want = self.table.key_status()
        start = self.cycle
        while True:
            seen = await self.key_status()
            value = seen.pop("value")
            if seen == want:
                return self.cycle - start
            clearing = set(settle or ())
            lagging = [f for f in range(self.build.filters)
                       if seen["holds"][f] != want["holds"][f]]
            if (clearing and seen["family"] == want["family"]
                    and all(f in clearing and seen["holds"][f] for f in lagging)
                    and self.cycle - start < limit):
                await ClockCycles(self.dut.clk, 4)
                continue
            self.fail(f"KEY_STATUS{' ' + what if what else ''} 0x{value:08x}: {seen}, "
                      f"expected {want}")
            return None

    # ---------------------------------------------------------------- policing

    async def set_police(self, enable=None, rates=None, bursts=None):
        """Write POLICE_GROUP of every group named, then POLICE_ENABLE.

        The model takes each write once its response is in, so a packet whose
        first beat is accepted while a write is out may be taken either way.
        self.police_writes logs (first cycle, response cycle) of every write.
        """
        rates = dict(rates.items() if isinstance(rates, dict) else enumerate(rates or ()))
        bursts = dict(bursts.items() if isinstance(bursts, dict) else enumerate(bursts or ()))
        for group in sorted(set(rates) | set(bursts)):
            rate = rates.get(group, self.model.police_rate[group])
            burst = bursts.get(group, self.model.police_burst[group])
            start = self.cycle
            await self.write(POLICE_GROUP + 4 * group, police_group_value(rate, burst))
            self.model.set_police(rates={group: rate}, bursts={group: burst})
            self.police_writes.append((start, self.cycle))
        if enable is not None:
            start = self.cycle
            await self.write(POLICE_ENABLE, enable)
            self.model.set_police(enable=enable)
            self.police_writes.append((start, self.cycle))

    async def read_police(self):
        """POLICE_ENABLE and the (rate, burst) of every group."""
        enable = await self.read(POLICE_ENABLE)
        groups = []
        for group in range(GROUPS):
            value = await self.read(POLICE_GROUP + 4 * group)
            groups.append((value & 0xFFFF, (value >> 16) & 0xFF))
        return enable, groups

    async def set_chain_limit(self, limit):
        await self.write(CHAIN_LIMIT, limit)
        self.model.chain_limit = limit

    # ---------------------------------------------------------------- backdoor

    def bloom(self):
        return self.dut.u_top.u_bloom

    def filter_shadows(self, physical, segment):
        node = self.bloom().g_filter[physical].g_segment[segment]
        return [node.u_shadow_a, node.u_shadow_b]

    def filter_copies(self, physical, segment):
        """Read-port RAMs of every copy, in (copy, port) order."""
        node = self.bloom().g_filter[physical].g_segment[segment]
        rams = []
        for copy in range(self.build.copies):
            outer = node.g_copy[copy].u_copy
            rams += [outer.g_copy[port].u_copy for port in range(2)]
        return rams

    def filter_rams(self, physical, segment):
        """Both shadows, then every read port of every copy."""
        return self.filter_shadows(physical, segment) + self.filter_copies(physical, segment)

    def filter_memories(self, physical, segment, words):
        """Word handles of every RAM of one filter segment, in filter_rams order."""
        key = (physical, segment)
        if key not in self.filter_handles:
            self.filter_handles[key] = [[ram.g_flops.memory[index] for index in range(words)]
                                        for ram in self.filter_rams(physical, segment)]
        return self.filter_handles[key]

    # Writes are applied in small batches, because the simulator takes far
    # longer to apply one batch of a hundred thousand deposits than many small ones.
    # A deposit leaves the block's holds flags and extension-row in-use bits
    # clear, as a reset left them, so the table clears its own copies with it.
    async def load_filters(self, physicals=None):
        physicals = sorted(self.table.dirty_filters) if physicals is None else physicals
        for physical in physicals:
            self.table.holds[physical] = False
            for segment in range(8):
                words = self.table.filter_words(physical, segment)
                for memory in self.filter_memories(physical, segment, len(words)):
                    for handle, word in zip(memory, words):
                        handle.value = word
                await Timer(1, "ps")
        self.table.dirty_filters.clear()

    async def load_buckets(self):
        memory = self.dut.u_top.u_tracker.u_bucket_table.g_flops.memory
        for count, row in enumerate(sorted(self.table.dirty_rows)):
            memory[row].value = self.table.rows[row].pack(self.build)
            if row >= self.build.buckets:
                self.table.row_in_use[row - self.build.buckets] = False
            if count % 512 == 511:
                await Timer(1, "ps")
        await Timer(1, "ps")
        self.table.dirty_rows.clear()

    def linked_rows(self):
        """Home rows in use and the extension rows on their chains."""
        rows = []
        for bucket in range(self.build.buckets):
            row = bucket
            while row is not None:
                if any(self.table.rows[row].slots) or self.table.rows[row].next is not None:
                    rows.append(row)
                row = self.table.rows[row].next
        return rows

    def compare_tables(self, filters=True, extra_rows=(), copies=False):
        """Read the bucket rows and filter shadows back and compare with the host view.

        Stored words are compared whole, parity included. The host view sets
        each filter's bits with its own family's key.
        """
        memory = self.dut.u_top.u_tracker.u_bucket_table.g_flops.memory
        rows = self.linked_rows()
        rows += sorted(set(extra_rows) - set(rows))
        self.dut._log.info(f"comparing {len(rows)} bucket rows"
                           f"{' and every filter' if filters else ''}")
        for row in rows:
            want = self.table.rows[row].pack(self.build)
            seen = int(memory[row].value)
            if seen != want:
                self.fail(f"bucket row {row}: 0x{seen:x} expected 0x{want:x}")
        if filters:
            for physical in range(self.build.filters):
                for segment in range(8):
                    words = self.table.filter_words(physical, segment)
                    rams = self.filter_rams(physical, segment)
                    names = ["shadow A", "shadow B"]
                    if copies:
                        names += [f"copy {c} port {p}" for c in range(self.build.copies)
                                  for p in range(2)]
                    for name, ram in zip(names, rams):
                        memory = ram.g_flops.memory
                        seen = [int(memory[index].value) for index in range(len(words))]
                        if seen != words:
                            wrong = next(i for i in range(len(words)) if seen[i] != words[i])
                            self.fail(f"filter {physical} (family "
                                      f"{'AB'[self.table.family[physical]]}) segment "
                                      f"{segment} {name} differs, first at word {wrong}: "
                                      f"0x{seen[wrong]:09x} expected 0x{words[wrong]:09x}")
        self.check()

    async def backdoor(self):
        await self.load_filters()
        await self.load_buckets()

    async def reload(self):
        """Load every linked row and every filter again, as after a reset."""
        self.table.dirty_rows = {row for row, r in enumerate(self.table.rows)
                                 if any(r.slots) or r.next is not None}
        self.table.reset_map()
        self.table.refilter()
        await self.backdoor()

    # ---------------------------------------------------------------- ring

    def ring_address(self, index):
        return RING_BASE + 64 * (index & ((1 << self.ring_size) - 1))

    async def post(self, descriptors, wait=True, limit=200000):
        for image in descriptors:
            self.image.write(self.ring_address(self.ring_producer), image)
            self.ring_producer = (self.ring_producer + 1) & 0xFFFF
        await self.write(RING_PRODUCER, self.ring_producer)
        if wait:
            await self.wait_ring(limit)

    async def wait_ring(self, limit=200000):
        start = self.cycle
        while True:
            consumer = await self.read(RING_CONSUMER)
            if consumer == self.ring_producer:
                return
            status = await self.read(STATUS)
            if (status >> 4) & 0xF:
                raise AssertionError(f"command engine error {(status >> 4) & 0xF} "
                                     f"at descriptor {consumer}")
            if self.cycle - start > limit:
                raise AssertionError(f"ring stuck at {consumer} of {self.ring_producer}")
            await ClockCycles(self.dut.clk, 20)

    async def wait_stopped(self, limit=4000):
        """Poll until the engine stops or empties the ring, and return STATUS."""
        start = self.cycle
        while True:
            status = await self.read(STATUS)
            if (status >> 2) & 0x3 == ENGINE_STOPPED or self.cycle - start > limit:
                return status
            if await self.read(RING_CONSUMER) == self.ring_producer:
                return await self.read(STATUS)
            await ClockCycles(self.dut.clk, 10)

    async def watch_record(self, record, log):
        """Append [issue cycle, answer cycle] for every fill of one record."""
        channel, address = self.table.record_address(record)
        await self.watch_reads(address, log, channel)

    async def watch_reads(self, address, log, channel=0):
        """Append [issue cycle, answer cycle] for every DRAM read of one address."""
        edge = RisingEdge(self.dut.clk)
        open_reads = {}
        dram = self.drams[channel]
        while True:
            await edge
            pending = [r for r in dram.pending if r.address == address]
            for request in pending:
                if request not in open_reads:
                    open_reads[request] = [self.cycle, None]
                    log.append(open_reads[request])
            for request in [r for r in open_reads if r not in pending]:
                open_reads.pop(request)[1] = self.cycle

    async def add_through_ring(self, signatures, generation, batch=64):
        """ADD every signature, committing the last one in each batch."""
        images = []
        for index, signature in enumerate(signatures):
            signature.add_gen = generation
            row, new_row, head = self.table.add(signature)
            commit = generation if index == len(signatures) - 1 else None
            images.append(add_descriptor(self.table, signature, row, new_row, head, commit))
        for start in range(0, len(images), batch):
            await self.post(images[start:start + batch], wait=False)
            await self.wait_ring()
        self.table.dirty_rows.clear()
        self.table.dirty_filters.clear()

    # ---------------------------------------------------------------- breakdown

    def probe_fields(self, handle, width=None):
        """Per-channel fields of a packed probe net, channel 0 in the low bits."""
        channels = self.build.channels
        width = width or len(handle) // channels
        value = int(handle.value)
        return [(value >> (width * channel)) & ((1 << width) - 1) for channel in range(channels)]

    async def breakdown(self, cycles):
        """Means and peaks, sampled every cycle of a window, of where lookups wait.

        Gives tracker entries busy, and per channel the fills in flight, the
        lookups on the wait list and the lookups parked each cycle. The probe
        nets are only read.
        """
        top = self.dut.u_top
        available = top.u_tracker.u_entries.available_q
        probes = {"fills_in_flight": top.u_cache.fills_in_flight,
                  "parked": top.u_cache.parked_count,
                  "park_pushes": top.u_cache.park_pushes}
        widths = {"park_pushes": 2}
        sums = {name: [0] * self.build.channels for name in probes}
        peaks = {name: [0] * self.build.channels for name in probes}
        busy_sum = busy_peak = 0
        edge = RisingEdge(self.dut.clk)
        for _ in range(cycles):
            await edge
            busy = self.build.tracker_entries - int(available.value)
            busy_sum += busy
            busy_peak = max(busy_peak, busy)
            for name, handle in probes.items():
                for channel, value in enumerate(self.probe_fields(handle, widths.get(name))):
                    sums[name][channel] += value
                    peaks[name][channel] = max(peaks[name][channel], value)
        result = {"cycles": cycles, "busy_entries": busy_sum / cycles,
                  "busy_entries_peak": busy_peak}
        for name in probes:
            result[name] = [total / cycles for total in sums[name]]
            result[name + "_peak"] = peaks[name]
        return result

    # ---------------------------------------------------------------- traffic

    def send(self, beats):
        self.queue.append(beats)

    def send_segment(self, flow, payload, **fields):
        self.send(self.traffic.segment(flow, payload, **fields))

    async def drain(self, limit=200000):
        start = self.cycle
        while self.queue or self.current is not None or self.slots or self.releases_pending():
            if self.cycle - start > limit:
                raise AssertionError(f"drain: {len(self.slots)} packets still owed after "
                                     f"{limit} cycles")
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, 4)

    def dram_reads(self):
        """Reads taken on every channel."""
        return sum(dram.reads for dram in self.drams)

    def fill_pending(self, record):
        """A fill of the record is waiting for its answer."""
        channel, address = self.table.record_address(record)
        return any(r.arid != RING_ID and r.address == address
                   for r in self.drams[channel].pending)

    def check(self):
        for dram in self.drams:
            for violation in dram.violations[:5]:
                self.fail(f"AXI read request {violation}")
            dram.violations = []
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # ---------------------------------------------------------------- cycle loop

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        rst_n = dut.rst_n
        in_valid = dut.s_axis_tvalid
        in_ready = dut.s_axis_tready
        out_valid = dut.m_axis_tvalid
        out_ready = dut.m_axis_tready
        out_fields = (dut.m_axis_tdata, dut.m_axis_tkeep, dut.m_axis_tlast, dut.m_axis_tuser)
        draw = self.random.random
        while True:
            await edge
            self.cycle += 1
            if not int(rst_n.value):
                continue

            # Releases decided before this cycle enter ahead of new input
            if self.reassembly_used:
                self.make_slots(self.reassembly.advance(self.cycle))

            # Input handshake
            if self.in_valid:
                self.valid_cycles += 1
                if int(in_ready.value):
                    self.accepted_cycles += 1
                    self.input_accepted()

            # Output handshake
            if self.out_ready and int(out_valid.value):
                self.output_beat(*(int(field.value) for field in out_fields))

            # Next input beat. tvalid is written only when it changes, because
            # on Verilator every write costs an evaluation of the whole model.
            if not self.in_valid:
                if self.saturate or draw() >= self.input_pause:
                    self.present()
                if not self.in_valid and self.valid_driven:
                    in_valid.value = 0
                    self.valid_driven = False

            ready = draw() >= self.output_pause
            if ready != self.out_ready:
                out_ready.value = int(ready)
                self.out_ready = ready

    def present(self):
        """Drive the next queued beat, if any."""
        if self.current is None and self.queue and not self.paused:
            self.current = self.queue.popleft()
            self.beat_index = 0
        if self.current is None:
            return
        data, keep, last, user, valid = self.input_ports
        beat = self.current[self.beat_index]
        data.value = int.from_bytes(beat.data, "little")
        keep.value = beat.keep & self.keep_mask
        last.value = int(beat.last)
        user.value = beat.user()
        valid.value = 1
        self.in_valid = True
        self.valid_driven = True

    def input_accepted(self):
        if self.reassembly_used:
            self.segment_accepted()
            return
        beat = self.current[self.beat_index]
        if self.beat_index == 0:
            slot = Slot(self.packets_sent)
            slot.first_cycle = self.cycle
            slot.generations = self.generations
            slot.first_match = self.first_match
            slot.police = self.model.sample_police(beat.groups)
            self.packets_sent += 1
            self.slots.append(slot)
            self.open_slot = slot
        self.beat_index += 1
        self.in_valid = False
        if beat.last:
            slot = self.open_slot
            slot.last_cycle = self.cycle
            slot.expected = self.model.accept(self.current, slot.generations, slot.first_match,
                                              slot.police)
            self.current = None
            self.open_slot = None

    def segment_accepted(self):
        """Port beat with reassembly in use: slots are made as segments enter the scanner."""
        beat = self.current[self.beat_index]
        if self.beat_index == 0:
            segment = Segment(self.packets_sent, beat.flow, beat.seq, beat.stream, beat.groups,
                              beat.last and not beat.keep & 1, self.cycle)
            self.packets_sent += 1
            self.open_segment = segment
            self.make_slots(self.reassembly.first_beat(segment, self.cycle))
        self.beat_index += 1
        self.in_valid = False
        if beat.last:
            segment = self.open_segment
            taken = self.model.port(self.current)
            self.make_slots(self.reassembly.last_beat(segment, taken, self.cycle))
            if segment.fate == "scan":
                segment.slot.expected = segment.expected
                segment.slot.last_cycle = self.cycle
            self.current = None
            self.open_segment = None
        for warning in self.reassembly.warnings:
            self.fail(f"cycle {self.cycle}: {warning}")
        self.reassembly.warnings.clear()

    def make_slots(self, segments):
        for segment in segments:
            slot = Slot(segment.number)
            slot.segment = segment
            segment.slot = slot
            slot.generations = segment.generations
            slot.first_match = segment.first_match
            slot.key = (segment.flow if segment.stream and segment.flow < self.build.flows
                        else None)
            slot.held = segment.held
            slot.floating = segment.floating
            slot.group = segment.group
            slot.expected = segment.expected
            if not segment.held:
                slot.first_cycle = segment.first_cycle
                slot.last_cycle = segment.last_cycle
            self.slots.append(slot)

    def owed_slot(self, user):
        """The slot a report belongs to, checking each flow's order and the order across flows.

        A released segment may pass, and be passed by, other segments of its
        group, and a segment flushed by a timeout may pass or be passed by any
        other flow's.
        """
        if not self.reassembly_used:
            return self.slots.popleft()
        flow = user & 0xFFFF
        key = flow if (user >> 48) & 1 and flow < self.build.flows else None
        index = next((i for i, slot in enumerate(self.slots) if slot.key == key), None)
        if index is None:
            self.fail(f"cycle {self.cycle}: report with tuser 0x{user:x} matches no packet "
                      f"owed")
            return self.slots.popleft()
        slot = self.slots[index]
        passed = [s for s in list(self.slots)[:index]
                  if not (s.floating or slot.floating
                          or (s.group is not None and s.group == slot.group))]
        if passed:
            self.fail(f"{describe(slot)} left ahead of "
                      f"{', '.join(describe(s) for s in passed[:4])}")
        del self.slots[index]
        return slot

    def output_beat(self, data, keep, last, user):
        self.output_beats.append((data, keep, last, user, self.cycle))
        if last:
            beats = self.output_beats
            self.output_beats = []
            if not self.slots:
                self.fail(f"cycle {self.cycle}: report with no packet owed")
                return
            slot = self.owed_slot(beats[0][3])
            slot.report_cycle = self.cycle
            if slot.expected is None:
                self.fail(f"packet {slot.number}: report before its last beat was accepted")
                return
            self.check_packet(slot, beats)
            self.done.append(slot)
            self.packets_checked += 1

    # ---------------------------------------------------------------- scoreboard

    def check_packet(self, slot, beats):
        expected = slot.expected
        width = self.build.beat_bytes
        full = (1 << width) - 1
        name = f"packet {slot.number} (flow {expected.flow})"
        user = expected.user()
        payload = bytearray()
        report = bytearray()
        payload_beats = [b for b in beats if not (b[3] >> 66) & 1]
        report_beats = [b for b in beats if (b[3] >> 66) & 1]
        if beats[:len(payload_beats)] != payload_beats:
            self.fail(f"{name}: payload beat after a report beat")
            return
        for index, (data, keep, last, tuser, _) in enumerate(payload_beats):
            final = index == len(payload_beats) - 1
            count = bin(keep).count("1")
            if last:
                self.fail(f"{name}: tlast on a payload beat")
            if (tuser & ((1 << 65) - 1)) != user or bool((tuser >> 65) & 1) != final:
                self.fail(f"{name}: payload beat {index} tuser 0x{tuser:x}")
            if (not final and keep != full) or keep != (1 << count) - 1:
                self.fail(f"{name}: payload beat {index} tkeep 0x{keep:x}")
            payload += data.to_bytes(width, "little")[:count]
        for index, (data, keep, last, tuser, _) in enumerate(report_beats):
            final = index == len(report_beats) - 1
            count = bin(keep).count("1")
            if (tuser & ((1 << 66) - 1)) != user:
                self.fail(f"{name}: report beat {index} tuser 0x{tuser:x}")
            if bool(last) != final or (not final and keep != full) or keep != (1 << count) - 1:
                self.fail(f"{name}: report beat {index} tlast {last} tkeep 0x{keep:x}")
            report += data.to_bytes(width, "little")[:count]
        if bytes(payload) != expected.payload:
            self.fail(f"{name}: payload of {len(payload)} bytes differs from the "
                      f"{len(expected.payload)} expected")
        if len(report) < 16:
            self.fail(f"{name}: report of {len(report)} bytes")
            return
        parsed = parse_report(bytes(report))
        if len(report) != 16 + 4 * parsed["count"]:
            self.fail(f"{name}: report of {len(report)} bytes for count {parsed['count']}")
        slot.report = parsed
        if self.check_reports:
            for problem in check_report(expected, parsed):
                self.fail(f"{name}: {problem}")

    # ---------------------------------------------------------------- figures

    def latencies(self):
        """Report latency of every packet that did not pass through the reassembly buffer."""
        return [slot.report_cycle - slot.last_cycle for slot in self.done if not slot.held]


async def watchdog(dut, cycles, what="test"):
    await ClockCycles(dut.clk, cycles)
    raise AssertionError(f"cycle watchdog: {what} ran past {cycles} cycles")


async def start(dut, signatures=(), chain_limit=4, first_match=False, watchdog_cycles=400000,
                reassembly=False, hold_window=None, hold_limit=None, **options):
    """Environment out of reset and configured, with signatures loaded by backdoor."""
    env = Env(dut, seed=cocotb.RANDOM_SEED, **options)
    cocotb.start_soon(watchdog(dut, watchdog_cycles))
    await env.reset()
    await env.configure(chain_limit, first_match)
    if reassembly or hold_window is not None or hold_limit is not None:
        await env.set_reassembly(reassembly, hold_window, hold_limit)
    for signature in signatures:
        env.table.add(signature)
    await env.backdoor()
    return env


async def finish(env, counters=True):
    """Drain, compare every report, and check the counters that follow from them."""
    await env.drain()
    env.check()
    env.dut._log.info("DRAM reads and beats by channel: " + ", ".join(
        f"{dram.reads}/{dram.beats}" for dram in env.drams))
    if env.packets_checked != env.packets_sent:
        raise AssertionError(f"{env.packets_checked} reports for {env.packets_sent} packets")
    if counters:
        values = await env.counters()
        await check_counters(env, values)
    return env


async def check_counters(env, values):
    done = env.done
    held = env.reassembly.holding()
    sums = {
        "PACKETS_IN": len(done) + len(held),
        "PACKETS_OUT": len(done),
        "BYTES_IN": (sum(len(s.expected.payload) for s in done)
                     + sum(len(s.taken.payload) for s in held)),
        "BYTES_OUT": sum(len(s.expected.payload) for s in done),
        "MATCHES": sum(s.report["count"] for s in done),
        "REPORT_OVERFLOWS": sum(s.report["overflow"] for s in done),
        "SEQUENCE_GAPS": sum(s.expected.gap for s in done),
        "OVERSIZE_PACKETS": (sum(s.expected.oversize for s in done)
                             + sum(s.taken.oversize for s in held)),
        "POLICED_PACKETS": sum(s.report["policed"] for s in done),
        **env.reassembly.counters,
    }

    # Dropped hits follow from the model only while no packet is loose
    if not any(s.expected.loose for s in done):
        for group in range(GROUPS):
            sums[f"DROPPED_{group}"] = sum(
                s.expected.dropped for s in done
                if s.expected.police is not None and s.expected.police.group == group)
    # Bytes past the oversize cut may or may not count as taken
    if any(s.expected.oversize for s in done) or any(s.taken.oversize for s in held):
        del sums["BYTES_IN"]
    if env.dram_snapshot is not None:
        sums.update(env.dram_snapshot)
    # Ways retire only where a test plants a stuck bit
    sums["CACHE_RETIRED"] = env.expected_retired
    for name, want in sums.items():
        if name in values and values[name] != want:
            env.fail(f"counter {name} {values[name]} expected {want}")

    # A beat offered across the reset release may stall a few cycles before the
    # block leaves reset inside, and those cycles are not counted.
    stalls = env.valid_cycles - env.accepted_cycles
    if "INPUT_STALLS" in values and not stalls - 4 <= values["INPUT_STALLS"] <= stalls:
        env.fail(f"counter INPUT_STALLS {values['INPUT_STALLS']} expected {stalls}")
    env.check()
