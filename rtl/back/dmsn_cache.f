dmsn_cache.sv
