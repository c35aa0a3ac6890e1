# ============================================================================
# dmsn_release.sby : report and release properties, layout build
# ============================================================================

[tasks]
slots induction
reports induction
beats induction
report_slot proved single
capture_order proved single
progress progress_form single
progress_reach progress_form cover
reach cover

[options]
timeout 1200
induction: mode prove
induction: depth 2
proved: mode prove
progress: mode bmc
progress: depth 24
cover: mode cover
reach: depth 20
progress_reach: depth 20

[engines]
induction: smtbmc bitwuzla
proved: abc pdr
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
~progress_form: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_release_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_reorder.sv dmsn_egress.sv dmsn_release.sv dmsn_release_formal.sv dmsn_release_harness.sv
progress_form: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -D DMSN_FORMAL_PROGRESS --top dmsn_release_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_fifo.sv dmsn_ram_1r1w.sv dmsn_reorder.sv dmsn_egress.sv dmsn_release.sv dmsn_release_formal.sv dmsn_release_harness.sv
prep -top dmsn_release_harness -flatten

# Slot properties with the invariants that close their induction. The
# report and beat tasks take the invariants proved before them as
# assumptions and add their own. The other tasks check one property each.
slots: delete c:u_formal.release_report_* c:u_formal.release_capture_order c:u_formal.release_beat_order
slots: delete c:u_formal.release_invariant_reports c:u_formal.release_invariant_tags c:release_invariant_chain
slots: delete c:u_formal.release_invariant_beats c:release_invariant_live
reports: delete c:u_formal.release_* c:u_formal.release_report_order c:u_formal.release_report_packet c:u_formal.release_invariant_* %u %u %d
reports: delete c:u_formal.release_invariant_beats c:release_invariant_live
reports: chformal -assert2assume c:release_invariant_* c:u_formal.release_invariant_* %u c:u_formal.release_invariant_reports c:u_formal.release_invariant_tags c:release_invariant_chain %u %u %d
beats: delete c:u_formal.release_* c:u_formal.release_beat_order c:u_formal.release_invariant_* %u %d
beats: chformal -assert2assume c:release_invariant_* c:u_formal.release_invariant_* %u c:u_formal.release_invariant_beats c:release_invariant_live %u %d
single: delete c:release_invariant_*
report_slot: delete c:u_formal.release_* c:u_formal.release_report_slot %d
capture_order: delete c:u_formal.release_* c:u_formal.release_capture_order %d
progress: delete c:u_formal.release_* c:u_formal.release_*_progress %d
~cover: chformal -cover -remove
reach: chformal -assert2assume c:release_invariant_* c:u_formal.release_invariant_*
progress_reach: delete c:cover_*
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/dmsn_hash_pkg.sv
../rtl/common/dmsn_fifo.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/back/dmsn_reorder.sv
../rtl/back/dmsn_egress.sv
../rtl/back/dmsn_release.sv
dmsn_release_formal.sv
dmsn_release_harness.sv
