# ============================================================================
# test_macros.py : filter RAM count of the Bloom array
# ============================================================================

import cocotb

SEGMENTS = 8

# Expected figures by probe count (bytes per beat x classes)
BUILDS = {
    256: {"filters": 9, "copies": 16, "macros": 2448},
    64: {"filters": 9, "copies": 4, "macros": 720},
}

# One 128 x 64 register file holds a segment of 128 words of 33 bits
DEPTH = 128
WIDTH = 33


def check_ram(ram, what):
    assert int(ram.DEPTH.value) == DEPTH, f"{what}: depth {int(ram.DEPTH.value)}"
    assert int(ram.WIDTH.value) == WIDTH, f"{what}: width {int(ram.WIDTH.value)}"
    assert int(ram.MACRO_DEPTH.value) == DEPTH, f"{what}: macro depth"



def present(handle, index):
    try:
        handle[index]
        return True
    except (IndexError, KeyError, AttributeError):
        return False


@cocotb.test()
async def filter_ram_count(dut):
    """Each copy has one 128 x 64 RAM per read port and each segment two shadows."""
    expected = BUILDS[len(dut.bloom_collector_hit.value)]
    rams = 0
    filters = 0
    while present(dut.g_filter, filters):
        for segment in range(SEGMENTS):
            block = dut.g_filter[filters].g_segment[segment]
            check_ram(block.u_shadow_a, "shadow A")
            check_ram(block.u_shadow_b, "shadow B")
            rams += 2
            copies = 0
            while present(block.g_copy, copies):
                copy = block.g_copy[copies].u_copy
                check_ram(copy, f"copy {copies}")
                rams += 2
                copies += 1
            assert copies == expected["copies"], f"{copies} copies"
        filters += 1
    assert filters == expected["filters"], f"{filters} filters"
    dut._log.info(f"FILTER_RAMS rams={rams} expected={expected['macros']}")
    assert rams == expected["macros"]
