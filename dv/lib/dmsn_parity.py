# ============================================================================
# dmsn_parity.py : parity log, counters and cache tag flips
# ============================================================================

import cocotb

from dmsn_env import (CAUSE_PARITY_CORRECTED, CAUSE_PARITY_HARD, INT_STATUS, LOG_OVERFLOW,
                      LOG_VALID, PARITY_LOG, cache_location, finish)

CAUSE_CORRECTED = CAUSE_PARITY_CORRECTED
CAUSE_HARD = CAUSE_PARITY_HARD

KINDS = ("ON_USE", "BY_SCRUB", "HARD", "ON_SET")
ARRAYS = ("FILTER", "SHADOW", "CACHE_TAG", "CACHE_DATA")

PARITY_COUNTERS = ("PROBE_PARITY", "FILTER_REPAIRS", "FILTER_HARD", "CACHE_TAG_PARITY",
                   "CACHE_DATA_PARITY", "FILTER_SCRUBS", "CACHE_SCRUBS")


# ============================================================================
# Counters and log
# ============================================================================

async def parity_counts(env, names=PARITY_COUNTERS):
    return await env.counters(names)


def differences(before, after):
    return {name: after[name] - before[name] for name in after}


def parse_log(value):
    return {"valid": bool(value & LOG_VALID), "overflow": bool(value & LOG_OVERFLOW),
            "kind": KINDS[(value >> 16) & 3], "array": ARRAYS[(value >> 18) & 3],
            "location": value & 0xFFFF, "value": value}


async def read_log(env):
    return parse_log(await env.read(PARITY_LOG))


async def clear_log(env):
    await env.write(PARITY_LOG, LOG_VALID)
    await env.write(INT_STATUS, CAUSE_CORRECTED | CAUSE_HARD)


def log_text(log):
    return (f"valid={int(log['valid'])} overflow={int(log['overflow'])} {log['array']} "
            f"{log['kind']} location=0x{log['location']:04x}")


def expect_log(log, array, kind, location, what):
    """Differences between a PARITY_LOG reading and the event expected."""
    want = (True, array, kind, location)
    seen = (log["valid"], log["array"], log["kind"], log["location"])
    if seen != want:
        return [f"{what}: PARITY_LOG {log_text(log)}, expected {array} {kind} "
                f"location=0x{location:04x}"]
    return []


# ============================================================================
# Lookups
# ============================================================================

def text_of(signature):
    return b"." + signature.data + b"."


def fills_after(log, cycle):
    return [issued for issued, _ in log if issued >= cycle]


async def lookup(env, signature):
    """One packet with the signature, with the fills of its record watched."""
    log = []
    watcher = cocotb.start_soon(env.watch_record(signature.record, log))
    sent = env.cycle
    env.send(env.traffic.beats(text_of(signature)))
    await finish(env, counters=False)
    watcher.cancel()
    return fills_after(log, sent), env.done[-1]


async def tag_flip_lookups(env, bd, line, field, bit, target, impostor=None, what=""):
    """Flip one tag entry of a cached line, then look up the impostor, if any, and the target.

    The impostor must be read and reported, and the target fetched again,
    with one tag failure counted and logged on use. Returns the problems, the
    fills of the impostor and of the target, the counter steps and the log.
    """
    await clear_log(env)
    before = await parity_counts(env)
    bd.flip_cache_tag(*line, field, bit)
    problems = []

    # A false hit would compare the impostor's candidate with the target's record
    impostor_fills = []
    if impostor is not None:
        impostor_fills, slot = await lookup(env, impostor)
        if slot.report["count"] != 1 or not impostor_fills:
            problems.append(f"{what}: impostor record {impostor.record} reported "
                            f"{slot.report['count']} matches with {len(impostor_fills)} fills")

    fills, slot = await lookup(env, target)
    steps = differences(before, await parity_counts(env))
    log = await read_log(env)
    status = await env.read(INT_STATUS)
    if slot.report["count"] != 1 or not fills:
        problems.append(f"{what}: target reported {slot.report['count']} matches with "
                        f"{len(fills)} fills, a refetch expected")
    if steps["CACHE_TAG_PARITY"] != 1 or steps["CACHE_DATA_PARITY"]:
        problems.append(f"{what}: CACHE_TAG_PARITY {steps['CACHE_TAG_PARITY']}, "
                        f"CACHE_DATA_PARITY {steps['CACHE_DATA_PARITY']}, expected 1 and 0")
    problems += expect_log(log, "CACHE_TAG", "ON_USE", cache_location(*line), what)
    if status & (CAUSE_CORRECTED | CAUSE_HARD) != CAUSE_CORRECTED:
        problems.append(f"{what}: INT_STATUS 0x{status:x}")
    return problems, impostor_fills, fills, steps, log
