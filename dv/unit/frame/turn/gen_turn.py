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

MODES = {"plain": 0, "tdm": 1, "ddma": 2}


def plan_job(chirps, log2nd, rows, kind="plain", mode="plain", slots=1, log2b=0, reset=False):
    return {"chirps": chirps, "log2nd": log2nd, "rows": rows, "kind": kind, "mode": mode,
            "slots": slots, "log2b": log2b, "reset": reset}


# Jobs of a full run
FULL_JOBS = [
    plan_job(32, 5, 70),
    plan_job(5, 4, 9),
    plan_job(100, 7, 25),
    plan_job(512, 9, 5),
    plan_job(16, 4, 4, "all_missing"),
    plan_job(3, 6, 7, "saturate"),
    plan_job(1, 4, 3),
]

# The throughput job of the interface datasheet, section 8, on fewer rows
RATE_JOBS = [
    plan_job(32, 5, 192, "rate"),
]

# A shorter set for the runs with heavy stalls
STALL_JOBS = [
    plan_job(24, 5, 36),
    plan_job(7, 4, 5, "all_missing"),
    plan_job(60, 6, 10),
    plan_job(2, 4, 6, "saturate"),
]

# TDM at T = 3 and T = 12 at the largest N_D whose row fits both builds,
# with and without padding, DDMA, and plain jobs between them
MODE_JOBS = [
    plan_job(32, 5, 20),
    plan_job(300, 7, 9, mode="tdm", slots=3),
    plan_job(32, 5, 10, mode="ddma", slots=4, log2b=3),
    plan_job(384, 5, 5, mode="tdm", slots=12),
    plan_job(16, 4, 12),
    plan_job(240, 5, 6, mode="tdm", slots=12),
    plan_job(384, 7, 5, mode="tdm", slots=3),
    plan_job(512, 9, 3, mode="ddma", slots=12, log2b=4),
    plan_job(16, 4, 6, mode="tdm", slots=1),
    plan_job(32, 4, 4, "all_missing", mode="tdm", slots=2),
    plan_job(3, 4, 5, "saturate"),
]

MODE_STALL_JOBS = [
    plan_job(150, 7, 4, mode="tdm", slots=3),
    plan_job(16, 4, 5, mode="ddma", slots=2, log2b=2),
    plan_job(120, 5, 3, mode="tdm", slots=12),
    plan_job(8, 4, 5),
]

# The TDM throughput job of the interface datasheet, section 8, on fewer rows
TDM_RATE_JOBS = [
    plan_job(64, 4, 96, "rate", mode="tdm", slots=4),
]

# Reset in the first tile of every second job, with the next tile being
# written into the other half
RESET_JOBS = [
    plan_job(300, 7, 9, mode="tdm", slots=3, reset=True),
    plan_job(32, 5, 10),
    plan_job(32, 5, 8, mode="ddma", slots=4, log2b=3, reset=True),
    plan_job(240, 5, 6, mode="tdm", slots=12),
    plan_job(16, 4, 9, reset=True),
    plan_job(64, 4, 6, mode="tdm", slots=4),
]

PLANS = {"full": FULL_JOBS, "stall": STALL_JOBS, "rate": RATE_JOBS, "modes": MODE_JOBS,
         "modes_stall": MODE_STALL_JOBS, "tdm_rate": TDM_RATE_JOBS, "reset": RESET_JOBS}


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


def slot_table(rng, plan):
    """Slot count, chirps per slot and a slot table of 12 entries."""
    slots = plan["slots"]
    if plan["mode"] == "plain":
        # Ignored in plain mode, so they are left at random values
        return (rng.randint(0, 15), rng.randint(0, 2047), [rng.randint(0, 15) for _ in range(12)])
    table = list(range(slots))
    while slots > 1 and table == list(range(slots)):
        rng.shuffle(table)
    table += [rng.randint(0, 15) for _ in range(12 - slots)]
    slot_chirps = plan["chirps"] // slots if plan["mode"] == "tdm" else plan["chirps"]
    return slots, slot_chirps, table


def make_job(rng, index, plan, channels):
    chirps = plan["chirps"]
    kind = plan["kind"]
    slots, slot_chirps, table = slot_table(rng, plan)
    job = {
        "copy": index % 2,
        "chirps": chirps,
        "log2nd": plan["log2nd"],
        "rows": plan["rows"],
        "win_bank": rng.randint(0, 1),
        "frame_exp": rng.randint(-60, 60),
        "kind": kind,
        "mode": plan["mode"],
        "slots": slots,
        "slot_chirps": slot_chirps,
        "slot_tx": table,
        "log2b": plan["log2b"],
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
    # The checks of the interface datasheet, section 2.2
    size = 1 << plan["log2nd"]
    if plan["mode"] == "tdm":
        assert chirps % slots == 0 and chirps // slots <= size and size * slots <= MAX_CHIRPS
    else:
        assert chirps <= size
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
    parser.add_argument("--jobs", choices=PLANS, default="full")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    channels, lanes = BUILDS[args.build]
    table = [[rng.randint(0, 2**18 - 1) for _ in range(WIN_ENTRIES)] for _ in range(2)]
    for bank in range(2):
        table[bank][:3] = [2**17, 2**18 - 1, 0]

    plan = PLANS[args.jobs]
    args.out.mkdir(parents=True, exist_ok=True)
    samples = 0
    with open(args.out / "cases.txt", "w") as cases, open(args.out / "expect.txt", "w") as expect:
        cases.write(f"{channels} {lanes} {len(plan)}\n")
        for bank in range(2):
            cases.write(" ".join(str(v) for v in table[bank]) + "\n")
        for index, entry in enumerate(plan):
            job = make_job(rng, index, entry, channels)
            tiles = make_tiles(rng, job, channels)
            blocks = []
            for tile, beats in tiles:
                blocks += turn_ref.tile_samples(job, tile, beats, channels, lanes, table)
            if entry["reset"]:
                # Somewhere in the middle of the first tile
                first = len(turn_ref.tile_samples(job, tiles[0][0], tiles[0][1], channels, lanes,
                                                  table))
                blocks = blocks[:rng.randint(first // 4, 3 * first // 4)]
            cases.write(f"{job['copy']} {job['chirps']} {job['log2nd']} {job['win_bank']} "
                        f"{job['frame_exp']} {job['tile_bins']} {job['rows']} {len(tiles)} "
                        f"{MODES[job['mode']]} {job['slots']} {job['slot_chirps']} {job['log2b']} "
                        f"{len(blocks)} {int(entry['reset'])}\n")
            cases.write(" ".join(str(x) for x in job["slot_tx"]) + "\n")
            cases.write(" ".join(str(u) for u in job["used"]) + "\n")
            for tile, beats in tiles:
                cases.write(f"{tile['row_first']} {tile['bins']} {tile['last']} {tile['delay']} "
                            f"{len(beats)}\n")
                for beat in beats:
                    words = " ".join(f"{v & 0xFFFFFFFF:08x}" for v in beat["data"])
                    cases.write(f"{beat['chirp']} {beat['channel']} {beat['beat']} {beat['shift']} "
                                f"{beat['error']} {beat['gap']} {words}\n")
            for lane_values, sb in blocks:
                fields = [v for pair in lane_values for v in pair]
                fields += [sb["first"], sb["last"], sb["row_first"], sb["row_last"], sb["job_last"],
                           sb["read_error"], sb["copy"], sb["row"], sb["vgroup"], sb["slot"],
                           sb["log2n"], sb["exponent"]]
                expect.write(" ".join(str(v) for v in fields) + "\n")
                samples += 1
    print(f"{len(plan)} jobs, {samples} samples")


if __name__ == "__main__":
    main()
