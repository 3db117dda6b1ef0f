# ----------------------------------------------------------------------------
# hrs_skid.sby : skid buffer proof task
# ----------------------------------------------------------------------------

[tasks]
width_8

[options]
timeout 1800
mode prove

# sby starts pdr with its anytime schedule (-l), which gives each output a
# wall-clock slice in turn, so the search and its run time depend on the
# machine's speed and load. The second -l turns the schedule off: pdr then
# proves all outputs together, the same way on every machine.
[engines]
abc pdr -l

[script]
read_slang --no-synthesis-define -G WIDTH=8 --top hrs_skid_formal hrs_skid.sv hrs_skid_formal.sv
prep -top hrs_skid_formal
memory_map

[files]
../../rtl/hrs_skid.sv
hrs_skid_formal.sv
