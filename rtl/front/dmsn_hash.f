dmsn_hash.sv
