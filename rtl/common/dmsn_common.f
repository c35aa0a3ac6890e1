dmsn_reset_sync.sv
dmsn_ram_1r1w.sv
dmsn_ram_2r1w.sv
dmsn_fifo.sv
dmsn_fifo_dual.sv
