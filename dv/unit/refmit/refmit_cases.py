#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# refmit_cases.py : stimulus and expected files for the refmit tests
# ----------------------------------------------------------------------------
"""Writes the cycle-by-cycle stimulus and the expected results of one test
case into a folder, using the bit-exact models of refmit_ref."""

import argparse
import math
import os
import random
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import refmit_ref as ref  # noqa: E402

TURN = 2 ** 24
FULL = 60000


# ============================================================================
# Reference extractor cases
# ============================================================================

class RefWriter:
    """Collects cycles of reference stimulus and the expected records."""

    def __init__(self):
        self.cycles = []
        self.expect = []

    def idle(self, count=1, open_=0, close=0, step=0, plaus=0):
        for k in range(count):
            self.cycles.append((0, 0, 0, 0, 0, 0, open_ if k == 0 else 0,
                                close if k == 0 else 0, step, plaus))

    def chirp(self, samples, step, plaus, ideal=None, tol=None, gaps=None,
              rng=None, close_with_last=False):
        """samples: list of (i, q, clip). ideal: residual in 2^-24 turns per
        sample or None where unchecked."""
        out, count = ref.ref_extract(samples, step, plaus)
        self.cycles.append((0, 0, 0, 0, 0, 0, 1, 0, step, plaus))
        for n, (i, q, clip) in enumerate(samples):
            gap = gaps(rng) if gaps else 0
            self.idle(gap)
            last = close_with_last and n == len(samples) - 1
            self.cycles.append((1, 1, n % 2048, i, q, int(clip), 0, int(last),
                                0, 0))
            res, bad = out[n]
            lo, hi = -(2 ** 31), 2 ** 31 - 1
            if ideal is not None and ideal[n] is not None:
                lo, hi = ideal[n] - tol, ideal[n] + tol
                if not lo <= res <= hi:
                    raise SystemExit(f"model residual {res} outside "
                                     f"[{lo}, {hi}] at sample {n}")
            self.expect.append(f"S {n % 2048} {res} {int(bad)} {lo} {hi}")
        if not close_with_last:
            self.idle(3)
            self.cycles.append((0, 0, 0, 0, 0, 0, 0, 1, 0, 0))
        self.expect.append(f"D {count}")
        return out, count

    def write(self, folder):
        with open(os.path.join(folder, "stim.txt"), "w") as f:
            for c in self.cycles:
                f.write(" ".join(str(v) for v in c) + "\n")
        with open(os.path.join(folder, "expect.txt"), "w") as f:
            f.write("\n".join(self.expect) + "\n")


def step_word(rad):
    return ref.wrap(round(rad / (2 * math.pi) * 2 ** 32), 32)


def ref_signal(n_samples, step_rad, phase0, error, amp=FULL, noise=0.0,
               rng=None):
    """Clean reference samples and the ideal residual in 2^-24 turns."""
    step = step_word(step_rad)
    samples = []
    ideal = []
    for n in range(n_samples):
        phi = phase0 + step_rad * n + error(n)
        ni = rng.gauss(0, noise) if noise else 0.0
        nq = rng.gauss(0, noise) if noise else 0.0
        i = max(-131071, min(131071, round(amp * math.cos(phi) + ni)))
        q = max(-131071, min(131071, round(amp * math.sin(phi) + nq)))
        samples.append([i, q, 0])
        turns = (step_rad * n + error(n) - error(0)) / (2 * math.pi)
        ideal.append(round((turns - n * step / 2 ** 32) * TURN))
    return samples, ideal, step


def set_phase(samples, n, phi, amp=FULL, clip=0):
    samples[n] = [round(amp * math.cos(phi)), round(amp * math.sin(phi)), clip]


def case_ref_review(rng, writer):
    # Step 1.0 rad, limit 0.5 rad, burst over samples 500 to 519
    n_samples = 1024
    error = lambda n: 0.02 * math.sin(2 * math.pi * n / 300)  # noqa: E731
    samples, ideal, step = ref_signal(n_samples, 1.0, 0.7, error)
    plaus = 20
    for n in range(500, 520):
        phi = 0.7 + 1.0 * n + error(n)
        set_phase(samples, n, phi + (0.3 if n == 500 else 2.5))
    check = [v if (n < 500 or n >= 520) else None for n, v in enumerate(ideal)]
    out, count = writer.chirp(samples, step, plaus, check, 1024)
    if count != 19 or any(out[n][1] for n in range(520, n_samples)):
        raise SystemExit(f"review case: {count} implausible samples")


def case_ref_wrap_burst(rng, writer):
    # Slow reference whose phase crosses zero and then half a turn inside
    # bursts of clipped and of weak samples
    n_samples = 600
    step_rad = 2 * math.pi * 0.004
    error = lambda n: 0.01 * math.sin(2 * math.pi * n / 200)  # noqa: E731
    phase0 = -2 * math.pi * 0.004 * 150
    samples, ideal, step = ref_signal(n_samples, step_rad, phase0, error)
    check = list(ideal)
    for n in range(140, 161):
        samples[n][2] = 1
        samples[n][0] = 131071
        check[n] = None
    for n in range(262, 289):
        samples[n] = [0, 0, 0]
        check[n] = None
    out, count = writer.chirp(samples, step, 24, check, 1024)
    if count != 21 + 27:
        raise SystemExit(f"wrap case: {count} implausible samples")
    # Phase zero again, now crossed by a burst of wrong phases
    samples, ideal, step = ref_signal(n_samples, -step_rad, 0.3, error)
    check = list(ideal)
    for n in range(30, 45):
        phi = 0.3 - step_rad * n + error(n)
        set_phase(samples, n, phi + math.pi)
        check[n] = None
    writer.chirp(samples, step, 24, check, 1024)


def case_ref_slip(rng, writer):
    # A tone added to the reference and slowly pulling ahead of it. A strong
    # one turns the phase of the sum by one extra turn over the burst, in
    # steps within the plausibility limit, and must be coasted by its
    # magnitude. A weak one moves the phase by at most asin(0.2) and may be
    # accepted. Every residual after a burst must stay on its true branch.
    n_samples = 700
    step_rad = 0.9
    amp = 40000
    error = lambda n: 0.02 * math.sin(2 * math.pi * n / 300)  # noqa: E731
    for ratio, turns_per_sample, length, plaus in ((2.0, 1 / 24, 24, 20),
                                                  (2.0, 1 / 64, 64, 8),
                                                  (0.2, 1 / 24, 48, 20)):
        phase0 = rng.uniform(-math.pi, math.pi)
        start = rng.randrange(200, 400)
        samples, ideal, step = ref_signal(n_samples, step_rad, phase0, error, amp)
        check = list(ideal)
        for k in range(length):
            n = start + k
            phi = phase0 + step_rad * n + error(n)
            tone = phi + 2 * math.pi * turns_per_sample * (k + 1)
            samples[n] = [round(amp * (math.cos(phi) + ratio * math.cos(tone))),
                          round(amp * (math.sin(phi) + ratio * math.sin(tone))), 0]
            check[n] = None
        out, count = writer.chirp(samples, step, plaus, check, 1024)
        flagged = sum(bad for _, bad in out[start:start + length])
        if ratio > 1 and (count != length or flagged != length):
            raise SystemExit(f"slip case: {count} implausible samples, burst of {length}")
        writer.idle(rng.randint(1, 10))


def case_ref_saturation(rng, writer):
    n_samples = 256
    error = lambda n: 0.0  # noqa: E731
    for chirp in range(4):
        samples, _, step = ref_signal(n_samples, 0.5, chirp, error)
        samples = [[131071 if s[0] >= 0 else -131071,
                    131071 if s[1] >= 0 else -131071, 1] for s in samples]
        out, count = writer.chirp(samples, step, 20)
        if count != n_samples or any(r != 0 for r, _ in out):
            raise SystemExit("saturated chirp not fully implausible")
        writer.idle(rng.randint(1, 20))
    samples, ideal, step = ref_signal(n_samples, 0.5, 0.1, error)
    for n in range(0, 40):
        samples[n][2] = 1
    check = [None] * 40 + [v - ideal[40] for v in ideal[40:]]
    writer.chirp(samples, step, 20, check, 1024)


def case_ref_random(rng, writer):
    for chirp in range(6):
        n_samples = rng.choice([64, 200, 512, 777])
        step_rad = rng.uniform(-3.0, 3.0)
        amp = rng.uniform(2000, 100000)
        err_amp = rng.uniform(0, 0.05)
        err_per = rng.uniform(50, 500)
        error = lambda n, a=err_amp, p=err_per: a * math.sin(2 * math.pi * n / p)  # noqa: E731
        samples, _, step = ref_signal(n_samples, step_rad, rng.uniform(-4, 4),
                                      error, amp, amp / 300, rng)
        for _ in range(rng.randint(0, 4)):
            start = rng.randrange(n_samples)
            for n in range(start, min(n_samples, start + rng.randint(1, 30))):
                kind = rng.randrange(3)
                if kind == 0:
                    samples[n] = [rng.randint(-131071, 131071),
                                  rng.randint(-131071, 131071), 0]
                elif kind == 1:
                    samples[n][2] = 1
                else:
                    samples[n] = [rng.randint(-200, 200), rng.randint(-200, 200), 0]
        plaus = rng.choice([8, 20, 40, 200])
        writer.chirp(samples, step, plaus, gaps=lambda r: r.choice([0, 0, 1, 3, 12]),
                     rng=rng, close_with_last=rng.random() < 0.5)
        writer.idle(rng.randint(0, 5))


# ============================================================================
# Main
# ============================================================================

CASES = {
    "ref_review": case_ref_review,
    "ref_wrap_burst": case_ref_wrap_burst,
    "ref_slip": case_ref_slip,
    "ref_saturation": case_ref_saturation,
    "ref_random": case_ref_random,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    if args.case.startswith("ref_"):
        writer = RefWriter()
        writer.idle(5)
        CASES[args.case](rng, writer)
        writer.idle(40)
        writer.write(args.out)
    else:
        import refmit_mit_cases as mit  # noqa: E402
        mit.write_case(args.case, rng, args.out)


if __name__ == "__main__":
    main()
