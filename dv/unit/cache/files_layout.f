+define+DMSN_BUILD_LAYOUT
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_ram_2r1w.sv
../../../rtl/common/dmsn_fifo_dual.sv
../../../rtl/back/dmsn_cache_pkg.sv
../../../rtl/back/dmsn_cache_repair.sv
../../../rtl/back/dmsn_cache_report.sv
../../../rtl/back/dmsn_cache_scrub.sv
../../../rtl/back/dmsn_cache_fills.sv
../../../rtl/back/dmsn_cache_waits.sv
../../../rtl/back/dmsn_cache_health.sv
../../../rtl/back/dmsn_cache_arbiter.sv
../../../rtl/back/dmsn_cache_misses.sv
../../../rtl/back/dmsn_cache_answer.sv
../../../rtl/back/dmsn_cache.sv
../../../rtl/control/dmsn_axi_read.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_dual_checker.sv
../../../rtl/checkers/dmsn_cache_checker.sv
../../../rtl/checkers/dmsn_cache_live_fills.sv
../../../rtl/checkers/dmsn_cache_fill_checker.sv
../../../rtl/checkers/dmsn_cache_waits_checker.sv
../../../rtl/checkers/dmsn_cache_parity_checker.sv
../../../rtl/checkers/dmsn_cache_health_checker.sv
../../../rtl/checkers/dmsn_axi_read_checker.sv
dmsn_cache_tb.sv
