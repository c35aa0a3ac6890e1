# ============================================================================
# m64.sby : mutant 64 against a ghost of the original wait count
# ============================================================================

# The mutant counts the immediate head's wait down from zero instead of up.
# The count is read only by its compare with four, so this job proves from
# reset that the mutated count is always the negated original count, which
# meets four in the same cycles.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_tracker_entries dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_ram_2r1w.sv dmsn_fifo.sv dmsn_tracker_entries.sv
hierarchy -top dmsn_tracker_entries
proc
expose dmsn_tracker_entries/immediate_wait_q dmsn_tracker_entries/immediate_pop dmsn_tracker_entries/immediate_nonempty
read_verilog -formal -sv wait_ghost.sv
hierarchy -top tracker_wait_ghost
proc
flatten
setundef -undriven -anyseq

[files]
rtl/dmsn_pkg.sv
rtl/common/dmsn_ram_1r1w.sv
rtl/common/dmsn_ram_2r1w.sv
rtl/common/dmsn_fifo.sv
build/mutants-eqy/m64/dmsn_tracker_entries.sv
formal/mutants/wait_ghost.sv
