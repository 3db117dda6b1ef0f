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

# sby starts pdr with its anytime schedule (-l), which gives each output a
# wall-clock slice in turn, so the search and its run time depend on the
# machine's speed and load. The second -l turns the schedule off: pdr then
# proves all outputs together, the same way on every machine.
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
