# Macro pins off the vertical tracks

# The RAM macros have their signal pins on M4 at one edge, 24 nm wide, and
# their own M4 supply straps end 48 nm from that edge. Where an M5 track
# crosses the pin column, the router drops a VIA45 into the pin, and the via's
# M4 enclosure reaches past the pin into the straps' spacing and end-of-line
# rules. Each macro is therefore moved sideways by the least amount that keeps
# every track of the layer above one unit clear of its pin columns. Rows and
# the supply grid are built after this step and follow the new positions.

set block [ord::get_db_block]
set core [$block getCoreArea]

# Find the vertical track pattern of the layer above a horizontal pin layer
proc upper_tracks {block layer} {
  set tech [[ord::get_db] getTech]
  set upper [$tech findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
  if {$upper eq "NULL" || [$upper getDirection] ne "VERTICAL"} {
    return {}
  }
  set grid [$block findTrackGrid $upper]
  if {$grid eq "NULL" || [$grid getNumGridPatternsX] != 1} {
    return {}
  }
  return [$grid getGridPatternX 0]
}

# Collect the x ranges of signal pins on horizontal layers, in master units
proc pin_columns {master} {
  set columns {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING" || [$layer getDirection] ne "HORIZONTAL"} {
          continue
        }
        dict set columns [list [$layer getName] [$box xMin] [$box xMax]] 1
      }
    }
  }
  return [dict keys $columns]
}

# Check whether a track of the pattern falls within low..high
proc track_within {pattern low high} {
  lassign $pattern origin count step
  set first [expr {max(0, int(ceil(double($low - $origin) / $step)))}]
  set position [expr {$origin + $first * $step}]
  return [expr {$first < $count && $position <= $high}]
}

# Check one shift of an instance against all its pin columns
proc shift_clear {columns patterns x width mirrored shift} {
  foreach column $columns {
    lassign $column layer low high
    if {$mirrored} {
      set placed_low [expr {$x + $width - $high + $shift}]
      set placed_high [expr {$x + $width - $low + $shift}]
    } else {
      set placed_low [expr {$x + $low + $shift}]
      set placed_high [expr {$x + $high + $shift}]
    }
    if {[track_within [dict get $patterns $layer] [expr {$placed_low - 1}] [expr {$placed_high + 1}]]} {
      return 0
    }
  }
  return 1
}

# Check that a moved box stays in the core and clear of the other macros
proc box_free {block core inst x_low y_low x_high y_high} {
  if {$x_low < [$core xMin] || $x_high > [$core xMax]} {
    return 0
  }
  foreach other [$block getInsts] {
    if {$other eq $inst || ![[$other getMaster] isBlock]} {
      continue
    }
    set box [$other getBBox]
    if {$x_low < [$box xMax] && $x_high > [$box xMin] && $y_low < [$box yMax] && $y_high > [$box yMin]} {
      return 0
    }
  }
  return 1
}

# Shift every macro whose pin columns lie under a track
set moved 0
set checked 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }

  # Gather the pin columns and the track patterns above them
  set columns [pin_columns $master]
  set patterns {}
  set usable {}
  foreach column $columns {
    set layer_name [lindex $column 0]
    if {![dict exists $patterns $layer_name]} {
      set layer [[[ord::get_db] getTech] findLayer $layer_name]
      dict set patterns $layer_name [upper_tracks $block $layer]
    }
    if {[llength [dict get $patterns $layer_name]] == 3} {
      lappend usable $column
    }
  }
  if {[llength $usable] == 0} {
    continue
  }
  incr checked

  set orient [$inst getOrient]
  if {$orient ni {R0 MX R180 MY}} {
    puts "macro pins: [$inst getName] is turned ($orient) and is left in place"
    continue
  }
  set mirrored [expr {$orient in {R180 MY}}]
  set box [$inst getBBox]
  set x [$box xMin]
  set width [expr {[$box xMax] - $x}]

  # Try shifts in order of size, alternating sides
  set step [lindex [dict get $patterns [lindex $usable 0 0]] 2]
  set chosen ""
  for {set distance 0} {$distance <= $step && $chosen eq ""} {incr distance} {
    foreach shift [lsort -unique [list $distance [expr {-$distance}]]] {
      if {[shift_clear $usable $patterns $x $width $mirrored $shift]
          && [box_free $block $core $inst [expr {$x + $shift}] [$box yMin] \
                [expr {[$box xMax] + $shift}] [$box yMax]]} {
        set chosen $shift
        break
      }
    }
  }
  if {$chosen eq ""} {
    puts "macro pins: no clear position for [$inst getName] within $step units"
    continue
  }
  if {$chosen == 0} {
    continue
  }

  # Move the macro and keep its placement status
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  lassign [$inst getLocation] location_x location_y
  $inst setLocation [expr {$location_x + $chosen}] $location_y
  $inst setPlacementStatus $status
  incr moved
  puts "macro pins: moved [$inst getName] by $chosen units"
}
puts "macro pins: $moved of $checked macros moved off the tracks above their pins"
