+define+DMSN_BUILD_LARGE
../../../rtl/dmsn_pkg.sv
-F ../../../rtl/control/dmsn_regs.f
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/checkers/dmsn_regs_checker.sv
../../../rtl/checkers/dmsn_regs_interrupts_checker.sv
../../../rtl/checkers/dmsn_regs_keys_checker.sv
../../../rtl/checkers/dmsn_regs_reassembly_checker.sv
../../../rtl/checkers/dmsn_regs_parity_checker.sv
../../../rtl/checkers/dmsn_regs_police_checker.sv
../../../rtl/checkers/dmsn_regs_cover.sv
../../../rtl/checkers/dmsn_regs_interrupts_cover.sv
../../../rtl/checkers/dmsn_regs_keys_cover.sv
dmsn_regs_tb.sv
