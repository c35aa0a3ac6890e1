# ============================================================================
# test.mk : reference model self-checks
# ============================================================================

TESTS += model
model_TOP    := dmsn_fifo
model_DIR    := dv/unit/model
model_MODULE := test_model
model_FILES  := dv/unit/model/files.f
