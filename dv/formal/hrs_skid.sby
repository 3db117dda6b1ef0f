# ----------------------------------------------------------------------------
# hrs_skid.sby : skid buffer proof task
# ----------------------------------------------------------------------------

[tasks]
width_8

[options]
timeout 1800
mode prove

# The second -l turns off pdr's anytime schedule, whose wall-clock slices make
# the run depend on the machine's load (Harar-RSP Verification Sheet, 5)
[engines]
abc pdr -l

[script]
read_slang --no-synthesis-define -G WIDTH=8 --top hrs_skid_formal hrs_skid.sv hrs_skid_formal.sv
prep -top hrs_skid_formal
memory_map

[files]
../../rtl/hrs_skid.sv
hrs_skid_formal.sv
