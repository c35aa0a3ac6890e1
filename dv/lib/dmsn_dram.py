# ============================================================================
# dmsn_dram.py : read-only AXI4 DRAM channel with out-of-order answers
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_channels import AxiARSink, AxiRSource
from cocotbext.axi.reset import Reset

SLVERR = 2
RING_ID = 127
RECORD_BEATS = 4

# Fixed AR fields: size, burst, cache, prot
FIXED_FIELDS = (5, 1, 3, 0)


class Request:
    def __init__(self, arid, address, beats, size, due, order):
        self.arid = arid
        self.address = address
        self.beats = beats
        self.size = size
        self.due = due
        self.order = order
        self.data = None


class DmsnDram(Reset):
    """One DRAM channel: answers each read after its own latency, oldest first within one ID.

    Every request is checked against the channel's ID range and fixed fields.
    A fill must read a whole record of this channel, which record_of (a
    function of channel and address, giving a record or None) decides. Ring
    reads are taken only where ring is set.

    With snapshot set, a read returns the memory as it was when the request was
    taken, as a read already on its way in a real DRAM does.
    """

    def __init__(self, dut, image, clock, reset, latency=(100, 400), seed=0, prefix="m_axi",
                 channel=0, fills=32, ring=True, record_of=None):
        super().__init__()
        self.image = image
        self.channel = channel
        self.fills = fills
        self.ring = ring
        self.record_of = record_of
        self.snapshot = False
        self.requests = []
        self.clock = clock
        self.latency = latency
        self.latency_by_id = {}
        self.random = random.Random(seed)
        self.bus = AxiReadBus.from_prefix(dut, prefix)
        self.ar_channel = AxiARSink(self.bus.ar, clock, reset, False)
        self.r_channel = AxiRSource(self.bus.r, clock, reset, False)
        self.byte_lanes = len(self.r_channel.bus.rdata) // 8
        self.pending = []
        self.cycle = 0
        self.order = 0
        self.reads = 0
        self.beats = 0
        self.errors = 0
        self.completed = 0
        self.at_reset = (0, 0, 0)
        self.violations = []
        self.hold_task = None
        self._run_cr = None
        self._init_reset(reset, False)

    def _handle_reset(self, state):
        if state:
            if self._run_cr is not None:
                self._run_cr.cancel()
                self._run_cr = None
            self.pending = []
            self.completed = self.reads
            self.at_reset = (self.reads, self.beats, self.errors)
            self.ar_channel.clear()
            self.r_channel.clear()
        elif self._run_cr is None:
            self._run_cr = cocotb.start_soon(self._run())

    # ---------------------------------------------------------------- hooks

    def hold(self, cycles=None):
        """Keep arready low from now, for cycles or until release.

        Called just after a clock edge, no request is taken at the next edge.
        """
        self.release()
        self.ar_channel.pause = True
        self.bus.ar.arready.value = 0
        if cycles is not None:
            self.hold_task = cocotb.start_soon(self._hold_for(cycles))

    async def _hold_for(self, cycles):
        await ClockCycles(self.clock, cycles)
        self.hold_task = None
        self.ar_channel.pause = False

    def release(self):
        if self.hold_task is not None:
            self.hold_task.cancel()
            self.hold_task = None
        self.ar_channel.pause = False

    @property
    def held(self):
        return bool(self.ar_channel.pause)

    def since_reset(self):
        """Reads, beats and error beats since the last reset, as the block counts them."""
        return tuple(now - then for now, then in
                     zip((self.reads, self.beats, self.errors), self.at_reset))

    def outstanding(self):
        """Reads taken whose last beat has not been handed over."""
        return self.reads + self.ar_channel.count() - self.completed

    def add_error(self, address, length):
        self.image.add_error(address, length)

    # ---------------------------------------------------------------- run

    def draw_latency(self, arid):
        latency = self.latency_by_id.get(arid, self.latency)
        if isinstance(latency, int):
            return latency
        return self.random.randint(*latency)

    def check_request(self, arid, address, length, fields):
        where = f"cycle {self.cycle} channel {self.channel}"
        if fields != FIXED_FIELDS:
            self.violations.append(f"{where}: read ID {arid} at 0x{address:x} with size, "
                                   f"burst, cache, prot {fields}")
        if arid == RING_ID and self.ring:
            return
        if arid >= self.fills:
            self.violations.append(f"{where}: read ID {arid} at 0x{address:x}, fill IDs are "
                                   f"below {self.fills}"
                                   f"{f' and ring reads use {RING_ID}' if self.ring else ''}")
            return
        if length + 1 != RECORD_BEATS:
            self.violations.append(f"{where}: fill ID {arid} at 0x{address:x} with arlen "
                                   f"{length}")
        if self.record_of is not None and self.record_of(self.channel, address) is None:
            self.violations.append(f"{where}: fill ID {arid} at 0x{address:x}, which is no "
                                   f"record of this channel")

    async def _run(self):
        edge = RisingEdge(self.clock)
        rvalid = self.bus.r.rvalid
        rready = self.bus.r.rready
        rlast = self.bus.r.rlast
        rresp = self.bus.r.rresp
        while True:
            await edge
            self.cycle += 1

            # Count R handshakes
            if int(rvalid.value) and int(rready.value):
                self.beats += 1
                self.errors += int(rresp.value) == SLVERR
                self.completed += int(rlast.value)

            # Take new requests
            while not self.ar_channel.empty():
                ar = self.ar_channel.recv_nowait()
                arid = int(ar.arid)
                address = int(ar.araddr)
                fields = (int(ar.arsize), int(ar.arburst), int(ar.arcache), int(ar.arprot))
                self.check_request(arid, address, int(ar.arlen), fields)
                request = Request(arid, address, int(ar.arlen) + 1, 1 << int(ar.arsize),
                                  self.cycle + self.draw_latency(arid), self.order)
                if self.snapshot:
                    request.data = self.read_beats(request)
                self.order += 1
                self.reads += 1
                self.requests.append((self.cycle, arid, request.address))
                self.pending.append(request)

            # Answer one due request whenever the R channel is idle
            if (self.pending and self.r_channel.empty()
                    and min(request.due for request in self.pending) <= self.cycle):
                oldest = {}
                for request in self.pending:
                    if request.arid not in oldest or request.order < oldest[request.arid].order:
                        oldest[request.arid] = request
                due = [r for r in oldest.values() if r.due <= self.cycle]
                if due:
                    request = self.random.choice(due)
                    self.pending.remove(request)
                    self.answer(request)

    def read_beats(self, request):
        beats = []
        address = request.address
        for _ in range(request.beats):
            word = (address // self.byte_lanes) * self.byte_lanes
            if self.image.has_error(word, self.byte_lanes):
                beats.append((SLVERR, 0))
            else:
                beats.append((0, int.from_bytes(self.image.read(word, self.byte_lanes), "little")))
            address += request.size
        return beats

    def answer(self, request):
        beats = request.data if request.data is not None else self.read_beats(request)
        for index, (resp, data) in enumerate(beats):
            r = self.r_channel._transaction_obj()
            r.rid = request.arid
            r.rlast = int(index == request.beats - 1)
            r.rresp = resp
            r.rdata = data
            self.r_channel.send_nowait(r)
