# ============================================================================
# test_macros_sim.py : filter reads, writes and repairs in the register files
# ============================================================================

import cocotb

from parity_bench import HASHES, WORD_BITS, Bench, events_of


@cocotb.test()
async def macro_sets_probes_repairs(dut):
    """Sets land in every 128 x 64 register file, probes read them back, and a flip is repaired."""
    bench = await Bench.start(dut, scrub=True)
    build = bench.build
    ram = bench.block(0, 0).u_shadow_a
    assert int(ram.g_macro.g_row[0].g_column[0].g_tall.u_macro.DEPTH.value) == 128

    # Keys in the top and bottom halves of the word range, so that all seven
    # address bits are used
    keys = []
    for top in (0, 1, 0, 1):
        key = bench.random_key()
        key = [(index & (1 << (build.hash_bits - 1)) - 1) | (top << (build.hash_bits - 1))
               for index in key]
        keys.append(key)
        await bench.set_key(top, key)
    for filter_index in (0, 1):
        mine = [key for key, top in zip(keys, (0, 1, 0, 1)) if top == filter_index]
        for segment in range(HASHES):
            for key in mine:
                word = bench.word_of(key[segment])
                bench.check_word(filter_index, segment, word,
                                 bench.settled_word(mine, segment, word))

    # Members hit on every read port
    for key, top in zip(keys, (0, 1, 0, 1)):
        bench.probes.append([(position, top, key) for position in range(build.beat_bytes)])
    await bench.idle(8)
    assert all(all(hits) for _, hits in bench.results[-4:]), bench.results[-4:]

    # A flip in one register file is found and repaired
    key = keys[1]
    segment = 6
    word = bench.word_of(key[segment])
    bench.flip(bench.copy_ram(1, segment, 5), word, WORD_BITS)
    await bench.until(lambda: events_of(bench, "BY_SCRUB"), 4 * bench.words * 8, "repair")
    await bench.idle(8)
    event = events_of(bench, "BY_SCRUB")[0]
    assert event[1:] == ("FILTER", "BY_SCRUB", 1, segment, word), bench.events
    bench.check_word(1, segment, word, bench.settled_word([keys[1], keys[3]], segment, word))
    assert bench.counts["hard"] == 0
    bench.finish()
