# ============================================================================
# m74.eqy : mutant 74 against the registers, layout build
# ============================================================================

# The mutant changes an elaboration check on the counter addresses, which
# holds with either compare for the package's counters, so both sides build
# the same logic.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs.sv
prep -top dmsn_regs

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs rtl/dmsn_pkg.sv rtl/control/dmsn_regs_counters.sv build/mutants-eqy/m74/dmsn_regs.sv
prep -top dmsn_regs

[strategy sat]
use sat
depth 2
timeout 60
