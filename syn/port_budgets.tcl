# ==============================================================================
# port_budgets.tcl
# Budgets of the ports between units
# ==============================================================================

# Run by make budgets in the layout tool, without layout. BUDGET_BUILD holds
# one folder per unit with its netlist, and one for the top with every unit a
# black box. The files are written to syn/budgets.

proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "port_budgets.tcl: $name is not set"
  }
  return $::env($name)
}

set build      [env_value BUDGET_BUILD]
set units      [env_value BUDGET_UNITS]
set rtl        [env_value BUDGET_RTL]
set out_dir    [file join [file dirname [info script]] budgets]
set top        dbl_top

# The slack of a crossing is shared in proportion to the delay on each side
# of the port, with each end of the path counted this much longer, in ps.
# It stands for the port buffers, wires and clock tree that the netlists lack,
# and gives short halves and feed-throughs a share of the slack.
set offset     250

# Budgets are rounded down to this step, in ps, which keeps their order
set step       5

# ------------------------------------------------------------------------------
# Assembled netlist
# ------------------------------------------------------------------------------

foreach lib [env_value BUDGET_LIBS] {
  read_liberty $lib
}
foreach unit $units {
  read_verilog [file join $build $unit $unit.v]
}

# Layout puts a buffer on every port of a unit and wires it to the pin, and
# its timing charges each half with the gap between the late and the early
# clock at the flop that the port delays count from (23 to 29 ps at WC in
# dbl_data). The routed feed-throughs of dbl_data took 40 to 80 ps per port
# for these beyond their logic. The top is therefore timed with a chain of four
# buffers on each unit pin, about 95 ps without wires.
set port_buffer BUFx6f_ASAP7_75t_R
set port_stages 4

# Top with port buffers
set source [open [file join $build $top $top.v] r]
set lines [split [read $source] "\n"]
close $source
set edited {}
set added {}
set instance ""
set buffered_units {}
foreach line $lines {
  if {[regexp {^  (dbl_\w+) (\w+) \($} $line -> module name] && $module in $units} {
    set instance $name
    lappend buffered_units $module
  } elseif {$instance ne "" && [regexp {^  \);} $line]} {
    set instance ""
  } elseif {$instance ne "" && [regexp {^(\s+)\.(\w+)\((.*)\)(,?)$} $line -> indent port expression comma] &&
            $port ni {i_clk i_rst_n}} {
    set bits [split [string trim $expression "{} "] ","]
    set renamed {}
    set index 0
    foreach bit $bits {
      set bit [string trim $bit]
      # Chain from the top net to the unit pin, or back for an output
      set nets [list $bit]
      for {set stage 1} {$stage < $port_stages} {incr stage} {
        lappend nets "pbn_${instance}_${port}_${index}_$stage"
      }
      set wire "pb_${instance}_${port}_$index"
      lappend nets $wire
      foreach net [lrange $nets 1 end] {
        lappend added "  wire $net;"
      }
      for {set stage 0} {$stage < $port_stages} {incr stage} {
        set cell "pbc_${instance}_${port}_${index}_$stage"
        set near [lindex $nets $stage]
        set far [lindex $nets [expr {$stage + 1}]]
        if {[string match i_* $port]} {
          lappend added "  $port_buffer $cell (.A($near), .Y($far));"
        } else {
          lappend added "  $port_buffer $cell (.A($far), .Y($near));"
        }
      }
      lappend renamed $wire
      incr index
    }
    set line "$indent.$port\(\{ [join $renamed {, }] \}\)$comma"
  }
  if {[regexp {^endmodule} $line]} {
    set edited [concat $edited $added]
  }
  lappend edited $line
}
if {[lsort $buffered_units] ne [lsort $units]} {
  error "port_budgets.tcl: port buffers placed on [lsort $buffered_units], not on all of [lsort $units]"
}
set buffered [file join $build $top $top.buffered.v]
set target [open $buffered w]
puts $target [join $edited "\n"]
close $target

read_verilog $buffered
link_design $top
read_sdc [file join [file dirname [info script]] dbl_top.sdc]

set period [get_property [get_clocks i_clk] period]
source [file join [file dirname [info script]] crossings.tcl]

# ------------------------------------------------------------------------------
# Crossings
# ------------------------------------------------------------------------------

# Unit instances of the top and their modules
set unit_of [dict create]
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {$module in $units} {
    dict set unit_of [get_full_name $cell] $module
  }
}

# The outer buffer of a unit pin, and the times on the top side of it
proc border_times {pin} {
  set net [get_nets -of_objects $pin]
  foreach other [get_pins -of_objects $net] {
    if {![get_property $other is_hierarchical]} {
      set buffer [get_cells -of_objects $other]
    }
  }
  set buffer [get_cells [regsub {_[0-9]+$} [get_full_name $buffer] _0]]
  if {[get_property $pin direction] eq "input"} {
    set outer [get_pins -of_objects $buffer -filter "direction == input"]
    return [list [get_property $outer arrival_max] [get_property $outer required_max]]
  }
  set outer [get_pins -of_objects $buffer -filter "direction == output"]
  set border [get_nets -of_objects $outer]
  set loads [get_ports -quiet -of_objects $border]
  foreach load [get_pins -quiet -of_objects $border] {
    if {[get_property $load direction] eq "input"} {
      lappend loads $load
    }
  }
  set required ""
  foreach load $loads {
    set value [get_property $load required_max]
    if {[string is double -strict $value] && abs($value) < 1e20 && ($required eq "" || $value < $required)} {
      set required $value
    }
  }
  return [list [get_property $outer arrival_max] $required]
}

# Budget of one crossing pin: the time after the clock edge at which the
# signal is taken to cross, from its latest arrival and its required time.
# Shares in proportion keep the budgets of a path in its order, so a unit's
# feed-through gets at least its own delay while the path meets the clock.
proc budget {pin} {
  lassign [border_times $pin] arrival required
  if {![string is double -strict $arrival] || abs($arrival) > 1e20 ||
      ![string is double -strict $required] || abs($required) > 1e20} {
    return ""
  }
  set before [expr {$arrival + $::offset}]
  set after [expr {$::period - $required + $::offset}]
  if {$before <= 0 || $after <= 0} {
    return ""
  }
  set value [expr {($::period + 2 * $::offset) * $before / ($before + $after) - $::offset}]
  return [list [expr {int(floor($value / $::step)) * $::step}] $arrival $required]
}

set report [open [file join $build budgets.rpt] w]
puts $report [format "%-44s %10s %10s %10s %8s  %s" pin arrival required slack budget neighbours]

set crossings 0
set open_pins 0
set worst_slack 1e30
set worst_pin ""
foreach instance [lsort [dict keys $unit_of]] {
  set unit [dict get $unit_of $instance]
  set inputs [dict create]
  set outputs [dict create]
  foreach pin [get_pins $instance/*] {
    set name [get_full_name $pin]
    set port [string range $name [string length $instance/] end]
    if {$port in {i_clk i_rst_n}} {
      continue
    }
    set others [lsearch -all -inline -not -exact [neighbours $pin] $instance]
    if {[llength $others] == 0} {
      continue
    }
    set figures [budget $pin]
    if {$figures eq ""} {
      incr open_pins
      puts $report [format "%-44s %10s %10s %10s %8s  %s" $name - - - none [lsort $others]]
      continue
    }
    lassign $figures value arrival required
    set slack [expr {$required - $arrival}]
    if {$slack < $worst_slack} {
      set worst_slack $slack
      set worst_pin $name
    }
    incr crossings
    puts $report [format "%-44s %10.1f %10.1f %10.1f %8d  %s" \
                    $name $arrival $required $slack $value [lsort $others]]
    if {[get_property $pin direction] eq "input"} {
      dict lappend inputs $value $port
    } else {
      dict lappend outputs $value $port
    }
  }

  # One file per unit, ports grouped by budget
  set file [open [file join $out_dir $unit.sdc] w]
  set rule [string repeat = 78]
  puts $file "# $rule\n# $unit.sdc\n# Port budgets of $unit, generated\n# $rule\n"
  puts $file "# Written by syn/port_budgets.tcl (make budgets), do not edit. Each value"
  puts $file "# is the time in ps after the clock edge at which the signal crosses the"
  puts $file "# port, and syn/dbl_top.sdc turns it into port delays. make pnr checks"
  puts $file "# that the RTL below is the one it lays out.\n"
  puts $file "# RTL $rtl\n"
  foreach {kind table} [list budget_inputs $inputs budget_outputs $outputs] {
    puts $file "set $kind {"
    foreach value [lsort -integer [dict keys $table]] {
      puts $file [format "  %4d {%s}" $value [join [lsort -dictionary [dict get $table $value]] " "]]
    }
    puts $file "}\n"
  }
  close $file
}
close $report

puts [format "budgets: %d crossing pins of %d units, %d without a timed path, worst crossing slack %.1f ps at %s" \
        $crossings [dict size $unit_of] $open_pins $worst_slack $worst_pin]
