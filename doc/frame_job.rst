.. ----------------------------------------------------------------------------
.. frame_job.rst : job sequencer of the frame processor
.. ----------------------------------------------------------------------------

==========================
Harar-RSP Job Sequencer
==========================

:Release: 1.2

1 Design
========

``hrs_frame_job`` takes jobs from the head of the registers' job queue,
checks them, starts them by the start rule, runs the header pass of each
started job, plans its tiles and pushes its completion record. It builds
the rules of the Harar-RSP Frame Processor Interface Datasheet, sections 2,
3.1 and 5, on the boundaries of the Harar-RSP Frame Processor Design,
sections 2.1 and 2.2. It has one parameter, ``N_CHANNELS`` (C).

Two jobs can be in flight. They take chirp-table copies 0 and 1 in turn, and
``job_run[copy]`` holds each job's fields for the rest of the frame
processor. The sequencer is built from the parts below.

====================  =========================================================
part                  contents
====================  =========================================================
head                  checks, start rule, LAST_FRAME and the crossing of the
                      range processor's completion, removal by reject and
                      flush
copies                ``job_run``, in-flight flags, error counts, window banks
                      in use
header pass           request to the fetch, header results, frame exponent
chirp table           used flags and output exponents, two lookup ports
tile plan             tile size G and the tile stream to the fetch
completion            completion record, error records and count events
====================  =========================================================

1.1 Ports
---------

The ports are listed below. The unit boundaries are those of the Harar-RSP
Frame Processor Design, and only the ports outside them are given one by
one.

=========================  =====  ======  =====================================
port                       dir    width   meaning
=========================  =====  ======  =====================================
clk                        in     1       clock
rst_n                      in     1       asynchronous reset, active low, from
                                          the reset synchronizer
range_done_valid           in     1       range processor completion strobe,
                                          to its synchronizer
range_done_number          in     32      its frame number, to the same
                                          synchronizer
range_active               in     1       range processor out of reset, to
                                          its own synchronizer
registers boundary         both           section 2.1 of the design
cube fetch boundary        both           section 2.2 of the design
turn_job_lookup_*          in             section 2.4 of the design
job_turn_lookup_used       out    1       section 2.4 of the design
write_job_*                in             section 2.5 of the design
=========================  =====  ======  =====================================

2 Head of the Queue
===================

2.1 Checks
----------

The head job is checked in every cycle in which the queue is not empty. The
checks and cause bits are those of the interface datasheet, section 2.2,
evaluated from the head fields and, for CHIRPS of a TDM job, from the
divider of section 2.2 below. A job that fails any check is rejected: it
leaves the queue, and its REJECT record, the rejected count event and its
REJECTED completion follow one cycle later (section 6). The next head is
checked in the following cycle.

MODE = 3 sets the MODE cause and is otherwise checked as a plain job. The
slot table check marks, for each slot t below T, bit SLOT_TX[t] of a 16-bit
vector. The entries 0 to T - 1 are a permutation of 0 to T - 1 exactly when
the vector equals the mask of the T lowest bits, because an entry of T or
more sets a bit outside the mask and a repeat leaves a bit of the mask
clear. Entries past T - 1 are not read. WORDS takes V_FFT = T x C in TDM
mode, with T as written, and C otherwise.

2.2 Chirps per slot
-------------------

M_s = M / T of a TDM job is found without a divider, by a reciprocal and a
check, in three pipeline stages that run on the head fields in every cycle.
The stages are listed below.

=====  =============================================================
stage  work
=====  =============================================================
1      M and R = ceil(2^14 / T) from a 13-entry table (0 for T
       outside 1 to 12) registered
2      q = floor(M x R / 2^14), an 11 x 15-bit product, registered
3      q x T == M registered with q
=====  =============================================================

For every M below 2^11 and T of 1 to 12, q equals floor(M / T), so the
check holds exactly when T divides M, and then q = M_s. CHIRPS of a TDM job
with T in 1 to 12 is set when M = 0, the check fails or q > N_D. With T
outside 1 to 12 only M = 0 sets it.

A counter holds the number of cycles the head job has been at the head,
cleared when the queue is empty or the head leaves. The head is held until
it leaves, so the stages see the same job, and stage 3 belongs to it from
the head's third cycle. A TDM job is therefore started or rejected three
cycles after it reaches the head at the earliest. Plain and DDMA jobs do
not use the divider and are decided in the cycle they reach the head, so
their start timing is that of the interface datasheet, section 2.3. Flush
does not wait for the divider.

At the start ``job_run`` takes ``slot_tx`` from the head and
``slot_chirps`` = q for a TDM job and M for the others.

2.3 Start rule
--------------

LAST_FRAME and its valid bit are flops, loaded from the range processor
through the crossing of section 2.4. The head job starts when every
condition below holds:

- it passes its checks and is not being flushed, and for a TDM job its
  divider result is ready (section 2.2),
- WAIT is clear, or the valid bit is set and bit 31 of
  LAST_FRAME - FRAME (modulo 2^32) is zero,
- no job is in flight, or one is in flight and the fetch has reported every
  read of its last tile issued.

The rule reads the registered LAST_FRAME. At the start the job leaves the
queue and its descriptor fields and tile size G are written into
``job_run`` of the next copy, which then stays fixed until the job's
completion record is pushed.

2.4 Range processor completion
------------------------------

``range_active`` and the completion can change between clock edges when
the range processor's reset is asserted, so each passes an instance of
``hrs_sync``, a chain of flops that the sequencer's reset clears. The
stages are listed below.

=====  =========================================  ============================
stage  completion (33 bits)                       ``range_active``
=====  =========================================  ============================
1      first flop of ``u_done_sync``              first flop of
                                                  ``u_active_sync``
2      ``range_done_valid_s2``,                   ``range_active_s2``
       ``range_done_number_s2``
3      ``range_done_valid_s3``,                   none
       ``range_done_number_s3``
=====  =========================================  ============================

Stage 3 is taken into LAST_FRAME and sets the valid bit at the end of its
cycle when ``range_active_s2`` is high in it. The valid bit is cleared at
the end of every cycle with ``range_active_s2`` low, which wins over a
take. No other logic reads the three ports, each stage drives only the
next, and only the take reads stage 3, so a flop of stage 1 that goes
metastable at the edge of a range reset has a whole cycle to resolve
before stage 2 takes it, and that sample is then dropped. The timing at
the ports is that of the interface datasheet, section 2.3, and the
argument that a sample taken at a range reset is never taken into
LAST_FRAME is that of its section 9. ``range_active_s2`` also leaves on
``job_regs_range_active_s2`` for STATUS bit 3.

The reset clears every flop of stages 1 and 2 and the valid bit of stage
3. The number of stage 3 is read only with its valid bit and has no reset.

2.5 Flush
---------

The registers count the jobs queued at a FLUSH write, less a job that
leaves the queue in that cycle, and hold ``regs_job_flush`` high while
that count is nonzero. Each cycle in which it is high, the head job is
removed, and its FLUSHED completion and the flushed count event follow one
cycle later. A job that starts in the cycle of the write is therefore not
removed, and a job pushed after the write is not removed either. Flush has
priority over the checks at the head.

3 Header Pass
=============

3.1 Header results
------------------

From the cycle after the start the sequencer raises ``job_fetch_hdr_valid``
with the job's copy until the fetch takes it. Each header pulse is checked
in its own cycle and its results are registered. One cycle later the chirp
table entry is written and the running results are updated. Chirp k is used
when the burst had no error, word 0 equals FRAME, word 1 bits 15:0 equal k,
PROFILE (word 1 bits 17:16), LOG2N (word 1 bits 23:20), S (word 2 bits 11:0)
and BIN_FIRST (word 3 bits 10:0) equal the job's, and the effective bin
count (word 2 bits 27:16) is at least OFFSET + R. A used chirp updates the
running maximum of L_k + e_k, with L_k from word 13 bits 5:0 and e_k from
word 1 bits 31:24. A missing chirp adds one to the missing count.

3.2 Frame exponent
------------------

Once ``fetch_job_hdr_done`` has been seen and the last header has left the
pipeline, the sequencer writes E_f, the missing count and the all-missing
flag into ``job_run``. The results are listed below.

=============  ==============================================================
result         value
=============  ==============================================================
frame_exp      max(L_k + e_k) - 22 over the used chirps, 0 when none is
               used, saturated to -128 to 127
missing        chirps missing
all_missing    every chirp missing
=============  ==============================================================

E_f lies in -150 to 168 for any header values, and the 8-bit field of
``job_run`` and of the row header cannot hold the ends of that range. The
saturated value is used everywhere, for the shifts too, so the data and the
row exponents stay consistent. With every L_k + e_k below -106 the shifts
are then too small and the tile's saturation takes the excess.

When chirps are missing, a MISSING record with the count goes to the error
log, and the missing count event carries the count in the same cycle.

The range processor's header lists word 13 as reserved (Harar-RSP Interface
Datasheet, section 5.3), so until it writes PEAK_BITS there, L_k reads zero
and E_f falls 22 below the largest e_k. The shifts are then negative and the
tile's saturation clips every word of magnitude 2 or more. The unit test drives
PEAK_BITS directly and does not cover a cube of the range processor.

3.3 Chirp table
---------------

Each copy has a table of 512 entries. The output exponent e_k is kept in a
512 x 8 one-port RAM per copy, behind the project's macro wrapper, so it
maps to one fakeram_512x8 macro. The used flags are kept in flops, 512 per
copy, because both lookup ports can read one copy in the same cycle and the
RAM has one port. A copy's table is written only during its header pass,
when no lookup names that copy. The lookup ports are listed below.

=====================  ======================================================
port                   answer, in the cycle after the request
=====================  ======================================================
fetch lookup           used flag and s_k = E_f - e_k, clamped to -64 to 33
turn lookup            used flag
=====================  ======================================================

A chirp at or past M reads as missing. The fetch port reads the RAM only
with ``fetch_job_lookup_valid``. The turn port has no valid, so it reads the
flags every cycle.

4 Tile Plan
===========

G is the largest multiple of 4 with G x M x C at most the build's tile
half of 2,048 x C words, capped at 64, so G / 4 = min(16, floor(512 / M)).
It is computed at the start without a divider, by comparing M with the
constants floor(512 / q) for q = 1 to 16. The values for some chirp counts
are listed below, and they are the same in both builds.

=======  =====
M        G
=======  =====
1 to 32  64
33       60
64       32
100      20
512      4
=======  =====

After the frame exponent is fixed the sequencer offers tiles to the fetch
in row order. Tile j starts at row jG, holds min(G, R - jG) bins, and the
last tile carries ``last``. A job whose chirps are all missing still
issues every tile.

5 Jobs in Flight
================

A copy is in flight from its start until the cycle its completion record is
pushed. At most two are in flight, and the next start takes the copy after
the last one started. The fetch reports each job's last read with a
one-cycle pulse of ``fetch_job_reads_done``, which the sequencer keeps
until the next start. Read and write error pulses add to the error counts
of their copy, which saturate at 65,535 and are cleared at the copy's
start.

The window bank of each job in flight is shown on ``job_regs_win_claim``.
The bank of a job that starts is shown in its start cycle, and the bank is
released in the cycle after its completion record is pushed. Status bit 0
is high while any job is in flight, and bit 1 from the start of a header
pass until its frame exponent is fixed.

6 Completion
============

Records leave in the order jobs finish. A started job finishes when the
cube writer reports it done, and a rejected or flushed job when it leaves
the queue. No job leaves the queue by reject or flush in a cycle in which
``write_job_done`` is high, so a done job and a removed job never finish in
one cycle, and a reject also waits for a cycle in which the pass gives a
MISSING record. Every record is pushed in the cycle after its job
finished, so the error counts include a write error of the done cycle. The
fields of the record are listed below.

=============  ======================  ======================  ============
field          done                    rejected                flushed
=============  ======================  ======================  ============
ID, FRAME      the job's               the job's               the job's
STATUS         0                       1                       2
CAUSE          0                       check causes            0
ROWS           R                       0                       0
MISSING        chirps missing          0                       0
READ_ERRORS    read error bursts       0                       0
WRITE_ERRORS   write error bursts      0                       0
=============  ======================  ======================  ============

The push of a done job raises the done count event and, when the job asked
for it, ``job_regs_irq_done``. The REJECT and MISSING records and the count
events are registered, so each reaches the registers one cycle after its
event, the REJECT record in the cycle of its completion.

7 Checker
=========

``hrs_frame_job_checker`` is bound to every instance. It asserts that at
most two jobs are in flight, that starts take the copies in turn, that a
copy's descriptor fields hold from its start and its header results from
the end of its header pass until its completion, that each completion
leaves in the cycle after its job finished, that no job starts before its
start rule holds, that the synchronized ``range_active`` equals
``range_active`` of two cycles before and stage 3 the strobe and number of
three cycles before, that LAST_FRAME and its valid bit equal a model of the
crossing built from the ports, that LAST_FRAME changes and the valid bit
rises only in the cycle after a take, that the valid bit is clear in the
cycle after one with ``range_active_s2`` low, that a started job has a MODE
below 3 and, in TDM and
DDMA mode, a legal slot table, that a TDM job leaves the head no earlier
than its third cycle there, that ``slot_chirps`` x T = M with M_s in 1 to
N_D for a TDM copy in flight and ``slot_chirps`` = M otherwise, that the
handshakes with the fetch hold their payload while waiting, and that no
lookup reads a copy during its own header pass.
