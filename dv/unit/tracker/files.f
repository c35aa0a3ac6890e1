+define+DMSN_BUILD_SMALL
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_ram_2r1w.sv
../../../rtl/back/dmsn_tracker_entries.sv
../../../rtl/back/dmsn_tracker.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_tracker_checker.sv
../../../rtl/checkers/dmsn_tracker_entries_checker.sv
