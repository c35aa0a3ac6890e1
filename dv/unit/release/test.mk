TESTS += release release_large
release_TOP    := dmsn_release
release_DIR    := dv/unit/release
release_MODULE := test_release
release_FILES  := dv/unit/release/files.f

release_large_TOP    := dmsn_release
release_large_DIR    := dv/unit/release
release_large_MODULE := test_release
release_large_FILES  := dv/unit/release/files_large.f
