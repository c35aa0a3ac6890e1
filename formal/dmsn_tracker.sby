# ============================================================================
# dmsn_tracker.sby : tracker properties, layout build
# ============================================================================

[tasks]
ownership induction
lookups induction
matches induction
progress progress_form
progress_reach progress_form cover
reach cover

[options]
timeout 1200
induction: mode prove
induction: depth 2
progress: mode bmc
progress: depth 24
cover: mode cover
reach: depth 16
progress_reach: depth 16

[engines]
induction: smtbmc bitwuzla
progress: abc bmc3
cover: smtbmc bitwuzla

[script]
~progress_form: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
progress_form: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -D DMSN_FORMAL_PROGRESS --top dmsn_tracker_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_tracker_entries.sv dmsn_tracker.sv dmsn_tracker_formal.sv dmsn_tracker_harness.sv
prep -top dmsn_tracker_harness -flatten

# Sweep length, bucket rows and stored signature IDs left free
cutpoint w:u_tracker.init_row_q
cutpoint w:u_tracker.u_bucket_table.g_flops.read_data_q
cutpoint w:u_tracker.u_entries.g_bank[*].u_store.g_flops.read_data_q

# Slot and ownership properties with the invariants that close their
# induction. The lookup and match properties take the invariants proved in
# the tasks before them as assumptions.
ownership: delete c:u_formal.tracker_entry_write c:u_formal.tracker_lookup_owned
ownership: delete c:tracker_invariant_lookups c:tracker_invariant_matches
lookups: delete c:u_formal.tracker_* c:u_formal.tracker_lookup_owned %d
lookups: delete c:tracker_invariant_matches
lookups: chformal -assert2assume c:tracker_invariant_* c:tracker_invariant_lookups %d
matches: delete c:u_formal.tracker_* c:u_formal.tracker_entry_write %d
matches: chformal -assert2assume c:tracker_invariant_* c:tracker_invariant_matches %d
progress: delete c:u_formal.tracker_* c:u_formal.tracker_progress %d
progress: delete c:tracker_invariant_*
~cover: chformal -cover -remove
reach: chformal -assert2assume c:tracker_invariant_*
progress_reach: delete c:cover_*
cover: chformal -assert -remove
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
