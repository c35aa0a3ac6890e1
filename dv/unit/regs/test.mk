TESTS += regs
regs_TOP    := dmsn_regs_tb
regs_DIR    := dv/unit/regs
regs_MODULE := test_regs
regs_FILES  := dv/unit/regs/files.f
