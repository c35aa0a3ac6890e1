# ============================================================================
# m15.eqy : mutant 15 against the history buffer, layout build
# ============================================================================

[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_history rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_ram_2r1w.sv rtl/back/dmsn_history.sv
prep -top dmsn_history

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_history rtl/dmsn_pkg.sv rtl/common/dmsn_ram_1r1w.sv rtl/common/dmsn_ram_2r1w.sv build/mutants-eqy/m15/dmsn_history.sv
prep -top dmsn_history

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
