# ----------------------------------------------------------------------------
# fft_ref.py : bit-exact FFT engine model from the numeric format
# ----------------------------------------------------------------------------
"""Bit-exact model of the FFT engines.

Written from the Harar-RSP Numeric Format, section 1 (operators), section 3.1
(rotations) and section 5 (FFT engine). Arrays follow the document's flow
graph in place, so this model shares no structure with the delay-feedback
hardware.
"""

import math

W_MANT = 20
W_BE = 22
FRACTION = 16


# ============================================================================
# Operators of section 1
# ============================================================================

def rnd(x, k):
    """Round half up by k bits, or shift left for k < 0."""
    if k > 0:
        return (x + (1 << (k - 1))) >> k
    if k == 0:
        return x
    return x << (-k)


def sat(x, width):
    """Symmetric clamp to width bits."""
    top = (1 << (width - 1)) - 1
    return max(-top, min(top, x))


def bitlen(p):
    return p.bit_length()


def rnd_away(r):
    magnitude = math.floor(abs(r) + 0.5)
    return magnitude if r >= 0 else -magnitude


def fits(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


# ============================================================================
# Rotations of section 3.1 and twiddles of section 5.2
# ============================================================================

def rot_neg(x, c, s):
    xi, xq = x
    return (rnd(xi * c + xq * s, FRACTION), rnd(xq * c - xi * s, FRACTION))


def rot_pos(x, c, s):
    xi, xq = x
    return (rnd(xi * c - xq * s, FRACTION), rnd(xq * c + xi * s, FRACTION))


class Twiddles:
    def __init__(self, log2_nmax):
        self.n_max = 1 << log2_nmax
        self.tc = []
        self.ts = []
        for m in range(self.n_max):
            angle = 2 * math.pi * m / self.n_max
            self.tc.append(rnd_away(math.cos(angle) * 2**FRACTION))
            self.ts.append(rnd_away(math.sin(angle) * 2**FRACTION))

    def apply(self, x, e, length, inverse):
        """x * TW(e, L); an exponent of zero is the identity."""
        if e == 0:
            return x
        m = e * self.n_max // length
        assert m * length == e * self.n_max
        if inverse:
            return rot_pos(x, self.tc[m], self.ts[m])
        return rot_neg(x, self.tc[m], self.ts[m])


# ============================================================================
# Flow graph of section 5.1
# ============================================================================

class Engine:
    """One engine: direction, mode and widths as in section 5."""

    def __init__(self, log2_nmax, inverse, fixed, w_in, w_out):
        self.log2_nmax = log2_nmax
        self.inverse = inverse
        self.fixed = fixed
        self.w_in = w_in
        self.w_out = w_out
        self.twiddles = Twiddles(log2_nmax)
        self.w_zero = w_in + 1 if fixed else w_in
        self.r_c = w_in + log2_nmax - w_out

    def _check(self, x, stages, where):
        width = self.w_zero + stages
        for value in x:
            for part in value:
                if not fits(part, width):
                    raise OverflowError(f"{where}: {part} does not fit {width} bits")

    def _radix2(self, x, o, length):
        half = length // 2
        for t in range(half):
            a, b = x[o + t], x[o + half + t]
            x[o + t] = (a[0] + b[0], a[1] + b[1])
            diff = (a[0] - b[0], a[1] - b[1])
            x[o + half + t] = self.twiddles.apply(diff, t, length, self.inverse)

    def _pair_first(self, x, o, length):
        half = length // 2
        for t in range(half):
            a, b = x[o + t], x[o + half + t]
            x[o + t] = (a[0] + b[0], a[1] + b[1])
            x[o + half + t] = (a[0] - b[0], a[1] - b[1])

    def _pair_second(self, x, o, length):
        quarter = length // 4
        for h in range(2):
            for t in range(quarter):
                u = x[o + 2 * quarter * h + t]
                v = x[o + 2 * quarter * h + quarter + t]
                if h == 1:
                    # -j v forward, +j v inverse
                    v = (-v[1], v[0]) if self.inverse else (v[1], -v[0])
                x[o + 2 * quarter * h + t] = (u[0] + v[0], u[1] + v[1])
                x[o + 2 * quarter * h + quarter + t] = (u[0] - v[0], u[1] - v[1])

    def _pair_twiddle(self, x, o, length):
        quarter = length // 4
        for h in range(2):
            for g in range(2):
                for t in range(quarter):
                    p = o + 2 * quarter * h + quarter * g + t
                    x[p] = self.twiddles.apply(x[p], t * (h + 2 * g), length, self.inverse)

    def transform(self, block, n):
        """Full-width result in natural order (bin k at index k)."""
        size = 1 << n
        assert len(block) == size
        x = [tuple(v) for v in block]
        self._check(x, 0, "input")
        stages = 0
        length = size
        if n % 2 == 1:
            for o in range(0, size, length):
                self._radix2(x, o, length)
            stages += 1
            self._check(x, stages, f"radix-2 L={length}")
            length //= 2
        while length >= 4:
            for o in range(0, size, length):
                self._pair_first(x, o, length)
            stages += 1
            self._check(x, stages, f"first of pair L={length}")
            for o in range(0, size, length):
                self._pair_second(x, o, length)
            stages += 1
            self._check(x, stages, f"second of pair L={length}")
            for o in range(0, size, length):
                self._pair_twiddle(x, o, length)
            self._check(x, stages, f"twiddle of pair L={length}")
            length //= 4
        assert stages == n
        out = [None] * size
        for p in range(size):
            out[bitrev(p, n)] = x[p]
        return out

    def run(self, lanes, n, exponent):
        """Engine output for one block of P lanes: (lanes, exponent)."""
        full = [self.transform(lane, n) for lane in lanes]
        if self.fixed:
            out = [[(sat(rnd(v[0], self.r_c), self.w_out), sat(rnd(v[1], self.r_c), self.w_out))
                    for v in lane] for lane in full]
            return out, exponent + self.r_c
        # One shared exponent, so the peak is taken over every lane
        peak = max(max(abs(v[0]), abs(v[1])) for lane in full for v in lane)
        shift = bitlen(peak) - W_MANT if peak > 0 else 0
        out = [[(rnd(v[0], shift), rnd(v[1], shift)) for v in lane] for lane in full]
        exponent_out = exponent + shift - (n if self.inverse else 0)
        return out, exponent_out


def bitrev(p, n):
    result = 0
    for _ in range(n):
        result = (result << 1) | (p & 1)
        p >>= 1
    return result
