# ============================================================================
# random_runs.py : random mixed traffic with faults and backpressure
# ============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge

from dmsn_env import INT_STATUS, finish, start
from dmsn_tables import Signature, plant_record_faults, suffix_chain

ALPHABET = b"abcdeABCDE01-/ "
CAUSE_SCAN_ERROR = 0x1


def random_signatures(rng, count):
    signatures = []
    for index in range(count):
        length = rng.choice((2, 3, 4, 5, 7, 9, 13, 17, 25, 40, 64))
        offset = depth = 0
        if rng.random() < 0.15:
            offset = rng.randrange(0, 40)
            depth = rng.choice((0, rng.randrange(length, 200)))
        signatures.append(Signature(
            1000 + index, bytes(rng.choice(ALPHABET) for _ in range(length)),
            nocase=rng.random() < 0.5, group=rng.randrange(16), offset=offset, depth=depth))
    return signatures


def payload(rng, signatures):
    parts = []
    for _ in range(rng.randint(0, 5)):
        parts.append(bytes(rng.choice(ALPHABET) for _ in range(rng.randint(0, 40))))
        data = rng.choice(signatures).data
        if rng.random() < 0.3:
            data = data.swapcase()
        parts.append(data)
    return b"".join(parts)[:rng.choice((8, 64, 300, 300, 600))]


def inject_fault(rng, beats, flows):
    kind = rng.randrange(5)
    width_mask = (1 << len(beats[0].data)) - 1
    if kind == 0 and len(beats) > 1:
        index = rng.randrange(len(beats) - 1)
        beats[index].keep = width_mask & ~(1 << rng.randrange(len(beats[0].data)))
    elif kind == 1 and beats[-1].keep.bit_length() > 1:
        keep = beats[-1].keep
        beats[-1].keep = keep & ~(1 << rng.randrange(keep.bit_length() - 1))
    elif kind == 2 and len(beats) > 1:
        beat = beats[rng.randrange(1, len(beats))]
        field = rng.randrange(4)
        if field == 0:
            beat.flow ^= 1
        elif field == 1:
            beat.seq = (beat.seq + 1) & 0xFFFFFFFF
        elif field == 2:
            beat.stream = not beat.stream
        else:
            beat.groups ^= 0x8
    elif kind == 3:
        beat = rng.choice(beats)
        beat.eos = not beat.last
    else:
        for beat in beats:
            beat.flow = flows + rng.randrange(100)
            beat.stream = True


def random_packets(env, rng, signatures, count, oversize_at=(150, 380)):
    """Queue segments, plain packets, gaps, empty and oversize packets, some with faults."""
    flows = env.build.flows
    traffic = env.traffic
    for index in range(count):
        flow = rng.randrange(48)
        roll = rng.random()
        seq = None
        stream = True
        if roll < 0.08 and flow in traffic.next_seq:
            seq = (traffic.next_seq[flow] + rng.randint(1, 1000)) & 0xFFFFFFFF
        elif roll < 0.16:
            stream = False
        data = b"" if rng.random() < 0.04 else payload(rng, signatures)
        if index in oversize_at:
            data = bytes(rng.choice(ALPHABET) for _ in range(9300))
        groups = rng.choice((0xFFFF, 0xFFFF, rng.getrandbits(16)))
        if stream:
            beats = traffic.segment(flow, data, seq=seq, groups=groups)
        else:
            beats = traffic.beats(data, flow, rng.getrandbits(32), False, groups)
        if rng.random() < 0.08:
            inject_fault(rng, beats, flows)
        env.send(beats)


async def check_faults(env):
    values = await env.counters(("PROTOCOL_FAULTS",))
    faults = sum(slot.expected.faults for slot in env.done)
    env.dut._log.info(f"PROTOCOL_FAULTS {values['PROTOCOL_FAULTS']} (model {faults}), "
                      f"{sum(s.report['count'] for s in env.done)} matches listed")
    if values["PROTOCOL_FAULTS"] != faults:
        raise AssertionError(f"PROTOCOL_FAULTS {values['PROTOCOL_FAULTS']}, model {faults}")


async def traffic(dut, packets=500):
    rng = random.Random(cocotb.RANDOM_SEED)
    signatures = random_signatures(rng, 160)
    env = await start(dut, signatures, input_pause=0.2, output_pause=0.3)
    random_packets(env, rng, signatures, packets)
    await finish(env)
    await check_faults(env)


async def errors(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 100)
    signatures = random_signatures(rng, 120)
    chain = suffix_chain(rng, ALPHABET)
    env = await start(dut, signatures + chain, chain_limit=1, input_pause=0.1,
                      output_pause=0.4)
    plant_record_faults(env.table, rng, signatures)
    pool = signatures + chain
    for phase in range(2):
        for _ in range(150):
            data = payload(rng, pool)
            env.send_segment(rng.randrange(64), data, groups=rng.choice((0xFFFF, 0x00FF)))
        await finish(env)
        await env.set_ctrl(first_match=True)

    # Every report's flag is compared with the model in the scoreboard
    flagged = sum(slot.report["scan_error"] for slot in env.done)
    predicted = sum(slot.expected.scan_error for slot in env.done)
    values = await env.counters(("SCAN_ERRORS",))
    cause = await env.read(INT_STATUS) & CAUSE_SCAN_ERROR
    dut._log.info(f"{flagged} of {len(env.done)} reports with scan_error (model {predicted}), "
                  f"SCAN_ERRORS {values['SCAN_ERRORS']}, cause {cause}")
    if not flagged:
        raise AssertionError("no report carries scan_error although record errors, malformed "
                             "records and a chain past CHAIN_LIMIT were injected")
    if values["SCAN_ERRORS"] < flagged or not cause:
        raise AssertionError(f"SCAN_ERRORS {values['SCAN_ERRORS']} and cause {cause} for "
                             f"{flagged} flagged reports")


async def heavy_backpressure(dut):
    # Long packets against a mostly stalled output fill the history buffer
    rng = random.Random(cocotb.RANDOM_SEED + 200)
    signatures = random_signatures(rng, 200)
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.8,
                      watchdog_cycles=2000000)
    flows = env.build.flows
    for _ in range(150):
        flow = rng.randrange(flows + 4)
        data = payload(rng, signatures) * rng.choice((1, 3, 10))
        if rng.random() < 0.05:
            data = bytes(rng.choice(ALPHABET) for _ in range(rng.choice((9216, 9217, 9300))))
        beats = env.traffic.segment(flow, data)
        if rng.random() < 0.1:
            inject_fault(rng, beats, flows)
        env.send(beats)
    await finish(env)


async def in_flight(env, cycles, limit=5000):
    """Wait some cycles, then until a packet has beats in and no report out.

    The wait ends on a falling edge, so that the handshakes of the last rising
    edge are counted and a reset asserted at once lands before the next one.
    """
    clock = FallingEdge(env.dut.clk)
    for _ in range(cycles):
        if not env.queue and env.current is None:
            break
        await clock
    for _ in range(limit):
        if env.slots:
            return len(env.slots)
        await clock
    raise AssertionError(f"no packet in flight for {limit} cycles with {len(env.queue)} queued")


async def resets(dut, rounds=3, packets=60):
    # Each reset lands with packets in flight, whose reports are then never owed
    rng = random.Random(cocotb.RANDOM_SEED + 300)
    signatures = random_signatures(rng, 120)
    env = await start(dut, signatures, input_pause=0.1, output_pause=0.3)
    for _ in range(rounds):
        random_packets(env, rng, signatures, packets, oversize_at=(packets // 2,))
        owed = await in_flight(env, rng.randint(300, 1500))
        dut._log.info(f"reset with {env.packets_checked} reports checked, "
                      f"{owed} packets in flight, {len(env.queue)} queued")
        env.check()
        await env.restart()
    random_packets(env, rng, signatures, packets, oversize_at=(packets // 2,))
    await finish(env)
    await check_faults(env)
