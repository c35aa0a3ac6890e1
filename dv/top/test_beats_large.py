# ============================================================================
# test_beats_large.py : beat-width corner cases on the large build
# ============================================================================

import random

import cocotb

from dmsn_env import finish, start
from dmsn_model import Beat
from dmsn_tables import Signature

LETTERS = b"ABCDEFGHIJKLMNOPQRSTUVWXYZabcdefghijklmnopqrstuvwxyz"
FILLER = b"0123456789.,;:_-+=#"
FAST_DRAM = (20, 80)


def filler(rng, count):
    return bytes(rng.choice(FILLER) for _ in range(count))


def letters(rng, count):
    return bytes(rng.choice(LETTERS) for _ in range(count))


def sent_text(signature):
    return signature.data.swapcase() if signature.nocase else signature.data


class Plan:
    """Packets sent in order, with the matches each one must list."""

    def __init__(self, env):
        self.env = env
        self.sent = 0
        self.wanted = []

    def send(self, beats, *matches):
        for sig_id, end in matches:
            self.wanted.append((self.sent, sig_id, end))
        self.env.send(beats)
        self.sent += 1

    def check(self):
        # The reports were compared with the model in finish(), so this only
        # proves that the model itself expected every planned match
        listed = {slot.number: {(s, e) for s, e, _ in slot.report["entries"]}
                  for slot in self.env.done}
        missing = [(number, sig_id, end) for number, sig_id, end in self.wanted
                   if (sig_id, end) not in listed.get(number, ())]
        if len(self.env.done) != self.sent or missing:
            raise AssertionError(f"{len(self.env.done)} reports for {self.sent} packets, "
                                 f"planned matches not listed (packet, id, end): {missing[:8]}")


def junk_after(beats, junk, empty_beat=False):
    """Fill the bytes past tkeep of the last beat, or add a last beat with none kept."""
    last = beats[-1]
    kept = bin(last.keep).count("1")
    width = len(last.data)
    last.data = last.data[:kept] + (junk * width)[:width - kept]
    if empty_beat:
        last.last = False
        beats.append(Beat((junk * width)[:width], 0, True, last.flow, last.seq, last.stream,
                          last.groups))
    return beats


# ============================================================================
# Matches that start in an earlier beat
# ============================================================================

STRADDLE_LENGTHS = (2, 3, 5, 8, 12, 16, 17, 33, 64)


@cocotb.test()
async def match_from_previous_beat(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 1)
    signatures = []
    for index, length in enumerate(STRADDLE_LENGTHS):
        signatures.append(Signature(10 + index, letters(rng, length), nocase=index % 2 == 1,
                                    class_index=7 if length in (16, 64) else None))
    env = await start(dut, signatures, latency=FAST_DRAM)
    width = env.build.beat_bytes
    plan = Plan(env)

    # Every start offset in the beat from which the signature reaches the next beat
    for signature in signatures:
        length = len(signature.data)
        for start_offset in range(width):
            if start_offset + length <= width:
                continue
            for beats_before in (0, 1):
                head = filler(rng, beats_before * width + start_offset)
                text = head + sent_text(signature) + filler(rng, rng.randrange(40))
                plan.send(env.traffic.beats(text), (signature.sig_id, len(head) + length - 1))
    await finish(env)
    plan.check()


# ============================================================================
# Matches carried from the segment before
# ============================================================================

@cocotb.test()
async def match_across_segments(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    signatures = [Signature(50 + index, letters(rng, length), nocase=index % 2 == 0)
                  for index, length in enumerate((2, 5, 16, 40, 64))]
    env = await start(dut, signatures, input_pause=0.0, latency=FAST_DRAM)
    env.saturate = True
    plan = Plan(env)
    flow = 100

    # Two back-to-back segments of a new flow, the first ending at several beat offsets
    for signature in signatures:
        text = sent_text(signature)
        length = len(text)
        for split in sorted({1, length // 2, length - 1}):
            for fill in (0, 5, 17, 31, 45):
                plan.send(env.traffic.segment(flow, filler(rng, fill) + text[:split]))
                plan.send(env.traffic.segment(flow, text[split:] + filler(rng, rng.randrange(40))),
                          (signature.sig_id, length - split - 1))
                flow += 1

    # Three segments, and two with an empty one between them
    text = sent_text(signatures[-1])
    plan.send(env.traffic.segment(flow, filler(rng, 9) + text[:20]))
    plan.send(env.traffic.segment(flow, text[20:40]))
    plan.send(env.traffic.segment(flow, text[40:] + filler(rng, 3)),
              (signatures[-1].sig_id, len(text) - 41))
    flow += 1
    plan.send(env.traffic.segment(flow, filler(rng, 40) + text[:30]))
    plan.send(env.traffic.segment(flow, b""))
    plan.send(env.traffic.segment(flow, text[30:]), (signatures[-1].sig_id, len(text) - 31))

    # Two flows interleaved segment by segment
    shorter, longer = sent_text(signatures[2]), sent_text(signatures[3])
    for cut in (1, 5, 9, 15):
        plan.send(env.traffic.segment(flow + 1, shorter[:cut]))
        plan.send(env.traffic.segment(flow + 2, longer[:2 * cut]))
        plan.send(env.traffic.segment(flow + 1, shorter[cut:]),
                  (signatures[2].sig_id, len(shorter) - cut - 1))
        plan.send(env.traffic.segment(flow + 2, longer[2 * cut:]),
                  (signatures[3].sig_id, len(longer) - 2 * cut - 1))
    flow += 2

    # The sequence number wraps, jumps, and follows an oversize segment
    text = sent_text(signatures[2])
    flow += 1
    plan.send(env.traffic.segment(flow, filler(rng, 30) + text[:6], seq=(1 << 32) - 20))
    plan.send(env.traffic.segment(flow, text[6:]), (signatures[2].sig_id, len(text) - 7))
    plan.send(env.traffic.segment(flow, filler(rng, 30) + text[:6]))
    plan.send(env.traffic.segment(flow, text[6:], seq=12345))
    plan.send(env.traffic.segment(flow, filler(rng, 30) + text[:6]))
    plan.send(env.traffic.segment(flow, filler(rng, env.build.largest_packet + 40)))
    plan.send(env.traffic.segment(flow, text[6:]))

    # A new flow carries only its own bytes, although the byte before them
    # ends the packet just sent
    for signature in signatures[1:]:
        text = sent_text(signature)
        flow += 1
        plan.send(env.traffic.beats(filler(rng, 20) + text[:1]))
        plan.send(env.traffic.segment(flow, text[1:-1]))
        plan.send(env.traffic.segment(flow, text[-1:]))
    await finish(env)
    plan.check()
    gaps = [slot.report["gap"] for slot in env.done[-(4 + 3 * len(signatures[1:])):][:4]]
    if gaps != [True, False, False, False]:
        raise AssertionError(f"gap flags after a jump and an oversize segment: {gaps}")


# ============================================================================
# Signatures that share a suffix in several classes
# ============================================================================

@cocotb.test()
async def nested_classes(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    prefix = letters(rng, 24)
    suffix = letters(rng, 16)
    build_lengths = (2, 3, 4, 5, 6, 8, 12, 16)
    signatures = [Signature(20 + c, suffix[-size:], nocase=c % 2 == 1, class_index=c)
                  for c, size in enumerate(build_lengths)]
    signatures += [
        Signature(30, suffix, class_index=3),
        Signature(31, prefix + suffix, nocase=True, class_index=7),
        Signature(32, (prefix + suffix)[-24:], class_index=6),
        # Same folded key as signature 24, other case, so it matches only the
        # swapped-case payload
        Signature(33, suffix[-6:].swapcase(), class_index=4),
    ]
    env = await start(dut, signatures, latency=FAST_DRAM)
    plan = Plan(env)
    every = [s.sig_id for s in signatures if s.sig_id != 33]
    without_prefix = [s for s in every if s not in (31, 32)]
    swapped = [s.sig_id for s in signatures if s.nocase or s.sig_id == 33]

    # The shared end at every offset of the beat
    for end_offset in range(32):
        head = filler(rng, 24 + end_offset)
        end = len(head) + 39
        plan.send(env.traffic.beats(head + prefix + suffix + filler(rng, 5)),
                  *[(sig_id, end) for sig_id in every])
    for start_offset in (0, 13, 31):
        head = filler(rng, start_offset)
        plan.send(env.traffic.beats(head + suffix), *[(s, start_offset + 15)
                                                      for s in without_prefix])
        plan.send(env.traffic.beats(head + (prefix + suffix).swapcase()),
                  *[(s, start_offset + 39) for s in swapped])

    # Two occurrences overflow the report, and a split one is carried
    plan.send(env.traffic.beats(prefix + suffix + filler(rng, 7) + prefix + suffix))
    plan.send(env.traffic.segment(7, filler(rng, 11) + prefix + suffix[:4]))
    plan.send(env.traffic.segment(7, suffix[4:]), *[(s, 11) for s in every])
    await finish(env)
    plan.check()
    overflow = env.done[-3].report
    if overflow["count"] != 16 or not overflow["overflow"]:
        raise AssertionError(f"two nested occurrences: {overflow}")


# ============================================================================
# Partial last beats, one-beat packets and empty beats
# ============================================================================

# The bytes past tkeep complete the trap signature and repeat the others, so
# scanning or carrying them would show as extra or lost matches.
JUNK = b"TRAPEDGEZ!CARRYOVER"


@cocotb.test()
async def partial_last_beats(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 4)
    edge = Signature(40, b"EDGE", class_index=2)
    pair = Signature(41, b"Z!", class_index=0)
    trap = Signature(42, b"EDGETRAP", class_index=5)
    carry = Signature(43, b"CARRYOVER", nocase=True, class_index=5)
    env = await start(dut, [edge, pair, trap, carry], input_pause=0.0, latency=FAST_DRAM)
    env.saturate = True
    width = env.build.beat_bytes
    plan = Plan(env)

    # Every kept length of the last beat, in packets of one to three beats
    for beats_before in range(3):
        for kept in range(1, width + 1):
            length = beats_before * width + kept
            if length >= 4:
                text, match = filler(rng, length - 4) + b"EDGE", (edge.sig_id, length - 1)
            elif length >= 2:
                text, match = filler(rng, length - 2) + b"Z!", (pair.sig_id, length - 1)
            else:
                text, match = b"Z", None
            beats = junk_after(env.traffic.beats(text), JUNK)
            plan.send(beats, *([match] if match else []))

    # A last beat with no byte kept, after none, one and two full beats
    for full_beats in range(3):
        text = filler(rng, full_beats * width - 4) + b"EDGE" if full_beats else b""
        matches = [(edge.sig_id, len(text) - 1)] if full_beats else []
        plan.send(junk_after(env.traffic.beats(text), JUNK, empty_beat=bool(full_beats)),
                  *matches)

    # Reports of every size, up to three beats and the overflow
    for count in range(18):
        text = b"".join(filler(rng, rng.randrange(1, 9)) + b"EDGE" for _ in range(count))
        plan.send(env.traffic.beats(text))

    # The cut at the largest packet falls inside a match
    largest = env.build.largest_packet
    for extra in (0, 1, width - 1):
        text = filler(rng, largest - 4) + b"EDGE" + b"TRAPEDGE"[:extra]
        plan.send(junk_after(env.traffic.beats(text), JUNK), (edge.sig_id, largest - 1))

    # One flow cut at every kept length, with a signature across most cuts
    stream = b"".join(sent_text(carry) + filler(rng, rng.randrange(4)) for _ in range(120))
    lengths = list(range(1, width + 2)) + list(range(width + 1, 0, -1))
    position = 0
    for length in lengths:
        piece = stream[position:position + length]
        position += length
        plan.send(junk_after(env.traffic.segment(60, piece), JUNK))
    await finish(env)
    plan.check()
    sizes = [slot.report["count"] for slot in env.done if slot.expected.payload.count(b"EDGE") > 1]
    if sorted(set(sizes)) != list(range(2, 17)):
        raise AssertionError(f"report sizes {sorted(set(sizes))}")
    carried = sum(1 for slot in env.done if slot.expected.flow == 60 and slot.expected.stream
                  for sig_id, end, _ in slot.report["entries"]
                  if sig_id == carry.sig_id and end < len(carry.data) - 1)
    dut._log.info(f"{carried} matches of {carry.data.decode()} carried across a cut")
    if carried < 20:
        raise AssertionError(f"only {carried} matches started in an earlier segment")
