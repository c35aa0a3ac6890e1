+define+DMSN_BUILD_LAYOUT
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/front/dmsn_reassembly_free_list.sv
../../../rtl/front/dmsn_reassembly_reader.sv
../../../rtl/front/dmsn_reassembly.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_reassembly_checker.sv
../../../rtl/checkers/dmsn_reassembly_free_list_checker.sv
../../../rtl/checkers/dmsn_reassembly_reader_checker.sv
