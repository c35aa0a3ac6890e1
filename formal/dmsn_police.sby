# ============================================================================
# dmsn_police.sby : policing of the candidate collector, layout build
# ============================================================================

[tasks]
level proved
flag proved
reach cover

[options]
timeout 1200
proved: mode prove
cover: mode cover
reach: depth 16

# The cover task keeps its witness files only
cover: vcd off

[engines]
proved: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D DMSN_BUILD_LAYOUT -D FORMAL --top dmsn_police_harness dmsn_pkg.sv dmsn_hash_pkg.sv dmsn_ram_1r1w.sv dmsn_collector_select.sv dmsn_police.sv dmsn_police_count.sv dmsn_collector.sv dmsn_police_harness.sv
prep -top dmsn_police_harness -flatten

# Window bytes read back are free, because no property looks at a key
cutpoint w:u_collector.u_byte_ram.g_flops.read_data_q
memory_map

level: delete c:police_flag_on_drop
flag: delete c:police_within_level
~cover: chformal -cover -remove
cover: chformal -assert -remove
opt_clean

[files]
../rtl/dmsn_pkg.sv
../rtl/dmsn_hash_pkg.sv
../rtl/common/dmsn_ram_1r1w.sv
../rtl/front/dmsn_collector_select.sv
../rtl/front/dmsn_police.sv
../rtl/front/dmsn_police_count.sv
../rtl/front/dmsn_collector.sv
dmsn_police_harness.sv
