# ----------------------------------------------------------------------------
# M0127.eqy : hrs_cell_band against its copy with mutant M0127
# ----------------------------------------------------------------------------

# Runs in a folder holding gold/rtl (the design) and gate/rtl (a copy with the
# row applied), both made by the mutant runner.

[options]
insbuf off

[gold]
read_slang -f gold/rtl/hrs_frame.f --top hrs_cell_band --keep-hierarchy
hierarchy -top hrs_cell_band
blackbox =* hrs_cell_band %d
prep -top hrs_cell_band
async2sync

[gate]
read_slang -f gate/rtl/hrs_frame.f --top hrs_cell_band --keep-hierarchy
hierarchy -top hrs_cell_band
blackbox =* hrs_cell_band %d
prep -top hrs_cell_band
async2sync

# The m stage registers load on other cycles in the copy, and are read only
# when valid_m is set, so they and valid_m stay inside one partition
[match hrs_cell_band]
gold-nomatch *_m
gate-nomatch *_m

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
