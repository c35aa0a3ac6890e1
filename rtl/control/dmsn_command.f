dmsn_command_pkg.sv
dmsn_command_hash.sv
dmsn_command_fetch.sv
dmsn_command_filter.sv
dmsn_command_rows.sv
dmsn_command.sv
