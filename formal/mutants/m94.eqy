# ============================================================================
# m94.eqy : mutant 94 against the registers, layout build
# ============================================================================

# The mutant changes an elaboration check on the two counter banks, which
# holds with either compare for the package's counters, so both sides build
# the same logic.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv rtl/control/dmsn_regs_config.sv rtl/control/dmsn_regs_interrupts.sv rtl/control/dmsn_regs_keys.sv rtl/control/dmsn_regs.sv
prep -top dmsn_regs

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv rtl/control/dmsn_regs_config.sv rtl/control/dmsn_regs_interrupts.sv rtl/control/dmsn_regs_keys.sv build/mutants-eqy/m94/dmsn_regs.sv
prep -top dmsn_regs

[strategy sat]
use sat
depth 2
timeout 60
