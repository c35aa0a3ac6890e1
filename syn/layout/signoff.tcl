# ============================================================================
# signoff.tcl : routed nets and slack per corner of the final layout
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------
# Fillers, taps and decaps are left out, as in the final netlist
set physical [find_physical_only_masters]
set cells 0
set macros 0
set area 0.0
set dbu [[$block getTech] getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical [$master getName]] >= 0} {
    continue
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
}
puts $report [format "cells %d macros %d area %.1f" $cells $macros $area]

# ----------------------------------------------------------------------------
# Routed nets
# ----------------------------------------------------------------------------
# A signal net with two or more pins counts as routed when it carries a wire
set routed 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $report "nets routed $routed unrouted $unrouted"
puts $report "wiring faults [check_wiring]"

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
# Recovery and removal are the checks of the asynchronous path group. A corner
# with no path in it has the reset untimed, which the layout report refuses.
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  set reset {}
  foreach delay {max min} {
    set paths [find_timing_paths -path_group asynchronous -corner $corner -path_delay $delay]
    if {[llength $paths]} {
      lappend reset [format %.1f [get_property [lindex $paths 0] slack]]
    } else {
      lappend reset untimed
    }
  }
  puts $report [format "corner %s setup %.1f hold %.1f recovery %s removal %s" \
    $corner $setup $hold {*}$reset]
}

# ----------------------------------------------------------------------------
# Hold of the port paths
# ----------------------------------------------------------------------------
# Neighbouring units rely on these, because no check spans two units. The
# paths come one per path group, so the worst is taken over all of them.
foreach corner $::env(CORNERS) {
  set ports {}
  foreach {side pins} [list -from [all_inputs -no_clocks] -to [all_outputs]] {
    set slacks {}
    foreach path [find_timing_paths $side $pins -corner $corner -path_delay min] {
      lappend slacks [get_property $path slack]
    }
    if {[llength $slacks]} {
      lappend ports [format %.1f [tcl::mathfunc::min {*}$slacks]]
    } else {
      lappend ports untimed
    }
  }
  puts $report [format "ports %s input hold %s output hold %s" $corner {*}$ports]
}

close $report
