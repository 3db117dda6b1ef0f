# ----------------------------------------------------------------------------
# reference.py : reference extractor, CORDIC and unwrapper
# ----------------------------------------------------------------------------

import math

import numpy as np

CORDIC_STEPS = 20
CORDIC_WIDTH = 24
HALF_TURN = 1 << 23
MAG_FLOOR = 512
MAG_WINDOW = 3
MAG_SHIFT = 4
AVG_SHIFT = 6
COUNT_MAX = 0xFFFF
ATAN = [int(math.copysign(math.floor(abs(v) + 0.5), v))
        for v in (math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 24 for i in range(CORDIC_STEPS))]


def _wrap(value, width):
    half = 1 << (width - 1)
    return ((value + half) % (1 << width)) - half


def _wrap_array(value, width):
    half = np.int64(1) << (width - 1)
    return ((value + half) & ((np.int64(1) << width) - 1)) - half


# ============================================================================
# Vectoring CORDIC
# ============================================================================

def cordic(i, q):
    """Phase (2^-24 turns) and magnitude of 18-bit samples, as int64 arrays."""
    x = np.asarray(i, dtype=np.int64) << 4
    y = np.asarray(q, dtype=np.int64) << 4
    z = np.zeros_like(x)
    flip = x < 0
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = np.where(flip, HALF_TURN, z)
    for step in range(CORDIC_STEPS):
        up = y >= 0
        dx = y >> step
        dy = x >> step
        x, y, z = (np.where(up, x + dx, x - dx), np.where(up, y - dy, y + dy),
                   np.where(up, z + ATAN[step], z - ATAN[step]))
        x = _wrap_array(x, CORDIC_WIDTH)
        y = _wrap_array(y, CORDIC_WIDTH)
    return z & ((1 << 24) - 1), x >> 4


# ============================================================================
# Unwrapper
# ============================================================================

def extract(i, q, clip, step, plaus_limit, window=MAG_WINDOW):
    """Residuals r(n) (2^-24 turns), implausible flags and the count of one chirp."""
    phase, magnitude = cordic(i, q)
    step &= 0xFFFFFFFF
    limit = plaus_limit << 24
    usable = (magnitude >= MAG_FLOOR) & ~np.asarray(clip, dtype=bool)
    residual = []
    implausible = []
    count = 0
    acquired = False
    pred = incr = incr_used = dev_last = res = level = 0
    good_last = False
    for meas, mag, ok in zip((phase.astype(np.int64) << 8).tolist(), magnitude.tolist(),
                             usable.tolist()):
        if not acquired:
            if ok:
                acquired = True
                pred = (meas + step) & 0xFFFFFFFF
                incr = incr_used = step
                good_last = False
                dev_last = res = 0
                level = mag
                residual.append(0)
                implausible.append(False)
            else:
                count = min(count + 1, COUNT_MAX)
                residual.append(0)
                implausible.append(True)
            continue

        dev = _wrap(meas - pred, 32)
        near = abs(mag - level) <= level >> window
        good = ok and near and abs(dev) <= limit
        phi = meas if good else pred
        res = _wrap(res + _wrap(incr_used - step, 32) + (dev if good else 0), 48)
        pred = (phi + incr) & 0xFFFFFFFF
        incr_used = incr
        if good_last:
            incr = (incr + dev_last) & 0xFFFFFFFF
        good_last = good
        dev_last = dev >> AVG_SHIFT
        if good:
            level += (mag - level) >> MAG_SHIFT
        else:
            count = min(count + 1, COUNT_MAX)
        top = (1 << 31) - 1
        residual.append(max(-top, min(top, (res + 128) >> 8)))
        implausible.append(not good)
    return residual, implausible, count
