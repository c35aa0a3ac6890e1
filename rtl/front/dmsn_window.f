dmsn_window.sv
