dmsn_reassembly_free_list.sv
dmsn_reassembly_reader.sv
dmsn_reassembly.sv
