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
# the block as its maximum delay. An input is taken to change no sooner than
# the hold margin after the clock edge, and an output must hold that long,
# so its minimum delay is the negative margin. Units laid out apart then meet
# each other's hold checks on the nets between them.
set port_delay_max   500
set port_hold_margin 50
set reset_port       [get_ports rst_n]
set data_inputs      [delete_from_list [all_inputs -no_clocks] $reset_port]

set_input_delay  -max $port_delay_max             -clock clk $data_inputs
set_input_delay  -min $port_hold_margin           -clock clk $data_inputs
set_output_delay -max $port_delay_max             -clock clk [all_outputs]
set_output_delay -min [expr {-$port_hold_margin}] -clock clk [all_outputs]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------
# At the top, rst_n only feeds the synchronizer, whose first stage may go
# metastable by design, so every path from it is false. A unit laid out on
# its own receives the synchronizer's output on rst_n instead, a flop in the
# clock domain, and times it with the budgets of a data input. The unit
# layout sets reset_synchronized to 1 (or DMSN_RESET_SYNCHRONIZED in the
# environment).
if {![info exists ::reset_synchronized]} {
  set ::reset_synchronized 0
  if {[info exists ::env(DMSN_RESET_SYNCHRONIZED)]} {
    set ::reset_synchronized $::env(DMSN_RESET_SYNCHRONIZED)
  }
}
if {$::reset_synchronized} {
  set_input_delay -max $port_delay_max -clock clk $reset_port
  set_input_delay -min $port_hold_margin -clock clk $reset_port
} else {
  set_false_path -from $reset_port
}

# Recovery and removal from the reset to every flop are left untimed before
# placement, because the reset is one unbuffered net until layout builds its
# tree. The layout flow sets time_reset_paths to 1 (or DMSN_TIME_RESET_PATHS
# in the environment) from clock tree synthesis on.
if {![info exists ::time_reset_paths]} {
  set ::time_reset_paths 0
  if {[info exists ::env(DMSN_TIME_RESET_PATHS)]} {
    set ::time_reset_paths $::env(DMSN_TIME_RESET_PATHS)
  }
}
if {!$::time_reset_paths} {
  set_false_path -to [all_registers -async_pins]
}
