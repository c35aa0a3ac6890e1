+define+DMSN_BUILD_LARGE
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/back/dmsn_reorder.sv
../../../rtl/back/dmsn_egress.sv
../../../rtl/back/dmsn_release.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_release_checker.sv
../../../rtl/checkers/dmsn_reorder_checker.sv
../../../rtl/checkers/dmsn_egress_checker.sv
