TESTS += axi_read
axi_read_TOP    := dmsn_axi_read
axi_read_DIR    := dv/unit/axi_read
axi_read_MODULE := test_axi_read
axi_read_FILES  := dv/unit/axi_read/files.f
