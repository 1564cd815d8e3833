# ==============================================================================
# synth.tcl
# Synthesis of the slice and its reports
# ==============================================================================

# Inputs come from the environment, set by the Makefile:
#   SYN_TOP, SYN_FLIST, SYN_SDC, SYN_OUT, SYN_LIBS (macros last), SYN_DONT_USE,
#   SYN_UNITS (instance names, empty when a unit is the top), SYN_THREADS,
#   and optionally SYN_STAGES and SYN_BLACKBOXES

proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $::env($name)
}

proc env_list {name} {
  if {![info exists ::env($name)]} {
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

# Modules kept as black boxes, when SYN_BLACKBOXES names some
if {[info exists ::env(SYN_BLACKBOXES)]} {
  foreach module $::env(SYN_BLACKBOXES) {
    lappend read_args -blackbox $module
  }
}
read_rtl {*}$read_args {*}$sources
set_reset_inputs i_rst_n
set_design_rules -same_polarity

# Every module keeps its place in the hierarchy for the per-unit figures, while
# logic is still optimised across the borders. The netlist is written flat.
set_keep_hierarchy -all -across
link_design $top
read_sdc [env_value SYN_SDC]

# Wide nets get their buffer trees here, also those that end in logic. Without
# them the reports time single gates that drive whole macro columns or dozens
# of gates, and miss the clock by far on paths that layout would buffer. The
# limit is set here, not in the SDC, so layout repair keeps its own.
set_layout_estimate -figures {pin_trees 4}
set_max_fanout 12 [current_design]

# ------------------------------------------------------------------------------
# Build
# ------------------------------------------------------------------------------

# Stage files for the equivalence check, when SYN_STAGES names a folder
if {[info exists ::env(SYN_STAGES)] && $::env(SYN_STAGES) ne ""} {
  file mkdir $::env(SYN_STAGES)
  synthesize -stages $::env(SYN_STAGES)
} else {
  synthesize
}
write_netlist -flat -paths $out_dir/$top.v

# ------------------------------------------------------------------------------
# Reports
# ------------------------------------------------------------------------------

# Each report goes to standard output behind a "#### report NAME" line, and the
# Makefile splits the log into build/syn/NAME.rpt.
proc section {name} {
  puts "#### report $name"
}

proc unit_cells {unit} {
  return [get_cells -quiet -hierarchical $unit/*]
}

# Worst setup slack over the data pins of the registers and macros of a unit
proc unit_worst {cells} {
  set worst 1e30
  set worst_pin ""
  foreach cell $cells {
    set ref [get_property $cell ref_name]
    if {![get_property $cell is_macro] && ![string match DFF* $ref]} {
      continue
    }
    foreach pin [get_pins -quiet -of_objects $cell -filter {direction == input}] {
      set slack [get_property $pin slack_max]
      if {$slack < $worst} {
        set worst $slack
        set worst_pin [get_full_name $pin]
      }
    }
  }
  return [list $worst $worst_pin]
}

proc macro_mix {cells} {
  set counts [dict create]
  foreach cell $cells {
    if {[get_property $cell is_macro]} {
      dict incr counts [get_property $cell ref_name]
    }
  }
  set mix {}
  foreach name [lsort [dict keys $counts]] {
    lappend mix "[dict get $counts $name] $name"
  }
  return [join $mix ", "]
}

set all_cells [get_cells *]
set macros    [get_cells -filter {is_macro == true} *]

section summary
puts "top              $top"
puts "cells            [llength $all_cells]"
puts "macros           [llength $macros]"
puts "worst slack      [worst_slack -max]"
puts "total negative   [total_negative_slack -max]"
puts ""
puts [format "%-10s  %8s  %10s  %s" unit cells slack "worst end"]
set unit_total 0
foreach unit [env_list SYN_UNITS] {
  set cells [unit_cells $unit]
  incr unit_total [llength $cells]
  lassign [unit_worst $cells] worst worst_pin
  puts [format "%-10s  %8d  %10.1f  %s" $unit [llength $cells] $worst $worst_pin]
}
puts [format "%-10s  %8d" top [expr {[llength $all_cells] - $unit_total}]]

section units
foreach unit [env_list SYN_UNITS] {
  set cells [unit_cells $unit]
  set registers 0
  set buffers   0
  foreach cell $cells {
    if {[string match DFF* [get_property $cell ref_name]]} {
      incr registers
    } elseif {[get_property $cell is_buffer]} {
      incr buffers
    }
  }
  puts "unit             $unit"
  puts "cells            [llength $cells]"
  puts "registers        $registers"
  puts "buffers          $buffers"
  puts "macros           [macro_mix $cells]"
  puts ""
}
puts "slice macros     [macro_mix $all_cells]"

section cells
report_cell_usage

section memories
report_memories

section estimate
report_estimate -path_count 4

# Stage registers of the index functions
section index_stages
foreach stage {stage1_r stage2_r} {
  set ends [get_cells -quiet -hierarchical u_idx/*/$stage*]
  if {[llength $ends] > 0} {
    report_checks -to $ends -path_count 4 -format end
  }
}

# Decision-stage registers loaded from the tag compare, worst endpoint of each
section tag_compare
foreach flag {d_hit_r d_hit_fptr_r d_hit_loc_r d_first_loc_r d_skew1_more_r d_count_tie_r d_conflict_r} {
  set ends [get_cells -quiet -hierarchical u_tag/$flag*]
  if {[llength $ends] > 0} {
    report_checks -to $ends -path_count 1 -format end
  }
}

section timing
report_wns -max
report_tns -max
report_checks -path_count 20 -format end
report_checks

foreach unit [env_list SYN_UNITS] {
  section timing_$unit
  set ends [unit_cells $unit]
  if {[llength $ends] == 0} {
    puts "no cells under $unit"
    continue
  }
  report_checks -to $ends -path_count 10 -format end
  report_checks -to $ends

  section inside_$unit
  report_checks -from $ends -to $ends -path_count 10 -format end
  report_checks -from $ends -to $ends

  section inputs_$unit
  report_checks -from [all_inputs -no_clocks] -to $ends -path_count 10 -format end
}
