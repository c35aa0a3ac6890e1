TESTS += collector collector_large collector_layout

collector_TOP           := dmsn_collector
collector_DIR           := dv/unit/collector
collector_MODULE        := test_collector
collector_FILES         := dv/unit/collector/files_small.f

collector_large_TOP     := dmsn_collector
collector_large_DIR     := dv/unit/collector
collector_large_MODULE  := test_collector
collector_large_FILES   := dv/unit/collector/files_large.f

collector_layout_TOP    := dmsn_collector
collector_layout_DIR    := dv/unit/collector
collector_layout_MODULE := test_collector
collector_layout_FILES  := dv/unit/collector/files_layout.f
