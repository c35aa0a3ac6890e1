# ============================================================================
# m94.eqy : mutant 94 against the registers, layout build
# ============================================================================

# The mutant changes an elaboration check on the two counter banks, which
# holds with either compare for the package's counters, so both sides build
# the same logic. The line is in the register block's top, and both sides
# read its five submodules from the same files, so they are kept as black
# boxes and the proof compares the top's own logic.
[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs --blackboxed-module dmsn_regs_config --blackboxed-module dmsn_regs_interrupts --blackboxed-module dmsn_regs_counters --blackboxed-module dmsn_regs_police --blackboxed-module dmsn_regs_keys rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv rtl/control/dmsn_regs_config.sv rtl/control/dmsn_regs_interrupts.sv rtl/control/dmsn_regs_keys.sv rtl/control/dmsn_regs.sv
prep -top dmsn_regs

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_regs --blackboxed-module dmsn_regs_config --blackboxed-module dmsn_regs_interrupts --blackboxed-module dmsn_regs_counters --blackboxed-module dmsn_regs_police --blackboxed-module dmsn_regs_keys rtl/dmsn_pkg.sv rtl/control/dmsn_regs_pkg.sv rtl/control/dmsn_regs_counters.sv rtl/control/dmsn_regs_police.sv rtl/control/dmsn_regs_config.sv rtl/control/dmsn_regs_interrupts.sv rtl/control/dmsn_regs_keys.sv build/mutants-eqy/m94/dmsn_regs.sv
prep -top dmsn_regs

[strategy sat]
use sat
depth 2
timeout 60
