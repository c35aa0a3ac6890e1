dmsn_reorder.sv
dmsn_egress.sv
dmsn_release.sv
