#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# rotate_ref.py : TDM rotation cases and their expected words
# ----------------------------------------------------------------------------

"""Writes cases.txt for the TDM rotation test: jobs, blocks of Doppler FFT
outputs and the words the frame processor datasheet, section 3.5, gives
for them. Plain and DDMA words are expected unchanged."""

import argparse
import os
import pathlib
import random
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[3] / "model"))

from hrsmodel.numerics import sincos_direct  # noqa: E402

MAX_SLOTS = 12
W_CELL = 32
W_PHASE = 20

# The datasheet's table, checked against its rule below
RECIP_TABLE = [0, 16777216, 8388608, 5592405, 4194304, 3355443, 2796203, 2396745, 2097152,
               1864135, 1677722, 1525201, 1398101]

MODE_PLAIN, MODE_TDM, MODE_DDMA = 0, 1, 2


# ============================================================================
# Datasheet rules
# ============================================================================


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def sat(x, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, x))


def recip(slots):
    """rnd_away(2^24 / T), for positive T."""
    return (2 * (1 << 24) + slots) // (2 * slots)


def phases(slot, slots, log2nd):
    """P of every bin d of slot t."""
    n_d = 1 << log2nd
    out = []
    for d in range(n_d):
        d_s = d if d < n_d // 2 else d - n_d
        out.append(rnd(d_s * slot * recip(slots), 4 + log2nd) % (1 << W_PHASE))
    return out


def rotate(words, slot, slots, log2nd):
    """Words of one block, [d][lane] = (i, q), turned by section 3.5."""
    c_all, s_all = sincos_direct(np.array(phases(slot, slots, log2nd), dtype=np.int64))
    out = []
    for d, lanes in enumerate(words):
        c, s = int(c_all[d]), int(s_all[d])
        out.append([(sat(rnd(x_i * c + x_q * s, 16), W_CELL), sat(rnd(x_q * c - x_i * s, 16), W_CELL))
                    for x_i, x_q in lanes])
    return out


# ============================================================================
# Cases
# ============================================================================


def word(rng, kind):
    """One component: in the FFT's range, full scale, or one of the ends."""
    if kind == "ends":
        return rng.choice([-(1 << 31), (1 << 31) - 1, -(1 << 31) + 1, 0, 1, -1])
    if kind == "full":
        return rng.randrange(-(1 << 31), 1 << 31)
    return rng.randrange(-1518500249, 1518500250)  # below 2^30.5


def block_words(rng, n_d, lanes, kind):
    return [[(word(rng, kind), word(rng, kind)) for _ in range(lanes)] for _ in range(n_d)]


def sideband(rng, copy, slot, log2nd, row_first, row_last):
    return {
        "row_first": int(row_first), "row_last": int(row_last),
        "job_last": rng.randrange(2), "read_error": rng.randrange(2), "copy": copy,
        "row": rng.randrange(2048), "vgroup": rng.randrange(128), "slot": slot,
        "log2n": log2nd, "exponent": rng.randrange(-128, 128),
    }


def make_jobs(rng, lanes, plan):
    """Jobs as (copy, mode, slots, log2nd, rows), copies in turn."""
    jobs = []
    if plan == "full":
        for log2nd in (4, 9, rng.randrange(5, 9)):
            for slots in range(1, MAX_SLOTS + 1):
                jobs.append((MODE_TDM, slots, log2nd, 1))
        for log2nd in (4, 9):
            jobs.append((MODE_PLAIN, rng.randrange(16), log2nd, 2))
            jobs.append((MODE_DDMA, rng.randrange(1, 4), log2nd, 2))
    else:
        # Short jobs of every mode for the stall and reset runs
        for _ in range(40):
            mode = rng.choice([MODE_TDM, MODE_TDM, MODE_PLAIN, MODE_DDMA])
            slots = rng.randrange(1, MAX_SLOTS + 1)
            log2nd = rng.randrange(4, 7)
            jobs.append((mode, slots, log2nd, rng.randrange(1, 3)))
    rng.shuffle(jobs)
    return [(index % 2,) + job for index, job in enumerate(jobs)]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--plan", choices=["full", "short"], default="full")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    assert [0] + [recip(t) for t in range(1, MAX_SLOTS + 1)] == RECIP_TABLE
    os.makedirs(args.out, exist_ok=True)

    with open(os.path.join(args.out, "cases.txt"), "w") as out:
        for copy, mode, slots, log2nd, rows in make_jobs(rng, args.lanes, args.plan):
            n_d = 1 << log2nd
            out.write("J %d %d %d %d\n" % (copy, mode, slots, log2nd))
            block_slots = range(slots) if mode == MODE_TDM else [0]
            groups = rng.randrange(1, 3)
            for _ in range(rows):
                for slot in block_slots:
                    for group in range(groups):
                        first = slot == 0 and group == 0
                        last = slot == block_slots[-1] and group == groups - 1
                        sb = sideband(rng, copy, slot, log2nd, first, last)
                        kind = rng.choice(["fft", "fft", "full", "ends"])
                        words = block_words(rng, n_d, args.lanes, kind)
                        if mode == MODE_TDM:
                            expect = rotate(words, slot, slots, log2nd)
                        else:
                            expect = words
                        out.write("B " + " ".join(str(sb[k]) for k in (
                            "row_first", "row_last", "job_last", "read_error", "copy", "row",
                            "vgroup", "slot", "log2n", "exponent")) + "\n")
                        for d in range(n_d):
                            fields = []
                            for lane in range(args.lanes):
                                fields += [words[d][lane][0], words[d][lane][1]]
                            for lane in range(args.lanes):
                                fields += [expect[d][lane][0], expect[d][lane][1]]
                            out.write("D " + " ".join("%08x" % (f & 0xFFFFFFFF) for f in fields)
                                      + "\n")
        out.write("E\n")


if __name__ == "__main__":
    main()
