+define+DMSN_BUILD_LARGE
../../../rtl/dmsn_pkg.sv
../../../rtl/control/dmsn_axi_read.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_axi_read_checker.sv
