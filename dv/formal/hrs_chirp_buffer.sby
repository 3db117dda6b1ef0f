# ----------------------------------------------------------------------------
# hrs_chirp_buffer.sby : chirp-buffer bank and slot proof task
# ----------------------------------------------------------------------------

[tasks]
small_8

[options]
timeout 1800
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -f rtl/hrs.f -G N_CHANNELS=4 -G N_STREAMS=1 -G N_LANES=1 -G LOG2_NMAX=8 --blackboxed-module hrs_ram_sp --top hrs_chirp_buffer_formal hrs_chirp_buffer_formal.sv
# The bank RAMs are cut, so their read data is free
cutpoint -blackbox
prep -top hrs_chirp_buffer_formal
memory_map

[files]
rtl ../../rtl
hrs_chirp_buffer_formal.sv
