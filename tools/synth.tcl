# ============================================================================
# synth.tcl : gatesyn synthesis of one build at the slow corner
# ============================================================================

# Run as: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR [NAME=VALUE ..]
# where the last words set parameters of the top module
if {[llength $argv] < 4} {
  error "usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR \[NAME=VALUE ..\]"
}
set parameters [lassign $argv top file_list sdc_file out_dir]
foreach parameter $parameters {
  if {![regexp {^\w+=\S+$} $parameter]} {
    error "parameter not of the form NAME=VALUE: $parameter"
  }
}
file mkdir $out_dir

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
# Reads a simulator file list: sources, +define+NAME, and -F lists whose paths
# count from their own folder
proc read_file_list {path defines_name sources_name} {
  upvar 1 $defines_name defines $sources_name sources
  set folder [file dirname $path]
  set channel [open $path r]
  set words {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  close $channel

  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach name [split [string trimright $names +] +] {
        lappend defines $name
      }
    } elseif {$word eq "-F" || $word eq "-f"} {
      incr index
      read_file_list [file join $folder [lindex $words $index]] defines sources
    } elseif {[string match {[-+]*} $word]} {
      error "$path: unsupported file list entry $word"
    } else {
      lappend sources [file join $folder $word]
    }
  }
}

set defines {DMSN_MACROS}
set sources {}
read_file_list $file_list defines sources

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------
# Slow corner, regular threshold voltage; the macros come last because the
# first library sets the units
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libraries {}
foreach pattern {
  asap7sc7p5t_AO_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_*.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib
  fakeregfile_64x64.lib
  fakeregfile_128x64.lib
  fakeram7_256x32.lib
} {
  set found [glob -nocomplain -directory $lib_dir $pattern]
  if {[llength $found] != 1} {
    error "expected one library for $pattern in $lib_dir, found [llength $found]"
  }
  lappend libraries [lindex $found 0]
}
foreach library $libraries {
  read_liberty $library
}

# The platform's own dont-use list
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

# The record cache's tag store (CACHE_SETS x CACHE_WAYS tags, 8,192 bits in
# the large build) is built from flops on purpose: both lookup lanes compare
# all four ways of their set in the cycle of the lookup, which a one-port
# macro with a registered read cannot serve. The limit is raised to exactly
# that size so that any other array over the default still stops the run.
set_memory_limit 8192

# Registers store the value of the RTL, never its complement, so that the
# equivalence check can pair them by name
set_design_rules -same_polarity
set_reset_inputs rst_n

set read_options [list -top $top]
foreach name $defines {
  lappend read_options -define $name
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Synthesis and reports
# ----------------------------------------------------------------------------
synthesize

write_netlist $out_dir/$top.v
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 40 > $out_dir/checks.txt

# Worst paths into every unit below u_top and into the output ports
set units {}
foreach cell [get_cells u_top.*] {
  if {[regexp {^u_top\.([^.]+)\.} [get_full_name $cell] -> unit]} {
    dict set units $unit 1
  }
}
set unit_report $out_dir/checks_by_unit.txt
file delete $unit_report
foreach unit [lsort [dict keys $units]] {
  report_checks -path_count 3 -to [get_cells u_top.$unit.*] >> $unit_report
}
report_checks -path_count 3 -to [all_outputs] >> $unit_report
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
