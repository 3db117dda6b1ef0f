# ----------------------------------------------------------------------------
# dsp_ref.py : bit-exact model of the rotation units
# ----------------------------------------------------------------------------
"""Integer model of the sine and cosine generator, the rotations, the phase
synthesizer, the deskew multiplier, the window and the bin selection, after
the Harar-RSP Numeric Format (sections 2.4, 3, 4, 6, 7 and 8)."""

import math

# ============================================================================
# Widths
# ============================================================================

W_COND = 18
W_BE = 22
W_TRIG = 18
W_PHASE = 20
W_FD = 48
N_FD = 9
W_WIN = 29
W_OUT = 32
FD_FRAC = [40, 40, 36, 31, 27, 24, 21, 19, 18]

# The phase enters the CORDIC in units of 2^-24 turns, the unit of ATAN.
# Numeric Format section 3 writes the scale as 2^6, which does not match
# that unit; see ZSCALE_LOG2 below.
N_ITER = 18
ZSCALE_LOG2 = 4


# ============================================================================
# Operators
# ============================================================================

def rnd(x, k):
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    if k == 0:
        return x
    return x << (-k)


def sat(x, w):
    top = (1 << (w - 1)) - 1
    return max(-top, min(top, x))


def bitlen(p):
    return p.bit_length()


def rnd_away(r):
    return int(math.copysign(math.floor(abs(r) + 0.5), r))


def wrap(x, w):
    half = 1 << (w - 1)
    return ((x + half) % (1 << w)) - half


def to_unsigned(x, w):
    return x & ((1 << w) - 1)


def to_signed(x, w):
    x &= (1 << w) - 1
    return x - (1 << w) if x >> (w - 1) else x


# ============================================================================
# Sine and cosine
# ============================================================================

ATAN = [rnd_away(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 24)
        for i in range(N_ITER)]
CORDIC_GAIN = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(N_ITER))
X0 = rnd_away(2 ** 19 / CORDIC_GAIN)


def sincos(phase, zscale_log2=ZSCALE_LOG2):
    phase &= (1 << W_PHASE) - 1
    quadrant = phase >> 18
    x, y, z = X0, 0, (phase % (1 << 18)) << zscale_log2
    for i in range(N_ITER):
        if z >= 0:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        else:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
    c0, s0 = rnd(x, 3), rnd(y, 3)
    return [(c0, s0), (-s0, c0), (-c0, -s0), (s0, -c0)][quadrant]


# ============================================================================
# Rotations
# ============================================================================

def rot_neg(xi, xq, c, s):
    return rnd(xi * c + xq * s, 16), rnd(xq * c - xi * s, 16)


def rot_pos(xi, xq, c, s):
    return rnd(xi * c - xq * s, 16), rnd(xq * c + xi * s, 16)


# ============================================================================
# Compensator
# ============================================================================

def normalize(v, shift):
    return sat(v << shift, 21)


def synth_phases(coef, log2n):
    """Register d_0 at each sample of a block of 2^log2n samples."""
    d = [wrap(e, W_FD) for e in coef]
    out = []
    for _ in range(1 << log2n):
        out.append(d[0])
        d = [wrap(d[j] + (d[j + 1] >> (log2n + FD_FRAC[j + 1] - FD_FRAC[j])),
                  W_FD) for j in range(N_FD - 1)] + [d[N_FD - 1]]
    return out


def phase_of(d0):
    return rnd(d0, 20) & ((1 << W_PHASE) - 1)


def compensate(block, coef, log2n, step3, exponent=None):
    """block: list of samples, each a list of (i, q) per lane."""
    rotate = rot_pos if step3 else rot_neg
    out = []
    for sample, d0 in zip(block, synth_phases(coef, log2n)):
        c, s = sincos(phase_of(d0))
        lanes = []
        for i, q in sample:
            if exponent is not None:
                i, q = normalize(i, -exponent), normalize(q, -exponent)
            lanes.append(rotate(i, q, c, s))
        out.append(lanes)
    return out


def forward_differences(poly, log2n):
    """E_j from a float polynomial e(n) in turns, n in samples."""
    n_points = 1 << log2n
    values = [float(sum(a * n ** k for k, a in enumerate(poly)))
              for n in range(N_FD)]
    coef = []
    for j in range(N_FD):
        delta = sum((-1) ** (j - k) * math.comb(j, k) * values[k]
                    for k in range(j + 1))
        coef.append(round(delta * n_points ** j * 2 ** FD_FRAC[j]))
    return coef


# ============================================================================
# Deskew
# ============================================================================

def deskew_phases(curvature, log2n, log2_nmax):
    f_dsk = 16 + 2 * log2_nmax
    mask = (1 << f_dsk) - 1
    n_points = 1 << log2n
    u = (curvature << (2 * (log2_nmax - log2n))) & mask
    out = []
    ph = st = 0
    for m in range(n_points):
        if m == 0:
            ph, st = 0, u
        elif m == n_points // 2:
            ph = (curvature << (2 * log2_nmax - 2)) & mask
            st = (-(n_points - 1) * u) & mask
        else:
            ph, st = (ph + st) & mask, (st + 2 * u) & mask
        out.append(rnd(ph, f_dsk - 20) & ((1 << W_PHASE) - 1))
    return out


def deskew(block, curvature, log2n, log2_nmax):
    out = []
    for sample, phase in zip(block, deskew_phases(curvature, log2n,
                                                  log2_nmax)):
        c, s = sincos(phase)
        out.append([rot_neg(i, q, c, s) for i, q in sample])
    return out


# ============================================================================
# Window and bin selection
# ============================================================================

def window(block, table, exp_block, exp_chirp):
    shift = 17 - (exp_block - exp_chirp)
    return [[(sat(rnd(i * w, shift), W_WIN), sat(rnd(q * w, shift), W_WIN))
             for i, q in sample] for sample, w in zip(block, table)]


def bin_select(log2n, bin_first, bin_count):
    """Kept bin indices of one block."""
    stop = min(bin_first + bin_count - 1, (1 << log2n) - 1)
    return list(range(bin_first, stop + 1))
