dmsn_collector_select.sv
dmsn_collector.sv
