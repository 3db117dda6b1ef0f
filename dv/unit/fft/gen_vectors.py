#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_vectors.py : FFT engine stimulus and bit-exact expectations
# ----------------------------------------------------------------------------
"""Write one FFT engine test: stimulus, expected output and case list."""

import argparse
import json
import math
import pathlib
import random

import fft_ref

KINDS = ("impulse", "tone_on_bin", "tone_between", "random_full", "rotation_dc",
         "rotation_45", "rotation_tone", "small_random", "zero")

# Chirp exponent -L, L = 20 - bitlen(pk) with pk below 2^17 (Numeric Format,
# section 2.3), and the normalizer shift r = bitlen(pk) - 20 of section 5.4
E_CHIRP_MIN = -fft_ref.W_MANT
E_CHIRP_MAX = 17 - fft_ref.W_MANT
R_MIN = 1 - fft_ref.W_MANT


def exponent_range(args):
    """Input exponents that the engine can see in the chain (FFT datasheet, section 7)."""
    if args.log2_nmin < 8:
        # Doppler engine: any 8-bit exponent whose output does not wrap
        r_c = args.w_in + args.log2_nmax - args.w_out
        return -128, 127 - r_c
    if args.fixed or not args.inverse:
        return E_CHIRP_MIN, E_CHIRP_MAX
    r_max = args.w_in + args.log2_nmax - fft_ref.W_MANT
    return E_CHIRP_MIN + R_MIN, E_CHIRP_MAX + r_max


def parse_sequence(text):
    """Sizes such as 11,8x12,10 (x repeats), split by ',' or ':'."""
    sizes = []
    for item in text.replace(":", ",").split(","):
        size, _, count = item.partition("x")
        sizes += [int(size)] * (int(count) if count else 1)
    return sizes


def pack(lanes_values, width):
    """Pack (i, q) per lane as {lane P-1 .. lane 0}, each {q, i}."""
    mask = (1 << width) - 1
    word = 0
    for lane, (i, q) in reversed(list(enumerate(lanes_values))):
        word = (word << (2 * width)) | ((q & mask) << width) | (i & mask)
    return word


def block_data(kind, n, lanes, full_scale, limit, rng):
    """Input lanes for one block, each component clamped to +-limit."""
    size = 1 << n
    out = []
    for lane in range(lanes):
        if kind == "impulse":
            x = [(0, 0)] * size
            where = 0 if lane == 0 else rng.randrange(size)
            x[where] = (full_scale, -full_scale // 2)
        elif kind in ("tone_on_bin", "tone_between", "rotation_tone"):
            k = rng.randrange(size) + (0.5 if kind == "tone_between" else 0.0)
            amp = 0.9 * full_scale
            phase0 = rng.random() * 2 * math.pi
            scale = (1 + 1j) if kind == "rotation_tone" else 1
            x = []
            for t in range(size):
                v = amp * scale * complex(math.cos(2 * math.pi * k * t / size + phase0),
                                          math.sin(2 * math.pi * k * t / size + phase0))
                x.append((round(v.real), round(v.imag)))
        elif kind == "random_full":
            x = [(rng.randint(-full_scale, full_scale), rng.randint(-full_scale, full_scale))
                 for _ in range(size)]
        elif kind == "rotation_dc":
            # Normalized (1+j) block at 0.9 of full scale, turned by a quarter
            # turn per lane
            a = round(0.9 * full_scale)
            v = [(a, a), (-a, a), (-a, -a), (a, -a)][(lane + rng.randrange(4)) % 4]
            x = [v] * size
        elif kind == "rotation_45":
            # The same block turned by 45 degrees: one component at 0.9*sqrt(2)
            a = round(0.9 * full_scale * math.sqrt(2))
            x = [(a, 0) if lane % 2 == 0 else (0, -a)] * size
        elif kind == "small_random":
            x = [(rng.randint(-5, 5), rng.randint(-5, 5)) for _ in range(size)]
        elif kind == "zero":
            x = [(0, 0)] * size
        else:
            raise ValueError(kind)
        out.append([(max(-limit, min(limit, i)), max(-limit, min(limit, q))) for i, q in x])
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--lanes", type=int, default=2)
    parser.add_argument("--log2-nmax", type=int, default=11)
    parser.add_argument("--log2-nmin", type=int, default=8)
    parser.add_argument("--full-scale-bits", type=int, default=0,
                        help="input components within +-2^bits (default: the input width)")
    parser.add_argument("--w-in", type=int, default=22)
    parser.add_argument("--w-out", type=int, default=22)
    parser.add_argument("--inverse", type=int, default=0)
    parser.add_argument("--fixed", type=int, default=0)
    parser.add_argument("--sizes", default="",
                        help="log2 sizes in order, split by ',' or ':' (default all)")
    parser.add_argument("--kinds", default=":".join(KINDS), help="kinds, split by ',' or ':'")
    parser.add_argument("--repeat", type=int, default=1, help="blocks of each kind per size")
    parser.add_argument("--sequence", default="",
                        help="one block per size in this order, such as 11,8x12,10, kinds drawn "
                             "at random (replaces --sizes and --repeat)")
    parser.add_argument("--gaps", choices=("random", "minimal"), default="random",
                        help="random idle advances above the minimum, or exactly the minimum "
                             "N1 - N2 before a smaller block and none otherwise")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    engine = fft_ref.Engine(args.log2_nmax, bool(args.inverse), bool(args.fixed), args.w_in,
                            args.w_out)
    # Engines A and B take a normalized block (peak 2^20); engine C takes any
    # 29-bit window output.
    full_scale = (1 << (args.w_in - 1)) - 1 if args.fixed else 1 << fft_ref.W_MANT
    if args.full_scale_bits:
        full_scale = 1 << args.full_scale_bits
    limit = (1 << (args.w_in - 1)) - 1
    sizes = ([int(s) for s in args.sizes.replace(":", ",").split(",")] if args.sizes else
             list(range(args.log2_nmin, args.log2_nmax + 1)))
    kinds = args.kinds.replace(":", ",").split(",")

    if args.sequence:
        plan = [(n, rng.choice(kinds), index)
                for index, n in enumerate(parse_sequence(args.sequence))]
    else:
        plan = []
        for n in sizes:
            order = [k for k in kinds for _ in range(args.repeat)]
            rng.shuffle(order)
            plan += [(n, kind, index) for index, kind in enumerate(order)]
    exp_min, exp_max = exponent_range(args)

    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    blocks = []
    previous_n = None
    for n, kind, index in plan:
        # A smaller block waits out the difference of the reorder latencies
        least = 0 if previous_n is None else max(0, (1 << previous_n) - (1 << n))
        previous_n = n
        # The first four blocks of a size, or of a sequence, run at the least
        # gap, the rest take random gaps above it, some longer than a block
        if args.gaps == "minimal" or index < 4:
            gap = least
        else:
            gap = least + rng.choice([0, 0, 1, 2, 3, rng.randrange(64),
                                      rng.randrange((1 << n) + 64)])
        blocks.append({
            "kind": kind,
            "n": n,
            "gap": gap,
            "exponent": rng.choice([exp_min, exp_max, rng.randint(exp_min, exp_max)]),
            # Sideband fields the engine passes through, as one random word
            "payload": rng.getrandbits(64),
            "lanes": block_data(kind, n, args.lanes, full_scale, limit, rng),
        })

    with open(out_dir / "stim.txt", "w") as stim, open(out_dir / "expect.txt", "w") as expect:
        stim.write(f"C {len(blocks)}\n")
        for block in blocks:
            n = block["n"]
            out_lanes, exponent_out = engine.run(block["lanes"], n, block["exponent"])
            block["exponent_out"] = exponent_out
            block["expect"] = out_lanes
            stim.write(f"B {n} {block['gap']} {block['exponent']} {block['payload']:016x}\n")
            expect.write(f"B {n} {exponent_out} {block['payload']:016x}\n")
            for t in range(1 << n):
                stim.write(f"{pack([lane[t] for lane in block['lanes']], args.w_in):x}\n")
                expect.write(f"{pack([lane[t] for lane in out_lanes], args.w_out):x}\n")

    config = {k: getattr(args, k) for k in ("lanes", "log2_nmax", "log2_nmin", "w_in", "w_out",
                                            "inverse", "fixed", "seed")}
    with open(out_dir / "cases.json", "w") as handle:
        json.dump({"config": config, "blocks": blocks}, handle)
    print(f"wrote {len(blocks)} blocks to {out_dir}")


if __name__ == "__main__":
    main()
