dmsn_bloom_write.sv
dmsn_bloom.sv
