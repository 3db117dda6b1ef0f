#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# rob_study.py : model study of the robustness figures of top_robustness
# ----------------------------------------------------------------------------
#
# Runs the bit-exact model of top_robustness for several seeds and prints
# the figures the checker would print for a run that matches the model
# (Harar-RSP Interference Mitigation, section on measurement):
#
#   python3 dv/model/rob_study.py --seeds 1 2 3 4 5
#
# With --why it also repairs scene A of one seed outside the top-level model,
# with the mitigation model's own detect() and repair() (window test and
# anchor means), under changed conditions, to show where the loss comes
# from. Those lines use a float64 Hann FFT in place of the back end and are
# marked as such. No file is written.

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import mitigation as M                              # noqa: E402
from hrsmodel.top import TopModel                                # noqa: E402
from check_case import snr_over_floor                            # noqa: E402
import gen_case                                                  # noqa: E402

N, CHANNELS, CHIRPS_A, CHIRPS_B, SNRS_A = 2048, 16, 4, 2, (13.0, 20.0, 27.0)


def model_run(seed):
    case = gen_case.top_robustness(seed)
    case.finish()
    case.retime()
    while any(cmd["op"] == "DRAIN" for cmd in case.apb):
        first = TopModel(case, strict=False).run(with_data=False)
        marker = next(i for i, cmd in enumerate(case.apb) if cmd["op"] == "DRAIN")
        case.expand_drains({marker: first["drains"][marker]}, only=marker)
    return case, TopModel(case).run()


def model_figures(seed):
    case, result = model_run(seed)
    spec = case.info["robustness"]
    slot = {(r["frame"], r["chirp"]): r for r in result["chirps"] if "bins" in r}

    def snrs(scene, frame, signal):
        data = np.stack([(slot[(frame, k)]["bins"][0] + 1j * slot[(frame, k)]["bins"][1])
                         * 2.0 ** slot[(frame, k)]["e_out"] for k in scene["chirps"]])
        return np.array([snr_over_floor(data[:, c], scene["targets"][c], signal(scene, c),
                                        spec["exclude_bins"]) for c in range(data.shape[1])])

    every = lambda scene, c: scene["targets"][c]              # noqa: E731
    weak = lambda scene, c: [scene["weak"][c]]                # noqa: E731
    clean_a = snrs(spec["scene_a"], spec["frames"]["clean"], every)
    clean_b = snrs(spec["scene_b"], spec["frames"]["clean"], weak)
    out = dict(clean_min=clean_a.min(), clean_max=clean_a.max())
    for mode in ("taper", "interpolate", "off"):
        loss_a = clean_a - snrs(spec["scene_a"], spec["frames"][mode], every)
        loss_b = clean_b - snrs(spec["scene_b"], spec["frames"][mode], weak)
        out[mode] = (loss_a.max(), np.median(loss_a), loss_b.max())
    return out


def why(seed):
    """Scene A of one seed repaired outside the model under changed conditions."""
    rng = np.random.default_rng(seed)
    sc = gen_case._rob_scenes(rng, N, CHANNELS, CHIRPS_A, CHIRPS_B, SNRS_A)
    window = 0.5 * (1 - np.cos(2 * np.pi * np.arange(N) / N))
    diff = (np.abs(np.diff(sc["clean_a"][0].real, axis=1))
            + np.abs(np.diff(sc["clean_a"][0].imag, axis=1)))
    level = int(round(diff[:CHANNELS].mean()))

    def ints(data):
        return (np.clip(np.round(data.real), -32766, 32766).astype(np.int64),
                np.clip(np.round(data.imag), -32766, 32766).astype(np.int64))

    def spectra(chirps):
        return np.array([np.fft.fft((lambda a: a[0] + 1j * a[1])(ints(d))[:CHANNELS] * window,
                                    axis=1) for d in chirps])

    def snr(spec):
        return np.array([snr_over_floor(spec[:, c], [k % N for k, _ in sc["targets_a"][c]],
                                        [k % N for k, _ in sc["targets_a"][c]], 8)
                         for c in range(CHANNELS)])

    def oracle(k, c, i, q, anchor):
        out = []
        for b in sc["bursts_a"]:
            if b["chirp"] != k or b["channel"] != c:
                continue
            s, e = b["start"], b["start"] + b["length"] - 1
            if b["straddle"]:
                out.append((s, e, "edge", None, None))
            else:
                out.append((s, e, "hang", M.anchor_mean(i, q, s - anchor, anchor),
                            M.anchor_mean(i, q, e + 1, anchor)))
        return sorted(out)

    def repaired(dirty, interpolate, variant, anchor):
        # taper frame then interpolation frame, scene A then B, as in the case
        states = [M.ChannelState(level) for _ in range(CHANNELS)]
        rows = {}
        for mode in (False, True):
            out = []
            for k, data in enumerate(dirty + sc["dirty_b"]):
                i, q = ints(data)
                chirp = []
                for c in range(CHANNELS):
                    bursts, _ = M.detect(i[c], q[c], np.zeros(N, bool), N, 64, states[c],
                                         anchor)
                    if variant == "oracle" and k < CHIRPS_A:
                        bursts = oracle(k, c, i[c], q[c], anchor)
                    ri, rq = M.repair(i[c], q[c], bursts, mode, anchor)
                    chirp.append(np.fft.fft((ri + 1j * rq) * window))
                out.append(chirp)
            rows[mode] = np.array(out[:CHIRPS_A])
        return rows[interpolate]

    clean = snr(spectra(sc["clean_a"]))
    quiet = [d.copy() for d in sc["dirty_a"]]
    for b in sc["bursts_a"]:
        if b["amplitude"] < 400 and not b["straddle"]:
            seg = slice(b["start"], b["start"] + b["length"])
            quiet[b["chirp"]][b["channel"], seg] = sc["clean_a"][b["chirp"]][b["channel"], seg]
    print(f"seed {seed}, scene A repaired outside the model (float64 Hann FFT): worst and "
          f"median SNR loss over 48 targets")
    for label, dirty, variant, anchor in (
            ("as the model repairs (anchors of 8)", sc["dirty_a"], None, 8),
            ("bursts below 400 LSB left out", quiet, None, 8),
            ("anchors of 1 sample (ANCHOR 3)", sc["dirty_a"], None, 1),
            ("exact burst extents (oracle detector)", sc["dirty_a"], "oracle", 8)):
        cells = []
        for interpolate in (False, True):
            loss = clean - snr(repaired(dirty, interpolate, variant, anchor))
            cells.append(f"{loss.max():5.2f} / {np.median(loss):4.2f} dB")
        print(f"  {label:<46s} taper {cells[0]}   interpolate {cells[1]}")


def main():
    parser = argparse.ArgumentParser(description="Model study of top_robustness.")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--why", action="store_true",
                        help="also repair scene A of the first seed under changed conditions")
    args = parser.parse_args()
    print("seed  clean SNR dB    worst / median SNR loss dB, scene A          "
          "weak beside strong, worst dB")
    print("                      taper          interpolate    off            "
          "taper  interp  off")
    for seed in args.seeds:
        f = model_figures(seed)
        cells = "  ".join(f"{f[m][0]:5.2f} / {f[m][1]:4.2f}" for m in ("taper", "interpolate"))
        off = f"{f['off'][0]:5.2f} / {f['off'][1]:4.2f}"
        print(f"{seed:4d}  {f['clean_min']:5.2f}-{f['clean_max']:5.2f}  {cells}  {off:>13s}  "
              f"{f['taper'][2]:5.2f}  {f['interpolate'][2]:5.2f}  {f['off'][2]:5.2f}")
    if args.why:
        why(args.seeds[0])


if __name__ == "__main__":
    main()
