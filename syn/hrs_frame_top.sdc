# ----------------------------------------------------------------------------
# hrs_frame_top.sdc : timing constraints of hrs_frame_top at 320 MHz
# ----------------------------------------------------------------------------

# Times are in ps, the time unit of the ASAP7 cell libraries, which are read
# first and so set the units of every command below.

# ============================================================================
# Clock
# ============================================================================

set clock_period 3125

create_clock -name clk -period $clock_period [get_ports clk]

# Synthesis times an ideal clock. The setup uncertainty (5% of the period)
# holds room for clock jitter and the skew that the clock tree adds, and the
# hold uncertainty for the skew alone.
set_clock_uncertainty -setup 150 [get_clocks clk]
set_clock_uncertainty -hold 30 [get_clocks clk]

# ============================================================================
# Port budget
# ============================================================================

# Every port meets a register of the neighbouring block, the range processor
# included. The logic outside takes at most 40% of the period (max), and at
# least the clock-to-output of one flip-flop (min), on both inputs and
# outputs.
set input_max  [expr {0.40 * $clock_period}]
set input_min  40
set output_max [expr {0.40 * $clock_period}]
set output_min 40

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ============================================================================
# Host bus
# ============================================================================

# No APB path gets a second clock. The register file decodes copies of the
# address, direction and strobes taken before the access phase, so its read
# multiplexer starts from flops, and an APB input reaches the read data,
# ready and error only through the gates that qualify them with the phase.

# ============================================================================
# Range processor
# ============================================================================

# range_active falls with the range processor's reset at any time, and only
# the first flip-flop of its synchronizer reads it. Its rise leaves the range
# processor's reset synchronizer on clk, so the port keeps the input delays
# above and is not cut. range_done_valid and range_done_number leave flops of
# the range processor on clk and reach only the first stage of their own
# synchronizer, so they are ordinary inputs too. They change without a clock
# only when a range reset clears them, and a completion sampled at that edge
# is dropped because the synchronized range_active is low when it is used.

# ============================================================================
# Reset
# ============================================================================

# rst_n only clears the two flip-flops of the reset synchronizer, whose
# release is retimed to clk, so no path from the port is timed. The
# synchronized reset that leaves them is a timed net.
set_input_delay -max $input_max -clock clk [get_ports rst_n]
set_input_delay -min $input_min -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# ============================================================================
# Drive and load
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]
