# ============================================================================
# test.mk : tracker with a modelled cache, comparator and release
# ============================================================================

TESTS += tracker
tracker_TOP    := dmsn_tracker
tracker_DIR    := dv/unit/tracker
tracker_MODULE := test_tracker
tracker_FILES  := dv/unit/tracker/files.f
