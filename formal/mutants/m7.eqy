# ============================================================================
# m7.eqy : mutant 7 against the hash unit, layout build
# ============================================================================

[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_hash rtl/dmsn_pkg.sv rtl/dmsn_hash_pkg.sv rtl/front/dmsn_hash.sv
prep -top dmsn_hash

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_hash rtl/dmsn_pkg.sv rtl/dmsn_hash_pkg.sv build/mutants-eqy/m7/dmsn_hash.sv
prep -top dmsn_hash

# Identical wide shifters can stall the SAT solver, so a partition that runs
# past the timeout goes to PDR, which merges the shared structure first
[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
