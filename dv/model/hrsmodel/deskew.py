# ----------------------------------------------------------------------------
# deskew.py : deskew multiplier phase and rotation
# ----------------------------------------------------------------------------

import numpy as np

from .numerics import W_PHASE, rnd, rot_neg, sincos


def deskew_phase(curvature, log2n, log2_nmax):
    """Phase ph(m) in 2^-F_DSK turns, closed form."""
    frac = 16 + 2 * log2_nmax
    modulus = 1 << frac
    size = 1 << log2n
    step = (int(curvature) << (2 * (log2_nmax - log2n))) % modulus
    bins = np.arange(size, dtype=np.int64)
    offset = np.where(bins < size // 2, bins, bins - size)
    return (offset * offset * step) % modulus


def deskew_phase_recurrence(curvature, log2n, log2_nmax):
    """Same phase by the bin-to-bin recurrence, for self-test."""
    frac = 16 + 2 * log2_nmax
    modulus = 1 << frac
    size = 1 << log2n
    unit = (int(curvature) << (2 * (log2_nmax - log2n))) % modulus
    out = []
    phase, step = 0, unit
    for m in range(size):
        if m == 0:
            phase, step = 0, unit
        elif m == size // 2:
            phase = (int(curvature) << (2 * log2_nmax - 2)) % modulus
            step = (-(size - 1) * unit) % modulus
        else:
            phase, step = (phase + step) % modulus, (step + 2 * unit) % modulus
        out.append(phase)
    return np.array(out, dtype=np.int64)


def deskew_words(curvature, log2n, log2_nmax):
    frac = 16 + 2 * log2_nmax
    return rnd(deskew_phase(curvature, log2n, log2_nmax), frac - W_PHASE) & ((1 << W_PHASE) - 1)


def deskew(re, im, curvature, log2n, log2_nmax):
    c, s = sincos(deskew_words(curvature, log2n, log2_nmax))
    return rot_neg(re, im, c, s)
