dmsn_collector.sv
