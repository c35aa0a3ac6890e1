# ============================================================================
# dmsn.sdc : clock and port constraints of every build
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
# Times are in picoseconds, the unit of the ASAP7 libraries
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every port except the clock and reset gets a fifth of the period outside
# the block as its maximum delay and a small hold margin as its minimum
set port_delay_max 500
set port_delay_min 50
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay  -max $port_delay_max -clock clk $data_inputs
set_input_delay  -min $port_delay_min -clock clk $data_inputs
set_output_delay -max $port_delay_max -clock clk [all_outputs]
set_output_delay -min $port_delay_min -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# The reset input only feeds the synchronizer, whose first stage may go
# metastable by design
set_false_path -from [get_ports rst_n]
