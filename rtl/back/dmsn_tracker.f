dmsn_tracker_entries.sv
dmsn_tracker.sv
