dmsn_regs.sv
