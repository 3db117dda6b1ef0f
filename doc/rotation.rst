.. ----------------------------------------------------------------------------
.. rotation.rst : rotation, window and bin selection units
.. ----------------------------------------------------------------------------

====================================
Harar-RSP Rotation and Output Units
====================================

:Release: 1.2

1 Design
========

The rotation units apply the phase corrections of the back end and shape the
range spectrum. The compensator (``hrs_compensate``) runs twice in the chain,
as step 1 ahead of FFT A and as step 3 after FFT B. The deskew multiplier
(``hrs_deskew``) sits between FFT A and FFT B. The window (``hrs_window``)
feeds FFT C, and bin selection (``hrs_bin_select``) trims the output of FFT C
for the output DMA. The arithmetic of every unit is the one of the Harar-RSP
Numeric Format, and the units match it bit for bit.

Every unit carries N_LANES lanes in lockstep and follows the back-end block
protocol. All registers are enabled by ``be_en``, so a stall freezes the whole
pipeline, and every latency below is counted in enabled cycles. A unit with a
fixed latency keeps the block framing of its input, so an output block has no
bubbles when its input block had none. Valid bits and block state are reset
asynchronously by ``rst_n``. Data registers carry no reset, because valid
qualifies them.

The latencies of the units are given in the following table.

======================  ==========  ==================================================
Unit                    Latency     Notes
======================  ==========  ==================================================
``hrs_sincos``          20          phase to (c, s), no valid
``hrs_rotate``          3           sample and (c, s) to rotated sample
``hrs_phase_rotate``    25          sample to rotated sample, phase one cycle later
``hrs_compensate``      25          one phase rotator
``hrs_deskew``          25          one phase rotator
``hrs_window``          6           table read, two multiply stages, shift, round,
                                    saturate
``hrs_bin_select``      2           output only on kept bins
======================  ==========  ==================================================

2 Sine and Cosine Generator
===========================

``hrs_sincos`` is an unrolled CORDIC with one iteration a stage. The first
iteration always turns forward from (X0, 0), so its stage only subtracts
ATAN[0] from the angle. The other 17 stages each hold one add of 21 bits on x
and y and one of 24 bits on z, with the shift wired. A rounding stage forms
c0 and s0, and a quadrant stage negates and swaps them into the output
register. The angle table and X0 are constants in the source, computed by
``dv/unit/dsp/dsp_ref.py``.

The latency is exported as the parameter ``LATENCY``. A user instantiates the
generator with its own copy of the value, and elaboration fails if the
structure no longer matches it.

The ports of the generator are listed below.

=====================  =========  ==============================================
Port                   Width      Description
=====================  =========  ==============================================
``clk``                1          clock
``rst_n``              1          unused, the pipeline carries data only
``en``                 1          advances every stage
``sincos_in_phase``    20         phase, 1 turn = 2^20
``sincos_out_trig``    2 x 18     ``hrs_trig_t``, (c, s) with 1.0 = 2^16
=====================  =========  ==============================================

3 Rotation
==========

3.1 Lane rotation
-----------------

``hrs_rotate`` forms rot_neg, or rot_pos when ``POSITIVE`` is set, for one
lane of width W. Each sample component is split into a signed upper and an
unsigned lower part of W/2 bits, and each trig value into a signed upper and
an unsigned lower half of 9 bits, so the first stage holds sixteen products of
at most 12 x 10 bits. The second stage adds, for the upper and the lower part
of the sample, the partial products of the whole trig value and the cross
terms, with the rounding constant on the lower sums. The third stage merges
the two parts with one add of W + 20 bits and registers bits 16 to W + 15. No saturation is applied, because a normalized
input keeps the result inside 21 bits of magnitude. The bound checkers of the
users watch that bound.

3.2 Phase rotator
-----------------

``hrs_phase_rotate`` holds the rotation pipeline that the compensator and the
deskew multiplier share. The user keeps a wide phase register, in which one
turn is 2^(PHASE_LSB + 20), and loads it on the enabled cycle that takes the
sample. The rotator rounds bits PHASE_LSB + 19 to PHASE_LSB - 1 of that
register into the 20-bit generator phase at stage s2 and drives one
``hrs_sincos``. Each lane waits in a 22-stage delay line to meet the
generator output and then passes through one ``hrs_rotate``, which forms
rot_neg, or rot_pos when POSITIVE is set. Valid and the block sideband are
delayed alongside, so a sample leaves 25 enabled cycles after it entered.

The parameters and the values that the users set are given in the following
table.

==============  ============  ================  ================================
Parameter       Compensator   Deskew            Description
==============  ============  ================  ================================
N_LANES         N_LANES       N_LANES           lanes rotated by one phase
W_PHASE_IN      48            F_DSK             width of the wide phase
PHASE_LSB       20            F_DSK - 20        lowest bit of the generator phase
POSITIVE        STEP3         0                 rot_pos instead of rot_neg
==============  ============  ================  ================================

Elaboration fails when PHASE_LSB is zero or PHASE_LSB + 20 exceeds
W_PHASE_IN.

The ports of the rotator are listed below. Data lanes are packed ``{q, i}``.

=====================  ========================  ==========================================
Port                   Width                     Description
=====================  ========================  ==========================================
``be_en``              1                         back-end enable
``pr_in_valid``        1                         input sample
``pr_in_data``         N_LANES x 2 x 22          input lanes
``pr_in_sb``           ``hrs_block_sb_t``        input sideband
``pr_in_phase_s1``     W_PHASE_IN                wide phase of the sample taken on the
                                                 previous enabled cycle
``pr_out_valid``       1                         output sample
``pr_out_data``        N_LANES x 2 x 22          rotated lanes
``pr_out_sb``          ``hrs_block_sb_t``        sideband, delayed unchanged
=====================  ========================  ==========================================

4 Compensator
=============

4.1 Structure
-------------

The compensator holds a phase synthesizer and one phase rotator, which all
lanes share. The parameters select the step, as shown in the following
table.

=============  ========  ========  ===========  ================================
Instance       STEP3     W_IN      NORMALIZE    Input
=============  ========  ========  ===========  ================================
step 1         0         18        1            chirp-buffer sample
step 3         1         22        0            FFT B output
=============  ========  ========  ===========  ================================

With NORMALIZE set, the first stage shifts each 18-bit component left by
L = -exponent and saturates it to 21 bits. The shifter covers L up to 31,
while the checker expects the chirp exponent range of -20 to -3.

4.2 Phase synthesizer
---------------------

The nine forward-difference registers hold 48-bit values. On the first sample
of a block they are loaded from ``slot_coef[sb.slot]``, and on every later
sample each register adds its successor shifted right by
k = log2n + F_(j+1) - F_j, which lies in 3 to 11. The shift is a 4-way select
on a per-block copy of log2n.

Each register is held as ``(high + carry) * 2^24 + low``, with a 24-bit
``high``, a 24-bit ``low`` and a carry of 0 to 3 above ``low`` that has not
yet been added into ``high``. An advance adds ``high``, the own carry and the
upper half of the shifted successor, and apart from that adds ``low``, the
lower half of the shifted successor and the successor's carry shifted by k.
No carry crosses bit 24 within the cycle, so the loop holds sums of 24 and
26 bits instead of one of 48 bits. The shifted successor is filled with the
sign of its ``high + carry``, which differs from the sign of ``high`` when the
carry wraps ``high`` past its largest value. The result equals the 48-bit
recurrence of the numeric format bit for bit, wrap included.

The phase of the sample just taken is ``high + carry`` of d_0 joined to its
``low``, and it drives the phase rotator, which rounds its bits 39 to 19 into
the 20-bit generator phase. The normalized samples enter the rotator
directly.

4.3 Ports
---------

The ports of the compensator are listed below. Data lanes are packed
``{q, i}``.

======================  ========================  =====================================
Port                    Width                     Description
======================  ========================  =====================================
``be_en``               1                         back-end enable
``slot_coef``           N_SLOTS x ``hrs_coef_t``  E_0 to E_8 of each slot
``comp_in_valid``       1                         input sample
``comp_in_data``        N_LANES x 2 x W_IN        input lanes
``comp_in_sb``          ``hrs_block_sb_t``        input sideband
``comp_out_valid``      1                         output sample
``comp_out_data``       N_LANES x 2 x 22          rotated lanes
``comp_out_sb``         ``hrs_block_sb_t``        sideband, delayed unchanged
======================  ========================  =====================================

5 Deskew Multiplier
===================

The deskew multiplier keeps a bin phase and a phase step of
F_DSK = 16 + 2 LOG2_NMAX bits. On the first bin of a block the phase is
cleared and the step is loaded with u, the slot curvature shifted left by
2 (LOG2_NMAX - log2n). The curvature and u are kept for the block. The restart
values for bin N/2 are prepared ahead. The phase is the curvature shifted by a
constant, and the step -(N - 1) u is formed as u - N u, a shift select and one
subtract, recomputed on every enabled cycle. Bin N/2 follows at least 128
cycles after the first bin, so the value has long settled. A bin counter with
a per-block copy of N/2 selects the restart. The other bins use one add on the
phase and one on the step. The bin phase drives a phase rotator with POSITIVE
clear, so every lane gets ``rot_neg``, and the block exponent passes through.

The port ``slot_curvature`` is packed as N_SLOTS x 32 signed bits, indexed by
``sb.slot``. The other ports follow the compensator, with the prefix ``dsk_``.

6 Window
========

6.1 Table banks
---------------

The window table has two banks, each an ``hrs_ram_sp`` of 2^LOG2_NMAX words
of 18 bits. A chirp reads the bank named by ``slot_window_bank[sb.slot]`` at
the sample index, which restarts at zero on the first sample of a block. The
host writes and reads the bank that no chirp uses, through the port below.
Read data appears on ``win_host_rdata`` one clock after the access. Host
accesses do not wait for ``be_en``. Should a chirp read and a host access meet
on one bank, the chirp read is served and a host write is dropped. The
checker reports that case, and also a host access to a bank that
``win_bank_busy`` marks as busy.

The host port is given in the following table.

=====================  ===============  ==========================================
Port                   Width            Description
=====================  ===============  ==========================================
``win_host_en``        1                access this cycle
``win_host_we``        1                write when ``win_host_en``
``win_host_bank``      1                bank of the access
``win_host_addr``      LOG2_NMAX        table index
``win_host_wdata``     18               table value, 1.0 = 2^17
``win_host_rdata``     18               read data, one clock after the access
``win_bank_busy``      2                banks in use by a chirp, for the checker
=====================  ===============  ==========================================

6.2 Data path
-------------

The alignment shift t - 1 is formed at the input from the block exponent and
``slot_exp_chirp[sb.slot]``. Each component then passes through the stages of
the following table.

=======  ========================================================================
Stage    Operation
=======  ========================================================================
s1       table word from the RAM, shift amount registered
s2       table word selected by bank and registered
s3       four partial products of at most 12 x 10 bits, the sample and the
         table word each split into a signed upper and an unsigned lower part
s4       40-bit product
s5       product placed 32 bits up and shifted right by t - 1 + 32, clamped to
         0 to 72
s6       ``(y + 1) >>> 1`` on the low 32 bits and saturation to 29 bits
=======  ========================================================================

A left shift beyond 32 bits and a right shift beyond the product give the
same result as the clamped shift, a saturated value or zero. In s6 the
saturation bounds are compared on y before rounding, where a rounded value
above 2^28 - 1 is y >= 2^29 - 1 and one below -(2^28 - 1) is y <= -2^29, so
the compares run beside the rounding add. The output
sideband carries ``exp_chirp`` as its exponent.

7 Bin Selection
===============

Bin selection counts the bins of each block and keeps those from
``bin_first`` to ``min(bin_first + bin_count, N) - 1``. The first stage
registers the sample and its bin index on every enabled cycle, and the second
compares and drives ``bs_out_valid`` only on kept bins. The first and last
kept bin are taken from the slot table and the block's size only when the
first beat of a block is accepted, and the stage-1 bound registers, which
load on that beat alone, hold them for the rest of the block. The first beat
is therefore judged with the table value read on it, and every later beat
with the same value. A chirp's slot can be freed and loaded by the next chirp
while the discarded tail of the chirp's last block still passes (Harar-RSP
Interface Datasheet, section 4.1), and that tail keeps the span of its own
block.

The output sideband marks the first and the last kept bin, and
``bs_out_bin`` gives the bin index. A block with a span of zero bins, such as
a count of zero or a first bin at or beyond N, gives no output at all, so its
sideband does not reach the output DMA. The register file refuses such a
span (Harar-RSP Interface Datasheet, section 6.3), and the bounds are signed
so that the unit still keeps no bin of it.

8 Checkers
==========

Each unit has a bound checker, and all four use ``hrs_block_checker`` on
their input and output streams. The checks are listed in the following table.

===================================  =============================================
Check                                Units
===================================  =============================================
valid on every enabled cycle inside  all, input and output
a block
first only outside a block, last     all, input and output
ends it
sideband constant inside a block     all, input and output
2^log2n samples per block            all inputs, all outputs but bin selection
one slot for all blocks of a chirp   all, input and output
log2n within MIN_LOG2N to LOG2_NMAX  all inputs
input components within 2^20         step 3 compensator, deskew
output components within 2^21 - 1    compensator, deskew
chirp exponent within -20 to -3      step 1 compensator
host access only to an idle bank     window
chirp read only from a busy bank     window
no host access on the chirp bank     window
bin count a multiple of four         bin selection
kept bins consecutive and below N    bin selection
kept bins those of the span read at  bin selection
the block's first beat
span bounds changed only by an       bin selection
accepted first beat
===================================  =============================================

9 Verification
==============

The unit testbenches in ``dv/unit/dsp/`` drive vectors written by
``gen_dsp.py`` from the bit-exact model ``dsp_ref.py``. They insert random
``be_en`` stalls (25 % by default, 50 % in the small builds) and 0 to 3 idle
cycles between blocks, and they rotate chirps over all four slots. Every
output is compared bit for bit. The bin selection testbench also fails a run
in which no stall holds a first beat, none holds one behind the last beat of
the block before, or none falls between blocks. The tests are declared in
``dsp.mk`` and listed below.

================================  =====================================================
Test                              Stimulus
================================  =====================================================
``dsp_sincos``                    200,019 phases, the quadrant edges included
``dsp_compensate_step1``          24 chirps, N = 256 to 2,048, polynomial orders 1 to
                                  8 up to 2 rad peak, 1 % clipped samples
``dsp_compensate_step3``          24 chirps, rot_pos on 22-bit input
``dsp_compensate_small``          N_LANES = 1, N = 256 to 1,024
``dsp_deskew_large``              20 chirps, curvatures 0, +-1, the 32-bit extremes
                                  and random signed values
``dsp_deskew_small``              N_LANES = 1, LOG2_NMAX = 10
``dsp_window_large``              t from -43 to 47, saturation, both banks, host
                                  writes beside the chirp and read-back
``dsp_window_small``              N_LANES = 1, LOG2_NMAX = 10
``dsp_bin_select_large``          spans at bin 0, at N - 1, truncated at N, empty
``dsp_bin_select_small``          N_LANES = 1, LOG2_NMAX = 10
``dsp_bin_select_rewrite_large``  slot entry rewritten inside every block, after the
                                  first beat (bins 0 to 35 and a late span in turn)
                                  or after a random beat
``dsp_bin_select_rewrite_small``  the same with N_LANES = 1, LOG2_NMAX = 10
================================  =====================================================

The pre-steps also check the model against float64 and stop the test when a
limit is missed. The limits and the worst values of the stimulus above are
given in the following table.

=============================  ===============  ===============  ===========================
Quantity                       Limit            Worst seen       Target
=============================  ===============  ===============  ===========================
sincos error against float     2^-15            0.918 x 2^-15    ``make test TESTS=dsp_sincos``
synthesized e(n), N = 2,048,   2^-20 turns rms  0.075 x 2^-20    ``make test TESTS=dsp_compensate_step3``
rms error against float
deskew phase against           2^-18 turns      0.125 x 2^-18    ``make test TESTS=dsp_deskew_large``
D m^2 / N^2
=============================  ===============  ===============  ===========================

The pre-step of ``dsp_sincos`` also runs ``compare_model.py``, which sets
``dsp_ref.py`` against the reference model in ``dv/model/hrsmodel`` (every
phase of the generator, rotations, the phase synthesizer, deskew phases,
window alignment and span lengths) and fails on any disagreement.

10 Known Issues
===============

The Numeric Format, section 3, gives ATAN in 2^-24 turns but scales the
CORDIC angle by 2^6, which is 2^-26 turns. Read literally, z starts beyond the
convergence range of the CORDIC, and the result is wrong over most of each
quadrant. The RTL and both models scale by 2^4, which matches the unit of
ATAN and gives the accuracy in section 9.
