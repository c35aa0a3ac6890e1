# ============================================================================
# dmsn_tracker.sby : tracker properties, layout build
# ============================================================================

[tasks]
write_once bounded
write_fields bounded
entry_write bounded
allocate_free bounded
update_owned bounded
lookup_owned bounded
progress
reach

[options]
timeout 600
bounded: mode bmc
write_once: depth 17
write_fields: depth 18
entry_write: depth 14
allocate_free: depth 16
update_owned: depth 15
lookup_owned: depth 14
progress: mode bmc
progress: depth 24
reach: mode cover
reach: depth 16

[engines]
~reach: abc bmc3
reach: smtbmc bitwuzla

[script]
~progress: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
progress: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -D DMSN_FORMAL_PROGRESS --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
prep -top dmsn_tracker_harness -flatten

# Sweep length, bucket rows and stored signature IDs left free
cutpoint w:u_tracker.init_row_q
cutpoint w:u_tracker.u_bucket_table.g_flops.read_data_q
cutpoint w:u_tracker.u_entries.g_bank[*].u_store.g_flops.read_data_q

# One property per task
write_once: delete c:u_formal.tracker_* c:u_formal.tracker_write_once %d
write_fields: delete c:u_formal.tracker_* c:u_formal.tracker_write_fields %d
entry_write: delete c:u_formal.tracker_* c:u_formal.tracker_entry_write %d
allocate_free: delete c:u_formal.tracker_* c:u_formal.tracker_allocate_free %d
update_owned: delete c:u_formal.tracker_* c:u_formal.tracker_update_owned %d
lookup_owned: delete c:u_formal.tracker_* c:u_formal.tracker_lookup_owned %d
progress: delete c:u_formal.tracker_* c:u_formal.tracker_progress %d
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
