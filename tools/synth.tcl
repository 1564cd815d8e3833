# ==============================================================================
# synth.tcl
# Synthesis of the slice and its reports
# ==============================================================================

# Inputs come from the environment, set by the Makefile:
#   SYN_TOP, SYN_FLIST, SYN_SDC, SYN_OUT, SYN_LIBS (macros last), SYN_DONT_USE,
#   SYN_UNITS (instance names), SYN_THREADS

proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

set top     [env_value SYN_TOP]
set out_dir [env_value SYN_OUT]

# ------------------------------------------------------------------------------
# Libraries
# ------------------------------------------------------------------------------

# The first library sets the time unit, so the cells (ps) come before the macros
foreach lib [env_value SYN_LIBS] {
  read_liberty $lib
}
set_dont_use [env_value SYN_DONT_USE]
set_thread_count [env_value SYN_THREADS]

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------

# File list: +define+NAME lines and one source per line
set defines {}
set sources {}
set list_file [open [env_value SYN_FLIST] r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $line -> names]} {
    foreach name [split $names +] {
      if {$name ne ""} { lappend defines $name }
    }
  } else {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top]
foreach name $defines {
  lappend read_args -define $name
}
read_rtl {*}$read_args {*}$sources
set_reset_inputs i_rst_n
set_design_rules -same_polarity
link_design $top
read_sdc [env_value SYN_SDC]

# ------------------------------------------------------------------------------
# Build
# ------------------------------------------------------------------------------

synthesize
write_netlist $out_dir/$top.v

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------

# Each report goes to standard output behind a "#### report NAME" line, and the
# Makefile splits the log into build/syn/NAME.rpt.
proc section {name} {
  puts "#### report $name"
}

section summary
puts "top              $top"
puts "cells            [llength [get_cells *]]"
puts "macros           [llength [get_cells -filter {is_macro == true} *]]"
puts "worst slack      [worst_slack -max]"
puts "total negative   [total_negative_slack -max]"

section cells
report_cell_usage

section memories
report_memories

section timing
report_wns -max
report_tns -max
report_checks -path_count 20 -format end
report_checks

foreach unit [env_value SYN_UNITS] {
  section timing_$unit
  set ends [get_cells -quiet $unit.*]
  if {[llength $ends] == 0} {
    puts "no cells under $unit"
    continue
  }
  report_checks -to $ends -path_count 10 -format end
  report_checks -to $ends
}
