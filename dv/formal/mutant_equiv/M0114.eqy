# ----------------------------------------------------------------------------
# M0114.eqy : hrs_frame_job against its copy with mutant M0114
# ----------------------------------------------------------------------------

# Runs in a folder holding gold/rtl (the design) and gate/rtl (a copy with the
# row applied), both made by the mutant runner.

# The SystemVerilog reader has no $onehot, so the runner writes it out in both
# copies alike before the proof
#rewrite	rtl/hrs_frame_job.sv	$onehot(busy_q)	(busy_q != '0 && (busy_q & (busy_q - 1'b1)) == '0)

[options]
insbuf off

[gold]
read_slang -f gold/rtl/hrs_frame.f -G N_CHANNELS=16 --top hrs_frame_job --keep-hierarchy
hierarchy -top hrs_frame_job
blackbox =* hrs_frame_job %d
prep -top hrs_frame_job
async2sync

[gate]
read_slang -f gate/rtl/hrs_frame.f -G N_CHANNELS=16 --top hrs_frame_job --keep-hierarchy
hierarchy -top hrs_frame_job
blackbox =* hrs_frame_job %d
prep -top hrs_frame_job
async2sync

# The copy's reciprocal differs, so the divide pipeline stays inside one
# partition up to the quotient and the exact flag
[match hrs_frame_job]
gold-nomatch divide_*
gate-nomatch divide_*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
