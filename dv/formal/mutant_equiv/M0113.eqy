# ----------------------------------------------------------------------------
# M0113.eqy : hrs_frame_job against its copy with mutant M0113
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

# The copy's quotient can differ from the design's where M is not a multiple
# of T. The divide pipeline, the chirp check and the start stay inside one
# partition, so that the proof sees a quotient taken only at an exact start.
[match hrs_frame_job]
gold-nomatch divide_*
gate-nomatch divide_*
gold-nomatch head_tdm
gate-nomatch head_tdm
gold-nomatch head_ddma
gate-nomatch head_ddma
gold-nomatch head_slots_legal
gate-nomatch head_slots_legal
gold-nomatch head_tdm_chirps_bad
gate-nomatch head_tdm_chirps_bad
gold-nomatch head_causes
gate-nomatch head_causes
gold-nomatch head_pass
gate-nomatch head_pass
gold-nomatch head_start
gate-nomatch head_start
gold-nomatch *start_here
gate-nomatch *start_here

# Every bit of the run records reads the start, so they share one partition
# and the start's cone is solved once
[partition hrs_frame_job]
merge r*_q

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
