# ----------------------------------------------------------------------------
# scenario.py : building blocks shared by the case generators
# ----------------------------------------------------------------------------

import math

import numpy as np

from hrsmodel import regs as R
from hrsmodel.frontend import LANES, REF_LANE

CLK_HZ = 320e6
FS_HZ = 25e6
BEAT_PERIOD = CLK_HZ / FS_HZ          # 12.8 cycles
OPEN_TO_FIRST_BEAT = 24


# ============================================================================
# Register programming
# ============================================================================

def prof_size(samples, log2n, order=3, basis_bank=0, window_bank=0):
    return ((samples & 0xFFF) | (log2n << 12) | (order << 16) | (basis_bank << 20)
            | (window_bank << 21))


def prof_bins(first, count):
    return (first & 0x7FF) | ((count & 0xFFF) << 16)


def write_profile(case, p, samples, log2n, first=0, count=None, curvature=0, order=3,
                  window_bank=0):
    base = R.PROFILE_BASE + 0x40 * p
    count = (1 << log2n) if count is None else count
    case.write(base + 0x00, prof_size(samples, log2n, order, 0, window_bank), label=f"PROF_SIZE{p}")
    case.write(base + 0x04, prof_bins(first, count), label=f"PROF_BINS{p}")
    case.write(base + 0x0C, curvature & 0xFFFFFFFF, label=f"PROF_CURVATURE{p}")


def write_seed(case, p, coef):
    for j, value in enumerate(coef):
        base = R.SEED_BASE + 0x80 * p + 8 * j
        value &= (1 << 48) - 1
        high = value >> 32
        if high & 0x8000:
            high |= 0xFFFF0000
        case.write(base, value & 0xFFFFFFFF, label=f"SEED{p}_E{j}_LO")
        case.write(base + 4, high, label=f"SEED{p}_E{j}_HI")


def write_cond(case, channel, a, b, c, d, gr=1 << 16, gi=0, dc_shift=0):
    base = R.COND_REF if channel == "ref" else R.COND_BASE + 0x20 * channel
    values = [a, b, c, d, gr, gi]
    for k, value in enumerate(values):
        if channel == "ref" and k >= 4:
            continue
        case.write(base + 4 * k, value & 0x3FFFF)
    case.write(base + 0x18, dc_shift & 0xF)


def random_cond(case, rng, channels, dc=True):
    for c in list(range(channels)) + ["ref"]:
        a = int((1 << 16) * (1 + rng.uniform(-0.05, 0.05)))
        d = int((1 << 16) * (1 + rng.uniform(-0.05, 0.05)))
        b = int((1 << 16) * rng.uniform(-0.04, 0.04))
        cc = int((1 << 16) * rng.uniform(-0.04, 0.04))
        phase = rng.uniform(-math.pi, math.pi)
        gain = rng.uniform(0.8, 1.1)
        gr = int(round((1 << 16) * gain * math.cos(phase)))
        gi = int(round((1 << 16) * gain * math.sin(phase)))
        shift = int(rng.integers(6, 12)) if dc else 0
        write_cond(case, c, a, b, cc, d, gr, gi, shift)


def load_window(case, bank, values, start=0):
    case.write(R.WIN_ADDR, (bank << 12) | start, label=f"WIN_ADDR bank {bank}")
    for value in values:
        case.write(R.WIN_DATA, int(value) & 0x3FFFF)


def rect_window(n):
    return np.full(n, 1 << 17, dtype=np.int64)


def hann_window(n):
    k = np.arange(n)
    return np.round((1 << 17) * 0.5 * (1 - np.cos(2 * np.pi * k / n))).astype(np.int64)


def push_desc(case, base, chirp_stride, channel_stride, count, irq=False, refused=False):
    case.write(R.DESC_BASE, base, label="DESC_BASE")
    case.write(R.DESC_CSTRIDE, chirp_stride, label="DESC_CSTRIDE")
    case.write(R.DESC_HSTRIDE, channel_stride, label="DESC_HSTRIDE")
    case.write(R.DESC_PUSH, (count & 0xFFFF) | (int(irq) << 16), refused=refused,
               label="DESC_PUSH")


def layout(channels, kept, pad=0):
    """Channel and chirp strides for kept bins per channel."""
    hstride = ((kept * 8 + 31) // 32) * 32 + pad
    cstride = ((64 + channels * hstride + 63) // 64) * 64
    return cstride, hstride


# ============================================================================
# Beat data
# ============================================================================

def tone_samples(rng, samples, lanes, amplitude=0.4, tones=3, noise=30.0, freqs=None,
                 offset=0):
    """int16 I and Q (samples, lanes): a few tones per lane plus noise."""
    n = np.arange(samples)[:, None]
    out = np.zeros((samples, lanes), dtype=complex)
    for _ in range(tones):
        f = rng.uniform(-0.45, 0.45, size=lanes) if freqs is None else freqs
        ph = rng.uniform(0, 2 * np.pi, size=lanes)
        amp = amplitude * 32767 / tones * rng.uniform(0.3, 1.0, size=lanes)
        out += amp * np.exp(1j * (2 * np.pi * f * (n + offset) + ph))
    out += noise * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape))
    out += rng.uniform(-400, 400, size=lanes) + 1j * rng.uniform(-400, 400, size=lanes)
    i = np.clip(np.round(out.real), -32766, 32766).astype(np.int64)
    q = np.clip(np.round(out.imag), -32766, 32766).astype(np.int64)
    return i, q


def beat_cycles(start, period, count):
    return (start + np.floor(np.arange(count) * period)).astype(np.int64)


def add_chirp(case, rng, open_cycle, samples, period=BEAT_PERIOD, skew=None, data=None,
              extra=0, tlast_at=None, beats=None, start_delay=OPEN_TO_FIRST_BEAT,
              reference=False):
    """Beats of one chirp on every stream. Returns the cycle of the last beat.

    The reference lane is silent unless reference is set, because a fit over a
    basis bank that the host never loaded depends on the RAM's start values.
    """
    last = 0
    streams = case.build["streams"]
    for x in range(streams):
        count = samples + extra if beats is None else beats[x]
        delay = start_delay + (0 if skew is None else skew[x])
        cycles = beat_cycles(open_cycle + delay, period, count)
        if data is not None:
            i, q = data[x]
            i, q = i[:count], q[:count]
        else:
            i, q = tone_samples(rng, count, LANES)
        if x == 0 and not reference:
            i, q = i.copy(), q.copy()
            i[:, REF_LANE] = 0
            q[:, REF_LANE] = 0
        tlast = np.zeros(count, dtype=bool)
        at = samples - 1 if tlast_at is None else tlast_at[x]
        if at is not None and 0 <= at < count:
            tlast[at] = True
        case.beats(x, cycles, i, q, tlast)
        if count:
            last = max(last, int(cycles[-1]))
    return last
