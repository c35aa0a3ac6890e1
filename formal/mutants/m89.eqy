# ============================================================================
# m89.eqy : mutant 89 against the registers, layout build
# ============================================================================

# The mutant changes the condition of a generate block from two channels to
# one or more, which elaborates the same in every two-channel build. The
# layout build has two channels, as the large build of the row's test does.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv rtl/control/dmsn_regs.sv
prep -top dmsn_regs

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv build/mutants-eqy/m89/dmsn_regs.sv
prep -top dmsn_regs

[strategy sat]
use sat
depth 2
timeout 60
