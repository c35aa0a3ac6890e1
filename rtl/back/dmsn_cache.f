dmsn_cache_repair.sv
dmsn_cache_report.sv
dmsn_cache_scrub.sv
dmsn_cache_fills.sv
dmsn_cache_waits.sv
dmsn_cache_health.sv
dmsn_cache.sv
