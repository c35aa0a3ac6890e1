dmsn_regs_counters.sv
dmsn_regs.sv
