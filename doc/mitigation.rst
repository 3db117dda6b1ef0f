.. ----------------------------------------------------------------------------
.. mitigation.rst : interference mitigation design and arithmetic
.. ----------------------------------------------------------------------------

====================================
Harar-RSP Interference Mitigation
====================================

:Release: 1.2

1 Design
========

The mitigation unit (``hrs_mitigate``) sits on the back end between the
chirp buffer's read port and step 1 of the compensator. Every lane has its
own detector (``hrs_mit_detect``) and repair stage (``hrs_mit_repair``), and
lane l of group g carries channel gP + l. The detector looks for bursts in
the sample-to-sample difference of the received samples 0 to S-1 of each
channel block, against a threshold that follows a running mean of the
absolute difference. Two tests use that threshold. The difference test
compares each difference with it and finds strong bursts to the sample. The
window test compares the mean of the last eight differences with half of it
and finds bursts that are only a few times the noise. A look-ahead delay line
of 128 samples holds the data, so that the repair knows a burst's extent
before its first sample leaves. A burst is repaired by zeroing with a
raised-cosine taper on both sides, or by linear interpolation between the
means of a few samples on each side (the anchors).

Each channel keeps its level, its activity and its burst state in a table
that is carried from chirp to chirp. The level starts from the programmed
seed after reset. The level is frozen inside a burst. The activity is a
second running mean that also updates inside bursts, and a burst that is
ended by the 128-sample limit reseeds the level from it. A steady strong
tone that opens a burst at the start of a channel's first chirp therefore
stops being detected once the limit ends that burst.

The unit keeps the back-end protocol. Nothing changes in a cycle with
``be_en`` low, and the latency is fixed at 137 enabled cycles (5 detector
stages, 128 delay-line cycles and 4 repair stages).

1.1 Ports
---------

The ports are listed below, for P lanes.

==============  ===  ==========  ========================================
port            dir  width       description
==============  ===  ==========  ========================================
clk             in   1           clock
rst_n           in   1           asynchronous reset, active low
be_en           in   1           back-end enable
mit_in_slots    in   N_SLOTS     slot table (hrs_slot_t), ``rec.samples``
                                 and ``rec.mit`` are read
mit_in_valid    in   1           input sample valid
mit_in_data     in   P x 37      chirp-buffer words (hrs_cbuf_word_t)
mit_in_sb       in   36          block sideband (hrs_block_sb_t)
mit_out_valid   out  1           output sample valid
mit_out_data    out  P x 37      repaired words, clip bit unchanged
mit_out_sb      out  36          block sideband, delayed
mit_dma_bursts  out  4 x 16 x 8  burst counts per slot and channel,
                                 for the chirp header
==============  ===  ==========  ========================================

The settings of a block are those of slot ``mit_in_sb.slot``: S, enable,
mode, anchor length, threshold factor and level seed. A block whose enable
is clear passes unchanged and leaves its channel's table entry untouched.

1.2 Memories
------------

The delay line is one ``hrs_ram_1r1w`` of 128 words of 37P + 36 bits (the
lanes and the sideband), written and read on every enabled cycle. Its valid
bits are held in flops with a reset. The channel table (C/P entries a lane of
60 bits), the burst queue (12 entries a lane) and the burst-count table
(N_SLOTS x 16 counts of 8 bits) are flops. Each detector also holds its last
11 samples, 6 differences, the sum of the window's 7 older differences and
9 anchor means in flops.

2 Detection
===========

The operators rnd, sat and ``>>>`` are those of the Harar-RSP Numeric Format,
section on conventions. The detector runs the steps below on samples n = 0 to
S-1 of a block, in order. Samples S to N-1 are neither tested nor counted.

2.1 Constants
-------------

The constants are listed below.

==========  =====  =====================================================
name        value  meaning
==========  =====  =====================================================
SHIFT       5      running mean shift
LAG         3      samples from a level to the threshold that uses it
SUSPEND     2      samples without the tests after a limit end
HANG        16     quiet samples that end a burst
SPAN_MAX    128    longest burst, counted from the sample that opened it
WINDOW      8      differences in the window sum
TAPER_LEN   8      taper length on each side
INTERP_MAX  96     longest interpolated burst
==========  =====  =====================================================

The anchor length K is 8, 4, 2 or 1 samples, for the values 0 to 3 of the
ANCHOR field of PROF_MIT (Harar-RSP Interface Datasheet, section 6.3).

2.2 Channel state
-----------------

The level L and the activity A are unsigned 25-bit values that hold 32 times
the mean absolute difference. A table entry holds L, A, a carry flag and the
carried span. At a channel's first enabled block after reset,
L = A = level_seed * 32 and the carry flag is clear.

2.3 Per sample
--------------

For n >= 1 the difference magnitude m(n) and the window sum w(n) are::

    m(n) = |I[n] - I[n-1]| + |Q[n] - Q[n-1]|     (20 bits unsigned)
    w(n) = m(n) + m(n-1) + ... + m(n-7)           (23 bits unsigned)

where m(k) = 0 for k < 1, so the window never reaches into the previous
block. When n >= 1 and no suspension is pending, the two tests are::

    difference test   m(n) * 2^9 > threshold * L(n - LAG)
    window test       w(n) * 2^7 > threshold * L(n - LAG)

where L(k) is the level after sample k, and L(k) for k < 0 is the level the
block started with. The threshold factor has four fractional bits and the
level five, hence 2^9. The window test asks for a mean difference above half
of the difference test's threshold.

A sample is a hit when it is clipped or when either test passes. Its hit
position p is n, except when the window test alone passes. Then p is the
first sample of the window, max(n - 7, 1), because the window cannot tell
where in its eight samples the burst lies.

The burst state is open or closed, with a start, a last hit, a span and a
quiet count equal to n less the last hit. F is the sample after the end of
the block's previous burst, and 0 before the first. Each sample updates the
state as follows.

1. At n = 0 with the carry flag set, a burst opens at 0 with last hit 0 and
   span equal to the carried span plus 1. It has no anchors.
2. Otherwise, in an open burst, the span grows by 1. A hit whose position is
   later than the last hit moves the last hit to it. When the quiet count
   reaches 8, the mean of the K samples after the last hit (samples n-7 to
   n-8+K) is kept as the right anchor. The count is taken at 8 for every K
   because a window hit sets it to 7 at once. When the quiet count reaches
   HANG the burst ends at its last hit (an end by hang). Otherwise, when the
   span reaches SPAN_MAX, it ends at n (an end by limit).
3. Otherwise a hit opens a burst at max(p, F), with that sample as its last
   hit and span 1. The burst has anchors when p >= F + K, and then the mean of
   samples p-K to p-1 is kept as the left anchor.

The mean of K samples x is rnd(x[1] + ... + x[K], log2 K), for I and Q
apart. A burst that opens in steps 1 or 3 is counted, and the count
saturates at 255. The activity is then updated for n >= 1 when neither
sample n nor sample n-1 is clipped, and the level for n >= 1 when no burst
was open before the sample or opened on it::

    A = A - (A >> SHIFT) + m(n)
    L = L - (L >> SHIFT) + m(n)

An end by limit, also one in step 1, then sets L = A and suspends both tests
for the next SUSPEND samples, because their thresholds still come from the
frozen level.

After sample S-1, a burst that is still open ends at S-1, and the channel's
carry flag is set with its span. Otherwise the carry flag is cleared. L, A
and the carry are written back to the channel's entry.

2.4 Repair kind
---------------

A burst is interpolated when the mode is interpolate, it ended by hang, it
has anchors and its length (end - start + 1) is at most INTERP_MAX. Every
other burst is zeroed. Bursts that touch a chirp edge, start less than K
samples after the previous burst, run past the delay line or are ended by
the limit are therefore zeroed with a taper.

3 Repair
========

3.1 Interpolation
-----------------

The interpolation is a line through the two anchors, each placed at the
centre of its K samples, so the line spans D = Len + K samples for a burst of
length Len. With xl the left and xr the right anchor, each part (I and Q) of
burst sample start + j - 1, for j = 1 to Len, is::

    RECIP[D] = floor((2^25 + D) / (2 D))      (2^24 / D)
    step     = (xr - xl) * RECIP[D]
    acc_j    = xl * 2^25 + (2j + K - 1) * step
    value    = clamp(rnd(acc_j, 25), 18)

clamp limits to [-2^17, 2^17 - 1]. With K = 1 this is the line between the
two samples next to the burst.

3.2 Taper
---------

A sample inside a zeroed burst becomes zero. Any other sample at distance
dist from the nearest zeroed sample of the same block, with dist <= 8, is
multiplied by TAPER[dist - 1], where::

    TAPER[j] = rnd_away(2^16 * 0.5 * (1 - cos(pi (j + 1) / 9)))
    y        = rnd(x * TAPER[dist - 1], 16)

applied to the interpolated value where the sample is interpolated. The
table values are listed below. A sample further than 8 from every zeroed
sample passes unchanged.

====  ====  ====  =====  =====  =====  =====  =====  =====
dist  1     2     3      4      5      6      7      8
====  ====  ====  =====  =====  =====  =====  =====  =====
gain  1976  7666  16384  27078  38458  49152  57870  63560
====  ====  ====  =====  =====  =====  =====  =====  =====

3.3 Burst count
---------------

The bursts counted in section 2.3 for a channel and chirp are written into
the burst-count table, at the block's slot and channel, in the cycle that
the block's last sample leaves the unit. Every channel group of a chirp
leaves before its header is built, so each chirp overwrites all of its
slot's counts, and the output DMA reads the table for the header
(``mit_dma_bursts``). Channels at or above C stay zero. A burst carried
into the next chirp is counted again there.

4 Timing Rules
==============

The detector is 128 samples ahead of the repair inside a block, because
valid is contiguous inside a block. A window hit opens a burst at most 7
samples before the sample that opened it, so an open burst is always known
before its first sample leaves. A burst of at most INTERP_MAX samples that
ends by hang is known, with its interpolation step, at least 17 samples
before its first sample leaves. The repair starts the line's accumulator
ceil(K/2) samples ahead of the burst at xl * 2^25 + step (xl * 2^25 when
K = 1) and adds 2 step every sample. A burst that ends by limit is known when
its first sample leaves. Bursts that follow each other in the repair's queue
are at least HANG + 1 samples apart unless the first ended by limit, so at
most 9 are queued at once. The checker asserts that the 12-entry queue never
overflows, that the bursts of a block are closed in order without overlap,
and that both anchors of an interpolated burst lie in the block.

The detector reads a channel's level from its table entry two cycles before
sample 0 reaches the burst state, and its activity and carry one cycle
before. This is exact because consecutive blocks belong to different
channel groups, so the entry was last written at least one block earlier.
The unit therefore needs at least two channel groups (N_CHANNELS / N_LANES
>= 2), which it checks at elaboration, and the checker asserts that two
consecutive input blocks never share a group. The two tests are compared one stage
ahead of the burst state, against the same product, so LAG stays 3.

5 Verification
==============

The testbench ``dv/unit/refmit/tb_mitigate.sv`` drives the large build
(16 channels, 2 lanes) from block files, with random ``be_en`` stalls and
random gaps between blocks, and compares every output word, every burst
count in the table and every sideband field bit for bit with the model ``dv/unit/refmit/refmit_ref.py``,
which was written from this document. The checker ``hrs_mitigate_checker``
asserts the fixed latency, the hold under a low enable, valid contiguity and
a constant sideband inside output blocks, a new channel group at every input
block, the queue bound, the order of the bursts of a block and the bounds of
interpolated bursts. The tests are
listed below.

===================  =====================================================
test                 stimulus
===================  =====================================================
refmit_mit_review    seed 100, threshold factor 4, tones whose differences
                     are near 1,000, three chirps
refmit_mit_straddle  bursts on channels 3 and 10 straddling the edge
                     between a chirp of S = 900 and the next chirp
refmit_mit_snr       bursts covering up to 5 % of every chirp, taper and
                     interpolate modes (anchors of 8 and 1), against the
                     same chirps clean
refmit_mit_stall     random settings, anchor lengths included, clipped
                     bursts, S below N, 50 % enable stalls
refmit_mit_weak      sweeps of 220 to 350 LSB, 40 to 90 samples long, in
                     noise of 60 LSB rms a part, every mode and anchor 8,
                     4 and 1, 30 % enable stalls
refmit_mit_anchor    bursts at sample 4 and 8, after a limit end, 17
                     samples after another burst, ending by hang on S-1,
                     and of 96 and 97 samples, every anchor length
===================  =====================================================

The review test expects exactly one burst (samples 1 to 128) on every
channel in the first chirp and none afterwards, with the samples from 140 on
unchanged. The straddle test expects the burst to be zeroed up to sample S-1
of the first chirp and from sample 0 of the next. The weak-burst test
expects every sweep to be repaired on at least 60 % of its samples and on
93 % on average, with at most 200 repaired samples more than 8 samples
before or 16 after a sweep. ``make test TESTS=refmit_mit_weak`` (seed 35)
printed a worst share of 0.85, a mean of 0.97 and 4 such samples in its
``pre.log``. A copy of the model without the window test, run on the same
stimulus outside the project's tests, left at least one sweep wholly
unrepaired and repaired 91 % of the sweep samples on average. The anchor
test expects the bursts of each block in order and apart, the burst at
sample 4 interpolated only for anchors of 4 samples or fewer, the 97-sample
burst zeroed, and the bursts at sample 8, after another burst, ending on S-1
and of 96 samples interpolated.

5.1 SNR loss
------------

``refmit_mit_snr`` reports the range-profile SNR of a tone (Hann window, tone
bin power over the mean power of the bins more than 8 away) for the clean
chirp, the interfered chirp unrepaired and the interfered chirp repaired,
over 48 channel blocks a mode. The figures below were measured by
``make test TESTS=refmit_mit_snr`` (seed 33, printed in the test's
``pre.log``). They come from the model's output, which the same test
compares bit for bit with the design. No target
for this figure is set in the requirements.

=====================  =======  ==========  ========  =========  ==========
mode                   clean    unrepaired  repaired  mean loss  worst loss
=====================  =======  ==========  ========  =========  ==========
taper                  71.4 dB  34.2 dB     46.4 dB   25.0 dB    32.5 dB
interpolate, anchor 8  71.3 dB  35.5 dB     58.8 dB   12.6 dB    33.1 dB
interpolate, anchor 1  71.3 dB  35.8 dB     62.5 dB   8.8 dB     30.8 dB
=====================  =======  ==========  ========  =========  ==========

The tone of this test is 8,000 LSB at 7 to 22 cycles a chirp over noise of
40 LSB, so its curvature, not the noise, sets the error of the line. The
line between anchors of 8 samples spans 7 samples more of that curve than
the line between the samples next to the burst, which is why the
single-sample anchor repairs it better.

5.2 Robustness measurement
--------------------------

The requirement is that target SNR degrades by at most 1 dB against the
clean run when interference bursts cover up to 5 % of each chirp. It is
measured at the top level, through the whole back end and the output DMA,
by ``top_robustness`` (large build, seed 1, both simulators) as follows.

The scene is defined as follows.

- Targets: S = N = 2,048, Hann window, all 16 channels. Each channel holds
  three point targets on bin centres, at least 24 bins apart and from DC,
  whose clean SNR after the range FFT lies between 10 and 30 dB, where
  detection is decided (designed 13, 20 and 27 dB, with a random phase in
  every chirp). The thermal noise is 60 LSB rms per part, new in every
  chirp.
- Bursts: a sweeping interferer (start frequency 0.3 to 0.45 cycles a
  sample of either sign, sweeping by up to 0.1 cycles a sample over the
  burst) is added to the clean data. Each channel of each chirp gets bursts
  until 5 % of its samples (102) are used, with lengths log-uniform from 8
  to 128 samples cut to what is left, and amplitudes log-uniform from twice
  the noise rms (170 LSB) to full scale (32,000 LSB). Bursts keep 64
  samples from the chirp edges and 24 from each other. One burst of 128
  samples straddles the boundary between chirps 1 and 2 of channel 6, with
  64 samples in each. A burst inside one chirp is at most 102 samples long,
  so 128 is reached only by the straddling one.
- Settings: threshold factor 4 and a level seed equal to the mean absolute
  difference of the clean data, in both modes.
- Runs: frame 0 holds the clean chirps with mitigation disabled, and frames
  1, 2 and 3 hold the same burst chirps with taper repair, with
  interpolation and with mitigation disabled. The channel state carries
  from frame 1 to frame 2 as it does in operation.

The SNR is measured as follows, from the range spectra read from memory
with the header exponent applied, per channel and target, over the four
chirps of the scene.

- floor F: the mean power of every bin more than 8 bins from each of the
  channel's targets, over the chirps;
- signal P: the mean power of the target's own bin over the chirps, less F;
- SNR = 10 log10(P / F); a target whose P is not above F is lost, with an
  infinite loss;
- loss: the clean run's SNR less the burst run's SNR of the same target.

The figure of a repair mode is the largest loss over the 48 targets. Its
target is 1 dB, and the case fails when a mode misses it or when a clean SNR
falls outside 10 to 30 dB. Two results are reported beside the figures with
no target (FIGURE lines marked ``reported_only``): the same scene with
mitigation disabled, and a second scene of two chirps per frame, in which
every channel holds a strong near target (1,500 LSB, 20 to 60 bins from
DC, about 56 dB) beside a weak far one (designed 20 dB, 0.35 N to 0.45 N),
with bursts drawn the same way. For that scene the weak target's loss is
reported, with the floor taken more than 8 bins from both targets.

The figures of seed 1 were measured by ``make test TESTS=top_robustness``
on both simulators, bit-exact against the top-level model. The figures of
seeds 1 to 5 come from the model study (``python3 dv/model/rob_study.py
--seeds 1 2 3 4 5``), whose top-level model follows this document. Only
seed 1 runs as a test. The figures are listed below.

==========================================  ===========  ===================  =================
figure                                      target       measured, seed 1     model study,
                                                                              seeds 1 to 5
==========================================  ===========  ===================  =================
clean SNR of the 48 targets                 10 to 30 dB  11.89 to 27.40 dB    11.14 to 27.44 dB
SNR loss, taper (median)                    <= 1 dB      0.83 dB (0.34 dB)    0.60 to 0.87 dB
SNR loss, interpolation (median)            <= 1 dB      0.74 dB (0.40 dB)    0.60 to 0.79 dB
SNR loss, mitigation disabled               reported     31 of 48 targets     28 to 34 targets
                                                         below the floor      below the floor
weak beside strong, taper (median)          reported     14.17 dB (11.23 dB)  13.31 to 14.39 dB
weak beside strong, interpolation (median)  reported     16.65 dB (12.97 dB)  15.03 to 18.58 dB
weak beside strong, mitigation disabled     reported     7 of 16 targets      7 to 9 targets
                                                         below the floor      below the floor
==========================================  ===========  ===================  =================

The design before the window test measured 0.96 dB (taper) and 2.14 dB
(interpolation) on seed 1, and its model gave 0.76 to 1.34 dB and 1.60 to
2.18 dB on seeds 1 to 5 (``python3 dv/model/rob_study.py --seeds 1 2 3 4
5``, with the top-level model of that design). ``rob_study.py --why``
traced its losses to three causes, which the window test and the anchor
means answer as follows.

- Undetected bursts near the noise. At threshold factor 4 the difference
  test missed most samples of bursts of a few hundred LSB (an 85-sample
  burst at 178 LSB on seed 1 was 88 % undetected). The window test asks for
  a mean difference above half that threshold over eight samples, and the
  sweeps of ``refmit_mit_weak`` are repaired on 97 % of their samples on
  average.
- Interpolation anchors that hold the interferer. The detector opened one
  sample late or closed early on bursts of a few hundred LSB. A burst that
  the window test opens starts at the first sample of its window, up to 7
  samples early, and an anchor of 8 samples dilutes the residue that one
  such sample holds by eight.
- Interpolation across noise. A line between two single noisy samples adds
  back about two thirds of the noise energy it removes. Anchors of 8
  samples reduce the noise of the end points, and so the noise the line
  adds back, by a factor of eight.

Long anchors follow a strong low-frequency target less closely. On the weak
beside strong scene the median loss of the interpolation rises from 10.50 dB
to a predicted 12.97 dB on seed 1 while its worst loss falls from 17.02 dB
to 16.65 dB, and section 5.1 shows the same effect on a clean tone. A
profile whose channels are dominated by such a target can set ANCHOR to 3.

A strong target beside a weak one costs the weak target 10 to 14 dB
(median) and up to 19 dB in either mode, because repairing 5 % of the
strong tone's samples spreads part of its power over the floor. The same
mechanism sets the losses of ``top_interference``, for which the same
model study predicts 15.55 dB (taper) and 14.77 dB (interpolation) on
seed 1, against 15.55 dB and 18.06 dB measured for the design before the
window test.
