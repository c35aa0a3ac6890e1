# ============================================================================
# test_macros.py : filter RAM count of the Bloom array
# ============================================================================

import cocotb

SEGMENTS = 8

# Expected figures by probe count (bytes per beat x classes)
BUILDS = {
    256: {"filters": 9, "copies": 16, "macros": 2376},
    64: {"filters": 9, "copies": 4, "macros": 648},
}


def present(handle, index):
    try:
        handle[index]
        return True
    except (IndexError, KeyError, AttributeError):
        return False


@cocotb.test()
async def filter_ram_count(dut):
    """Each copy has one 64 x 64 RAM per read port and each segment a shadow."""
    expected = BUILDS[len(dut.bloom_collector_hit.value)]
    rams = 0
    filters = 0
    while present(dut.g_filter, filters):
        for segment in range(SEGMENTS):
            block = dut.g_filter[filters].g_segment[segment]
            assert int(block.u_shadow.DEPTH.value) == 64
            assert int(block.u_shadow.WIDTH.value) == 64
            rams += 1
            copies = 0
            while present(block.g_copy, copies):
                copy = block.g_copy[copies].u_copy
                assert int(copy.DEPTH.value) == 64
                assert int(copy.WIDTH.value) == 64
                rams += 2
                copies += 1
            assert copies == expected["copies"], f"{copies} copies"
        filters += 1
    assert filters == expected["filters"], f"{filters} filters"
    dut._log.info(f"FILTER_RAMS rams={rams} expected={expected['macros']}")
    assert rams == expected["macros"]
