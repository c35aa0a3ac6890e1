# ============================================================================
# ingress_env.py : ingress unit testbench environment
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import rng, start_clock
from ingress_model import (CAUSE_PROTOCOL_FAULT, COUNT_STEP_BITS, COUNTERS, FULL_SEQ, HOLE_HOLD,
                           HOLE_JOIN, HOLE_REFUSE_JOIN, LINE_BYTES, REPORT_CAP, Accepted, Beat,
                           ChargeModel, IngressModel, Settings, build_of, pack, to_bytes, unpack)

OP_NAMES = {None: "scan", HOLE_HOLD: "hold", HOLE_JOIN: "join", HOLE_REFUSE_JOIN: "refuse-join"}


class BufferStub:
    """The reassembly buffer's side of the interface, as a test drives it.

    Lookups are answered two cycles later, requests take effect for the
    next cycle, and a releasing entry is read out once ingress is quiet.
    Room is a knob of the test, limited by the free hole entries.
    """

    def __init__(self, build, settings):
        self.build = build
        self.settings = settings
        self.entries = {}
        self.lookups = collections.deque([None, None])
        self.holding_s2 = False
        self.writing = None
        self.reading = None
        self.beats = collections.deque()
        self.requests = []
        self.held = []
        self.current = None
        self.releases = []

    def match(self, flow):
        for index, entry in self.entries.items():
            if entry["flow"] == flow:
                return index
        return None

    def free_index(self):
        for index in range(self.build.hole_entries):
            if index not in self.entries:
                return index
        return None

    @property
    def pending(self):
        return self.reading is not None or any(entry["releasing"]
                                               for entry in self.entries.values())

    def drive(self, dut):
        """Inputs for this cycle, from the state left by earlier cycles."""
        build = self.build
        lookup = self.lookups[0]
        found = lookup is not None and lookup in self.entries
        entry = self.entries.get(lookup, {}) if found else {}
        dut.reassembly_ingress_found.value = int(found)
        near = self.lookups[1]
        self.holding_s2 = (near is not None and near in self.entries
                           and not self.entries[near]["releasing"])
        dut.reassembly_ingress_holding_s2.value = int(self.holding_s2)
        dut.reassembly_ingress_entry.value = lookup if found else 0
        dut.reassembly_ingress_hole.value = pack(
            {"releasing": int(entry.get("releasing", False)), "start": entry.get("start", 0),
             "tcp_end": entry.get("tcp_end", 0)}, build.hole_fields())
        dut.reassembly_ingress_room_new.value = int(self.settings.room_new
                                                    and self.free_index() is not None)
        dut.reassembly_ingress_room_append.value = int(self.settings.room_append)
        dut.reassembly_ingress_release_pending.value = int(self.pending)
        beat = self.beats[0] if self.beats else None
        dut.reassembly_ingress_release_valid.value = int(beat is not None)
        dut.reassembly_ingress_release_beat.value = beat[0] if beat else 0
        return beat

    def sample(self, dut, released):
        """Requests of this cycle, applied at its end."""
        build = self.build
        if self.reading is None and self.beats:
            raise AssertionError("released beats left with no list being read")
        if released:
            self.beats.popleft()
            if not self.beats:
                del self.entries[self.reading]
                self.reading = None

        # Lookup at stage 1, matched against the entries made before it
        if int(dut.ingress_reassembly_lookup_valid.value):
            self.lookups.append(self.match(int(dut.ingress_reassembly_lookup_flow.value)))
        else:
            self.lookups.append(None)
        self.lookups.popleft()

        if int(dut.ingress_reassembly_hold_valid.value):
            request = unpack(int(dut.ingress_reassembly_hold.value), build.hold_fields())
            self.requests.append(dict(request))
            user = request["user"]
            if request["op"] == HOLE_HOLD and not request["found"]:
                index = self.free_index()
                assert index is not None, "hold with no free entry"
                flow = user & 0xFFFF
                assert self.match(flow) is None, \
                    f"new hold for flow {flow}, which already holds entry {self.match(flow)}"
                self.entries[index] = {"flow": flow, "start": (user >> 16) & FULL_SEQ,
                                       "tcp_end": 0, "releasing": False, "fill": False,
                                       "segments": []}
            else:
                index = request["entry"]
                assert index in self.entries, f"request for entry {index}, which is free"
            entry = self.entries[index]
            if request["op"] == HOLE_REFUSE_JOIN:
                entry["releasing"] = True
                entry["fill"] = False
            self.writing = (index, request["op"], user, bytearray())
        if int(dut.ingress_reassembly_write_valid.value):
            assert self.writing is not None, "held beat with no hold request"
            index, op, user, data = self.writing
            beat = unpack(int(dut.ingress_reassembly_write.value), build.held_beat_fields())
            data += to_bytes(beat["data"], build.beat_bytes)[:beat["count"]]
            if beat["last"]:
                entry = self.entries[index]
                entry["segments"].append((user, bytes(data), beat["cut"]))
                if op == HOLE_HOLD:
                    entry["tcp_end"] = beat["tcp_end"]
                self.held.append({"data": bytes(data), "length": beat["length"],
                                  "cut": beat["cut"], "tcp_end": beat["tcp_end"]})
                self.writing = None
        if int(dut.ingress_reassembly_release_valid.value):
            request = unpack(int(dut.ingress_reassembly_release.value),
                             build.release_request_fields())
            self.releases.append(dict(request))
            entry = self.entries[request["entry"]]
            if not entry["releasing"]:
                entry["releasing"] = True
                entry["fill"] = bool(request["fill"])

        # A list is read only while ingress is quiet, so nothing can still join it
        if self.reading is None and int(dut.ingress_reassembly_quiet.value):
            for index, entry in sorted(self.entries.items()):
                if entry["releasing"]:
                    self.start_reading(index, entry)
                    break

    def start_reading(self, index, entry):
        size = self.build.beat_bytes
        self.reading = index
        for user, data, cut in entry["segments"]:
            chunks = [data[i:i + size] for i in range(0, len(data), size)] or [b""]
            for number, chunk in enumerate(chunks):
                last = number == len(chunks) - 1
                user_bits = (user & ((1 << 65) - 1)) | (int(last) << 65)
                value = pack({"data": int.from_bytes(chunk + bytes(size - len(chunk)), "little"),
                              "keep": (1 << len(chunk)) - 1, "last": int(last),
                              "cut": int(cut and last), "fill": int(entry["fill"]),
                              "user": user_bits}, self.build.release_beat_fields())
                beat = Beat(chunk + bytes(size - len(chunk)), (1 << len(chunk)) - 1, last)
                beat.user_bits = user_bits
                beat.cut = bool(cut and last)
                self.beats.append((value, beat))


class IngressEnv:
    """Drives the ingress ports cycle by cycle and checks them against the model."""

    def __init__(self, dut, seed=0, valid_rate=0.8, credit_rate=0.8, release_delay=(4, 40),
                 lower_rate=0.5, event_delay=(1, 40)):
        self.dut = dut
        self.build = build_of(dut)
        self.random = rng(seed)
        self.police_enable = 0
        self.police_rate = [0] * 16
        self.police_burst = [0] * 16
        self.valid_rate = valid_rate
        self.credit_rate = credit_rate
        self.release_delay = release_delay
        self.lower_rate = lower_rate
        self.event_delay = event_delay
        self.event_period = 1

        # Knobs a test may change between cycles
        self.scan_enable = 1
        self.first_match = 0
        self.generation = 0
        self.filter_map = 0
        self.hold_release = False
        self.extra_free = collections.deque()
        self.settings = Settings()
        self.actions = collections.defaultdict(list)

        self.queue = collections.deque()
        self.current = None
        self.cycle = 0
        self.accepted_beats = 0
        self.packet_beats = []
        self.packets = []
        self.model = IngressModel(self.build, self.settings)
        self.stub = BufferStub(self.build, self.settings)
        self.in_flight = collections.deque([None] * 3)

        # Collector, release and rate-match state
        self.credit_owed = 0
        self.releases = collections.deque()
        self.released_ahead = 0
        self.tb_credits = self.build.collector_depth
        self.tb_free_lines = self.build.history_lines
        self.tb_free_tags = self.build.tags
        self.tb_wait = False
        self.last_pipe = collections.deque([False] * 4)
        self.tb_in_packet = False
        self.tb_packet_bytes = 0
        self.tb_cut = False
        self.tb_map = 0
        self.tb_released = False

        # Report charges, packet gap and the lowerings and settlements owed
        self.charges = ChargeModel(self.build)
        self.tb_gap = 0
        self.gaps = collections.Counter()
        self.enable_history = collections.deque([False] * 4)
        self.last_spacing = None
        self.lasts_in_flight = collections.deque([False] * 3)
        self.firsts_in_flight = collections.deque([None] * 3)
        self.first_beats = []
        self.scanned_packets = 0
        self.charged_tags = collections.deque()
        self.lowers = collections.deque()
        self.settles = collections.deque()
        self.event_due = {"lower": 0, "settle": 0}
        self.events_scheduled = 0
        self.events_driven = 0

        # Observed outputs
        self.window = []
        self.tails = []
        self.writes = []
        self.starts = []
        self.ends = []
        self.counts = {name: 0 for name in COUNTERS}
        self.cause_pulses = 0
        self.stalls = 0
        self.blocked_first = 0
        self.waited_for_release = 0
        self.open_lines = collections.deque()
        self.owned_lines = set()

    # ------------------------------------------------------------ setup

    def zero_inputs(self):
        dut = self.dut
        for name in ("s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tuser",
                     "s_axis_tvalid", "init_done", "regs_ingress_first_match",
                     "command_ingress_generation", "command_ingress_map",
                     "collector_ingress_credit", "release_ingress_tag_free",
                     "release_ingress_lines_free_valid", "release_ingress_lines_free_count",
                     "release_ingress_settle_valid", "release_ingress_settle_tag",
                     "release_ingress_settle_beats", "collector_ingress_lower",
                     "collector_ingress_lower_tag", "cache_ingress_fill_pending",
                     "regs_ingress_reassembly_enable",
                     "reassembly_ingress_holding_s2", "reassembly_ingress_found",
                     "reassembly_ingress_entry",
                     "reassembly_ingress_hole", "reassembly_ingress_room_new",
                     "reassembly_ingress_room_append", "reassembly_ingress_release_pending",
                     "reassembly_ingress_release_valid", "reassembly_ingress_release_beat",
                     "regs_ingress_police_enable", "regs_ingress_police_rate",
                     "regs_ingress_police_burst"):
            getattr(dut, name).value = 0
        dut.regs_ingress_scan_enable.value = 1
        dut.regs_ingress_hold_window.value = self.settings.hold_window

    async def start(self):
        """Reset, check tready stays low, and wait for the initialization sweep."""
        dut = self.dut
        start_clock(dut.clk, dut.rst_n)
        self.zero_inputs()
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.s_axis_tready.value) == 0, "tready high during reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cycles = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycles += 1
            assert int(dut.s_axis_tready.value) == 0, "tready high before init_done"
            if int(dut.ingress_init_done.value):
                break
            assert cycles < self.build.flows, "initialization sweep longer than FLOWS cycles"
        self.init_cycles = cycles
        dut._log.info("initialization sweep took %d cycles", cycles)
        await RisingEdge(dut.clk)
        dut.init_done.value = 1
        cocotb.start_soon(self.run())

    # ------------------------------------------------------------ traffic

    def send(self, beats):
        self.queue.extend(beats)

    def at(self, cycle, action):
        """Run an action at the start of a later cycle, before its inputs are driven."""
        assert cycle > self.cycle, f"cycle {cycle} already started"
        self.actions[cycle].append(action)

    def idle(self):
        return (not self.queue and self.current is None and not self.stub.pending
                and not self.tb_in_packet)

    async def wait_idle(self, settle=20):
        while not self.idle():
            await RisingEdge(self.dut.clk)
        for _ in range(settle):
            await RisingEdge(self.dut.clk)

    async def drain(self):
        """Wait until every packet has ended and been released."""
        await self.wait_idle()
        while (self.releases or len(self.ends) < len(self.model.ends) or self.extra_free
               or self.stub.pending or self.lowers or self.settles):
            await RisingEdge(self.dut.clk)
        for _ in range(10):
            await RisingEdge(self.dut.clk)

    # ------------------------------------------------------------ cycle loop

    async def run(self):
        dut = self.dut
        build = self.build
        random = self.random
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for action in self.actions.pop(self.cycle, []):
                action()

            # Input beat, held until accepted
            if self.current is None and self.queue and random.random() < self.valid_rate:
                self.current = self.queue.popleft()
            beat = self.current
            if beat is not None:
                dut.s_axis_tdata.value = int.from_bytes(beat.data, "little")
                dut.s_axis_tkeep.value = beat.keep
                dut.s_axis_tlast.value = int(beat.last)
                dut.s_axis_tuser.value = beat.user
            dut.s_axis_tvalid.value = int(beat is not None)
            enable = bool(self.settings.enable)
            self.driven = (self.generation, self.filter_map, self.first_match, self.scan_enable,
                           enable)
            dut.regs_ingress_scan_enable.value = self.scan_enable
            dut.regs_ingress_first_match.value = self.first_match
            dut.command_ingress_generation.value = self.generation
            dut.command_ingress_map.value = self.filter_map
            dut.regs_ingress_reassembly_enable.value = int(enable)
            dut.regs_ingress_hold_window.value = self.settings.hold_window
            self.drive_police()
            pending = self.stub.pending
            offered = self.stub.drive(dut)

            # Collector credits
            credit = 0
            if self.credit_owed and random.random() < self.credit_rate:
                credit = min(self.credit_owed, random.randint(1, 2))
            self.credit_owed -= credit
            dut.collector_ingress_credit.value = credit

            # Release in packet order
            tag_free = 0
            lines_free = 0
            lines_valid = 0
            if self.extra_free:
                lines_free = self.extra_free.popleft()
                lines_valid = 1
                self.released_ahead += lines_free
            elif (self.releases and not self.hold_release
                  and self.releases[0][0] <= self.cycle):
                _, lines = self.releases.popleft()
                ahead = min(lines, self.released_ahead)
                self.released_ahead -= ahead
                tag_free = 1
                lines_valid = 1
                lines_free = lines - ahead
            dut.release_ingress_tag_free.value = tag_free
            dut.release_ingress_lines_free_valid.value = lines_valid
            dut.release_ingress_lines_free_count.value = lines_free
            lower, settle = self.drive_events()

            await ReadOnly()
            ready = int(dut.s_axis_tready.value)
            release_ready = int(dut.ingress_reassembly_release_ready.value)
            self.check_ready(ready, release_ready, beat, pending, offered is not None)
            accept = beat is not None and ready
            released = offered is not None and release_ready
            if beat is not None and not ready:
                self.stalls += 1
                if pending and not self.tb_in_packet:
                    self.waited_for_release += 1
            self.check_map(accept or released)
            diverted = self.sample_outputs()
            requests = len(self.stub.requests)
            self.stub.sample(dut, released)
            request = self.stub.requests[-1] if len(self.stub.requests) > requests else None
            self.check_stage3(request)
            if lines_valid:
                self.release_lines(lines_free)

            # Model state after this cycle
            refund = self.in_flight.popleft()
            if diverted:
                assert refund is not None, f"cycle {self.cycle}: diverted beat not in flight"
                self.tb_free_lines += refund[0]
                self.tb_free_tags += refund[1]
                self.tb_credits += 1
            reserved = None
            if accept:
                reserved = self.take(beat)
                self.current = None
            elif released:
                reserved = self.take(offered[1], released=True)
            self.in_flight.append(reserved)
            self.firsts_in_flight.append(self.packet_record if reserved and reserved[1] else None)
            if accept or released:
                self.check_spacing(bool(reserved[1]), (offered[1] if released else beat).last,
                                   enable)
            self.tb_credits += credit - int(bool(accept or released))
            self.tb_free_tags += tag_free
            self.tb_free_lines += lines_free if lines_valid else 0
            self.update_charges(accept, released, beat, offered, diverted, lower, settle)
            self.update_gap(accept, released, beat, offered, enable, pending)

            # Decision wait: from a holding flow's stage 2 to its last beat's stage 4
            last_at_s4 = self.last_pipe.popleft()
            self.last_pipe.append(bool(accept and beat.last))
            if self.stub.holding_s2:
                self.tb_wait = True
            elif last_at_s4:
                self.tb_wait = False

    # ------------------------------------------------------------ rate match

    def drive_events(self):
        """Lowering and settlement due in this cycle, at most one of each."""
        dut = self.dut
        build = self.build
        random = self.random
        lower = None
        if self.lowers and self.lowers[0][0] <= self.cycle:
            _, lower = self.lowers.popleft()
        settle = None
        if self.settles and self.settles[0][0] <= self.cycle:
            _, tag, beats = self.settles.popleft()
            settle = (tag, beats)

        # Idle tags and beats are random, so that only the valid strobes count
        dut.collector_ingress_lower.value = int(lower is not None)
        dut.collector_ingress_lower_tag.value = (lower if lower is not None
                                                 else random.randrange(build.tags))
        dut.release_ingress_settle_valid.value = int(settle is not None)
        dut.release_ingress_settle_tag.value = (settle[0] if settle
                                                else random.randrange(build.tags))
        dut.release_ingress_settle_beats.value = (settle[1] if settle
                                                  else random.randint(0, build.report_beats_max))
        self.events_driven += int(lower is not None) + int(settle is not None)
        return lower, settle

    def schedule_event(self, tag):
        """Owe one lowering or settlement for a scanned packet and return its cycle."""
        build = self.build
        random = self.random
        kind = "lower" if random.random() < self.lower_rate else "settle"
        due = self.cycle + random.randint(*self.event_delay)
        due = max(-(-due // self.event_period) * self.event_period, self.event_due[kind] + 1)
        self.event_due[kind] = due
        if kind == "lower":
            self.lowers.append((due, tag))
        else:
            matches = random.choice((0, 1, 2, random.randint(3, REPORT_CAP)))
            self.settles.append((due, tag, build.report_beats(matches)))
        self.events_scheduled += 1
        return due

    def update_charges(self, accept, released, beat, offered, diverted, lower, settle):
        build = self.build
        stage3 = None
        if self.lasts_in_flight.popleft():
            tag = self.scanned_packets % build.tags
            stage3 = (tag, diverted)
            if not diverted:
                self.scanned_packets += 1
                self.charged_tags.append(tag)
        accepted_last = bool((accept and beat.last) or (released and offered[1].last))
        self.charges.step(accept or released, accepted_last, stage3, lower, settle)
        self.lasts_in_flight.append(accepted_last)

    def update_gap(self, accept, released, beat, offered, enable, pending):
        build = self.build
        if (accept and beat.last) or (released and offered[1].last):
            hold_spacing = enable or any(self.enable_history) or pending or released
            self.tb_gap = build.hold_gap if hold_spacing else build.packet_gap
            self.gaps["hold" if hold_spacing else "packet"] += 1
            self.gaps["after_disable"] += int(not enable and any(self.enable_history))
        elif self.tb_gap:
            self.tb_gap -= 1
        self.enable_history.appendleft(enable)
        self.enable_history.pop()

    # ------------------------------------------------------------ segment class

    def check_stage3(self, request):
        """The hold request of this cycle belongs to the first beat at stage 3."""
        record = self.firsts_in_flight.popleft()
        if record is None:
            assert request is None, \
                f"cycle {self.cycle}: hold request with no first beat at stage 3"
            return
        record["seen"] = None if request is None else request["op"]
        self.compare_class(record)

    def compare_class(self, record):
        if "seen" not in record or "want" not in record:
            return
        assert record["seen"] == record["want"], (
            f"flow {record['flow']} seq {record['seq']:#x}, first beat accepted in cycle "
            f"{record['cycle']} with reassembly {'on' if record['enable'] else 'off'}: "
            f"{OP_NAMES[record['seen']]} at stage 3, expected {OP_NAMES[record['want']]}")

    def check_spacing(self, first, last, enable):
        """No first beat within the spacing after an accepted last beat."""
        build = self.build
        if first and self.last_spacing is not None:
            cycle, gap = self.last_spacing
            assert self.cycle - cycle > gap, \
                f"cycle {self.cycle}: first beat {self.cycle - cycle} cycles after the last " \
                f"beat of cycle {cycle}, spacing {gap}"
        if last:
            recent = enable or any(self.enable_history)
            self.last_spacing = (self.cycle, build.hold_gap if recent else build.packet_gap)

    # ------------------------------------------------------------ acceptance

    def may_open(self):
        build = self.build
        return (not self.tb_cut and self.tb_packet_bytes % LINE_BYTES == 0
                and self.tb_packet_bytes < build.largest_packet)

    def check_ready(self, ready, release_ready, beat, pending, offered):
        """tready follows the acceptance rules of the interface document."""
        first = not self.tb_in_packet
        if first:
            lines_ok = self.tb_free_lines >= 2 and self.tb_free_tags > 0 and self.driven[3]
        else:
            lines_ok = self.tb_free_lines >= 1 or not self.may_open()
        rate_ok = self.charges.within_allowance() and self.tb_gap == 0
        terms = self.tb_credits > 0 and rate_ok and lines_ok
        release_turn = self.tb_released if self.tb_in_packet else True
        assert release_ready == int(terms and release_turn), \
            f"cycle {self.cycle}: release ready {release_ready}, terms {terms}"
        if self.tb_in_packet:
            allowed = terms and not self.tb_released
        else:
            allowed = terms and not pending and not offered and not self.tb_wait
        if ready:
            assert allowed, (f"cycle {self.cycle}: tready high with credits {self.tb_credits} "
                             f"debt {self.charges.debt} gap {self.tb_gap} "
                             f"lines {self.tb_free_lines} tags {self.tb_free_tags} first {first}")
        else:
            assert not allowed, (f"cycle {self.cycle}: tready low with every condition met, "
                                 f"debt {self.charges.debt}")
            if first and beat is not None and self.tb_free_lines < 2:
                self.blocked_first += 1

    def check_map(self, accept):
        got = int(self.dut.ingress_command_map_active.value)
        want = self.tb_map if self.tb_in_packet else self.driven[1]
        assert got == want, f"cycle {self.cycle}: active map {got:#x}, expected {want:#x}"

    def take(self, beat, released=False):
        """Accept one beat; returns the lines and tag it reserves."""
        build = self.build
        first = not self.tb_in_packet
        user = beat.user_bits if released else beat.user
        lines = 0
        if first:
            self.packet_beats = []
            self.packet_fields = self.driven[:3]
            self.packet_enable = self.driven[4]
            self.tb_packet_bytes = 0
            self.tb_cut = False
            self.tb_free_tags -= 1
            self.tb_free_lines -= 1
            self.tb_map = self.driven[1]
            self.tb_released = released
            self.packet_record = {"cycle": self.cycle, "enable": self.packet_enable,
                                  "flow": user & 0xFFFF, "seq": (user >> 16) & FULL_SEQ,
                                  "released": released}
            self.first_beats.append(self.packet_record)
            lines = 1
        taken = Beat.from_user(beat.data, beat.keep, beat.last, user)
        taken.cut = getattr(beat, "cut", False)
        self.packet_beats.append(taken)
        self.accepted_beats += 1

        # Lines this beat opens
        full = (1 << build.beat_bytes) - 1
        has_bytes = (beat.keep & 1) if beat.last else beat.keep == full
        if has_bytes and not self.tb_cut:
            if self.tb_packet_bytes >= build.largest_packet:
                self.tb_cut = True
            else:
                if self.tb_packet_bytes % LINE_BYTES == 0:
                    self.tb_free_lines -= 1
                    lines += 1
                self.tb_packet_bytes += build.beat_bytes
        self.tb_in_packet = not beat.last
        if beat.last:
            generation, filter_map, first_match = self.packet_fields
            accepted = Accepted(self.packet_beats, generation, filter_map, bool(first_match),
                                released, self.packet_enable)
            self.packets.append(accepted)
            self.model.packet(accepted)
            self.packet_record["want"] = None if released else self.model.decisions[-1]
            self.compare_class(self.packet_record)
        return lines, int(first)

    # ------------------------------------------------------------ policing

    def drive_police(self):
        """Policing registers rewritten now and then, as the host may at any time.

        The bound checker holds the rules, so the bench only varies them.
        """
        random = self.random
        dut = self.dut
        if random.random() < 0.02:
            roll = random.random()
            if roll < 0.4:
                self.police_enable = random.getrandbits(16)
            elif roll < 0.6:
                self.police_enable ^= 1 << random.randrange(16)
            else:
                group = random.randrange(16)
                self.police_rate[group] = random.getrandbits(16)
                self.police_burst[group] = random.getrandbits(8)
        dut.regs_ingress_police_enable.value = self.police_enable
        dut.regs_ingress_police_rate.value = sum(rate << 16 * group
                                                 for group, rate in enumerate(self.police_rate))
        dut.regs_ingress_police_burst.value = sum(burst << 8 * group
                                                  for group, burst in enumerate(self.police_burst))

    # ------------------------------------------------------------ outputs

    def sample_outputs(self):
        """Record this cycle's outputs; returns whether a beat was diverted."""
        dut = self.dut
        build = self.build
        if int(dut.ingress_window_valid.value):
            self.credit_owed += 1
            fields = unpack(int(dut.ingress_window_beat.value), build.beat_fields())
            meta = unpack(fields["meta"], build.meta_fields())
            meta["data"] = to_bytes(fields["data"], build.beat_bytes)[:meta["count"]]
            meta["carry"] = to_bytes(fields["carry"], build.history_bytes)
            meta["cycle"] = self.cycle
            self.window.append(meta)
        if int(dut.ingress_history_tail_valid.value):
            line = int(dut.ingress_history_tail_line.value)
            self.claim_line(line, "tail")
            self.tails.append({"line": line,
                               "data": to_bytes(int(dut.ingress_history_tail_data.value),
                                                LINE_BYTES)})
        if int(dut.ingress_history_write_valid.value):
            fields = unpack(int(dut.ingress_history_write.value), build.write_fields())
            fields["data"] = to_bytes(fields["data"], build.beat_bytes)
            if fields["beat"] == 0:
                self.claim_line(fields["line"], "payload")
            self.writes.append(fields)
        if int(dut.ingress_history_start_valid.value):
            info = unpack(int(dut.ingress_history_start_info.value), build.info_fields())
            info["tag"] = int(dut.ingress_history_start_tag.value)
            self.starts.append(info)
        if int(dut.ingress_history_end_valid.value):
            info = unpack(int(dut.ingress_history_end_info.value), build.end_fields())
            info["tag"] = int(dut.ingress_history_end_tag.value)
            self.ends.append(info)
            assert self.charged_tags, f"cycle {self.cycle}: packet end with no charge recorded"
            charged = self.charged_tags.popleft()
            assert info["tag"] == charged, \
                f"cycle {self.cycle}: packet end of tag {info['tag']}, charge kept for {charged}"

            # The tag is freed only after its lowering or settlement
            lines = 1 + -(-info["length"] // LINE_BYTES)
            event = self.schedule_event(info["tag"])
            delay = self.random.randint(*self.release_delay)
            self.releases.append((max(self.cycle + delay, event + 1), lines))
        counts = int(dut.ingress_counts.value)
        if counts:
            mask = (1 << COUNT_STEP_BITS) - 1
            for index, name in enumerate(COUNTERS):
                self.counts[name] += (counts >> (COUNT_STEP_BITS * index)) & mask
        if (int(dut.ingress_causes.value) >> CAUSE_PROTOCOL_FAULT) & 1:
            self.cause_pulses += 1
        return bool(int(dut.ingress_reassembly_write_valid.value))

    def claim_line(self, line, what):
        """A line is opened only when no unreleased packet holds it."""
        assert line not in self.owned_lines, \
            f"cycle {self.cycle}: {what} write opens line {line}, which is still live"
        self.owned_lines.add(line)
        self.open_lines.append(line)
        assert len(self.open_lines) <= self.build.history_lines

    def release_lines(self, count):
        assert count <= len(self.open_lines), f"cycle {self.cycle}: released unopened lines"
        for _ in range(count):
            self.owned_lines.discard(self.open_lines.popleft())

    # ------------------------------------------------------------ checks

    def check(self):
        model = self.model
        dut = self.dut
        assert len(self.window) == len(model.window), \
            f"{len(self.window)} beats sent down, expected {len(model.window)}"
        for index, (got, want) in enumerate(zip(self.window, model.window)):
            where = f"window beat {index} (cycle {got['cycle']})"
            for key in ("tag", "offset", "count", "first", "last", "carried", "map", "data"):
                assert got[key] == want[key], f"{where}: {key} {got[key]!r} != {want[key]!r}"
            if want["carry"] is not None:
                carry = want["carry"]
                tail = got["carry"][len(got["carry"]) - len(carry):] if carry else b""
                assert tail == carry, f"{where}: carry {tail.hex()} != {carry.hex()}"
        assert len(self.tails) == len(model.tails), \
            f"{len(self.tails)} tail lines, expected {len(model.tails)}"
        for index, (got, want) in enumerate(zip(self.tails, model.tails)):
            assert got == want, f"tail line {index}: {got} != {want}"
        assert len(self.writes) == len(model.writes), \
            f"{len(self.writes)} history writes, expected {len(model.writes)}"
        for index, (got, want) in enumerate(zip(self.writes, model.writes)):
            assert got["line"] == want["line"] and got["beat"] == want["beat"], \
                f"history write {index}: at {got['line']}.{got['beat']}, " \
                f"expected {want['line']}.{want['beat']}"
            data = got["data"][:len(want["data"])]
            assert data == want["data"], f"history write {index}: data"
        assert len(self.starts) == len(model.starts), "start entries"
        for index, (got, want) in enumerate(zip(self.starts, model.starts)):
            assert got == want, f"start entry {index}: {got} != {want}"
        assert len(self.ends) == len(model.ends), "end entries"
        for index, (got, want) in enumerate(zip(self.ends, model.ends)):
            assert got == want, f"end entry {index}: {got} != {want}"
        for name in COUNTERS:
            want = model.counts.get(name, 0)
            if name == "INPUT_STALLS":
                want = self.stalls
            assert self.counts[name] == want, f"counter {name}: {self.counts[name]} != {want}"
        for what, got, want in (("hold request", self.stub.requests, model.holds),
                                ("held segment", self.stub.held, model.held),
                                ("release request", self.stub.releases, model.release_requests)):
            for index, (seen, expected) in enumerate(zip(got, want)):
                assert seen == expected, f"{what} {index}: {seen} != {expected}"
            assert len(got) == len(want), f"{len(got)} {what}s, expected {len(want)}"
        assert not self.stub.entries and not model.holes, \
            f"segments still held: {self.stub.entries}, model {model.holes}"
        assert self.cause_pulses == model.fault_beats, \
            f"PROTOCOL_FAULT cause {self.cause_pulses} times, {model.fault_beats} faulty beats"

        # Rate match
        assert not self.lowers and not self.settles, "lowerings or settlements never driven"
        assert self.events_scheduled == self.events_driven == len(self.ends), \
            f"{self.events_driven} events for {len(self.ends)} scanned packets"
        assert not self.charged_tags and not self.charges.pending, "charges left in flight"
        dut._log.info("report charges: %s", dict(sorted(self.charges.stats.items())))
        dut._log.info("packet gaps: %s", dict(sorted(self.gaps.items())))
        dut._log.info("checked %d packets, %d beats, %d stalls, %d history writes, %d held",
                      len(self.packets), self.accepted_beats, self.stalls, len(self.writes),
                      len(self.stub.held))
