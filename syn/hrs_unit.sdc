# ----------------------------------------------------------------------------
# hrs_unit.sdc : timing constraints of one unit run on its own
# ----------------------------------------------------------------------------

# Times are in ps, the time unit of the ASAP7 cell libraries. The clock is the
# one of hrs_top.

# ============================================================================
# Clock
# ============================================================================

set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Jitter and clock-tree skew, as in the constraints of the top
set_clock_uncertainty -setup 150 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

# ============================================================================
# Port budget
# ============================================================================

# A quarter of the period outside each unit port (max), and at least the
# clock-to-output of one flip-flop (min). This times a unit alone. A unit may
# then use 2,194 ps on its side of a port, at an input and an output alike,
# so a path through the output logic of one unit and the input logic of the
# next may take 4,388 ps and still meet both budgets. Budgets compose only
# when the delays on the two sides of a port add up to at least the period
# less the setup uncertainty (1,488 ps each). Paths across unit ports are
# timed in one cycle only by the constraints of the whole top.
set input_max  [expr {0.25 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set port_min   40

# Trial budgets from the environment (UNIT_INPUT_MAX, UNIT_OUTPUT_MAX), so
# that a split of the period between the two sides of a port can be tried
# on a unit without editing this file
if {[info exists ::env(UNIT_INPUT_MAX)]} {
  set input_max $::env(UNIT_INPUT_MAX)
}
if {[info exists ::env(UNIT_OUTPUT_MAX)]} {
  set output_max $::env(UNIT_OUTPUT_MAX)
}

set reset_inputs [get_ports -quiet {rst_n rst_async_n}]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_inputs]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $port_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# In the top rst_n of a unit is the output of the reset synchronizer. It only
# reaches asynchronous clear pins, whose recovery is timed after the reset
# tree is built in layout, so no data path from it is timed here. The
# synchronizer's own input rst_async_n has no relation to the clock.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -max $input_max -clock clk [get_ports rst_n]
  set_input_delay -min $port_min -clock clk [get_ports rst_n]
  set_false_path -from [get_ports rst_n]
}
if {[llength [get_ports -quiet rst_async_n]] > 0} {
  set_false_path -from [get_ports rst_async_n]
}

# ============================================================================
# Drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
