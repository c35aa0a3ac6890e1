+define+DMSN_BUILD_LARGE
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_ram_2r1w.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/back/dmsn_history.sv
../../../rtl/checkers/dmsn_history_checker.sv
