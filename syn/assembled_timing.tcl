# ==============================================================================
# assembled_timing.tcl
# Timing of the routed units under the slice top
# ==============================================================================

# Run by make pnr-assembly, once per corner. Each unit is its routed netlist
# with its extracted wires, under the top that make budgets synthesized with
# the units as black boxes. The top adds no wires, and its clock tree is taken
# to balance the unit trees (below).

proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "assembled_timing.tcl: $name is not set"
  }
  return $::env($name)
}

set corner   [env_value ASSEMBLY_CORNER]
set units    [env_value ASSEMBLY_UNITS]
set layouts  [env_value ASSEMBLY_LAYOUTS]
set top      dbl_top

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------

define_corners $corner
foreach lib [env_value ASSEMBLY_LIBS] {
  read_liberty $lib
}
foreach unit $units {
  read_verilog [file join $layouts $unit signoff $unit.routed.v]
}
read_verilog [env_value ASSEMBLY_TOP]
link_design $top
read_sdc [file join [file dirname [info script]] dbl_top.sdc]
set_propagated_clock [all_clocks]
source [file join [file dirname [info script]] crossings.tcl]

set instance_of [dict create]
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {$module in $units} {
    dict set instance_of $module [get_full_name $cell]
  }
}
foreach unit $units {
  if {![dict exists $instance_of $unit]} {
    error "assembled_timing.tcl: the top has no instance of $unit"
  }
  read_spef -path [dict get $instance_of $unit] [file join $layouts $unit signoff $unit.routed.spef]
}

# ------------------------------------------------------------------------------
# Unit trees
# ------------------------------------------------------------------------------

# The port budgets count from one flop of each unit, named in its routed
# constraints, and take the neighbours' trees as alike. Here each unit gets a
# clock of its own at the root of its tree, with a source latency that brings
# that flop to the latest of them, as a top tree that balances the units would.
proc reference_pin {unit instance} {
  set file [open [file join $::layouts $unit signoff $unit.routed.sdc] r]
  set text [read $file]
  close $file
  if {![regexp -- {-reference_pin \[get_pins \{([^\}]+)\}\]} $text -> name]} {
    error "assembled_timing.tcl: no reference pin in the constraints of $unit"
  }
  return [get_pins $instance/$name]
}

set period [get_property [get_clocks i_clk] period]
set latency [dict create]
foreach unit $units {
  set instance [dict get $instance_of $unit]
  set roots [get_pins -of_objects [get_nets $instance/i_clk] -filter "direction == input"]
  create_clock -name clk_$unit -period $period $roots
  set_propagated_clock [get_clocks clk_$unit]
  dict set latency $unit [get_property [reference_pin $unit $instance] arrival_max_rise]
}
set latest [tcl::mathfunc::max {*}[dict values $latency]]

puts "#### latency $corner"
foreach unit $units {
  set shift [expr {$latest - [dict get $latency $unit]}]
  set_clock_latency -source $shift [get_clocks clk_$unit]
  puts [format "%-12s tree %8.1f  added %8.1f  %s" $unit [dict get $latency $unit] $shift \
          [get_full_name [reference_pin $unit [dict get $instance_of $unit]]]]
}

# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------

# Paths from and to the slice ports are signed off in the units against the
# clock at the unit's port. Under a top tree they move with its insertion
# delay, so they are left out here.
set_false_path -from [all_inputs -no_clocks]
set_false_path -to [all_outputs]

puts "#### summary $corner"
puts [format "setup worst %s %.2f" $corner [worst_slack -max]]
puts [format "setup total %s %.2f" $corner [total_negative_slack -max]]
puts [format "hold worst %s %.2f" $corner [worst_slack -min]]
puts [format "hold total %s %.2f" $corner [total_negative_slack -min]]

set crossings {}
foreach unit $units {
  set instance [dict get $instance_of $unit]
  foreach pin [get_pins $instance/*] {
    if {[get_property $pin direction] ne "input" || [get_full_name $pin] in [list $instance/i_clk $instance/i_rst_n]} {
      continue
    }
    if {[llength [lsearch -all -inline -not -exact [neighbours $pin] $instance]] > 0} {
      lappend crossings $pin
    }
  }
}

foreach kind {max min} {
  set rows {}
  foreach pin $crossings {
    set slack [load_least $pin slack_$kind]
    if {$slack ne ""} {
      lappend rows [list $slack [get_full_name $pin]]
    }
  }
  set rows [lsort -real -index 0 $rows]
  set check [expr {$kind eq "max" ? "setup" : "hold"}]
  puts "#### crossings_$check $corner"
  puts [format "crossing %s worst %s %.2f over %d pins" $check $corner [lindex $rows 0 0] [llength $rows]]
  foreach row [lrange $rows 0 19] {
    puts [format "%10.2f  %s" {*}$row]
  }
  report_checks -path_delay $kind -through [get_pins [lindex $rows 0 1]]
}

puts "#### setup $corner"
report_checks -path_delay max -group_path_count 10 -format end
report_checks -path_delay max
puts "#### hold $corner"
report_checks -path_delay min -group_path_count 10 -format end
report_checks -path_delay min
