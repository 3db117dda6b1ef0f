#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_turn.py : random tiles and expected blocks of the corner turn
# ----------------------------------------------------------------------------

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import turn_ref  # noqa: E402

BUILDS = {"large": (16, 2), "small": (4, 1)}
TILE_WORDS_PER_CHANNEL = 2048
MAX_TILE_BINS = 64
MAX_CHIRPS = 512
WIN_ENTRIES = 512

# Jobs of a full run: chirps M, LOG2ND, rows R and a kind
FULL_JOBS = [
    (32, 5, 70, "plain"),
    (5, 4, 9, "plain"),
    (100, 7, 25, "plain"),
    (512, 9, 5, "plain"),
    (16, 4, 4, "all_missing"),
    (3, 6, 7, "saturate"),
    (1, 4, 3, "plain"),
]

# The throughput job of the interface datasheet, section 8, on fewer rows
RATE_JOBS = [
    (32, 5, 192, "rate"),
]

# A shorter set for the runs with heavy stalls
STALL_JOBS = [
    (24, 5, 36, "plain"),
    (7, 4, 5, "all_missing"),
    (60, 6, 10, "plain"),
    (2, 4, 6, "saturate"),
]


def tile_bins(chirps, channels):
    half = TILE_WORDS_PER_CHANNEL * channels
    bins = min(MAX_TILE_BINS, (half // (chirps * channels)) // 4 * 4)
    assert bins >= 4
    return bins


def pick_shift(rng, kind_of_job):
    if kind_of_job == "saturate":
        # Headers whose PEAK_BITS is too small give shifts below -22, and
        # small shifts put edge values within reach
        kind = rng.choice(["too_low", "small", "small", "zero", "positive"])
        if kind == "too_low":
            return rng.randint(-40, -23)
        if kind == "small":
            return rng.randint(1, 7)
    else:
        kind = rng.choice(["negative", "zero", "positive", "positive", "beyond"])
    if kind == "negative":
        return rng.randint(-22, -1)
    if kind == "zero":
        return 0
    if kind == "positive":
        return rng.randint(1, 32)
    return 33


# Aligned values at the edges of the 24-bit saturation
EDGES = [2**23 - 2, 2**23 - 1, 2**23, -(2**23) + 1, -(2**23), -(2**23) - 1]


def word_value(rng, shift, scale, kind):
    if kind == "saturate":
        draw = rng.random()
        if draw < 0.25:
            return rng.randint(-(2**31), 2**31 - 1)
        if draw < 0.75 and 1 <= shift <= 7:
            # Either end of the rounding interval of an edge value
            edge = rng.choice(EDGES) << shift
            return edge + rng.choice([-(1 << (shift - 1)), (1 << (shift - 1)) - 1])
        if draw < 0.5 and shift < -22:
            return rng.choice([-2, -1, 1, 2])
    if shift >= 33:
        return rng.randint(-(2**31), 2**31 - 1)
    bits = max(0, min(31, scale + shift))
    return rng.randint(-(2**bits), 2**bits - 1)


def make_job(rng, index, chirps, log2nd, rows, kind, channels):
    job = {
        "copy": index % 2,
        "chirps": chirps,
        "log2nd": log2nd,
        "rows": rows,
        "win_bank": rng.randint(0, 1),
        "frame_exp": rng.randint(-60, 60),
        "kind": kind,
    }
    if kind == "all_missing":
        used = [0] * chirps
    elif kind == "rate":
        used = [1] * chirps
    else:
        used = [int(rng.random() >= 0.2) for _ in range(chirps)]
        used[rng.randrange(chirps)] = 1
    job["used"] = used + [rng.randint(0, 1) for _ in range(MAX_CHIRPS - chirps)]
    job["shifts"] = [pick_shift(rng, kind) for _ in range(chirps)]
    if kind == "saturate":
        # One chirp far below the contract and one within reach of the edges,
        # chirp 1, whose window entry is the largest
        job["shifts"][0] = rng.randint(-40, -25)
        job["shifts"][1] = rng.randint(1, 7)
        job["used"][0] = job["used"][1] = 1
    job["tile_bins"] = tile_bins(chirps, channels)
    return job


def make_tiles(rng, job, channels):
    tiles = []
    size = job["tile_bins"]
    for first in range(0, job["rows"], size):
        bins = min(job["rows"], first + size) - first
        tile = {"row_first": first, "bins": bins, "last": int(first + size >= job["rows"])}
        scales = [rng.randint(0, 22) for _ in range(4 * ((bins + 3) // 4))]
        beats = []
        for k in range(job["chirps"]):
            if not job["used"][k]:
                continue
            for c in range(channels):
                for i in range((bins + 3) // 4):
                    error = job["kind"] != "rate" and rng.random() < 0.01
                    data = []
                    for j in range(4):
                        for _ in range(2):
                            value = word_value(rng, job["shifts"][k], scales[4 * i + j], job["kind"])
                            data.append(0 if error else value)
                    if job["kind"] == "saturate" and k == 1 and c == 0 and i == 0:
                        # Both ends of the rounding interval of each edge
                        error = False
                        shift = job["shifts"][k]
                        data = [(edge << shift) + offset
                                for edge in (2**23, -(2**23), 2**23 - 1, -(2**23) - 1)
                                for offset in (-(1 << (shift - 1)), (1 << (shift - 1)) - 1)]
                    gap = 0 if job["kind"] == "rate" or rng.random() < 0.8 else rng.randint(1, 3)
                    beats.append({"chirp": k, "channel": c, "beat": i, "shift": job["shifts"][k],
                                  "error": int(error), "data": data, "gap": gap})
        tile["delay"] = rng.randint(1, 3)
        tiles.append((tile, beats))
    return tiles


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=BUILDS, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--jobs", choices=["full", "stall", "rate"], default="full")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    channels, lanes = BUILDS[args.build]
    table = [[rng.randint(0, 2**18 - 1) for _ in range(WIN_ENTRIES)] for _ in range(2)]
    for bank in range(2):
        table[bank][:3] = [2**17, 2**18 - 1, 0]

    plan = {"full": FULL_JOBS, "stall": STALL_JOBS, "rate": RATE_JOBS}[args.jobs]
    args.out.mkdir(parents=True, exist_ok=True)
    samples = 0
    with open(args.out / "cases.txt", "w") as cases, open(args.out / "expect.txt", "w") as expect:
        cases.write(f"{channels} {lanes} {len(plan)}\n")
        for bank in range(2):
            cases.write(" ".join(str(v) for v in table[bank]) + "\n")
        for index, (chirps, log2nd, rows, kind) in enumerate(plan):
            job = make_job(rng, index, chirps, log2nd, rows, kind, channels)
            tiles = make_tiles(rng, job, channels)
            cases.write(f"{job['copy']} {chirps} {log2nd} {job['win_bank']} {job['frame_exp']} "
                        f"{job['tile_bins']} {rows} {len(tiles)}\n")
            cases.write(" ".join(str(u) for u in job["used"]) + "\n")
            for tile, beats in tiles:
                cases.write(f"{tile['row_first']} {tile['bins']} {tile['last']} {tile['delay']} "
                            f"{len(beats)}\n")
                for beat in beats:
                    words = " ".join(f"{v & 0xFFFFFFFF:08x}" for v in beat["data"])
                    cases.write(f"{beat['chirp']} {beat['channel']} {beat['beat']} {beat['shift']} "
                                f"{beat['error']} {beat['gap']} {words}\n")
                for lane_values, sb in turn_ref.tile_samples(job, tile, beats, channels, lanes,
                                                             table):
                    fields = [v for pair in lane_values for v in pair]
                    fields += [sb["first"], sb["last"], sb["row_last"], sb["job_last"],
                               sb["read_error"], sb["copy"], sb["row"], sb["vgroup"], sb["log2n"],
                               sb["exponent"]]
                    expect.write(" ".join(str(v) for v in fields) + "\n")
                    samples += 1
    print(f"{len(plan)} jobs, {samples} samples")


if __name__ == "__main__":
    main()
