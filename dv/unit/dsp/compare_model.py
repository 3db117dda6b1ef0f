#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# compare_model.py : rotation unit model against the reference model
# ----------------------------------------------------------------------------
"""Runs dsp_ref and dv/model/hrsmodel on the same inputs and prints every
disagreement. Exits non-zero on any, or when hrsmodel cannot be imported."""

import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, '..', '..', 'model'))

import dsp_ref as ref  # noqa: E402
from hrsmodel import chain, deskew, numerics, phase, window  # noqa: E402


def report(name, mismatches, total):
    state = 'agree' if mismatches == 0 else 'DISAGREE'
    print(f'{name:<14} {total:>8} cases  {mismatches:>6} mismatches  {state}')
    return mismatches == 0


def main():
    rng = random.Random(5)
    ok = True

    # Sine and cosine, every phase
    c_model, s_model = numerics.sincos_direct(np.arange(1 << 20))
    bad = 0
    for p in range(0, 1 << 20):
        if ref.sincos(p) != (int(c_model[p]), int(s_model[p])):
            bad += 1
    ok &= report('sincos', bad, 1 << 20)

    # Rotations
    bad = 0
    for _ in range(20000):
        xi, xq = rng.randint(-2 ** 20, 2 ** 20), rng.randint(-2 ** 20, 2 ** 20)
        c, s = ref.sincos(rng.randrange(1 << 20))
        bad += ref.rot_neg(xi, xq, c, s) != tuple(int(v) for v in numerics.rot_neg(xi, xq, c, s))
        bad += ref.rot_pos(xi, xq, c, s) != tuple(int(v) for v in numerics.rot_pos(xi, xq, c, s))
    ok &= report('rotations', bad, 40000)

    # Phase synthesizer
    bad = total = 0
    for _ in range(40):
        log2n = rng.randint(8, 11)
        coef = [rng.randint(-2 ** 47, 2 ** 47 - 1) >> rng.randint(0, 40) for _ in range(9)]
        mine = [ref.phase_of(d) for d in ref.synth_phases(coef, log2n)]
        theirs = phase.phase_words(coef, log2n)
        bad += sum(int(a) != int(b) for a, b in zip(mine, theirs))
        total += len(mine)
    ok &= report('phase synth', bad, total)

    # Deskew phases
    bad = total = 0
    for log2_nmax in (10, 11):
        for _ in range(20):
            log2n = rng.randint(8, log2_nmax)
            curvature = rng.randint(-2 ** 31, 2 ** 31 - 1)
            mine = ref.deskew_phases(curvature, log2n, log2_nmax)
            theirs = deskew.deskew_words(curvature, log2n, log2_nmax)
            bad += sum(int(a) != int(b) for a, b in zip(mine, theirs))
            total += len(mine)
    ok &= report('deskew', bad, total)

    # Window alignment
    bad = total = 0
    for delta in (-30, -3, 0, 5, 16, 17, 18, 25, 40, 60):
        exp_chirp = rng.randint(-20, -3)
        size = 256
        table = [rng.randrange(1 << 18) for _ in range(size)]
        re = np.array([[[rng.randint(-2 ** 20, 2 ** 20) for _ in range(size)]]])
        im = np.array([[[rng.randint(-2 ** 20, 2 ** 20) for _ in range(size)]]])
        block = [[(int(re[0, 0, n]), int(im[0, 0, n]))] for n in range(size)]
        mine = ref.window(block, table, exp_chirp + delta, exp_chirp)
        w_re, w_im = window.window_align(re, im, np.array([exp_chirp + delta]), exp_chirp, table)
        for n in range(size):
            bad += mine[n][0] != (int(w_re[0, 0, n]), int(w_im[0, 0, n]))
        total += size
    ok &= report('window', bad, total)

    # Bin selection span
    bad = total = 0
    for log2n in (8, 9, 10, 11):
        size = 1 << log2n
        for first in (0, 1, size - 4, size - 1, size, 2047):
            for count in (0, 4, 8, size, size + 64, 4092):
                mine = len(ref.bin_select(log2n, first, count))
                bad += mine != chain.effective_count(first, count, log2n)
                total += 1
    ok &= report('bin select', bad, total)

    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
