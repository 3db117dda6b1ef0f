# ----------------------------------------------------------------------------
# fft.py : radix-2^2 FFT flow graph, BFP and fixed modes
# ----------------------------------------------------------------------------

import functools

import numpy as np

from .numerics import (W_BE, W_MANT, W_OUT, W_WIN, bitlen, peak, r_c, rnd,
                       rot_neg, rot_pos, sat, twiddles)


@functools.lru_cache(maxsize=16)
def bitrev(n):
    index = np.arange(1 << n)
    out = np.zeros_like(index)
    for bit in range(n):
        out |= ((index >> bit) & 1) << (n - 1 - bit)
    return out


def _twiddle(re, im, exponent, length, inverse, log2_nmax):
    table_c, table_s = twiddles(log2_nmax)
    index = exponent * ((1 << log2_nmax) // length)
    rotate = rot_pos if inverse else rot_neg
    return rotate(re, im, table_c[index], table_s[index])


def _radix2(re, im, length, inverse, log2_nmax):
    half = length // 2
    shape = re.shape
    re = re.reshape(shape[:-1] + (-1, length))
    im = im.reshape(shape[:-1] + (-1, length))
    ai, aq, bi, bq = re[..., :half], im[..., :half], re[..., half:], im[..., half:]
    ti, tq = _twiddle(ai - bi, aq - bq, np.arange(half), length, inverse, log2_nmax)
    out_re = np.concatenate([ai + bi, ti], axis=-1)
    out_im = np.concatenate([aq + bq, tq], axis=-1)
    return out_re.reshape(shape), out_im.reshape(shape)


def _radix22(re, im, length, inverse, log2_nmax):
    quarter = length // 4
    shape = re.shape
    re = re.reshape(shape[:-1] + (-1, length))
    im = im.reshape(shape[:-1] + (-1, length))

    # BF2I
    ai, aq = re[..., :2 * quarter], im[..., :2 * quarter]
    bi, bq = re[..., 2 * quarter:], im[..., 2 * quarter:]
    top_i, top_q, bot_i, bot_q = ai + bi, aq + bq, ai - bi, aq - bq

    # BF2II
    u_i, u_q = top_i[..., :quarter], top_q[..., :quarter]
    v_i, v_q = top_i[..., quarter:], top_q[..., quarter:]
    q0 = (u_i + v_i, u_q + v_q)
    q1 = (u_i - v_i, u_q - v_q)
    u_i, u_q = bot_i[..., :quarter], bot_q[..., :quarter]
    v_i, v_q = bot_i[..., quarter:], bot_q[..., quarter:]
    if inverse:
        v_i, v_q = -v_q, v_i
    else:
        v_i, v_q = v_q, -v_i
    q2 = (u_i + v_i, u_q + v_q)
    q3 = (u_i - v_i, u_q - v_q)

    # twiddles
    t = np.arange(quarter)
    if quarter > 1:
        q1 = _twiddle(q1[0], q1[1], 2 * t, length, inverse, log2_nmax)
        q2 = _twiddle(q2[0], q2[1], t, length, inverse, log2_nmax)
        q3 = _twiddle(q3[0], q3[1], 3 * t, length, inverse, log2_nmax)
    out_re = np.concatenate([q0[0], q1[0], q2[0], q3[0]], axis=-1)
    out_im = np.concatenate([q0[1], q1[1], q2[1], q3[1]], axis=-1)
    return out_re.reshape(shape), out_im.reshape(shape)


def fft_core(re, im, n, inverse, log2_nmax):
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    length = 1 << n
    if n % 2:
        re, im = _radix2(re, im, length, inverse, log2_nmax)
        length //= 2
    while length >= 4:
        re, im = _radix22(re, im, length, inverse, log2_nmax)
        length //= 4
    order = bitrev(n)
    return re[..., order], im[..., order]


def fft_block(x, n, inverse, fixed, e_in, w_in=None, log2_nmax=11):
    """Engine transform of blocks shaped (..., lanes, N), one exponent per block."""
    re, im = x
    if w_in is None:
        w_in = W_WIN if fixed else W_BE
    limit = 1 << (w_in - 1)
    assert peak(re, im) < limit, "engine input exceeds its width"

    v_re, v_im = fft_core(re, im, n, inverse, log2_nmax)
    e_in = np.asarray(e_in, dtype=np.int64)

    if fixed:
        shift = r_c(log2_nmax)
        out = (sat(rnd(v_re, shift), W_OUT), sat(rnd(v_im, shift), W_OUT))
        return out, e_in + shift

    block_peak = peak(v_re, v_im, axis=(-2, -1)) if v_re.ndim >= 2 else peak(v_re, v_im)
    bits = bitlen(block_peak)
    shift = np.where(block_peak > 0, bits - W_MANT, 0)
    shift_b = shift[..., None, None] if v_re.ndim >= 2 else shift
    out = (rnd(v_re, shift_b), rnd(v_im, shift_b))
    e_out = e_in + shift - (n if inverse else 0)
    return out, e_out
