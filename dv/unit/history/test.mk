TESTS += history history_large history_layout

history_TOP           := dmsn_history
history_DIR           := dv/unit/history
history_MODULE        := test_history
history_FILES         := dv/unit/history/files_small.f

history_large_TOP     := dmsn_history
history_large_DIR     := dv/unit/history
history_large_MODULE  := test_history
history_large_FILES   := dv/unit/history/files_large.f

history_layout_TOP    := dmsn_history
history_layout_DIR    := dv/unit/history
history_layout_MODULE := test_history
history_layout_FILES  := dv/unit/history/files_layout.f
