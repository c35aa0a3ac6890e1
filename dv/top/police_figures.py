# ============================================================================
# police_figures.py : candidate policing figures on the line-rate workload
# ============================================================================

import random
import time

import cocotb
from cocotb.triggers import ClockCycles

import rate_match
from dmsn_env import build_of, finish, start
from dmsn_model import GROUPS, Model
from dmsn_tables import Signature
from figures import (LATENCY_DRAM, LATENCY_HIT, LINE_RATE_CYCLES, LINE_RATE_TARGET,
                     REFUSAL_CAUSES, record_indices, refusal_text, standard_workload,
                     watch_refusals)

ALL_GROUPS = (1 << GROUPS) - 1

# Line-rate signatures sit in the highest group, which every line-rate mask
# holds, so a packet's charged group is the lowest bit of its mask and its
# report lists the same matches as with the plain mask.
LISTED_GROUP = 15
LINE_FLOWS = 64

# Suffix replay
REPLAY_GROUP = 0
REPLAY_FLOWS = range(64, 72)
REPLAY_SHARE = 0.25
REPLAY_RATE = 0x0400
REPLAY_BURST = 4
REPLAY_CLASS = 4
REPLAY_IDS = 16

# Line rate under policing, rates in candidates per 256 bytes
DENSITY_FACTOR = 4
LINE_BURST = 16

# All-hit latency, with every group charged at rates that flag nothing
LATENCY_RATE = 0xFFFF
LATENCY_BURST = 255


# ============================================================================
# Figure lines
# ============================================================================

def figure(name, build, value, target, seeds=None):
    span = f" first_seed={seeds[0]} last_seed={seeds[-1]}" if seeds else ""
    print(f"POLICE_FIGURE name={name}_{build.name} value={value} target={target}{span}")


def share(part, whole):
    return f"{100 * part / max(1, whole):.2f}%"


# ============================================================================
# Workloads
# ============================================================================

def line_mask(group):
    return (1 << group) | (1 << LISTED_GROUP)


def line_signatures(build, rng):
    signatures = record_indices(standard_workload(build, rng))
    for signature in signatures:
        signature.group = LISTED_GROUP
    return signatures


def replay_signatures(rng, first, count):
    """One class key of zeros behind a prefix that no replay byte matches.

    Every copy is its own record and signature ID with the same literal, so
    the copies agree in bucket and fingerprint.
    """
    prefix = bytes(rng.randint(1, 255) for _ in range(6))
    return [Signature(first + index, prefix + bytes(6), class_index=REPLAY_CLASS,
                      group=REPLAY_GROUP, record=first + index)
            for index in range(count)]


class Workload:
    """Queued packets of one figure, with the bytes and hits of each group."""

    def __init__(self, env):
        self.env = env
        self.packets = []
        self.replay_bytes = 0
        self.line_bytes = 0

    def add(self, beats, group, replay=False):
        self.packets.append((group, beats))
        length = sum(bin(beat.keep).count("1") for beat in beats)
        if replay:
            self.replay_bytes += length
        else:
            self.line_bytes += length

    @property
    def volume(self):
        return self.replay_bytes + self.line_bytes

    def send(self):
        for _, beats in self.packets:
            self.env.send(beats)

    def density(self):
        """Hits per 256 payload bytes of each group, from a model with policing off.

        The model runs on the queued packets in order, so carried bytes are
        those that the scanner sees.
        """
        model = Model(self.env.build, self.env.table)
        hits = [0] * GROUPS
        volume = [0] * GROUPS
        for group, beats in self.packets:
            expected = model.accept(beats)
            hits[group] += expected.hits
            volume[group] += len(expected.payload)
        densities = [256 * count / size if size else None for count, size in zip(hits, volume)]
        return densities, sum(hits), sum(volume)


def queue_line_rate(env, rng, cycles, groups):
    """Line-rate packets, the packet of index n charged to groups[n % len(groups)]."""
    workload = Workload(env)
    while workload.volume < cycles * env.build.beat_bytes * 1.3:
        group = groups[len(workload.packets) % len(groups)]
        payload = rng.randbytes(rng.randint(64, 9216))
        beats = env.traffic.segment(rng.randrange(LINE_FLOWS), payload, groups=line_mask(group))
        workload.add(beats, group)
    return workload


def queue_mixed(env, rng, cycles):
    """Line-rate packets in every group but the replay group, and zero payload in it.

    Both kinds take their lengths from 64 to 9,216 bytes. A replay packet goes
    next when replay would stay within its share of the bytes up to the
    middle of that packet, so that every stretch of the queue holds about
    that share.
    """
    workload = Workload(env)
    others = [group for group in range(GROUPS) if group != REPLAY_GROUP]
    lines = 0
    while workload.volume < cycles * env.build.beat_bytes * 1.3:
        length = rng.randint(64, 9216)
        if workload.replay_bytes + length / 2 <= REPLAY_SHARE * (workload.volume + length):
            beats = env.traffic.segment(rng.choice(REPLAY_FLOWS), bytes(length),
                                        groups=1 << REPLAY_GROUP)
            workload.add(beats, REPLAY_GROUP, replay=True)
        else:
            group = others[lines % len(others)]
            lines += 1
            beats = env.traffic.segment(rng.randrange(LINE_FLOWS), rng.randbytes(length),
                                        groups=line_mask(group))
            workload.add(beats, group)
    return workload


# ============================================================================
# Measurement
# ============================================================================

def refusal_monitor(env):
    """Refused cycles by cause, or None when the ingress probes are not found."""
    ingress = env.dut.u_top.u_ingress
    try:
        for name in ("gap_q", "rate_ready", "credits_q", "lines_ready", "free_lines_q",
                     "free_tags_q", "release_ingress_settle_valid"):
            getattr(ingress, name)
        env.dut.u_top.u_release.u_egress.u_out.push_ready
    except AttributeError as error:
        env.dut._log.warning(f"no refusal breakdown: {error}")
        return None, None
    counts = dict.fromkeys(REFUSAL_CAUSES, 0) | {"settled_beats": 0}
    return cocotb.start_soon(watch_refusals(env, counts)), counts


async def saturated(env, cycles):
    """Beats accepted of the beats offered over a window, with the refusal causes."""
    dut = env.dut
    monitor, refusals = refusal_monitor(env)
    valid, accepted = env.valid_cycles, env.accepted_cycles
    await ClockCycles(dut.clk, cycles)
    if monitor is not None:
        monitor.cancel()
    valid = env.valid_cycles - valid
    accepted = env.accepted_cycles - accepted
    text = refusal_text(refusals, valid) if refusals else "causes=unknown"
    return valid, accepted, text


async def settle(env, failures):
    """Drop what is still queued, drain, and check every report and counter.

    A failed check is kept in failures, so that the figures are still logged.
    """
    env.queue.clear()
    await env.drain()
    mismatches = len(env.errors)
    try:
        await finish(env)
    except AssertionError as error:
        failures.append(str(error))
    values = await env.counters(("CANDIDATES", "POLICED_PACKETS",
                                 *(f"DROPPED_{group}" for group in range(GROUPS))))
    done = env.done
    loose = sum(slot.expected.loose for slot in done)
    if loose:
        failures.append(f"{loose} packets loose, so the model cannot predict their hits")
    model = {
        "CANDIDATES": sum(slot.expected.candidates for slot in done),
        "POLICED_PACKETS": sum(slot.expected.policed for slot in done),
    }
    for group in range(GROUPS):
        model[f"DROPPED_{group}"] = sum(slot.expected.dropped for slot in done
                                        if slot.expected.police.group == group)
    for name, want in model.items():
        if values[name] != want:
            failures.append(f"counter {name} {values[name]}, model {want}")
    flagged = sum(slot.report["policed"] for slot in done)
    return values, model, flagged, mismatches


def check(failures):
    if failures:
        raise AssertionError(f"{len(failures)} failures, first: {failures[0]}")


# ============================================================================
# Suffix replay under policing
# ============================================================================

async def replay(dut, copies=1):
    """Replay of one loaded class key as a quarter of the bytes, its group policed.

    With copies above 1 the replayed literal is loaded under that many
    signature IDs, and only the accepted share is logged.
    """
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 61)
    cycles = LINE_RATE_CYCLES
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=LATENCY_DRAM,
                      watchdog_cycles=cycles + 400000)
    build = env.build
    signatures = line_signatures(build, rng)
    replayed = replay_signatures(rng, len(signatures), copies)
    for signature in signatures + replayed:
        env.table.add(signature)
    await env.backdoor()
    await env.set_police(enable=1 << REPLAY_GROUP, rates={REPLAY_GROUP: REPLAY_RATE},
                         bursts={REPLAY_GROUP: REPLAY_BURST})
    dut._log.info(f"loaded {len(signatures)} signatures and {copies} replayed in "
                  f"{time.time() - wall:.0f} s")

    env.saturate = True
    workload = queue_mixed(env, rng, cycles)
    workload.send()
    first = env.packets_sent
    valid, accepted, refused = await saturated(env, cycles)
    measured = env.packets_sent - first
    failures = []
    if valid < cycles - 10:
        failures.append(f"source valid in only {valid} of {cycles} cycles")
    values, model, flagged, mismatches = await settle(env, failures)

    done = env.done
    replays = [slot for slot in done if slot.expected.police.group == REPLAY_GROUP]
    lines = [slot for slot in done if slot.expected.police.group != REPLAY_GROUP]
    replay_bytes = sum(len(slot.expected.payload) for slot in replays)
    line_bytes = sum(len(slot.expected.payload) for slot in lines)
    hits = sum(slot.expected.hits for slot in replays)
    kept = sum(slot.expected.kept for slot in replays)
    dropped = model[f"DROPPED_{REPLAY_GROUP}"]
    name = "replay" if copies == 1 else f"replay_{copies}_ids"
    print(f"POLICE_REPLAY build={build.name} ids={copies} rate=0x{REPLAY_RATE:04x} "
          f"burst={REPLAY_BURST} accepted={share(accepted, valid)} cycles={cycles} "
          f"valid={valid} packets={measured} replay_packets={len(replays)} "
          f"line_packets={len(lines)} "
          f"replay_bytes={share(replay_bytes, replay_bytes + line_bytes)} "
          f"replay_hits={hits} replay_kept={kept} replay_dropped={dropped} flagged={flagged} "
          f"candidates={values['CANDIDATES']} wall={time.time() - wall:.0f}s")
    print(f"POLICE_REPLAY_REFUSED build={build.name} ids={copies} "
          f"port_refused={valid - accepted} {refused}")
    if copies == 1:
        figure(f"police_{name}_accepted", build, share(accepted, valid),
               f">={100 * LINE_RATE_TARGET:.0f}%")
        figure(f"police_{name}_report_mismatches", build, mismatches, "0")
        figure(f"police_{name}_policed_packets", build, values["POLICED_PACKETS"],
               model["POLICED_PACKETS"])
        figure(f"police_{name}_dropped_{REPLAY_GROUP}", build,
               values[f"DROPPED_{REPLAY_GROUP}"], dropped)
        if accepted / max(1, valid) < LINE_RATE_TARGET:
            failures.append(f"{share(accepted, valid)} of beats accepted, below "
                            f"{100 * LINE_RATE_TARGET:.0f}%")
    else:
        figure(f"police_{name}_accepted", build, share(accepted, valid), "none")
    if not replays or not dropped:
        failures.append(f"{len(replays)} replay packets and {dropped} dropped hits, so the "
                        f"replay was not policed")
    check(failures)


# ============================================================================
# Line rate with every group policed
# ============================================================================

async def line_rate(dut):
    """Line-rate workload over every group, each at a multiple of its own density."""
    wall = time.time()
    rng = random.Random(cocotb.RANDOM_SEED + 62)
    cycles = LINE_RATE_CYCLES
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=LATENCY_DRAM,
                      watchdog_cycles=cycles + 400000)
    build = env.build
    for signature in line_signatures(build, rng):
        env.table.add(signature)
    await env.backdoor()

    workload = queue_line_rate(env, rng, cycles, range(GROUPS))
    densities, hits, volume = workload.density()
    mean = 256 * hits / volume
    rates = [min(0xFFFF, round(DENSITY_FACTOR * 256 * (mean if density is None else density)))
             for density in densities]
    await env.set_police(enable=ALL_GROUPS, rates=rates, bursts=[LINE_BURST] * GROUPS)
    dut._log.info(f"hits per 256 bytes {mean:.2f}, by group "
                  f"{' '.join('-' if d is None else f'{d:.2f}' for d in densities)}, "
                  f"rates {' '.join(f'0x{rate:04x}' for rate in rates)}, "
                  f"{time.time() - wall:.0f} s")

    env.saturate = True
    workload.send()
    first = env.packets_sent
    valid, accepted, refused = await saturated(env, cycles)
    measured = env.packets_sent - first
    failures = []
    if valid < cycles - 10:
        failures.append(f"source valid in only {valid} of {cycles} cycles")
    values, model, flagged, mismatches = await settle(env, failures)

    predicted = model["POLICED_PACKETS"]
    dropped = sum(model[f"DROPPED_{group}"] for group in range(GROUPS))
    print(f"POLICE_LINE_RATE build={build.name} factor={DENSITY_FACTOR} burst={LINE_BURST} "
          f"density={mean:.2f} accepted={share(accepted, valid)} cycles={cycles} "
          f"valid={valid} packets={measured} flagged={flagged} model_flagged={predicted} "
          f"model_dropped={dropped} candidates={values['CANDIDATES']} "
          f"wall={time.time() - wall:.0f}s")
    print(f"POLICE_LINE_RATE_REFUSED build={build.name} port_refused={valid - accepted} "
          f"{refused}")
    figure("police_line_rate_accepted", build, share(accepted, valid),
           f">={100 * LINE_RATE_TARGET:.0f}%")
    figure("police_line_rate_flagged", build, flagged, "0")
    if predicted:
        failures.append(f"the model flags {predicted} packets at {DENSITY_FACTOR} times the "
                        f"density with burst {LINE_BURST}")
    if flagged:
        failures.append(f"{flagged} reports flagged")
    if accepted / max(1, valid) < LINE_RATE_TARGET:
        failures.append(f"{share(accepted, valid)} of beats accepted, below "
                        f"{100 * LINE_RATE_TARGET:.0f}%")
    check(failures)


# ============================================================================
# All-hit latency with policing on
# ============================================================================

async def latency(dut, forms=tuple(rate_match.SWEEP_FORMS), seeds=rate_match.SWEEP_SEEDS):
    build = build_of(dut)
    police = (ALL_GROUPS, [LATENCY_RATE] * GROUPS, [LATENCY_BURST] * GROUPS)
    summary = {}
    try:
        await rate_match.latency_sweep(dut, forms=forms, seeds=seeds, police=police,
                                       summary=summary)
    finally:
        for form, (worst, seed, flagged) in summary.items():
            figure(f"police_latency_{form}", build, worst, f"<={LATENCY_HIT}", seeds)
            figure(f"police_latency_{form}_flagged", build, flagged, "0", seeds)
