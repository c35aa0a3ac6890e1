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

# Recovery and removal from the reset synchronizer to every flop are left
# untimed before placement, because the synchronized reset is one unbuffered
# net until layout builds its tree. The layout flow sets time_reset_paths to 1
# (or DMSN_TIME_RESET_PATHS in the environment) from clock tree synthesis on.
if {![info exists ::time_reset_paths]} {
  set ::time_reset_paths 0
  if {[info exists ::env(DMSN_TIME_RESET_PATHS)]} {
    set ::time_reset_paths $::env(DMSN_TIME_RESET_PATHS)
  }
}
if {!$::time_reset_paths} {
  set_false_path -to [all_registers -async_pins]
}
