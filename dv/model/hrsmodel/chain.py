# ----------------------------------------------------------------------------
# chain.py : back end of one chirp, buffer to kept bins
# ----------------------------------------------------------------------------

import numpy as np

from .deskew import deskew
from .fft import fft_block
from .numerics import W_BE, W_WIN, r_c, rot_neg, rot_pos, sat, sincos
from .phase import phase_words
from .window import window_align


def exp_of_peak(chirp_peak):
    shift = 20 - int(chirp_peak).bit_length() if chirp_peak > 0 else 20
    return -shift


def effective_count(bin_first, bin_count, log2n):
    return max(0, min(bin_count, (1 << log2n) - bin_first))


def run_chirp(re, im, exp_chirp, coef, log2n, curvature, window, bin_first,
              bin_count, lanes, log2_nmax, trace=None):
    """Process buffer samples (channels, N) into kept bins.

    Returns (I, Q) of shape (channels, kept) and e_out.
    """
    channels, size = re.shape
    assert size == 1 << log2n
    groups = channels // lanes
    shift = -exp_chirp

    # normalization
    x_re = sat(np.asarray(re, np.int64) << shift, 21).reshape(groups, lanes, size)
    x_im = sat(np.asarray(im, np.int64) << shift, 21).reshape(groups, lanes, size)
    e_block = np.full(groups, exp_chirp, dtype=np.int64)

    # step 1
    c, s = sincos(phase_words(coef, log2n))
    x_re, x_im = rot_neg(x_re, x_im, c, s)

    # engine A
    (x_re, x_im), e_block = fft_block((x_re, x_im), log2n, False, False, e_block,
                                      W_BE, log2_nmax)
    if trace is not None:
        trace["engine_a"] = (x_re.copy(), x_im.copy(), e_block.copy())

    # deskew
    x_re, x_im = deskew(x_re, x_im, curvature, log2n, log2_nmax)

    # engine B
    (x_re, x_im), e_block = fft_block((x_re, x_im), log2n, True, False, e_block,
                                      W_BE, log2_nmax)
    if trace is not None:
        trace["engine_b"] = (x_re.copy(), x_im.copy(), e_block.copy())

    # step 3
    x_re, x_im = rot_pos(x_re, x_im, c, s)

    # window
    x_re, x_im = window_align(x_re, x_im, e_block, exp_chirp, window)

    # engine C
    (x_re, x_im), e_out = fft_block((x_re, x_im), log2n, False, True,
                                    np.full(groups, exp_chirp), W_WIN, log2_nmax)

    # bin selection
    kept = effective_count(bin_first, bin_count, log2n)
    x_re = x_re.reshape(channels, size)[:, bin_first:bin_first + kept]
    x_im = x_im.reshape(channels, size)[:, bin_first:bin_first + kept]
    return x_re, x_im, exp_chirp + r_c(log2_nmax)
