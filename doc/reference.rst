.. ----------------------------------------------------------------------------
.. reference.rst : reference extractor design and arithmetic
.. ----------------------------------------------------------------------------

=================================
Harar-RSP Reference Extractor
=================================

:Release: 1.2

1 Design
========

The reference extractor (``hrs_ref_extract``) turns the reference lane (lane
4 of stream 0, after the conditioner) into the residual phase r(n) that the
estimator fits. Each reference sample passes a pipelined vectoring CORDIC
(``hrs_cordic_vec``) that gives its phase in turns and its magnitude. An
unwrapper then predicts the phase of every sample, takes the measured phase on
the 2 pi branch nearest the prediction, and lets an implausible sample coast
on the prediction. A sample is plausible when its phase lies within the
plausibility limit of the prediction and its magnitude within an eighth of
the average magnitude of the good samples before it. The nominal linear term
(REF_PHASE_STEP a sample) and the phase of the chirp's first usable sample are
removed, so r(n) holds only the delay-scaled derivative of the transmit phase
error.

The prediction advances by REF_PHASE_STEP plus a slow average of the
deviations of good samples. The average is frozen while samples coast, so a
single wrong but accepted sample moves the prediction by only 1/64 of its
error for every sample of a following burst. The prediction never advances by
the last single-sample increment.

The magnitude window finds bursts on the reference. A burst added to the
reference that is strong enough to carry the phase of the sum around the
circle also moves its magnitude far from the average, so every one of its
samples is flagged and coasted, whatever its phase. A phase test alone
would take the samples of such a burst that fall within the plausibility
limit as measured, and a burst tone that slowly pulls away from the
reference could then drag the prediction by a whole turn.

The unit takes at most one sample a clock and never stalls. Its latency is
fixed at 28 cycles from a sample to its residual.

1.1 Ports
---------

The ports are listed below. ``ref_in_profile`` is sampled in the cycle of
``ref_in_open``, and only its fields REF_PHASE_STEP (``ref_step``) and
plausibility limit (``plaus_limit``) are used.

=====================  =====  =======  ==========================================
port                   dir    width    description
=====================  =====  =======  ==========================================
clk                    in     1        clock
rst_n                  in     1        asynchronous reset, active low
ref_in_valid           in     1        conditioner beat valid
ref_in_sample          in     36       reference sample (hrs_cond_sample_t)
ref_in_clip            in     1        clip flag of the sample
ref_in_tag             in     15       beat tag, ``ref_valid`` and ``index``
ref_in_open            in     1        chirp opens, one cycle
ref_in_close           in     1        chirp closes, one cycle
ref_in_profile         in     274      profile of the chirp (hrs_profile_t)
ref_out_valid          out    1        residual valid
ref_out_index          out    11       sample index from the tag
ref_out_residual       out    32       r(n), signed, 2^-24 turns
ref_out_implausible    out    1        sample was implausible
ref_out_done           out    1        reference complete, one cycle
ref_out_jumps          out    16       implausible samples of the chirp
ref_out_early_valid    out    1        ``ref_out_valid`` of the next cycle
ref_out_early_index    out    11       ``ref_out_index`` of the next cycle
ref_out_early_done     out    1        ``ref_out_done`` of the next cycle
=====================  =====  =======  ==========================================

A sample is taken when ``ref_in_valid`` and ``ref_in_tag.ref_valid`` are both
high. Samples are processed in arrival order, one nominal step a sample, and
the index is passed through unchanged. In a cycle that holds several events,
the close applies first, then the open, then the sample. A sample in the cycle
of a close without an open belongs to the closing chirp.

``ref_out_done`` follows the residual of the chirp's last sample, at the
latest in the same cycle. ``ref_out_jumps`` is valid with it.

The three ``ref_out_early_*`` outputs are the stage-6 values that the
output registers take, so each equals its ``ref_out_*`` port one cycle
later. The estimator registers its basis read from them (Harar-RSP
Polynomial Estimator, section 3.3).

1.2 Parameters
--------------

The parameters are listed below.

==========  =======  ==========================================================
parameter   default  meaning
==========  =======  ==========================================================
MAG_FLOOR   512      magnitude floor, in units of the CORDIC magnitude
MAG_WINDOW  3        magnitude window, as a right shift of the average
MAG_SHIFT   4        averaging shift of the magnitude average
AVG_SHIFT   6        averaging shift of the deviation average
==========  =======  ==========================================================

2 Arithmetic
============

The operators rnd, sat and ``>>>`` are those of the Harar-RSP Numeric Format,
section on conventions. wrap32(x) is x reduced to [-2^31, 2^31). Phases are
unsigned 32-bit values in 2^-32 turns and their sums wrap modulo 2^32.

2.1 Vectoring CORDIC
--------------------

The CORDIC takes the 18-bit sample (I, Q) and works on 24-bit signed x and y
with four fractional bits and a 24-bit phase z in 2^-24 turns. ATAN[i] is the
table of the Numeric Format, section on the sine and cosine generator,
extended to 20 entries (ATAN[18] = 10, ATAN[19] = 5)::

    x = I * 16, y = Q * 16, z = 0
    if x < 0: x, y, z = -x, -y, 2^23
    for i in 0..19:
        if y >= 0: x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
        else:      x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]
    phase     = z mod 2^24
    magnitude = x >>> 4

All updates of one iteration use the values from before it. The magnitude is
about 1.647 times the sample magnitude and fits 20 bits unsigned. The 2 pi
discontinuity of the phase lies on the positive I axis.

2.2 Unwrapper
-------------

Each chirp starts unacquired, with its implausible count at zero. For each
sample, with meas = phase * 2^8 and limit = plaus_limit * 2^24 (the
plausibility limit is in 2^-8 turns, and a value of 128 or more accepts every
phase deviation)::

    usable = magnitude >= MAG_FLOOR and not clip

While the chirp is unacquired, an unusable sample is implausible, its residual
is 0 and the count is incremented. The first usable sample acquires the chirp
and is plausible, with residual 0. It sets the state::

    P = meas + step,  B = step,  Bp = step,  G = 0,  U = 0,  res = 0,
    M = magnitude

where step is REF_PHASE_STEP as a 32-bit word, P the prediction of the next
sample, B the step with its average deviation, Bp the value of B that formed
P, G whether the last sample was good, U its deviation scaled down and M the
average magnitude of the good samples. Every later sample of the chirp runs
the steps below, each using the values from before the sample::

    d    = wrap32(meas - P)
    near = |magnitude - M| <= M >> MAG_WINDOW
    good = usable and near and |d| <= limit
    phi  = meas if good else P
    res  = wrap48(res + wrap32(Bp - step) + (d if good else 0))
    P    = phi + B
    Bp   = B
    B    = B + U          if G,  else B unchanged
    G    = good
    U    = d >>> AVG_SHIFT
    M    = M + ((magnitude - M) >>> MAG_SHIFT)   if good,  else M unchanged

A sample that is not good is implausible and increments the count, which
saturates at 65,535. The residual is::

    r(n) = sat(rnd(res, 8), 32)           (2^-24 turns)

The update of B is one sample late, so the deviation of sample n first
reaches the prediction of sample n + 2. res equals the unwrapped phase of the
sample less that of the acquiring sample and less the nominal steps between
them, so r(n) of a good sample does not depend on earlier implausible samples.
M stays at or above MAG_FLOOR, because it starts at a usable magnitude and
only moves towards the magnitudes of good samples.

2.3 Chirp events
----------------

An open resets the chirp to unacquired and the count to zero, and takes the
step and the limit from ``ref_in_profile``. A close reports the count of the
closing chirp. The unwrapper state is not carried from one chirp to the next.

2.4 Bursts and the fit decision
-------------------------------

The samples of a burst on the reference are implausible and reach the
estimator with their coasted residuals. The estimator counts them against
the profile's jump limit (Harar-RSP Polynomial Estimator, section on the
decision). A chirp with no more implausible samples than the jump limit, and
no other rejection cause, is accepted, and its fit is taken from the samples
left around the burst. A chirp with more is rejected for JUMPS, because its
reference counts as corrupted, and it applies the profile's last accepted
fit or its seed coefficients. A host that must reject every chirp with any
burst on its reference sets the jump limit to 0.

While the magnitude average and the prediction follow the clean reference,
a burst of amplitude a (as a fraction of the reference) moves the magnitude
of a sample by about a cos(t) and its phase by about a sin(t), where t is the
angle between the burst and the reference. A sample passes both tests only
when a cos(t) stays within 1/8 and a sin(t) within the plausibility limit L
in radians, so every sample of a burst with a above sqrt(1/64 + L^2) is
flagged and coasted. With the reset value of the plausibility limit (4, or
0.098 rad) that bound is 0.16 of the reference, and a limit of 6 or less
keeps it below 0.2. With a plausibility limit of 32 (1/8 turn) or less, a
burst stronger than about 0.9 of the reference also fails the magnitude test
on every sample, so its phase cannot slip the unwrap by a turn.

A weaker burst whose samples pass both tests enters the fit with its phase
error, and the prediction follows such samples one by one. The residual r(n)
of a clean reference moves by a few hundredths of a radian over a whole
chirp, so an accepted error of 0.1 rad on a few dozen samples bends the
fitted coefficients well past the linearization targets, and only the
residual limit can then reject the chirp. With a window of a quarter
(MAG_WINDOW = 2), bursts of 0.2 of the reference on 5% of a chirp of S = 768
were accepted at the reset limits, and ``top_est_weak_burst`` on a copy of
the RTL and the model with that window measured a peak sidelobe change of
19.3 dB (seed 1) and 14.9 dB (seed 2), against 1 dB allowed. The window of an eighth flags
every sample of such bursts, and the test ``top_est_weak_burst`` checks
them at the recommended and at the reset limits (Harar-RSP Interface
Datasheet, section on profiles). A magnitude ripple of 1/8 is about 12
standard deviations of the noise at 37 dB of reference SNR. In the model the
narrower window flagged the same clean samples at 31 dB or more, and a few
percent more than the phase test alone at 25 dB.

3 Review Cases
==============

The three cases below are directed tests. Their files are named in section 4.

With a true step of 1.0 rad a sample, a plausibility limit of 20 (0.49 rad)
and a burst over samples 500 to 519 in which sample 500 is off by 0.3 rad and
the rest by 2.5 rad, sample 500 is accepted. The prediction then coasts with
an error of 0.3 rad plus 1/64 of 0.3 rad a sample, 0.39 rad at sample 520,
which is accepted on the right branch. The count is 19 and every residual
from sample 520 on lies within 2^-14 turns of the true residual.

A phase that crosses the CORDIC's branch cut or the half turn inside a burst
of clipped, weak or wrong samples is coasted across it, and the first good
sample after the burst is taken on the branch nearest the coasted prediction.

A tone at twice the reference magnitude, added over 24 samples and pulling
ahead of the reference by 1/24 turn a sample, turns the phase of the sum by
one extra turn in steps that stay within a plausibility limit of 20. Every
sample of the burst is flagged by the magnitude window, the count is 24, and
every residual after the burst lies within 2^-14 turns of the true residual.
Without the magnitude window, no sample is flagged and every residual after
the burst is one turn off. The same holds for a tone pulling ahead by 1/64
turn over 64 samples at a limit of 8. A tone at 0.2 of the reference
magnitude over 48 samples may be accepted, and the residuals after it again
lie within 2^-14 turns of the true residual.

4 Verification
==============

The testbench ``dv/unit/refmit/tb_ref_extract.sv`` drives the unit from a
cycle-by-cycle stimulus file and compares every residual, flag and count bit
for bit with the model ``dv/unit/refmit/refmit_ref.py``, which was written
from this document. At every clock it also checks that the early valid,
index and done equal the registered outputs of the next cycle. The tests are
listed below. Both simulators run each one
with the checker ``hrs_ref_extract_checker`` bound.

=========================  ====================================================
test                       stimulus
=========================  ====================================================
refmit_ref_review          the review case of section 3, with residual bounds
refmit_ref_wrap_burst      branch cut and half turn crossed inside bursts
refmit_ref_slip            the tones added to the reference of section 3
refmit_ref_saturation      four consecutive fully clipped chirps, then a
                           chirp whose first 40 samples are clipped
refmit_ref_random          six random chirps, random bursts, gaps and closes
=========================  ====================================================

5 Limitations
=============

A chirp whose prediction drifts beyond the plausibility limit during a long
burst coasts to its end, and every later sample is counted as implausible.
The estimator's jump limit then rejects the fit. A chirp that acquires on a
burst sample sets its magnitude average and prediction from it and, for the
same reason, counts most later samples as implausible.

The bounds of section 2.4 need a plausibility limit of 32 or less for
strong bursts and of 6 or less for bursts of 0.2 of the reference. A burst
weaker than sqrt(1/64 + L^2) of the reference, 0.16 at the reset value, can
still be partly or wholly accepted and bend the fit. At the reset limits
nothing rejects such a chirp, and the residual limit of the recommended
settings is the only guard. In the float64 model, bursts of 0.1 and 0.15 of
the reference in the scene of ``top_est_weak_burst`` gave peak sidelobe
changes of up to 13.2 dB at the reset limits, and were held for RESIDUAL at
the recommended ones. The magnitude floor, window and averaging are
parameters, not registers.
