dmsn_bloom.sv
