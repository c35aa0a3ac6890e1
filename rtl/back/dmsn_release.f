dmsn_release.sv
