# ============================================================================
# rate_match.py : all-hit latency under the report rate match
# ============================================================================

import random
import time

from dmsn_env import CTRL, CTRL_SCRUB, build_of, finish, start
from dmsn_tables import Signature
from figures import LATENCY_DRAM, LATENCY_HIT, LATENCY_PACKETS, latency_signatures, latency_traffic
from reassembly_figures import figure, stream_traffic

SWEEP_SEEDS = tuple(range(1, 21))

# Traffic forms of the sweep, each with the reassembly setting it runs under
SWEEP_FORMS = {
    "packets": False,
    "stream":  True,
}

SEED_SIGNATURES = 48

# Traffic bound at each last beat, 2C + R at most the budget. It is one above
# the latency condition of the specification, so the directed cases also
# cover the first term beyond it.
CONDITION_BUDGET = {"large": 12, "small": 13}
PACKETS_IN_FLIGHT = 64

# Matches per candidate in the one-beat report runs, and fillers between the largest
UNIFORM_MATCHES = {"large": 1, "small": 1}
SPACED_MATCHES = {"large": 8, "small": 6}
SPACED_FILLERS = {"large": 12, "small": 5}
UNIFORM_FILLERS = {"large": 12, "small": 5}

# Candidate occurrences per packet in the case-variant traffic
SETTLE_CANDIDATES = {"large": 1, "small": 2}


# ============================================================================
# Helpers
# ============================================================================

def report_beats(build, matches):
    return -(-(16 + 4 * min(matches, 16)) // build.beat_bytes)


def candidate_weight(env, slot):
    """Candidates of a packet, one more for every pair of matches past the first pair."""
    groups = {}
    for match in slot.expected.matches:
        key = (match.end, env.table.signatures[match.record].class_index)
        groups[key] = groups.get(key, 0) + 1
    return slot.expected.candidates + sum(-(-count // 2) - 1 for count in groups.values())


def condition_terms(env, slots):
    """C and R of every packet at its last beat.

    Both count the packet and every earlier packet that raised a candidate
    and whose report had not left when the packet's last beat was accepted.
    """
    weights = [candidate_weight(env, slot) for slot in slots]
    beats = [report_beats(env.build, matches_of(slot)) for slot in slots]
    terms = []
    for index, slot in enumerate(slots):
        window = [earlier for earlier in range(max(0, index - PACKETS_IN_FLIGHT), index)
                  if weights[earlier] and slots[earlier].report_cycle > slot.last_cycle]
        terms.append((weights[index] + sum(weights[earlier] for earlier in window),
                      beats[index] + sum(beats[earlier] for earlier in window)))
    return terms


def matches_of(slot):
    return len(slot.expected.listed(slot.report["generation"]))


def packet_text(slot, latency, terms, number=None):
    number = slot.number if number is None else number
    return (f"packet {number} latency={latency} last_cycle={slot.last_cycle} "
            f"bytes={len(slot.expected.payload)} candidates={slot.expected.candidates} "
            f"matches={matches_of(slot)} C={terms[0]} R={terms[1]}")


async def warm(env, signatures):
    """Read every record once, so that the measured packets hit the cache."""
    for signature in signatures:
        env.send(env.traffic.beats(b"." + signature.data + b"."))
    await finish(env, counters=False)


async def cache_misses(env):
    values = await env.counters(("CACHE_MISSES",))
    return values["CACHE_MISSES"]


def measure(env, first):
    slots = [slot for slot in env.done[first:] if not slot.held]
    latencies = [slot.report_cycle - slot.last_cycle for slot in slots]
    return slots, latencies, condition_terms(env, slots)


def outside(env, terms):
    return [index for index, (queued, beats) in enumerate(terms)
            if 2 * queued + beats > CONDITION_BUDGET[env.build.name]]


# ============================================================================
# Latency sweep
# ============================================================================

def seed_signatures(build, seed):
    """The latency workload's signatures and its traffic generator for one seed.

    Each seed takes its own range of record indices, because the record cache
    may still hold an earlier seed's record at the same index.
    """
    rng = random.Random(seed)
    signatures = latency_signatures(build, rng, SEED_SIGNATURES)
    for signature in signatures:
        signature.record += SEED_SIGNATURES * (seed - 1)
    return signatures, rng


async def swap_signatures(env, old, new):
    """Replace the loaded signatures by backdoor, with the input quiet."""
    for signature in old:
        env.table.unlink(signature)
    for signature in new:
        env.table.add(signature)
    env.table.refilter()
    await env.backdoor()


async def sweep_form(env, seed, form, signatures, workload, police=False):
    wall = time.time()
    build = env.build
    rng = random.Random()
    rng.setstate(workload)
    if env.reassembly.enabled != SWEEP_FORMS[form]:
        await env.set_reassembly(SWEEP_FORMS[form])
    before = await cache_misses(env)
    first = len(env.done)
    if form == "stream":
        stream_traffic(env, rng, signatures, LATENCY_PACKETS)
    else:
        latency_traffic(env, rng, signatures, LATENCY_PACKETS)
    await finish(env, counters=False)
    misses = await cache_misses(env) - before

    slots, latencies, terms = measure(env, first)
    worst = max(range(len(slots)), key=lambda index: latencies[index])
    over = [index for index, value in enumerate(latencies) if value > LATENCY_HIT]
    beyond = set(outside(env, terms))
    inside_over = [index for index in over if index not in beyond]
    held = sum(slot.held for slot in env.done[first:])
    flagged = sum(slot.report["policed"] for slot in env.done[first:]) if police else 0
    predicted = sum(slot.expected.policed for slot in env.done[first:]) if police else 0
    print(f"RATE_MATCH_LATENCY_SEED build={build.name} form={form} seed={seed} "
          f"max={latencies[worst]} mean={sum(latencies) / len(latencies):.1f} "
          f"min={min(latencies)} over={len(over)} over_in_condition={len(inside_over)} "
          f"bound={LATENCY_HIT} packets={len(slots)} outside_condition={len(beyond)} "
          f"max_2c_plus_r={max(2 * c + r for c, r in terms)} misses={misses} held={held} "
          f"worst {packet_text(slots[worst], latencies[worst], terms[worst], worst)} "
          f"{f'flagged={flagged} model_flagged={predicted} ' if police else ''}"
          f"wall={time.time() - wall:.0f}s")
    for index in (inside_over + [index for index in over if index in beyond])[:6]:
        where = "outside" if index in beyond else "within"
        env.dut._log.warning(f"{form} seed {seed}, {where} the condition: "
                             f"{packet_text(slots[index], latencies[index], terms[index], index)}")

    failures = []
    if misses:
        failures.append(f"{form} seed {seed}: {misses} cache misses in the all-hit run")
    if held:
        failures.append(f"{form} seed {seed}: {held} in-order segments held")
    if over:
        failures.append(f"{form} seed {seed}: {len(over)} packets above {LATENCY_HIT} cycles "
                        f"({len(inside_over)} within the condition), worst "
                        f"{packet_text(slots[worst], latencies[worst], terms[worst], worst)}")
    if predicted:
        failures.append(f"{form} seed {seed}: the model flags {predicted} packets")
    if flagged:
        failures.append(f"{form} seed {seed}: {flagged} reports flagged")
    return (latencies[worst], worst, len(over), len(inside_over), len(beyond), flagged), failures


async def latency_sweep(dut, forms=tuple(SWEEP_FORMS), seeds=SWEEP_SEEDS, police=None,
                        summary=None):
    """The release 1.1 latency packets of a group of workload seeds, in each form.

    One environment runs every seed of the group, and the signatures are
    swapped between seeds by backdoor. A reset per seed would spend more time
    on the start-up clear than on the traffic. Packets are numbered from 0 in
    each form.

    police gives POLICE_ENABLE and the rates and bursts of the groups, written
    before the first seed, and every report must then be unflagged. summary,
    when given, takes the worst latency, its seed and the flagged reports of
    each form before the failures of the seeds are raised.
    """
    wall = time.time()
    build = build_of(dut)
    env = await start(dut, input_pause=0.0, output_pause=0.0, latency=LATENCY_DRAM,
                      watchdog_cycles=len(seeds) * len(forms) * 40 * LATENCY_PACKETS)
    env.saturate = True
    if police is not None:
        enable, rates, bursts = police
        await env.set_police(enable=enable, rates=rates, bursts=bursts)
    scrubs_before = await env.counters(("FILTER_SCRUBS", "CACHE_SCRUBS"))
    results = {form: {} for form in forms}
    failures = []
    loaded = []
    for seed in seeds:
        signatures, rng = seed_signatures(build, seed)
        await swap_signatures(env, loaded, signatures)
        loaded = signatures
        await warm(env, signatures)
        workload = rng.getstate()
        for form in forms:
            results[form][seed], problems = await sweep_form(env, seed, form, signatures,
                                                             workload, police is not None)
            failures += problems

    # The scrubs are on from reset, so the sweep is also the figure with them on
    scrubs = await env.counters(("FILTER_SCRUBS", "CACHE_SCRUBS"))
    scrubs = {name: scrubs[name] - scrubs_before[name] for name in scrubs}
    if not await env.read(CTRL) & CTRL_SCRUB:
        failures.append("CTRL.SCRUB_ENABLE clear after the sweep")
    for name, count in scrubs.items():
        if not count:
            failures.append(f"{name} did not count during the sweep")

    for form in forms:
        seed = max(results[form], key=lambda s: results[form][s][0])
        worst, packet = results[form][seed][:2]
        over, inside_over, beyond, flagged = (
            sum(result[field] for result in results[form].values()) for field in (2, 3, 4, 5))
        print(f"RATE_MATCH_LATENCY build={build.name} form={form} seeds={len(seeds)} "
              f"first_seed={seeds[0]} last_seed={seeds[-1]} max={worst} worst_seed={seed} "
              f"worst_packet={packet} over={over} over_in_condition={inside_over} "
              f"outside_condition={beyond} bound={LATENCY_HIT} "
              f"filter_scrubs={scrubs['FILTER_SCRUBS']} "
              f"cache_scrubs={scrubs['CACHE_SCRUBS']} "
              f"{f'police=on flagged={flagged} ' if police is not None else ''}"
              f"wall={time.time() - wall:.0f}s")
        if summary is not None:
            summary[form] = (worst, seed, flagged)
        if police is None:
            figure(f"rate_match_latency_{form}_{build.name}",
                   f"{worst} cycles, worst of seeds {seeds[0]} to {seeds[-1]}")
    if failures:
        raise AssertionError(f"{len(failures)} failures, first: {failures[0]}")


# ============================================================================
# Directed cases
# ============================================================================

async def directed_start(dut, signatures):
    env = await start(dut, signatures, input_pause=0.0, output_pause=0.0, latency=LATENCY_DRAM)
    env.saturate = True
    await warm(env, signatures)
    return env


async def back_to_back(env, payloads, reassembly):
    """Send one-packet payloads with no idle cycle between them, and measure each."""
    if env.reassembly.enabled != reassembly:
        await env.set_reassembly(reassembly)
    before = await cache_misses(env)
    first = len(env.done)
    for payload in payloads:
        env.send(env.traffic.beats(payload))
    await finish(env, counters=False)
    misses = await cache_misses(env) - before
    slots, latencies, terms = measure(env, first)
    if misses:
        raise AssertionError(f"{misses} cache misses in an all-hit case")
    return slots, latencies, terms


def case_result(env, case, reassembly, slots, latencies, terms, extra="", condition=True):
    """Print the case line, and return the packets above the bound.

    Traffic outside the latency condition is an error of the case itself.
    """
    worst = max(range(len(slots)), key=lambda index: latencies[index])
    mode = "on" if reassembly else "off"
    print(f"RATE_MATCH_CASE build={env.build.name} case={case} reassembly={mode} "
          f"packets={len(slots)} max={latencies[worst]} "
          f"over={sum(v > LATENCY_HIT for v in latencies)} bound={LATENCY_HIT} "
          f"max_2c_plus_r={max(2 * c + r for c, r in terms)} "
          f"budget={CONDITION_BUDGET[env.build.name]}{extra} "
          f"worst {packet_text(slots[worst], latencies[worst], terms[worst])}")
    beyond = outside(env, terms)
    if condition and beyond:
        first = beyond[0]
        raise AssertionError(f"{case} traffic outside the latency condition: "
                             f"{packet_text(slots[first], latencies[first], terms[first])}")
    return [f"{case} reassembly {mode}: "
            f"{packet_text(slots[index], latencies[index], terms[index])}"
            for index in range(len(slots)) if latencies[index] > LATENCY_HIT]


def check_cases(failures):
    if failures:
        raise AssertionError(f"{len(failures)} packets above {LATENCY_HIT} cycles, first: "
                             f"{failures[0]}")


def one_beat(build, text):
    return (b"." * build.beat_bytes + text)[-build.beat_bytes:]


def largest_burst(build, budget, matches=1):
    """Most single-match candidates whose 2C + R stays within a budget."""
    count = 0
    while 2 * (count + 1) + report_beats(build, matches * (count + 1)) <= budget:
        count += 1
    return count


async def burst_then_short(dut):
    """The largest candidate burst the condition allows, then a one-beat packet."""
    build = build_of(dut)
    budget = CONDITION_BUDGET[build.name]
    # The follower counts the burst too, so the burst leaves room for its report
    def fits(burst, hits):
        return (2 * (burst + hits) + report_beats(build, burst)
                + report_beats(build, hits) <= budget)

    count = largest_burst(build, budget)
    while count and not fits(count, 0):
        count -= 1
    shorter = count
    while shorter and not fits(shorter, 1):
        shorter -= 1
    pair = Signature(1, b"gh", class_index=0, record=1)
    single = Signature(2, b"qrs", class_index=1, record=2)
    env = await directed_start(dut, [pair, single])

    failures = []
    for reassembly in (False, True):
        for name, burst, hits in (("empty", count, 0), ("match", shorter, 1)):
            payloads = [pair.data * burst, one_beat(build, single.data * hits)]
            slots, latencies, terms = await back_to_back(env, payloads, reassembly)
            found = [(len(slot.expected.matches), slot.expected.candidates) for slot in slots]
            if found != [(burst, burst), (hits, hits)]:
                raise AssertionError(f"model matches and candidates {found}, "
                                     f"{burst} and {hits} meant")
            failures += case_result(env, f"burst_then_{name}", reassembly, slots, latencies,
                                    terms, f" burst_candidates={burst} "
                                    f"burst_latency={latencies[0]} short_candidates={hits} "
                                    f"short_latency={latencies[1]}")
    check_cases(failures)


async def short_reports(dut, packets=130):
    """One-beat packets back to back with the largest reports the condition allows.

    In the uniform run every packet brings the same report, and in the spaced
    run the largest single report. Fillers that raise no candidate follow
    each, just enough that no other report with candidates is pending when
    the next one's last beat is accepted.
    """
    build = build_of(dut)
    uniform, spaced = UNIFORM_MATCHES[build.name], SPACED_MATCHES[build.name]
    signatures = [Signature(100 + index, b"mnopqrst", class_index=5, record=100 + index)
                  for index in range(uniform)]
    signatures += [Signature(200 + index, b"uvwxyzab", class_index=5, record=200 + index)
                   for index in range(spaced)]
    env = await directed_start(dut, signatures)
    filler = b"." * build.beat_bytes
    runs = {
        "uniform": ([one_beat(build, b"mnopqrst")] + [filler] * UNIFORM_FILLERS[build.name])
                   * (packets // (UNIFORM_FILLERS[build.name] + 1)),
        "spaced":  ([one_beat(build, b"uvwxyzab")] + [filler] * SPACED_FILLERS[build.name])
                   * (packets // (SPACED_FILLERS[build.name] + 1)),
    }

    failures = []
    for reassembly in (False, True):
        for name, payloads in runs.items():
            slots, latencies, terms = await back_to_back(env, payloads, reassembly)
            matches = matches_of(slots[0])
            failures += case_result(env, f"short_reports_{name}", reassembly, slots,
                                    latencies, terms, f" matches_per_report={matches} "
                                    f"report_beats={report_beats(build, matches)}")
    check_cases(failures)


async def settle_up(dut, packets=300):
    """Case-variant pairs, so that one candidate brings one or two matches."""
    build = build_of(dut)
    rng = random.Random(31)
    sensitive = Signature(1, b"abcdefgh", nocase=False, class_index=5, record=1)
    insensitive = Signature(2, b"ABCDEFGH", nocase=True, class_index=5, record=2)
    env = await directed_start(dut, [sensitive, insensitive])

    # Both records, the case-insensitive one alone, and filler
    pieces = (b"abcdefgh", b"ABCDEFGH", b"abcdEFGH")
    filler = b"........"
    limit = SETTLE_CANDIDATES[build.name]
    payloads = []
    for _ in range(packets):
        chosen = [filler] * (rng.randint(1, 3) * build.beat_bytes // 8)
        for _ in range(rng.randint(0, limit)):
            chosen[rng.randrange(len(chosen))] = rng.choice(pieces)
        payloads.append(b"".join(chosen)[:rng.randint(len(chosen) * 8 - 7, len(chosen) * 8)])

    failures = []
    for reassembly in (False, True):
        slots, latencies, terms = await back_to_back(env, payloads, reassembly)
        pairs = sum(len(slot.expected.matches) - slot.expected.candidates for slot in slots)
        lowered = sum(not slot.expected.candidates for slot in slots)
        failures += case_result(env, "settle_up", reassembly, slots, latencies, terms,
                                f" two_match_candidates={pairs} no_candidate_packets={lowered}",
                                condition=False)
        if not pairs:
            raise AssertionError("no candidate brought two matches")
    check_cases(failures)
