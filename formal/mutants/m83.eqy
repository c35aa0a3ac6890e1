# ============================================================================
# m83.eqy : mutant 83 against the record cache's arbitration, layout build
# ============================================================================

# The line moved with the s0 arbitration into its own module, which takes no
# parameters, so the proof of that module covers its one instance.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache_arbiter rtl/dmsn_pkg.sv rtl/back/dmsn_cache_pkg.sv rtl/back/dmsn_cache_arbiter.sv
prep -top dmsn_cache_arbiter

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache_arbiter rtl/dmsn_pkg.sv rtl/back/dmsn_cache_pkg.sv build/mutants-eqy/m83/dmsn_cache_arbiter.sv
prep -top dmsn_cache_arbiter

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
