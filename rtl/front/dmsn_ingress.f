dmsn_flow_context.sv
dmsn_rate_match.sv
dmsn_ingress_police.sv
dmsn_ingress.sv
