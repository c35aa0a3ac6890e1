# ============================================================================
# dmsn_bloom_scrub.sby : filter scrub visits and repair sources, layout build
# ============================================================================

[tasks]
visit unit small proved
visit_layout unit layout induction
visit_array array induction
source unit layout induction
reach unit small cover
reach_array array cover

[options]
~cover: timeout 1200
cover: timeout 1500
proved: mode prove
induction: mode prove
visit_layout: depth 2
visit_array: depth 2
source: depth 4
cover: mode cover
reach: depth 28
reach_array: depth 20
cover: vcd off

[engines]
proved: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The small tasks run with 4 words a segment, so that pdr closes without the
# visit invariants and the covers reach a full pass. The array tasks wrap the
# scrub in dmsn_bloom with every RAM wrapper cut to free read data.
small: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL -G WORD_ADDRESS_BITS=2 --top dmsn_bloom_scrub_harness dmsn_pkg.sv dmsn_bloom_write.sv dmsn_bloom_scrub.sv dmsn_bloom_scrub_formal.sv dmsn_bloom_scrub_harness.sv
layout: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_bloom_scrub_harness dmsn_pkg.sv dmsn_bloom_write.sv dmsn_bloom_scrub.sv dmsn_bloom_scrub_formal.sv dmsn_bloom_scrub_harness.sv
array: read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --blackboxed-module dmsn_ram_1r1w --top dmsn_bloom_array_harness dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_bloom_write.sv dmsn_bloom_scrub.sv dmsn_bloom.sv dmsn_bloom_scrub_formal.sv dmsn_bloom_array_harness.sv
array: cutpoint -blackbox
unit: prep -top dmsn_bloom_scrub_harness -flatten
array: prep -top dmsn_bloom_array_harness -flatten

# The visit bound holds for passes without failures and pauses. The source
# properties take any check result and any shadow contents.
visit: delete c:u_formal.bloom_write_* c:u_formal.bloom_invariant_forward
visit_layout: delete c:u_formal.bloom_write_* c:u_formal.bloom_invariant_forward
visit_array: delete c:u_formal.bloom_write_* c:u_formal.bloom_invariant_forward
source: delete c:u_formal.bloom_scrub_visit c:u_formal.bloom_invariant_visit_* c:bloom_no_failure
~cover: chformal -cover -remove
cover: delete c:bloom_no_failure
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/common/dmsn_ram_2r1w.sv
../rtl/front/dmsn_bloom_write.sv
../rtl/front/dmsn_bloom_scrub.sv
../rtl/front/dmsn_bloom.sv
dmsn_bloom_scrub_formal.sv
dmsn_bloom_scrub_harness.sv
dmsn_bloom_array_harness.sv
