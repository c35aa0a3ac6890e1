dmsn_collector_select.sv
dmsn_police.sv
dmsn_police_count.sv
dmsn_collector.sv
