# ----------------------------------------------------------------------------
# window.py : window multiply and exponent alignment
# ----------------------------------------------------------------------------

import numpy as np

from .numerics import W_WIN, rnd, sat


def window_align(re, im, e_block, exp_chirp, table):
    """Blocks shaped (blocks, lanes, N) with one exponent per block."""
    table = np.asarray(table, dtype=np.int64)
    size = re.shape[-1]
    weight = table[:size]
    shift = 17 - (np.asarray(e_block, dtype=np.int64) - exp_chirp)
    shift = np.broadcast_to(shift, re.shape[:-2])[..., None, None]

    def align(value):
        product = value * weight
        left = np.minimum(np.maximum(-shift, 0), 32)
        widened = np.clip(product, -(1 << 30), 1 << 30) << left
        return sat(np.where(shift >= 0, rnd(product, np.maximum(shift, 0)), widened), W_WIN)

    return align(re), align(im)
