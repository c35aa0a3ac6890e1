# ============================================================================
# test_history.py : history buffer against a Python byte ring
# ============================================================================

import collections

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from dmsn_tb import reset, rng, start_clock, watchdog

LINE_BYTES = 64
WINDOW_LATENCY = 3
INFO_LATENCY = 1
BEAT_LATENCY = 2
USER_BITS = 66
END_BITS = 15


class Build:
    """Figures of one build, as listed in the interface specification."""

    def __init__(self, beat_bytes):
        self.beat_bytes = beat_bytes
        self.lines, self.tags, self.longest = {
            32: (1024, 512, 1500),
            8: (512, 128, 1500),
            4: (32, 16, 300),
        }[beat_bytes]
        self.line_bits = (self.lines - 1).bit_length()
        self.beats_per_line = LINE_BYTES // beat_bytes
        self.beat_index_bits = max(1, (self.beats_per_line - 1).bit_length())
        self.info_bits = 64 + 16 + 6 + 1 + 1 + 1 + self.line_bits + USER_BITS
        self.ring_bytes = self.lines * LINE_BYTES


# ----------------------------------------------------------------------------
# Write plan
# ----------------------------------------------------------------------------

class Packet:
    pass


def plan_writes(build, random, packets):
    """Cycle-by-cycle ingress writes for packets placed in order in the ring.

    The tail line may be written some cycles after the first beat, so that
    tail and beat writes of one cycle fall on lines of either parity.
    """
    actions = collections.defaultdict(dict)
    plan = []
    line = 0
    cycle = 2
    for index in range(packets):
        packet = Packet()
        packet.tag = index % build.tags
        if random.random() < 0.1:
            packet.length = 0
        elif random.random() < 0.1:
            packet.length = random.randint(1, build.longest)
        else:
            packet.length = random.randint(1, 200)
        packet.first_line = line
        payload_lines = (packet.length + LINE_BYTES - 1) // LINE_BYTES
        packet.lines = 1 + payload_lines
        line += packet.lines
        packet.tail = [random.getrandbits(8) for _ in range(LINE_BYTES)]
        packet.payload = [random.getrandbits(8) for _ in range(packet.length)]
        packet.info = random.getrandbits(build.info_bits)
        field = ((1 << build.line_bits) - 1) << USER_BITS
        packet.info = (packet.info & ~field) | (packet.first_line % build.lines) << USER_BITS
        packet.closing = random.getrandbits(END_BITS)

        beats = (packet.length + build.beat_bytes - 1) // build.beat_bytes
        start = cycle
        packet.start_cycle = start
        delay = random.choice([0, 0, 1, 2, random.randint(0, 2 * build.beats_per_line + 1)])
        tail_cycle = start + (delay if beats else 0)
        actions[tail_cycle]["tail"] = (packet.first_line % build.lines, packet.tail)
        actions[start]["start"] = (packet.tag, packet.info)
        beat_cycle = start
        for beat in range(beats):
            word = (packet.first_line + 1) * build.beats_per_line + beat
            data = packet.payload[beat * build.beat_bytes:(beat + 1) * build.beat_bytes]
            data = data + [random.getrandbits(8) for _ in range(build.beat_bytes - len(data))]
            actions[beat_cycle]["beat"] = (word % (build.lines * build.beats_per_line), data)
            beat_cycle += 1
            if random.random() < 0.1:
                beat_cycle += 1
        end_cycle = max(start, beat_cycle - 1)
        actions[end_cycle]["end"] = (packet.tag, packet.closing)
        packet.ready = max(end_cycle, tail_cycle) + 3
        plan.append(packet)
        # Rate match gap, and one cycle between tail lines
        cycle = max(end_cycle + 1 + random.choice([1, 1, 2, 4]), tail_cycle + 2)

    # A packet may be read until ingress reuses one of its lines or its tag
    for index, packet in enumerate(plan):
        packet.dead = 1 << 30
        for later in plan[index + 1:]:
            if (later.first_line + later.lines > packet.first_line + build.lines
                    or later.tag == packet.tag):
                packet.dead = later.start_cycle
                break
    return actions, plan


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

class Model:
    def __init__(self, build):
        self.build = build
        self.ring = bytearray(build.ring_bytes)
        self.info = {}
        self.closing = {}
        self.ended = {}

    def apply(self, action):
        build = self.build
        if "tail" in action:
            line, data = action["tail"]
            self.ring[line * LINE_BYTES:(line + 1) * LINE_BYTES] = bytes(data)
        if "beat" in action:
            word, data = action["beat"]
            base = word * build.beat_bytes
            self.ring[base:base + build.beat_bytes] = bytes(data)
        if "start" in action:
            tag, info = action["start"]
            self.info[tag] = info
            self.ended[tag] = 0
        if "end" in action:
            tag, closing = action["end"]
            self.closing[tag] = closing
            self.ended[tag] = 1

    def window(self, packet, end_pos):
        start = packet.first_line * LINE_BYTES + end_pos + 1
        return bytes(self.ring[(start + i) % self.build.ring_bytes] for i in range(LINE_BYTES))


def drive_writes(dut, build, action):
    if "tail" in action:
        line, data = action["tail"]
        dut.ingress_history_tail_valid.value = 1
        dut.ingress_history_tail_line.value = line
        dut.ingress_history_tail_data.value = int.from_bytes(bytes(data), "little")
    else:
        dut.ingress_history_tail_valid.value = 0
    if "beat" in action:
        word, data = action["beat"]
        line, beat = divmod(word, build.beats_per_line)
        value = ((line << build.beat_index_bits | beat) << (8 * build.beat_bytes)
                 | int.from_bytes(bytes(data), "little"))
        dut.ingress_history_write_valid.value = 1
        dut.ingress_history_write.value = value
    else:
        dut.ingress_history_write_valid.value = 0
    if "start" in action:
        dut.ingress_history_start_valid.value = 1
        dut.ingress_history_start_tag.value = action["start"][0]
        dut.ingress_history_start_info.value = action["start"][1]
    else:
        dut.ingress_history_start_valid.value = 0
    if "end" in action:
        dut.ingress_history_end_valid.value = 1
        dut.ingress_history_end_tag.value = action["end"][0]
        dut.ingress_history_end_info.value = action["end"][1]
    else:
        dut.ingress_history_end_valid.value = 0


async def run_history(dut, packets, read_chance, seed_offset=0):
    start_clock(dut.clk, dut.rst_n)
    cocotb.start_soon(watchdog(dut.clk, 400000))
    build = Build(len(dut.history_release_read_data) // 8)
    random = rng(seed_offset)
    for name in ("ingress_history_tail_valid", "ingress_history_write_valid",
                 "ingress_history_start_valid", "ingress_history_end_valid",
                 "compare_history_valid", "release_history_read_valid"):
        getattr(dut, name).value = 0
    dut.release_history_info_tag.value = 0
    await reset(dut)

    actions, plan = plan_writes(build, random, packets)
    model = Model(build)
    last_cycle = max(actions) + 8
    pending = collections.deque()
    written_words = {}
    touched_tags = {}
    windows = beats = infos = tail_reads = 0
    alignments = set()

    for cycle in range(last_cycle):
        action = actions.get(cycle, {})
        drive_writes(dut, build, action)
        for tag in (action.get("start", (None,))[0], action.get("end", (None,))[0]):
            if tag is not None:
                touched_tags[tag] = cycle

        # Window read of a packet fully written and not yet reused
        readable = [p for p in plan
                    if p.length and p.ready <= cycle and cycle + 4 < p.dead]
        if readable and random.random() < read_chance:
            packet = random.choice(readable[-8:] if random.random() < 0.7 else readable)
            if random.random() < 0.25:
                end_pos = random.randint(0, min(packet.length, LINE_BYTES) - 1)
            else:
                end_pos = random.randint(0, packet.length - 1)
            dut.compare_history_valid.value = 1
            dut.compare_history_tag.value = packet.tag
            dut.compare_history_end_pos.value = end_pos
            pending.append((cycle + WINDOW_LATENCY, "window", packet, end_pos,
                            model.window(packet, end_pos), model.info[packet.tag]))
            alignments.add((packet.first_line * LINE_BYTES + end_pos + 1) % (2 * LINE_BYTES))
            tail_reads += end_pos < LINE_BYTES - 1
        else:
            dut.compare_history_valid.value = 0

        # Info read of any tag not written in this cycle
        tag = random.randrange(build.tags)
        dut.release_history_info_tag.value = tag
        if tag in model.info and touched_tags.get(tag) != cycle:
            pending.append((cycle + INFO_LATENCY, "info", tag, model.info[tag],
                            model.ended[tag], model.closing.get(tag)))

        # Beat read of a payload word written in an earlier cycle
        rewritten = action.get("beat", (None,))[0]
        candidates = [w for w, c in written_words.items() if c < cycle and w != rewritten]
        if candidates and random.random() < read_chance:
            word = random.choice(candidates)
            line, beat = divmod(word, build.beats_per_line)
            dut.release_history_read_valid.value = 1
            dut.release_history_read_line.value = line
            dut.release_history_read_beat.value = beat
            base = word * build.beat_bytes
            pending.append((cycle + BEAT_LATENCY, "beat", word,
                            bytes(model.ring[base:base + build.beat_bytes])))
        else:
            dut.release_history_read_valid.value = 0

        await ReadOnly()
        while pending and pending[0][0] == cycle:
            item = pending.popleft()
            if item[1] == "window":
                _, _, packet, end_pos, want, info = item
                got = int(dut.history_compare_window.value).to_bytes(LINE_BYTES, "little")
                assert got == want, (f"cycle {cycle}: window of tag {packet.tag} line "
                                     f"{packet.first_line % build.lines} end {end_pos}\n"
                                     f"got  {got.hex()}\nwant {want.hex()}")
                assert int(dut.history_compare_info.value) == info, f"cycle {cycle}: info"
                windows += 1
            elif item[1] == "info":
                _, _, tag, info, ended, closing = item
                value = int(dut.history_release_info.value)
                assert value >> (END_BITS + 1) == info, f"cycle {cycle}: info of tag {tag}"
                assert value >> END_BITS & 1 == ended, f"cycle {cycle}: ended of tag {tag}"
                if ended:
                    assert value & ((1 << END_BITS) - 1) == closing, f"cycle {cycle}: end"
                infos += 1
            else:
                _, _, word, want = item
                got = int(dut.history_release_read_data.value).to_bytes(build.beat_bytes, "little")
                assert got == want, f"cycle {cycle}: beat word {word}"
                beats += 1
        pending = collections.deque(sorted(pending, key=lambda item: item[0]))

        # Writes land at the edge
        model.apply(action)
        if "tail" in action:
            # Release reads payload only, and its copy never holds tail lines
            first = action["tail"][0] * build.beats_per_line
            for word in range(first, first + build.beats_per_line):
                written_words.pop(word, None)
        if "beat" in action:
            written_words[action["beat"][0]] = cycle
            stale = [w for w in written_words if cycle - written_words[w] > 3000]
            for w in stale:
                del written_words[w]
        await RisingEdge(dut.clk)

    held = sum(1 for action in actions.values() if "tail" in action and "beat" in action
               and action["tail"][0] % 2 == action["beat"][0] // build.beats_per_line % 2)
    dut._log.info(f"{windows} windows ({tail_reads} into the tail line), {infos} info reads, "
                  f"{beats} beat reads, ring wrapped {plan[-1].first_line // build.lines} times, "
                  f"{held} beats sharing a cycle and bank half with a tail line")
    return windows, beats, infos, alignments, held


@cocotb.test()
async def ring_traffic(dut):
    """Packets fill the ring several times while every port reads."""
    build = Build(len(dut.history_release_read_data) // 8)
    packets = 600 if build.lines > 64 else 400
    windows, beats, infos, alignments, held = await run_history(dut, packets, 0.7)
    assert windows > 1000 and beats > 1000 and infos > 1000 and held >= 5
    # Every start byte within the two lines that the banks cover
    missed = 2 * LINE_BYTES - len(alignments)
    assert not missed, f"{missed} window alignments missed"
