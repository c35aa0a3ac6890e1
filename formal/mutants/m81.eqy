# ============================================================================
# m81.eqy : mutant 81 against the record cache, layout build
# ============================================================================

[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_ram_2r1w.sv rtl/common/dmsn_fifo.sv rtl/common/dmsn_fifo_dual.sv rtl/back/dmsn_cache_repair.sv rtl/back/dmsn_cache_report.sv rtl/back/dmsn_cache_scrub.sv rtl/back/dmsn_cache_fills.sv rtl/back/dmsn_cache_waits.sv rtl/back/dmsn_cache_health.sv rtl/back/dmsn_cache.sv
prep -top dmsn_cache

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_cache rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_ram_2r1w.sv rtl/common/dmsn_fifo.sv rtl/common/dmsn_fifo_dual.sv rtl/back/dmsn_cache_repair.sv rtl/back/dmsn_cache_report.sv rtl/back/dmsn_cache_scrub.sv build/mutants-eqy/m81/dmsn_cache_fills.sv rtl/back/dmsn_cache_waits.sv rtl/back/dmsn_cache_health.sv rtl/back/dmsn_cache.sv
prep -top dmsn_cache

[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
