dmsn_ingress.sv
