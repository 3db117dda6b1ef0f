# ----------------------------------------------------------------------------
# numerics.py : rounding, saturation, sine/cosine and twiddles
# ----------------------------------------------------------------------------

import functools
import math

import numpy as np

# ============================================================================
# Widths
# ============================================================================

W_IN = 16
W_COND = 18
W_MANT = 20
W_BE = 22
W_TRIG = 18
W_PHASE = 20
W_FD = 48
W_WIN = 29
W_OUT = 32
W_EXP = 8

ONE_TRIG = 1 << 16
ONE_WIN = 1 << 17


def r_c(log2_nmax):
    return W_WIN + log2_nmax - W_OUT


# ============================================================================
# Integer operators
# ============================================================================

def rnd(x, k):
    x = np.asarray(x, dtype=np.int64)
    k = np.asarray(k, dtype=np.int64)
    if k.ndim == 0:
        k = int(k)
        if k > 0:
            return (x + (np.int64(1) << (k - 1))) >> k
        if k == 0:
            return x.copy()
        return x << (-k)
    right = np.maximum(k, 0)
    left = np.maximum(-k, 0)
    half = np.where(right > 0, np.int64(1) << np.maximum(right - 1, 0), 0)
    return np.where(k >= 0, (x + half) >> right, x << left)


def sat(x, width):
    limit = (1 << (width - 1)) - 1
    return np.clip(np.asarray(x, dtype=np.int64), -limit, limit)


def bitlen(p):
    if np.ndim(p) == 0:
        return int(p).bit_length()
    p = np.asarray(p, dtype=np.int64)
    out = np.zeros(p.shape, dtype=np.int64)
    rest = p.copy()
    for step in (32, 16, 8, 4, 2, 1):
        big = rest >= (np.int64(1) << step)
        out += np.where(big, step, 0)
        rest = np.where(big, rest >> step, rest)
    return out + (rest > 0)


def peak(re, im, axis=None):
    return np.maximum(np.abs(re), np.abs(im)).max(axis=axis)


def rnd_away(r):
    r = np.asarray(r, dtype=np.float64)
    return (np.sign(r) * np.floor(np.abs(r) + 0.5)).astype(np.int64)


def wrap(x, width):
    half = 1 << (width - 1)
    return ((np.asarray(x, dtype=np.int64) + half) & ((1 << width) - 1)) - half


# ============================================================================
# Sine and cosine generator
# ============================================================================

N_ITER = 18

ATAN_FRAC = 24
Z_SHIFT = ATAN_FRAC - W_PHASE
ATAN = [int(rnd_away(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** ATAN_FRAC))
        for i in range(N_ITER)]
K_CORDIC = math.prod(math.sqrt(1 + 2.0 ** (-2 * i)) for i in range(N_ITER))
X0 = int(rnd_away(2 ** 19 / K_CORDIC))


def sincos_direct(phase):
    phase = np.asarray(phase, dtype=np.int64) & ((1 << W_PHASE) - 1)
    quadrant = phase >> 18
    x = np.full(phase.shape, X0, dtype=np.int64)
    y = np.zeros(phase.shape, dtype=np.int64)
    z = (phase & ((1 << 18) - 1)) << Z_SHIFT
    for i in range(N_ITER):
        up = z >= 0
        dx = y >> i
        dy = x >> i
        x, y, z = (np.where(up, x - dx, x + dx),
                   np.where(up, y + dy, y - dy),
                   np.where(up, z - ATAN[i], z + ATAN[i]))
    c0 = rnd(x, 3)
    s0 = rnd(y, 3)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c0, -s0, -c0], s0)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s0, c0, -s0], -c0)
    return c, s


@functools.lru_cache(maxsize=1)
def _sincos_table():
    c, s = sincos_direct(np.arange(1 << W_PHASE, dtype=np.int64))
    return c, s


def sincos(phase):
    table_c, table_s = _sincos_table()
    index = np.asarray(phase, dtype=np.int64) & ((1 << W_PHASE) - 1)
    return table_c[index], table_s[index]


# ============================================================================
# Rotations
# ============================================================================

def rot_neg(xi, xq, c, s):
    return rnd(xi * c + xq * s, 16), rnd(xq * c - xi * s, 16)


def rot_pos(xi, xq, c, s):
    return rnd(xi * c - xq * s, 16), rnd(xq * c + xi * s, 16)


# ============================================================================
# Twiddle tables
# ============================================================================

@functools.lru_cache(maxsize=4)
def twiddles(log2_nmax):
    nmax = 1 << log2_nmax
    angle = 2 * np.pi * np.arange(nmax) / nmax
    return rnd_away(np.cos(angle) * 2 ** 16), rnd_away(np.sin(angle) * 2 ** 16)
