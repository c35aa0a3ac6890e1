# ============================================================================
# m89.eqy : mutant 89 against the configuration registers, layout build
# ============================================================================

# The mutant changes the condition of a generate block from two channels to
# one or more, which elaborates the same in every two-channel build. The
# layout build has two channels, as the large build of the row's test does.
# The line is in the configuration registers, which take no parameters, so
# the proof of that module covers its one instance in the register block.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs_config rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv rtl/control/dmsn_regs_config.sv
prep -top dmsn_regs_config

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs_config rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv build/mutants-eqy/m89/dmsn_regs_config.sv
prep -top dmsn_regs_config

[strategy sat]
use sat
depth 2
timeout 60
