# ----------------------------------------------------------------------------
# signoff.tcl : slacks, routing state and size of the routed unit
# ----------------------------------------------------------------------------

# Runs after the final report of the flow, on the extracted parasitics.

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
# output a timed path. The check's report names each gap under a line
# "Warning: There are N ...", one name a line, and any other line stops
# the hook, so that a changed format is not read as no gap. The check
# returns 1 only when it found nothing, which must agree with the count.
set gaps_report $::env(REPORTS_DIR)/signoff_constraints.rpt
file delete -force $gaps_report
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
  -loops -no_clock > $gaps_report]
if {![file exists $gaps_report]} {
  error "signoff.tcl: the constraint check wrote no $gaps_report"
}
set gaps 0
set names_left 0
set channel [open $gaps_report r]
foreach text [split [read $channel] "\n"] {
  if {$names_left == 0 && [regexp {^Warning: There (are|is) ([0-9]+) } $text -> verb count]} {
    incr gaps $count
    set names_left $count
  } elseif {$names_left > 0 && [regexp {^\s+\S+$} $text]} {
    incr names_left -1
  } elseif {$text ne ""} {
    close $channel
    error "signoff.tcl: unread line in $gaps_report: $text"
  }
}
close $channel
if {$names_left > 0} {
  error "signoff.tcl: $gaps_report names fewer gaps than it counts"
}
if {$clean ne [expr {$gaps == 0}]} {
  error "signoff.tcl: the constraint check returned '$clean' with $gaps gaps in $gaps_report"
}

# Port delays read back
# A timer may count a port with any one delay as constrained, so the written
# constraints must also hold all four delays of each port. Each one missing
# is a gap, listed in signoff_port_delays.rpt.
set sdc_copy $::env(REPORTS_DIR)/signoff_constraints.sdc
write_sdc -no_timestamp $sdc_copy
array unset delays
set channel [open $sdc_copy r]
foreach text [split [read $channel] "\n"] {
  if {![regexp {^set_(input|output)_delay } $text]} {
    continue
  }
  if {![regexp {^set_(input|output)_delay .* \[get_ports \{([^\}]*)\}\]$} $text -> direction ports]} {
    close $channel
    error "signoff.tcl: unread line in $sdc_copy: $text"
  }
  set edges {rise fall}
  set limits {min max}
  foreach edge {rise fall} {
    if {[string first " -$edge " $text] >= 0} {
      set edges $edge
    }
  }
  foreach limit {min max} {
    if {[string first " -$limit " $text] >= 0} {
      set limits $limit
    }
  }
  foreach port $ports {
    foreach edge $edges {
      foreach limit $limits {
        set delays($direction,$port,$edge,$limit) 1
      }
    }
  }
}
close $channel

set channel [open $::env(REPORTS_DIR)/signoff_port_delays.rpt w]
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach edge {rise fall} {
      foreach limit {min max} {
        if {![info exists delays($direction,$name,$edge,$limit)]} {
          puts $channel "$direction $name has no $limit $edge delay"
          incr gaps
        }
      }
    }
  }
}
close $channel

# ============================================================================
# Summary
# ============================================================================

set channel [open $::env(REPORTS_DIR)/signoff.txt w]
# Slacks are rounded down, so that one just below zero never reads as zero.
# A corner with no timed path gives the timer's infinite slack.
foreach corner $::env(CORNERS) {
  foreach {kind limit} {setup -max hold -min} {
    set slack [worst_slack $limit -corner $corner]
    if {abs($slack) >= 1e29} {
      error "signoff.tcl: no $kind path is timed at corner $corner"
    }
    puts $channel [format "%s_slack_%s %.1f" $kind $corner [expr {floor($slack * 10.0) / 10.0}]]
  }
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
