# ============================================================================
# m57.sby : mutant 57 against a ghost of the original gap count, small build
# ============================================================================

# In the small build both spacings are two cycles, so the mutant counts 2, 3,
# 0 where the original counts 2, 1, 0. The count is read only by its compare
# with zero, so this job proves from reset that the mutated count is always
# the original count with 1 written as 3. The large build spaces packets by
# one cycle outside reassembly, where the two differ, and its ingress test
# kills the mutant.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D DMSN_BUILD_SMALL --top dmsn_ingress dmsn_pkg.sv dmsn_ram_1r1w.sv dmsn_flow_context.sv dmsn_rate_match.sv dmsn_ingress_police.sv dmsn_ingress_pkg.sv dmsn_ingress_capture.sv dmsn_ingress_hold.sv dmsn_ingress_output.sv dmsn_ingress.sv
hierarchy -top dmsn_ingress
proc
expose dmsn_ingress/gap_q dmsn_ingress/accept dmsn_ingress/in_last
read_verilog -formal -sv gap_ghost.sv
hierarchy -top ingress_gap_ghost
proc
flatten
setundef -undriven -anyseq

[files]
rtl/dmsn_pkg.sv
rtl/common/dmsn_ram_1r1w.sv
rtl/front/dmsn_flow_context.sv
rtl/front/dmsn_rate_match.sv
rtl/front/dmsn_ingress_police.sv
rtl/front/dmsn_ingress_pkg.sv
rtl/front/dmsn_ingress_capture.sv
rtl/front/dmsn_ingress_hold.sv
rtl/front/dmsn_ingress_output.sv
build/mutants-eqy/m57/dmsn_ingress.sv
formal/mutants/gap_ghost.sv
