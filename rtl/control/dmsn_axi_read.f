dmsn_axi_read.sv
