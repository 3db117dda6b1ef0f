# ----------------------------------------------------------------------------
# macro_grid.tcl : macro pins set between the M5 tracks
# ----------------------------------------------------------------------------

# Runs after macro placement. The macros bring their pins out on M4 at one
# edge. Where an M5 track crosses that pin column, the router may take every
# pin up through a via on the one track, and neighbouring pins then short
# (hrs_mitigate, 503 violations on M4 to M6). Such a macro is moved by less
# than one M5 pitch, so that its pin centres lie half-way between two M5
# tracks and the pins are left on M4. It moves to the side with more room,
# and stays where it is if it would then come within 2 um of another macro.
# Macros that placement sets some 70 nm apart (hrs_window) break the M4
# spacing rule between them when one of them moves closer.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set dbu [$block getDbUnitsPerMicron]
set tracks [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set origin [lindex $tracks 0]
set pitch [expr {[lindex $tracks 1] - $origin}]
set least_gap [expr {2 * $dbu}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# Room on each side, to the nearest macro beside it
proc side_gaps {inst macros} {
  set box [$inst getBBox]
  set left 1e12
  set right 1e12
  foreach other $macros {
    if {$other eq $inst} {
      continue
    }
    set other_box [$other getBBox]
    if {[$other_box yMax] <= [$box yMin] || [$other_box yMin] >= [$box yMax]} {
      continue
    }
    if {[$other_box xMax] <= [$box xMin]} {
      set left [expr {min($left, [$box xMin] - [$other_box xMax])}]
    } elseif {[$other_box xMin] >= [$box xMax]} {
      set right [expr {min($right, [$other_box xMin] - [$box xMax])}]
    }
  }
  return [list $left $right]
}

foreach inst $macros {
  # Column of the first signal pin
  set low ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set box [$iterm getBBox]
      set low [$box xMin]
      set high [$box xMax]
      break
    }
  }
  if {$low eq ""} {
    continue
  }

  # Only a column that a track crosses
  set track [expr {$origin + int(ceil(double($low - $origin) / $pitch)) * $pitch}]
  if {$track > $high} {
    continue
  }

  # Shifts to the right and to the left that centre the column between tracks
  set centre [expr {($low + $high) / 2}]
  set half [expr {$origin + $pitch / 2}]
  set right_shift [expr {($half - $centre) % $pitch}]
  set left_shift [expr {$right_shift - $pitch}]

  lassign [side_gaps $inst $macros] left right
  if {$right - $right_shift >= $left + $left_shift} {
    set shift $right_shift
  } else {
    set shift $left_shift
  }
  if {min($left + $shift, $right - $shift) < $least_gap} {
    puts "macro_grid: [$inst getName] left in place, other macros too close"
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_grid: [$inst getName] moved by $shift"
}
