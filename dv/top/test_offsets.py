# ============================================================================
# test_offsets.py : record offsets and depths at the 16-bit edges
# ============================================================================

import collections
import random

import cocotb

from dmsn_env import build_of, finish, start
from dmsn_model import CARRY_BYTES, REPORT_CAP
from dmsn_tables import Signature

FILLER = b"."
ALPHABET = bytes(b for b in range(256) if b != FILLER[0])

# Two signature lengths per build, each placed in the longest class that fits
LENGTHS = {"large": (7, 20), "small": (7, 13), "layout": (4, 9)}

# Offset and depth of each record pair. No packet start reaches 0x7FFF, so
# only the in-range offset and offset 0 can match.
NEAR = 5
WINDOWS = ((0x8000, 0), (0x8000, 0x0100), (0x8000, 0x8000), (0x8000, 0xFFFF),
           (0xFFFF, 0), (0xFFFF, 0x0100), (0xFFFF, 0xFFFF),
           (0x7FFF, 0), (0x7FFF, 0x0100),
           (NEAR, 0), (NEAR, 40), (NEAR, 0x8000), (NEAR, 0xFFFF),
           (0, 0), (0, 0x8000))

FIRST_ID = 0x100
LONG_GROUP = 5


# ============================================================================
# Records and the match rule
# ============================================================================

def class_for(build, length):
    """Longest class of 3 bytes or more that fits the signature."""
    fitting = [c for c, size in enumerate(build.class_lengths) if 3 <= size <= length]
    return max(fitting, key=lambda c: build.class_lengths[c])


def records(build, rng):
    signatures = []
    for offset, depth in WINDOWS:
        for length in LENGTHS[build.name]:
            while True:
                data = bytes(rng.choice(ALPHABET) for _ in range(length))
                if not any(data in s.data or s.data in data for s in signatures):
                    break
            signatures.append(Signature(FIRST_ID + len(signatures), data, offset=offset,
                                        depth=depth, class_index=class_for(build, length)))
    return signatures


def allowed(signature, start, end):
    if start < 0:
        return signature.offset == 0 and signature.depth == 0
    if start < signature.offset:
        return False
    return signature.depth == 0 or end < signature.offset + signature.depth


def rule_matches(signatures, carried, payload):
    """Matches the rule gives for one segment, as sorted (signature ID, end)."""
    text = carried + payload
    found = []
    for signature in signatures:
        index = text.find(signature.data)
        while index >= 0:
            start = index - len(carried)
            end = start + len(signature.data) - 1
            if end >= 0 and allowed(signature, start, end):
                found.append((signature.sig_id, end))
            index = text.find(signature.data, index + 1)
    return sorted(found)


def placed(length, placements):
    """Filler of a given length with each (start, signature) written in."""
    payload = bytearray(FILLER * length)
    taken = []
    for start, signature in sorted(placements, key=lambda p: p[0]):
        stop = start + len(signature.data)
        if start < 0 or stop > length or any(start <= end and stop >= first
                                              for first, end in taken):
            raise ValueError(f"placement at {start} of {len(signature.data)} bytes does not fit")
        payload[start:stop] = signature.data
        taken.append((start, stop))
    return bytes(payload)


# ============================================================================
# Sending and checking
# ============================================================================

class Plan:
    """Segments in send order, with the carried bytes of each flow."""

    def __init__(self, env, signatures):
        self.env = env
        self.signatures = signatures
        self.sent = []
        self.carried = {}

    def packet(self, payload):
        self.expect(b"", payload)
        self.env.send(self.env.traffic.beats(payload))

    def segment(self, flow, payload):
        carried = self.carried.get(flow, b"")
        self.carried[flow] = (carried + payload)[-CARRY_BYTES:]
        self.expect(carried, payload)
        self.env.send_segment(flow, payload)

    def expect(self, carried, payload):
        wanted = rule_matches(self.signatures, carried, payload)
        if len(wanted) > REPORT_CAP:
            raise ValueError(f"packet {len(self.sent)} would list {len(wanted)} matches")
        self.sent.append((carried, payload, wanted))

    async def finish(self):
        env = self.env
        await env.drain()
        slots = {slot.number: slot for slot in env.done}
        seen = []
        model = []
        differing = collections.Counter()
        for number, (carried, payload, wanted) in enumerate(self.sent):
            slot = slots.get(number)
            if slot is None:
                seen.append(f"packet {number}: no report")
                continue
            report = slot.report
            listed = sorted((sig_id, end) for sig_id, end, _ in report["entries"])
            if listed != wanted or report["overflow"]:
                seen.append(self.describe(number, carried, payload, wanted, listed,
                                          report["overflow"]))
                differing.update(self.differing(wanted, listed))
            modelled = sorted((m.sig_id, m.end)
                              for m in slot.expected.report(report["generation"])[2])
            if modelled != wanted:
                model.append(self.describe(number, carried, payload, wanted, modelled, False))

        # Differences are logged ahead of the model comparison, which raises first
        for line in seen[:12]:
            env.dut._log.error(f"report against the rule: {line}")
        for line in model[:12]:
            env.dut._log.error(f"model against the rule: {line}")
        census = ", ".join(f"{kind} for offset 0x{offset:x} depth 0x{depth:x}: {count}"
                           for (kind, offset, depth), count in sorted(differing.items()))
        if census:
            env.dut._log.error(f"matches that differ from the rule, by record: {census}")
        await finish(env)
        if seen or model:
            raise AssertionError(f"{len(seen)} of {len(self.sent)} reports and {len(model)} "
                                 f"model lists differ from the rule, first: "
                                 f"{(seen or model)[0]}")
        env.dut._log.info(f"{len(self.sent)} reports, "
                          f"{sum(len(w) for _, _, w in self.sent)} matches as the rule gives")

    def differing(self, wanted, listed):
        by_id = {s.sig_id: s for s in self.signatures}
        for kind, first, second in (("extra", listed, wanted), ("missing", wanted, listed)):
            for sig_id, end in first:
                if (sig_id, end) not in second and sig_id in by_id:
                    yield kind, by_id[sig_id].offset, by_id[sig_id].depth

    def describe(self, number, carried, payload, wanted, listed, overflow):
        by_id = {s.sig_id: s for s in self.signatures}
        extra = [(i, e) for i, e in listed if (i, e) not in wanted]
        missing = [(i, e) for i, e in wanted if (i, e) not in listed]
        named = ", ".join(f"0x{i:x} at end {e} (offset 0x{by_id[i].offset:x}, depth "
                          f"0x{by_id[i].depth:x}, {len(by_id[i].data)} bytes)"
                          for i, e in extra + missing if i in by_id)
        return (f"packet {number} of {len(payload)} bytes after {len(carried)} carried: "
                f"listed {[(hex(i), e) for i, e in listed]}{' with overflow' if overflow else ''}"
                f", expected {[(hex(i), e) for i, e in wanted]} [{named}]")


async def setup(dut, seed):
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    signatures = records(build_of(dut), rng)
    env = await start(dut, signatures)
    return env, Plan(env, signatures), rng


# ============================================================================
# Cases
# ============================================================================

@cocotb.test()
async def short_packet(dut):
    # Offset 0x8000 alone, with the signature ending at byte 8 of 177
    build = build_of(dut)
    rng = random.Random(cocotb.RANDOM_SEED)
    length = 7
    data = bytes(rng.choice(ALPHABET) for _ in range(length))
    signature = Signature(FIRST_ID, data, offset=0x8000, class_index=class_for(build, length))
    env = await start(dut, [signature])
    plan = Plan(env, [signature])
    plan.packet(placed(177, [(8 - length + 1, signature)]))
    await plan.finish()


@cocotb.test()
async def starts_in_first_beats(dut):
    # Each start alone in its packet: within one beat, across a beat boundary,
    # and on both sides of the in-range offset and depth edges
    env, plan, rng = await setup(dut, 1)
    width = env.build.beat_bytes
    for signature in plan.signatures:
        length = len(signature.data)
        starts = {0, 1, width - length, width - 1, width, 2 * width - length // 2}
        if signature.offset < 64:
            starts |= {signature.offset - 1, signature.offset, signature.offset + 1}
            edge = signature.offset + signature.depth
            if signature.depth and edge < 128:
                starts |= {edge - length, edge - length + 1}
        for first in sorted(s for s in starts if s >= 0):
            tail = rng.randrange(width + 1)
            plan.packet(placed(first + length + tail, [(first, signature)]))
    await plan.finish()


@cocotb.test()
async def long_packet_ends(dut):
    # Packets of the largest size, each record near the start, across a beat
    # boundary in the middle, and with its last byte at or near the last byte
    env, plan, _ = await setup(dut, 2)
    width = env.build.beat_bytes
    largest = env.build.largest_packet
    stride = max(LENGTHS[env.build.name]) + 2
    signatures = plan.signatures
    for first in range(0, len(signatures), LONG_GROUP):
        placements = []
        for index, signature in enumerate(signatures[first:first + LONG_GROUP]):
            length = len(signature.data)
            middle = (largest // (2 * width) + 3 * index) * width - length // 2
            last = largest - 1 - index * stride
            placements += [(index * stride + index % 2, signature), (middle, signature),
                           (last - length + 1, signature)]
        plan.packet(placed(largest, placements))
    await plan.finish()


@cocotb.test()
async def stream_segments(dut):
    # Each record's flow gets three segments: the first ends inside the
    # signature so that the next match starts in the carried bytes, the second
    # holds it again near the start, and the third holds it at byte 0
    env, plan, rng = await setup(dut, 3)
    width = env.build.beat_bytes
    flows = min(env.build.flows, 16)
    signatures = plan.signatures
    for first in range(0, len(signatures), flows):
        batch = signatures[first:first + flows]
        cuts = [rng.randrange(1, len(s.data)) for s in batch]
        for flow, (signature, cut) in enumerate(zip(batch, cuts)):
            head = rng.randrange(2 * width)
            plan.segment(flow, FILLER * head + signature.data[:cut])
        for flow, (signature, cut) in enumerate(zip(batch, cuts)):
            length = len(signature.data)
            rest = length - cut
            again = rest + 1 + rng.randrange(width)
            payload = bytearray(placed(again + length + width, [(again, signature)]))
            payload[:rest] = signature.data[cut:]
            plan.segment(flow, bytes(payload))
        for flow, signature in enumerate(batch):
            plan.segment(flow, placed(len(signature.data) + rng.randrange(1, width + 1),
                                      [(0, signature)]))

    # Every record straddles one cut, and only those without offset or depth match there
    lengths = {s.sig_id: len(s.data) for s in signatures}
    straddling = sum(1 for _, _, wanted in plan.sent for sig_id, end in wanted
                     if end < lengths[sig_id] - 1)
    unlimited = sum(1 for s in signatures if not s.offset and not s.depth)
    if straddling != unlimited:
        raise AssertionError(f"{straddling} planned matches start in carried bytes, "
                             f"expected {unlimited}")
    await plan.finish()
