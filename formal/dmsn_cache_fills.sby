# ============================================================================
# dmsn_cache_fills.sby : fill channels and fill ID reuse, layout build
# ============================================================================

[tasks]
channel proved
reuse induction
reach cover

[options]
timeout 1200
proved: mode prove
induction: mode prove
induction: depth 2
cover: mode cover
reach: depth 40

# The cover task keeps its witness files only
cover: vcd off

[engines]
proved: abc pdr
induction: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# Every RAM wrapper is cut, so the cache data, the landing buffers and
# their parity checks read free values in every cycle
read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --blackboxed-module dmsn_ram_1r1w --top dmsn_cache_fills_harness dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_fifo_dual.sv dmsn_cache_pkg.sv dmsn_cache_repair.sv dmsn_cache_report.sv dmsn_cache_scrub.sv dmsn_cache_fills.sv dmsn_cache_waits.sv dmsn_cache_health.sv dmsn_cache_arbiter.sv dmsn_cache_misses.sv dmsn_cache_answer.sv dmsn_cache.sv dmsn_cache_fills_formal.sv dmsn_cache_fills_harness.sv
cutpoint -blackbox
prep -top dmsn_cache_fills_harness -flatten

# The tables become flops, because the solver was slow to give the contents
# of the memories for a trace (minutes for each cover trace)
memory_map

# The channel property closes with pdr alone. The reuse property takes the
# invariants of the harness, proved with it.
channel: delete c:u_formal.cache_fill_id_reuse c:cache_invariant_*
reuse: delete c:u_formal.cache_fill_channel
~cover: chformal -cover -remove
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/common/dmsn_ram_2r1w.sv
../rtl/common/dmsn_fifo_dual.sv
../rtl/back/dmsn_cache_pkg.sv
../rtl/back/dmsn_cache_repair.sv
../rtl/back/dmsn_cache_report.sv
../rtl/back/dmsn_cache_scrub.sv
../rtl/back/dmsn_cache_fills.sv
../rtl/back/dmsn_cache_waits.sv
../rtl/back/dmsn_cache_health.sv
../rtl/back/dmsn_cache_arbiter.sv
../rtl/back/dmsn_cache_misses.sv
../rtl/back/dmsn_cache_answer.sv
../rtl/back/dmsn_cache.sv
dmsn_cache_fills_formal.sv
dmsn_cache_fills_harness.sv
