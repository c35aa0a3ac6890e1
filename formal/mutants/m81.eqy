# ============================================================================
# m81.eqy : mutant 81 against a channel's fill table, layout build
# ============================================================================

# The fill table takes no parameters, so the proof of the module covers the
# table of every channel in the record cache.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache_fills rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_fifo_dual.sv rtl/back/dmsn_cache_fills.sv
prep -top dmsn_cache_fills

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache_fills rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_fifo_dual.sv build/mutants-eqy/m81/dmsn_cache_fills.sv
prep -top dmsn_cache_fills

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
