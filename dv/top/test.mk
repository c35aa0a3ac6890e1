# ============================================================================
# test.mk : top-level scanner tests
# ============================================================================

TESTS += top_scan
top_scan_TOP    := dmsn_top_small
top_scan_DIR    := dv/top
top_scan_MODULE := test_scan
top_scan_FILES  := dv/top/small.f

TESTS += top_offsets
top_offsets_TOP    := dmsn_top_small
top_offsets_DIR    := dv/top
top_offsets_MODULE := test_offsets
top_offsets_FILES  := dv/top/small.f

TESTS += top_offsets_large
top_offsets_large_TOP    := dmsn_top_large
top_offsets_large_DIR    := dv/top
top_offsets_large_MODULE := test_offsets
top_offsets_large_FILES  := dv/top/large.f

TESTS += top_offsets_layout
top_offsets_layout_TOP    := dmsn_top_layout
top_offsets_layout_DIR    := dv/top
top_offsets_layout_MODULE := test_offsets
top_offsets_layout_FILES  := dv/top/layout.f

TESTS += top_errors
top_errors_TOP    := dmsn_top_small
top_errors_DIR    := dv/top
top_errors_MODULE := test_errors
top_errors_FILES  := dv/top/small.f

TESTS += top_reset
top_reset_TOP    := dmsn_top_small
top_reset_DIR    := dv/top
top_reset_MODULE := test_reset
top_reset_FILES  := dv/top/small.f

TESTS += top_command
top_command_TOP    := dmsn_top_small
top_command_DIR    := dv/top
top_command_MODULE := test_command
top_command_FILES  := dv/top/small.f

TESTS += top_random
top_random_TOP    := dmsn_top_small
top_random_DIR    := dv/top
top_random_MODULE := test_random
top_random_FILES  := dv/top/small.f
top_random_SEED   := 7

TESTS += top_figures
top_figures_TOP    := dmsn_top_small
top_figures_DIR    := dv/top
top_figures_MODULE := test_figures
top_figures_FILES  := dv/top/small.f

TESTS += top_line_rate_large
top_line_rate_large_TOP    := dmsn_top_large
top_line_rate_large_DIR    := dv/top
top_line_rate_large_MODULE := test_line_rate_large
top_line_rate_large_FILES  := dv/top/large.f

TESTS += top_figures_large
top_figures_large_TOP    := dmsn_top_large
top_figures_large_DIR    := dv/top
top_figures_large_MODULE := test_figures_large
top_figures_large_FILES  := dv/top/large.f

TESTS += top_line_rate_long_large
top_line_rate_long_large_TOP    := dmsn_top_large
top_line_rate_long_large_DIR    := dv/top
top_line_rate_long_large_MODULE := test_line_rate_long_large
top_line_rate_long_large_FILES  := dv/top/large.f

TESTS += top_descriptor
top_descriptor_TOP    := dmsn_top_small
top_descriptor_DIR    := dv/top
top_descriptor_MODULE := test_descriptor
top_descriptor_FILES  := dv/top/small.f

TESTS += top_registers
top_registers_TOP    := dmsn_top_small
top_registers_DIR    := dv/top
top_registers_MODULE := test_registers
top_registers_FILES  := dv/top/small.f

TESTS += top_updates
top_updates_TOP    := dmsn_top_small
top_updates_DIR    := dv/top
top_updates_MODULE := test_updates
top_updates_FILES  := dv/top/small.f

TESTS += top_random_large
top_random_large_TOP    := dmsn_top_large
top_random_large_DIR    := dv/top
top_random_large_MODULE := test_random_large
top_random_large_FILES  := dv/top/large.f
top_random_large_SEED   := 11

TESTS += top_beats_large
top_beats_large_TOP    := dmsn_top_large
top_beats_large_DIR    := dv/top
top_beats_large_MODULE := test_beats_large
top_beats_large_FILES  := dv/top/large.f
top_beats_large_SEED   := 3

TESTS += top_corners
top_corners_TOP    := dmsn_top_small
top_corners_DIR    := dv/top
top_corners_MODULE := test_corners
top_corners_FILES  := dv/top/small.f

TESTS += top_rotation
top_rotation_TOP    := dmsn_top_small
top_rotation_DIR    := dv/top
top_rotation_MODULE := test_rotation
top_rotation_FILES  := dv/top/small.f
top_rotation_SEED   := 5

TESTS += top_rotation_layout
top_rotation_layout_TOP    := dmsn_top_layout
top_rotation_layout_DIR    := dv/top
top_rotation_layout_MODULE := test_rotation
top_rotation_layout_FILES  := dv/top/layout.f
top_rotation_layout_SEED   := 9

TESTS += top_keys
top_keys_TOP    := dmsn_top_small
top_keys_DIR    := dv/top
top_keys_MODULE := test_keys
top_keys_FILES  := dv/top/small.f

TESTS += top_attack_large
top_attack_large_TOP    := dmsn_top_large
top_attack_large_DIR    := dv/top
top_attack_large_MODULE := test_attack_large
top_attack_large_FILES  := dv/top/large.f
top_attack_large_SEED   := 13
top_attack_large_PARTS  := collision_attack

TESTS += top_pressure_large
top_pressure_large_TOP    := dmsn_top_large
top_pressure_large_DIR    := dv/top
top_pressure_large_MODULE := test_pressure_large
top_pressure_large_FILES  := dv/top/large.f
top_pressure_large_SEED   := 23

TESTS += top_line_rate_keys_large
top_line_rate_keys_large_TOP    := dmsn_top_large
top_line_rate_keys_large_DIR    := dv/top
top_line_rate_keys_large_MODULE := test_line_rate_keys_large
top_line_rate_keys_large_FILES  := dv/top/large.f
top_line_rate_keys_large_SEED   := 13

TESTS += top_reassembly
top_reassembly_TOP    := dmsn_top_small
top_reassembly_DIR    := dv/top
top_reassembly_MODULE := test_reassembly
top_reassembly_FILES  := dv/top/small.f

TESTS += top_reassembly_large
top_reassembly_large_TOP    := dmsn_top_large
top_reassembly_large_DIR    := dv/top
top_reassembly_large_MODULE := test_reassembly_large
top_reassembly_large_FILES  := dv/top/large.f
top_reassembly_large_SEED   := 17

TESTS += top_reassembly_random
top_reassembly_random_TOP    := dmsn_top_small
top_reassembly_random_DIR    := dv/top
top_reassembly_random_MODULE := test_reassembly_random
top_reassembly_random_FILES  := dv/top/small.f
top_reassembly_random_SEED   := 19
top_reassembly_random_PARTS  := reordered_traffic reordered_errors

TESTS += top_reassembly_random_large
top_reassembly_random_large_TOP    := dmsn_top_large
top_reassembly_random_large_DIR    := dv/top
top_reassembly_random_large_MODULE := test_reassembly_random_large
top_reassembly_random_large_FILES  := dv/top/large.f
top_reassembly_random_large_SEED   := 29
top_reassembly_random_large_PARTS  := reordered_traffic

TESTS += top_reassembly_figures
top_reassembly_figures_TOP    := dmsn_top_small
top_reassembly_figures_DIR    := dv/top
top_reassembly_figures_MODULE := test_reassembly_figures
top_reassembly_figures_FILES  := dv/top/small.f
top_reassembly_figures_PARTS  := line_rate line_rate_reordered_1pct line_rate_reordered_5pct latency_hit

TESTS += top_reassembly_figures_large
top_reassembly_figures_large_TOP    := dmsn_top_large
top_reassembly_figures_large_DIR    := dv/top
top_reassembly_figures_large_MODULE := test_reassembly_figures_large
top_reassembly_figures_large_FILES  := dv/top/large.f

TESTS += top_reassembly_limits
top_reassembly_limits_TOP    := dmsn_top_small
top_reassembly_limits_DIR    := dv/top
top_reassembly_limits_MODULE := test_reassembly_limits
top_reassembly_limits_FILES  := dv/top/small.f

TESTS += top_reassembly_figures_reordered_large
top_reassembly_figures_reordered_large_TOP    := dmsn_top_large
top_reassembly_figures_reordered_large_DIR    := dv/top
top_reassembly_figures_reordered_large_MODULE := test_reassembly_figures_reordered_large
top_reassembly_figures_reordered_large_FILES  := dv/top/large.f
top_reassembly_figures_reordered_large_PARTS  := line_rate_reordered_1pct

TESTS += top_rate_match
top_rate_match_TOP    := dmsn_top_small
top_rate_match_DIR    := dv/top
top_rate_match_MODULE := test_rate_match
top_rate_match_FILES  := dv/top/small.f
top_rate_match_PARTS  := latency_sweep_seeds_1_to_5 latency_sweep_seeds_6_to_10 \
                         latency_sweep_seeds_11_to_15 latency_sweep_seeds_16_to_20

TESTS += top_rate_match_large
top_rate_match_large_TOP    := dmsn_top_large
top_rate_match_large_DIR    := dv/top
top_rate_match_large_MODULE := test_rate_match_large
top_rate_match_large_FILES  := dv/top/large.f
top_rate_match_large_PARTS  := latency_sweep_seeds_1_to_5 latency_sweep_seeds_6_to_10 \
                               latency_sweep_seeds_11_to_15 latency_sweep_seeds_16_to_20

TESTS += top_rate_match_stream_large
top_rate_match_stream_large_TOP    := dmsn_top_large
top_rate_match_stream_large_DIR    := dv/top
top_rate_match_stream_large_MODULE := test_rate_match_stream_large
top_rate_match_stream_large_FILES  := dv/top/large.f
top_rate_match_stream_large_PARTS  := latency_sweep_seeds_1_to_5 latency_sweep_seeds_6_to_10 \
                                      latency_sweep_seeds_11_to_15

TESTS += top_rate_match_stream
top_rate_match_stream_TOP    := dmsn_top_small
top_rate_match_stream_DIR    := dv/top
top_rate_match_stream_MODULE := test_rate_match_stream
top_rate_match_stream_FILES  := dv/top/small.f
top_rate_match_stream_PARTS  := latency_sweep_seeds_1_to_5 latency_sweep_seeds_6_to_10 \
                                latency_sweep_seeds_11_to_15

TESTS += top_parity
top_parity_TOP    := dmsn_top_small
top_parity_DIR    := dv/top
top_parity_MODULE := test_parity
top_parity_FILES  := dv/top/small.f
top_parity_PARTS  := reset_at_repair_under_traffic \
                     reset_during_repair+repair_meets_set+both_shadows_hard+stuck_filter_bit+flips_during_rebuild+flips_during_swap+flips_during_key_rotation+flips_during_clear

TESTS += top_parity_cache
top_parity_cache_TOP    := dmsn_top_small
top_parity_cache_DIR    := dv/top
top_parity_cache_MODULE := test_parity_cache
top_parity_cache_FILES  := dv/top/small.f
top_parity_cache_PARTS  := lookup_meets_scrub_invalidation+neighbour_lookup_meets_scrub

TESTS += top_parity_random
top_parity_random_TOP    := dmsn_top_small
top_parity_random_DIR    := dv/top
top_parity_random_MODULE := test_parity_random
top_parity_random_FILES  := dv/top/small.f
top_parity_random_SEED   := 31

TESTS += top_parity_random_large
top_parity_random_large_TOP    := dmsn_top_large
top_parity_random_large_DIR    := dv/top
top_parity_random_large_MODULE := test_parity_random_large
top_parity_random_large_FILES  := dv/top/large.f
top_parity_random_large_SEED   := 37
top_parity_random_large_PARTS  := random_flip_resets

TESTS += top_parity_figures
top_parity_figures_TOP    := dmsn_top_small
top_parity_figures_DIR    := dv/top
top_parity_figures_MODULE := test_parity_figures
top_parity_figures_FILES  := dv/top/small.f
top_parity_figures_PARTS  := filter_scrub_full_load cache_scrub_passes line_rate_scrub

TESTS += top_parity_figures_large
top_parity_figures_large_TOP    := dmsn_top_large
top_parity_figures_large_DIR    := dv/top
top_parity_figures_large_MODULE := test_parity_figures_large
top_parity_figures_large_FILES  := dv/top/large.f
top_parity_figures_large_PARTS  := filter_scrub_full_load cache_scrub_passes line_rate_scrub

TESTS += top_channels_large
top_channels_large_TOP    := dmsn_top_large
top_channels_large_DIR    := dv/top
top_channels_large_MODULE := test_channels_large
top_channels_large_FILES  := dv/top/large.f
top_channels_large_SEED   := 43
top_channels_large_PARTS  := lookup_at_install reset_with_fills_in_flight \
                             address_held_on_one_channel+back_to_back_cold_lookups \
                             full_fill_table+ring_reads_meet_fills+error_on_one_channel

TESTS += top_channel_figures_large
top_channel_figures_large_TOP    := dmsn_top_large
top_channel_figures_large_DIR    := dv/top
top_channel_figures_large_MODULE := test_channel_figures_large
top_channel_figures_large_FILES  := dv/top/large.f
top_channel_figures_large_PARTS  := fill_rate_both_channels fill_rate_one_channel

TESTS += top_channel_figures
top_channel_figures_TOP    := dmsn_top_small
top_channel_figures_DIR    := dv/top
top_channel_figures_MODULE := test_channel_figures
top_channel_figures_FILES  := dv/top/small.f

TESTS += top_police
top_police_TOP    := dmsn_top_small
top_police_DIR    := dv/top
top_police_MODULE := test_police
top_police_FILES  := dv/top/small.f

TESTS += top_police_large
top_police_large_TOP    := dmsn_top_large
top_police_large_DIR    := dv/top
top_police_large_MODULE := test_police_large
top_police_large_FILES  := dv/top/large.f

TESTS += top_parity_cache_large
top_parity_cache_large_TOP    := dmsn_top_large
top_parity_cache_large_DIR    := dv/top
top_parity_cache_large_MODULE := test_parity_cache_large
top_parity_cache_large_FILES  := dv/top/large.f

TESTS += top_police_figures
top_police_figures_TOP    := dmsn_top_small
top_police_figures_DIR    := dv/top
top_police_figures_MODULE := test_police_figures
top_police_figures_FILES  := dv/top/small.f
top_police_figures_PARTS  := latency_seeds_1_to_5 latency_seeds_6_to_10 latency_seeds_11_to_15 \
                             latency_seeds_16_to_20 line_rate replay_sixteen_ids

TESTS += top_police_figures_large
top_police_figures_large_TOP    := dmsn_top_large
top_police_figures_large_DIR    := dv/top
top_police_figures_large_MODULE := test_police_figures_large
top_police_figures_large_FILES  := dv/top/large.f

TESTS += top_police_replay_ids_large
top_police_replay_ids_large_TOP    := dmsn_top_large
top_police_replay_ids_large_DIR    := dv/top
top_police_replay_ids_large_MODULE := test_police_replay_ids_large
top_police_replay_ids_large_FILES  := dv/top/large.f

TESTS += top_police_line_rate_large
top_police_line_rate_large_TOP    := dmsn_top_large
top_police_line_rate_large_DIR    := dv/top
top_police_line_rate_large_MODULE := test_police_line_rate_large
top_police_line_rate_large_FILES  := dv/top/large.f

TESTS += top_police_latency_large
top_police_latency_large_TOP    := dmsn_top_large
top_police_latency_large_DIR    := dv/top
top_police_latency_large_MODULE := test_police_latency_large
top_police_latency_large_FILES  := dv/top/large.f
top_police_latency_large_PARTS  := latency_seeds_1_to_5 latency_seeds_6_to_10 \
                                   latency_seeds_11_to_15

TESTS += top_police_latency_stream_large
top_police_latency_stream_large_TOP    := dmsn_top_large
top_police_latency_stream_large_DIR    := dv/top
top_police_latency_stream_large_MODULE := test_police_latency_stream_large
top_police_latency_stream_large_FILES  := dv/top/large.f
top_police_latency_stream_large_PARTS  := latency_seeds_1_to_5 latency_seeds_6_to_10 \
                                          latency_seeds_11_to_15

TESTS += top_reassembly_switch
top_reassembly_switch_TOP    := dmsn_top_small
top_reassembly_switch_DIR    := dv/top
top_reassembly_switch_MODULE := test_reassembly_switch
top_reassembly_switch_FILES  := dv/top/small.f

TESTS += top_reassembly_switch_large
top_reassembly_switch_large_TOP    := dmsn_top_large
top_reassembly_switch_large_DIR    := dv/top
top_reassembly_switch_large_MODULE := test_reassembly_switch
top_reassembly_switch_large_FILES  := dv/top/large.f

TESTS += top_reassembly_switch_off
top_reassembly_switch_off_TOP    := dmsn_top_small
top_reassembly_switch_off_DIR    := dv/top
top_reassembly_switch_off_MODULE := test_reassembly_switch_off
top_reassembly_switch_off_FILES  := dv/top/small.f

TESTS += top_reassembly_switch_off_large
top_reassembly_switch_off_large_TOP    := dmsn_top_large
top_reassembly_switch_off_large_DIR    := dv/top
top_reassembly_switch_off_large_MODULE := test_reassembly_switch_off
top_reassembly_switch_off_large_FILES  := dv/top/large.f
