# ==============================================================================
# crossings.tcl
# Unit port queries of the assembled slice netlist
# ==============================================================================

# Sourced by port_budgets.tcl and assembled_timing.tcl after the top is linked
# with the units below it. The timer gives a pin of a unit the required time of
# one of its loads only, so required times and slacks are taken from the loads.

# Instances of units that a unit pin reaches over top-level nets and the glue
# cells of the top, in either direction
proc neighbours {pin} {
  set seen_nets [dict create]
  set seen_cells [dict create]
  set found [dict create]
  set queue [list [get_nets -of_objects $pin]]
  while {[llength $queue] > 0} {
    set net [lindex $queue 0]
    set queue [lrange $queue 1 end]
    if {$net eq "" || [dict exists $seen_nets [get_full_name $net]]} {
      continue
    }
    dict set seen_nets [get_full_name $net] 1
    foreach other [get_pins -quiet -of_objects $net] {
      set name [get_full_name $other]
      if {[get_property $other is_hierarchical]} {
        dict set found [lindex [split $name /] 0] 1
        continue
      }
      set cell [get_cells -of_objects $other]
      if {[dict exists $seen_cells [get_full_name $cell]]} {
        continue
      }
      dict set seen_cells [get_full_name $cell] 1
      foreach cell_pin [get_pins -of_objects $cell] {
        lappend queue [get_nets -quiet -of_objects $cell_pin]
      }
    }
  }
  return [dict keys $found]
}

# Cell pins and output ports that a unit pin drives: inside the unit for an
# input, outside it for an output
proc port_loads {pin} {
  set loads {}
  if {[get_property $pin direction] eq "input"} {
    set inside [get_nets -quiet [get_full_name $pin]]
    if {$inside ne ""} {
      foreach load [get_pins -quiet -of_objects $inside] {
        if {![get_property $load is_hierarchical] && [get_property $load direction] eq "input"} {
          lappend loads $load
        }
      }
    }
    return $loads
  }
  set outside [get_nets -of_objects $pin]
  foreach load [get_pins -quiet -of_objects $outside] {
    if {[get_property $load direction] ne "input"} {
      continue
    }
    if {[get_property $load is_hierarchical]} {
      set loads [concat $loads [port_loads $load]]
    } else {
      lappend loads $load
    }
  }
  foreach port [get_ports -quiet -of_objects $outside] {
    if {[get_property $port direction] eq "output"} {
      lappend loads $port
    }
  }
  return $loads
}

# Least of one property over the loads of a unit pin, or "" when none is timed
proc load_least {pin property} {
  set least ""
  foreach load [port_loads $pin] {
    set value [get_property $load $property]
    if {![string is double -strict $value] || abs($value) > 1e20} {
      continue
    }
    if {$least eq "" || $value < $least} {
      set least $value
    }
  }
  return $least
}
