#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# axi_ref.py : cases and expected bursts of the frame AXI units
# ----------------------------------------------------------------------------
"""Write a cube fetch or cube writer case and its expected bus traffic.

Addresses, burst splits, tags and the memory image follow the Harar-RSP
Frame Processor Interface Datasheet, sections 2.1, 2.5 and 4.
"""

import argparse
import math
import pathlib
import random

PAGE = 4096
BEAT = 32
MAX_BEATS = 16
MASK32 = (1 << 32) - 1
TILE_HALF_WORDS = {16: 32768, 4: 8192}


def bursts(addr, beats):
    """INCR bursts of 32-byte beats from addr, at most 16 beats, never over 4 KB."""
    out = []
    while beats:
        room = (PAGE - addr % PAGE) // BEAT
        length = min(beats, room, MAX_BEATS)
        out.append((addr, length))
        addr = (addr + length * BEAT) & MASK32
        beats -= length
    return out


def in_region(addr, regions):
    if isinstance(regions[0], tuple):
        return any(lo <= addr < hi for lo, hi in regions)
    return regions[0] <= addr < regions[1]


def tile_bins(chirps, channels):
    """G: the largest multiple of 4 with G x M x C within a tile half, at most 64."""
    g = TILE_HALF_WORDS[channels] // (chirps * channels)
    return min(64, g - g % 4)


# ============================================================================
# Cube fetch
# ============================================================================


def fetch_job(rng, channels, kind):
    """One job: fields, chirp table and tiles."""
    job = {"id": rng.randrange(1 << 16)}
    if kind == "short":
        chirps, rows, missing = 512, 8, 0.02
    elif kind == "tiles":
        chirps, rows, missing = 96, rng.randrange(90, 130), 0.25
    elif kind == "narrow":
        chirps, rows, missing = rng.randrange(1, 3), rng.randrange(400, 640), 0.0
    elif kind == "empty":
        chirps, rows, missing = rng.randrange(1, 9), rng.randrange(1, 30), 1.0
    else:
        chirps, rows, missing = rng.randrange(1, 33), rng.randrange(1, 150), 0.25
    job["chirps"] = chirps
    job["rows"] = rows
    job["offset"] = 4 * rng.randrange(0, 200)
    job["cube_base"] = rng.randrange(1 << 32)
    job["chirp_stride"] = rng.randrange(1 << 32) if rng.random() < 0.2 else rng.randrange(64, 1 << 18)
    job["channel_stride"] = rng.randrange(32, 1 << 14)
    job["used"] = [rng.random() >= missing for _ in range(chirps)]
    job["shift"] = [rng.randrange(-40, 34) for _ in range(chirps)]
    g = tile_bins(chirps, channels)
    job["tiles"] = [(row, min(rows, row + g) - row, row + g >= rows) for row in range(0, rows, g)]
    return job


def fetch_case(args):
    rng = random.Random(args.seed)
    channels = args.channels
    kinds = ["normal", "tiles", "empty", "normal", "short", "narrow", "normal", "normal"]
    jobs = [fetch_job(rng, channels, kind) for kind in kinds[:args.jobs]]
    # Headers of the first job close together, so several fall in the error range
    jobs[0]["chirp_stride"] = 64 * rng.randrange(1, 4)
    # Reads into two byte ranges answer SLVERR: some headers of the first
    # job, and the data of channel 1 of the fourth job's first used chirp
    base = jobs[0]["cube_base"] & ~63
    regions = [(base + 64 * rng.randrange(0, 6), base + 64 * rng.randrange(6, 12))]
    job = jobs[min(3, len(jobs) - 1)]
    if any(job["used"]):
        k = job["used"].index(True)
        start = ((job["cube_base"] & ~63) + k * (job["chirp_stride"] & ~63) + 64
                 + (job["channel_stride"] & ~31) + 8 * job["offset"] + 32) & MASK32
        regions.append((start, start + 64))
    else:
        regions.append((0, 0))
    region = regions

    lines = [f"{channels} {regions[0][0]} {regions[0][1]} {regions[1][0]} {regions[1][1]} {len(jobs)}"]
    ar, headers, beats, tiles, errors, done = [], [], [], [], [], []
    half = 0
    for index, job in enumerate(jobs):
        copy = index % 2
        lines.append(" ".join(str(v) for v in (
            copy, job["id"], job["cube_base"], job["chirp_stride"], job["channel_stride"],
            job["chirps"], job["offset"], job["rows"], len(job["tiles"]))))
        lines += [f"{int(u)} {s}" for u, s in zip(job["used"], job["shift"])]
        lines += [f"{r} {n} {int(last)}" for r, n, last in job["tiles"]]

        cube = job["cube_base"] & ~63
        stride = job["chirp_stride"] & ~63
        channel_stride = job["channel_stride"] & ~31

        # Header pass
        for k in range(job["chirps"]):
            addr = (cube + k * stride) & MASK32
            ar.append((addr, 1))
            bad = [in_region((addr + BEAT * b) & MASK32, region) for b in range(2)]
            error = any(bad)
            headers.append((k, addr, int(error), int(bad[0]), int(bad[1])))
            if error:
                errors.append((job["id"], addr))

        # Tiles, used chirps ascending, channels ascending
        for row, count, last in job["tiles"]:
            for k in range(job["chirps"]):
                if not job["used"][k]:
                    continue
                for c in range(channels):
                    start = (cube + k * stride + 64 + c * channel_stride
                             + 8 * (job["offset"] + row)) & MASK32
                    beat = 0
                    for addr, length in bursts(start, math.ceil(count / 4)):
                        ar.append((addr, length - 1))
                        sticky = False
                        for b in range(length):
                            beat_addr = (addr + BEAT * b) & MASK32
                            bad = in_region(beat_addr, region)
                            sticky |= bad
                            beats.append((half, copy, k, c, beat, job["shift"][k],
                                          int(sticky), int(bad), beat_addr))
                            beat += 1
                        if sticky:
                            errors.append((job["id"], addr))
            tiles.append((half, copy, row, count, int(last), len(beats)))
            half ^= 1
        done.append((len(ar),))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "case.txt").write_text("\n".join(lines) + "\n")
    write_rows(out / "exp_ar.txt", ar)
    write_rows(out / "exp_hdr.txt", headers)
    write_rows(out / "exp_beat.txt", beats)
    write_rows(out / "exp_tile.txt", tiles)
    write_rows(out / "exp_err.txt", errors)
    write_rows(out / "exp_done.txt", done)


# ============================================================================
# Cube writer
# ============================================================================


def write_case(args):
    rng = random.Random(args.seed)
    channels = args.channels
    region_base = 0x4000_0000 + 32 * rng.randrange(0, 1 << 12)
    region = (region_base, region_base + 32 * rng.randrange(20, 200))

    jobs = []
    for index in range(args.jobs):
        log2nd = rng.choice([4, 4, 5, 6, 9]) if index else 9
        nd = 1 << log2nd
        row_bytes = 32 + 8 * channels * nd
        power_bytes = 4 * nd
        job = {
            "copy": index % 2,
            "id": rng.randrange(1 << 16),
            "rows": rng.randrange(1, 4) if nd >= 256 else rng.randrange(1, 12),
            "nd": nd,
            "row_base": rng.randrange(1 << 32),
            "row_stride": row_bytes + rng.randrange(0, 3000),
            "power_base": rng.randrange(1 << 32),
            "power_stride": power_bytes + rng.randrange(0, 3000),
        }
        if index == 1:
            # Rows into the error range, so some bursts answer SLVERR
            job["row_base"] = region[0] - 64
        jobs.append(job)

    lines = [f"{channels} {region[0]} {region[1]} {len(jobs)}"]
    expected, memory, errors = [], {}, []
    seq = 0
    for index, job in enumerate(jobs):
        lines.append(" ".join(str(job[k]) for k in (
            "copy", "id", "row_base", "row_stride", "power_base", "power_stride", "rows", "nd")))
        row_base = job["row_base"] & ~31
        row_stride = job["row_stride"] & ~31
        power_base = job["power_base"] & ~31
        power_stride = job["power_stride"] & ~31
        for r in range(job["rows"]):
            regions = [((row_base + r * row_stride) & MASK32, 1 + channels * job["nd"] // 4),
                       ((power_base + r * power_stride) & MASK32, job["nd"] // 8)]
            for start, count in regions:
                for addr, length in bursts(start, count):
                    bad = False
                    for b in range(length):
                        beat_addr = (addr + BEAT * b) & MASK32
                        memory[beat_addr] = seq
                        bad |= in_region(beat_addr, region)
                        seq += 1
                    expected.append((addr, length - 1, index))
                    if bad:
                        errors.append((job["id"], addr))

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "case.txt").write_text("\n".join(lines) + "\n")
    write_rows(out / "exp_aw.txt", expected)
    write_rows(out / "exp_mem.txt", sorted(memory.items()))
    write_rows(out / "exp_err.txt", errors)


def write_rows(path, rows):
    path.write_text("".join(" ".join(str(int(v)) for v in row) + "\n" for row in rows))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=("fetch", "write"))
    parser.add_argument("--channels", type=int, choices=(4, 16), required=True)
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if args.unit == "fetch":
        fetch_case(args)
    else:
        write_case(args)


if __name__ == "__main__":
    main()
