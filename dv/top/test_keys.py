# ============================================================================
# test_keys.py : key bank writes, refusals and rehashing, small build
# ============================================================================

import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.axi.axil_channels import AxiLiteAWTransaction, AxiLiteWTransaction

from dmsn_env import (KEY_BASE, KEY_STATUS, RING_CONSUMER, RING_ID, STATUS, Env, finish,
                      start, watchdog)
from dmsn_tables import (FAMILY_A, FAMILY_B, KEY_FIELD, KEY_WORDS, SMALL, Signature,
                         insert_descriptor, keyed_filter_indices, random_key,
                         rebuild_descriptor, rebuild_images, swap_descriptor)
from keyed import (BANK_NAMES, CLEAR_CYCLES, keyed_line_rate, load_key, noisy_key, rotate,
                   read_between, watch_ring_reads)
from test_command import random_signatures

FILLER = b" .,;:-"

# Cycles beyond the clear from the read that saw the ring empty to a key write
# that must be accepted, for register round trips and a few stages
FREE_SLACK = 24


# ============================================================================
# Helpers
# ============================================================================

def spread(rng, count, classes, first_id=1, longest=24):
    """Random signatures placed round-robin over the listed classes."""
    signatures = []
    for index in range(count):
        class_index = classes[index % len(classes)]
        size = SMALL.class_lengths[class_index]
        length = rng.randint(size, max(size, longest))
        data = bytes(rng.choice(b"abcdefghijklmnopqrstuvwxyz0123456789/_") for _ in range(length))
        signatures.append(Signature(first_id + index, data, nocase=rng.random() < 0.5,
                                    class_index=class_index))
    return signatures


def send_each(env, rng, signatures, flows=16):
    """One packet per signature with the signature between filler."""
    for signature in signatures:
        head = bytes(rng.choice(FILLER) for _ in range(rng.randint(0, 40)))
        tail = bytes(rng.choice(FILLER) for _ in range(rng.randint(0, 40)))
        env.send_segment(rng.randrange(flows), head + signature.data + tail)


async def scan_and_expect(env, rng, signatures, what):
    """Send every signature, check the reports, and require each one reported."""
    first = len(env.done)
    send_each(env, rng, signatures)
    await finish(env)
    found = {sig for slot in env.done[first:] for sig, _, _ in slot.report["entries"]}
    missing = sorted(s.sig_id for s in signatures if s.sig_id not in found)
    if missing:
        raise AssertionError(f"{what}: signatures {missing} not reported")


def stale_misses(build, keys, old, new):
    """Keys that a filter built under the old key would not pass under the new one."""
    segments = [0] * 8
    for key in keys:
        for j, index in enumerate(keyed_filter_indices(build, key, old)):
            segments[j] |= 1 << index
    return [key for key in keys
            if not all((segments[j] >> index) & 1
                       for j, index in enumerate(keyed_filter_indices(build, key, new)))]


async def keyed_env(dut, seed, **options):
    rng = random.Random(cocotb.RANDOM_SEED + seed)
    options.setdefault("latency", (60, 200))
    env = await start(dut, input_pause=0.1, output_pause=0.1, **options)
    return env, rng


def status_text(status):
    return (f"in use {status['in_use']}, family {status['family']}, "
            f"holds {[int(h) for h in status['holds']]}")


# ============================================================================
# Refusal while in use
# ============================================================================

@cocotb.test()
async def write_to_bank_in_use(dut):
    env, rng = await keyed_env(dut, 1)
    await load_key(env, FAMILY_A, random_key(rng))
    await env.check_key_status("after reset")
    signatures = random_signatures(40, rng, lengths=(2, 24))
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    await env.check_key_status("with bank A loaded")
    status = await env.key_status()
    if status["in_use"] != [True, False]:
        raise AssertionError(f"KEY_STATUS after the load: {status_text(status)}")

    # Whole key refused, one word at a time
    answers = await env.write_key(FAMILY_A, random_key(rng))
    accepted = [index for index, ok in enumerate(answers) if ok]
    if accepted:
        env.fail(f"bank A in use accepted key words {accepted}")
    await env.check_key_status("after the refused write")

    # Bank B stays free and writable meanwhile
    await load_key(env, FAMILY_B, random_key(rng))
    await env.check_key_status("after writing bank B")

    # Old key still in force for probes and for a later ADD
    await scan_and_expect(env, rng, signatures, "after the refused write")
    late = spread(rng, 6, (3, 5, 7), first_id=100)
    await env.add_through_ring(late, generation=2)
    env.generations = (2,)
    await scan_and_expect(env, rng, signatures + late, "after an ADD behind the refusal")
    env.compare_tables()
    await env.check_key_status("at the end")


# ============================================================================
# Writes after reset and during the sweep
# ============================================================================

@cocotb.test()
async def key_a_after_reset(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 2)
    env = Env(dut, seed=cocotb.RANDOM_SEED, input_pause=0.1, output_pause=0.1,
              latency=(60, 200))
    cocotb.start_soon(watchdog(dut, 400000))
    await env.reset()
    await load_key(env, FAMILY_A, random_key(rng))
    await env.configure()
    await env.check_key_status("after keying bank A")

    signatures = random_signatures(48, rng, lengths=(2, 30))
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    await scan_and_expect(env, rng, signatures, "bank A keyed after reset")
    env.compare_tables()
    await env.check_key_status("after the load")


@cocotb.test()
async def key_during_init(dut):
    rng = random.Random(cocotb.RANDOM_SEED + 3)
    env = Env(dut, seed=cocotb.RANDOM_SEED, input_pause=0.1, output_pause=0.1,
              latency=(60, 200))
    cocotb.start_soon(watchdog(dut, 400000))
    await env.reset(wait_init=False)

    # Reset ends inside three edges after rst_n rises
    await ClockCycles(dut.clk, 4)
    if await env.read(STATUS) & 1:
        raise AssertionError("INIT_DONE already set after reset")
    await load_key(env, FAMILY_A, noisy_key(rng))
    await load_key(env, FAMILY_B, noisy_key(rng))
    if await env.read(STATUS) & 1:
        raise AssertionError("the sweep ended before both banks were written, so no write "
                             "met it")
    sweep = await env.wait_init()
    dut._log.info(f"both banks written during the sweep, INIT_DONE {sweep} cycles later")
    await env.configure()
    await env.check_key_status("after the sweep")

    # Bank A through ADDs, then two classes rotated into bank B
    signatures = spread(rng, 40, range(8))
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    await scan_and_expect(env, rng, signatures, "bank A written during the sweep")
    await rotate(env, (2, 6), FAMILY_B)
    await scan_and_expect(env, rng, signatures, "bank B written during the sweep")
    env.compare_tables()


# ============================================================================
# Bank freed by the last clear of a rotation
# ============================================================================

async def write_while_freed(env, bank, words, producer, limit=20000):
    """Write a bank word by word while the ring finishes, logging every attempt."""
    attempts = []
    index = 0
    start_cycle = env.cycle
    while index < KEY_WORDS:
        if env.cycle - start_cycle > limit:
            raise AssertionError(f"bank {BANK_NAMES[bank]} still refused {limit} cycles "
                                 f"into the rotation, {index} words written")
        consumer = await env.read(RING_CONSUMER)
        consumer_cycle = env.cycle
        before = await env.key_status()
        issued = env.cycle
        accepted = (await env.write_key(bank, [words[index]], first=index))[0]
        answered = env.cycle
        after = await env.key_status()
        attempts.append({"done": consumer == producer, "consumer_cycle": consumer_cycle,
                         "before": before["in_use"][bank], "accepted": accepted,
                         "issued": issued, "answered": answered,
                         "after": after["in_use"][bank]})
        index += accepted
    return attempts


def check_freed(env, attempts, bank):
    name = BANK_NAMES[bank]
    busy = [a for a in attempts if not a["done"]]
    done = [a for a in attempts if a["done"]]
    if not busy or not done:
        raise AssertionError(f"{len(busy)} writes before and {len(done)} after the last "
                             f"SWAP completed, so the case did not meet the window")
    first = next(a for a in attempts if a["accepted"])
    last_busy = busy[-1]["consumer_cycle"]
    first_done = done[0]["consumer_cycle"]
    for number, attempt in enumerate(attempts):
        where = f"attempt {number} at cycle {attempt['issued']}"
        if not attempt["done"] and attempt["accepted"]:
            env.fail(f"{where}: bank {name} write accepted before the last SWAP completed")
        if not attempt["before"] and not attempt["accepted"]:
            env.fail(f"{where}: write refused with KEY_STATUS showing bank {name} free")
        if attempt["accepted"] and attempt["after"]:
            env.fail(f"{where}: KEY_STATUS shows bank {name} in use after an accepted write")
        if attempt["issued"] > first["issued"] and not attempt["accepted"]:
            env.fail(f"{where}: refused after an earlier write was accepted")
        if (not attempt["accepted"] and attempt["done"]
                and attempt["issued"] > first_done + CLEAR_CYCLES + FREE_SLACK):
            env.fail(f"{where}: refused {attempt['issued'] - first_done} cycles after the "
                     f"last SWAP was seen complete")
    if first["answered"] < last_busy + CLEAR_CYCLES - 4:
        env.fail(f"bank {name} accepted a write {first['answered'] - last_busy} cycles after "
                 f"the last SWAP, before its filter's clear could end")
    env.dut._log.info(f"bank {name}: {len(busy)} writes refused during the rotation, first "
                      f"acceptance {first['answered'] - first_done} cycles after the ring was "
                      f"seen empty ({first['answered'] - last_busy} after it was last seen "
                      f"busy)")
    env.check()


@cocotb.test()
async def bank_free_after_clear(dut):
    env, rng = await keyed_env(dut, 4)
    env.dram.latency_by_id[RING_ID] = 40
    await load_key(env, FAMILY_A, random_key(rng))
    signatures = spread(rng, 48, range(8))
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    await load_key(env, FAMILY_B, random_key(rng))

    # Rotation into B while bank A is written again and again
    images = []
    for class_index in range(env.build.classes):
        images += rebuild_images(env.table, class_index, FAMILY_B)
    retired = env.table.spare
    await env.post(images, wait=False)
    new_a = random_key(rng)
    attempts = await write_while_freed(env, FAMILY_A, new_a, env.ring_producer)
    await env.wait_ring()
    check_freed(env, attempts, FAMILY_A)
    await env.check_key_status("after the rotation into B", settle=[retired])
    await scan_and_expect(env, rng, signatures, "every class in family B")

    # The rewritten bank A serves a rotation back
    await rotate(env, range(env.build.classes), FAMILY_A)
    await env.check_key_status("after the rotation back", settle=[env.table.spare])
    await scan_and_expect(env, rng, signatures, "back in family A under the new key")
    await ClockCycles(dut.clk, 2 * CLEAR_CYCLES)
    env.compare_tables()
    status = await env.key_status()
    if status["in_use"] != [True, False]:
        raise AssertionError(f"KEY_STATUS after the rotation back: {status_text(status)}")


# ============================================================================
# Key write with INSERTs in the prefetch buffer
# ============================================================================

@dataclasses.dataclass
class HeldRebuild:
    rebuilt_class: int
    signatures: list
    keys: list
    inserts: list
    swap_index: int
    reads: list
    monitor: object


async def hold_rebuild(env, rng):
    """Load every class, then leave a class 5 rebuild into B in the prefetch buffer."""
    dut = env.dut
    side_class, rebuilt_class = 6, 5
    others = spread(rng, 24, (1, 2, 3, 4, 7), first_id=1)
    side = spread(rng, 2, (side_class,), first_id=50)
    rebuilt = spread(rng, 5, (rebuilt_class,), first_id=60)
    await env.add_through_ring(others + side + rebuilt, generation=1)
    env.generations = (1,)
    await scan_and_expect(env, rng, rebuilt, "before the rebuild")

    # A packet left in progress holds the SWAP of the side class, so the
    # REBUILD behind it, its INSERTs and its SWAP wait in the prefetch buffer
    reads = []
    monitor = cocotb.start_soon(watch_ring_reads(env, reads))
    env.send_segment(3, b"-" * 300 + rebuilt[0].data + b"-" * 300)
    while env.current is None or env.beat_index < 4:
        await ClockCycles(dut.clk, 1)
    env.input_pause = 1.0

    side_images = rebuild_images(env.table, side_class, FAMILY_A)
    keys = env.table.live_keys(rebuilt_class)
    rebuilt_images = ([rebuild_descriptor(rebuilt_class, FAMILY_B)]
                      + [insert_descriptor(rebuilt_class, key) for key in keys]
                      + [swap_descriptor(rebuilt_class)])
    base = env.ring_producer
    swap_index = (base + len(side_images) - 1) & 0xFFFF
    inserts = [env.ring_address(base + len(side_images) + 1 + n) for n in range(len(keys))]
    await env.post(side_images + rebuilt_images, wait=False)

    start_cycle = env.cycle
    while await env.read(RING_CONSUMER) != swap_index:
        if env.cycle - start_cycle > 4000:
            raise AssertionError("the side class's SWAP was never reached")
    while not all(read_between(reads, address, 0) for address in inserts):
        if env.cycle - start_cycle > 4000:
            raise AssertionError("the INSERTs were not fetched while the SWAP ahead of them "
                                 "waited, so the case does not reach the prefetch buffer")
        await ClockCycles(dut.clk, 8)
    await ClockCycles(dut.clk, 2 * env.dram.latency_by_id[RING_ID])
    return HeldRebuild(rebuilt_class, rebuilt + side + others, keys, inserts, swap_index,
                       reads, monitor)


async def finish_held_rebuild(env, held, last_issue):
    """Let the rebuild run, and require every INSERT fetched again after last_issue."""
    env.table.rebuild(held.rebuilt_class, FAMILY_B)
    for key in held.keys:
        env.table.insert(held.rebuilt_class, key)
    env.table.swap()

    env.input_pause = 0.1
    await env.wait_ring()
    held.monitor.cancel()
    refetched = [n for n, address in enumerate(held.inserts)
                 if not read_between(held.reads, address, last_issue)]
    env.dut._log.info(f"INSERTs fetched again after cycle {last_issue}: "
                      f"{len(held.inserts) - len(refetched)} of {len(held.inserts)}")
    if refetched:
        env.fail(f"INSERTs {refetched} not fetched again after the key write")


@cocotb.test()
async def prefetched_rehash(dut):
    env, rng = await keyed_env(dut, 5)
    env.dram.latency_by_id[RING_ID] = 24
    await load_key(env, FAMILY_A, random_key(rng))
    await load_key(env, FAMILY_B, random_key(rng))
    held = await hold_rebuild(env, rng)

    # New bank B key with every INSERT prefetched and the REBUILD not yet run
    new_b = random_key(rng)
    for stale in env.table.keys:
        if not stale_misses(env.build, held.keys, stale, new_b):
            raise AssertionError("an older key sets every bit the new one probes, so a "
                                 "missing flush would go unseen")
    answers = await env.write_key(FAMILY_B, new_b[:-1])
    last_issue = env.cycle
    answers += await env.write_key(FAMILY_B, new_b[-1:], first=KEY_WORDS - 1)
    if not all(answers):
        raise AssertionError(f"bank B refused words "
                             f"{[i for i, ok in enumerate(answers) if not ok]} with no "
                             f"family B filter holding bits")
    if await env.read(RING_CONSUMER) != held.swap_index:
        raise AssertionError("the SWAP ahead of the REBUILD completed during the key write")
    await finish_held_rebuild(env, held, last_issue)

    # Without the flush the INSERTs keep indexes hashed with the old bank B key,
    # so the new filter lacks the keys' bits under the new key and their matches are lost.
    await scan_and_expect(env, rng, held.signatures, "after the rehashed rebuild")
    await ClockCycles(dut.clk, 2 * CLEAR_CYCLES)
    env.compare_tables()
    await env.check_key_status("after the rebuild into B")


# ============================================================================
# Key write with every strobe low
# ============================================================================

async def write_without_strobes(env, bank, index, word):
    """One key word write with every write strobe low, returning BRESP."""
    channels = env.axil.write_if
    await channels.aw_channel.send(AxiLiteAWTransaction(awaddr=KEY_BASE[bank] + 4 * index))
    await channels.w_channel.send(AxiLiteWTransaction(wdata=word, wstrb=0))
    return int((await channels.b_channel.recv()).bresp)


@cocotb.test()
async def key_write_no_strobe(dut):
    env, rng = await keyed_env(dut, 7)
    env.dram.latency_by_id[RING_ID] = 24
    await load_key(env, FAMILY_A, random_key(rng))
    await load_key(env, FAMILY_B, random_key(rng))
    held = await hold_rebuild(env, rng)

    # Word data that would move a rebuilt key's bits if it were written
    index = rng.randrange(2 * SMALL.class_lengths[held.rebuilt_class])
    kept = list(env.table.keys[FAMILY_B])
    written = list(kept)
    while ((written[index] ^ kept[index]) & KEY_FIELD) == 0:
        written[index] = rng.getrandbits(32)
    if not stale_misses(env.build, held.keys, kept, written):
        raise AssertionError(f"key word {index} written whole would set the same bits, so "
                             f"a change of key would go unseen")

    # Free bank B, so the write is accepted, changes nothing and flushes the prefetch
    status = await env.key_status()
    if status["in_use"][FAMILY_B]:
        raise AssertionError(f"bank B in use before the write: {status_text(status)}")
    last_issue = env.cycle
    response = await write_without_strobes(env, FAMILY_B, index, written[index])
    if response != 0:
        env.fail(f"key word {index} written with no strobe answered {response}, not OKAY")
    if await env.read(RING_CONSUMER) != held.swap_index:
        raise AssertionError("the SWAP ahead of the REBUILD completed during the key write")
    await finish_held_rebuild(env, held, last_issue)

    # The host view keeps the old bank B key, so the filter comparison shows
    # which key the refetched INSERTs were hashed with
    await scan_and_expect(env, rng, held.signatures, "after the write with no strobe")
    await ClockCycles(dut.clk, 2 * CLEAR_CYCLES)
    env.compare_tables()
    await env.check_key_status("after the rebuild into B")


# ============================================================================
# KEY_STATUS fields and a key write after REBUILD
# ============================================================================

@cocotb.test()
async def key_status_fields(dut):
    env, rng = await keyed_env(dut, 6)
    value = await env.read(KEY_STATUS)
    if value != 0:
        raise AssertionError(f"KEY_STATUS 0x{value:08x} after reset")
    await load_key(env, FAMILY_A, random_key(rng))
    signatures = spread(rng, 12, (0, 3), first_id=1)
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    await env.check_key_status("with classes 0 and 3 loaded")

    # REBUILD alone names family B for the empty spare, so bank B stays writable
    await load_key(env, FAMILY_B, noisy_key(rng))
    spare = env.table.spare
    await env.post([rebuild_descriptor(3, FAMILY_B)])
    env.table.rebuild(3, FAMILY_B)
    await env.check_key_status("after REBUILD into B")
    status = await env.key_status()
    if status["family"][spare] != FAMILY_B or status["holds"][spare] or status["in_use"][1]:
        raise AssertionError(f"spare {spare} after REBUILD: {status_text(status)}")
    await load_key(env, FAMILY_B, noisy_key(rng))

    # INSERTs and SWAP hash with the newest key, bits 31:28 ignored
    images = [insert_descriptor(3, key) for key in env.table.live_keys(3)]
    images.append(swap_descriptor(3))
    for key in env.table.live_keys(3):
        env.table.insert(3, key)
    env.table.swap()
    await env.post(images)
    await env.check_key_status("after the SWAP into B", settle=[env.table.spare])
    status = await env.key_status()
    if status["in_use"] != [True, True]:
        raise AssertionError(f"KEY_STATUS after the SWAP: {status_text(status)}")
    answers = await env.write_key(FAMILY_B, random_key(rng))
    if any(answers):
        env.fail(f"bank B in use accepted words {[i for i, ok in enumerate(answers) if ok]}")
    await scan_and_expect(env, rng, signatures, "class 3 in family B")
    env.compare_tables()


# ============================================================================
# Line rate with random keys
# ============================================================================

@cocotb.test()
async def line_rate_random_keys(dut):
    await keyed_line_rate(dut)
