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

# A quarter of the period outside each unit port (max), and at least the
# clock-to-output of one flip-flop (min), as in synthesis. This leaves a unit
# 2,194 ps on its side of a port, so a path through two units joined at a
# port may take 4,388 ps and pass both layouts. The layout of a unit
# therefore signs off no path across its ports.
set port_max [expr {0.25 * $clock_period}]
set port_min 40

# In the top the registers on the far side of a port hang on the same clock
# tree as the unit. The port delays are therefore taken from the clock pin of
# one flip-flop of the unit rather than from the clock root, which is the
# same before the tree is built. From the root, a unit with a tree of 300 ps
# showed hold misses of that size at every input and had its inputs padded
# with hold buffers.
set clock_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    set clock_reference $pin
    break
  }
}
if {$clock_reference eq ""} {
  error "hrs_unit.sdc: no flip-flop to take the port delays from"
}

set reset_inputs [get_ports -quiet {rst_n rst_async_n}]
set data_inputs [delete_from_list [all_inputs -no_clocks] $reset_inputs]

foreach {command ports} [list set_input_delay $data_inputs set_output_delay [all_outputs]] {
  $command -max $port_max -clock clk -reference_pin $clock_reference $ports
  $command -min $port_min -clock clk -reference_pin $clock_reference $ports
}

# ============================================================================
# Reset
# ============================================================================

# rst_n of a unit leaves the reset synchronizer of the top. Unlike in
# synthesis it is not cut here: layout builds its buffer tree, so recovery
# and removal at the clear pins are timed from these delays.
if {[llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -max $port_max -clock clk -reference_pin $clock_reference [get_ports rst_n]
  set_input_delay -min $port_min -clock clk -reference_pin $clock_reference [get_ports rst_n]
}

# rst_async_n, the input of the reset synchronizer itself, changes at any
# time, and its two flip-flops retime only its release, so it is cut. It
# still takes both port delays, since the sign-off's constraint check asks
# them of every input but the clock, and the false path leaves it untimed.
if {[llength [get_ports -quiet rst_async_n]] > 0} {
  set_input_delay -max $port_max -clock clk -reference_pin $clock_reference [get_ports rst_async_n]
  set_input_delay -min $port_min -clock clk -reference_pin $clock_reference [get_ports rst_async_n]
  set_false_path -from [get_ports rst_async_n]
}

# ============================================================================
# Host bus
# ============================================================================

# The APB ports of the range processor's register file are ports of its
# top, whose host holds address, control and write data from the setup phase
# through the access phase and samples the answer only at the end of the
# access phase. They get the same two-clock path as in the constraints of
# synthesis of that top. The frame processor's register file has the same
# ports, but its top times them in one cycle, so it gets no exception.
set apb_held [get_ports -quiet {apb_psel apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set apb_answer [get_ports -quiet {apb_prdata* apb_pready apb_pslverr}]
if {[current_design] eq "hrs_regs" && [llength $apb_held] > 0 && [llength $apb_answer] > 0} {
  set_multicycle_path 2 -setup -from $apb_held -to $apb_answer
  set_multicycle_path 1 -hold -from $apb_held -to $apb_answer
}

# ============================================================================
# Drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
