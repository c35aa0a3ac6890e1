TESTS += regs
regs_TOP    := dmsn_regs_tb
regs_DIR    := dv/unit/regs
regs_MODULE := test_regs
regs_FILES  := dv/unit/regs/files.f

TESTS += regs_channels
regs_channels_TOP    := dmsn_regs_tb
regs_channels_DIR    := dv/unit/regs
regs_channels_MODULE := test_regs_channels
regs_channels_FILES  := dv/unit/regs/files_large.f
