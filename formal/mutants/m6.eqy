# ============================================================================
# m6.eqy : mutant 6 against the window builder, layout build
# ============================================================================

[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_window rtl/dmsn_pkg.sv rtl/front/dmsn_window.sv
prep -top dmsn_window

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_window rtl/dmsn_pkg.sv build/mutants-eqy/m6/dmsn_window.sv
prep -top dmsn_window

# Identical wide shifters can stall the SAT solver, so a partition that runs
# past the timeout goes to PDR, which merges the shared structure first
[strategy sat]
use sat
depth 2
timeout 20

[strategy pdr]
use sby
depth 2
engine abc pdr
