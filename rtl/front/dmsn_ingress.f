dmsn_flow_context.sv
dmsn_ingress.sv
