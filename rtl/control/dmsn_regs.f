dmsn_regs_pkg.sv
dmsn_regs_counters.sv
dmsn_regs_police.sv
dmsn_regs_config.sv
dmsn_regs_interrupts.sv
dmsn_regs_keys.sv
dmsn_regs.sv
