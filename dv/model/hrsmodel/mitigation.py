# ----------------------------------------------------------------------------
# mitigation.py : interference detection and repair per channel
# ----------------------------------------------------------------------------

import math

import numpy as np

from .numerics import rnd, rnd_away

SHIFT = 5
LAG = 3
SUSPEND = 2
HANG = 16
SPAN_MAX = 128
WINDOW = 8
TAPER_LEN = 8
INTERP_MAX = 96
ANCHOR_LENGTHS = (8, 4, 2, 1)

TAPER = [int(rnd_away(2 ** 16 * 0.5 * (1 - math.cos(math.pi * (j + 1) / 9))))
         for j in range(TAPER_LEN)]


def recip(span):
    return (2 ** 25 + span) // (2 * span)


def anchor_length(mit):
    return ANCHOR_LENGTHS[(mit >> 2) & 3]


def anchor_mean(i, q, first, length):
    shift = length.bit_length() - 1
    return (int(rnd(sum(i[first:first + length]), shift)),
            int(rnd(sum(q[first:first + length]), shift)))


class ChannelState:
    def __init__(self, seed):
        self.level = seed * 32
        self.activity = seed * 32
        self.carry = False
        self.span = 0


# ============================================================================
# Detection
# ============================================================================

def detect(i, q, clip, samples, threshold, state, anchor=8):
    """Bursts of one channel block as (start, end, kind, left, right), and the count.

    left and right are the anchor means, None where the burst has none.
    """
    i = [int(v) for v in i[:samples]]
    q = [int(v) for v in q[:samples]]
    clip = [bool(v) for v in clip[:samples]]
    start_level = state.level
    levels = []
    diffs = []
    bursts = []
    count = 0
    suspend = 0
    is_open = False
    start = last_hit = span = 0
    left = right = None
    free = 0

    def level_at(k):
        return levels[k] if k >= 0 else start_level

    for n in range(samples):
        m = abs(i[n] - i[n - 1]) + abs(q[n] - q[n - 1]) if n >= 1 else 0
        diffs.append(m)
        window = sum(diffs[max(n - WINDOW + 1, 0):])

        # tests
        hit, position = clip[n], n
        if n >= 1 and suspend == 0:
            bar = threshold * level_at(n - LAG)
            if m * 2 ** 9 > bar:
                hit = True
            elif window * 2 ** 7 > bar and not hit:
                hit, position = True, max(n - WINDOW + 1, 1)
        if n >= 1 and suspend > 0:
            suspend -= 1
        was_open = is_open
        opened = False
        limit_end = False

        # burst state
        if n == 0 and state.carry:
            is_open, opened = True, True
            start, last_hit, span = 0, 0, state.span + 1
            left = right = None
            if span >= SPAN_MAX:
                bursts.append((start, 0, "limit", None, None))
                is_open, limit_end = False, True
                free = 1
        elif is_open:
            span += 1
            if hit and position > last_hit:
                last_hit = position
            quiet = n - last_hit

            # A window hit sets the quiet count to 7 at once, so the right
            # anchor is taken at a count of 8 whatever the anchor length.
            if quiet == WINDOW:
                right = anchor_mean(i, q, last_hit + 1, anchor)
            if quiet == HANG:
                bursts.append((start, last_hit, "hang", left, right))
                is_open = False
                free = last_hit + 1
            elif span == SPAN_MAX:
                bursts.append((start, n, "limit", left, None))
                is_open, limit_end = False, True
                free = n + 1
        elif hit:
            is_open, opened = True, True
            start = last_hit = max(position, free)
            span = 1
            right = None
            left = None
            if position >= free + anchor:
                left = anchor_mean(i, q, position - anchor, anchor)
        if opened:
            count = min(count + 1, 255)

        # running means
        if n >= 1 and not clip[n] and not clip[n - 1]:
            state.activity = state.activity - (state.activity >> SHIFT) + m
        if n >= 1 and not was_open and not opened:
            state.level = state.level - (state.level >> SHIFT) + m
        if limit_end:
            state.level = state.activity
            suspend = SUSPEND
        levels.append(state.level)

    if is_open:
        bursts.append((start, samples - 1, "edge", left, None))
        state.carry, state.span = True, span
    else:
        state.carry, state.span = False, 0
    return bursts, count


# ============================================================================
# Repair
# ============================================================================

def repair(i, q, bursts, interpolate, anchor=8):
    """Repaired copy of one channel block (N samples)."""
    size = len(i)
    out_i = np.array(i, dtype=np.int64)
    out_q = np.array(q, dtype=np.int64)
    zeroed = np.zeros(size, dtype=bool)
    for start, end, kind, left, right in bursts:
        length = end - start + 1
        if interpolate and kind == "hang" and left is not None and length <= INTERP_MAX:
            step_r = recip(length + anchor)
            j = np.arange(1, length + 1, dtype=np.int64)
            for out, xl, xr in ((out_i, left[0], right[0]), (out_q, left[1], right[1])):
                acc = xl * 2 ** 25 + (2 * j + anchor - 1) * ((xr - xl) * step_r)
                out[start:end + 1] = np.clip(rnd(acc, 25), -2 ** 17, 2 ** 17 - 1)
        else:
            zeroed[start:end + 1] = True
    if not zeroed.any():
        return out_i, out_q

    # taper around zeroed samples
    index = np.flatnonzero(zeroed)
    n = np.arange(size)
    pos = np.searchsorted(index, n)
    after = np.where(pos < len(index), index[np.minimum(pos, len(index) - 1)] - n, size)
    before = np.where(pos > 0, n - index[np.maximum(pos - 1, 0)], size)
    dist = np.minimum(np.abs(after), np.abs(before))
    gain = np.ones(size, dtype=np.int64) << 16
    near = (dist >= 1) & (dist <= TAPER_LEN)
    gain[near] = np.array(TAPER, dtype=np.int64)[dist[near] - 1]
    out_i = np.where(zeroed, 0, np.where(near, rnd(out_i * gain, 16), out_i))
    out_q = np.where(zeroed, 0, np.where(near, rnd(out_q * gain, 16), out_q))
    return out_i, out_q


def mitigate_chirp(re, im, clip, samples, mit, seed, states):
    """Mitigation of every channel of one chirp; states is indexed by channel."""
    if not mit & 1:
        return re, im, [0] * re.shape[0]
    interpolate = bool(mit >> 1 & 1)
    anchor = anchor_length(mit)
    threshold = (mit >> 8) & 0xFF
    out_re = re.copy()
    out_im = im.copy()
    counts = []
    for c in range(re.shape[0]):
        if states[c] is None:
            states[c] = ChannelState(seed)
        bursts, count = detect(re[c], im[c], clip[c], samples, threshold, states[c], anchor)
        out_re[c], out_im[c] = repair(re[c], im[c], bursts, interpolate, anchor)
        counts.append(count)
    return out_re, out_im, counts
