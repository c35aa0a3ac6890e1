# ============================================================================
# test.mk : comparator against the match rule
# ============================================================================

TESTS += compare
compare_TOP    := dmsn_compare
compare_DIR    := dv/unit/compare
compare_MODULE := test_compare
compare_FILES  := dv/unit/compare/files.f
