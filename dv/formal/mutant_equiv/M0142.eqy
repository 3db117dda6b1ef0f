# ----------------------------------------------------------------------------
# M0142.eqy : hrs_estimator against its copy with mutant M0142
# ----------------------------------------------------------------------------

# Runs in a folder holding gold/rtl (the design) and gate/rtl (a copy with the
# row applied), both made by the mutant runner.

[options]
insbuf off

[gold]
read_slang -f gold/rtl/hrs.f -G LOG2_NMAX=11 --top hrs_estimator --keep-hierarchy
hierarchy -top hrs_estimator
blackbox =* hrs_estimator %d
prep -top hrs_estimator
async2sync

[gate]
read_slang -f gate/rtl/hrs.f -G LOG2_NMAX=11 --top hrs_estimator --keep-hierarchy
hierarchy -top hrs_estimator
blackbox =* hrs_estimator %d
prep -top hrs_estimator
async2sync

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
