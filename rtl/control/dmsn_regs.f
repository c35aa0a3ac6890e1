dmsn_regs_counters.sv
dmsn_regs_police.sv
dmsn_regs.sv
