dmsn_history.sv
