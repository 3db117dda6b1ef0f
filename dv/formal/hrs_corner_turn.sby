# ----------------------------------------------------------------------------
# hrs_corner_turn.sby : corner turn tile-half proof and reachability tasks
# ----------------------------------------------------------------------------

[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 40
timeout 1800

# The second -l turns off pdr's anytime schedule, whose wall-clock slices make
# the run depend on the machine's load (Harar-RSP Verification Sheet, 5)
[engines]
prove: abc pdr -l
reach: smtbmc yices

[script]
read_slang --no-synthesis-define -f rtl/hrs_frame.f --blackboxed-module hrs_ram_sp --top hrs_corner_turn_formal hrs_corner_turn_formal.sv
# The tile RAMs are cut, so their read data is free
cutpoint -blackbox
prep -top hrs_corner_turn_formal
flatten
opt_clean
memory_map

[files]
rtl ../../rtl
hrs_corner_turn_formal.sv
