# ============================================================================
# model_cases.py : self-checks of the reference model and table builder
# ============================================================================

from dmsn_model import Beat, Model, check_report, parse_report, report_bytes
from dmsn_tables import (SMALL, DramImage, Signature, Table, fold, key_placement,
                         record_bytes, window_hash, filter_indices)


def setup(signatures, chain_limit=4):
    table = Table(SMALL, [DramImage()])
    for signature in signatures:
        table.add(signature)
    return table, Model(SMALL, table, chain_limit)


def beats_of(payload, flow=0, seq=0, stream=False, groups=0xFFFF):
    width = SMALL.beat_bytes
    beats = []
    for start in range(0, max(len(payload), 1), width):
        chunk = payload[start:start + width]
        last = start + width >= len(payload)
        beats.append(Beat(chunk.ljust(width, b"\0"), (1 << len(chunk)) - 1, last,
                          flow, seq, stream, groups))
    return beats


def ends(packet, generation=0):
    return [(m.sig_id, m.end) for m in packet.listed(generation)]


# ============================================================================
# Cases
# ============================================================================

def case_hash_fields():
    key = b"HeLLo!"
    bucket, fingerprint, indices = key_placement(SMALL, 4, key, True)
    assert bucket < SMALL.buckets and fingerprint < 1024
    assert key_placement(SMALL, 4, fold(key), True) == (bucket, fingerprint, indices)
    assert indices == filter_indices(SMALL, window_hash(fold(key)))
    assert key_placement(SMALL, 4, key, False)[0] == bucket


def case_one_match():
    table, model = setup([Signature(7, b"attack")])
    packet = model.accept(beats_of(b"xxattackyy"))
    assert ends(packet) == [(7, 7)], ends(packet)
    assert not packet.scan_error and packet.candidates >= 1


def case_record_layout():
    image = record_bytes(Signature(3, b"abc", nocase=True, group=2, offset=5, depth=9,
                                   add_gen=4, class_index=1))
    assert image[93:96] == b"abc" and image[18] == 3 and image[19] == 1
    assert image[20] == 1 and image[21] == 2 and image[8:16] == b"\xff" * 8


def case_no_carry_reach():
    table, model = setup([Signature(1, b"ZHELLOWORLD")])
    packet = model.accept(beats_of(b"HELLOWORLD and more", stream=True, flow=3, seq=100))
    assert ends(packet) == [] and packet.candidates >= 1
    packet = model.accept(beats_of(b"xxZ", stream=True, flow=4, seq=0))
    packet = model.accept(beats_of(b"HELLOWORLD", stream=True, flow=4, seq=3))
    assert packet.carried == b"xxZ" and ends(packet) == [(1, 9)], ends(packet)


def case_short_carry():
    table, model = setup([Signature(2, b"abcdefghij")])
    model.accept(beats_of(b"abcde", stream=True, flow=1, seq=10))
    packet = model.accept(beats_of(b"fghij", stream=True, flow=1, seq=15))
    assert ends(packet) == [(2, 4)]
    table, model = setup([Signature(2, b"9abcdefghij")])
    model.accept(beats_of(b"abcde", stream=True, flow=1, seq=10))
    packet = model.accept(beats_of(b"fghij", stream=True, flow=1, seq=15))
    assert ends(packet) == []


def case_nested_classes():
    long = Signature(10, b"GET /index HTTP/1.1", class_index=7)
    short = Signature(11, b"HTTP/1.1", class_index=5)
    table, model = setup([long, short])
    packet = model.accept(beats_of(b"..GET /index HTTP/1.1\r\n"))
    assert sorted(ends(packet)) == [(10, 20), (11, 20)], ends(packet)


def case_case_variants():
    exact = Signature(1, b"aa", nocase=False)
    loose = Signature(2, b"AA", nocase=True)
    table, model = setup([exact, loose])
    packet = model.accept(beats_of(b"aaA"))
    assert sorted(ends(packet)) == [(1, 1), (2, 1), (2, 2)], ends(packet)
    assert packet.lookups == 3


def case_sequence_gap():
    table, model = setup([Signature(1, b"wxyz")])
    model.accept(beats_of(b"abcdwx", stream=True, flow=2, seq=0))
    packet = model.accept(beats_of(b"yz", stream=True, flow=2, seq=7))
    assert packet.gap and packet.carried == b"" and ends(packet) == []
    packet = model.accept(beats_of(b"q", stream=True, flow=2, seq=9))
    assert packet.carried == b"yz" and not packet.gap


def case_stream_clear():
    table, model = setup([Signature(1, b"wxyz")])
    model.accept(beats_of(b"abcdwx", stream=True, flow=2, seq=0))
    packet = model.accept(beats_of(b"yz", stream=False, flow=2, seq=6))
    assert packet.carried == b"" and ends(packet) == []
    packet = model.accept(beats_of(b"yz", stream=True, flow=2, seq=6))
    assert ends(packet) == [(1, 1)]


def case_cap_and_first_match():
    table, model = setup([Signature(1, b"ab")])
    packet = model.accept(beats_of(b"ab" * 20))
    count, overflow, live = packet.report(0)
    assert (count, overflow, len(live)) == (16, True, 20)
    packet.first_match = True
    assert packet.report(0)[:2] == (1, True)


def case_generations():
    table, model = setup([Signature(1, b"key!", add_gen=5, delete_gen=9)])
    packet = model.accept(beats_of(b"key!"))
    assert ends(packet, 4) == [] and ends(packet, 5) == [(1, 3)] and ends(packet, 9) == []


def case_groups_offset_depth():
    table, model = setup([Signature(1, b"abc", group=3), Signature(2, b"xyz", offset=4, depth=6)])
    packet = model.accept(beats_of(b"abc", groups=0x7))
    assert ends(packet) == []
    packet = model.accept(beats_of(b"xyz.xyz...xyz"))
    assert ends(packet) == [(2, 6)], ends(packet)


def case_dram_error_and_malformed():
    table, model = setup([Signature(1, b"hello"), Signature(2, b"world")])
    table.add_record_error(0)
    packet = model.accept(beats_of(b"hello world"))
    assert packet.scan_error and ends(packet) == [(2, 10)]
    table.images[0].clear_errors()
    table.write_record_bytes(1, 18, bytes([70]))
    packet = model.accept(beats_of(b"world"))
    assert packet.scan_error and ends(packet) == []


def case_chain_limit():
    suffix = b"0123456789ABCDEF"
    signatures = [Signature(i, bytes([65 + i]) * (4 + i) + suffix, class_index=7)
                  for i in range(20)]
    table, model = setup(signatures, chain_limit=4)
    payload = b"".join(s.data + b"." for s in signatures)
    packet = model.accept(beats_of(payload))
    assert len(ends(packet)) == 20 and not packet.scan_error
    model.chain_limit = 0
    packet = model.accept(beats_of(payload))
    assert packet.scan_error and len(ends(packet)) == 16


def case_beat_faults():
    table, model = setup([])
    beats = beats_of(b"abcdefgh" * 3)
    beats[1].keep = 0x7F
    beats[2].keep = 0x0B
    beats[2].seq = 4
    payload, faults = model.take(beats)
    assert payload == b"abcdefgh" + b"ab" and faults == 2
    beats = beats_of(b"abcdefgh" * 2, flow=5000, stream=True)
    assert model.take(beats)[1] == 1


def case_oversize():
    table, model = setup([Signature(1, b"zz")])
    model.accept(beats_of(b"a", stream=True, flow=5, seq=0))
    packet = model.accept(beats_of(b"q" * 9300 + b"zz", stream=True, flow=5, seq=1))
    assert packet.oversize and len(packet.payload) == 9216 and ends(packet) == []
    assert not model.flows[5].valid


def case_zero_length():
    table, model = setup([])
    model.accept(beats_of(b"abc", stream=True, flow=6, seq=0))
    packet = model.accept([Beat(bytes(8), 0, True, 6, 3, True)])
    assert packet.payload == b"" and packet.carried == b"abc"
    assert model.flows[6].expected == 3 and model.flows[6].carried == b"abc"


def case_report_round_trip():
    table, model = setup([Signature(1, b"ab"), Signature(2, b"b!")])
    packet = model.accept(beats_of(b"ab!ab"))
    count, overflow, live = packet.report(0)
    image = report_bytes(count, overflow, False, False, False, 5, 0,
                         [(m.sig_id, m.end) for m in live])
    assert check_report(packet, parse_report(image)) == []
    swapped = report_bytes(count, overflow, False, False, False, 5, 0,
                           [(2, 2), (1, 1), (1, 4)])
    assert check_report(packet, parse_report(swapped))


def police_setup(rate=0, burst=3, group=0):
    table, model = setup([Signature(5, b"attack", group=group)])
    model.set_police(enable=1 << group, rates={group: rate}, bursts={group: burst})
    return table, model


def case_police_burst():
    table, model = police_setup()
    open_packet = Model(SMALL, table).accept(beats_of(b"attack" * 5))
    assert open_packet.hits == 5 and open_packet.kept == 5 and not open_packet.policed
    packet = model.accept(beats_of(b"attack" * 5))
    assert (packet.hits, packet.kept, packet.dropped, packet.policed) == (5, 3, 2, True)
    assert ends(packet) == [(5, 5), (5, 11), (5, 17)], ends(packet)
    assert [(m.sig_id, m.end) for m in packet.unpoliced] == [(5, 23), (5, 29)]
    assert packet.candidates == 3
    counts = model.police_counters()
    assert counts["POLICED_PACKETS"] == 1 and counts["DROPPED_0"] == 2
    assert model.police_level[0] == 0

    # Level 0 and no refill: every later hit of the group is dropped
    packet = model.accept(beats_of(b"attack"))
    assert packet.kept == 0 and packet.policed and ends(packet) == []


def case_police_refill():
    # 8,192 level units a byte refill one candidate per 8-byte beat
    table, model = police_setup(rate=8192, burst=1)
    packet = model.accept(beats_of(b"attack" * 4))
    # Hits end at 5, 11, 17 and 23, two of them in beat 2
    assert packet.kept == 3 and packet.dropped == 1, (packet.kept, packet.dropped)
    assert ends(packet) == [(5, 5), (5, 11), (5, 17)] and model.police_level[0] == 0

    # Refills without a hit between them stop at the burst
    model.set_police(bursts={0: 2})
    packet = model.accept(beats_of(b"x" * 16 + b"attackattack"))
    assert packet.kept == 2 and model.police_level[0] == 4 * 8192, model.police_level

    # Partial refills across packets add up exactly
    model.set_police(rates={0: 1})
    packet = model.accept(beats_of(b"attack"))
    assert packet.kept == 0 and model.police_level[0] == 4 * 8192 + 6
    model.set_police(rates={0: 4680})
    packet = model.accept(beats_of(b"y" + b"attack"))
    assert packet.kept == 0 and model.police_level[0] == 65534
    model.set_police(rates={0: 1})
    packet = model.accept(beats_of(b"z" + b"attack"))
    assert packet.kept == 1 and not packet.policed and model.police_level[0] == 5

    # A lowered burst caps the level the next packet starts from
    model.set_police(rates={0: 0}, bursts={0: 0})
    packet = model.accept(beats_of(b"attack"))
    assert packet.kept == 0 and model.police_level[0] == 0


def case_police_fresh_and_lowest_group():
    table, model = setup([Signature(5, b"attack", group=1), Signature(6, b"secret", group=2)])
    model.set_police(enable=0b0100, bursts={1: 9, 2: 1})
    packet = model.accept(beats_of(b"attack secret secret", groups=0b0110))
    assert packet.police.group == 2 and packet.police.fresh and packet.kept == 1
    assert ends(packet) == [(5, 5)] and packet.policed
    packet = model.accept(beats_of(b"secret", groups=0b0010))
    assert packet.police.mode == "open" and packet.kept == 1 and not packet.policed

    # Clearing the enable keeps the level, setting it again starts at the burst
    model.set_police(enable=0)
    model.set_police(enable=0b0100)
    packet = model.accept(beats_of(b"secret", groups=0b0100))
    assert packet.police.fresh and packet.kept == 1
    packet = model.accept(beats_of(b"secret", groups=0b0100))
    assert not packet.police.fresh and packet.kept == 0 and packet.policed
    counts = model.police_counters()
    assert counts["POLICED_PACKETS"] == 2 and counts["DROPPED_2"] == 3


def case_police_zero_bytes():
    # A zero-byte packet is charged, so it takes the fresh start at the old burst
    table, model = police_setup(burst=2)
    packet = model.accept(beats_of(b""))
    assert packet.police.fresh and packet.hits == 0 and model.police_level[0] == 2 * 65536
    model.set_police(bursts={0: 5})
    packet = model.accept(beats_of(b"attack" * 4))
    assert packet.kept == 2 and packet.dropped == 2


def case_police_empty_mask():
    table, model = police_setup()
    packet = model.accept(beats_of(b"attack" * 4, groups=0))
    assert packet.police.mode == "dropped" and packet.hits == 4 and packet.kept == 0
    assert not packet.policed and packet.candidates == 0 and packet.dropped == 0
    assert not any(model.police_counters().values())
    assert model.police_level[0] == 0


def case_police_failing_word():
    table, model = police_setup(burst=1)
    signature = table.signatures[0]
    physical = table.map[signature.class_index]
    index = table.filter_index(physical, table.class_key(signature))[3]
    model.failing_words = {(physical, 3, index >> 5)}
    packet = model.accept(beats_of(b"attack" * 4))
    # Every hit's beat probes the failing word, so every hit is kept, no charge
    assert packet.kept == 4 and not packet.policed and model.police_level[0] == 65536
    model.failing_words = set()
    packet = model.accept(beats_of(b"attack" * 4))
    assert packet.kept == 1 and packet.dropped == 3


def case_police_cap_and_first_match():
    table, model = police_setup(burst=20)
    packet = model.accept(beats_of(b"attack" * 24))
    count, overflow, live = packet.report(0)
    assert (packet.kept, count, overflow, packet.policed) == (20, 16, True, True)
    packet = model.accept(beats_of(b"attack" * 3), first_match=True)
    count, overflow, live = packet.report(0)
    assert (count, overflow, packet.policed) == (0, False, True)


def case_police_report_bits():
    table, model = police_setup(burst=1)
    packet = model.accept(beats_of(b"attackattack"))
    count, overflow, live = packet.report(0)
    entries = [(m.sig_id, m.end) for m in live]
    image = report_bytes(count, overflow, False, False, False, 12, 0, entries, policed=True)
    report = parse_report(image)
    assert report["policed"] and report["reserved"] == 0
    assert check_report(packet, report) == []
    assert check_report(packet, parse_report(report_bytes(count, overflow, False, False,
                                                          False, 12, 0, entries)))

    # A loose packet: flagged lists true matches only, unflagged lists every match
    packet.loose = True
    assert check_report(packet, parse_report(report_bytes(
        1, False, False, False, False, 12, 0, [(5, 11)], policed=True))) == []
    assert check_report(packet, parse_report(report_bytes(
        1, False, False, False, False, 12, 0, [(5, 10)], policed=True)))
    assert check_report(packet, parse_report(report_bytes(
        2, False, False, False, False, 12, 0, [(5, 5), (5, 11)]))) == []
    assert check_report(packet, parse_report(report_bytes(
        1, False, False, False, False, 12, 0, [(5, 5)])))


CASES = [value for name, value in sorted(globals().items()) if name.startswith("case_")]


def run_all():
    for case in CASES:
        case()
    return len(CASES)


if __name__ == "__main__":
    print(f"{run_all()} model cases passed")
