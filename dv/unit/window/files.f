+define+DMSN_BUILD_SMALL
../../../rtl/dmsn_pkg.sv
../../../rtl/front/dmsn_window.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_window_checker.sv
