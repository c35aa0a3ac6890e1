TESTS += command
command_TOP    := dmsn_command_tb
command_DIR    := dv/unit/command
command_MODULE := test_command
command_FILES  := dv/unit/command/files.f

TESTS += add_cost
add_cost_TOP    := dmsn_command_tb
add_cost_DIR    := dv/unit/command
add_cost_MODULE := test_add_cost
add_cost_FILES  := dv/unit/command/files.f

TESTS += command_layout
command_layout_TOP    := dmsn_command_tb
command_layout_DIR    := dv/unit/command
command_layout_MODULE := test_command
command_layout_FILES  := dv/unit/command/files_layout.f
