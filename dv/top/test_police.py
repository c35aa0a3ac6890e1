# ============================================================================
# test_police.py : policing of candidate load on the small build
# ============================================================================

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from dmsn_backdoor import Backdoor
from dmsn_env import (POLICE_ENABLE, POLICE_GROUP, build_of, finish, police_group_value,
                      start)
from dmsn_model import GROUPS
from dmsn_tables import FILTER_WORD_BITS, Signature, add_descriptor
from test_reset import reset_with_transfers

# Every record is in group 0, which is never enabled, so a mask of bit 0 and
# group g is charged to g and a mask of bit 0 alone is open. Group 15 is never
# enabled either, and its packets match nothing.
OPEN = 0x0001
IDLE = 0x8000
RUN = b"Z"
WORDS = (
    Signature(1, b"attack"),
    Signature(2, b"xy"),
    Signature(3, b"GET /admin"),
    Signature(4, b"cmd.exe"),
    Signature(5, b"passwd", nocase=True),
)
FILLER = b"abcdefghij0123456789 .-"

# A rate of 65,536 would refill one candidate a byte
CANDIDATE = 65536


def charged(group):
    return OPEN | (1 << group)


def run_signatures(build, first_id=100):
    """One run of RUN per class, so a run raises a hit in every class at every byte."""
    return [Signature(first_id + c, RUN * length, class_index=c)
            for c, length in enumerate(build.class_lengths)]


def filler(length, seed=0):
    return bytes(FILLER[(index * 7 + seed) % len(FILLER)] for index in range(length))


def signature_set(build):
    return [Signature(s.sig_id, s.data, s.nocase) for s in WORDS] + run_signatures(build)


# ============================================================================
# Checks
# ============================================================================

def slot_of(env, number):
    found = [slot for slot in env.done if slot.number == number]
    if len(found) != 1:
        raise AssertionError(f"packet {number}: {len(found)} reports")
    return found[0]


def intend(env, number, hits=None, kept=None, policed=None, group=None):
    """The model must see the stimulus as the case meant it, else the case is void."""
    expected = slot_of(env, number).expected
    seen = (expected.hits, expected.kept, expected.policed,
            None if expected.police is None else expected.police.group)
    for name, want, value in zip(("hits", "kept", "policed", "group"),
                                 (hits, kept, policed, group), seen):
        if want is not None and value != want:
            raise AssertionError(f"packet {number}: model has {name} {value}, the case "
                                 f"needs {want}")


def log_packets(env):
    for slot in sorted(env.done, key=lambda s: s.number):
        expected = slot.expected
        police = expected.police
        env.dut._log.info(
            f"packet {slot.number}: {police.mode if police else '-'} group "
            f"{police.group if police else '-'}, hits {expected.hits} kept {expected.kept} "
            f"dropped {expected.dropped}, flag {slot.report['policed']} count "
            f"{slot.report['count']}{' loose' if expected.loose else ''}")


async def check_candidates(env):
    """CANDIDATES counts kept hits only."""
    values = await env.counters(("CANDIDATES",))
    want = sum(slot.expected.candidates for slot in env.done)
    if values["CANDIDATES"] != want:
        env.fail(f"counter CANDIDATES {values['CANDIDATES']} expected {want}")
    env.check()


def flagged(env):
    return [slot.number for slot in env.done if slot.report["policed"]]


async def settle(env):
    await finish(env)
    await check_candidates(env)
    log_packets(env)


# ============================================================================
# Traffic
# ============================================================================

def next_number(env):
    """Number the next packet queued will take when its first beat is accepted."""
    presented = env.current is not None and env.beat_index == 0
    return env.packets_sent + len(env.queue) + presented


def send(env, payload, groups, flow=None, seq=None):
    """Send one packet and return its number. A flow makes it a stream segment."""
    number = next_number(env)
    if flow is None:
        env.send(env.traffic.beats(payload, groups=groups))
    else:
        env.send(env.traffic.segment(flow, payload, seq=seq, groups=groups))
    return number


def prime(env, flow, data=None):
    """An open packet that leaves a full history of carried bytes on its flow."""
    send(env, data or filler(2 * env.build.beat_bytes + 16, flow), OPEN, flow)


def mixed_payload(rng, build, length):
    parts = []
    while sum(map(len, parts)) < length:
        choice = rng.random()
        if choice < 0.4:
            parts.append(rng.choice(WORDS).data)
        elif choice < 0.5:
            parts.append(RUN * rng.randint(1, 2 * build.beat_bytes))
        else:
            parts.append(filler(rng.randint(1, 24), rng.randrange(40)))
    return b"".join(parts)[:length]


def fillers(env, count):
    for index in range(count):
        send(env, filler(env.build.beat_bytes, index), IDLE)


async def write_after(env, number, write):
    """Start a register write as soon as packet number's first beat is accepted."""
    while env.packets_sent <= number:
        await ClockCycles(env.dut.clk, 1)
    await write()
    return env.police_writes[-1]


def check_window(env, before, after, window, what):
    """Packet before was taken ahead of the write, after behind its response."""
    start, end = window
    first = slot_of(env, before).first_cycle
    later = slot_of(env, after).first_cycle
    env.dut._log.info(f"{what}: write cycles {start}..{end}, packet {before} at {first}, "
                      f"packet {after} at {later}")
    if not first <= start or not later > end:
        raise AssertionError(f"{what}: the write did not fall between packets {before} and "
                             f"{after} (write {start}..{end}, packets at {first} and {later})")


# ============================================================================
# Beats that hit in every class at every byte
# ============================================================================

async def full_beats_case(dut):
    """Hits over the level by one, by many and by all, then refills of four a beat."""
    env = await start(dut, signature_set(build_of(dut)))
    build = env.build
    per_beat = build.beat_bytes * build.classes
    by_one = min(per_beat - 1, 255)
    bursts = {1: by_one, 2: per_beat // 4, 3: 0, 4: per_beat // 2}
    refill = 4 * CANDIDATE // build.beat_bytes
    await env.set_police(enable=0b11110, rates={1: 0, 2: 0, 3: 0, 4: refill}, bursts=bursts)
    history = RUN * max(build.class_lengths)

    cases = {}
    for group in (1, 2, 3):
        flow = 10 + group
        prime(env, flow, history)
        cases[group] = [send(env, RUN * build.beat_bytes, charged(group), flow),
                        send(env, RUN * build.beat_bytes, charged(group), flow)]

    # Group 4 refills four candidates a beat, across beats and across packets
    prime(env, 14, history)
    refilled = [send(env, RUN * 3 * build.beat_bytes, charged(4), 14),
                send(env, filler(5 * build.beat_bytes, 4), charged(4), 14),
                send(env, RUN * build.beat_bytes + filler(3), charged(4), 14)]
    await settle(env)

    for group, kept in ((1, by_one), (2, per_beat // 4), (3, 0)):
        intend(env, cases[group][0], hits=per_beat, kept=kept, policed=True, group=group)
        intend(env, cases[group][1], hits=per_beat, kept=0, policed=True, group=group)
    intend(env, refilled[0], hits=3 * per_beat, policed=True)
    intend(env, refilled[2], policed=True)
    empty = slot_of(env, cases[3][0]).report
    if empty["count"] or empty["overflow"]:
        raise AssertionError(f"packet {cases[3][0]}: every hit dropped, report {empty}")


@cocotb.test()
async def full_beats(dut):
    await full_beats_case(dut)


# ============================================================================
# Refills across beats and packets, groups interleaved
# ============================================================================

@cocotb.test()
async def interleaved_groups(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    env = await start(dut, signature_set(build_of(dut)), output_pause=0.6)
    build = env.build
    rates = {1: CANDIDATE // 32, 2: 300, 3: 40000, 5: 9999}
    bursts = {1: 4, 2: 2, 3: 10, 5: 1}
    await env.set_police(enable=0b101110, rates=rates, bursts=bursts)
    masks = [charged(1), charged(2), charged(3), charged(5), OPEN,
             charged(2) | charged(3), charged(5) | (1 << 9)]
    for _ in range(70):
        flow = rng.choice([None, 30, 31, 32])
        payload = mixed_payload(rng, build, rng.randint(0, 160))
        send(env, payload, rng.choice(masks), flow)
    await settle(env)

    policed = flagged(env)
    clean = [slot.number for slot in env.done
             if slot.expected.police.mode == "charged" and slot.expected.hits
             and not slot.report["policed"]]
    dut._log.info(f"flagged {len(policed)}, charged with hits and unflagged {len(clean)}")
    if not policed or not clean:
        raise AssertionError(f"the traffic flagged {len(policed)} and kept every hit of "
                             f"{len(clean)} charged packets, both are needed")


# ============================================================================
# A flooding flow in a shared group
# ============================================================================

@cocotb.test()
async def flood_within_group(dut):
    env = await start(dut, signature_set(build_of(dut)))
    build = env.build
    width = build.beat_bytes
    shared = 5
    own = 2

    # One candidate a beat, so a level drained by the flood refills in whole steps
    rate = CANDIDATE // width
    await env.set_police(enable=(1 << own) | (1 << shared), rates={own: rate, shared: rate},
                         bursts={own: 16, shared: 16})
    flood, steady = 70, 71
    prime(env, flood, RUN * max(build.class_lengths))
    flood_payload = RUN * 4 * width
    steady_payload = b"attackxy" + filler(7 * width, 3)

    # Flood and steady packets alternate in the shared group
    shared_pairs = [(send(env, flood_payload, charged(shared), flood),
                     send(env, steady_payload, charged(shared), steady)) for _ in range(10)]

    # The flood's mask now names the lower group as well, or that group alone
    moved_pairs = []
    for index in range(10):
        mask = charged(own) | (1 << shared) if index % 2 == 0 else charged(own)
        moved_pairs.append((send(env, flood_payload, mask, flood),
                            send(env, steady_payload, charged(shared), steady)))
    await settle(env)

    for flooding, plain in shared_pairs:
        intend(env, flooding, hits=4 * width * build.classes, policed=True, group=shared)
        intend(env, plain, policed=True, group=shared)
        if not slot_of(env, plain).report["policed"]:
            raise AssertionError(f"packet {plain}: not flagged while the flood shares its group")
    for flooding, _ in moved_pairs:
        intend(env, flooding, hits=4 * width * build.classes, policed=True, group=own)

    # The last shared steady packet refilled the level with its own filler
    for _, plain in moved_pairs:
        intend(env, plain, policed=False, group=shared)
        report = slot_of(env, plain).report
        found = {sig for sig, _, _ in report["entries"]}
        if report["policed"] or not {1, 2} <= found:
            raise AssertionError(f"packet {plain}: flood moved out, report {report}")


# ============================================================================
# Masks
# ============================================================================

@cocotb.test()
async def masks(dut):
    env = await start(dut, signature_set(build_of(dut)))

    # Empty mask with policing off: hits raise no candidate
    empty_off = send(env, b"attack xy attack " + RUN * 20, 0)
    await env.drain()
    await env.set_police(enable=0b0100, rates={1: 0, 2: 0}, bursts={1: 9, 2: 2})

    # Group 1 is in the mask but not enabled, so group 2 is charged
    lowest = send(env, b"attack attack attack", 0b0111)
    empty_on = send(env, b"xyxyxy attack", 0)
    opened = send(env, b"attack attack attack", 0b0011)
    after = send(env, b"attack", charged(2))
    await settle(env)

    intend(env, empty_off, kept=0, policed=False)
    intend(env, lowest, hits=3, kept=2, policed=True, group=2)
    intend(env, empty_on, kept=0, policed=False)
    intend(env, opened, hits=3, kept=3, policed=False)
    intend(env, after, hits=1, kept=0, policed=True, group=2)
    for number in (empty_off, empty_on):
        report = slot_of(env, number).report
        if report["policed"] or report["count"]:
            raise AssertionError(f"packet {number}: empty mask, report {report}")


@cocotb.test()
async def zero_byte_packet(dut):
    env = await start(dut, signature_set(build_of(dut)))
    await env.set_police(enable=1 << 3, rates={3: 0}, bursts={3: 2})

    # The empty packet is the first charged after the enable, so it takes the burst of 2
    empty = send(env, b"", charged(3))
    await env.drain()
    await env.set_police(bursts={3: 5})
    after = send(env, b"attack" * 4, charged(3))
    await settle(env)
    intend(env, empty, hits=0, policed=False, group=3)
    intend(env, after, hits=4, kept=2, policed=True, group=3)


# ============================================================================
# First-match mode and the report cap
# ============================================================================

@cocotb.test()
async def first_match_and_cap(dut):
    env = await start(dut, signature_set(build_of(dut)))
    await env.set_police(enable=0b110000, rates={4: 0, 5: 0}, bursts={4: 3, 5: 20})
    capped = send(env, b"xy" * 25, charged(5))
    whole = send(env, b"xy" * 8, charged(4))
    await env.drain()
    await env.set_ctrl(first_match=True)
    first = send(env, b"attack." * 6, charged(4))
    opened = send(env, b"attack." * 6, OPEN)
    await settle(env)

    intend(env, capped, hits=25, kept=20, policed=True)
    intend(env, whole, hits=8, kept=3, policed=True)
    intend(env, first, hits=6, kept=0, policed=True)
    report = slot_of(env, capped).report
    if (report["count"], report["overflow"]) != (16, True):
        raise AssertionError(f"packet {capped}: 20 kept matches, report {report}")
    report = slot_of(env, opened).report
    if (report["count"], report["overflow"]) != (1, True):
        raise AssertionError(f"packet {opened}: first-match report {report}")


@cocotb.test()
async def first_match_policed(dut):
    env = await start(dut, signature_set(build_of(dut)), first_match=True)
    await env.set_police(enable=0b10000, rates={4: 0}, bursts={4: 3})
    first = send(env, b"attack." * 6, charged(4))
    await settle(env)
    intend(env, first, hits=6, kept=3, policed=True)
    report = slot_of(env, first).report
    if (report["count"], report["overflow"], report["policed"]) != (1, True, True):
        raise AssertionError(f"packet {first}: first-match policed report {report}")


# ============================================================================
# A held segment is charged when it enters the scanner
# ============================================================================

@cocotb.test()
async def held_segment(dut):
    env = await start(dut, signature_set(build_of(dut)), reassembly=True,
                      hold_limit=1_000_000)
    await env.set_police(enable=1 << 6, rates={6: 0}, bursts={6: 3})
    flow = 40
    base = 0x5000
    pieces = [filler(20) + b"attack", b"attack" + filler(12, 2), b"xyattack" + filler(9, 4)]
    seqs = [base, base + len(pieces[0]), base + len(pieces[0]) + len(pieces[1])]

    def segment(index):
        return send(env, pieces[index], charged(6), flow, seqs[index])

    first = segment(0)
    held = segment(2)
    other = send(env, b"one attack", charged(6))
    filling = segment(1)
    await env.wait_released()
    later = send(env, b"attack", charged(6))
    await settle(env)

    # Scan order: first, other, filling, held, later
    intend(env, first, hits=1, kept=1, policed=False)
    intend(env, other, hits=1, kept=1, policed=False)
    intend(env, filling, hits=1, kept=1, policed=False)
    intend(env, held, hits=2, kept=0, policed=True)
    intend(env, later, hits=1, kept=0, policed=True)
    if not slot_of(env, held).report["held"]:
        raise AssertionError(f"packet {held} was not held")



# ============================================================================
# Register writes under traffic
# ============================================================================

@cocotb.test()
async def writes_under_traffic(dut):
    env = await start(dut, signature_set(build_of(dut)))
    build = env.build
    width = build.beat_bytes
    await env.set_police(enable=(1 << 7) | (1 << 8),
                         rates={7: CANDIDATE // width, 8: 0, 9: 0},
                         bursts={7: 2, 8: 200, 9: 2})

    # Rate: a long packet takes the old rate for all its beats
    long = send(env, filler(12 * width) + b"attack" * 12 + filler(12 * width), charged(7))
    fillers(env, 24)
    rated = [send(env, filler(2 * width) + b"attack" * 3, charged(7)) for _ in range(3)]
    window = await write_after(env, long, lambda: env.set_police(rates={7: 20000}))
    await env.drain()
    check_window(env, long, rated[0], window, "rate write")
    if not slot_of(env, long).last_cycle > window[1]:
        raise AssertionError(f"packet {long} ended before the rate write's response")

    # Burst: the first packet after a lowered burst starts at it
    spender = send(env, b"xy" * 40, charged(8))
    fillers(env, 16)
    capped = send(env, b"xy" * 10, charged(8))
    window = await write_after(env, spender, lambda: env.set_police(bursts={8: 3}))
    await env.drain()
    check_window(env, spender, capped, window, "burst write")

    # Enable: group 9 is open, then starts at its burst
    opened = send(env, b"xy" * 5, charged(9))
    fillers(env, 16)
    enabled = send(env, b"xy" * 5, charged(9))
    window = await write_after(
        env, opened, lambda: env.set_police(enable=(1 << 7) | (1 << 8) | (1 << 9)))
    await settle(env)
    check_window(env, opened, enabled, window, "enable write")

    intend(env, spender, hits=40, kept=40, policed=False)
    intend(env, capped, hits=10, kept=3, policed=True)
    intend(env, opened, hits=5, kept=5, policed=False)
    intend(env, enabled, hits=5, kept=2, policed=True, group=9)
    intend(env, long, hits=12, policed=True, group=7)
    for number in rated:
        intend(env, number, hits=3, kept=3, policed=False, group=7)
    value = await env.read(POLICE_GROUP + 4 * 8)
    if value != police_group_value(0, 3):
        raise AssertionError(f"POLICE_GROUP 8 reads 0x{value:08x}")


# ============================================================================
# A failing filter word keeps every hit of the beats that read it
# ============================================================================

@cocotb.test()
async def flipped_filter_bit(dut):
    env = await start(dut, signature_set(build_of(dut)))
    width = env.build.beat_bytes

    # Probe failures start no repair while the scrub is off
    await env.set_ctrl(env.first_match, scrub=False)
    await ClockCycles(dut.clk, 8)
    await env.set_police(enable=1 << 10, rates={10: 0}, bursts={10: 1})

    target = env.table.signatures[0]
    physical = env.table.map[target.class_index]
    segment = 5
    index = env.table.filter_index(physical, env.table.class_key(target))[segment]
    word, bit = divmod(index, FILTER_WORD_BITS)
    backdoor = Backdoor(env)
    await FallingEdge(dut.clk)
    for ram in backdoor.ram_names()[2:]:
        backdoor.flip_filter(physical, segment, word, bit, ram)
    env.model.failing_words = {(physical, segment, word)}
    dut._log.info(f"filter {physical} segment {segment} word {word} bit {bit} flipped in "
                  f"every read copy")

    flow = 50
    prime(env, flow)
    numbers = [send(env, b"xyxyxyxy" + b"..attack" + b"xyxyxyxy", charged(10), flow),
               send(env, b"attack" + filler(10) + b"xyxy", charged(10), flow),
               send(env, b"xy" * (2 * width), charged(10), flow)]
    await settle(env)

    # The beats of "attack" read the failing word, so they keep all and pay nothing
    intend(env, numbers[0], hits=9, kept=2, policed=True)
    intend(env, numbers[1], hits=3, kept=1, policed=True)

    await FallingEdge(dut.clk)
    for ram in backdoor.ram_names()[2:]:
        backdoor.flip_filter(physical, segment, word, bit, ram)
    env.model.failing_words = set()


# ============================================================================
# ADD under traffic
# ============================================================================

@cocotb.test()
async def add_under_traffic(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    env = await start(dut, signature_set(build_of(dut)))
    build = env.build
    group = 11
    await env.set_police(enable=1 << group, rates={group: 4096}, bursts={group: 3})
    added = Signature(60, b"fresh-key!")

    # Packets whose kept hits the model cannot know are loose
    loose = {"on": False}
    enter = env.model.enter

    def marked(*args, **kwargs):
        expected = enter(*args, **kwargs)
        expected.loose = loose["on"]
        return expected

    env.model.enter = marked
    feeding = {"on": True}

    async def feed():
        while feeding["on"]:
            while len(env.queue) < 3:
                payload = mixed_payload(rng, build, rng.randint(8, 120))
                if rng.random() < 0.5:
                    payload += added.data + filler(rng.randint(0, 9))
                send(env, payload, rng.choice([charged(group), charged(group), OPEN]))
            await ClockCycles(dut.clk, 8)

    cocotb.start_soon(feed())
    await ClockCycles(dut.clk, 600)

    loose["on"] = True
    added.add_gen = 1
    row, new_row, head = env.table.add(added)
    env.generations = (0, 1)
    await env.post([add_descriptor(env.table, added, row, new_row, head, 1)], wait=False)
    await env.wait_ring()
    env.generations = (1,)
    env.table.dirty_rows.clear()
    env.table.dirty_filters.clear()
    await ClockCycles(dut.clk, 600)

    # The group starts again at its burst, and later packets are exact
    feeding["on"] = False
    await env.drain()
    await env.set_police(enable=0)
    await env.set_police(enable=1 << group)
    loose["on"] = False
    exact_from = env.packets_sent
    for _ in range(20):
        payload = mixed_payload(rng, build, rng.randint(8, 120)) + added.data
        send(env, payload, rng.choice([charged(group), OPEN]))
    await finish(env)
    log_packets(env)

    loose_flagged = [s.number for s in env.done if s.expected.loose and s.report["policed"]]
    exact = [s for s in env.done if s.number >= exact_from]
    found = [s.number for s in exact if any(sig == 60 for sig, _, _ in s.report["entries"])]
    dut._log.info(f"loose flagged reports {len(loose_flagged)}, exact packets "
                  f"{len(exact)}, with the added signature {len(found)}")
    if not found:
        raise AssertionError("the added signature was not reported after the ADD")
    dut._log.info("DROPPED_g not checked: loose packets were scanned")


# ============================================================================
# Reset under policing
# ============================================================================

@cocotb.test()
async def reset_under_policing(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 17)
    signatures = signature_set(build_of(dut))
    env = await start(dut, signatures)
    build = env.build
    group = 12
    await env.set_police(enable=(1 << group) | (1 << 13), rates={group: 1000, 13: 5},
                         bursts={group: 5, 13: 40})
    for _ in range(30):
        send(env, mixed_payload(rng, build, rng.randint(8, 200)),
             rng.choice([charged(group), charged(13), OPEN]))
    await ClockCycles(dut.clk, 500)
    dut._log.info(f"reset with {env.packets_checked} done, {len(env.slots)} in flight")

    # A beat and a POLICE_GROUP write in the first cycle after reset
    value = police_group_value(3000, 2)
    quiet = env.traffic.beats(bytes(build.beat_bytes), groups=charged(group))
    await reset_with_transfers(env, quiet, (POLICE_GROUP + 4 * group, value))
    env.model.set_police(rates={group: 3000}, bursts={group: 2})
    await env.wait_init()
    enable, groups = await env.read_police()
    want = [(3000, 2) if g == group else (0, 0) for g in range(GROUPS)]
    if enable != 0 or groups != want:
        raise AssertionError(f"after reset POLICE_ENABLE 0x{enable:x}, groups {groups}, "
                             f"expected 0 and {want}")
    await env.configure()
    await env.reload()

    await env.set_police(enable=1 << group)
    first = send(env, b"attack" * 4, charged(group))
    for _ in range(20):
        send(env, mixed_payload(rng, build, rng.randint(8, 200)),
             rng.choice([charged(group), OPEN]))
    await settle(env)
    intend(env, first, hits=4, kept=2, policed=True, group=group)
    if await env.read(POLICE_ENABLE) != 1 << group:
        raise AssertionError("POLICE_ENABLE lost")
