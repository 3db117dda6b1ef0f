# ----------------------------------------------------------------------------
# hrs_chirp_buffer.sby : chirp-buffer pool, entry and slot proof tasks
# ----------------------------------------------------------------------------

[tasks]
prove
bounded

[options]
prove: mode prove
prove: depth 10
bounded: mode bmc
bounded: depth 24
timeout 1800

[engines]
prove: smtbmc yices
bounded: abc bmc3

[script]
prove: read_slang --no-synthesis-define -f rtl/hrs.f -G N_CHANNELS=4 -G N_STREAMS=1 -G N_LANES=2 -G LOG2_NMAX=3 -G COND_DELAY=2 --blackboxed-module hrs_ram_sp --top hrs_chirp_buffer_formal hrs_chirp_buffer_formal.sv
bounded: read_slang --no-synthesis-define -D CBUF_BOUNDED -f rtl/hrs.f -G N_CHANNELS=4 -G N_STREAMS=1 -G N_LANES=2 -G LOG2_NMAX=3 -G COND_DELAY=2 --blackboxed-module hrs_ram_sp --top hrs_chirp_buffer_formal hrs_chirp_buffer_formal.sv
# The pool RAMs are cut, so their read data is free
cutpoint -blackbox
prep -top hrs_chirp_buffer_formal
memory_map

[files]
rtl ../../rtl
hrs_chirp_buffer_formal.sv
