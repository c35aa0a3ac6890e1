# ============================================================================
# tests.mk : registered cocotb tests
# ============================================================================
# Each test names its toplevel, Python folder, module and file list (the
# file list holds paths relative to itself and sets the build define).

TESTS :=

include $(wildcard dv/unit/*/test.mk)
include $(wildcard dv/top/test.mk)
