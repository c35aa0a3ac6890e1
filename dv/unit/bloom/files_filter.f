+define+DMSN_BUILD_SMALL
../../../rtl/dmsn_pkg.sv
../../../rtl/dmsn_hash_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_ram_2r1w.sv
../../../rtl/front/dmsn_hash.sv
../../../rtl/front/dmsn_bloom_write.sv
../../../rtl/front/dmsn_bloom_scrub.sv
../../../rtl/front/dmsn_bloom.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_hash_checker.sv
../../../rtl/checkers/dmsn_bloom_write_checker.sv
../../../rtl/checkers/dmsn_bloom_probe_checker.sv
../../../rtl/checkers/dmsn_bloom_scrub_checker.sv
../../../rtl/checkers/dmsn_bloom_repair_checker.sv
../../../rtl/checkers/dmsn_bloom_parity_ghost.sv
../../../rtl/checkers/dmsn_bloom_parity_checker.sv
dmsn_filter_tb.sv
