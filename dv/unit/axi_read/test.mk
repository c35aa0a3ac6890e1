TESTS += axi_read
axi_read_TOP    := dmsn_axi_read
axi_read_DIR    := dv/unit/axi_read
axi_read_MODULE := test_axi_read
axi_read_FILES  := dv/unit/axi_read/files.f

TESTS += axi_read_large
axi_read_large_TOP    := dmsn_axi_read
axi_read_large_DIR    := dv/unit/axi_read
axi_read_large_MODULE := test_axi_read
axi_read_large_FILES  := dv/unit/axi_read/files_large.f

TESTS += axi_read_channel1
axi_read_channel1_TOP    := dmsn_axi_read
axi_read_channel1_DIR    := dv/unit/axi_read
axi_read_channel1_MODULE := test_axi_read
axi_read_channel1_FILES  := dv/unit/axi_read/files_channel1.f

TESTS += axi_read_channel1_layout
axi_read_channel1_layout_TOP    := dmsn_axi_read
axi_read_channel1_layout_DIR    := dv/unit/axi_read
axi_read_channel1_layout_MODULE := test_axi_read
axi_read_channel1_layout_FILES  := dv/unit/axi_read/files_channel1_layout.f
