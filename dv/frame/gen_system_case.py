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

The range reset cases instead hold WAIT jobs for frames the range processor
never reaches, reset the range processor at or next to a completion strobe
(resets.txt, trigger done) and check what the frame processor keeps.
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
from hrsmodel.frame_top import REGS              # noqa: E402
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
    "system_range_reset_done_small": dict(range_case="top_range_reset_done_small",
                                          build="small", stalls=10, latency=(2, 40),
                                          program="reset_done"),
    "system_range_reset_done_large": dict(range_case="top_range_reset_done_large",
                                          build="large", stalls=10, latency=(2, 40),
                                          program="reset_done"),
    "system_range_reset_near_small": dict(range_case="top_range_reset_near_small",
                                          build="small", stalls=10, latency=(2, 40),
                                          program="reset_near"),
    "system_range_reset_near_large": dict(range_case="top_range_reset_near_large",
                                          build="large", stalls=10, latency=(2, 40),
                                          program="reset_near"),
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


# ============================================================================
# Range cases with a range reset at a completion strobe
# ============================================================================

RESET_SAMPLES, RESET_LOG2N = 256, 8
RESET_BEAT_PERIOD = 2
RESET_LENGTH = 40
EMPTY_FRAMES = 15
STROBE_FRAME = 16
CUBE_BASE = 0x10000000
CUBE_STEP = 0x00100000


def reset_setup(case):
    S.write_profile(case, 0, RESET_SAMPLES, RESET_LOG2N)
    S.load_window(case, 0, S.hann_window(RESET_SAMPLES))
    S.enable(case)
    return S.layout(case.build["channels"], RESET_SAMPLES)


def empty_frames(case, strides, t, frames):
    """Frames whose descriptor asks for one chirp and that open none, in groups
    of four with their frame pulses in consecutive cycles. Each ends at the next
    frame pulse, so the last one waits for the caller's. Returns the cycle of
    the last pulse."""
    last = t
    for start in range(0, frames, 4):
        group = list(range(start, min(start + 4, frames)))
        for k in group:
            S.push_desc(case, CUBE_BASE + k * CUBE_STEP, *strides, 1)
        t = max(t, case.t_hi + 50)
        case.wait(t)
        for index, _ in enumerate(group):
            last = t + index
            case.pulse(last, 1, 0)
        case.wait(last + 100)
        ended = group[:-1] if start == 0 else [group[0] - 1] + group[:-1]
        S.drain_completions(case, ended)
        t = case.t_hi + 50
    return last


def one_chirp_frame(case, rng, t, frame):
    """Frame pulse and chirp of a frame whose descriptor asks for one chirp;
    returns the cycles after its back end and of its last beat."""
    plan = [dict(samples=RESET_SAMPLES, log2n=RESET_LOG2N, frame=True)]
    return S.chirp_train(case, rng, t, plan, period=RESET_BEAT_PERIOD), plan[0]["last"]


def range_reset_done(name, build):
    """Frames 0 to 15 completed, frame 16's strobe cut by a range reset falling in
    its cycle, then frames 0 and 1 again."""
    def make(seed):
        rng = np.random.default_rng(seed)
        case = Case(name, seed, build)
        strides = reset_setup(case)
        backend = S.backend_cycles(case, RESET_LOG2N)

        # frames 0 to 14 without chirps, then frames 15 and 16 of one chirp. The
        # records of 14 and 15 stay queued, because the model's estimate of
        # frame 15's completion is later than the reset.
        t = case.t_hi + 200
        last = empty_frames(case, strides, t, EMPTY_FRAMES)
        for frame in (EMPTY_FRAMES, STROBE_FRAME):
            S.push_desc(case, CUBE_BASE + frame * CUBE_STEP, *strides, 1)
        t = max(last + 200, case.t_hi + 100)
        case.wait(t - 50)
        one_chirp_frame(case, rng, t, EMPTY_FRAMES)

        # Frame 16 comes once the frame host has read LAST_FRAME. The reset
        # waits for its strobe from after the chirp's close, before the
        # model's completion, so the model takes the completion as unsure.
        _, last_beat = one_chirp_frame(case, rng, t + 2 * backend, STROBE_FRAME)
        start = last_beat + S.GUARD + 50
        slack = 3 * backend + 2000
        case.reset(start, RESET_LENGTH, on_strobe=(STROBE_FRAME, 0, slack))
        case.wait(start + slack + RESET_LENGTH + 100)

        # numbered from frame 0 again
        strides = reset_setup(case)
        for frame in (0, 1):
            S.push_desc(case, CUBE_BASE + frame * CUBE_STEP, *strides, 1)
        t = case.t_hi + 200
        case.wait(t - 50)
        for frame in (0, 1):
            t, _ = one_chirp_frame(case, rng, t, frame)
        case.wait(t)
        S.finish_case(case, [0, 1])
        return case
    return make


# (frames, pulse spacing, reset: frame of the strobe, cycles after it) of each
# range run of the near cases; the last run has no reset
NEAR_RUNS = [(4, 2, (2, 1)), (2, 1, (1, 2)), (1, 1, None)]
NEAR_SLACK = 50


def range_reset_near(name, build):
    """Frames without chirps whose strobes come one or two cycles apart, and a
    range reset falling one or two cycles after a strobe."""
    def make(seed):
        case = Case(name, seed, build)
        strides = S.layout(case.build["channels"], RESET_SAMPLES)
        t = case.t_hi + 200
        for frames, spacing, reset in NEAR_RUNS:
            for k in range(frames):
                S.push_desc(case, CUBE_BASE + k * CUBE_STEP, *strides, 1)
            S.enable(case)
            t = max(t, case.t_hi + 100)
            case.wait(t - 50)

            # The pulse after the last frame ends it and starts a frame without
            # a descriptor
            pulses = [t + spacing * k for k in range(frames + 1)]
            for cycle in pulses:
                case.pulse(cycle, 1, 0)
            if reset is None:
                case.wait(pulses[-1] + 100)
                S.finish_case(case, list(range(frames)))
                break

            # The reset waits from two cycles after the pulse that ends the
            # strobe's frame. The model ends that frame before the reset and
            # ignores a later pulse, which the block takes before the fall and
            # which ends only a frame whose record the reset cuts.
            frame, offset = reset
            start = pulses[frame + 1] + 2
            case.reset(start, RESET_LENGTH, on_strobe=(frame, offset, NEAR_SLACK))
            t = start + NEAR_SLACK + offset + RESET_LENGTH + 100
            case.wait(t)
        return case
    return make


RANGE_CASES = {
    "top_tdm_train_small": tdm_train("top_tdm_train_small", "small", [(24, (1, 2, 0))]),
    "top_tdm_train_large": tdm_train("top_tdm_train_large", "large",
                                     [(16, (3, 1, 0, 2)), (12, (2, 0, 1))]),
    "top_range_reset_done_small": range_reset_done("top_range_reset_done_small", "small"),
    "top_range_reset_done_large": range_reset_done("top_range_reset_done_large", "large"),
    "top_range_reset_near_small": range_reset_near("top_range_reset_near_small", "small"),
    "top_range_reset_near_large": range_reset_near("top_range_reset_near_large", "large"),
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


def open_case(name, seed, build, spec, image=None):
    """A frame case holding the range case's memory image, if given, with the
    basic setup and the case's memory settings."""
    case = FrameCase(name, seed, build)
    if image is not None:
        for addr, data in zip(image["addr"], image["data"]):
            case.mem.write(int(addr), data)
    G.basic_setup(case)

    # The memory settings hold for both processors' ports
    for channel in ("ar", "r", "aw", "w", "b"):
        case.mem_stalls(channel, spec["stalls"])
    case.read_latency(*spec["latency"])
    return case


def frame_program(name, seed, build, frames, image, spec):
    case = open_case(name, seed, build, spec, image)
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


# ============================================================================
# Frame part of the range reset cases
# ============================================================================

WAIT_FRAME = 20
IDLE_AFTER_STROBE = 4
READABLE = [name for name, spec in REGS.items() if spec[1] != "WO"]


def waiting_jobs(case, build):
    """A rejected job, then WAIT jobs for frames 20 and 21 on a cube never written."""
    log2nd = LOG2ND_MIN
    values, ideal = G.hann_window(1 << log2nd)
    case.load_window(0, values, ideal)
    fields = dict(cube_base=0x30000000, chirp_stride=0x800, channel_stride=0x100,
                  frame=WAIT_FRAME, profile=0, log2n=RESET_LOG2N, samples=RESET_SAMPLES,
                  bin_first=0, chirps=1 << log2nd, log2nd=log2nd - 1, offset=0, rows=8,
                  mode=0, slots=0, log2b=0, win_bank=0, wait=1, irq=1,
                  row_base=ROWS_BASE, row_stride=G.row_bytes(build, log2nd),
                  power_base=POWER_BASE, power_stride=4 << log2nd)
    case.stage(**fields)
    case.push(JOB_ID + 0x80)
    case.stage(log2nd=log2nd)
    case.push(JOB_ID)
    case.stage(frame=WAIT_FRAME + 1, row_base=ROWS_BASE + 0x01000000,
               power_base=POWER_BASE + 0x01000000)
    case.push(JOB_ID + 1)


def take_strobe(case, frame):
    case.range_done(frame)
    case.idle(IDLE_AFTER_STROBE)


def snapshot(case):
    for name in READABLE:
        case.read(name)


def range_reset(case, index):
    """The range processor's reset: STATUS in it, an access in the first cycle
    after it, and every register once it has left it."""
    case.range_wait("fall")
    case.idle(IDLE_AFTER_STROBE)
    case.read("STATUS")
    case.read("LAST_FRAME")

    # The mark is in the last cycle with the range rst_n low, the access's
    # setup phase in the next
    case.range_wait("release")
    case.mark(f"range_release{index}")
    case.range_timing.append(dict(kind="release", reset=index, mark=f"range_release{index}",
                                  length=RESET_LENGTH))
    case.read("STATUS")
    case.range_wait("active")
    case.idle(IDLE_AFTER_STROBE)
    snapshot(case)


def frame_program_reset_done(name, seed, build, image, spec):
    case = open_case(name, seed, build, spec, image)
    waiting_jobs(case, build)

    for frame in range(EMPTY_FRAMES + 1):
        case.range_done(frame)
    case.idle(IDLE_AFTER_STROBE)
    snapshot(case)

    # frame 16's strobe is cut, so LAST_FRAME keeps 15 with its valid bit clear
    case.range_timing.append(dict(kind="reset", reset=0, offset=0))
    range_reset(case, 0)

    for frame in (0, 1):
        take_strobe(case, frame)
        case.read("LAST_FRAME")
        case.read("STATUS")
    case.write("CTRL", 1)
    case.finish()
    return case


def frame_program_reset_near(name, seed, build, spec):
    case = open_case(name, seed, build, spec)
    waiting_jobs(case, build)

    for generation, (frames, spacing, reset) in enumerate(NEAR_RUNS):
        for frame in range(frames if reset is None else reset[0] + 1):
            case.range_done(frame)
        if reset is None:
            case.idle(IDLE_AFTER_STROBE)
            case.read("LAST_FRAME")
            case.read("STATUS")
            break
        frame, offset = reset
        case.range_timing.append(dict(kind="gap", gap=spacing,
                                      strobes=[[k, generation] for k in range(frame + 1)]))
        case.range_timing.append(dict(kind="reset", reset=generation, offset=offset))
        case.range_fall_after(offset)
        range_reset(case, generation)
    case.write("CTRL", 1)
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
    if spec.get("program") == "reset_done":
        case = frame_program_reset_done(args.case, args.seed, spec["build"], image, spec)
    elif spec.get("program") == "reset_near":
        case = frame_program_reset_near(args.case, args.seed, spec["build"], spec)
    elif not frames:
        raise SystemExit(f"{spec['range_case']} writes no whole frame")
    else:
        case = frame_program(args.case, args.seed, spec["build"], frames, image, spec)
    case.write_folder(os.path.join(args.out, "frame"))
    print(f"{args.case}: range case {spec['range_case']}, frames {sorted(frames)}, "
          f"{len(case.top.results)} jobs done in the model")


if __name__ == "__main__":
    main()
