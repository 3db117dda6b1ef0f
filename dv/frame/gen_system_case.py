#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_system_case.py : range case chained into a frame case
# ----------------------------------------------------------------------------
"""Writes a system case: a range case in OUT/range and a frame case in
OUT/frame whose jobs read the range frames that the range model writes.

Each job waits (WAIT) for the completion strobe of its range frame. In the
frame program, range_done FRAME marks where that strobe has come: the system
testbench waits there for the range processor's strobe, and the frame model
takes it as the strobe. The frame case's mem_init.hex holds the range model's
image, which the frame model reads and the system testbench does not load.
"""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
MODEL = os.path.normpath(os.path.join(HERE, "..", "model"))
sys.path.insert(0, MODEL)

from hrsmodel import frame as F                  # noqa: E402
from hrsmodel import regs as R                   # noqa: E402
from hrsmodel.case import Case                   # noqa: E402
from hrsmodel.frame_case import FrameCase        # noqa: E402
from hrsmodel.frontend import LANES, REF_LANE    # noqa: E402
import gen_case as RG                            # noqa: E402
import gen_frame_case as G                       # noqa: E402
import scenario as S                             # noqa: E402

ROWS_BASE = 0x40000000
POWER_BASE = 0x60000000
JOB_ID = 0x5A00
LOG2ND_MIN = 4

# Each system case names its range case, the rows and first bin of each job,
# and the memory's stalls (percent, every channel) and read latency
CASES = {
    "system_basic_small": dict(range_case="top_basic_small", build="small", rows=32, offset=0,
                               stalls=10, latency=(2, 40)),
    "system_basic_large": dict(range_case="top_basic_large", build="large", rows=32, offset=4,
                               stalls=10, latency=(2, 40)),
    "system_tdm_small": dict(range_case="top_tdm_train_small", build="small", rows=32,
                             offset=4, stalls=10, latency=(2, 40), slots=[(1, 2, 0)]),
    "system_tdm_large": dict(range_case="top_tdm_train_large", build="large", rows=32,
                             offset=8, stalls=10, latency=(2, 40),
                             slots=[(3, 1, 0, 2), (2, 0, 1)]),
}


# ============================================================================
# Range cases of TDM frames
# ============================================================================

# (beat frequency in cycles a sample, Doppler in cycles a chirp, angle in degrees,
# amplitude in full scale), the same for every frame
TDM_TARGETS = [(0.047, 0.11, 20.0, 0.35), (0.081, -0.23, -35.0, 0.2)]


def tdm_chirp(rng, build, k, samples, slot_tx):
    """Beats of chirp k of a TDM frame: slot k mod T sends from SLOT_TX[k mod T]."""
    channels = build["channels"]
    streams = build["streams"]
    tx = slot_tx[k % len(slot_tx)]
    n = np.arange(samples)[:, None]
    data = []
    for x in range(streams):
        signal = np.zeros((samples, LANES), dtype=complex)
        for freq, doppler, degrees, amplitude in TDM_TARGETS:
            step = np.pi * np.sin(np.radians(degrees))
            channel = 4 * x + np.arange(LANES)[None, :]
            phase = 2 * np.pi * (freq * n + doppler * k) + step * (tx * channels + channel)
            signal += amplitude * 32767 * np.exp(1j * phase)
        signal += 30.0 * (rng.standard_normal(signal.shape)
                          + 1j * rng.standard_normal(signal.shape))
        signal[:, REF_LANE] = 0
        i = np.clip(np.round(signal.real), -32766, 32766).astype(np.int64)
        q = np.clip(np.round(signal.imag), -32766, 32766).astype(np.int64)
        data.append((i, q))
    return data


def tdm_train(name, build, frames):
    """Frames of TDM chirps of 256 samples, one range descriptor a frame."""
    def make(seed):
        rng = np.random.default_rng(seed)
        case = Case(name, seed, build)
        n, log2n = 256, 8
        S.write_profile(case, 0, n, log2n)
        S.load_window(case, 0, S.hann_window(n))
        cstride, hstride = S.layout(case.build["channels"], n)
        for index, (chirps, _) in enumerate(frames):
            S.push_desc(case, 0x10000000 + index * 0x04000000, cstride, hstride, chirps,
                        irq=index == len(frames) - 1)
        case.write(R.IRQ_ENABLE, R.IRQ["FRAME_DONE"])
        S.enable(case)
        t = case.t_hi + 200
        case.wait(t - 100)
        for chirps, slot_tx in frames:
            plan = [dict(samples=n, log2n=log2n, frame=k == 0,
                         data=tdm_chirp(rng, case.build, k, n, slot_tx))
                    for k in range(chirps)]
            t = S.chirp_train(case, rng, t, plan, period=4)
        case.wait(t)
        case.wait_irq(1, S.POLL_MAX, 0)
        S.finish_case(case, [S.FIRST_FRAME + index for index in range(len(frames))])
        return case
    return make


RANGE_CASES = {
    "top_tdm_train_small": tdm_train("top_tdm_train_small", "small", [(24, (1, 2, 0))]),
    "top_tdm_train_large": tdm_train("top_tdm_train_large", "large",
                                     [(16, (3, 1, 0, 2)), (12, (2, 0, 1))]),
}


# ============================================================================
# Range part
# ============================================================================

def range_case(name, seed, out):
    if name in RANGE_CASES:
        RG.CASES[name] = RANGE_CASES[name]
        RG.generate(name, seed, out)
    else:
        subprocess.run([sys.executable, os.path.join(MODEL, "gen_case.py"), "--case", name,
                        "--seed", str(seed), "--out", out], check=True,
                       stdout=subprocess.DEVNULL)
    with open(os.path.join(out, "expected", "chirps.json")) as f:
        chirps = json.load(f)
    image = np.load(os.path.join(out, "expected", "image.npz"))
    return chirps, image


def range_frames(chirps):
    """Chirps of each frame written before any range reset, by frame number."""
    frames = {}
    for chirp in chirps:
        if chirp["generation"] != 0 or chirp["drop"] is not None or chirp["abandoned"]:
            continue
        frames.setdefault(chirp["frame"], []).append(chirp)
    return frames


def header_fields(chirp):
    words = chirp["header"]
    return dict(profile=(words[1] >> 16) & 3, log2n=(words[1] >> 20) & 15,
                samples=words[2] & 0xFFF, kept=(words[2] >> 16) & 0xFFF,
                bin_first=words[3] & 0x7FF)


# ============================================================================
# Frame part
# ============================================================================

def tdm_fields(build, spec, index, count):
    """Staging fields of a TDM job on a frame of count chirps, none for a plain job."""
    if "slots" not in spec:
        return {}
    slot_tx = spec["slots"][index]
    slots = len(slot_tx)
    if count % slots:
        raise ValueError(f"range frame {index} has {count} chirps, not a multiple of T = {slots}")
    log2nd = max(LOG2ND_MIN, int(np.ceil(np.log2(count // slots))))
    row_stride, power_stride = G.coded_row_bytes(build, F.MODE_TDM, slots, 0, log2nd)
    return dict(mode=F.MODE_TDM, slots=slots, log2b=0, slot_tx=slot_tx, log2nd=log2nd,
                row_stride=row_stride, power_stride=power_stride)


def frame_program(name, seed, build, frames, image, spec):
    case = FrameCase(name, seed, build)
    for addr, data in zip(image["addr"], image["data"]):
        case.mem.write(int(addr), data)
    G.basic_setup(case)

    # The memory settings hold for both processors' ports
    for channel in ("ar", "r", "aw", "w", "b"):
        case.mem_stalls(channel, spec["stalls"])
    case.read_latency(*spec["latency"])

    for index, (frame, chirps) in enumerate(sorted(frames.items())):
        desc = chirps[0]["desc"]
        head = header_fields(chirps[0])
        count = desc["count"]
        coding = tdm_fields(build, spec, index, count)
        log2nd = coding.get("log2nd", max(LOG2ND_MIN, int(np.ceil(np.log2(count)))))
        rows = min(spec["rows"], head["kept"] - spec["offset"])
        if rows < 1:
            raise ValueError(f"range frame {frame} keeps {head['kept']} bins, too few for the job")
        values, ideal = G.hann_window(count // coding.get("slots", 1) if coding else 1 << log2nd)
        case.load_window(index & 1, values, ideal)
        fields = dict(cube_base=desc["base"], chirp_stride=desc["chirp_stride"],
                      channel_stride=desc["channel_stride"], frame=frame,
                      profile=head["profile"], log2n=head["log2n"], samples=head["samples"],
                      bin_first=head["bin_first"], chirps=count, log2nd=log2nd,
                      offset=spec["offset"], rows=rows, mode=0, slots=0, log2b=0,
                      win_bank=index & 1, wait=1, irq=1,
                      row_base=ROWS_BASE + index * 0x01000000,
                      row_stride=G.row_bytes(build, log2nd),
                      power_base=POWER_BASE + index * 0x01000000,
                      power_stride=4 << log2nd)
        fields.update(coding)
        case.stage(**fields)
        case.push(JOB_ID + index)
        case.range_done(frame)
        case.sync(4 * case.job_time())
        if coding:
            case.figure(kind="sqnr", job=index, target=None, name=f"job{index}_sqnr_db")
    case.finish()
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    spec = CASES[args.case]

    chirps, image = range_case(spec["range_case"], args.seed, os.path.join(args.out, "range"))
    frames = range_frames(chirps)
    if not frames:
        raise SystemExit(f"{spec['range_case']} writes no whole frame")
    case = frame_program(args.case, args.seed, spec["build"], frames, image, spec)
    case.write_folder(os.path.join(args.out, "frame"))
    print(f"{args.case}: range case {spec['range_case']}, frames {sorted(frames)}, "
          f"{len(case.top.results)} jobs done in the model")


if __name__ == "__main__":
    main()
