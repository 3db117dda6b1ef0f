# ----------------------------------------------------------------------------
# floatmodel.py : float64 model of the correction chain
# ----------------------------------------------------------------------------

import numpy as np

from .phase import phase_turns


def float_condition(x, clipped, a, b, c, d, gr, gi, shift, state):
    """Float conditioner over beats x (T,) complex of one lane; state is the DC estimate."""
    y = np.empty(len(x), dtype=complex)
    dc = state[0]
    for t in range(len(x)):
        if shift:
            y0 = x[t] - dc
            if not clipped[t]:
                dc = dc + (x[t] - dc) / 2.0 ** shift
        else:
            dc = 0j
            y0 = x[t]
        y1 = complex(a * y0.real + b * y0.imag, c * y0.real + d * y0.imag)
        y[t] = y1 * complex(gr, gi)
    state[0] = dc
    return y


def float_chain(samples, coef, log2n, curvature, window, bin_first, kept):
    """samples (channels, N) complex in conditioner LSB; returns kept bins, float64."""
    n = 1 << log2n
    error = phase_turns(coef, log2n)
    rotor = np.exp(-2j * np.pi * error)
    spectrum = np.fft.fft(samples * rotor, axis=-1)
    m = np.arange(n)
    offset = np.where(m < n // 2, m, m - n).astype(np.float64)
    spectrum *= np.exp(-2j * np.pi * (curvature / 2.0 ** 16) * offset ** 2 / float(n) ** 2)
    corrected = np.fft.ifft(spectrum, axis=-1) * np.conj(rotor)
    weighted = corrected * (np.asarray(window[:n], dtype=np.float64) / 2.0 ** 17)
    out = np.fft.fft(weighted, axis=-1)
    return out[:, bin_first:bin_first + kept]
