# ----------------------------------------------------------------------------
# hrs_cell_buffer.sby : cell buffer half ownership and reachability tasks
# ----------------------------------------------------------------------------

[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40
timeout 1800

# sby starts pdr with its anytime schedule (-l), which gives each output a
# wall-clock slice in turn, so the search and its run time depend on the
# machine's speed and load. The second -l turns the schedule off: pdr then
# proves all outputs together, the same way on every machine.
[engines]
prove: abc pdr -l
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -f rtl/hrs_frame.f --blackboxed-module hrs_ram_sp --blackboxed-module hrs_ram_1r1w --top hrs_cell_buffer_formal hrs_cell_buffer_formal.sv
# The cell, power row and accumulator RAMs are cut, so their read data is free
cutpoint -blackbox
prep -top hrs_cell_buffer_formal
flatten
opt_clean
memory_map

[files]
rtl ../../rtl
hrs_cell_buffer_formal.sv
