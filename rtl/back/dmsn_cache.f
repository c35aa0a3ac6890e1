dmsn_cache_pkg.sv
dmsn_cache_repair.sv
dmsn_cache_report.sv
dmsn_cache_scrub.sv
dmsn_cache_fills.sv
dmsn_cache_waits.sv
dmsn_cache_health.sv
dmsn_cache_arbiter.sv
dmsn_cache_misses.sv
dmsn_cache_answer.sv
dmsn_cache.sv
