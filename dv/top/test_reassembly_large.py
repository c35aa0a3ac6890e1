# ============================================================================
# test_reassembly_large.py : reordered TCP segments on the large build
# ============================================================================

import random

import cocotb

from dmsn_env import finish, start
from test_reassembly import LONG_LIMIT, SIGNATURES, Session, filler, settle

CORNER_LENGTHS = (1, 31, 32, 33, 63, 64, 65)
FAST_DRAM = (20, 80)


@cocotb.test()
async def swap_and_rotation(dut):
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      latency=FAST_DRAM)
    session = Session(env)
    text = (filler(70) + b"GET / EVIL_PAY" + b"LOAD then cmd.e" + b"xe /c dir"
            + filler(100, 3) + b"SPLIT-ACROSS-" + b"THE-HOLE" + filler(40, 5))
    cuts = [70, 84, 99, 108, 208, 221]
    swap = session.stream(9, text, cuts, 1000)
    swap.send(0, 2, 1, 3, 5, 4, 6)
    rotation = session.stream(10, text, cuts, 0xFFFF_FF00)
    rotation.send(0, 3, 4, 1, 2, 5, 6)
    await settle(env, "swap and rotation")
    session.expect(swap.numbers[2], held=True, gap=False, found=[(5, 3)])
    session.expect(swap.numbers[5], held=True, gap=False, found=[])
    session.expect(rotation.numbers[3], held=True, gap=False, found=[(6, 4)])
    session.compare_in_order(swap, rotation)


@cocotb.test()
async def evasion_reverse_order(dut):
    env = await start(dut, SIGNATURES, hold_limit=LONG_LIMIT, latency=FAST_DRAM)
    session = Session(env)
    text = filler(64) + b"..EVIL_PA" + b"YLOAD.." + filler(33)
    cuts = [64, 73, 80]
    off = session.stream(13, text, cuts, 500)
    off.send(0, 2, 1, 3)
    await finish(env)
    session.expect(off.numbers[1], held=False, gap=True, found=[])
    await env.set_reassembly(True)
    on = session.stream(14, text, cuts, 500)
    on.send(0, 2, 1, 3)
    await settle(env, "evasion")
    session.expect(on.numbers[1], held=False, gap=False, found=[])
    session.expect(on.numbers[2], held=True, gap=False, found=[(5, 4)])
    session.compare_in_order(on)


def reordered(rng, count):
    """Arrival order of count segments: adjacent swaps and three-segment rotations."""
    order = list(range(count))
    index = 1
    while index < count - 2:
        roll = rng.random()
        if roll < 0.3:
            order[index], order[index + 1] = order[index + 1], order[index]
            index += 2
        elif roll < 0.45:
            order[index:index + 3] = [order[index + 1], order[index + 2], order[index]]
            index += 3
        else:
            index += 1
    return order


@cocotb.test()
async def random_reordering(dut):
    rng = random.Random(cocotb.RANDOM_SEED)
    env = await start(dut, SIGNATURES, reassembly=True, hold_limit=LONG_LIMIT,
                      latency=FAST_DRAM, input_pause=0.1, output_pause=0.2,
                      watchdog_cycles=2_000_000)
    session = Session(env)
    largest = env.build.largest_packet
    signatures = [s.data for s in SIGNATURES]

    # Each flow's text has signatures at random places, cut at corner lengths
    streams = []
    for flow in range(8):
        lengths = [rng.choice(CORNER_LENGTHS) for _ in range(14)]
        lengths[rng.randrange(2, 14)] = largest
        text = bytearray(filler(sum(lengths), flow))
        for _ in range(6):
            signature = rng.choice(signatures)
            place = rng.randrange(0, len(text) - len(signature))
            text[place:place + len(signature)] = signature
        cuts = []
        for length in lengths[:-1]:
            cuts.append((cuts[-1] if cuts else 0) + length)
        streams.append(session.stream(100 + flow, bytes(text), cuts, rng.getrandbits(32)))

    # Flows interleaved, each in its own reordered arrival order
    pending = {stream.flow: [0] + [1 + i for i in reordered(rng, len(stream.pieces) - 1)]
               for stream in streams}
    by_flow = {stream.flow: stream for stream in streams}
    while pending:
        flow = rng.choice(sorted(pending))
        by_flow[flow].send(pending[flow].pop(0))
        if not pending[flow]:
            del pending[flow]
    await settle(env, "random reordering")

    # A flow flushed by a refusal is checked against the model alone. Every
    # other flow must read exactly as in-order arrival, because no segment
    # is accepted between a fill and its release decision.
    broken = {slot.segment.flow for slot in env.done if slot.segment.release == "flush"}
    clean = [stream for stream in streams if stream.flow not in broken]
    env.dut._log.info(f"counters {env.reassembly.counters}, {len(clean)} of {len(streams)} "
                      f"flows without a flush or a gap")
    if not env.reassembly.counters["HELD_SEGMENTS"] or not clean:
        raise AssertionError(f"the run held too little: {env.reassembly.counters}")
    session.compare_in_order(*clean)
