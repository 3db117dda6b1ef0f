# ----------------------------------------------------------------------------
# macro_grid.tcl : macro pins set between the M5 tracks
# ----------------------------------------------------------------------------

# Runs after macro placement. The macros bring their pins out on M4 at the
# macro edge, three M4 tracks apart. Where an M5 track crosses the pin
# column, the router takes every pin up through a via on that one track, and
# neighbouring pins then short and break the end-of-line rules on M4 to M6
# (hrs_mitigate, 503 violations). Each macro is moved by less than one M5
# pitch, so that its pin centres lie half-way between two M5 tracks and the
# pins are left on M4.

set block [ord::get_db_block]
set tech [[ord::get_db] getTech]
set xs [[$block findTrackGrid [$tech findLayer M5]] getGridX]
set origin [lindex $xs 0]
set pitch [expr {[lindex $xs 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # First signal pin on M4
  set centre ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    set centre [expr {([$box xMin] + [$box xMax]) / 2}]
    break
  }
  if {$centre eq ""} {
    continue
  }

  # Nearest point half-way between tracks
  set half [expr {$origin + $pitch / 2}]
  set target [expr {$half + round(double($centre - $half) / $pitch) * $pitch}]
  set shift [expr {$target - $centre}]
  if {$shift == 0} {
    continue
  }

  lassign [$inst getLocation] x y
  set status [$inst getPlacementStatus]
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_grid: [$inst getName] moved by $shift"
}
