# ----------------------------------------------------------------------------
# phase.py : phase synthesizer by forward differencing
# ----------------------------------------------------------------------------

import functools
import math

import numpy as np

from .numerics import W_FD, W_PHASE

FD_FRAC = (40, 40, 36, 31, 27, 24, 21, 19, 18)
N_FD = len(FD_FRAC)


def _wrap(value):
    half = 1 << (W_FD - 1)
    return ((value + half) % (1 << W_FD)) - half


@functools.lru_cache(maxsize=64)
def _phase(coef, log2n):
    shifts = [log2n + FD_FRAC[j + 1] - FD_FRAC[j] for j in range(N_FD - 1)]
    regs = [_wrap(int(e)) for e in coef]
    out = np.zeros(1 << log2n, dtype=np.int64)
    mask = (1 << W_PHASE) - 1
    for sample in range(1 << log2n):
        out[sample] = ((regs[0] + (1 << 19)) >> 20) & mask
        regs = [_wrap(regs[j] + (regs[j + 1] >> shifts[j])) for j in range(N_FD - 1)] + [regs[8]]
    out.setflags(write=False)
    return out


def phase_words(coef, log2n):
    """Generator input P(n) for n = 0 .. N-1 of a block."""
    coef = tuple(int(e) for e in coef) + (0,) * (N_FD - len(coef))
    return _phase(coef, log2n)


def phase_turns(coef, log2n):
    """e(n) in turns as the float polynomial the coefficients stand for."""
    size = 1 << log2n
    sample = np.arange(size, dtype=np.float64)
    total = np.zeros(size)
    binom = np.ones(size)
    for j in range(N_FD):
        if j:
            binom = binom * (sample - (j - 1)) / j
        total += binom * (int(coef[j]) / 2.0 ** FD_FRAC[j]) / float(size) ** j
    return total


def _stirling2(k, j):
    table = [[0] * (j + 1) for _ in range(k + 1)]
    table[0][0] = 1
    for row in range(1, k + 1):
        for col in range(1, min(row, j) + 1):
            table[row][col] = col * table[row - 1][col] + table[row - 1][col - 1]
    return table[k][j]


def coef_from_poly(poly, log2n):
    """Seed coefficients E for e(n) = sum_k poly[k] (n / N)^k turns."""
    size = 1 << log2n
    coef = []
    for j in range(N_FD):
        total = 0.0
        for k, value in enumerate(poly):
            if k >= j:
                total += value * math.factorial(j) * _stirling2(k, j) / float(size) ** (k - j)
        coef.append(int(round(total * 2.0 ** FD_FRAC[j])))
    return coef
