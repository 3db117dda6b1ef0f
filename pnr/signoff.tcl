# ----------------------------------------------------------------------------
# signoff.tcl : slacks, routing state and size of the routed unit
# ----------------------------------------------------------------------------

# Runs after the final report of the flow, on the extracted parasitics, and
# writes one "name value" line for each figure to signoff.txt: the slacks at
# each corner, the constraint gaps, the unrouted nets, the routing state and
# the cells and their area.

# ============================================================================
# Figures
# ============================================================================

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Taps, fillers and decaps carry no logic and are left out of the count
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(TAPCELL|FILLER|DECAP)} [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}

# ============================================================================
# Constraint gaps
# ============================================================================

# Every input but the clock needs a rise and a fall delay at both minimum
# and maximum, every output the same, and every register data pin and
# output a timed path. The check names a port that lacks any of the four
# delays (tried on a routed unit whose constraints had lost one port's
# minimum, another's maximum and a third's fall delay) and each untimed end,
# under a line "Warning: There are N ...", whose counts are added up here.
# It returns 1 only when it found nothing, which must agree with the count,
# and any other line of its report stops the hook, so that a changed format
# or a lost report is not read as no gap.
set gaps_report $::env(REPORTS_DIR)/signoff_constraints.rpt
file delete -force $gaps_report
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  > $gaps_report]
if {![file exists $gaps_report]} {
  error "signoff.tcl: the constraint check wrote no $gaps_report"
}
set gaps 0
set channel [open $gaps_report r]
foreach text [split [read $channel] "\n"] {
  if {[regexp {^Warning: There (are|is) ([0-9]+) } $text -> verb count]} {
    incr gaps $count
  } elseif {$text ne "" && ![regexp {^\s+\S} $text]} {
    close $channel
    error "signoff.tcl: unread line in $gaps_report: $text"
  }
}
close $channel
if {$clean ne [expr {$gaps == 0}]} {
  error "signoff.tcl: the constraint check returned '$clean' with $gaps gaps in $gaps_report"
}

# ============================================================================
# Summary
# ============================================================================

set channel [open $::env(REPORTS_DIR)/signoff.txt w]
foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $channel [format "hold_slack_%s %.1f" $corner [worst_slack -min -corner $corner]]
}
puts $channel "constraint_gaps $gaps"
puts $channel "unrouted_nets $unrouted"
puts $channel "routed [design_is_routed]"
puts $channel "cells $cells"
puts $channel [format "area %.1f" $area]
close $channel

# ============================================================================
# Worst paths
# ============================================================================

foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -group_path_count 5 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -format full_clock_expanded > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
