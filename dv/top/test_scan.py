# ============================================================================
# test_scan.py : directed matching cases on the small build
# ============================================================================

import cocotb

from dmsn_env import finish, start
from dmsn_tables import Signature


def signatures_found(env, number):
    return [s.report["entries"] for s in env.done if s.number == number][0]


def expect_found(env, number, wanted):
    found = sorted((sig, end) for sig, end, _ in signatures_found(env, number))
    if found != sorted(wanted):
        raise AssertionError(f"packet {number}: found {found}, expected {sorted(wanted)}")


@cocotb.test()
async def one_match(dut):
    env = await start(dut, [Signature(7, b"attack")])
    env.send(env.traffic.beats(b"an attack here"))
    env.send(env.traffic.beats(b"nothing to see"))
    env.send(env.traffic.beats(b"attack"))
    await finish(env)
    expect_found(env, 0, [(7, 8)])
    expect_found(env, 1, [])
    expect_found(env, 2, [(7, 5)])


@cocotb.test()
async def match_across_beats(dut):
    # Beats are 8 bytes, so each signature starts in one beat and ends in a later one
    signatures = [Signature(1, b"crossing"), Signature(2, b"a longer signature spans"),
                  Signature(3, b"xy")]
    env = await start(dut, signatures)
    env.send(env.traffic.beats(b"....." + b"crossing" + b"..."))
    env.send(env.traffic.beats(b"1234567xy"))
    env.send(env.traffic.beats(b"abc" + b"a longer signature spans" + b"tail"))
    await finish(env)
    expect_found(env, 0, [(1, 12)])
    expect_found(env, 1, [(3, 8)])
    expect_found(env, 2, [(2, 26)])


@cocotb.test()
async def signature_across_segments(dut):
    env = await start(dut, [Signature(5, b"EVIL_PAYLOAD")], input_pause=0.0)
    env.send_segment(9, b"GET / EVIL_PAY")
    env.send_segment(9, b"LOAD and more")
    env.send_segment(10, b"LOAD alone")
    await finish(env)
    expect_found(env, 1, [(5, 3)])
    expect_found(env, 2, [])


@cocotb.test()
async def case_pair(dut):
    loose = Signature(1, b"select * from", nocase=True, class_index=6)
    exact = Signature(2, b"Select * From", nocase=False, class_index=6)
    env = await start(dut, [loose, exact])
    for text in (b"select * from t", b"SELECT * FROM t", b"Select * From t", b"sElEcT * fRoM"):
        env.send(env.traffic.beats(text))
    await finish(env)
    expect_found(env, 0, [(1, 12)])
    expect_found(env, 1, [(1, 12)])
    expect_found(env, 2, [(1, 12), (2, 12)])
    expect_found(env, 3, [(1, 12)])


@cocotb.test()
async def no_carry_reach(dut):
    # The byte before a segment in the history ring is a Z from the packet before
    env = await start(dut, [Signature(1, b"ZHELLOWORLD", class_index=5)])
    env.send(env.traffic.beats(b"stale Z"))
    env.send_segment(20, b"HELLOWORLD and so on")
    env.send(env.traffic.beats(b"xyZ"))
    env.send_segment(21, b"xyZ")
    env.send_segment(21, b"HELLOWORLD")
    await finish(env)
    expect_found(env, 1, [])
    expect_found(env, 4, [(1, 9)])


@cocotb.test()
async def short_carry_reach(dut):
    reach = Signature(1, b"xy5abcdEFG", class_index=5)
    inside = Signature(2, b"5abcdEFG", class_index=5)
    env = await start(dut, [reach, inside])
    env.send(env.traffic.beats(b"....xy"))
    env.send_segment(22, b"5abcd")
    env.send_segment(22, b"EFG...")
    await finish(env)
    expect_found(env, 2, [(2, 2)])


@cocotb.test()
async def nested_classes(dut):
    long = Signature(1, b"GET /index.html HTTP/1.1", class_index=7)
    short = Signature(2, b"HTTP/1.1", class_index=5)
    env = await start(dut, [long, short])
    env.send(env.traffic.beats(b"GET /index.html HTTP/1.1\r\nHost: x\r\n"))
    env.send(env.traffic.beats(b"POST / HTTP/1.1\r\n"))
    await finish(env)
    expect_found(env, 0, [(1, 23), (2, 23)])
    expect_found(env, 1, [(2, 14)])


@cocotb.test()
async def sequence_gap(dut):
    env = await start(dut, [Signature(3, b"ATTACK")])
    env.send_segment(30, b"....ATTA", seq=1000)
    env.send_segment(30, b"CK....", seq=1009)
    env.send_segment(30, b"AT", seq=1015)
    env.send_segment(30, b"TACK", seq=1017)
    await finish(env)
    expect_found(env, 1, [])
    expect_found(env, 3, [(3, 3)])
    if not env.done[1].report["gap"] or env.done[3].report["gap"]:
        raise AssertionError("gap flags wrong")


@cocotb.test()
async def stream_flag_low(dut):
    env = await start(dut, [Signature(3, b"ATTACK")])
    env.send_segment(31, b"....ATTA", seq=500)
    env.send_segment(31, b"CK....", seq=508, stream=False)
    env.send_segment(31, b"CK....", seq=508)
    await finish(env)
    expect_found(env, 1, [])
    expect_found(env, 2, [(3, 1)])


@cocotb.test()
async def minimum_segments(dut):
    env = await start(dut, [Signature(3, b"ATTACK"), Signature(4, b"KA")], input_pause=0.0,
                      output_pause=0.0)
    env.saturate = True
    for _ in range(3):
        for letter in b"ATTACK":
            env.send_segment(40, bytes([letter]))
        env.send_segment(40, b"")
    await finish(env)
    expect_found(env, 5, [(3, 0)])
    expect_found(env, 7, [(4, 0)])
