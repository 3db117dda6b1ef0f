.. ----------------------------------------------------------------------------
.. frontend.rst : front end of Harar-RSP
.. ----------------------------------------------------------------------------

===========================
Harar-RSP Front End
===========================

1 Design
========

Each stream enters through ``hrs_ingest``, which registers the accepted beat
and its clip flags (stage s1). ``hrs_chirp_timing`` sees every stream's s1
beat and returns its tag (store, bank, sample index, frame parity, reference
valid) in the same cycle. The beat and tag then pass through
``hrs_condition``, which takes exactly COND_LATENCY (6) cycles, and are
written into the write bank of ``hrs_chirp_buffer``. The buffer reads closed
chirps in close order, one channel group per block, into the back end and
holds the four back-end slots.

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
clip, ref_clip      clipped samples in the stored range
==================  ===========================================================

A beat of stream x in an open chirp carries index delivered[x], or 0 in the
cycle of the open. It is stored when the index is below S and the chirp has a
bank. A beat at or above S is a long beat. A beat while no chirp is open is
discarded and, with ENABLE set, counted as stray.

The active registers change on the clock edge that ends the cycle of
``timing_frame_start``. A chirp opened in that cycle must use the new values,
so its record, coefficients and timing settings are taken one cycle after the
open. In that cycle the settings come straight from the register ports, and
from then on from the unit's own copy. ``timing_cbuf_open`` is therefore
asserted one cycle after the open, and the bank and drop decision are made in
the cycle of the open. Beat 0 is always below S, so its store decision does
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
records, and a stray or input-wait run whose stream still has a record
pending loses its record. The number lost in a cycle is sent on
``timing_regs_err_lost`` one cycle later, and the register file sets
ERR_STATUS bit 8 and LOG_OVF for it. The bound checker of
``hrs_chirp_records`` counts the records made from the close flags and run
starts, less those queued for the log and those reported lost, and asserts
that none remain when the queue is idle. The record fields used by the front
end are listed below.

===========  ==============  ==================================================
code         frame, chirp    detail
===========  ==============  ==================================================
SHORT        of the chirp    beats delivered
LONG         of the chirp    beats delivered less S
MISALIGNED   of the chirp    0 when the stream was skewed, else 1 (``tlast``)
LATE         of the chirp    0
CLIP         of the chirp    bit 16 REF_CLIP, 15:0 CLIP
DROPPED      of the chirp    0 at open, 1 by overrun
NO_DESC      of the chirp    0
OVER_COUNT   of the chirp    COUNT
TIMEOUT      of the chirp    0
STRAY        current frame   0, chirp is the number of the next chirp
INPUT_WAIT   current frame   0, chirp is the number of the next chirp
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

2.5 Chirp buffer
----------------

Each of the two banks has one ``hrs_ram_sp`` of 2^LOG2_NMAX words of 37 bits
per channel, so every stream writes its four channels and the read side reads
N_LANES channels in one cycle. A bank moves through the states below.

=========  ===========================  ======================================
state      entered on                   left on
=========  ===========================  ======================================
FREE       reset, last group read       ``timing_cbuf_open``
OPEN       ``timing_cbuf_open``         close, delayed
CLOSED     close, delayed               read start
READING    read start                   last sample of the last group issued
=========  ===========================  ======================================

The close is delayed by COND_LATENCY plus the two peak stages (8 cycles), so
the chirp's last beats and its peak are in the bank first. A bank named by
``timing_cbuf_open`` is not offered as free in that cycle, because chirp
timing can open another chirp in it.

The bank keeps the received count of every stream (the last stored index plus
one). A sample at or above the count of its stream reads as zero with the
clip bit clear, and its RAM is not read. The peak is the largest magnitude of
I and Q over the unclipped stored samples of all receive channels, formed per
stream in stage p1 and folded into the bank peak in stage p2. The exponent is
``bitlen(pk) - 20``.

Closed chirps are read in close order. A read starts in a cycle with
``be_en`` high when a slot is free, the head bank is closed and, if LOG2N
differs from the last chirp read, ``be_cbuf_drained`` is high. The record,
flags, fit, exponent and coefficients are copied into the lowest free slot.
Groups follow each other without a gap. Every read-side register is enabled by
``be_en``, and the RAM output holds between reads, so the output does not
change while ``be_en`` is low. The slot is freed by ``dma_cbuf_release``.
Without the estimator the fit is FIT_SEED and E is the seed taken at open.

3 Limits
========

The limits below follow from the design. The first is checked by an
assertion in the bound checker.

* A chirp close finds the snapshot queue full only when more than four chirps
  with records close within the time needed to log the records already
  queued. The records of such a chirp are lost and reported on
  ``timing_regs_err_lost``.
* The chirp buffer must report an overrun while the chirp is still open
  here. Its samples reach the buffer COND_LATENCY cycles after their tags, so
  a buffer that decides only on writing can find the overrun after the
  close. The pulse is then ignored, and the bound checker fails.
* A window or basis bank shows busy from ``timing_cbuf_open``, one cycle after
  the open.
* A frame pulse while ENABLE is clear is ignored, like a chirp pulse. A chirp
  opened after ENABLE ended the frame, before the next frame pulse, is dropped
  with code NO_DESC.
* The first frame pulse after reset starts frame 0. Later pulses increment
  the frame number.

4 Verification
==============

The tests are declared in ``dv/unit/fe/fe.mk`` and run in both simulators.

=============  ===============================================================
test           content
=============  ===============================================================
fe_condition   20,000 cycles of random beats, clip flags, tags and coefficient
               sets (including saturating values and frame pulses one cycle
               apart) against ``cond_ref.py``, a model written from the
               numeric format. Both builds of the reference lane are compared.
               The output cycle is checked to be the input cycle plus
               COND_LATENCY.
fe_frontend    Four ingests, chirp timing, four conditioners and the chirp
               buffer in the large build. The scenarios are normal, short,
               uniformly long with stray beats, skew and early ``tlast``,
               late, clip of a channel and of the reference, no free bank,
               over count, no descriptor, frame and chirp pulse in one cycle,
               a chirp pulse during an open chirp, two frame pulses in a row,
               overrun in the middle of a chirp and in its close cycle beside
               a drop at open, overrun of the chirp that reaches COUNT and
               after ENABLE fell, a record storm (S = 1, a chirp every five
               cycles, ten records each and a stray run between chirps), and
               reset in the middle of a chirp. Close flags, error records,
               lost-record counts, drop counts and frame ends are compared
               with the expected values, and every sample read by the back
               end is compared with the value sent, with random ``be_en``
               stalls and slot releases. Every estimator open is checked to
               come two cycles after the chirp pulse at the ports, with the
               active profile and seed of that cycle (the testbench changes
               them at each frame start), and every close to match the chirp
               buffer's close or, for a dropped chirp, the expected flags.
=============  ===============================================================
