# ============================================================================
# dmsn_tracker.sby : tracker properties, layout build
# ============================================================================

[tasks]
safety
progress
reach

[options]
timeout 600
safety: mode prove
safety: depth 2
progress: mode bmc
progress: depth 24
reach: mode cover
reach: depth 16

[engines]
safety: smtbmc bitwuzla
progress: abc bmc3
reach: smtbmc bitwuzla

[script]
~progress: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
progress: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -D DMSN_FORMAL_PROGRESS --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
prep -top dmsn_tracker_harness -flatten

# Sweep length, bucket rows and stored signature IDs left free
cutpoint w:u_tracker.init_row_q
cutpoint w:u_tracker.u_bucket_table.g_flops.read_data_q
cutpoint w:u_tracker.u_entries.g_bank[*].u_store.g_flops.read_data_q

# Safety properties with the invariants that close their induction
progress: delete c:u_formal.tracker_* c:u_formal.tracker_progress %d
progress: delete c:tracker_invariant_*
~reach: chformal -cover -remove
reach: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/dmsn_hash_pkg.sv
../rtl/common/dmsn_fifo.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/common/dmsn_ram_2r1w.sv
../rtl/back/dmsn_tracker_entries.sv
../rtl/back/dmsn_tracker.sv
dmsn_tracker_formal.sv
dmsn_tracker_harness.sv
