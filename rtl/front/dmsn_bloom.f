dmsn_bloom_write.sv
dmsn_bloom_scrub.sv
dmsn_bloom.sv
