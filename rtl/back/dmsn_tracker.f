dmsn_tracker.sv
