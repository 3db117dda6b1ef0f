# ----------------------------------------------------------------------------
# refmit_ref.py : bit-exact model of reference extraction and mitigation
# ----------------------------------------------------------------------------
"""Integer model of the reference extractor and the interference mitigation,
written from the Harar-RSP Reference Extractor and Harar-RSP Interference
Mitigation datasheets. Both models work in sample order and know nothing of
clock cycles."""

import math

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


def clamp(x, w):
    return max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, x))


def rnd_away(r):
    return int(math.copysign(math.floor(abs(r) + 0.5), r))


def wrap(x, w):
    half = 1 << (w - 1)
    return ((x + half) % (1 << w)) - half


# ============================================================================
# Vectoring CORDIC
# ============================================================================

CORDIC_ITER = 20
CORDIC_FRAC = 4
CORDIC_W = 24
ATAN = [rnd_away(math.atan(2.0 ** -i) / (2 * math.pi) * 2 ** 24)
        for i in range(CORDIC_ITER)]
HALF_TURN = 1 << 23


def cordic_vec(i, q):
    """Return (phase in 2^-24 turns, magnitude) of the 18-bit sample."""
    x = i << CORDIC_FRAC
    y = q << CORDIC_FRAC
    z = 0
    if x < 0:
        x, y, z = -x, -y, HALF_TURN
    for k in range(CORDIC_ITER):
        if y >= 0:
            x, y, z = x + (y >> k), y - (x >> k), z + ATAN[k]
        else:
            x, y, z = x - (y >> k), y + (x >> k), z - ATAN[k]
        x = wrap(x, CORDIC_W)
        y = wrap(y, CORDIC_W)
    return z % (1 << 24), x >> CORDIC_FRAC


# ============================================================================
# Reference extractor
# ============================================================================

REF_AVG_SHIFT = 6
REF_MAG_FLOOR = 512
REF_MAG_WINDOW = 3
REF_MAG_SHIFT = 4
REF_RES_W = 48
REF_OUT_SHIFT = 8
REF_OUT_W = 32
REF_COUNT_MAX = 0xFFFF


class RefChirp:
    """Unwrapper state of one chirp, opened with REF_PHASE_STEP and the
    plausibility limit of the chirp's profile."""

    def __init__(self, step, plaus_limit, mag_floor=REF_MAG_FLOOR):
        self.step = step % (1 << 32)
        self.limit = plaus_limit << 24
        self.mag_floor = mag_floor
        self.acquired = False
        self.count = 0
        self.pred = 0
        self.incr = 0
        self.incr_used = 0
        self.good_last = False
        self.dev_last = 0
        self.res = 0
        self.level = 0

    def sample(self, i, q, clip):
        """Return (residual in 2^-24 turns, implausible) of one sample."""
        phase, mag = cordic_vec(i, q)
        meas = (phase << 8) % (1 << 32)
        usable = mag >= self.mag_floor and not clip

        if not self.acquired:
            if usable:
                self.acquired = True
                self.pred = (meas + self.step) % (1 << 32)
                self.incr = self.step
                self.incr_used = self.step
                self.good_last = False
                self.dev_last = 0
                self.res = 0
                self.level = mag
                return 0, False
            self.count = min(self.count + 1, REF_COUNT_MAX)
            return 0, True

        dev = wrap(meas - self.pred, 32)
        near = abs(mag - self.level) <= self.level >> REF_MAG_WINDOW
        good = usable and near and abs(dev) <= self.limit
        phi = meas if good else self.pred
        avg = wrap(self.incr_used - self.step, 32)
        self.res = wrap(self.res + avg + (dev if good else 0), REF_RES_W)
        self.pred = (phi + self.incr) % (1 << 32)
        self.incr_used = self.incr
        if self.good_last:
            self.incr = (self.incr + self.dev_last) % (1 << 32)
        self.good_last = good
        self.dev_last = dev >> REF_AVG_SHIFT
        if good:
            self.level += (mag - self.level) >> REF_MAG_SHIFT
        else:
            self.count = min(self.count + 1, REF_COUNT_MAX)
        return sat(rnd(self.res, REF_OUT_SHIFT), REF_OUT_W), not good


def ref_extract(samples, step, plaus_limit, mag_floor=REF_MAG_FLOOR):
    """Run one chirp: samples is a list of (i, q, clip). Returns the list of
    (residual, implausible) and the implausible count."""
    chirp = RefChirp(step, plaus_limit, mag_floor)
    out = [chirp.sample(i, q, c) for (i, q, c) in samples]
    return out, chirp.count


# ============================================================================
# Interference mitigation
# ============================================================================

MIT_LEVEL_SHIFT = 5
MIT_LAG = 3
MIT_SUSPEND = 2
MIT_HANG = 16
MIT_SPAN_MAX = 128
MIT_TAPER_LEN = 8
MIT_INTERP_MAX = 96
MIT_WINDOW = 8
MIT_ANCHOR_MAX = 8
MIT_RECIP_FRAC = 24
MIT_COUNT_MAX = 255
MIT_LEVEL_W = 25

TAPER = [rnd_away(2 ** 16 * 0.5 * (1 - math.cos(math.pi * (j + 1) / (MIT_TAPER_LEN + 1))))
         for j in range(MIT_TAPER_LEN)]
MIT_SPAN_D = MIT_INTERP_MAX + MIT_ANCHOR_MAX
RECIP = [0] + [(2 ** (MIT_RECIP_FRAC + 1) + span) // (2 * span)
               for span in range(1, MIT_SPAN_D + 1)]

MODE_TAPER = 0
MODE_INTERP = 1


class MitChannel:
    """Per-channel state carried from chirp to chirp."""

    def __init__(self):
        self.valid = False
        self.level = 0
        self.activity = 0
        self.carry = False
        self.carry_span = 0


def level_step(level, m):
    return level - (level >> MIT_LEVEL_SHIFT) + m


def anchor_length(code):
    """Samples in each interpolation anchor for the ANCHOR field."""
    return MIT_ANCHOR_MAX >> code


def anchor(x, first, length):
    """Rounded mean of samples first to first + length - 1, per part."""
    shift = length.bit_length() - 1
    part = [sum(x[k][p] for k in range(first, first + length)) for p in (0, 1)]
    return (rnd(part[0], shift), rnd(part[1], shift))


def mit_detect(chan, x, clip, samples, mode, threshold, code=0):
    """Bursts of one enabled channel block as (start, end, interp, left,
    right), and the count. Updates the channel state."""
    k_anchor = anchor_length(code)
    level = chan.level
    activity = chan.activity
    history = [level] * MIT_LAG          # level after samples n-3 .. n-1
    mags = [0] * MIT_WINDOW              # m(n-7) .. m(n)
    suspend = 0
    bursts = []
    count = 0
    is_open = False
    start = last = span = 0
    floor = 0
    anchored = False
    x_left = x_right = (0, 0)

    def close(end, hang_closed):
        nonlocal is_open, floor
        length = end - start + 1
        interp = (mode == MODE_INTERP and hang_closed and anchored
                  and length <= MIT_INTERP_MAX)
        bursts.append((start, end, interp, x_left, x_right))
        floor = end + 1
        is_open = False

    for n in range(samples):
        xi, xq = x[n]
        thr = threshold * history[0]
        m = 0
        pair_clip = True
        if n >= 1:
            m = abs(xi - x[n - 1][0]) + abs(xq - x[n - 1][1])
            pair_clip = clip[n] or clip[n - 1]
        mags = mags[1:] + [m]
        diff_hit = window_hit = False
        if n >= 1 and suspend == 0:
            diff_hit = (m << 9) > thr
            window_hit = (sum(mags) << 7) > thr
        if suspend > 0:
            suspend -= 1
        hit = bool(clip[n]) or diff_hit or window_hit
        place = n if (clip[n] or diff_hit) else max(n - (MIT_WINDOW - 1), 1)

        frozen = is_open
        forced = False
        if n == 0 and chan.carry:
            is_open = True
            start = last = 0
            span = chan.carry_span + 1
            anchored = False
            x_left = (0, 0)
            count += 1
            frozen = True
            forced = span >= MIT_SPAN_MAX
        elif is_open:
            span += 1
            if hit and place > last:
                last = place
            quiet = n - last
            if quiet == MIT_ANCHOR_MAX:
                x_right = anchor(x, last + 1, k_anchor)
            if quiet == MIT_HANG:
                close(last, True)
            elif span == MIT_SPAN_MAX:
                forced = True
        elif hit:
            is_open = True
            start = last = max(place, floor)
            span = 1
            anchored = place >= floor + k_anchor
            x_left = anchor(x, start - k_anchor, k_anchor) if anchored else (0, 0)
            count += 1
            frozen = True

        if n >= 1 and not pair_clip:
            activity = level_step(activity, m)
        if n >= 1 and not frozen:
            level = level_step(level, m)
        if forced:
            close(n, False)
            level = activity
            suspend = MIT_SUSPEND
        history = history[1:] + [level]

    if is_open:
        chan.carry = True
        chan.carry_span = span
        close(samples - 1, False)
    else:
        chan.carry = False
        chan.carry_span = 0
    chan.level = level
    chan.activity = activity
    return bursts, min(count, MIT_COUNT_MAX)


def mit_repair(x, bursts, code=0):
    """Repaired copy of one channel block of N samples."""
    k_anchor = anchor_length(code)
    n_total = len(x)
    out = list(x)
    zero = [False] * n_total
    for (b_start, b_end, interp, xl, xr) in bursts:
        length = b_end - b_start + 1
        if interp:
            for part in (0, 1):
                step = (xr[part] - xl[part]) * RECIP[length + k_anchor]
                for k in range(b_start, b_end + 1):
                    j = k - b_start + 1
                    acc = (xl[part] << (MIT_RECIP_FRAC + 1)) + (2 * j + k_anchor - 1) * step
                    value = clamp(rnd(acc, MIT_RECIP_FRAC + 1), 18)
                    if part == 0:
                        out[k] = (value, out[k][1])
                    else:
                        out[k] = (out[k][0], value)
        else:
            for k in range(b_start, b_end + 1):
                zero[k] = True

    zero_idx = [k for k in range(n_total) if zero[k]]
    result = []
    for k in range(n_total):
        if zero[k]:
            result.append((0, 0))
            continue
        dist = MIT_TAPER_LEN + 1
        back = [k - z for z in zero_idx if z < k]
        fwd = [z - k for z in zero_idx if z > k]
        if back:
            dist = min(dist, min(back))
        if fwd:
            dist = min(dist, min(fwd))
        if dist <= MIT_TAPER_LEN:
            w = TAPER[dist - 1]
            result.append((rnd(out[k][0] * w, 16), rnd(out[k][1] * w, 16)))
        else:
            result.append(out[k])
    return result


def mitigate_block(chan, x, clip, samples, enable, mode, threshold, seed, code=0):
    """Repair one channel block. x is a list of N complex (i, q) samples,
    clip the clip bits; samples is S; code is the ANCHOR field. Returns
    (output samples, bursts)."""
    if not enable:
        return list(x), 0

    if not chan.valid:
        chan.valid = True
        chan.level = seed << MIT_LEVEL_SHIFT
        chan.activity = seed << MIT_LEVEL_SHIFT
        chan.carry = False
        chan.carry_span = 0

    bursts, count = mit_detect(chan, x, clip, samples, mode, threshold, code)
    return mit_repair(x, bursts, code), count
