# ============================================================================
# m99.eqy : mutant 99 against the policing counts, small build
# ============================================================================

# The mutant changes an elaboration check on the hits of a beat, which holds
# with either compare in every build (8, 64 and 256 hits against steps of
# 512), so both sides build the same logic. The small build is the one the
# row's test runs.
[gold]
read_slang -D DMSN_BUILD_SMALL --top dmsn_police_count rtl/dmsn_pkg.sv rtl/front/dmsn_police_count.sv
prep -top dmsn_police_count

[gate]
read_slang -D DMSN_BUILD_SMALL --top dmsn_police_count rtl/dmsn_pkg.sv build/mutants-eqy/m99/dmsn_police_count.sv
prep -top dmsn_police_count

[strategy sat]
use sat
depth 2
timeout 60
