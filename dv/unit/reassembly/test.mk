TESTS += reassembly reassembly_large reassembly_layout

reassembly_TOP           := dmsn_reassembly
reassembly_DIR           := dv/unit/reassembly
reassembly_MODULE        := test_reassembly
reassembly_FILES         := dv/unit/reassembly/files.f

# Only this build has two beats per line, where the next line's link is
# used in the cycle it is read
reassembly_large_TOP     := dmsn_reassembly
reassembly_large_DIR     := dv/unit/reassembly
reassembly_large_MODULE  := test_reassembly
reassembly_large_FILES   := dv/unit/reassembly/files_large.f

reassembly_layout_TOP    := dmsn_reassembly
reassembly_layout_DIR    := dv/unit/reassembly
reassembly_layout_MODULE := test_reassembly
reassembly_layout_FILES  := dv/unit/reassembly/files_layout.f
