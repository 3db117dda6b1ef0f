# ----------------------------------------------------------------------------
# hrs_regs.sby : queue accesses of the register file over APB
# ----------------------------------------------------------------------------

[tasks]
small prove
cover cover

[options]
timeout 1800
prove: mode prove
cover: mode cover
cover: depth 14

# The second -l turns off pdr's anytime schedule, whose wall-clock slices make
# the run depend on the machine's load (Harar-RSP Verification Sheet, 5)
[engines]
prove: abc pdr -l
cover: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -f rtl/hrs.f -G N_CHANNELS=4 -G N_STREAMS=1 -G N_LANES=1 -G LOG2_NMAX=10 --top hrs_regs_formal hrs_regs_formal.sv
prep -top hrs_regs_formal
memory_map

[files]
rtl ../../rtl
hrs_regs_formal.sv
