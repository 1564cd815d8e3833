# ==============================================================================
# macro_pin_grid.tcl
# Set macro pin columns between tracks of the layer above
# ==============================================================================

# Run after macro placement. Each macro is moved along x by less than half a
# track pitch, so that the column of its signal pins lies midway between two
# tracks of the routing layer above the pin layer. Where a track crosses the
# column, the router drops vias into the pins, and their enclosures break the
# end-of-line spacing to the supply rails of the macro.

set block [ord::get_db_block]

# ------------------------------------------------------------------------------
# Pin column of a macro
# ------------------------------------------------------------------------------

# Returns {layer x_min x_max}, or an empty list when the signal pins do not
# share one column
proc pin_column {inst} {
  set layer ""
  set x_min ""
  set x_max ""
  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    set box [$iterm getBBox]
    set pin_layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
    if {$layer eq ""} {
      set layer $pin_layer
      set x_min [$box xMin]
      set x_max [$box xMax]
    } elseif {[$pin_layer getName] ne [$layer getName] ||
              [$box xMin] != $x_min || [$box xMax] != $x_max} {
      return {}
    }
  }
  if {$layer eq ""} {
    return {}
  }
  return [list $layer $x_min $x_max]
}

# ------------------------------------------------------------------------------
# Move
# ------------------------------------------------------------------------------

set microns [$block getDbUnitsPerMicron]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set column [pin_column $inst]
  if {$column eq {}} {
    puts "macro_pin_grid: [$inst getName] left in place, pins not in one column"
    continue
  }
  lassign $column layer x_min x_max

  set track_layer [[$layer getUpperLayer] getUpperLayer]
  set tracks [[$block findTrackGrid $track_layer] getGridX]
  set origin [lindex $tracks 0]
  set pitch [expr {[lindex $tracks 1] - $origin}]

  # Offset of the column from the track below it, and the shift to the middle
  set offset [expr {($x_min - $origin) % $pitch}]
  set target [expr {($pitch - ($x_max - $x_min)) / 2}]
  set shift [expr {$target - $offset}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  } elseif {$shift <= -$pitch / 2} {
    set shift [expr {$shift + $pitch}]
  }
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts [format "macro_pin_grid: %s moved %+.3f um, %s pins at %.3f um" \
          [$inst getName] [expr {double($shift) / $microns}] [$layer getName] \
          [expr {double($x_min + $shift) / $microns}]]
}
