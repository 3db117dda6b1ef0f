# ----------------------------------------------------------------------------
# hrs_skid.sby : skid buffer proof task
# ----------------------------------------------------------------------------

[tasks]
width_8

[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -G WIDTH=8 --top hrs_skid_formal hrs_skid.sv hrs_skid_formal.sv
prep -top hrs_skid_formal
memory_map

[files]
../../rtl/hrs_skid.sv
hrs_skid_formal.sv
