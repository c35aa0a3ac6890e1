+define+DMSN_BUILD_LARGE
../../../rtl/dmsn_pkg.sv
../../../rtl/common/dmsn_ram_1r1w.sv
../../../rtl/common/dmsn_fifo.sv
../../../rtl/front/dmsn_flow_context.sv
../../../rtl/front/dmsn_rate_match.sv
../../../rtl/front/dmsn_ingress_police.sv
../../../rtl/front/dmsn_ingress_pkg.sv
../../../rtl/front/dmsn_ingress_capture.sv
../../../rtl/front/dmsn_ingress_hold.sv
../../../rtl/front/dmsn_ingress_output.sv
../../../rtl/front/dmsn_ingress.sv
../../../rtl/checkers/dmsn_handshake_checker.sv
../../../rtl/checkers/dmsn_fifo_checker.sv
../../../rtl/checkers/dmsn_rate_match_checker.sv
../../../rtl/checkers/dmsn_ingress_checker.sv
../../../rtl/checkers/dmsn_ingress_police_checker.sv
../../../rtl/checkers/dmsn_ingress_hold_checker.sv
../../../rtl/checkers/dmsn_ingress_stage_copy.sv
../../../rtl/checkers/dmsn_ingress_context_checker.sv
../../../rtl/checkers/dmsn_ingress_rate_checker.sv
