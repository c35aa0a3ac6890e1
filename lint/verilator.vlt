`verilator_config
// The package holds all three build sets, and one build uses one of them
lint_off -rule UNUSEDPARAM -file "*/dmsn_pkg.sv"
// Generated constant tables are read in part by the smaller builds
lint_off -rule UNUSEDPARAM -file "*/dmsn_hash_pkg.sv"
// The engine reads only the ring and engine fields of the configuration
lint_off -rule UNUSEDSIGNAL -file "*/dmsn_command.sv" -match "*regs_config*"
// Protection attributes carry no meaning for the register file
lint_off -rule UNUSEDSIGNAL -file "*/dmsn_regs.sv" -match "*s_axil_*prot*"
// Write strobes select the bytes, so the low address bits go unused
lint_off -rule UNUSEDSIGNAL -file "*/dmsn_regs.sv" -match "*s_axil_*addr*"
// End positions of the layout build fit its smaller ring, so the top bits drop
lint_off -rule UNUSEDSIGNAL -file "*/dmsn_history.sv" -match "*window_end_pos_s1*"
// Bound checkers use the asynchronous reset in disable iff clauses
lint_off -rule SYNCASYNCNET -file "*/checkers/*"
// The synchronized reset also feeds the checkers' disable clauses
lint_off -rule SYNCASYNCNET -file "*/dmsn_reset_sync.sv"
// Checkers observe only the fields that their properties name
lint_off -rule UNUSEDSIGNAL -file "*/checkers/*"
