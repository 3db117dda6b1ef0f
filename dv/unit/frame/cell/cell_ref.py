#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# cell_ref.py : cell buffer stimulus and expected output beats
# ----------------------------------------------------------------------------
"""Write one cell buffer test: FFT output rows, job fields and the beats.

The expected beats follow the Harar-RSP Frame Processor Interface Datasheet,
sections 3.4 (row exponent and cells), 3.5 (power), 4.1 (rows and header) and
4.2 (power rows), in the beat order of the Harar-RSP Frame Processor Design,
section 2.5.
"""

import argparse
import pathlib
import random

W_DOUT = 32
FULL_SCALE = (1 << (W_DOUT - 1)) - 1
POWER_MANT_W = 22
KIND_HEADER, KIND_CELLS, KIND_POWER = 0, 1, 2
ROW_KINDS = ("random", "full", "zero", "small", "levels")


def word_bits(value, width):
    return value & ((1 << width) - 1)


def power_word(total):
    """Section 3.5: PE in 31:26, PM in 25:4, BAND (0 in plain mode) in 3:0."""
    assert 0 <= total < 1 << 70
    if total >= 1 << POWER_MANT_W:
        exponent = total.bit_length() - POWER_MANT_W
        mantissa = total >> exponent
    else:
        exponent = 0
        mantissa = total
    return (exponent << 26) | (mantissa << 4)


def row_words(kind, channels, size, rng):
    """cells[d][v] = (i, q), every component within the 28-bit output."""
    def draw():
        if kind == "random":
            return rng.randint(-FULL_SCALE, FULL_SCALE)
        if kind == "full":
            return rng.choice((-FULL_SCALE, FULL_SCALE))
        if kind == "zero":
            return 0
        if kind == "small":
            return rng.randint(-300, 300)
        bits = rng.randint(0, W_DOUT - 1)
        return rng.randint(-(1 << bits) + 1, (1 << bits) - 1)
    return [[(draw(), draw()) for _ in range(channels)] for _ in range(size)]


def header_beat(job, row):
    cells = row["cells"]
    peak = max(max(abs(i), abs(q)) for cell in cells for i, q in cell)
    exponent = row["exponent"] if peak > 0 else 0
    words = [
        job["frame"],
        job["id"] | (row["row"] << 16),
        (job["bin_first"] + job["bin_offset"] + row["row"]) % (1 << 11),
        word_bits(exponent, 8) | (job["log2nd"] << 8) | (job["mode"] << 12)
        | (job["slots"] << 16) | (job["log2b"] << 20),
        peak,
        job["missing"] & 0xFFFF,
        row["read_error"] | (job["all_missing"] << 1),
        0,
    ]
    return sum(w << (32 * k) for k, w in enumerate(words))


def row_beats(job, row, channels):
    """Header, cells four words a beat, power eight words a beat."""
    beats = [(KIND_HEADER, 0, 0, header_beat(job, row))]
    flat = [w for cell in row["cells"] for w in cell]
    cell_beats = len(flat) // 4
    for k in range(cell_beats):
        data = 0
        for j, (i, q) in enumerate(flat[4 * k:4 * k + 4]):
            data |= (word_bits(i, 32) | (word_bits(q, 32) << 32)) << (64 * j)
        beats.append((KIND_CELLS, int(k == cell_beats - 1), 0, data))
    powers = [power_word(sum(i * i + q * q for i, q in cell)) for cell in row["cells"]]
    power_beats = len(powers) // 8
    for j in range(power_beats):
        data = sum(p << (32 * m) for m, p in enumerate(powers[8 * j:8 * j + 8]))
        last = j == power_beats - 1
        beats.append((KIND_POWER, int(last), int(last and row["job_last"]), data))
    return beats


def pack_bin(cells_d, group, lanes, width=W_DOUT):
    word = 0
    for lane in reversed(range(lanes)):
        i, q = cells_d[group * lanes + lane]
        word = (word << (2 * width)) | (word_bits(q, width) << width) | word_bits(i, width)
    return word


def make_jobs(args, rng):
    sizes = list(range(4, 10))
    rng.shuffle(sizes)
    sizes += [rng.randint(4, 9) for _ in range(args.extra_jobs)]
    jobs = []
    for index, log2nd in enumerate(sizes):
        all_missing = int(index == 2)
        rows_count = {9: 2, 8: 2, 7: 3}.get(log2nd, rng.randint(3, 5))
        first_row = rng.randrange(0, 4)
        job = {
            "copy": index % 2,
            "id": rng.getrandbits(16),
            "frame": rng.getrandbits(32),
            "bin_first": rng.getrandbits(11),
            "bin_offset": 4 * rng.getrandbits(9),
            "log2nd": log2nd,
            "mode": 0,
            "slots": rng.getrandbits(4),
            "log2b": rng.getrandbits(3),
            "missing": rng.getrandbits(16),
            "all_missing": all_missing,
            "rows": [],
        }
        kinds = list(ROW_KINDS) if rows_count >= 5 else rng.sample(ROW_KINDS, rows_count)
        # Every job of two rows or more holds a full-scale row
        if "full" not in kinds and rows_count >= 2:
            kinds[0] = "full"
        for r in range(rows_count):
            kind = "zero" if all_missing else (kinds[r] if r < len(kinds) else
                                               rng.choice(ROW_KINDS))
            job["rows"].append({
                "row": first_row + r,
                "kind": kind,
                "read_error": rng.getrandbits(1),
                "job_last": int(r == rows_count - 1),
                "exponent": rng.randint(-60, 40),
                "cells": row_words(kind, args.channels, 1 << log2nd, rng),
            })
        jobs.append(job)
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--extra-jobs", type=int, default=2)
    parser.add_argument("--max-gap", type=int, default=6,
                        help="largest idle advance count between blocks")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    jobs = make_jobs(args, rng)
    groups = args.channels // args.lanes
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    beats_total = 0
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect:
        stim.write(f"J {len(jobs)}\n")
        for job in jobs:
            stim.write(f"J {job['copy']} {job['id']} {job['frame']} {job['bin_first']} "
                       f"{job['bin_offset']} {job['log2nd']} {job['mode']} {job['slots']} "
                       f"{job['log2b']} {job['missing']} {job['all_missing']} "
                       f"{len(job['rows'])}\n")
            for row in job["rows"]:
                stim.write(f"R {row['row']} {row['read_error']} {row['job_last']} "
                           f"{row['exponent']}\n")
                for group in range(groups):
                    gap = rng.choice([0, 0, 0, 1, rng.randint(0, args.max_gap)])
                    stim.write(f"B {gap}\n")
                    for cell in row["cells"]:
                        stim.write(f"{pack_bin(cell, group, args.lanes):x}\n")
                for kind, region_last, job_last, data in row_beats(job, row, args.channels):
                    expect.write(f"{kind} {job['copy']} {row['row']} {region_last} {job_last} "
                                 f"{data:064x}\n")
                    beats_total += 1
    rows_total = sum(len(job["rows"]) for job in jobs)
    print(f"wrote {len(jobs)} jobs, {rows_total} rows, {beats_total} beats to {out}")


if __name__ == "__main__":
    main()
