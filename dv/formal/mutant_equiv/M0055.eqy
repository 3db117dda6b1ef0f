# ----------------------------------------------------------------------------
# M0055.eqy : hrs_ref_extract against its copy with mutant M0055
# ----------------------------------------------------------------------------

# Runs in a folder holding gold/rtl (the design) and gate/rtl (a copy with the
# row applied), both made by the mutant runner.

[options]
insbuf off

[gold]
read_slang -f gold/rtl/hrs.f --top hrs_ref_extract --keep-hierarchy
hierarchy -top hrs_ref_extract
blackbox =* hrs_ref_extract %d
prep -top hrs_ref_extract
async2sync

[gate]
read_slang -f gate/rtl/hrs.f --top hrs_ref_extract --keep-hierarchy
hierarchy -top hrs_ref_extract
blackbox =* hrs_ref_extract %d
prep -top hrs_ref_extract
async2sync

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
