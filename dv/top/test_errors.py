# ============================================================================
# test_errors.py : report cap, scan errors, chains and oversize packets
# ============================================================================

import random

import cocotb

from dmsn_env import INT_STATUS, INT_ENABLE, finish, start
from dmsn_tables import Signature


def chain_signatures(seed=5):
    rng = random.Random(seed)
    suffix = b"/common/suffix16"
    signatures = []
    for index in range(20):
        prefix = bytes(rng.choice(b"ABCDEFGHIJKLMNOPQRSTUVWXYZ") for _ in range(4 + index))
        signatures.append(Signature(100 + index, prefix + suffix, class_index=7))
    return signatures


def chain_traffic(env, signatures):
    for start_index in range(0, len(signatures), 4):
        text = b"".join(b"<" + s.data + b">" for s in signatures[start_index:start_index + 4])
        env.send(env.traffic.beats(text))


@cocotb.test()
async def report_cap(dut):
    signatures = [Signature(1, b"ab", group=0), Signature(2, b"bab", group=1)]
    env = await start(dut, signatures)
    env.send(env.traffic.beats(b"ab" * 16, groups=0x1))
    env.send(env.traffic.beats(b"ab" * 17, groups=0x1))
    env.send(env.traffic.beats(b"ab" * 12 + b".", groups=0x3))
    env.send(env.traffic.beats(b"ab" * 200, groups=0x3))
    await finish(env)
    reports = [slot.report for slot in env.done]
    if [(r["count"], r["overflow"]) for r in reports] != [(16, False), (16, True), (16, True),
                                                         (16, True)]:
        raise AssertionError(f"cap: {[(r['count'], r['overflow']) for r in reports]}")


@cocotb.test()
async def first_match_mode(dut):
    signatures = [Signature(1, b"ab"), Signature(2, b"bab")]
    env = await start(dut, signatures, first_match=True)
    env.send(env.traffic.beats(b"..ab.."))
    env.send(env.traffic.beats(b"..abab.."))
    env.send(env.traffic.beats(b"nothing"))
    await finish(env)
    reports = [(s.report["count"], s.report["overflow"]) for s in env.done]
    if reports != [(1, False), (1, True), (0, False)]:
        raise AssertionError(f"first-match reports {reports}")
    await env.set_ctrl(first_match=False)
    env.send(env.traffic.beats(b"..abab.."))
    await finish(env)


@cocotb.test()
async def dram_error(dut):
    signatures = [Signature(1, b"malware"), Signature(2, b"virus!"), Signature(3, b"trojan")]
    env = await start(dut, signatures)
    env.table.add_record_error(0)
    env.table.write_record_bytes(2, 18, bytes([70]))
    await env.write(INT_ENABLE, 0x1F)
    env.send(env.traffic.beats(b"a malware and a virus!"))
    env.send(env.traffic.beats(b"virus! only"))
    env.send(env.traffic.beats(b"trojan"))
    env.send(env.traffic.beats(b"malware again"))
    await finish(env)
    flags = [s.report["scan_error"] for s in env.done]
    if flags != [True, False, True, True]:
        raise AssertionError(f"scan error flags {flags}")
    values = await env.counters(("SCAN_ERRORS", "DRAM_ERRORS", "DRAM1_ERRORS"))
    values["DRAM_ERRORS"] += values.pop("DRAM1_ERRORS")
    status = await env.read(INT_STATUS)
    dut._log.info(f"counters {values} INT_STATUS 0x{status:x} irq {int(dut.irq.value)}")
    if values["SCAN_ERRORS"] < 3 or values["DRAM_ERRORS"] < 1:
        raise AssertionError(f"error counters {values}")
    if status & 0x11 != 0x11 or not int(dut.irq.value):
        raise AssertionError(f"INT_STATUS 0x{status:x} irq {int(dut.irq.value)}")


@cocotb.test()
async def extension_chain(dut):
    env = await start(dut)
    signatures = chain_signatures()
    await env.add_through_ring(signatures, generation=1)
    env.generations = (1,)
    chain_traffic(env, signatures)
    await finish(env)
    found = sorted(sig for slot in env.done for sig, _, _ in slot.report["entries"])
    if found != [s.sig_id for s in signatures]:
        raise AssertionError(f"chain signatures found {found}")
    if env.table.rows[env.table.build.buckets].slots[0] is None:
        raise AssertionError("no extension row was used")


@cocotb.test()
async def chain_limit(dut):
    signatures = chain_signatures()
    env = await start(dut, signatures, chain_limit=0)
    chain_traffic(env, signatures)
    await finish(env)
    if not all(slot.report["scan_error"] for slot in env.done):
        raise AssertionError("chain past the limit did not set scan_error")
    await env.set_chain_limit(1)
    chain_traffic(env, signatures)
    await finish(env)


@cocotb.test()
async def oversize_packet(dut):
    env = await start(dut, [Signature(1, b"BOOM!")])
    body = bytearray(b"." * 9300)
    body[100:105] = b"BOOM!"
    body[9250:9255] = b"BOOM!"
    env.send_segment(50, b"abc", seq=0)
    env.send_segment(50, bytes(body), seq=3)
    env.send_segment(50, b"OM!", seq=9303)
    env.send(env.traffic.beats(b"B" * 9211 + b"BOOM!"))
    env.send(env.traffic.beats(b"BOOM!"))
    await finish(env)
    report = env.done[1].report
    if not report["oversize"] or report["length"] != 9216 or report["count"] != 1:
        raise AssertionError(f"oversize report {report}")
    if env.done[3].report["oversize"]:
        raise AssertionError("a packet of exactly 9,216 bytes was cut")
