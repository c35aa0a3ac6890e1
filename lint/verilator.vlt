`verilator_config
// The package holds all three build sets, and one build uses one of them
lint_off -rule UNUSEDPARAM -file "*/dmsn_pkg.sv"
// Generated constant tables are read in part by the smaller builds
lint_off -rule UNUSEDPARAM -file "*/dmsn_hash_pkg.sv"
