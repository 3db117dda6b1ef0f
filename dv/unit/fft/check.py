#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check.py : FFT engine output against SciPy and the bit-exact model
# ----------------------------------------------------------------------------
"""Judge one FFT engine run from its testbench dump."""

import argparse
import json
import math
import pathlib
import sys

import numpy as np
import scipy.fft

MIN_SQNR_DB = 90.0
SQRT2 = math.sqrt(2.0)
TWIDDLE_FRACTION = 16
HERE = pathlib.Path(__file__).resolve().parent
MODEL_ROOT = HERE.parent.parent / "model"
PROJECT_MODEL = MODEL_ROOT / "hrsmodel" / "fft.py"


def unpack(word, lanes, width):
    mask = (1 << width) - 1
    values = []
    for _ in range(lanes):
        i = word & mask
        q = (word >> width) & mask
        word >>= 2 * width
        values.append((i - (1 << width) if i >> (width - 1) else i,
                       q - (1 << width) if q >> (width - 1) else q))
    return values


def read_dump(path, lanes, width):
    blocks = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "B":
                blocks.append({"n": int(fields[1]), "exponent": int(fields[2]),
                               "lanes": [[] for _ in range(lanes)]})
                continue
            for lane, value in enumerate(unpack(int(fields[0], 16), lanes, width)):
                blocks[-1]["lanes"][lane].append(value)
    return blocks


def sqnr_db(reference, measured):
    signal = float(np.sum(np.abs(reference) ** 2))
    noise = float(np.sum(np.abs(measured - reference) ** 2))
    if signal == 0.0:
        return None
    if noise == 0.0:
        return math.inf
    return 10 * math.log10(signal / noise)


def rounding_budget(n, peak_in, r_c):
    """Largest error of one bin against the exact DFT, in input units.

    A twiddle product after a stage adds at most half an LSB of rounding to
    each component and, from the table's own rounding (2^-17 per component),
    at most |y| sqrt(2) 2^-17 for a sample y. An error on one sample of a
    sub-transform of M points reaches each of its bins once, so a rank of
    twiddles adds M times its largest sample error to a bin. The output
    rounding by R_C adds half an output LSB per component.
    """
    size = 1 << n
    ranks = []
    length = size
    if n % 2:
        ranks.append(length // 2)
        length //= 2
    while length >= 16:
        ranks.append(length // 4)
        length //= 4
    budget = 0.0
    for points in ranks:
        sample = (size // points) * peak_in * SQRT2
        budget += points * (sample * SQRT2 * 2.0**-(TWIDDLE_FRACTION + 1) + SQRT2 / 2)
    # Later twiddles scale an earlier error by at most 1 + 2^-16
    budget *= (1 + 2.0**-TWIDDLE_FRACTION) ** len(ranks)
    return budget + SQRT2 / 2 * 2.0**r_c


def numpy_check(block, got, lanes, config):
    """Fixed-mode output scaled back by R_C against numpy.fft, within the budget."""
    r_c = config["w_in"] + config["log2_nmax"] - config["w_out"]
    n = block["n"]
    peak_in = max([abs(v) for lane in block["lanes"] for pair in lane for v in pair] + [0])
    budget = rounding_budget(n, peak_in, r_c)
    worst = 0.0
    for lane in range(lanes):
        x = np.array([complex(i, q) for i, q in block["lanes"][lane]])
        reference = np.fft.fft(x)
        measured = np.array([complex(i, q) for i, q in got["lanes"][lane]]) * 2.0**r_c
        worst = max(worst, float(np.max(np.abs(measured - reference))))
    return worst, budget


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--cases", required=True)
    parser.add_argument("--dump", required=True)
    parser.add_argument("--numpy-budget", action="store_true",
                        help="also compare fixed-mode output with numpy.fft within the "
                             "rounding budget")
    args = parser.parse_args()

    with open(args.cases) as handle:
        cases = json.load(handle)
    config = cases["config"]
    lanes = config["lanes"]
    blocks = cases["blocks"]
    dump = read_dump(args.dump, lanes, config["w_out"])
    failures = []

    if len(dump) != len(blocks):
        failures.append(f"dump has {len(dump)} blocks, expected {len(blocks)}")

    project_model = None
    if config.get("log2_nmin", 8) < 8:
        print("note: the project model covers the range engines only, not compared")
    elif PROJECT_MODEL.exists():
        sys.path.insert(0, str(MODEL_ROOT))
        import hrsmodel.fft as project_model  # pylint: disable=import-outside-toplevel
    else:
        print(f"note: {PROJECT_MODEL.relative_to(HERE.parent.parent.parent)} not present, "
              "second model not compared")

    worst = {}
    compared_blocks = 0
    numpy_blocks = 0
    for index, (block, got) in enumerate(zip(blocks, dump)):
        n = block["n"]
        if got["n"] != n:
            failures.append(f"block {index}: size 2^{got['n']}, expected 2^{n}")
            continue
        if got["exponent"] != block["exponent_out"]:
            failures.append(f"block {index}: exponent {got['exponent']}, "
                            f"expected {block['exponent_out']}")
        for lane in range(lanes):
            want = [tuple(v) for v in block["expect"][lane]]
            if got["lanes"][lane] != want:
                wrong = sum(1 for a, b in zip(got["lanes"][lane], want) if a != b)
                failures.append(f"block {index} lane {lane}: {wrong} bins differ from fft_ref")

        # Float reference
        scale_in = 2.0 ** block["exponent"]
        scale_out = 2.0 ** got["exponent"]
        values = []
        for lane in range(lanes):
            x = np.array([complex(i, q) for i, q in block["lanes"][lane]]) * scale_in
            reference = scipy.fft.ifft(x) if config["inverse"] else scipy.fft.fft(x)
            measured = np.array([complex(i, q) for i, q in got["lanes"][lane]]) * scale_out
            values.append(sqnr_db(reference, measured))
        finite = [v for v in values if v is not None]
        block_sqnr = min(finite) if finite else None
        label = f"{block['kind']} n={n}"
        text = "no signal" if block_sqnr is None else f"{block_sqnr:.1f} dB"
        print(f"block {index:3d} {label:24s} SQNR {text}")
        if block_sqnr is not None:
            key = block["kind"]
            worst[key] = min(worst.get(key, math.inf), block_sqnr)
        if block["kind"] == "zero" and any(v != (0, 0) for lane in got["lanes"] for v in lane):
            failures.append(f"block {index}: zero block gave a non-zero output")
        if (block["kind"] == "random_full" and not config["fixed"] and block_sqnr is not None
                and block_sqnr <= MIN_SQNR_DB):
            failures.append(f"block {index}: SQNR {block_sqnr:.1f} dB not above {MIN_SQNR_DB} dB")

        if args.numpy_budget and config["fixed"] and not config["inverse"]:
            error, budget = numpy_check(block, got, lanes, config)
            print(f"block {index:3d} {label:24s} numpy.fft error {error:.2f}, "
                  f"budget {budget:.2f}")
            if error > budget:
                failures.append(f"block {index}: error {error:.2f} against numpy.fft above "
                                f"the rounding budget {budget:.2f}")
            numpy_blocks += 1

        # Second model
        if project_model is not None:
            x = np.array(block["lanes"], dtype=np.int64)
            (other_re, other_im), other_exponent = project_model.fft_block(
                (x[..., 0], x[..., 1]), n, bool(config["inverse"]), bool(config["fixed"]),
                block["exponent"], w_in=config["w_in"], log2_nmax=config["log2_nmax"])
            want = np.array(block["expect"], dtype=np.int64)
            if (int(other_exponent) != block["exponent_out"] or
                    not np.array_equal(other_re, want[..., 0]) or
                    not np.array_equal(other_im, want[..., 1])):
                failures.append(f"block {index}: dv/model/hrsmodel/fft.py disagrees with "
                                f"fft_ref (exponent {int(other_exponent)} against "
                                f"{block['exponent_out']})")
            compared_blocks += 1

    if project_model is not None:
        print(f"project model compared on {compared_blocks} blocks")
    if args.numpy_budget:
        print(f"numpy.fft compared on {numpy_blocks} blocks")
        if numpy_blocks != len(blocks):
            failures.append(f"numpy.fft compared on {numpy_blocks} of {len(blocks)} blocks")
    for kind, value in sorted(worst.items()):
        print(f"worst SQNR {kind:16s} {value:.1f} dB")
    for failure in failures:
        print(f"ERROR: {failure}")
    if failures:
        print("TEST FAILED")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
