TESTS += fifo
fifo_TOP    := dmsn_fifo
fifo_DIR    := dv/unit/common
fifo_MODULE := test_fifo
fifo_FILES  := dv/unit/common/files.f
