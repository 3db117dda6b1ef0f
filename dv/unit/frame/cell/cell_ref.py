#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# cell_ref.py : cell buffer stimulus and expected output beats
# ----------------------------------------------------------------------------
"""Write one cell buffer test: FFT output rows, job fields and the beats.

The expected beats follow the Harar-RSP Frame Processor Interface Datasheet,
sections 2.2 (counts of each mode), 2.7 (virtual channels), 3.4 (row
exponent and peak), 3.6 (DDMA band choice), 3.7 (power), 4.1 (rows and
header) and 4.2 (power rows), in the beat order of the Harar-RSP Frame
Processor Design, section 2.5, and the block order of its section 2.4.
"""

import argparse
import pathlib
import random

W_DOUT = 32
FULL_SCALE = (1 << (W_DOUT - 1)) - 1
POWER_MANT_W = 22
KIND_HEADER, KIND_CELLS, KIND_POWER, KIND_RESET = 0, 1, 2, 9
MODE_PLAIN, MODE_TDM, MODE_DDMA = 0, 1, 2
MAX_SLOTS = 12
PLAIN_KINDS = ("random", "full", "zero", "small", "levels")
DDMA_KINDS = ("target", "two_shared", "two_apart", "equal", "zero", "random", "full")
# Targets with one code silent and no noise, so that E + 1 bands of a cell
# are empty and two runs tie, wrapped or not
GAP_KIND = "gap"


def word_bits(value, width):
    return value & ((1 << width) - 1)


# ============================================================================
# Numerics
# ============================================================================

def power_word(total, band):
    """Section 3.7: PE in 31:26, PM in 25:4, BAND in 3:0."""
    assert 0 <= total < 1 << 72
    if total >= 1 << POWER_MANT_W:
        exponent = total.bit_length() - POWER_MANT_W
        mantissa = total >> exponent
    else:
        exponent = 0
        mantissa = total
    assert exponent < 64
    return (exponent << 26) | (mantissa << 4) | band


def magnitude(word):
    i, q = word
    return i * i + q * q


def band_choice(bin_power, cell, bands, slots):
    """Section 3.6: the start s* of the least run of E bands, ties to the
    smallest s, and BAND = (s* + E) mod B."""
    width = len(bin_power) // bands
    runs = bands - slots
    best_start, best_sum = None, None
    for start in range(bands):
        total = sum(bin_power[cell + ((start + e) % bands) * width] for e in range(runs))
        if best_sum is None or total < best_sum:
            best_start, best_sum = start, total
    return (best_start + runs) % bands, best_sum


# ============================================================================
# Rows
# ============================================================================

def draw_words(kind, count, rng):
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
    return [(draw(), draw()) for _ in range(count)]


def ddma_spectrum(kind, channels, size, bands, slots, rng):
    """X[c][m] of a DDMA row: codes of a target fill T neighbouring bands."""
    width = size // bands
    if kind in ("zero", "random", "full"):
        words = draw_words(kind, channels * size, rng)
        return [words[c * size:(c + 1) * size] for c in range(channels)]
    if kind == "equal":
        word = (rng.randint(-(1 << 20), 1 << 20), rng.randint(-(1 << 20), 1 << 20))
        return [[word] * size for _ in range(channels)]
    noise = 0 if kind == GAP_KIND else 1 << rng.randint(0, 8)
    spectrum = [[(rng.randint(-noise, noise), rng.randint(-noise, noise)) for _ in range(size)]
                for _ in range(channels)]
    targets = [rng.randrange(size)]
    silent = None
    if kind == GAP_KIND:
        targets += [rng.randrange(size) for _ in range(2)]
        silent = rng.randrange(slots)
    if kind == "two_shared":
        targets.append((targets[0] + width * rng.randint(1, bands - 1)) % size)
    elif kind == "two_apart":
        targets.append((targets[0] + rng.randint(1, width - 1)) % size if width > 1
                       else targets[0])
    for target in targets:
        amplitude = rng.randint(1 << 24, 1 << 29)
        for t in range(slots):
            if t == silent:
                continue
            m = (target + t * width) % size
            for c in range(channels):
                spectrum[c][m] = (rng.randint(amplitude // 2, amplitude) * rng.choice((-1, 1)),
                                  rng.randint(-amplitude, amplitude))
    return spectrum


def make_row(job, kind, args, rng):
    """Blocks in FFT order and the written cells, cells[d][v] = (i, q)."""
    channels, lanes = args.channels, args.lanes
    size = 1 << job["log2nd"]
    groups = channels // lanes
    mode, slots, slot_tx = job["mode"], job["slots"], job["slot_tx"]
    row = {"kind": kind}
    if mode == MODE_DDMA:
        bands = 1 << job["log2b"]
        width = size // bands
        spectrum = ddma_spectrum(kind, channels, size, bands, slots, rng)
        blocks = [(g, 0, [[spectrum[g * lanes + l][m] for l in range(lanes)]
                          for m in range(size)]) for g in range(groups)]
        bin_power = [sum(magnitude(spectrum[c][m]) for c in range(channels))
                     for m in range(size)]
        cells, bands_of = [], []
        for d in range(width):
            band, least = band_choice(bin_power, d, bands, slots)
            cell = [None] * (slots * channels)
            for t in range(slots):
                m = d + ((band + t) % bands) * width
                for c in range(channels):
                    cell[slot_tx[t] * channels + c] = spectrum[c][m]
            total = sum(bin_power[d + b * width] for b in range(bands))
            assert sum(magnitude(w) for w in cell) == total - least
            cells.append(cell)
            bands_of.append(band)
        peak_words = [w for channel in spectrum for w in channel]
    else:
        count = slots if mode == MODE_TDM else 1
        words = draw_words(kind, count * channels * size, rng)
        # spectrum[t][c][d]
        spectrum = [[words[(t * channels + c) * size:(t * channels + c + 1) * size]
                     for c in range(channels)] for t in range(count)]
        tx = slot_tx if mode == MODE_TDM else [0]
        blocks = []
        for t in range(count):
            for g in range(groups):
                blocks.append((tx[t] * groups + g, t,
                               [[spectrum[t][g * lanes + l][d] for l in range(lanes)]
                                for d in range(size)]))
        cells = []
        for d in range(size):
            cell = [None] * (count * channels)
            for t in range(count):
                for c in range(channels):
                    cell[tx[t] * channels + c] = spectrum[t][c][d]
            cells.append(cell)
        bands_of = [0] * size
        peak_words = words
    row["blocks"] = blocks
    row["cells"] = cells
    row["bands"] = bands_of
    row["peak"] = max(max(abs(i), abs(q)) for i, q in peak_words)
    return row


# ============================================================================
# Beats
# ============================================================================

def header_beat(job, row):
    exponent = row["exponent"] if row["peak"] > 0 else 0
    words = [
        job["frame"],
        job["id"] | (row["row"] << 16),
        (job["bin_first"] + job["bin_offset"] + row["row"]) % (1 << 11),
        word_bits(exponent, 8) | (job["log2nd"] << 8) | (job["mode"] << 12)
        | (job["slots"] << 16) | (job["log2b"] << 20),
        row["peak"],
        job["missing"] & 0xFFFF,
        row["read_error"] | (job["all_missing"] << 1),
        0,
    ]
    return sum(w << (32 * k) for k, w in enumerate(words))


def row_beats(job, row):
    """Header, cells four words a beat, power eight words a beat."""
    beats = [(KIND_HEADER, 0, 0, header_beat(job, row))]
    flat = [w for cell in row["cells"] for w in cell]
    assert len(flat) % 4 == 0
    cell_beats = len(flat) // 4
    for k in range(cell_beats):
        data = 0
        for j, (i, q) in enumerate(flat[4 * k:4 * k + 4]):
            data |= (word_bits(i, 32) | (word_bits(q, 32) << 32)) << (64 * j)
        beats.append((KIND_CELLS, int(k == cell_beats - 1), 0, data))
    powers = [power_word(sum(magnitude(w) for w in cell), band)
              for cell, band in zip(row["cells"], row["bands"])]
    power_beats = (len(powers) + 7) // 8
    for j in range(power_beats):
        data = sum(p << (32 * m) for m, p in enumerate(powers[8 * j:8 * j + 8]))
        last = j == power_beats - 1
        beats.append((KIND_POWER, int(last), int(last and row["job_last"]), data))
    return beats


def pack_bin(lanes_words, width=W_DOUT):
    word = 0
    for i, q in reversed(lanes_words):
        word = (word << (2 * width)) | (word_bits(q, width) << width) | word_bits(i, width)
    return word


# ============================================================================
# Jobs
# ============================================================================

def words_limit(args):
    return 512 * args.channels


def plain_sizes(args, rng):
    sizes = list(range(4, 10))
    rng.shuffle(sizes)
    sizes += [rng.randint(4, 9) for _ in range(args.extra_jobs)]
    return [{"mode": MODE_PLAIN, "log2nd": s} for s in sizes]


def mode_jobs(args, rng):
    """TDM at T = 3 and 12 at the largest legal N_D, DDMA at T = 4, B = 8,
    at T = 1, B = 2 and N_D = 512, whose 256 cells are the most a row can
    have, and at T = 12, B = 16, W = 1, and mixes, in random order with
    plain jobs."""
    limit = words_limit(args)

    def largest(words_per_bin):
        log2nd = 9
        while (words_per_bin << log2nd) > limit:
            log2nd -= 1
        return log2nd

    jobs = [
        {"mode": MODE_TDM, "slots": 3, "log2nd": largest(3 * args.channels)},
        {"mode": MODE_TDM, "slots": 12, "log2nd": largest(12 * args.channels)},
        {"mode": MODE_TDM, "slots": rng.randint(1, 12), "log2nd": 4},
        {"mode": MODE_DDMA, "slots": 4, "log2b": 3, "log2nd": 9},
        {"mode": MODE_DDMA, "slots": 1, "log2b": 1, "log2nd": 9},
        {"mode": MODE_DDMA, "slots": 12, "log2b": 4, "log2nd": rng.randint(5, 7)},
        {"mode": MODE_DDMA, "slots": 12, "log2b": 4, "log2nd": 4},
        {"mode": MODE_DDMA, "slots": 1, "log2b": 1, "log2nd": rng.randint(4, 6)},
        {"mode": MODE_DDMA, "slots": rng.randint(1, 7), "log2b": 3, "log2nd": 4},
        {"mode": MODE_PLAIN, "log2nd": rng.randint(4, 9)},
        {"mode": MODE_PLAIN, "log2nd": 4},
    ]
    for _ in range(args.extra_jobs):
        mode = rng.choice((MODE_TDM, MODE_DDMA))
        if mode == MODE_TDM:
            slots = rng.randint(1, 12)
            jobs.append({"mode": mode, "slots": slots,
                         "log2nd": rng.randint(4, largest(slots * args.channels))})
        else:
            log2b = rng.randint(1, 4)
            jobs.append({"mode": mode, "log2b": log2b, "slots": rng.randint(1, (1 << log2b) - 1),
                         "log2nd": rng.randint(max(4, log2b), 7)})
    rng.shuffle(jobs)
    return jobs


def rate_jobs(args):
    """The throughput jobs of section 8, each for several rows, in the order
    of their row time, so that no row waits for a longer row before it."""
    return [
        {"mode": MODE_DDMA, "slots": 4, "log2b": 3, "log2nd": 5},
        {"mode": MODE_DDMA, "slots": 7, "log2b": 3, "log2nd": 5},
        {"mode": MODE_PLAIN, "log2nd": 5},
        {"mode": MODE_TDM, "slots": 4, "log2nd": 4},
        {"mode": MODE_DDMA, "slots": 1, "log2b": 4, "log2nd": 9},
    ]


def make_jobs(args, rng):
    if args.modes == "plain":
        shapes = plain_sizes(args, rng)
    elif args.modes == "rate":
        shapes = rate_jobs(args)
    else:
        shapes = mode_jobs(args, rng)
    jobs = []
    for index, shape in enumerate(shapes):
        log2nd, mode = shape["log2nd"], shape["mode"]
        all_missing = int(args.modes == "plain" and index == 2)
        table = list(range(MAX_SLOTS))
        slots = shape.get("slots", rng.getrandbits(4))
        if mode != MODE_PLAIN:
            head = list(range(slots))
            rng.shuffle(head)
            table = head + [rng.getrandbits(4) for _ in range(MAX_SLOTS - slots)]
        else:
            table = [rng.getrandbits(4) for _ in range(MAX_SLOTS)]
        if args.modes == "rate":
            rows_count = 6
        elif mode == MODE_PLAIN:
            rows_count = {9: 2, 8: 2, 7: 3}.get(log2nd, rng.randint(3, 5))
        else:
            rows_count = rng.randint(2, 4) if log2nd >= 7 else rng.randint(3, 6)
        job = {
            "copy": index % 2,
            "id": rng.getrandbits(16),
            "frame": rng.getrandbits(32),
            "bin_first": rng.getrandbits(11),
            "bin_offset": 4 * rng.getrandbits(9),
            "log2nd": log2nd,
            "mode": mode,
            "slots": slots,
            "log2b": shape.get("log2b", rng.getrandbits(3)),
            "slot_tx": table,
            "missing": rng.getrandbits(16),
            "all_missing": all_missing,
            "reset_blocks": -1,
            "rows": [],
        }
        if mode == MODE_DDMA:
            kinds = list(DDMA_KINDS)
            rng.shuffle(kinds)
            kinds.insert(rng.randrange(min(rows_count, len(kinds))), GAP_KIND)
        else:
            kinds = list(PLAIN_KINDS)
            rng.shuffle(kinds)
        if mode == MODE_PLAIN and "full" not in kinds[:rows_count] and rows_count >= 2:
            kinds[0] = "full"
        first_row = rng.randrange(0, 4)
        for r in range(rows_count):
            kind = "zero" if all_missing else kinds[r % len(kinds)]
            row = make_row(job, kind, args, rng)
            row.update({
                "row": first_row + r,
                "read_error": rng.getrandbits(1),
                "job_last": int(r == rows_count - 1),
                "exponent": rng.randint(-60, 40),
            })
            job["rows"].append(row)
        jobs.append(job)
    if args.resets:
        # Reset during a DDMA job and during a TDM job, after some of their
        # blocks, so that rows are in flight, read or in the band choice
        for mode in (MODE_DDMA, MODE_TDM):
            candidates = [j for j in jobs[1:] if j["mode"] == mode]
            if candidates:
                job = rng.choice(candidates)
                blocks = sum(len(row["blocks"]) for row in job["rows"])
                job["reset_blocks"] = rng.randint(len(job["rows"][0]["blocks"]), blocks - 1)
    return jobs


# ============================================================================
# Files
# ============================================================================

def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--channels", type=int, default=16)
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--extra-jobs", type=int, default=2)
    parser.add_argument("--max-gap", type=int, default=6,
                        help="largest idle advance count between blocks")
    parser.add_argument("--modes", choices=("plain", "all", "rate"), default="plain")
    parser.add_argument("--resets", action="store_true",
                        help="reset the unit inside a DDMA and a TDM job")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    jobs = make_jobs(args, rng)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    beats_total = 0
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect:
        stim.write(f"J {len(jobs)}\n")
        for job in jobs:
            table = sum(tx << (4 * t) for t, tx in enumerate(job["slot_tx"]))
            # A reset job is sent only up to its reset, so its rows after the
            # reset carry fewer blocks or none
            left = job["reset_blocks"] if job["reset_blocks"] >= 0 else None
            sent_rows = []
            for row in job["rows"]:
                count = len(row["blocks"]) if left is None else min(left, len(row["blocks"]))
                sent_rows.append(count)
                if left is not None:
                    left -= count
            stim.write(f"J {job['copy']} {job['id']} {job['frame']} {job['bin_first']} "
                       f"{job['bin_offset']} {job['log2nd']} {job['mode']} {job['slots']} "
                       f"{job['log2b']} {job['missing']} {job['all_missing']} "
                       f"{sum(1 for c in sent_rows if c)} {table:x} "
                       f"{int(job['reset_blocks'] >= 0)}\n")
            for row, count in zip(job["rows"], sent_rows):
                if count == 0:
                    continue
                stim.write(f"R {row['row']} {row['read_error']} {row['job_last']} "
                           f"{row['exponent']} {count}\n")
                for index, (vgroup, slot, bins) in enumerate(row["blocks"][:count]):
                    gap = rng.choice([0, 0, 0, 1, rng.randint(0, args.max_gap)])
                    stim.write(f"B {gap} {vgroup} {slot} {int(index == 0)} "
                               f"{int(index == len(row['blocks']) - 1)}\n")
                    for lanes_words in bins:
                        stim.write(f"{pack_bin(lanes_words):x}\n")
                if count == len(row["blocks"]):
                    for kind, region_last, job_last, data in row_beats(job, row):
                        expect.write(f"{kind} {job['copy']} {row['row']} {region_last} "
                                     f"{job_last} {data:064x}\n")
                        beats_total += 1
            if job["reset_blocks"] >= 0:
                expect.write(f"{KIND_RESET} 0 0 0 0 0\n")
    rows_total = sum(len(job["rows"]) for job in jobs)
    print(f"wrote {len(jobs)} jobs, {rows_total} rows, {beats_total} beats to {out}")


if __name__ == "__main__":
    main()
