# ============================================================================
# m48.sby : mutant 48 masked after reset, layout build
# ============================================================================

# A partitioned eqy run starts from any state, so it cannot see that a
# changed reset value is masked. This job proves the masking terms from reset
# on the mutated copy instead.
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_reassembly dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_fifo.sv dmsn_reassembly_free_list.sv dmsn_reassembly_reader.sv dmsn_reassembly.sv
hierarchy -top dmsn_reassembly
proc
expose dmsn_reassembly/entry_valid_q
read_verilog -formal -sv after_reset.sv
hierarchy -top reassembly_after_reset
proc
flatten
setundef -undriven -anyseq

[files]
rtl/dmsn_pkg.sv
rtl/common/dmsn_ram_1r1w.sv
rtl/common/dmsn_fifo.sv
rtl/front/dmsn_reassembly_free_list.sv
rtl/front/dmsn_reassembly_reader.sv
build/mutants-eqy/m48/dmsn_reassembly.sv
formal/mutants/after_reset.sv
