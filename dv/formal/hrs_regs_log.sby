# ----------------------------------------------------------------------------
# hrs_regs_log.sby : descriptor, completion and error-log queue proof tasks
# ----------------------------------------------------------------------------

# k-induction over the depth below, carried by the wrapper's lemmas; the
# cover task shows that the free inputs reach the cases proved.
[tasks]
full prove
cover cover

[options]
timeout 1800
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -f rtl/hrs.f --top hrs_regs_log_formal hrs_regs_log_formal.sv
prep -top hrs_regs_log_formal
memory_map

[files]
rtl ../../rtl
hrs_regs_log_formal.sv
