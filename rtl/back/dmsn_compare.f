dmsn_compare.sv
