#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# lin_wrap.py : float64 study of the linearization figures at long delays
# ----------------------------------------------------------------------------
#
# The deskew advances each target's envelope by its delay, circularly. With
# S = N the part of the chirp pushed before sample 0 reappears at the end of
# the block, where step 3 applies e(n) from the wrong end of the chirp. This
# command measures the linearization figures of a case's scene with the
# float64 chain of hrsmodel.floatmodel and with variants of it that remove
# the wrap in different ways, so that the cause of a miss can be read off:
#
#   python3 dv/model/lin_wrap.py --case top_linearization_wide
#   python3 dv/model/lin_wrap.py --case top_linearization_padded
#
# No file is written. The figures are those of check_case.py (largest change
# over every channel of every chirp against the ideal tone through the same
# chain).

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel.floatmodel import float_chain                      # noqa: E402
from hrsmodel.phase import coef_from_poly, phase_turns           # noqa: E402
from check_case import worst_deltas                              # noqa: E402
import gen_case                                                  # noqa: E402


def scene(name, seed):
    """Buffers (chirps of (channels, N) complex), the chain settings and lin info."""
    case = gen_case.CASES[name](seed)
    lin = case.info["linearization"]
    channels = case.build["channels"]
    chirps = len(case.streams[0]["i"])
    log2n = lin.get("log2n", 10)
    n = 1 << log2n
    samples = lin.get("samples", n)
    buffers = []
    for k in range(chirps):
        buf = np.zeros((channels, n), dtype=complex)
        for x, s in enumerate(case.streams):
            data = s["i"][k][:samples] + 1j * s["q"][k][:samples]
            buf[4 * x:4 * x + 4, :samples] = data[:, :4].T
        buffers.append(buf)
    window = lin.get("window")
    if window is None:
        window = gen_case.hann_window(n)
    return buffers, lin, log2n, np.asarray(window, dtype=np.float64)


def ideal_of(buf, lin, samples):
    n = buf.shape[1]
    sample = np.arange(n)
    ideal = 0.5 * 32767 * np.exp(1j * (2 * np.pi * lin["beat"] * sample[None, :]
                                       + np.angle(buf[:, :1])))
    ideal[:, samples:] = 0
    return ideal


def chain_variant(samples, error, curvature, window, pad=1, step3=None):
    """The float64 chain with the deskew on an M = pad N point grid.

    pad = 1 is float_chain. pad = 2 makes the deskew a linear (not circular)
    shift of the block: what the deskew pushes before sample 0 is lost
    instead of reappearing at the end. step3 replaces e(n) of step 3.
    """
    n = samples.shape[-1]
    m = pad * n
    rotor = np.exp(-2j * np.pi * error)
    x = np.zeros(samples.shape[:-1] + (m,), dtype=complex)
    x[..., :n] = samples * rotor
    spectrum = np.fft.fft(x, axis=-1)
    k = np.arange(m)
    offset = np.where(k < m // 2, k, k - m).astype(np.float64)
    spectrum *= np.exp(-2j * np.pi * (curvature / 2.0 ** 16) * (offset / m) ** 2)
    back = np.fft.ifft(spectrum, axis=-1)[..., :n]
    third = error if step3 is None else step3
    corrected = back * np.exp(2j * np.pi * third)
    return np.fft.fft(corrected * (window[:n] / 2.0 ** 17), axis=-1)


def figures(pairs):
    pslr, islr, pos = worst_deltas(pairs)
    return f"PSLR {pslr:6.3f} dB  ISLR {islr:6.3f} dB  peak {pos:.4f} bin"


def study(name, seed):
    buffers, lin, log2n, window = scene(name, seed)
    n = 1 << log2n
    samples = lin.get("samples", n)
    coef = lin.get("coef") or coef_from_poly(lin["poly"], log2n)
    curvature = lin["curvature"]
    error = phase_turns(coef, log2n)
    poly = np.asarray(lin["poly"])
    delay = lin["delay"]
    zero = np.zeros(n)
    print(f"{name}, seed {seed}: N = {n}, S = {samples}, target delay {delay:.1f} samples, "
          f"largest delay (fs/2) {lin['d_turns']:.1f} samples, curvature {curvature}")

    def run(label, variant=None, window_used=window, **kw):
        pairs = []
        for buf in buffers:
            ideal = ideal_of(buf, lin, samples)
            if variant is None:
                got = float_chain(buf, coef, log2n, curvature, window_used, 0, n)
                ref = float_chain(ideal, [0] * 9, log2n, curvature, window_used, 0, n)
            else:
                got = chain_variant(buf, error, curvature, window_used, **kw)
                ref = chain_variant(ideal, zero, curvature, window_used, **kw)
            pairs.append((got, ref))
        print(f"  {label:<60s} {figures(pairs)}")

    def uncorrected():
        pairs = []
        for buf in buffers:
            ideal = ideal_of(buf, lin, samples)
            got = float_chain(buf, [0] * 9, log2n, curvature, window, 0, n)
            ref = float_chain(ideal, [0] * 9, log2n, curvature, window, 0, n)
            pairs.append((got, ref))
        print(f"  {'uncorrected (E = 0), circular deskew':<60s} {figures(pairs)}")

    uncorrected()
    run("corrected, circular deskew (the chain as specified)")
    run("corrected, linear deskew (M = 2N, nothing wraps)", variant=True, pad=2)

    # the wrapped part left out of the measurement: the window zero from
    # N - (largest delay) on, for the run and for the ideal alike
    cut = window.copy()
    cut[n - int(np.ceil(lin["d_turns"])):] = 0
    run(f"corrected, circular, window zero from sample {n - int(np.ceil(lin['d_turns']))} on",
        window_used=cut)

    # residual phase of the corrected block against the ideal, before the window
    for buf in buffers[:1]:
        ideal = ideal_of(buf, lin, samples)
        rect = np.full(n, 2.0 ** 17)
        a = np.fft.ifft(chain_variant(buf, error, curvature, rect), axis=-1)
        b = np.fft.ifft(chain_variant(ideal, zero, curvature, rect), axis=-1)
        residual = np.angle(a * np.conj(b))
        residual -= np.angle(np.mean(np.exp(1j * residual[:, :n // 2]), axis=1))[:, None]
        residual = np.angle(np.exp(1j * residual))
        edge = n - int(round(delay))
        stop = min(edge, samples - int(round(delay)))
        lo = np.sqrt(np.mean(residual[:, 8:stop - 8] ** 2))
        hi = np.sqrt(np.mean(residual[:, edge + 8:n - 8] ** 2))
        print(f"  residual phase after step 3, chirp 0, rms over channels: "
              f"{lo:.4f} rad on samples 8 to {stop - 9}, "
              f"{hi:.4f} rad on samples {edge + 8} to {n - 9} (wrapped part)")
        share = np.sum(np.abs(window[edge:n]) ** 2) / np.sum(np.abs(window[:n]) ** 2)
        print(f"  window energy on samples {edge} to {n - 1}: {100 * share:.2f} %")


def sweep(seeds, delays):
    """Figures of the float64 chain with S = N, against the target's delay.

    The scene is that of top_linearization (target at 0.9 fs/2, Hann window,
    orders 3 to 7 at 2 rad, seed coefficients) with the sweep bandwidth set
    so that the target lies the given number of samples away.
    """
    n, log2n, fs = 1024, 10, 25e6
    beat = 0.9 * 0.5 - 0.37 / n
    print(f"S = N = {n}, Hann window, target at 0.9 fs/2, seeds {seeds[0]} to {seeds[-1]}: "
          f"worst over the seeds of the largest change over every channel and chirp")
    print(f"  {'delay':>7s}  {'sweep':>9s}  {'PSLR dB':>8s}  {'ISLR dB':>8s}  {'peak bin':>8s}  "
          f"targets")
    holds = None
    for delay in delays:
        bandwidth = fs ** 2 * (n / fs) * beat / delay
        worst = np.zeros(3)
        for seed in seeds:
            case = gen_case._linearization("sweep", seed, bandwidth)
            gen_case.CASES["sweep"] = lambda s, c=case: c
            buffers, lin, _, window = scene("sweep", seed)
            coef = coef_from_poly(lin["poly"], log2n)
            pairs = []
            for buf in buffers:
                ideal = ideal_of(buf, lin, n)
                pairs.append((float_chain(buf, coef, log2n, lin["curvature"], window, 0, n),
                              float_chain(ideal, [0] * 9, log2n, lin["curvature"], window, 0,
                                          n)))
            worst = np.maximum(worst, worst_deltas(pairs))
        met = worst[0] <= 1 and worst[1] <= 1 and worst[2] <= 0.05
        if met and (holds is None or holds == delays[delays.index(delay) - 1]):
            holds = delay
        print(f"  {delay:7.1f}  {bandwidth / 1e6:5.0f} MHz  {worst[0]:8.3f}  {worst[1]:8.3f}  "
              f"{worst[2]:8.4f}  {'met' if met else 'missed'}")
    gen_case.CASES.pop("sweep", None)
    print(f"all targets met on every seed up to a delay of {holds} samples "
          f"({holds / n:.3f} N)" if holds else "no delay meets every target")


def main():
    parser = argparse.ArgumentParser(description="Float64 study of the deskew wrap.")
    parser.add_argument("--case", default="top_linearization_wide")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sweep", action="store_true",
                        help="figures against the target delay with S = N, seeds 1 to 8")
    args = parser.parse_args()
    if args.sweep:
        sweep(list(range(1, 9)), [8.0, 16.0, 24.0, 32.0, 40.0, 48.0, 52.0, 56.0, 60.0, 64.0,
                                  72.0, 80.0, 96.0, 115.2])
    else:
        study(args.case, args.seed)


if __name__ == "__main__":
    main()
