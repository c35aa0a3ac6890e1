# ============================================================================
# dmsn_bloom_scrub.sby : filter scrub visits and repair sources, layout build
# ============================================================================

[tasks]
visit small proved
source induction
reach small cover

[options]
~cover: timeout 600
cover: timeout 1500
proved: mode prove
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 28
cover: vcd off

[engines]
proved: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The visit and cover tasks run with 4 words a segment, so that pdr closes
# and the covers reach a full pass
small: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -G WORD_ADDRESS_BITS=2 --top dmsn_bloom_scrub_harness dmsn_pkg.sv dmsn_bloom_write.sv dmsn_bloom_scrub.sv dmsn_bloom_scrub_formal.sv dmsn_bloom_scrub_harness.sv
~small: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_bloom_scrub_harness dmsn_pkg.sv dmsn_bloom_write.sv dmsn_bloom_scrub.sv dmsn_bloom_scrub_formal.sv dmsn_bloom_scrub_harness.sv
prep -top dmsn_bloom_scrub_harness -flatten

# The visit bound holds for passes without failures. The source properties
# take any check result and any shadow contents.
visit: delete c:u_formal.bloom_write_* c:u_formal.bloom_invariant_*
source: delete c:u_formal.bloom_scrub_visit c:bloom_no_failure
~cover: chformal -cover -remove
cover: delete c:bloom_no_failure
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/front/dmsn_bloom_write.sv
../rtl/front/dmsn_bloom_scrub.sv
dmsn_bloom_scrub_formal.sv
dmsn_bloom_scrub_harness.sv
