# ============================================================================
# m107.eqy : mutant 107 against the hash unit, layout build
# ============================================================================

# The mutated loop makes one pass more, which reads past the end of the
# increment array and writes past the end of the prefix array. The write is
# dropped and the running sum is not read after the loop. The small build's
# hash unit does not finish reading in the proof's front end, so the proof
# runs on the layout build, whose loop has the same form with fewer classes.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_hash rtl/dmsn_pkg.sv rtl/dmsn_hash_pkg.sv rtl/front/dmsn_hash.sv
prep -top dmsn_hash

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_hash rtl/dmsn_pkg.sv rtl/dmsn_hash_pkg.sv build/mutants-eqy/m107/dmsn_hash.sv
prep -top dmsn_hash

[strategy sat]
use sat
depth 2
timeout 60

[strategy pdr]
use sby
depth 2
engine abc pdr
