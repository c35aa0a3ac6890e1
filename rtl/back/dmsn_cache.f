dmsn_cache_repair.sv
dmsn_cache_report.sv
dmsn_cache_scrub.sv
dmsn_cache.sv
