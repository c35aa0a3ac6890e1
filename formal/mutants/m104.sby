# ============================================================================
# m104.sby : mutant 104 against a ghost of the collector's policed writes
# ============================================================================

# The mutant sets a tag's policed flag when the tag is freed instead of
# clearing it. The flag is read only by the report header, and the collector
# writes it for every packet between the start and the report. This job
# proves from reset, under that order, that every written flag equals the
# collector's value and that every report reads it, as the original does.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D DMSN_BUILD_SMALL --top dmsn_release dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_fifo.sv dmsn_reorder.sv dmsn_egress.sv dmsn_release.sv
hierarchy -top dmsn_release
proc
expose dmsn_release/policed_q dmsn_release/free_tag_q dmsn_release/egress_reorder_report_done dmsn_release/reorder_egress_report_tag dmsn_release/release_egress_report_policed
read_verilog -formal -sv policed_ghost.sv
hierarchy -top release_policed_ghost
proc
flatten
setundef -undriven -anyseq

[files]
rtl/dmsn_pkg.sv
rtl/common/dmsn_ram_1r1w.sv
rtl/common/dmsn_fifo.sv
rtl/back/dmsn_reorder.sv
rtl/back/dmsn_egress.sv
build/mutants-eqy/m104/dmsn_release.sv
formal/mutants/policed_ghost.sv
