.. ----------------------------------------------------------------------------
.. frontend.rst : front end of Harar-RSP
.. ----------------------------------------------------------------------------

===========================
Harar-RSP Front End
===========================

:Release: 1.2

1 Design
========

Each stream enters through ``hrs_ingest``, which registers the accepted beat
and its clip flags (stage s1). ``hrs_chirp_timing`` sees every stream's s1
beat and returns its tag (store, sample index, frame parity, reference valid,
and in the field named bank the low bit of the chirp's entry) in the same
cycle. The beat and tag then pass through ``hrs_condition``, which takes
exactly COND_LATENCY (6) cycles, and are written into the sample pool of
``hrs_chirp_buffer``. The buffer reads closed chirps in close order, one
channel group per block, into the back end and holds the four back-end
slots.

The sequencer pulses are registered once in chirp timing, so a pulse and a
beat that meet at the ports also meet at s1. All events of one cycle are
handled in the order of the interface specification (Harar-RSP Interface
Datasheet, sequencer pulses): close, frame start, open.

2 Units
=======

2.1 Ingest
----------

``s_axis_tready`` is a flop released by reset. It rises on the first clock
edge with ``rst_n`` high and stays high until the next reset. A beat offered
in the cycle before that edge sets ``ingest_regs_wait``. The clip flag of a
lane is formed on the raw sample with the active CLIP_LEVEL. Lane 4 is kept
only where HAS_REF is set and reads zero otherwise.

2.2 Chirp timing
----------------

The unit holds the frame state (number, descriptor, COUNT, chirps opened and
dropped) and the state of the one open chirp. The chirp state is listed below.

==================  ===========================================================
state               use
==================  ===========================================================
delivered[x]        beats of stream x since the open, saturating at 65535
seen[x]             stream x has delivered a beat
age                 cycles since the open, saturating, for LATE and TIMEOUT
skew age            cycles since the first beat of any stream
guard               cycles since every stream delivered S beats
late, skew, tlast   per-stream flags
clip, ref_clip      clipped samples at beats 0 to S-1, stored or not
==================  ===========================================================

A beat of stream x in an open chirp carries index delivered[x], or 0 in the
cycle of the open. It is stored when the index is below S and the chirp has a
chirp-buffer entry. A beat at or above S is a long beat. A beat while no chirp is open is
discarded and, with ENABLE set, counted as stray.

The active registers change on the clock edge that ends the cycle of
``timing_frame_start``. A chirp opened in that cycle must use the new values,
so its record, coefficients and timing settings are taken one cycle after the
open. In that cycle the settings come straight from the register ports, and
from then on from the unit's own copy. ``timing_cbuf_open`` is therefore
asserted one cycle after the open, and the entry and drop decision are made
in the cycle of the open. Beat 0 is always below S, so its store decision does
not need S. Its ``tlast`` check is made one cycle later.

The close conditions are evaluated on the state before the cycle's beats.
A beat in the cycle of a close never belongs to the closing chirp. The guard
closes the chirp in the cycle CLOSE_GUARD + 1 after the one in which the last
stream delivered beat S-1, so each of the CLOSE_GUARD cycles in between can
carry a long beat. The timeout closes it when age reaches CLOSE_TIMEOUT
(a value of 0 acts as 1). A stream is LATE when it has no beat in the cycles
0 to LATE_WINDOW after the open. A stream is skewed when its first beat comes
more than SKEW_WINDOW cycles after the first beat of any stream.

Frame ends are sent to the output DMA one a cycle. An end caused by a frame
pulse is sent one cycle after the pulse, with the open chirp closed in that
cycle. A frame that ends while one of its stored chirps is open (COUNT
reached at that chirp's open, or ENABLE falling) holds its end until the
chirp closes or is dropped by overrun, because an overrun still changes the
frame's dropped count. The end is sent one cycle after that, and a COUNT end
whose chirp was dropped at open is therefore sent two cycles after the open,
so that both ends of a frame pulse and chirp pulse in one cycle go out in
frame order.

A chirp is dropped at open with the first code that applies, in the order
NO_DESC, OVER_COUNT, DROPPED. A frame ended by ENABLE falling is marked
stopped until the next frame pulse, and every chirp opened in a stopped frame
is NO_DESC whatever its number, because the frame's descriptor is closed. A
frame ended by reaching COUNT is not stopped, so its later chirps are
OVER_COUNT with detail COUNT.

A frame start takes a descriptor (``timing_desc_take``) only when the
descriptor queue is not empty and ``dma_timing_frames_full`` is low. When
descriptors are queued but the output DMA's frame table is full, the frame
runs without a descriptor, its chirps are NO_DESC with detail 1 and
``timing_regs_frame_full`` pulses for CNT_FRAME_FULL. The same take signal
pops the descriptor queue and fills the frame table, so the three cannot
disagree.

``cbuf_timing_overrun`` drops the chirp that is open in its cycle, which
may be the cycle in which the chirp closes. The chirp must hold a chirp-buffer
entry and must not have been dropped already, which the bound checker
asserts. The chirp is then counted in CNT_DROPPED and in its frame's dropped
count, raises DROPPED, and is logged at its close as DROPPED with detail 1.
Its later beats are tagged not to be stored, and its close still goes to the
chirp buffer. A drop at open in the same cycle as an overrun is counted in
that cycle and the overrun in the next.

The estimator sees every chirp on the outputs listed below, which follow the
chirp-buffer outputs of the same name.

=========================  ===================================================
output                     value
=========================  ===================================================
timing_est_open            one cycle after the open, dropped chirps included
timing_est_open_dropped    dropped at open
timing_est_open_entry      chirp-buffer entry (the bank, zero-extended)
timing_est_open_rec        record, as ``timing_cbuf_open_rec``
timing_est_open_profile    profile's active registers in that cycle
timing_est_open_seed       profile's active seed coefficients in that cycle
timing_est_close           one cycle after the close, every chirp
timing_est_close_flags     final flags, as ``timing_cbuf_close_flags``
=========================  ===================================================

2.3 Error records
-----------------

At its close a chirp leaves a snapshot of its flags in a four-entry queue.
The snapshot is walked one record a cycle in code order, one record a stream
where the source is a stream. Stray and input-wait runs are logged from
per-stream pending bits when no chirp records are waiting. Records enter an
eight-entry queue in front of the log port, which holds a record until
``regs_timing_err_ready``.

A chirp that closes while the four snapshots are taken loses all its
records, unless the oldest snapshot leaves the queue in that cycle, and a
stray or input-wait run whose stream still has a record pending loses its
record. The snapshot queue and the record queue both take a push in the
cycle of their pop. The number lost in a cycle is sent on
``timing_regs_err_lost`` one cycle later, and the register file sets
ERR_STATUS bit 8 and LOG_OVF for it and adds the count to CNT_LOG_LOST. The
bound checker of ``hrs_chirp_records`` counts the records made from the close
flags and run starts, less those queued for the log and those reported lost,
and asserts that none remain when the queue is idle.

A stray or input-wait record may wait behind the records of several chirps,
and chirps may open and frames start in that time. Its frame and chirp
numbers are therefore taken per stream in the cycle its run starts, after
that cycle's frame and chirp pulses (Harar-RSP Interface Datasheet, section
2.2). A run that starts in the cycle of a frame start carries the new frame
and chirp 0. A run that is lost keeps the numbers of the record still
pending. The record fields used by the front end are listed below.

===========  ==============  ==================================================
code         frame, chirp    detail
===========  ==============  ==================================================
SHORT        of the chirp    beats delivered
LONG         of the chirp    beats delivered less S
MISALIGNED   of the chirp    0 when the stream was skewed, else 1 (``tlast``)
LATE         of the chirp    0
CLIP         of the chirp    bit 16 REF_CLIP, 15:0 CLIP
DROPPED      of the chirp    0 at open, 1 by overrun
NO_DESC      of the chirp    1 when the frame table was full, else 0
OVER_COUNT   of the chirp    COUNT
TIMEOUT      of the chirp    0
STRAY        at run start    0, chirp is the number of the next chirp
INPUT_WAIT   at run start    0, chirp is the number of the next chirp
===========  ==============  ==================================================

2.4 Conditioner
---------------

Every lane runs the steps of the numeric format (Harar-RSP Numeric Format,
conditioner) in the stages listed below. The reference lane has no gain step
and is delayed to the same latency.

=====  ========================================================================
stage  work
=====  ========================================================================
s1     input register, coefficient set selected by the beat's parity
s2     y0 and the DC state update, coefficients registered
s3     IQ matrix partial products
s4     IQ matrix sums, rounding and saturation
s5     gain partial products
s6     gain sums, rounding and saturation, output register
=====  ========================================================================

The DC update is a loop of one cycle. The state is held in two parts,
``dc = high * 2^17 + low``, where ``low`` is a signed 19-bit word whose two
upper bits are a carry not yet added into ``high``. Both parts are advanced
from the old state, so the loop holds two sums of at most 19 bits instead of
one of 34 bits, and the result equals ``dc + ((x * 2^16 - dc) >>> s)`` for s
in 1 to 15. The state lies between its old value and ``x * 2^16``, so it
never leaves the range of 2^31 and ``high`` never wraps. y0 is formed from
both parts as ``x - 2 * (high + carry) - low[16] - low[15]``.

DC_SHIFT must be read in s1, because the set of a beat's parity can be
reloaded at the end of the cycle in which the beat enters. The matrix and gain
coefficients are read in the same cycle and carried to s3 and s5. This is
exact because a set is not reloaded again until two frame pulses later, so
the values in s1 equal those of s2, even when frame pulses come in three
consecutive cycles. Each coefficient is split into a signed upper and an
unsigned lower half of 9 bits, so every product is 18 x 10 bits, and each sum
stage adds four partial products with the rounding constant. The gain
products of the q sample take -GR and -GI, registered at 19 bits in s4 and
subtracted in s6, so that each coefficient register feeds the products of one
sample only.

3 Chirp Buffer
==============

``hrs_chirp_buffer`` is built from the modules listed below. The top module
keeps the unit's ports, so the bound checker and the layout see one unit.

==========================  ===================================================
module                      contents
==========================  ===================================================
hrs_chirp_buffer            pool RAMs, cycle parity, open and close delay lines
hrs_chirp_buffer_write      ring position, pair collectors, write queues,
                            overrun decision on chirp timing's tags
hrs_chirp_buffer_entries    chirp entries, chirp peak, read start, back-end
                            slots, status
hrs_chirp_buffer_read       fetch, read-ahead, back-end read port
==========================  ===================================================

3.1 Sample pool
---------------

Each channel has one ``hrs_ram_sp`` of 2^LOG2_NMAX words of 74 bits. A word
holds two consecutive samples of the channel, each with 18-bit I and Q and
the clip bit, the even sample in bits 36:0. The words form one ring, shared
by every chirp being written, waiting and read. Sample n of a chirp whose
first word is b lies in word (b + n/2) mod 2^LOG2_NMAX, and every channel of
the chirp uses the same words. A chirp of S samples holds ceil(S / 2) words.

The RAM port is shared by cycle parity. A toggle, even after reset, gives
even cycles to reads and odd cycles to writes. Every stream writes its four
channels together, and the read side reads the N_LANES channels of one group
together. The RAMs of the two builds are tiled by ``hrs_ram_sp`` as listed
below. The macro counts and areas (fake macro models) were read from
``make synth-unit UNIT=hrs_chirp_buffer``, with the small build's parameters
in PARAMS for the small row.

=======  =================  ===========================  ======  ============
build    RAM per channel    tiling per channel           macros  macro area
=======  =================  ===========================  ======  ============
large    2,048 x 74 bits    1 row x 2 of 2,048 x 39      32      107,323 um2
small    1,024 x 74 bits    16 rows x 3 of 64 x 25       192     12,899 um2
=======  =================  ===========================  ======  ============

The large build uses the same 32 macros as the two banks of 37-bit words
before it. In the small build ``hrs_ram_sp`` picks the 64 x 25 tiles as the
smallest area, at the cost of a 16-row read multiplexer.

3.2 Write side
--------------

Chirp timing asserts ``timing_cbuf_open`` and ``timing_cbuf_close`` one cycle
after the cycle whose beats they affect, and the beats take COND_LATENCY
cycles through the conditioner. The write side therefore applies an open and
a close COND_LATENCY - 1 cycles after it receives them, in the cycle in which
the first beat of the new chirp can arrive. When a close and an open meet in
one cycle, the close is applied first.

Each stream has a pair collector and a write queue. An even sample is kept
in the collector until its odd partner arrives, and the pair then enters the
queue with its word address. A pair left incomplete at the close enters the
queue with a zero second sample, which is also past the stream's received
count. The queue holds three pairs and writes its head on every odd cycle.
That covers a pair left at a close followed at once by the pairs of the next
chirp with a beat on every clock, and section 4 gives the limit.

The write pointer is the first word after the closed chirps, and the free
pointer the oldest word still held. Both carry a wrap bit. The open chirp
starts at the write pointer and may take words until it would reach the free
pointer, so its room is 2^LOG2_NMAX less the words from the free pointer to
the write pointer. The room is registered and follows the free pointer one
cycle late, so words freed by a read are offered to the open chirp one cycle
after the last word has been read. At the close, the write pointer moves past
the highest word that any stream of the chirp reached.

A stored beat whose word lies outside the room overruns the pool. The
decision is taken on chirp timing's own beat tags (``timing_cbuf_tag``, the
tags before the conditioner) in the cycle after the tag, not when the beat is
written COND_LATENCY + 1 cycles later. A copy of the write-side chirp position
runs on these tags and on the undelayed open and close, against the room
known in that cycle. The free pointer only moves forward, so the room at the
write is never smaller, and every beat accepted at the tag fits when it is
written. The chirp is then dropped whole:

* ``cbuf_timing_overrun`` is asserted for one cycle, in the cycle after the
  tag of the overrunning beat, while the chirp is still open or in its close
  cycle,
* the decision is delayed to the write side with the beats it concerns, and
  the beats of that cycle, the chirp's later beats and its waiting half pairs
  are discarded,
* the chirp's words are no longer counted, so at its close the write pointer
  stays at the chirp's first word,
* its entry is held until its close and fit decision arrive, and it is never
  read.

Pairs that the chirp queued before the overrun are still written, into words
that no other chirp holds.

3.3 Chirp entries
-----------------

Every chirp that is opened with an entry holds it until its last word has
been read, or, when it was dropped by overrun, until both its close and its
fit decision have arrived. The overrun entry waits for its own close because
a close still in the delay line would otherwise mark the entry's next chirp
closed. An entry holds the values below.

=================  ==========================================================
value              taken
=================  ==========================================================
record             ``timing_cbuf_open``
flags              ``timing_cbuf_close``
first word, end    open and close at the write side
received counts    last stored index plus one per stream, from the beats
peak               from the beats, final four cycles after the last one
fit status, E      ``est_cbuf_fit_valid`` (seed status and no E before)
state              used, closed, decided, overrun
=================  ==========================================================

Entries are taken in turn. ``cbuf_timing_free_entry`` names the next entry,
and ``cbuf_timing_free`` is high when it is free and fewer than four entries
wait for their read. The entry named by ``timing_cbuf_open`` in a cycle is not
offered in that cycle, because chirp timing may open the next chirp in the
same cycle. An entry freed early by an overrun is offered again only after
the reader has passed it, so the read order stays the open order.

The entry counts as closed COND_LATENCY + 5 cycles after
``timing_cbuf_close``, once the close has passed the conditioner delay and
the four peak stages. ``cbuf_regs_entries_used`` gives the number of entries
held, 0 to 4.

3.4 Read side
-------------

The entries are read in open order. An entry at the head of the order that
was dropped by overrun is passed over. The head entry starts its read when it
is closed and decided, a slot is free, the previous chirp's last word has
been fetched, the previous chirp's first sample has left the read port and
none of its own pairs waits in a write queue. The record, flags, fit status,
exponent and E are then copied into the lowest free slot, which stays held
until ``dma_cbuf_release``.

The fetch reads one word per lane on an even cycle into a read-ahead of two
words (four samples) per lane. A word is fetched when the read-ahead will
hold at most two samples after the current cycle's output, which keeps at
least one sample ready on every enabled cycle of a chirp. A word whose first
sample is at or past the received count of the group's stream is not read,
and samples at or past that count leave as zero with the clip bit clear. The
fetch walks the groups in order and goes on into the next group without a
pause. When the last word of the chirp has been fetched, the chirp's room is
freed and its entry released.

The output register is enabled by ``be_en`` and holds while it is low, so a
stall costs nothing. Inside a chirp a sample leaves on every enabled cycle,
and groups follow each other with no idle cycle. The first sample of a chirp
of size N2 after a chirp of size N1 leaves only after at least
G = 3 (N1 - N2) enabled cycles without a sample since the previous chirp's
last sample, and G is zero when N2 >= N1. The next chirp's words are fetched
during the gap, so when it was decided in time exactly G such cycles lie
between the two chirps.

The peak is the largest magnitude of I and Q over the unclipped stored
samples of all receive channels. Stage p1 takes the larger of I and Q per
lane, stage p2 the largest lane per stream, stage p3 the largest stream, and
stage p4 folds it into the entry peak. The exponent is ``bitlen(pk) - 20``.
Every block carries the chirp exponent, its slot and the fit identity of the
slot's coefficients in ``cbuf_be_sb``. Without the estimator
(HAS_ESTIMATOR = 0) every entry counts as decided at its open, with status
FIT_SEED and the seed coefficients taken at the open.

3.5 Ports and latencies
-----------------------

The ports that changed with the pool are listed below.

=============================  ===  ============  ==========================
port                           dir  width         use
=============================  ===  ============  ==========================
``cbuf_timing_free_entry``     out  CBUF_ENTRY_W  entry the next open takes
``timing_cbuf_open_entry``     in   CBUF_ENTRY_W  entry of the chirp opened
``timing_cbuf_close_entry``    in   CBUF_ENTRY_W  entry of the chirp closed
``cbuf_timing_overrun``        out  1             chirp dropped by overrun
``timing_cbuf_tag``            in   N_STREAMS     chirp timing's beat tags
``est_cbuf_fit_entry``         in   CBUF_ENTRY_W  entry of the fit decision
``cbuf_regs_entries_used``     out  3             entries held, 0 to 4
=============================  ===  ============  ==========================

The unit's fixed latencies, in cycles of ``clk``, are listed below.

==================================================  =========================
step                                                cycles
==================================================  =========================
open or close received to write side                COND_LATENCY - 1 (5)
stored odd beat to its RAM write                    1 to 6
tag of the overrunning beat to the overrun pulse    1
``timing_cbuf_close`` to entry closed               COND_LATENCY + 5 (11)
read start to first sample at the read port         4 or 5, ``be_en`` high
==================================================  =========================

Chirp timing never tags a beat of a closing chirp in its close cycle, so the
overrun pulse always falls while the chirp is open or in its close cycle, and
chirp timing charges it to its open chirp. The last pair of a chirp is
written at most six cycles after the write-side close, and the entry counts
as closed six cycles after it, so a read seldom finds one of its own pairs
still queued. The read start waits until none is, which keeps every word
written before it is read by construction.

4 Limits
========

The limits below follow from the design. The first is checked by an
assertion in the bound checker.

* A chirp close finds the snapshot queue full only when more than four chirps
  with records close within the time needed to log the records already
  queued. The records of such a chirp are lost and reported on
  ``timing_regs_err_lost``, unless the oldest snapshot leaves in the cycle
  of the close.
* A frame end held for an open chirp waits in one register. A new end is
  held only when a chirp pulse or frame pulse closes the open chirp, which
  releases the held end in the same cycle, and the held end belongs to a
  frame that is no longer active. The bound checker asserts both.
* The overrun is decided against the room in the cycle after the tag. Words
  freed by reads in the COND_LATENCY cycles before the write are not counted,
  so a chirp that would only just fit at the write can be dropped.
* A window or basis bank is in use from the cycle after the chirp pulse at
  the ports. The chirp buffer and the estimator hold a bank from the cycle
  after ``timing_cbuf_open`` and ``timing_est_open``, three cycles after the
  pulse, so chirp timing claims the chirp's banks in the two cycles before
  (``timing_regs_window_claim`` and ``timing_regs_basis_claim``). The first
  claim is read from the active profile named by ``seq_profile``. When a
  frame pulse falls in the cycle of the chirp pulse, that profile is not
  active yet, so both banks of each table are claimed for that one cycle.
  The second claim is the bank of the chirp's record, the window bank only
  for a chirp that was not dropped at open. A table write that completes in
  the cycle of the pulse is carried out and is seen by the chirp.
* A frame pulse while ENABLE is clear is ignored, like a chirp pulse. The
  pulses are registered once and tested against ``regs_timing_enable`` in
  the next cycle, in which a register write that completed in the pulse
  cycle already shows, so that write decides the pulse. Clearing ENABLE
  ends the frame but not the open chirp. A chirp opened after ENABLE ended
  the frame, before the next frame pulse, is dropped with code NO_DESC.
* The clip flags, the CLIP record and the CNT_CLIP events count samples at
  beats 0 to S-1 of every open chirp, including a dropped one and the beats
  after an overrun.
* The first frame pulse after reset starts frame 0. Later pulses increment
  the frame number.
* Chirp timing sends ``timing_cbuf_close`` for every entry it opens, overrun
  chirps included. A chirp is read only after its close, and the entry of an
  overrun chirp is freed only after its close, so a missing close holds the
  entry. At the write side a missing close is made up by the next open.
* The write queue of three pairs is enough because at most four chirps with
  entries can close in consecutive cycles. A run of six chirps of S = 1 with
  a beat on every clock, closing in six consecutive cycles, would need a
  fourth pair. An entry is held at least until its chirp has been read, so no
  fifth chirp can take an entry inside such a run.
* A fit decision comes after its entry's ``timing_cbuf_close`` and once per
  entry, which the bound checker asserts.

5 Verification
==============

The tests are declared in ``dv/unit/fe/fe.mk`` and run in both simulators.

=================  ===============================================================
test               content
=================  ===============================================================
fe_condition       20,000 cycles of random beats, clip flags, tags and coefficient
                   sets (including saturating values and frame pulses one cycle
                   apart) against ``cond_ref.py``, a model written from the
                   numeric format. Both builds of the reference lane are compared.
                   The output cycle is checked to be the input cycle plus
                   COND_LATENCY.
fe_frontend        Four ingests, chirp timing, four conditioners and the chirp
                   buffer in the large build, with a decision model that answers
                   every closed entry 30 cycles after its close. The scenarios
                   are normal, short, uniformly long with stray beats, skew and
                   early ``tlast``, late, clip of a channel and of the reference,
                   no free entry, over count, no descriptor, frame and chirp
                   pulse in one cycle, a chirp pulse during an open chirp, two
                   frame pulses in a row, one beat per clock on four skewed
                   streams with four chirps of 1,000 samples held, twelve chirps
                   of 101 to 500 samples that wrap the ring, runs of S = 15 and
                   S = 1 with close and open in one cycle and a beat on every
                   clock, a read waiting 1,500 cycles for its decision, chirps
                   of N = 512 and 256 captured with ``be_en`` held low and then
                   read with the gap checked to the cycle, overruns forced on
                   chirp timing by the testbench (in the middle of a chirp, in
                   its close cycle beside a drop at open, of the chirp that
                   reaches COUNT and after ENABLE fell), a record storm (S = 1, a
                   chirp every five cycles, ten records each and a stray run
                   between chirps), and reset in the middle of a chirp. Close
                   flags, error records, lost-record counts, drop counts and
                   frame ends are compared with the expected values, and every
                   sample read by the back end is compared with the value sent,
                   together with the read order, slot fit status, E, fit
                   identity and exponent, with random ``be_en`` stalls and slot
                   releases. Every estimator open is checked to come two cycles
                   after the chirp pulse at the ports, with the active profile
                   and seed of that cycle (the testbench changes them at each
                   frame start), and every close to match the chirp buffer's
                   close or, for a dropped chirp, the expected flags.
fe_overrun         The same testbench with ``be_en`` held low: chirps of 2,047, 1
                   and 2,047 samples at N = 2,048, the third dropped by overrun
                   at its last sample, a chirp of 2,046 samples that fits exactly
                   into the words left, and a fifth chirp that finds no entry.
                   The overrun pulse must fall between the chirp's open and
                   close, and the DROPPED record with detail 1 and the frame
                   end's dropped count are checked.
fe_enable_drop     The same testbench: ENABLE ends a frame of COUNT 2 after its
                   first chirp, and chirps 1 and 2 open after ENABLE is set
                   again, before the next frame pulse. Both must be logged as
                   NO_DESC with detail 0, and the frame end must give one
                   chirp opened.
fe_frame_full      The same testbench: a frame with a descriptor, then a frame
                   pulse with a descriptor queued and ``dma_timing_frames_full``
                   high, whose two chirps must be NO_DESC with detail 1 with no
                   take, one ``timing_regs_frame_full`` pulse and no frame
                   end. A frame after the flag falls must take the descriptor
                   and store its chirp, and a frame with the queue empty and
                   the flag high must be NO_DESC detail 0 with DESC_EMPTY only.
fe_stray_open      The same testbench: a uniformly long chirp closed by the
                   guard leaves stray beats in the close cycle and the one
                   after, and the next chirp opens a cycle later, while the
                   LONG records are still being logged. The STRAY records must
                   carry the number of that next chirp.
fe_table_claim     The same testbench: chirp pulses with and without a frame
                   pulse in the same cycle, on profiles with different window
                   and basis banks. In every cycle from one before the pulse
                   to ten after it, the banks in use (chirp-buffer busy or
                   claim, as the register file takes them) must be none up to
                   the pulse cycle and the profile's banks after it, or every
                   bank in the cycle after a pulse that meets a frame pulse.
                   No bank may be in use once the chirp has been read.
fe_control_points  The same testbench: ENABLE cleared in the cycle after a
                   chirp pulse (the pulse is ignored and the frame ends), set
                   in the cycle after a frame and chirp pulse (both taken) and
                   cleared a cycle later (the chirp opens, stays open to its
                   guard, and the frame end waits for its close). A clipped
                   channel sample and reference sample in a stored chirp, an
                   OVER_COUNT chirp and a NO_DESC chirp, each giving a CLIP
                   record and one CNT_CLIP event. Chirps without beats closing
                   while the log port is held until four chirps' records
                   wait, a fifth close that loses its five records (counted),
                   and a close placed in the cycle in which the oldest leaves,
                   which must lose nothing. Two chirps of 2,047 samples fill
                   the pool with ``be_en`` held low, and a third opened once
                   the first has been read fits without a drop.
=================  ===============================================================

The control of the pool is also proved by ``make formal`` at N_CHANNELS = 4,
one stream, two lanes, LOG2_NMAX = 3 and a conditioner delay (COND_DELAY) of
two cycles, with the RAMs cut, chirps of N = 2 to 8 and fit decisions in any
order. Task ``prove`` proves 26 properties by induction of depth 10, without
a bound: the words held, ring order, pairs and reads inside their chirp's
room, pair order, reads per stored pair, entry order and release, the
read-ahead bound and underflow, the size gap, the slot rules and progress (a
closed and decided chirp with a free slot starts within 72 advances). They
rest on 123 invariants of the harness, proved in the same task. Task
``bounded`` checks the write queue bound, writes into held words and reads
ahead of queued writes to a depth of 24 cycles only. Their invariants depend
on how fast entries return and on the order of pairs in the queue, which the
induction does not capture.
