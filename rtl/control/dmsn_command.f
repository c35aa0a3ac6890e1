dmsn_command.sv
