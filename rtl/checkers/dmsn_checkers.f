dmsn_handshake_checker.sv
dmsn_fifo_checker.sv
dmsn_fifo_dual_checker.sv
dmsn_rate_match_checker.sv
dmsn_ingress_checker.sv
dmsn_ingress_police_checker.sv
dmsn_ingress_hold_checker.sv
dmsn_ingress_stage_copy.sv
dmsn_ingress_context_checker.sv
dmsn_ingress_rate_checker.sv
dmsn_reassembly_checker.sv
dmsn_reassembly_free_list_checker.sv
dmsn_reassembly_reader_checker.sv
dmsn_window_checker.sv
dmsn_hash_checker.sv
dmsn_bloom_write_checker.sv
dmsn_bloom_probe_checker.sv
dmsn_bloom_scrub_checker.sv
dmsn_bloom_repair_checker.sv
dmsn_bloom_parity_ghost.sv
dmsn_bloom_parity_checker.sv
dmsn_collector_checker.sv
dmsn_police_checker.sv
dmsn_history_checker.sv
dmsn_tracker_checker.sv
dmsn_tracker_entries_checker.sv
dmsn_cache_checker.sv
dmsn_cache_live_fills.sv
dmsn_cache_fill_checker.sv
dmsn_cache_waits_checker.sv
dmsn_cache_parity_checker.sv
dmsn_cache_health_checker.sv
dmsn_compare_checker.sv
dmsn_release_checker.sv
dmsn_reorder_checker.sv
dmsn_egress_checker.sv
dmsn_command_checker.sv
dmsn_command_cover.sv
dmsn_command_fetch_checker.sv
dmsn_command_rows_checker.sv
dmsn_axi_read_checker.sv
dmsn_regs_checker.sv
dmsn_regs_interrupts_checker.sv
dmsn_regs_keys_checker.sv
dmsn_regs_reassembly_checker.sv
dmsn_regs_parity_checker.sv
dmsn_regs_police_checker.sv
dmsn_regs_cover.sv
dmsn_regs_interrupts_cover.sv
dmsn_regs_keys_cover.sv
dmsn_top_checker.sv
