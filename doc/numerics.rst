.. ----------------------------------------------------------------------------
.. numerics.rst : bit-exact arithmetic of the Harar-RSP data path
.. ----------------------------------------------------------------------------

==========================
Harar-RSP Numeric Format
==========================

:Release: 1.2

1 Conventions
=============

Every data path value is a two's-complement integer. A complex sample is a
pair of equal-width integers (I, Q). The arithmetic below is exact: the
reference model and the RTL must produce the same bits.

The operators used in this document are listed below.

=================  ============================================================
operator           meaning
=================  ============================================================
``x >>> k``        arithmetic shift right, which is floor(x / 2^k)
``rnd(x, k)``      for k > 0, ``(x + 2^(k-1)) >>> k`` (round half up); for
                   k = 0, x; for k < 0, x * 2^(-k)
``sat(x, W)``      clamp x to [-(2^(W-1) - 1), 2^(W-1) - 1] (symmetric)
``bitlen(p)``      number of bits of a non-negative integer p, bitlen(0) = 0
``peak(block)``    largest max(abs(I), abs(Q)) over the samples of a block
``rnd_away(r)``    nearest integer to the real r, ties away from zero
=================  ============================================================

Widths named in this document are listed below. The large and the small build
use the same widths. Only LOG2_NMAX differs (11 and 10).

===============  =======  ====================================================
name             value    use
===============  =======  ====================================================
W_IN             16       raw transceiver I and Q
W_COND           18       conditioner output, chirp-buffer sample
W_MANT           20       back-end mantissa, a normalized block has
                          peak(block) <= 2^20
W_BE             22       back-end sample (sign, guard bit, 20-bit mantissa)
W_TRIG           18       sine, cosine and twiddle values, 1.0 = 2^16
W_PHASE          20       phase input of the sine and cosine generator, turns
W_FD             48       forward-difference register of the phase synthesizer
W_WIN            29       window output and range FFT input
W_OUT            32       range spectrum I and Q written to memory
W_EXP            8        signed exponent
===============  =======  ====================================================

An exponent e states that a mantissa m stands for the value m * 2^e, in units
of the conditioner's output LSB. The forward transform is the plain sum
``X[k] = sum x[n] W^(nk)`` with ``W = exp(-j 2 pi / N)``. The inverse
transform is ``x[n] = (1/N) sum X[k] W^(-nk)``, and its 1/N is carried in the
exponent only.

2 Front End
===========

2.1 Clip flag
-------------

A raw sample of a channel is clipped when I >= CLIP_LEVEL, I <= -CLIP_LEVEL,
Q >= CLIP_LEVEL or Q <= -CLIP_LEVEL. CLIP_LEVEL is the 15-bit register field
of the interface specification, so the reset value 32767 flags exactly the
samples at the rails.

2.2 Conditioner
---------------

Each receive channel and the reference lane run the steps below on every
accepted beat. Coefficients are those active for the beat's frame.

DC removal keeps a 34-bit signed state ``dc`` with 16 fractional bits. With
DC_SHIFT = 0 the step is off, ``dc`` is held at zero and ``y0 = x``. With
DC_SHIFT = s in 1..15::

    y0 = x - rnd(dc, 16)                       (18 bits, cannot overflow)
    if not clipped: dc = dc + ((x * 2^16 - dc) >>> s)

The update uses the beat's own x after y0 is formed, and a clipped sample of
that channel leaves ``dc`` unchanged.

The IQ matrix uses four signed 18-bit coefficients A, B, C, D with 1.0 = 2^16::

    y1i = sat(rnd(A * y0i + B * y0q, 16), 18)
    y1q = sat(rnd(C * y0i + D * y0q, 16), 18)

The gain and phase step uses the signed 18-bit complex coefficient
G = GR + j GI with 1.0 = 2^16::

    y2i = sat(rnd(GR * y1i - GI * y1q, 16), 18)
    y2q = sat(rnd(GR * y1q + GI * y1i, 16), 18)

The reference lane has no gain step, so its output is y1. The reset
coefficients (A = D = 2^16, B = C = 0, G = 2^16, DC_SHIFT = 0) pass the raw
sample through unchanged.

2.3 Chirp buffer word and chirp exponent
----------------------------------------

The chirp buffer stores ``{clip, y2q, y2i}`` (37 bits) per sample. While a
chirp is written, the buffer keeps ``pk``, the peak of all receive channels
over samples 0 to S-1, leaving out clipped samples. At close::

    L          = 20 - bitlen(pk)        if pk > 0, else 20
    exp_chirp  = -L

Because pk < 2^17, L lies in 3..20.

2.4 Normalization at the start of the back end
----------------------------------------------

The compensator's step 1 input turns each 18-bit sample v into the 22-bit
mantissa ``sat(v * 2^L, 21)``. An unclipped sample is never saturated. The
block exponent of every block of the chirp is exp_chirp. Samples n >= S and
samples that were never received are zero, with the clip bit clear.

3 Sine and Cosine Generator
===========================

``hrs_sincos`` maps a 20-bit phase P (turns, 1 turn = 2^20) to (c, s), the
cosine and sine of 2 pi P / 2^20, as 18-bit integers with 1.0 = 2^16. It is a
CORDIC in rotation mode over one quadrant, followed by a quadrant rotation.
The constants are listed below (computed in float64).

=========  ===================================================================
constant   value
=========  ===================================================================
N_ITER     18 iterations, i = 0 to 17
ATAN[i]    rnd_away(atan(2^-i) / (2 pi) * 2^24), the angle in 2^-24 turns
K          product over i = 0 to 17 of sqrt(1 + 2^(-2i))
X0         rnd_away(2^19 / K)
=========  ===================================================================

The steps are::

    q = P >> 18                      (quadrant, 2 bits)
    x = X0, y = 0, z = (P mod 2^18) * 2^4      (2^-24 turns, as ATAN)
    for i in 0..17:
        if z >= 0: x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]
        else:      x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
    c0 = rnd(x, 3), s0 = rnd(y, 3)
    q = 0: (c, s) = ( c0,  s0)        q = 1: (c, s) = (-s0,  c0)
    q = 2: (c, s) = (-c0, -s0)        q = 3: (c, s) = ( s0, -c0)

All updates of one iteration use the values from before that iteration.

3.1 Rotations
-------------

A rotation of a back-end sample x by the angle of (c, s) is one of the two
forms below. The result keeps the LSB of x. Its components stay below 2^21,
so it fits W_BE without saturation.

=============================  ================================================
form                           result
=============================  ================================================
rot_neg(x, c, s), exp(-j a)    ``yi = rnd(xi*c + xq*s, 16)``,
                               ``yq = rnd(xq*c - xi*s, 16)``
rot_pos(x, c, s), exp(+j a)    ``yi = rnd(xi*c - xq*s, 16)``,
                               ``yq = rnd(xq*c + xi*s, 16)``
=============================  ================================================

4 Phase Synthesizer
===================

The compensator forms e(n), the phase error in turns, for n = 0 to N-1 of
every block by forward differencing. It keeps nine signed 48-bit registers
d_0 to d_8. Register d_j holds the j-th forward difference of e scaled by
N^j, with F_j fractional bits::

    j      0   1   2   3   4   5   6   7   8
    F_j   40  40  36  31  27  24  21  19  18

At sample 0 of a block, d_j is loaded with the chirp's coefficient E_j (nine
signed 48-bit values, section 6 of the interface specification). After each
sample every register advances at once, using the values from before the
step::

    d_j = d_j + (d_(j+1) >>> (LOG2N + F_(j+1) - F_j))     for j = 0..7
    d_8 unchanged

The additions wrap modulo 2^48. The phase of sample n is the register d_0 as
it stands at that sample, and the generator input is
``P = rnd(d_0, 20) mod 2^20``. Step 1 rotates with rot_neg and step 3 with
rot_pos, using (c, s) = sincos(P).

With every E_j zero, e(n) = 0 and P = 0, for which the generator returns
(c, s) = (2^16, 1), the residue of its last iteration. Both rotations then
turn by 2^-16 rad and can change the LSB of a sample, far inside the
rounding budget of section 9.

5 FFT Engine
============

5.1 Flow graph
--------------

For a block of N = 2^n samples, the engine computes a decimation-in-frequency
transform as a sequence of radix-2^2 stage pairs. Where n is odd, one radix-2
stage comes first. The arrays below are in the engine's internal order (time
order of the block). After the last stage, position p holds bin bitrev_n(p),
and the reorder buffer writes bin k to output position k.

A radix-2 stage on a sub-block of length L = 2M, at offset o, is::

    for t in 0..M-1:
        a = x[o+t], b = x[o+M+t]
        x[o+t]   = a + b
        x[o+M+t] = (a - b) * TW(t, L)              (twiddle rounding, 5.2)
    then each half (length M) is transformed on its own

A radix-2^2 stage pair on a sub-block of length L = 4M at offset o is::

    first stage (BF2I):
        for t in 0..2M-1:
            a = x[o+t], b = x[o+2M+t]
            x[o+t] = a + b,  x[o+2M+t] = a - b
    second stage (BF2II), for h in 0..1:
        for t in 0..M-1:
            u = x[o+2Mh+t], v = x[o+2Mh+M+t]
            if h = 1: v = -j v  (forward)  or  v = +j v  (inverse)
            x[o+2Mh+t]   = u + v
            x[o+2Mh+M+t] = u - v
    twiddle, for h, g in 0..1 and t in 0..M-1:
        x[o+2Mh+Mg+t] = x[o+2Mh+Mg+t] * TW(t * (h + 2g), L)
    then each quarter (length M) is transformed on its own

Multiplication by -j or +j is exact (swap and negate). Additions are exact.
The twiddle is skipped where its exponent is zero (it is 1), and the last pair
(L = 4) has exponent zero throughout.

5.2 Twiddles
------------

TW(e, L) stands for W_L^e = exp(-j 2 pi e / L) in the forward transform and
its conjugate in the inverse. It is taken from one table for N_MAX, at index
m = e * N_MAX / L, with::

    TC[m] = rnd_away(cos(2 pi m / N_MAX) * 2^16)
    TS[m] = rnd_away(sin(2 pi m / N_MAX) * 2^16)

A forward twiddle product is rot_neg(x, TC[m], TS[m]) and an inverse one is
rot_pos(x, TC[m], TS[m]), both from section 3.1, keeping the LSB of x. The
table is generated, with its generator in scripts/.

5.3 Widths and growth
---------------------

The input of engines A and B is a normalized block after one rotation, so
every sample has magnitude at most sqrt(2) * 2^20 and the 22-bit word keeps
one guard bit. Engine C sign-extends its 29-bit input by one guard bit to 30
bits. Every stage then adds one bit, so after s stages the word is 22 + s
(engines A and B) or 30 + s (engine C) bits wide, and no stage can saturate
or overflow. A twiddle product keeps the width of its stage.

5.4 Block floating point mode (engines A and B)
-----------------------------------------------

Engines A and B take W_BE = 22-bit input. At the output, with v the
full-width result and pk = peak(v) over every sample of every lane of the
block (the P lanes of a channel group share one block exponent)::

    r     = bitlen(pk) - 20     if pk > 0, else 0      (r may be negative)
    out   = rnd(v, r)                                   (22 bits)
    e_out = e_in + r            (forward, engine A)
    e_out = e_in + r - n        (inverse, engine B)

After this step the block is normalized again, peak(out) <= 2^20.

5.5 Fixed mode (engine C)
-------------------------

Engine C takes W_WIN = 29-bit input and always shifts by
R_C = W_WIN + LOG2_NMAX - W_OUT (8 in the large build, 7 in the small)::

    out   = sat(rnd(v, R_C), 32)
    e_out = e_in + R_C

so every channel of a chirp leaves engine C on one exponent, whatever N is.

6 Deskew Multiplier
===================

The deskew multiplier rotates bin m of engine A's natural-order output by
exp(-j 2 pi phi(m)). With D the chirp's DESKEW_CURVATURE (a signed 32-bit
value in units of 2^-16 turns) and F_DSK = 16 + 2 * LOG2_NMAX, the phase and
its step are unsigned F_DSK-bit integers in units of 2^-F_DSK turns, and all
arithmetic below is modulo 2^F_DSK::

    u     = D * 2^(2 * (LOG2_NMAX - n))          (D / N^2)
    bin 0:        ph = 0,                st = u
    bin N/2:      ph = D * 2^(2*LOG2_NMAX - 2),  st = -(N - 1) * u
    other bins:   ph = ph + st,          st = st + 2u     (from the bin before)
    P = rnd(ph, F_DSK - 20) mod 2^20
    y = rot_neg(x, sincos(P))

So phi(m) = D m^2 / N^2 for m < N/2 and D (m - N)^2 / N^2 from N/2 on. The
sign convention of D is given in the interface specification, section on the
chirp record. The output keeps engine A's block exponent.

7 Window and Exponent Alignment
===============================

The window unit multiplies sample n of each block (engine B's output after
step 3, mantissa m, block exponent e_b) by WIN[n], an unsigned 18-bit table
value with 1.0 = 2^17, and aligns the block to the chirp exponent::

    t   = 17 - (e_b - exp_chirp)
    out = sat(rnd(m * WIN[n], t), 29)

rnd with t <= 0 is a left shift. The output LSB weighs 2^exp_chirp, and the
block exponent passed to engine C is exp_chirp.

8 Bin Selection and Output
==========================

Bin selection keeps bins BIN_FIRST to BIN_FIRST + BIN_COUNT - 1 of engine C's
natural-order output (section 7 of the interface specification). The 32-bit
I and Q of a kept bin go to memory as they are. The chirp header carries
e_out = exp_chirp + R_C, so a written value w stands for w * 2^e_out
conditioner LSBs of the windowed, corrected range spectrum.

9 Rounding Points
=================

The rounding points of the receive path are listed below. Each one is
budgeted at -80 dB or better against full scale, so the chain meets 70 dB
SQNR against the float64 model.

==========================  ===================================================
point                       rounding
==========================  ===================================================
conditioner                 IQ matrix and gain, to 18 bits
step 1                      rot_neg to 22 bits
engine A                    each twiddle product, the output normalization
deskew                      rot_neg to 22 bits
engine B                    each twiddle product, the output normalization
step 3                      rot_pos to 22 bits
window                      alignment to 29 bits
engine C                    each twiddle product, the output rounding to 32
==========================  ===================================================
