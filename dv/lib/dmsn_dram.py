# ============================================================================
# dmsn_dram.py : read-only AXI4 DRAM slave with out-of-order answers
# ============================================================================

import random

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiReadBus
from cocotbext.axi.axi_channels import AxiARSink, AxiRSource
from cocotbext.axi.reset import Reset

SLVERR = 2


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
    """Answers each read after its own latency, oldest first within one ID.

    With snapshot set, a read returns the memory as it was when the request was
    taken, as a read already on its way in a real DRAM does.
    """

    def __init__(self, dut, image, clock, reset, latency=(100, 400), seed=0, prefix="m_axi"):
        super().__init__()
        self.image = image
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
        self.errors = 0
        self.violations = []
        self._run_cr = None
        self._init_reset(reset, False)

    def _handle_reset(self, state):
        if state:
            if self._run_cr is not None:
                self._run_cr.cancel()
                self._run_cr = None
            self.pending = []
            self.ar_channel.clear()
            self.r_channel.clear()
        elif self._run_cr is None:
            self._run_cr = cocotb.start_soon(self._run())

    def draw_latency(self, arid):
        latency = self.latency_by_id.get(arid, self.latency)
        if isinstance(latency, int):
            return latency
        return self.random.randint(*latency)

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            self.cycle += 1

            # Take new requests
            while not self.ar_channel.empty():
                ar = self.ar_channel.recv_nowait()
                arid = int(ar.arid)
                fields = (int(ar.arsize), int(ar.arburst), int(ar.arcache), int(ar.arprot))
                if fields != (5, 1, 3, 0) or not (arid < 32 or arid == 63):
                    self.violations.append(f"cycle {self.cycle}: read ID {arid} with "
                                           f"size, burst, cache, prot {fields}")
                request = Request(arid, int(ar.araddr), int(ar.arlen) + 1, 1 << int(ar.arsize),
                                  self.cycle + self.draw_latency(arid), self.order)
                if self.snapshot:
                    request.data = self.read_beats(request)
                self.order += 1
                self.reads += 1
                self.requests.append((self.cycle, arid, request.address))
                self.pending.append(request)

            # Answer one due request whenever the R channel is idle
            if self.pending and self.r_channel.empty():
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
            self.errors += resp == SLVERR
            self.r_channel.send_nowait(r)
