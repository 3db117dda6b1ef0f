# ----------------------------------------------------------------------------
# macro_columns.tcl : memory macros packed in columns, back to back
# ----------------------------------------------------------------------------

# Runs before the macro placer, which then leaves the locked macros where
# they are. The macros bring every pin out on M4 at one side edge, so two
# columns stand back to back with their pins facing outward, and every
# channel between two pairs of columns carries the pins of the two columns
# beside it. The macros are taken in the order of their instance names, so
# that the tiles of one RAM stay together.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]

# ============================================================================
# Spacing
# ============================================================================

# Room from the core edge for the supply ring and a row of cells
set edge_gap [expr {round(5.0 * $dbu)}]

# Between stacked macros, four rows of the platform
set stack_gap [expr {round(1.08 * $dbu)}]

# Between the two columns of a pair. macro_grid.tcl moves a macro only where
# 2 um remain beside it, so the pair is set a little further apart.
set pair_gap [expr {round(3.0 * $dbu)}]

# Narrowest channel that still takes the pins of two columns and the cells
# that drive them
set least_channel [expr {round(8.0 * $dbu)}]

# ============================================================================
# Columns
# ============================================================================

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
if {[llength $macros] == 0} {
  puts "macro_columns: no macro"
  return
}
set macros [lsort -dictionary -index 0 $macros]

set column_height [expr {[$core dy] - 2 * $edge_gap}]
set columns {}
set column {}
set height 0
foreach entry $macros {
  set inst [lindex $entry 1]
  set macro_height [[$inst getMaster] getHeight]
  if {$macro_height > $column_height} {
    error "macro_columns: [$inst getName] is taller than the core"
  }
  if {[llength $column] > 0 && $height + $stack_gap + $macro_height > $column_height} {
    lappend columns [list $height $column]
    set column {}
    set height 0
  }
  if {[llength $column] > 0} {
    incr height $stack_gap
  }
  lappend column $inst
  incr height $macro_height
}
lappend columns [list $height $column]

# Widest macro of each column
set widths {}
foreach entry $columns {
  set width 0
  foreach inst [lindex $entry 1] {
    set width [expr {max($width, [[$inst getMaster] getWidth])}]
  }
  lappend widths $width
}

# ============================================================================
# Channels
# ============================================================================

# Every pair of columns has a channel on its left, and the last one a
# channel on its right too. The space left over is shared among them.
set column_count [llength $columns]
set pairs [expr {($column_count + 1) / 2}]
set used [expr {($column_count / 2) * $pair_gap}]
foreach width $widths {
  incr used $width
}
set channel [expr {([$core dx] - 2 * $edge_gap - $used) / ($pairs + 1)}]
if {$channel < $least_channel} {
  error [format "macro_columns: %d columns of macros leave channels of %.2f um, under %.2f um" \
    $column_count [expr {double($channel) / $dbu}] [expr {double($least_channel) / $dbu}]]
}

# ============================================================================
# Placement
# ============================================================================

# The first column of a pair keeps its pins on the left, the second is
# mirrored so that its pins face right. Each column is centred in height.
# The placer moves each macro by less than a track, so that its M4 pins lie
# on M4 tracks, and the router otherwise finds no access point on them.
set x [expr {[$core xMin] + $edge_gap + $channel}]
for {set index 0} {$index < $column_count} {incr index} {
  lassign [lindex $columns $index] height column
  set width [lindex $widths $index]
  set second [expr {$index % 2}]
  set orient [expr {$second ? "MY" : "R0"}]
  set y [expr {[$core yMin] + $edge_gap + ($column_height - $height) / 2}]
  foreach inst $column {
    set master [$inst getMaster]
    set left [expr {$second ? $x + $width - [$master getWidth] : $x}]
    place_macro -macro_name [$inst getName] -orientation $orient \
      -location [list [expr {double($left) / $dbu}] [expr {double($y) / $dbu}]]
    $inst setPlacementStatus LOCKED
    set y [expr {$y + [$master getHeight] + $stack_gap}]
  }
  set x [expr {$x + $width + ($second ? $channel : $pair_gap)}]
}

puts [format "macro_columns: %d macros in %d columns, channels of %.2f um" \
  [llength $macros] $column_count [expr {double($channel) / $dbu}]]
