# ----------------------------------------------------------------------------
# hrs_fifo.sby : FIFO proof tasks on flops and on RAM
# ----------------------------------------------------------------------------

[tasks]
flops_4       prove
flops_5       prove
ram_16        prove
ram_16_bit0   prove
ram_16_bit46  prove
ram_16_bit92  prove
ram_16_bit138 prove
ram_16_bit184 prove
ram_16_bit230 prove

[options]
timeout 1800
mode prove

# The second -l turns off pdr's anytime schedule, whose wall-clock slices make
# the run depend on the machine's load (Harar-RSP Verification Sheet, 5)
[engines]
abc pdr -l

# The register-file models sit behind `ifndef SYNTHESIS, which read_slang
# defines unless told not to. Without them the RAM reads back free data.
[script]
flops_4: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=4 -G WIDTH=8 --top hrs_fifo_formal hrs_fifo_formal.sv
flops_5: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=5 -G WIDTH=8 -G ALMOST_FULL=3 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=0 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit0: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h1 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit46: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h400000000000 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit92: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h100000000000000000000000 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit138: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h40000000000000000000000000000000000 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit184: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h10000000000000000000000000000000000000000000000 --top hrs_fifo_formal hrs_fifo_formal.sv
ram_16_bit230: read_slang --no-synthesis-define -f rtl/hrs.f -G DEPTH=16 -G WIDTH=257 -G FILL_LAG=2 -G CHECK_MASK=257'h4000000000000000000000000000000000000000000000000000000000 --top hrs_fifo_formal hrs_fifo_formal.sv
# A register file read port shows x after a cycle without a read. The x
# becomes a free value here, so that no proof leans on a guessed constant.
setundef -anyseq
prep -top hrs_fifo_formal
memory_map

[files]
rtl ../../rtl
hrs_fifo_formal.sv
