# ============================================================================
# m55.eqy : mutant 55 against the rate match, layout build
# ============================================================================

[gold]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_rate_match rtl/dmsn_pkg.sv rtl/front/dmsn_rate_match.sv
prep -top dmsn_rate_match

[gate]
read_slang -D DMSN_BUILD_LAYOUT --top dmsn_rate_match rtl/dmsn_pkg.sv build/mutants-eqy/m55/dmsn_rate_match.sv
prep -top dmsn_rate_match

[strategy sat]
use sat
depth 2
timeout 60
