# ----------------------------------------------------------------------------
# synth.tcl : gatesyn script for one top or one unit
# ----------------------------------------------------------------------------

# Words are NAME=VALUE: top, sdc, files (a file list), out (the result
# folder), libs (Liberty files, standard cells first and macros last),
# dont_use (cell patterns), params (NAME=VALUE pairs, parted by commas),
# reset (the reset input), threads, effort, stages (a folder for the
# inner stages that guide the equivalence check, none when empty), keep
# (modules that stay whole with the ports of their text, parted by commas)
# and registered (patterns of output ports that must be driven from a
# flip-flop, parted by commas, none when empty).

# ============================================================================
# Arguments
# ============================================================================

set options [dict create params "" dont_use "" reset rst_n threads 1 \
  effort medium stages "" keep "" registered ""]
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> name value]} {
    puts stderr "synth.tcl: word not of the form NAME=VALUE: $word"
    exit 2
  }
  dict set options $name $value
}
foreach name {top sdc files out libs} {
  if {![dict exists $options $name] || [dict get $options $name] eq ""} {
    puts stderr "synth.tcl: $name is not given"
    exit 2
  }
}

set top [dict get $options top]
set out [dict get $options out]

# ============================================================================
# Sources from the file list
# ============================================================================

# A line "-f LIST" reads a nested list, its paths relative to the
# repository root as in the other tools
proc read_file_list {path} {
  set channel [open $path r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line "" line
    set line [string trim $line]
    if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_file_list $nested]
    } elseif {$line ne ""} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

# ============================================================================
# Libraries and design
# ============================================================================

set_thread_count [dict get $options threads]

foreach lib [dict get $options libs] {
  read_liberty $lib
}
foreach pattern [dict get $options dont_use] {
  set_dont_use [get_lib_cells $pattern]
}

set rtl_options [list -top $top -define SYNTHESIS]
foreach param [split [dict get $options params] ","] {
  if {$param ne ""} {
    lappend rtl_options -parameter $param
  }
}
set kept [split [dict get $options keep] ","]
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}
read_rtl {*}$rtl_options {*}[read_file_list [dict get $options files]]

set_design_rules -same_polarity
set_reset_inputs [dict get $options reset]

# ============================================================================
# Constraints
# ============================================================================

read_sdc [dict get $options sdc]

# A run without exactly one clock, or with registers that it does not
# reach, has no timing worth reporting.
if {[llength [all_clocks]] != 1} {
  puts stderr "synth.tcl: expected one clock, found [llength [all_clocks]]"
  exit 1
}

# ============================================================================
# Build and reports
# ============================================================================

set synth_options [list -effort [dict get $options effort]]
if {[dict get $options stages] ne ""} {
  lappend synth_options -stages [dict get $options stages]
}
synthesize {*}$synth_options

report_results > $out/results.rpt
report_estimate > $out/estimate.rpt
report_checks -path_count 5 > $out/paths.rpt
report_checks -path_count 5000 -format end > $out/ends.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
write_netlist $out/netlist.v

# ============================================================================
# Outputs driven from flip-flops
# ============================================================================

# Every path from an input to a registered output is listed, one line for
# each output with its worst input. The false paths from the inputs are taken
# off and a loose maximum delay is set, so that an input without an input
# delay or under a false path is timed too. Paths end at the reset pins of
# the flip-flops, so a reset input that reaches only those lists nothing.
# The header and the closing line let synth.sh tell an empty list from a
# lost one.
if {[dict get $options registered] ne ""} {
  set names {}
  foreach pattern [split [dict get $options registered] ","] {
    set matched 0
    foreach port [all_outputs] {
      if {[string match $pattern [get_full_name $port]]} {
        lappend names [get_full_name $port]
        incr matched
      }
    }
    if {$matched == 0} {
      puts stderr "synth.tcl: no output port matches $pattern"
      exit 1
    }
  }
  set names [lsort -unique $names]
  set checked [get_ports $names]
  set inputs [all_inputs -no_clocks]
  foreach port $inputs {
    unset_path_exceptions -from $port
  }
  set_max_delay 1000000 -from $inputs -to $checked

  set channel [open $out/outputs.rpt w]
  puts $channel "registered outputs of $top"
  puts $channel "ports    [llength $checked]"
  puts $channel "inputs   [llength $inputs]"
  puts $channel "paths"
  close $channel
  report_checks -from $inputs -to $checked -path_count [llength $checked] \
    -format end >> $out/outputs.rpt
  set channel [open $out/outputs.rpt a]
  puts $channel "end of paths"
  close $channel
}
