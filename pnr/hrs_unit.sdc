# ----------------------------------------------------------------------------
# hrs_unit.sdc : layout constraints of one unit at 320 MHz
# ----------------------------------------------------------------------------

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.
# The figures are those of synthesis for a unit, so that layout signs off
# the same budget that synthesis met.

# ============================================================================
# Clock
# ============================================================================

set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Layout builds the clock tree, so its skew is timed. The uncertainty stays
# at the value of synthesis and holds room for jitter.
set_clock_uncertainty -setup 150 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

# ============================================================================
# Port budget
# ============================================================================

# A quarter of the period on each side of a unit port (max), and at least
# the clock-to-output of one flip-flop (min)
set port_max [expr {0.25 * $clock_period}]
set port_min 40

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $port_max -clock clk $data_inputs
set_input_delay -min $port_min -clock clk $data_inputs
set_output_delay -max $port_max -clock clk [all_outputs]
set_output_delay -min $port_min -clock clk [all_outputs]

# ============================================================================
# Reset
# ============================================================================

# rst_n of a unit leaves the reset synchronizer of the top. Unlike in
# synthesis it is not cut here: layout builds its buffer tree, so recovery
# and removal at the clear pins are timed from these delays.
set_input_delay -max $port_max -clock clk [get_ports rst_n]
set_input_delay -min $port_min -clock clk [get_ports rst_n]

# ============================================================================
# Drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
