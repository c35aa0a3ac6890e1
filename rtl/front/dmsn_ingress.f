dmsn_flow_context.sv
dmsn_rate_match.sv
dmsn_ingress_police.sv
dmsn_ingress_pkg.sv
dmsn_ingress_capture.sv
dmsn_ingress_hold.sv
dmsn_ingress_output.sv
dmsn_ingress.sv
