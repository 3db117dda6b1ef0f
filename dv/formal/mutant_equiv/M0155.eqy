# ----------------------------------------------------------------------------
# M0155.eqy : hrs_frame_job against its copy with mutant M0155
# ----------------------------------------------------------------------------

# Runs in a folder holding gold/rtl (the design) and gate/rtl (a copy with the
# row applied), both made by the mutant runner.

# The SystemVerilog reader has no $onehot, so the runner writes it out in both
# copies alike before the proof
#rewrite	rtl/hrs_frame_job.sv	$onehot(busy_q)	(busy_q != '0 && (busy_q & (busy_q - 1'b1)) == '0)

[options]
insbuf off

# The row changes a parameter of a synchronizer instance, so the synchronizers
# are flattened into the job sequencer and only the macros stay boxes
[gold]
read_slang -f gold/rtl/hrs_frame.f -G N_CHANNELS=16 --top hrs_frame_job --keep-hierarchy
hierarchy -top hrs_frame_job
blackbox =* hrs_frame_job %d hrs_sync* %d
flatten
prep -top hrs_frame_job
async2sync

[gate]
read_slang -f gate/rtl/hrs_frame.f -G N_CHANNELS=16 --top hrs_frame_job --keep-hierarchy
hierarchy -top hrs_frame_job
blackbox =* hrs_frame_job %d hrs_sync* %d
flatten
prep -top hrs_frame_job
async2sync

# The copy's synchronizer of range_active is two bits wide, so its flops are
# left out of the name match and proved through what they drive
[match hrs_frame_job]
gold-nomatch u_active_sync*
gate-nomatch u_active_sync*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
