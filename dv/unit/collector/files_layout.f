+define+DMSN_BUILD_LAYOUT
../../../rtl/dmsn_pkg.sv
../../../rtl/dmsn_hash_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/front/dmsn_collector_select.sv
../../../rtl/front/dmsn_police.sv
../../../rtl/front/dmsn_police_count.sv
../../../rtl/front/dmsn_collector.sv
../../../rtl/checkers/dmsn_collector_checker.sv
../../../rtl/checkers/dmsn_police_checker.sv
