+define+DMSN_BUILD_SMALL
../../../rtl/dmsn_pkg.sv
../../../rtl/back/dmsn_compare.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_compare_checker.sv
