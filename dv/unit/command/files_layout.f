+define+DMSN_BUILD_LAYOUT
../../../rtl/dmsn_pkg.sv
../../../rtl/dmsn_hash_pkg.sv
-F ../../../rtl/control/dmsn_command.f
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/checkers/dmsn_command_checker.sv
../../../rtl/checkers/dmsn_command_cover.sv
../../../rtl/checkers/dmsn_command_fetch_checker.sv
../../../rtl/checkers/dmsn_command_rows_checker.sv
dmsn_command_tb.sv
