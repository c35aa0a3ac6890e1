TESTS += cache
cache_TOP    := dmsn_cache_tb
cache_DIR    := dv/unit/cache
cache_MODULE := test_cache
cache_FILES  := dv/unit/cache/files.f

TESTS += cache_layout
cache_layout_TOP    := dmsn_cache_tb
cache_layout_DIR    := dv/unit/cache
cache_layout_MODULE := test_cache
cache_layout_FILES  := dv/unit/cache/files_layout.f

TESTS += cache_large
cache_large_TOP    := dmsn_cache_tb
cache_large_DIR    := dv/unit/cache
cache_large_MODULE := test_cache
cache_large_FILES  := dv/unit/cache/files_large.f

TESTS += cache_parity
cache_parity_TOP    := dmsn_cache_tb
cache_parity_DIR    := dv/unit/cache
cache_parity_MODULE := test_cache_parity
cache_parity_FILES  := dv/unit/cache/files.f

TESTS += cache_parity_layout
cache_parity_layout_TOP    := dmsn_cache_tb
cache_parity_layout_DIR    := dv/unit/cache
cache_parity_layout_MODULE := test_cache_parity
cache_parity_layout_FILES  := dv/unit/cache/files_layout.f

TESTS += cache_parity_large
cache_parity_large_TOP    := dmsn_cache_tb
cache_parity_large_DIR    := dv/unit/cache
cache_parity_large_MODULE := test_cache_parity
cache_parity_large_FILES  := dv/unit/cache/files_large.f
