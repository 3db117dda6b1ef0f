#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# job_ref.py : job sequencer cases and their expected results
# ----------------------------------------------------------------------------

"""Writes jobs.txt for the job sequencer test: jobs, chirp headers and the
results the frame processor datasheet gives for them (checks, chirps per
slot, used chirps, frame exponent, shifts, tile size)."""

import argparse
import os
import random

TILE_WORDS_PER_CHANNEL = 2048
MAX_TILE_BINS = 64
MAX_SLOTS = 12
WORDS_PER_CHANNEL = 512
SHIFT_MAX = 33
SHIFT_MIN = -64

# Header conditions that make a chirp missing
MISS_KINDS = ["error", "frame", "chirp", "profile", "log2n", "samples", "bin_first", "bins"]


# ============================================================================
# Datasheet rules
# ============================================================================


def slot_table_legal(job):
    """Entries 0 to T - 1 of the slot table are a permutation of 0 to T - 1."""
    slots = job["slots"]
    if not 1 <= slots <= MAX_SLOTS:
        return False
    return sorted(job["slot_tx"][:slots]) == list(range(slots))


def check_causes(job, channels):
    """Rejection causes of section 2.2, as a bit mask. MODE = 3 takes the
    plain rules besides its own cause."""
    causes = 0
    n_d = 1 << job["log2nd"]
    mode, slots, chirps = job["mode"], job["slots"], job["chirps"]
    if job["log2nd"] < 4 or job["log2nd"] > 9:
        causes |= 1 << 0
    if mode == 3:
        causes |= 1 << 1
    if mode == 1:
        if chirps == 0:
            causes |= 1 << 2
        elif 1 <= slots <= MAX_SLOTS and (chirps % slots != 0 or chirps // slots > n_d):
            causes |= 1 << 2
    elif mode == 2:
        if chirps != n_d:
            causes |= 1 << 2
    elif chirps == 0 or chirps > n_d:
        causes |= 1 << 2
    words = WORDS_PER_CHANNEL * channels
    v_fft = slots * channels if mode == 1 else channels
    if chirps * channels > words or n_d * v_fft > words:
        causes |= 1 << 3
    if job["rows"] == 0 or job["rows"] > 2048:
        causes |= 1 << 4
    if job["offset"] % 4 != 0:
        causes |= 1 << 5
    if mode in (1, 2):
        legal = slot_table_legal(job)
        if mode == 2:
            legal = legal and 1 <= job["log2b"] <= 4 and slots < (1 << job["log2b"])
        if not legal:
            causes |= 1 << 6
    return causes


def slot_chirps(job):
    """M_s of section 2.2."""
    if job["mode"] == 1:
        return job["chirps"] // job["slots"]
    return job["chirps"]


def tile_bins(chirps, channels):
    """G of section 2.5: largest multiple of 4 with G M C within the half."""
    half = TILE_WORDS_PER_CHANNEL * channels
    best = 0
    for g in range(4, MAX_TILE_BINS + 1, 4):
        if g * chirps * channels <= half:
            best = g
    return best


def chirp_used(job, chirp, header, error):
    words = header
    if error:
        return False
    if words[0] != job["frame"]:
        return False
    if words[1] & 0xFFFF != chirp:
        return False
    if (words[1] >> 16) & 0x3 != job["profile"]:
        return False
    if (words[1] >> 20) & 0xF != job["log2n"]:
        return False
    if words[2] & 0xFFF != job["samples"]:
        return False
    if words[3] & 0x7FF != job["bin_first"]:
        return False
    if (words[2] >> 16) & 0xFFF < job["offset"] + job["rows"]:
        return False
    return True


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def frame_exponent(job, headers):
    """E_f of section 3.1, saturated to the 8-bit field of the row header."""
    peaks = [(h[13] & 0x3F) + signed8(h[1] >> 24) for h, used in headers if used]
    if not peaks:
        return 0
    return max(-128, min(127, max(peaks) - 22))


# ============================================================================
# Cases
# ============================================================================


def make_job(rng, job_id, **fixed):
    job = {
        "id": job_id,
        "frame": rng.getrandbits(32),
        "profile": rng.randrange(4),
        "log2n": rng.randrange(8, 12),
        "samples": rng.randrange(1, 4096),
        "bin_first": rng.randrange(0, 2048),
        "log2nd": rng.randrange(4, 10),
        "offset": 4 * rng.randrange(0, 64),
        "rows": rng.randrange(1, 300),
        "mode": 0,
        "slots": rng.randrange(16),
        "log2b": rng.randrange(8),
        "win_bank": rng.randrange(2),
        "wait": 0,
        "irq": rng.randrange(2),
        "slot_tx": [rng.randrange(16) for _ in range(MAX_SLOTS)],
    }
    job.update(fixed)
    if "chirps" not in job:
        job["chirps"] = rng.randrange(1, (1 << job["log2nd"]) + 1)
    return job


def make_header(rng, job, chirp, kind, exponent_range, peak_range):
    """Header words of a chirp that is used, or missing by one condition."""
    e_k = rng.randrange(*exponent_range)
    peak = rng.randrange(*peak_range)
    bins = rng.randrange(job["offset"] + job["rows"], 4096)
    if rng.random() < 0.2:
        bins = job["offset"] + job["rows"]
    words = [rng.getrandbits(32) for _ in range(16)]
    words[0] = job["frame"]
    words[1] = chirp | job["profile"] << 16 | rng.randrange(4) << 18 | job["log2n"] << 20
    words[1] |= (e_k & 0xFF) << 24
    words[2] = job["samples"] | bins << 16 | rng.getrandbits(4) << 28
    words[3] = job["bin_first"] | rng.getrandbits(21) << 11
    words[13] = peak | rng.getrandbits(26) << 6
    error = 0
    if kind == "error":
        error = 1
    elif kind == "frame":
        words[0] ^= 1 << rng.randrange(32)
    elif kind == "chirp":
        words[1] ^= 1 << rng.randrange(16)
    elif kind == "profile":
        words[1] ^= 1 << rng.randrange(16, 18)
    elif kind == "log2n":
        words[1] ^= 1 << rng.randrange(20, 24)
    elif kind == "samples":
        words[2] ^= 1 << rng.randrange(12)
    elif kind == "bin_first":
        words[3] ^= 1 << rng.randrange(11)
    elif kind == "bins":
        short = rng.randrange(0, job["offset"] + job["rows"])
        words[2] = (words[2] & ~(0xFFF << 16)) | short << 16
    return words, error


def permutation(rng, slots):
    """A random legal slot table of T slots, junk in the entries past T."""
    table = list(range(slots))
    rng.shuffle(table)
    return table + [rng.randrange(16) for _ in range(MAX_SLOTS - slots)]


def with_entries(rng, entries):
    return entries + [rng.randrange(16) for _ in range(MAX_SLOTS - len(entries))]


def rejected_jobs(rng, channels, first_id):
    """One job per cause, then jobs with several causes, then the TDM and
    DDMA rules."""
    identity4 = with_entries(rng, [0, 1, 2, 3])
    variants = [
        {"log2nd": 3, "chirps": 4},
        {"log2nd": 10, "chirps": 4},
        {"log2nd": 15, "chirps": 4},
        {"mode": 1, "slots": 0},
        {"mode": 2, "log2b": 0},
        {"mode": 3},
        {"chirps": 0},
        {"log2nd": 5, "chirps": 33},
        {"log2nd": 9, "chirps": 513},
        {"log2nd": 9, "chirps": 2047},
        {"rows": 0},
        {"rows": 2049},
        {"rows": 4095},
        {"offset": 2},
        {"offset": 1023},
        {"log2nd": 2, "chirps": 0, "mode": 1, "rows": 0, "offset": 6},
        {"mode": 1, "slots": 0, "log2b": 0},
        {"mode": 2, "slots": 4, "log2b": 5},
        {"mode": 1, "slots": 13, "log2b": 1},
        {"mode": 2, "slots": 12, "log2b": 4},
        {"mode": 3, "slots": 0, "log2b": 7},
        # MODE = 3 alone
        {"mode": 3, "log2nd": 5, "chirps": 32, "rows": 10, "offset": 8},
        # T outside 1 to 12, with M = 0 and not
        {"mode": 1, "slots": 0, "chirps": 0, "log2nd": 4, "slot_tx": identity4},
        {"mode": 1, "slots": 0, "chirps": 8, "log2nd": 4, "slot_tx": identity4},
        {"mode": 1, "slots": 13, "chirps": 0, "log2nd": 4},
        {"mode": 1, "slots": 13, "chirps": 26, "log2nd": 4},
        {"mode": 1, "slots": 15, "chirps": 30, "log2nd": 5},
        {"mode": 1, "slots": 15, "chirps": 0, "log2nd": 4},
        {"mode": 2, "slots": 0, "chirps": 16, "log2nd": 4, "log2b": 2},
        {"mode": 2, "slots": 14, "chirps": 16, "log2nd": 4, "log2b": 4},
        # Repeated entries and entries of T or more
        {"mode": 1, "slots": 4, "chirps": 8, "log2nd": 4,
         "slot_tx": with_entries(rng, [0, 1, 1, 3])},
        {"mode": 1, "slots": 12, "chirps": 24, "log2nd": 4,
         "slot_tx": with_entries(rng, list(range(11)) + [0])},
        {"mode": 1, "slots": 3, "chirps": 9, "log2nd": 4,
         "slot_tx": with_entries(rng, [0, 1, 3])},
        {"mode": 1, "slots": 2, "chirps": 4, "log2nd": 4,
         "slot_tx": with_entries(rng, [15, 0])},
        {"mode": 1, "slots": 1, "chirps": 4, "log2nd": 4,
         "slot_tx": with_entries(rng, [1])},
        {"mode": 2, "slots": 3, "chirps": 32, "log2nd": 5, "log2b": 2,
         "slot_tx": with_entries(rng, [2, 0, 2])},
        {"mode": 2, "slots": 2, "chirps": 32, "log2nd": 5, "log2b": 3,
         "slot_tx": with_entries(rng, [0, 12])},
        # M against T and N_D
        {"mode": 1, "slots": 2, "chirps": 34, "log2nd": 4, "slot_tx": identity4[:2] + identity4[2:]},
        {"mode": 1, "slots": 12, "chirps": 12 * 33, "log2nd": 5,
         "slot_tx": permutation(rng, 12)},
        # WORDS with V_FFT = T x C
        {"mode": 1, "slots": 4, "chirps": 40, "log2nd": 8, "slot_tx": identity4},
        {"mode": 1, "slots": 12, "chirps": 48, "log2nd": 6, "slot_tx": permutation(rng, 12)},
        # DDMA bands and M
        {"mode": 2, "slots": 2, "chirps": 31, "log2nd": 5, "log2b": 2, "slot_tx": identity4},
        {"mode": 2, "slots": 2, "chirps": 32, "log2nd": 5, "log2b": 1, "slot_tx": identity4},
        {"mode": 2, "slots": 4, "chirps": 32, "log2nd": 5, "log2b": 2, "slot_tx": identity4},
        {"mode": 2, "slots": 2, "chirps": 32, "log2nd": 5, "log2b": 5, "slot_tx": identity4},
        {"mode": 2, "slots": 2, "chirps": 32, "log2nd": 5, "log2b": 7, "slot_tx": identity4},
        {"mode": 2, "slots": 2, "chirps": 32, "log2nd": 5, "log2b": 0, "slot_tx": identity4},
    ]
    # M not a multiple of T, for every T above 1
    for slots in range(2, MAX_SLOTS + 1):
        chirps = slots * rng.randrange(1, 17) + rng.randrange(1, slots)
        variants.append({"mode": 1, "slots": slots, "chirps": chirps, "log2nd": 4,
                         "slot_tx": permutation(rng, slots)})
    return [make_job(rng, first_id + i, **v) for i, v in enumerate(variants)]


def accepted_jobs(rng, first_id):
    """Jobs that pass: the tile-size corners, missing chirps of every kind,
    a job with every chirp missing and the exponent saturation ends."""
    jobs = []
    plans = [
        ({"chirps": 1, "log2nd": 4}, "mixed", (-20, 21), (0, 64)),
        ({"chirps": 32, "log2nd": 5}, "mixed", (-20, 21), (0, 64)),
        ({"chirps": 33, "log2nd": 6}, "mixed", (-20, 21), (0, 64)),
        ({"chirps": 512, "log2nd": 9, "rows": 70}, "mixed", (-30, 31), (0, 64)),
        ({"chirps": 16, "log2nd": 4, "rows": 2048, "offset": 0}, "used", (-5, 6), (10, 30)),
        ({"chirps": 24, "log2nd": 5}, "missing", (-20, 21), (0, 64)),
        ({"chirps": 20, "log2nd": 5}, "used", (100, 128), (40, 64)),
        ({"chirps": 20, "log2nd": 5}, "used", (-128, -120), (0, 4)),
        ({"chirps": 20, "log2nd": 5}, "used", (-120, -100), (0, 20)),
        ({"log2nd": 7}, "mixed", (-128, 128), (0, 64)),
        ({}, "mixed", (-40, 41), (0, 64)),
    ]
    # TDM for every T, at M_s = N_D and below, and DDMA at every band count
    for slots in range(1, MAX_SLOTS + 1):
        log2nd_max = min(9, (512 // slots).bit_length() - 1)
        for top in (True, False):
            log2nd = log2nd_max if top else rng.randrange(4, log2nd_max + 1)
            n_d = 1 << log2nd
            per_slot = n_d if top else rng.randrange(1, n_d + 1)
            plans.append(({"mode": 1, "slots": slots, "log2nd": log2nd,
                           "chirps": slots * per_slot, "rows": rng.randrange(1, 12),
                           "slot_tx": permutation(rng, slots)},
                          "mixed", (-20, 21), (0, 64)))
    for log2b in range(1, 5):
        slots = rng.randrange(1, min(MAX_SLOTS, (1 << log2b) - 1) + 1)
        log2nd = rng.randrange(4, 8)
        plans.append(({"mode": 2, "slots": slots, "log2b": log2b, "log2nd": log2nd,
                       "chirps": 1 << log2nd, "rows": rng.randrange(1, 12),
                       "slot_tx": permutation(rng, slots)},
                      "mixed", (-20, 21), (0, 64)))
    for i, (fixed, fill, exponents, peaks) in enumerate(plans):
        job = make_job(rng, first_id + i, **fixed)
        jobs.append((job, fill, exponents, peaks))
    return jobs


def write_job(out, job, causes, grain, headers):
    fields = [
        job["id"], job["chirps"], job["log2nd"], job["offset"], job["rows"], job["mode"],
        job["profile"], job["log2n"], job["samples"], job["bin_first"], job["slots"],
        job["log2b"], job["win_bank"], job["wait"], job["irq"], causes, grain, len(headers)
    ]
    table = sum(tx << (4 * t) for t, tx in enumerate(job["slot_tx"]))
    per_slot = slot_chirps(job) if causes == 0 else 0
    out.write("J %08x " % job["frame"] + " ".join(str(f) for f in fields))
    out.write(" %012x %d\n" % (table, per_slot))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=16)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    channels = args.channels
    os.makedirs(args.out, exist_ok=True)

    rejected = rejected_jobs(rng, channels, 0x100)
    accepted = accepted_jobs(rng, 0x200)
    with open(os.path.join(args.out, "jobs.txt"), "w") as out:
        # Rejected jobs go between accepted ones, so some wait behind a job
        # in flight
        for index, (job, fill, exponents, peaks) in enumerate(accepted):
            for reject in rejected[2 * index - 2:2 * index] if index else []:
                causes = check_causes(reject, channels)
                assert causes != 0
                write_job(out, reject, causes, 0, [])
            causes = check_causes(job, channels)
            assert causes == 0, job
            grain = tile_bins(job["chirps"], channels)
            headers = []
            for chirp in range(job["chirps"]):
                if fill == "used":
                    kind = "used"
                elif fill == "missing":
                    kind = MISS_KINDS[chirp % len(MISS_KINDS)]
                elif chirp < len(MISS_KINDS) and job["chirps"] > len(MISS_KINDS):
                    kind = MISS_KINDS[chirp]
                else:
                    kind = rng.choice(["used"] * 6 + MISS_KINDS)
                words, error = make_header(rng, job, chirp, kind, exponents, peaks)
                used = chirp_used(job, chirp, words, error)
                assert used == (kind == "used"), (kind, chirp)
                headers.append((words, used, error))
            exp = frame_exponent(job, [(w, u) for w, u, _ in headers])
            missing = sum(1 for _, u, _ in headers if not u)
            write_job(out, job, 0, grain, headers)
            for chirp, (words, used, error) in enumerate(headers):
                shift = max(SHIFT_MIN, min(SHIFT_MAX, exp - signed8(words[1] >> 24)))
                out.write("H %d %d %d %d " % (chirp, error, int(used), shift))
                out.write(" ".join("%08x" % w for w in words) + "\n")
            out.write("R %d %d %d\n" % (exp, missing, int(missing == job["chirps"])))
        for reject in rejected[2 * len(accepted) - 2:]:
            write_job(out, reject, check_causes(reject, channels), 0, [])
        out.write("E\n")


if __name__ == "__main__":
    main()
