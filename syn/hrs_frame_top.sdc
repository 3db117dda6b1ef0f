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

# APB holds address, control and write data from the setup phase through the
# access phase, and the requester samples the read data, ready and error
# only at the end of the access phase, two clocks after these inputs change.
# The read multiplexer from address to read data is combinational, so its
# path is given both clocks. apb_penable stays a one-clock path.
set apb_held [get_ports {apb_psel apb_pwrite apb_paddr* apb_pwdata* apb_pstrb* apb_pprot*}]
set apb_answer [get_ports {apb_prdata* apb_pready apb_pslverr}]
set_multicycle_path 2 -setup -from $apb_held -to $apb_answer
set_multicycle_path 1 -hold -from $apb_held -to $apb_answer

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
