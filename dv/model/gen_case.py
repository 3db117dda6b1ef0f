#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_case.py : writes one top-level test case folder
# ----------------------------------------------------------------------------

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import regs as R                                   # noqa: E402
from hrsmodel.case import Case                                   # noqa: E402
from hrsmodel.floatmodel import float_chain                      # noqa: E402
from hrsmodel.phase import coef_from_poly                        # noqa: E402
from hrsmodel.pool import pipeline_cycles                        # noqa: E402
from hrsmodel.top import TopModel                                # noqa: E402
from scenario import (BEAT_PERIOD, FIRST_FRAME, GUARD, OPEN_TO_FIRST_BEAT,  # noqa: E402
                      POLL_MAX, add_chirp, backend_cycles, chirp_train, drain_completions,
                      finish_case,
                      enable, hann_window, layout, load_window, push_desc, random_cond,
                      read_counters, rect_window, tone_samples, write_cond, write_profile,
                      write_seed)
import ctrl_cases                                                # noqa: E402
import expected as X                                             # noqa: E402
import fit_cases                                                 # noqa: E402
import seq_cases                                                 # noqa: E402
import slot_cases                                                # noqa: E402

# ============================================================================
# Cases
# ============================================================================

def top_basic_small(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_basic_small", seed, "small")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(4, n)
    push_desc(case, 0x80000000, cstride, hstride, 4, irq=True)
    case.write(R.IRQ_ENABLE, R.IRQ["FRAME_DONE"])
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    plan = [dict(samples=n, log2n=log2n, frame=(k == 0)) for k in range(4)]
    end = chirp_train(case, rng, t0, plan, period=4)
    case.wait(end)
    case.wait_irq(1, POLL_MAX, 0)
    finish_case(case, [FIRST_FRAME])
    return case


def top_basic_large(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_basic_large", seed, "large")
    n, log2n = 1024, 10
    curvature = int(round(12.8 * 2 ** 16))
    write_profile(case, 0, n, log2n, curvature=curvature)
    poly = [0.0] + list(rng.uniform(-1, 1, 3) * (1.0 / (2 * math.pi)) / 1.5)
    write_seed(case, 0, coef_from_poly(poly, log2n))
    random_cond(case, rng, 16)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, 0x10000000, cstride, hstride, 3)
    push_desc(case, 0x20000000, cstride, hstride, 3)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    plan = [dict(samples=n, log2n=log2n, frame=(k % 3 == 0)) for k in range(6)]
    end = chirp_train(case, rng, t0, plan, period=8)
    case.wait(end)
    finish_case(case, [FIRST_FRAME, FIRST_FRAME + 1])
    return case


def top_sizes(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_sizes", seed, "large")
    write_profile(case, 0, 200, 8, first=8, count=200, curvature=int(3.1 * 2 ** 16))
    write_profile(case, 1, 1800, 11, first=100, count=1600, curvature=-int(20.5 * 2 ** 16),
                  window_bank=1)
    write_seed(case, 1, coef_from_poly([0, 0.02, -0.08, 0.05], 11))
    random_cond(case, rng, 16)
    load_window(case, 0, hann_window(512))
    load_window(case, 1, hann_window(2048))
    cstride, hstride = layout(16, 2048)
    push_desc(case, 0x30000000, cstride, hstride, 4)
    push_desc(case, 0x38000000, cstride, hstride, 3)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    plan = [dict(samples=200, log2n=8, profile=0, frame=True),
            dict(samples=1800, log2n=11, profile=1),
            dict(samples=200, log2n=8, profile=0)]
    t = chirp_train(case, rng, t0, plan, period=4)

    # new size for profile 0, in its shadow only until the next frame pulse
    case.wait(t - 1500)
    write_profile(case, 0, 480, 9, first=0, count=512, curvature=int(3.1 * 2 ** 16))
    case.read(R.PROFILE_BASE, label="PROF_SIZE0 shadow")
    t = chirp_train(case, rng, t, [dict(samples=1800, log2n=11, profile=1)], period=4)
    plan = [dict(samples=480, log2n=9, profile=0, frame=True),
            dict(samples=1800, log2n=11, profile=1),
            dict(samples=480, log2n=9, profile=0)]
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish_case(case, [FIRST_FRAME, FIRST_FRAME + 1])
    return case


def top_small_sizes(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_small_sizes", seed, "small")
    write_profile(case, 2, 230, 8, curvature=int(2.0 * 2 ** 16))
    write_profile(case, 3, 1000, 10, first=64, count=512, curvature=int(7.5 * 2 ** 16),
                  window_bank=1)
    write_seed(case, 3, coef_from_poly([0, 0.01, 0.05, -0.04], 10))
    random_cond(case, rng, 4)
    load_window(case, 0, hann_window(256))
    load_window(case, 1, hann_window(1024))
    cstride, hstride = layout(4, 1024)
    push_desc(case, 0x00400000, cstride, hstride, 5)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    plan = [dict(samples=230, log2n=8, profile=2, frame=True),
            dict(samples=1000, log2n=10, profile=3),
            dict(samples=1000, log2n=10, profile=3),
            dict(samples=230, log2n=8, profile=2),
            dict(samples=1000, log2n=10, profile=3)]
    end = chirp_train(case, rng, t0, plan, period=3)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    return case


def top_flags(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_flags", seed, "large")
    n, log2n, samples = 256, 8, 200
    write_profile(case, 0, samples, log2n)
    for c in (1, 5, 9):
        write_cond(case, c, 1 << 16, 0, 0, 1 << 16, 1 << 16, 0, dc_shift=8)
    case.write(R.TIMING0, (16 << 16) | 200, label="TIMING0 late 200 skew 16")
    case.write(R.TIMING1, 5000, label="TIMING1 timeout 5000")
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, 0x50000000, cstride, hstride, 7)
    case.write(R.IRQ_ENABLE, 0x7F)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    per = 4
    step = backend_cycles(case, log2n)

    def chirp(frame=False, **kw):
        nonlocal t
        case.pulse(t, int(frame), 1, 0)
        last = add_chirp(case, rng, t, samples, period=kw.pop("period", per), **kw)
        t = max(last + GUARD + 300, t + step)
        return last

    chirp(frame=True)                                     # 0 clean

    # stray run on stream 2 between chirps
    case.beats(2, t - 250 + 4 * np.arange(5), *tone_samples(rng, 5, 5), np.zeros(5, bool))

    chirp(beats=[samples, samples - 10, samples, samples],
          tlast_at=[samples - 1, None, samples - 1, samples - 1])   # 1 short
    chirp(extra=2, period=12)                             # 2 uniformly long
    chirp(skew=[0, 0, 0, 40])                             # 3 skew
    chirp(tlast_at=[samples - 2] + [samples - 1] * 3)     # 4 tlast
    chirp(start_delay=400)                                # 5 late
    case.wait(t - 200)
    case.drain_marker()

    # 6 clipped samples on channel 5 and the reference lane, which is
    # otherwise silent
    data = [tone_samples(rng, samples, 5) for _ in range(4)]
    data[1][0][[10, 50, 51], 1] = 32767
    data[0][0][:, 4] = 0
    data[0][1][:, 4] = 0
    data[0][1][77, 4] = -32768
    chirp(data=data, reference=True)
    chirp()                                               # 7 over COUNT

    # frame without a descriptor
    empty_frame = t
    chirp(frame=True)
    chirp()

    # timeout: every stream stops early, no pulse before CLOSE_TIMEOUT
    case.wait(empty_frame + 100)
    case.write(R.DESC_BASE, 0x58000000)
    case.write(R.DESC_PUSH, 1)
    t += 100
    case.pulse(t, 1, 1, 0)
    add_chirp(case, rng, t, samples, beats=[100] * 4, tlast_at=[None] * 4)
    t += 6000
    case.wait(t)
    finish_case(case, [FIRST_FRAME, FIRST_FRAME + 2])
    return case


def top_regs(seed, extension=True):
    rng = np.random.default_rng(seed)
    case = Case("top_regs", seed, "large")
    regmap = R.register_map("large")

    # reset values
    for reg in regmap:
        case.read(reg.offset, label=f"{reg.name} reset",
                  table=reg.offset in (R.WIN_DATA, R.BASIS_DATA))
    for addr in R.unmapped_offsets("large"):
        case.read_refused(addr, label="unmapped read")
        case.write(addr, 0xFFFFFFFF, refused=True, label="unmapped write")

    # read-only and reserved registers refuse writes
    for reg in regmap:
        if reg.access in ("RO", "RZ"):
            case.write(reg.offset, 0xA5A5A5A5, refused=True, label=f"{reg.name} write")
            case.read(reg.offset, label=f"{reg.name} unchanged")

    # write and read back, then restore
    skip = {R.CTRL, R.IRQ_STATUS, R.ERR_STATUS, R.WIN_ADDR, R.WIN_DATA, R.BASIS_ADDR,
            R.BASIS_DATA}
    for reg in regmap:
        if reg.access not in ("RW", "SH") or reg.offset in skip:
            continue
        value = int(rng.integers(0, 1 << 32)) & reg.mask
        if reg.name.startswith("PROF_SIZE"):
            value = (int(rng.integers(1, 257)) | (8 << 12) | (int(rng.integers(1, 8)) << 16)
                     | (int(rng.integers(0, 2)) << 20) | (int(rng.integers(0, 2)) << 21))
        if reg.name.startswith("PROF_BINS"):
            value = int(rng.integers(0, 1 << 10)) | (4 * int(rng.integers(1, 1 << 10)) << 16)
        if reg.name.endswith("_HI"):
            value = int(rng.integers(-(1 << 15), 1 << 15)) & 0xFFFFFFFF
        case.write(reg.offset, value, label=f"{reg.name} pattern")
        case.read(reg.offset, label=f"{reg.name} readback")
        case.write(reg.offset, reg.reset, label=f"{reg.name} restore")

    # refused profile sizes
    for bad in (0x00037100, 0x0003C800, 0x00038000, 0x00038101, 0x00008100):
        case.write(R.PROFILE_BASE + 0x40, bad, refused=True, label="bad PROF_SIZE")
    case.read(R.PROFILE_BASE + 0x40, label="PROF_SIZE1 unchanged")

    # refused bin spans, against LOG2N 10 of the shadow PROF_SIZE1
    bins1 = R.PROFILE_BASE + 0x44
    for bad, label in ((0x00000000, "BIN_COUNT 0"), (0x00030000, "BIN_COUNT 3 reads 0"),
                       (0x00100400, "BIN_FIRST 1024"), (0x000407FF, "BIN_FIRST 2047")):
        case.write(bins1, bad, refused=True, label=f"bad PROF_BINS1 {label}")
    case.read(bins1, label="PROF_BINS1 unchanged")
    case.write(bins1, 0x000403FF, label="PROF_BINS1 BIN_FIRST 1023")
    case.write(R.PROFILE_BASE + 0x40, 0x00039100, refused=True,
               label="PROF_SIZE1 LOG2N 9 below BIN_FIRST")
    case.write(R.PROFILE_BASE + 0x40, 0x0003B400, label="PROF_SIZE1 LOG2N 11")
    case.read(R.PROFILE_BASE + 0x40, label="PROF_SIZE1 readback")
    case.write(bins1, 0x04000000, label="PROF_BINS1 restore")
    case.write(R.PROFILE_BASE + 0x40, 0x0003A400, label="PROF_SIZE1 restore")

    # empty queues
    case.write(R.CPL_POP, 1, refused=True, label="CPL_POP on empty")
    case.write(R.ERR_POP, 1, refused=True, label="ERR_POP on empty")
    case.write(R.DESC_PUSH, 0, refused=True, label="DESC_PUSH count 0")

    # profile 1: short chirps
    n, log2n, samples = 256, 8, 64
    write_profile(case, 1, samples, log2n)
    load_window(case, 0, rect_window(n))
    case.write(R.WIN_ADDR, 5, label="WIN_ADDR index 5")
    for k in range(3):
        case.read(R.WIN_DATA, label=f"WIN_DATA {5 + k}", table=True)
    case.read(R.WIN_ADDR, label="WIN_ADDR after reads")
    cstride, hstride = layout(16, n)
    for k in range(4):
        push_desc(case, 0x60000000 + 0x100000 * k, cstride, hstride, 2, irq=True)
    push_desc(case, 0x6F000000, cstride, hstride, 2, refused=True)
    case.read(R.STATUS, mask=0x00070300, label="STATUS queue full")
    case.write(R.IRQ_ENABLE, R.IRQ["FRAME_DONE"])

    # frame and chirp pulse while disabled are ignored, then a chirp before
    # the first frame pulse
    t = case.t_hi + 200
    case.wait(t - 100)
    case.pulse(t, 1, 1, 0)
    t += 300
    case.wait(t - 100)
    case.read(R.FRAME_NUMBER, label="FRAME_NUMBER after pulses while disabled")
    case.read(R.STATUS, mask=0x00070300, label="STATUS descriptors kept")
    enable(case)
    case.pulse(t, 0, 1, 0)
    add_chirp(case, rng, t, 1024, period=1)
    t += 1024 + 400

    # frame 0, shadow write between its two chirps
    frames_start = t
    case.pulse(t, 1, 1, 1)
    add_chirp(case, rng, t, samples, period=2)
    t += backend_cycles(case, log2n)
    case.wait(t - 400)
    case.write(R.PROFILE_BASE + 0x44, (16 & 0x7FF) | (32 << 16), label="PROF_BINS1 shadow")
    case.read(R.PROFILE_BASE + 0x44, label="PROF_BINS1 shadow readback")
    case.pulse(t, 0, 1, 1)
    add_chirp(case, rng, t, samples, period=2)
    case.wait(t + 300)
    case.write(R.DESC_BASE, 0x64000000)
    case.write(R.DESC_PUSH, 0x10002, label="fifth descriptor")
    t += backend_cycles(case, log2n)
    case.wait_irq(1, POLL_MAX, 0)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS frame done")
    case.write(R.IRQ_STATUS, R.IRQ["FRAME_DONE"], label="IRQ_STATUS W1C")
    case.wait_irq(0, 100, 0)

    # A chirp of small N still passes the FFT delay lines of N_MAX, so its
    # frame completes long after its read.
    t = max(t, case.t_hi) + 8000 + pipeline_cycles(1 << log2n, 1 << case.build["log2_nmax"])

    # frames 1 to 4, window bank in use during frame 1, shadow write in the
    # cycle of the frame 2 pulse
    for frame in range(4):
        case.wait(t - 100)
        if frame == 1:
            case.wait(t - 1)
            case.write(bins1, (32 & 0x7FF) | (64 << 16), label="PROF_BINS1 at the frame pulse")
            case.apb[-1]["exact"] = t
        case.pulse(t, 1, 1, 1)
        add_chirp(case, rng, t, samples, period=2)
        if frame == 0:
            case.wait(t + 20)
            case.write(R.WIN_ADDR, 0, label="WIN_ADDR during use")
            case.write(R.WIN_DATA, 0x12345, refused=True, label="WIN_DATA bank in use")
            case.read_refused(R.WIN_DATA, label="WIN_DATA read, bank in use")
            case.read(R.WIN_ADDR, label="WIN_ADDR index held")
        if frame == 1:
            case.wait(t + 40)
            case.read(bins1, label="PROF_BINS1 shadow after the frame pulse")
        t += backend_cycles(case, log2n)
        case.pulse(t, 0, 1, 1)
        add_chirp(case, rng, t, samples, period=2)
        t += backend_cycles(case, log2n)

    # frame 5 finds no descriptor, 18 chirps overflow the log
    t += 20000
    case.wait(t - 200)
    case.read(R.STATUS, mask=0x00770F00, label="STATUS idle")
    case.read(R.CPL_FRAME, label="completions held")
    case.write(R.IRQ_ENABLE, R.IRQ["DESC_EMPTY"])
    case.pulse(t, 1, 0, 0)
    case.wait(t + 100)
    case.wait_irq(1, 1000, 0)
    for k in range(18):
        t += 200
        case.pulse(t, 0, 1, 1)
        add_chirp(case, rng, t, samples, period=1)
    t += 400
    case.wait(t)
    case.read(R.ERR_STATUS, label="ERR_STATUS overflow")
    read_counters(case)
    drain_completions(case, [FIRST_FRAME + k for k in range(4)])
    case.write(R.CPL_POP, 1, refused=True, label="CPL_POP after the last")
    case.drain_marker(final=True)
    case.write(R.ERR_STATUS, 0x100, label="ERR_STATUS overflow W1C")
    case.read(R.ERR_STATUS, label="ERR_STATUS cleared")
    case.write(R.IRQ_STATUS, 0x7F, label="IRQ_STATUS clear all")
    case.wait_irq(0, 100, 0)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS cleared")
    case.write(R.CNT_CLEAR, 1, label="CNT_CLEAR")
    read_counters(case)

    # partial strobes need the WEP extension of the case format, so they go last
    if extension:
        case.write(R.CTRL, 0, label="CTRL cleared")
        case.write_strobe(R.TIMING0, 0x12345678, 0x1, label="partial strobe")
        case.read(R.TIMING0, label="TIMING0 after partial strobe")
    case.end()
    case.info["frames_start"] = frames_start
    return case


def top_mem_errors(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_mem_errors", seed, "large")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, hann_window(n))
    hstride = 0x900
    cstride = 0x9100
    bases = [0x40000F00, 0x48000FC0, 0x50000E40]
    push_desc(case, bases[0], cstride, hstride, 3)
    push_desc(case, bases[1], cstride, hstride, 4)
    push_desc(case, bases[2], cstride, hstride, 2)
    chirp1 = bases[0] + cstride
    case.mem["errs"].append((chirp1, chirp1 + 64 + 16 * hstride - 1, 2))
    channel2 = bases[2] + 64 + 2 * hstride
    case.mem["errs"].append((channel2, channel2 + 256 * 8 - 1, 3))
    case.mem["stall"] = (10, 10, 10)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    t = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                   for k in range(3)], period=3)
    t = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                   for k in range(2)], period=3)
    case.wait(t - 200)
    case.write(R.CTRL, 0, label="CTRL.ENABLE cleared mid-frame")
    case.pulse(t, 0, 1, 0)
    add_chirp(case, rng, t, n, period=3)
    t += 1500
    case.pulse(t, 0, 1, 0)
    t += 1500
    case.wait(t - 200)
    enable(case)

    # the frame ended by CTRL.ENABLE has no descriptor for a later chirp
    case.pulse(t, 0, 1, 0)
    add_chirp(case, rng, t, n, period=3)
    t += 1500
    end = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                     for k in range(2)], period=3)
    case.wait(end)
    drain_completions(case, [FIRST_FRAME + k for k in range(3)])
    read_counters(case)
    case.read(R.ERR_STATUS, label="ERR_STATUS")
    case.read(R.ERR_HEAD, label="ERR_HEAD first BRESP")
    case.end()
    return case


def top_long_stall(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_long_stall", seed, "large")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, 0x70000000, cstride, hstride, 16)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    period = 2800
    hold_start = t + 2 * period + 300
    hold_len = 20000
    case.mem["holds"].append((hold_start, hold_len))
    case.drop_windows.append((hold_start, hold_start + hold_len + 4 * period))
    plan = [dict(samples=n, log2n=log2n, frame=(k == 0), next=period) for k in range(16)]
    end = chirp_train(case, rng, t, plan, period=2)
    case.wait(end + 2000)
    drain_completions(case, [FIRST_FRAME])
    read_counters(case)
    case.read(R.ERR_STATUS, label="ERR_STATUS")
    case.read(R.ERR_HEAD, label="ERR_HEAD")
    case.read(R.ERR_DETAIL, label="ERR_DETAIL")
    case.end()
    case.info["hold"] = (hold_start, hold_len)
    return case


def top_reset(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_reset", seed, "large")
    n, log2n = 256, 8

    def configure(base, count):
        write_profile(case, 0, n, log2n, curvature=int(4.2 * 2 ** 16))
        write_seed(case, 0, coef_from_poly([0, 0.02, -0.03, 0.04], log2n))
        random_cond(case, rng, 16)
        load_window(case, 0, hann_window(n))
        cstride, hstride = layout(16, n)
        push_desc(case, base, cstride, hstride, count)
        enable(case)

    # traffic cut by a reset during the beats of chirp 1
    configure(0x11000000, 3)
    t = case.t_hi + 200
    case.wait(t - 100)
    t1 = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=True)], period=2)
    case.pulse(t1, 0, 1, 0)
    add_chirp(case, rng, t1, 100, period=2, tlast_at=[None] * 4)
    reset1 = t1 + OPEN_TO_FIRST_BEAT + 2 * 100 + 20
    case.reset(reset1, 10)
    case.wait(reset1 + 2)
    case.first_after_reset("R", R.ID, expected=0x48525350, label="ID first cycle after reset")

    # second phase, reset during the output writes of its chirp 1
    configure(0x12000000, 2)
    t = case.t_hi + 200
    case.wait(t - 100)
    t2 = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                    for k in range(2)], period=2)
    reset2 = t2 - backend_cycles(case, log2n) + 2 * n + 24 + GUARD + 8 * n + 1500
    case.reset(reset2, 20)
    case.wait(reset2 + 2)
    case.first_after_reset("W", R.IRQ_ENABLE, data=0x7F, label="IRQ_ENABLE first cycle")
    case.read(R.IRQ_ENABLE, label="IRQ_ENABLE after first write")

    # clean frame
    configure(0x13000000, 3)
    t = case.t_hi + 200
    case.wait(t - 100)
    end = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                     for k in range(3)], period=2)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    case.allow_partial_before = reset2 + 20
    return case


def top_throughput(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_throughput", seed, "large")
    n, log2n = 1024, 10
    write_profile(case, 0, n, log2n, curvature=int(round(12.8 * 2 ** 16)))
    write_seed(case, 0, coef_from_poly([0, 0.03, -0.1, 0.08], log2n))
    random_cond(case, rng, 16)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, 0x20000000, cstride, hstride, 32, irq=True)
    case.mem["stall"] = (20, 20, 10)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    ramp = n * BEAT_PERIOD
    chirp_period = ramp + 2e-6 * 320e6
    for k in range(32):
        t = t0 + int(math.floor(k * chirp_period))
        case.pulse(t, int(k == 0), 1, 0)
        add_chirp(case, rng, t, n, period=BEAT_PERIOD, skew=[0, 1, 3, 2])
    end = t0 + int(32 * chirp_period)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    case.info["figures"] = ["throughput"]
    return case


def top_sqnr(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_sqnr", seed, "large")
    write_profile(case, 0, 1024, 10, curvature=int(round(12.8 * 2 ** 16)))
    write_profile(case, 1, 2048, 11, curvature=-int(round(30.2 * 2 ** 16)), window_bank=1)
    write_seed(case, 0, coef_from_poly([0, 0.04, -0.12, 0.1], 10))
    write_seed(case, 1, coef_from_poly([0, -0.03, 0.1, -0.09, 0.02], 11))
    random_cond(case, rng, 16, dc=False)
    load_window(case, 0, hann_window(1024))
    load_window(case, 1, hann_window(2048))
    cstride, hstride = layout(16, 2048)
    push_desc(case, 0x30000000, cstride, hstride, 4)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    plan = []
    for k, (profile, log2n) in enumerate([(0, 10), (1, 11), (0, 10), (1, 11)]):
        samples = 1 << log2n
        data = [(rng.integers(-26000, 26001, (samples, 5)),
                 rng.integers(-26000, 26001, (samples, 5))) for _ in range(4)]
        plan.append(dict(samples=samples, log2n=log2n, profile=profile, frame=(k == 0),
                         data=data))
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    case.info["figures"] = ["sqnr"]
    return case


def _linearization(name, seed, bandwidth, mirror=False):
    rng = np.random.default_rng(seed)
    case = Case(name, seed, "large")
    n, log2n = 1024, 10
    ramp_s = n / 25e6
    slope = bandwidth / ramp_s
    d_turns = 25e6 ** 2 / (2 * slope)

    # Mixer conventions: f = -kT with D positive, or f = +kT with D negative.
    # Either way the beat carries e(n) - e(n - delay) for the programmed e.
    sign = 1 if mirror else -1
    beat = sign * (0.9 * 0.5 - 0.37 / n)
    curvature = int(round(-sign * d_turns * 2 ** 16))
    delay = 2 * d_turns * abs(beat)

    # injected error, orders 3 to 7, scaled to 2 rad peak
    poly = [0.0, 0.0, 0.0] + list(rng.uniform(-1, 1, 5))
    x = np.arange(n) / n
    peak = np.abs(np.polyval(poly[::-1], x)).max()
    poly = [p * (2.0 / (2 * math.pi)) / peak for p in poly]
    coef = coef_from_poly(poly, log2n)

    write_profile(case, 0, n, log2n, curvature=curvature)
    write_seed(case, 0, coef)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, 0x30000000, cstride, hstride, 2)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    sample = np.arange(n)
    error = np.polyval(poly[::-1], sample / n) - np.polyval(poly[::-1], (sample - delay) / n)
    plan = []
    for k in range(2):
        data = []
        for x_stream in range(4):
            phase0 = rng.uniform(0, 2 * np.pi, 5)
            sig = 0.5 * 32767 * np.exp(1j * (2 * np.pi * (beat * sample[:, None]
                                                          + error[:, None]) + phase0))
            data.append((np.round(sig.real).astype(np.int64),
                         np.round(sig.imag).astype(np.int64)))
        plan.append(dict(samples=n, log2n=log2n, frame=(k == 0), data=data))
    end = chirp_train(case, rng, t, plan, period=8)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    case.info["figures"] = ["linearization"]
    case.info["linearization"] = dict(beat=beat, delay=delay, poly=poly, d_turns=d_turns,
                                      bandwidth=bandwidth, curvature=curvature)
    return case


def top_linearization(seed):
    return _linearization("top_linearization", seed, 1e9)


def top_linearization_wide(seed):
    case = _linearization("top_linearization_wide", seed, 100e6)
    case.info["linearization"]["uncorrected_must_miss"] = True
    return case


def top_deskew_sign(seed):
    return _linearization("top_deskew_sign", seed, 1e9, mirror=True)


# ----------------------------------------------------------------------------
# Linearization with zero padding (S < N)
# ----------------------------------------------------------------------------

def _padded_error_poly(rng, samples, n, peak_rad=2.0):
    """Phase error of orders 3 to 7 in turns, e(n) = sum poly[k] (n / N)^k,
    scaled to peak_rad over the sampled part 0 .. S-1 of the chirp."""
    poly = [0.0, 0.0, 0.0] + list(rng.uniform(-1, 1, 5))
    x = np.arange(samples) / n
    peak = np.abs(np.polyval(poly[::-1], x)).max()
    return [p * (peak_rad / (2 * math.pi)) / peak for p in poly]


def _delay_line_beat(poly, count, n, delay, beat, amplitude=0.5 * 32767):
    """Beat of a delay line of the given delay (samples) under the error poly:
    exp(j 2 pi (beat m + e(m) - e(m - delay))), the reference lane's input.
    Returns the complex samples and REF_PHASE_STEP (2^-32 turns a sample)."""
    m = np.arange(count)
    error = np.polyval(poly[::-1], m / n) - np.polyval(poly[::-1], (m - delay) / n)
    lane = amplitude * np.exp(2j * np.pi * (beat * m + error))
    return lane, int(round(beat * 2 ** 32)) & 0xFFFFFFFF


def _padded_ideal_hook(case, model, result, out):
    """Ideal tone through the same chain, zero from sample S on like the chirp."""
    lin = case.info["linearization"]
    folder = os.path.join(out, "expected")
    cond = X.float_condition_all(model, case, result)
    for rec in result["chirps"]:
        if "image" not in rec:
            continue
        buf = X.float_buffer(case, rec, cond)
        sample = np.arange(1 << rec["log2n"])
        ideal = 0.5 * 32767 * np.exp(1j * (2 * np.pi * lin["beat"] * sample[None, :]
                                           + np.angle(buf[:, :1])))
        ideal[:, rec["samples"]:] = 0
        bins = float_chain(ideal, [0] * 9, rec["log2n"], rec["curvature"], rec["window"],
                           rec["bin_first"], rec["kept"])
        np.save(os.path.join(folder, f"ideal_{rec['index']}.npy"), bins)


def _linearization_padded(name, seed, samples=896, bandwidth=100e6, coefficients="seed",
                          ref_delay=40.0):
    """Point target near maximum range, S < N, window zero from sample S on.

    The chirp sweeps bandwidth in N / fs, as in top_linearization_wide, and
    the first S samples are kept, so the slope, the deskew curvature and the
    target's delay are those of that case. S is chosen so that the delay at
    fs/2, D = fs^2 / (2k) samples, fits in the N - S padded samples.

    coefficients selects where E comes from: "seed" writes the seed
    coefficients of the injected error; "fit" is reserved for the on-chip fit
    from the reference lane, which top_lin_fitted in fit_cases.py covers.
    Lane 4 of stream 0 carries the delay-line beat, and no basis bank is
    loaded, so its chirps are not fitted. PROF_REF_STEP holds the nominal
    step of a delay line of ref_delay samples.
    """
    if coefficients not in ("seed", "fit"):
        raise ValueError(f"coefficients must be 'seed' or 'fit', not {coefficients!r}")
    if coefficients == "fit":
        raise NotImplementedError("the fitted variant is top_lin_fitted in fit_cases.py")
    rng = np.random.default_rng(seed)
    case = Case(name, seed, "large")
    n, log2n = 1024, 10
    ramp_s = n / 25e6
    slope = bandwidth / ramp_s
    d_turns = 25e6 ** 2 / (2 * slope)
    if d_turns > n - samples:
        raise ValueError(f"the delay at fs/2 ({d_turns:.1f} samples) does not fit in "
                         f"{n - samples} padded samples")
    beat = -(0.9 * 0.5 - 0.37 / n)
    curvature = int(round(d_turns * 2 ** 16))
    delay = 2 * d_turns * abs(beat)
    poly = _padded_error_poly(rng, samples, n)
    coef = coef_from_poly(poly, log2n)
    k = np.arange(n)
    hann = np.round((1 << 17) * 0.5 * (1 - np.cos(2 * np.pi * k / samples)))
    window = np.where(k < samples, hann, 0).astype(np.int64)
    ref_beat = -ref_delay / (2 * d_turns)
    reference, ref_step = _delay_line_beat(poly, samples, n, ref_delay, ref_beat)

    write_profile(case, 0, samples, log2n, curvature=curvature)
    case.write(R.PROFILE_BASE + 0x08, ref_step, label="PROF_REF_STEP0")
    write_seed(case, 0, coef)
    load_window(case, 0, window)
    cstride, hstride = layout(16, n)
    push_desc(case, 0x30000000, cstride, hstride, 2)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    sample = np.arange(samples)
    error = np.polyval(poly[::-1], sample / n) - np.polyval(poly[::-1], (sample - delay) / n)
    plan = []
    for chirp in range(2):
        data = []
        for x_stream in range(4):
            phase0 = rng.uniform(0, 2 * np.pi, 5)
            sig = 0.5 * 32767 * np.exp(1j * (2 * np.pi * (beat * sample[:, None]
                                                          + error[:, None]) + phase0))
            if x_stream == 0:
                sig[:, 4] = reference
            data.append((np.round(sig.real).astype(np.int64),
                         np.round(sig.imag).astype(np.int64)))
        plan.append(dict(samples=samples, log2n=log2n, frame=(chirp == 0), data=data,
                         reference=True))
    end = chirp_train(case, rng, t, plan, period=8)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    case.info["figures"] = ["linearization"]
    case.info["linearization"] = dict(beat=beat, delay=delay, poly=poly, d_turns=d_turns,
                                      bandwidth=bandwidth, curvature=curvature,
                                      samples=samples, log2n=log2n, coef=coef,
                                      window=window.tolist(), coefficients=coefficients,
                                      ref_delay=ref_delay, uncorrected_must_miss=True)
    case.after_expected = [_padded_ideal_hook]
    return case


def top_linearization_padded(seed):
    return _linearization_padded("top_linearization_padded", seed)


def _interferer(rng, length, amplitude):
    """A fast frequency sweep, as another radar crossing the band."""
    k = np.arange(length)
    start = rng.uniform(0.3, 0.45) * rng.choice([-1, 1])
    rate = rng.uniform(-0.1, 0.1) / length
    phase = 2 * np.pi * (start * k + 0.5 * rate * k * k) + rng.uniform(0, 2 * np.pi)
    return amplitude * np.exp(1j * phase)


def top_interference(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_interference", seed, "large")
    n, log2n, chirps = 1024, 10, 4
    channels = case.build["channels"]
    hit_channels = (0, 3, 5, 10, 12, 15)
    straddle_channel, straddle_chirp = 3, 1

    # clean data: one point target per channel and thermal noise
    sample = np.arange(n)
    clean = []
    for k in range(chirps):
        data = np.zeros((channels + 1, n), dtype=complex)
        for c in range(channels + 1):
            beat = rng.uniform(0.05, 0.45) * rng.choice([-1, 1])
            data[c] = 1500 * np.exp(1j * (2 * np.pi * beat * sample + rng.uniform(0, 6.3)))
        data += 60 * (rng.standard_normal(data.shape) + 1j * rng.standard_normal(data.shape))
        clean.append(data)

    # bursts: at most 5 % of each chirp on each hit channel, one straddling
    dirty = [d.copy() for d in clean]
    budget = int(0.05 * n)
    for k in range(chirps):
        for c in hit_channels:
            used = 0
            if c == straddle_channel and k == straddle_chirp:
                dirty[k][c, n - 20:] += _interferer(rng, 20, 25000)
                used = 20
            if c == straddle_channel and k == straddle_chirp + 1:
                dirty[k][c, :15] += _interferer(rng, 15, 25000)
                used = 15
            while used + 8 <= budget:
                length = int(rng.integers(8, min(30, budget - used) + 1))
                start = int(rng.integers(64, n - 64 - length))
                dirty[k][c, start:start + length] += _interferer(rng, length, 25000)
                used += length

    def beats(data):
        i = np.clip(np.round(data.real), -32766, 32766).astype(np.int64)
        q = np.clip(np.round(data.imag), -32766, 32766).astype(np.int64)
        out = []
        for x in range(4):
            lanes = list(range(4 * x, 4 * x + 4)) + [channels]
            out.append((i[lanes].T.copy(), q[lanes].T.copy()))
        return out

    # level seed from the mean absolute difference of the clean data
    diff = np.abs(np.diff(clean[0].real, axis=1)) + np.abs(np.diff(clean[0].imag, axis=1))
    level_seed = int(round(diff[:channels].mean()))
    threshold = 4 << 4
    for profile, mode in ((0, 0), (1, 1)):
        write_profile(case, profile, n, log2n)
        base = R.PROFILE_BASE + 0x40 * profile
        case.write(base + 0x10, 1 | (mode << 1) | (threshold << 8), label=f"PROF_MIT{profile}")
        case.write(base + 0x14, level_seed, label=f"PROF_MIT_SEED{profile}")
    write_profile(case, 2, n, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    for frame in range(3):
        push_desc(case, 0x40000000 + 0x1000000 * frame, cstride, hstride, chirps)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # frame 0 clean without mitigation, frames 1 and 2 with bursts
    plan = []
    for profile, sets in ((2, clean), (0, dirty), (1, dirty)):
        for k in range(chirps):
            plan.append(dict(samples=n, log2n=log2n, profile=profile, frame=(k == 0),
                             data=beats(sets[k])))
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish_case(case, [FIRST_FRAME + k for k in range(3)])
    case.info["figures"] = ["interference"]
    case.info["interference"] = dict(clean_frame=0, modes={"taper": 1, "interpolate": 2},
                                     chirps=chirps, hit_channels=list(hit_channels),
                                     exclude_bins=8)
    return case


# ----------------------------------------------------------------------------
# Robustness under interference (Harar-RSP Interference Mitigation, section
# on measurement)
# ----------------------------------------------------------------------------

ROB_SIGMA = 60.0                      # thermal noise, LSB rms per part
ROB_FULL_SCALE = 32000.0              # largest burst amplitude
ROB_LOW = 2.0 * ROB_SIGMA * math.sqrt(2)   # smallest: twice the noise rms
ROB_SHARE = 0.05                      # burst samples per chirp and channel
ROB_LENGTHS = (8, 128)
ROB_EDGE = 64                         # bursts keep this far from chirp edges
ROB_STRADDLE = (6, 1, 64, 64)         # channel, chirp, samples before, after


def _rob_amplitude(n, snr_db):
    """Tone amplitude whose Hann-windowed range bin lies snr_db over the floor."""
    return ROB_SIGMA * math.sqrt(3.0 * 10 ** (snr_db / 10) / n)


def _rob_bins(rng, n, count, taken, guard=24):
    """count distinct bins (signed, -N/2 < k < N/2) at least guard from taken ones."""
    out = []
    while len(out) < count:
        k = int(rng.integers(-n // 2 + guard, n // 2 - guard))
        if all(abs(k - t) > guard for t in taken + out):
            out.append(k)
    return out


def _rob_scene(rng, n, chirps, channels, targets):
    """Clean chirps: targets is per channel a list of (bin, amplitude)."""
    sample = np.arange(n)
    out = []
    for _ in range(chirps):
        data = np.zeros((channels + 1, n), dtype=complex)
        for c in range(channels):
            for k, amplitude in targets[c]:
                data[c] += amplitude * np.exp(1j * (2 * np.pi * k * sample / n
                                                    + rng.uniform(0, 2 * np.pi)))
        data += ROB_SIGMA * (rng.standard_normal(data.shape)
                             + 1j * rng.standard_normal(data.shape))
        out.append(data)
    return out


def _rob_bursts(rng, clean, straddle=None):
    """Bursty copy of the clean chirps and the list of bursts.

    Each channel of each chirp gets bursts of 8 to 128 samples (log-uniform,
    cut to what is left) until ROB_SHARE of its samples are used, with
    amplitudes log-uniform from ROB_LOW to ROB_FULL_SCALE. straddle =
    (channel, chirp, before, after) puts one burst over the end of that chirp
    and the start of the next, counted in both budgets.
    """
    dirty = [d.copy() for d in clean]
    channels = clean[0].shape[0] - 1
    n = clean[0].shape[1]
    budget = int(ROB_SHARE * n)
    bursts = []
    for k in range(len(clean)):
        for c in range(channels):
            used = []
            if straddle is not None and c == straddle[0] and k in (straddle[1], straddle[1] + 1):
                length = straddle[2] + straddle[3]
                burst = _interferer(rng, length, 0.6 * ROB_FULL_SCALE)
                if k == straddle[1]:
                    dirty[k][c, n - straddle[2]:] += burst[:straddle[2]]
                    used.append((n - straddle[2], straddle[2]))
                else:
                    dirty[k][c, :straddle[3]] += burst[straddle[2]:]
                    used.append((0, straddle[3]))
                bursts.append(dict(chirp=k, channel=c, start=used[-1][0], length=used[-1][1],
                                   amplitude=0.6 * ROB_FULL_SCALE, straddle=True))
            while True:
                left = budget - sum(length for _, length in used)
                if left < ROB_LENGTHS[0]:
                    break
                length = int(round(math.exp(rng.uniform(math.log(ROB_LENGTHS[0]),
                                                        math.log(ROB_LENGTHS[1])))))
                length = min(length, left)
                amplitude = math.exp(rng.uniform(math.log(ROB_LOW), math.log(ROB_FULL_SCALE)))
                for _ in range(100):
                    start = int(rng.integers(ROB_EDGE, n - ROB_EDGE - length))
                    if all(start + length + 24 <= s or s + ln + 24 <= start for s, ln in used):
                        break
                else:
                    break
                dirty[k][c, start:start + length] += _interferer(rng, length, amplitude)
                used.append((start, length))
                bursts.append(dict(chirp=k, channel=c, start=start, length=length,
                                   amplitude=round(amplitude, 1), straddle=False))
    return dirty, bursts


def _rob_beats(data, channels):
    i = np.clip(np.round(data.real), -32766, 32766).astype(np.int64)
    q = np.clip(np.round(data.imag), -32766, 32766).astype(np.int64)
    out = []
    for x in range(channels // 4):
        lanes = list(range(4 * x, 4 * x + 4)) + [channels]
        out.append((i[lanes].T.copy(), q[lanes].T.copy()))
    return out


def _rob_scenes(rng, n, channels, chirps_a, chirps_b, snrs_a):
    """Scene A (weak targets) and scene B (strong near, weak far), clean and bursty."""
    targets_a, targets_b = [], []
    for c in range(channels):
        bins = _rob_bins(rng, n, len(snrs_a), [0])
        targets_a.append([(k, _rob_amplitude(n, s)) for k, s in zip(bins, snrs_a)])
        near = int(rng.integers(20, 60)) * int(rng.choice([-1, 1]))
        far = int(rng.integers(int(0.35 * n), int(0.45 * n))) * int(rng.choice([-1, 1]))
        targets_b.append([(near, 1500.0), (far, _rob_amplitude(n, 20.0))])
    clean_a = _rob_scene(rng, n, chirps_a, channels, targets_a)
    clean_b = _rob_scene(rng, n, chirps_b, channels, targets_b)
    dirty_a, bursts_a = _rob_bursts(rng, clean_a, straddle=ROB_STRADDLE)
    dirty_b, bursts_b = _rob_bursts(rng, clean_b)
    return dict(targets_a=targets_a, targets_b=targets_b, clean_a=clean_a, clean_b=clean_b,
                dirty_a=dirty_a, dirty_b=dirty_b, bursts_a=bursts_a, bursts_b=bursts_b)


def top_robustness(seed):
    """Weak targets (clean SNR 10 to 30 dB) under sweeping bursts, per repair mode.

    Frames: 0 clean without mitigation, 1 bursts with taper repair, 2 the
    same bursts with interpolation, 3 the same bursts without mitigation.
    Each frame holds the chirps of scene A (three weak targets on every
    channel) and then those of scene B (a strong near target beside a weak
    far one). Frames 0 to 2 of scene A give the figures; frame 3 and scene B
    are reported only.
    """
    rng = np.random.default_rng(seed)
    case = Case("top_robustness", seed, "large")
    n, log2n = 2048, 11
    channels = case.build["channels"]
    chirps_a, chirps_b = 4, 2
    snrs_a = (13.0, 20.0, 27.0)

    scenes = _rob_scenes(rng, n, channels, chirps_a, chirps_b, snrs_a)
    targets_a, targets_b = scenes["targets_a"], scenes["targets_b"]
    clean_a, clean_b = scenes["clean_a"], scenes["clean_b"]
    dirty_a, dirty_b = scenes["dirty_a"], scenes["dirty_b"]
    bursts_a, bursts_b = scenes["bursts_a"], scenes["bursts_b"]

    # mitigation settings as in top_interference: threshold factor 4, level
    # seed from the mean absolute difference of the clean data
    diff = (np.abs(np.diff(clean_a[0].real, axis=1)) + np.abs(np.diff(clean_a[0].imag, axis=1)))
    level_seed = int(round(diff[:channels].mean()))
    threshold = 4 << 4
    for profile, mode in ((0, 0), (1, 1)):
        write_profile(case, profile, n, log2n)
        base = R.PROFILE_BASE + 0x40 * profile
        case.write(base + 0x10, 1 | (mode << 1) | (threshold << 8), label=f"PROF_MIT{profile}")
        case.write(base + 0x14, level_seed, label=f"PROF_MIT_SEED{profile}")
    write_profile(case, 2, n, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(channels, n)
    frames = (("clean", 2, clean_a, clean_b), ("taper", 0, dirty_a, dirty_b),
              ("interpolate", 1, dirty_a, dirty_b), ("off", 2, dirty_a, dirty_b))
    per_frame = chirps_a + chirps_b
    for frame in range(len(frames)):
        push_desc(case, 0x40000000 + 0x1000000 * frame, cstride, hstride, per_frame)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    plan = []
    for _, profile, scene_a, scene_b in frames:
        for k, data in enumerate(scene_a + scene_b):
            plan.append(dict(samples=n, log2n=log2n, profile=profile, frame=(k == 0),
                             data=_rob_beats(data, channels)))
    end = chirp_train(case, rng, t, plan, period=4)
    case.wait(end)
    finish_case(case, [FIRST_FRAME + k for k in range(len(frames))])
    share = max(sum(b["length"] for b in bursts if b["chirp"] == k and b["channel"] == c) / n
                for bursts, chirps in ((bursts_a, chirps_a), (bursts_b, chirps_b))
                for k in range(chirps) for c in range(channels))
    assert share <= ROB_SHARE, f"bursts cover {share:.3f} of a chirp"
    case.info["figures"] = ["robustness"]
    case.info["robustness"] = dict(
        frames={name: index for index, (name, _, _, _) in enumerate(frames)},
        measured=["taper", "interpolate"], reported=["off"],
        scene_a=dict(chirps=list(range(chirps_a)),
                     targets=[[k % n for k, _ in t] for t in targets_a],
                     snr_design_db=list(snrs_a)),
        scene_b=dict(chirps=list(range(chirps_a, per_frame)),
                     targets=[[k % n for k, _ in t] for t in targets_b],
                     weak=[t[1][0] % n for t in targets_b]),
        exclude_bins=8, clean_snr_db=[10.0, 30.0], noise_sigma=ROB_SIGMA,
        level_seed=level_seed, threshold=threshold / 16,
        bursts_a=len(bursts_a), bursts_b=len(bursts_b), burst_share_max=share)
    case.info["robustness"]["bursts"] = bursts_a
    return case


# ============================================================================
# Chirp sizes at the full input rate
# ============================================================================

GAP_CYCLES = 2e-6 * 320e6


def _size_frame(name, seed, sizes, base):
    """One 32-chirp frame at 25 Msps with 2 us gaps, cycling through sizes (S = N)."""
    rng = np.random.default_rng(seed)
    case = Case(name, seed, "large")
    for profile, n in enumerate(sizes):
        log2n = n.bit_length() - 1
        curvature = int(round(12.8 * n / 1024 * 2 ** 16))
        write_profile(case, profile, n, log2n, curvature=curvature, window_bank=profile)
        write_seed(case, profile, coef_from_poly([0, 0.03, -0.1, 0.08], log2n))
        load_window(case, profile, hann_window(n))
    random_cond(case, rng, 16)
    cstride, hstride = layout(16, max(sizes))
    push_desc(case, base, cstride, hstride, 32, irq=True)
    case.mem["stall"] = (20, 20, 10)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    start = float(t0)
    for k in range(32):
        profile = k % len(sizes)
        n = sizes[profile]
        opened = int(math.floor(start))
        case.pulse(opened, int(k == 0), 1, profile)
        add_chirp(case, rng, opened, n, period=BEAT_PERIOD, skew=[0, 1, 3, 2])
        start += n * BEAT_PERIOD + GAP_CYCLES
    case.wait(int(start))
    finish_case(case, [FIRST_FRAME])
    case.info["figures"] = ["throughput"]
    return case


def top_size_alternate(seed):
    return _size_frame("top_size_alternate", seed, [1024, 512], 0x20000000)


def top_size_mix(seed):
    return _size_frame("top_size_mix", seed, [2048, 256], 0x28000000)


def top_size_mix512(seed):
    return _size_frame("top_size_mix512", seed, [2048, 512], 0x2C000000)


def top_small_length_change(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_small_length_change", seed, "small")
    write_profile(case, 0, 1024, 10, curvature=int(6.4 * 2 ** 16))
    write_profile(case, 1, 200, 8, first=8, count=128, curvature=int(1.6 * 2 ** 16),
                  window_bank=1)
    write_profile(case, 2, 1, 8, window_bank=1)
    write_seed(case, 0, coef_from_poly([0, 0.02, -0.05, 0.04], 10))
    random_cond(case, rng, 4)
    load_window(case, 0, hann_window(1024))
    load_window(case, 1, hann_window(256))
    cstride, hstride = layout(4, 1024)
    push_desc(case, 0x00800000, cstride, hstride, 6)
    push_desc(case, 0x00900000, cstride, hstride, 4)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    def chirp(profile, samples, frame=False):
        nonlocal t
        case.pulse(t, int(frame), 1, profile)
        last = add_chirp(case, rng, t, samples, period=BEAT_PERIOD)
        t = int(math.ceil(max(last + GUARD, t) + GAP_CYCLES))

    # frame 0: sizes change from chirp to chirp through the profiles
    chirp(0, 1024, frame=True)
    chirp(1, 200)
    chirp(0, 1024)

    # new length for profile 0, held in its shadow until the next frame pulse
    case.wait(t - 400)
    write_profile(case, 0, 480, 9, first=16, count=400, curvature=int(3.2 * 2 ** 16))
    case.read(R.PROFILE_BASE, label="PROF_SIZE0 shadow")
    chirp(2, 1)
    chirp(1, 200)
    chirp(0, 1024)

    # frame 1 takes the new length
    chirp(0, 480, frame=True)
    chirp(2, 1)
    chirp(0, 480)
    chirp(1, 200)
    case.wait(t)
    finish_case(case, [FIRST_FRAME, FIRST_FRAME + 1])
    return case


def _slot_tail(name, seed, build, channels, offsets):
    """A chirp whose span ends early, then chirps of a late span, timed so that
    the second chirp takes the first one's slot while the discarded tail of the
    first chirp's last block is still passing bin selection."""
    rng = np.random.default_rng(seed)
    case = Case(name, seed, build)
    write_profile(case, 0, 512, 9, first=0, count=36)
    write_profile(case, 1, 512, 9, first=270, count=376)
    random_cond(case, rng, channels)
    load_window(case, 0, hann_window(512))
    cstride, hstride = layout(channels, 242)
    push_desc(case, 0x01000000, cstride, hstride, 3)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    last = 0
    for profile, offset in zip((0, 1, 1), offsets):
        case.pulse(t + offset, int(offset == 0), 1, profile)
        last = add_chirp(case, rng, t + offset, 512, period=1, start_delay=3)
    case.wait(last + backend_cycles(case, 9))
    finish_case(case, [FIRST_FRAME])
    return case


def top_slot_tail(seed):
    return _slot_tail("top_slot_tail", seed, "large", 16, (0, 6117, 12072))


def top_slot_tail_small(seed):
    return _slot_tail("top_slot_tail_small", seed, "small", 4, (0, 3400, 6800))


def top_overrun(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_overrun", seed, "large")
    write_profile(case, 0, 2048, 11, curvature=int(25.6 * 2 ** 16))
    write_profile(case, 1, 1500, 11, curvature=int(25.6 * 2 ** 16))
    random_cond(case, rng, 16)
    load_window(case, 0, hann_window(2048))
    cstride, hstride = layout(16, 2048)
    push_desc(case, 0x5A000000, cstride, hstride, 5)
    case.write(R.IRQ_ENABLE, R.IRQ["DROPPED"])
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # Chirps 0 and 1 fill 3,548 of the 4,096 samples per channel while chirp
    # 0 waits for its read, which takes 16,384 cycles, so chirp 2 overruns the
    # pool near its sample 548. Chirps 3 and 4 come after chirp 0's read.
    def chirp(profile, samples, frame=False):
        nonlocal t
        case.pulse(t, int(frame), 1, profile)
        last = add_chirp(case, rng, t, samples, period=1)
        t = last + GUARD + 200

    chirp(0, 2048, frame=True)
    chirp(1, 1500)
    overrun = t
    chirp(0, 2048)
    t = overrun + 20000
    case.wait(t - 100)
    case.read(R.CNT_BASE + 4 * R.COUNTERS.index("CNT_DROPPED"), label="CNT_DROPPED after overrun")
    case.read(R.ERR_HEAD, label="ERR_HEAD after overrun")
    case.read(R.ERR_DETAIL, label="ERR_DETAIL after overrun")
    chirp(0, 2048)
    t += 16384 + 2000
    chirp(1, 1500)
    case.wait(t)
    finish_case(case, [FIRST_FRAME])
    return case


# ============================================================================
# Error log under load
# ============================================================================

def top_flag_storm(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_flag_storm", seed, "large")
    n, log2n = 256, 8
    write_profile(case, 0, 1, log2n)
    load_window(case, 0, hann_window(n))

    # Each chirp closes on CLOSE_TIMEOUT eight cycles after its open, and the
    # next pulse comes three cycles later. Stream 0 sends nothing (SHORT), the
    # others two beats without tlast (LONG and MISALIGNED), the first beat of
    # stream 3 is clipped, and all four streams are LATE. That is 13 or 14
    # records in 11 cycles, more than chirp timing can log.
    late, timeout, period = 1, 8, 11
    case.write(R.TIMING0, (16 << 16) | late, label="TIMING0 late 1 skew 16")
    case.write(R.TIMING1, timeout, label="TIMING1 timeout 8")
    cstride, hstride = layout(16, n)
    push_desc(case, 0x54000000, cstride, hstride, 6)
    case.write(R.IRQ_ENABLE, 0x7F)
    enable(case)
    start = case.t_hi + 200
    case.wait(start - 100)
    chirps, second_frame = 300, 150
    for k in range(chirps):
        t = start + period * k
        case.pulse(t, int(k in (0, second_frame)), 1, 0)
        for x in (1, 2, 3):
            i, q = tone_samples(rng, 2, 5)
            if x == 3:
                i[0, 0] = 32767
            case.beats(x, [t + 4, t + 5], i, q, [False, False])
    end = start + period * chirps

    # W1C clears that meet the events of the storm, then a slow pop. The pop
    # comes last, so the record that takes its place raises ERROR again.
    for k in range(1, (end - start) // 300):
        case.wait(start + 300 * k)
        for _ in range(4):
            case.write(R.IRQ_STATUS, R.IRQ["ERROR"] | R.IRQ["LOG_OVF"] | R.IRQ["DROPPED"],
                       label="IRQ_STATUS W1C in the storm", loose=True)
        case.pop_scan(label=f"storm {k}", loose=True)
    case.wait(end + 200)
    case.read(R.ERR_STATUS, label="ERR_STATUS after the storm")
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after the storm")
    drain_completions(case, [FIRST_FRAME])
    read_counters(case)
    case.drain_marker(final=True, scan=True)
    case.write(R.ERR_STATUS, 0x100, label="ERR_STATUS overflow W1C")
    case.read(R.ERR_STATUS, label="ERR_STATUS cleared")
    case.end()
    return case


def top_irq_clear(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_irq_clear", seed, "small")
    write_profile(case, 0, 1, 8)

    # Chirps eleven cycles apart in a frame without descriptor, each with six
    # records (LONG, MISALIGNED, LATE, CLIP, NO_DESC, TIMEOUT). Once the log
    # is full, LOG_OVF and DROPPED are raised in most cycles, and the W1C
    # clears meet them.
    late, timeout, period = 1, 8, 11
    case.write(R.TIMING0, (16 << 16) | late, label="TIMING0 late 1 skew 16")
    case.write(R.TIMING1, timeout, label="TIMING1 timeout 8")
    case.write(R.IRQ_ENABLE, 0x7F)
    enable(case)
    start = case.t_hi + 200
    case.wait(start - 100)
    chirps = 200
    for k in range(chirps):
        t = start + period * k
        case.pulse(t, int(k == 0), 1, 0)
        i, q = tone_samples(rng, 2, 5)
        i[0, 0] = 32767
        case.beats(0, [t + 4, t + 5], i, q, [False, False])
    end = start + period * chirps
    case.wait(start + 20 * period)
    mask = R.IRQ["ERROR"] | R.IRQ["LOG_OVF"] | R.IRQ["DROPPED"]
    for _ in range(60):
        case.write(R.IRQ_STATUS, mask, label="IRQ_STATUS W1C beside events", loose=True)
    if case.t_hi > end - 300:
        raise ValueError("the clears must end well before the chirps")
    case.wait(end + 200)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after the chirps")
    case.read(R.ERR_STATUS, label="ERR_STATUS after the chirps")
    read_counters(case)
    case.drain_marker(final=True, scan=True)
    case.write(R.ERR_STATUS, 0x100, label="ERR_STATUS overflow W1C")
    case.read(R.ERR_STATUS, label="ERR_STATUS cleared")
    case.end()
    return case


def top_single_sample(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_single_sample", seed, "small")
    write_profile(case, 0, 1, 8, curvature=int(1.6 * 2 ** 16))
    write_profile(case, 1, 1, 10, window_bank=1)
    write_profile(case, 2, 2, 9, first=4, count=64)
    write_seed(case, 1, coef_from_poly([0, 0.02, -0.05, 0.04], 10))
    random_cond(case, rng, 4)
    load_window(case, 0, hann_window(512))
    load_window(case, 1, hann_window(1024))
    cstride, hstride = layout(4, 1024)
    push_desc(case, 0x00C00000, cstride, hstride, 4)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    plan = [dict(samples=1, log2n=8, profile=0, frame=True),
            dict(samples=1, log2n=10, profile=1),
            dict(samples=2, log2n=9, profile=2),
            dict(samples=1, log2n=8, profile=0)]
    end = chirp_train(case, rng, t, plan, period=3)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    return case


# ============================================================================
# Bus corners
# ============================================================================

def three_chirps_to_memory(name, seed, base, curvature, stall, data_first=False, spacing=None):
    """Three chirps of S = N = 256 in one frame, against a memory with the given
    stalls (AW, W, B percent)."""
    rng = np.random.default_rng(seed)
    case = Case(name, seed, "large")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n, curvature=int(curvature * 2 ** 16))
    random_cond(case, rng, 16)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(16, n)
    push_desc(case, base, cstride, hstride, 3)
    case.mem["stall"] = stall
    case.mem["data_first"] = data_first
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    spaced = {} if spacing is None else dict(next=spacing)
    plan = [dict(samples=n, log2n=log2n, frame=(k == 0), **spaced) for k in range(3)]
    end = chirp_train(case, rng, t, plan, period=2)
    case.wait(end + 20000)
    finish_case(case, [FIRST_FRAME])
    return case


def top_slow_response(seed):
    # write responses on three cycles in a hundred fill the eight bursts
    return three_chirps_to_memory("top_slow_response", seed, 0x5C000000, 3.1, (0, 0, 97),
                                  spacing=12000)


def top_data_first(seed):
    # the memory takes each address only after W data of its burst
    return three_chirps_to_memory("top_data_first", seed, 0x3F000000, 2.3, (30, 30, 20),
                                  data_first=True)


def top_reset_waits(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_reset_waits", seed, "large")
    n, log2n = 256, 8

    def configure(base, count):
        write_profile(case, 0, n, log2n, curvature=int(4.2 * 2 ** 16))
        random_cond(case, rng, 16)
        load_window(case, 0, hann_window(n))
        cstride, hstride = layout(16, n)
        push_desc(case, base, cstride, hstride, count)
        enable(case)

    # slow responses keep bvalid coming while the writes of chirp 1 go out
    case.mem["stall"] = (0, 0, 90)
    configure(0x15000000, 2)
    t = case.t_hi + 200
    case.wait(t - 100)
    t = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                   for k in range(2)], period=2)

    # The reset waits for a cycle after bvalid, which may come up to slack
    # cycles after its nominal cycle, so nothing else happens in that time.
    nominal = t - backend_cycles(case, log2n) + 2 * n + 24 + GUARD + 500
    slack = 15000
    case.reset(nominal, 20, on_bvalid_within=slack)
    case.wait(nominal + slack + 60)

    # an access cut by a reset in its access phase
    configure(0x16000000, 2)
    cut = case.t_hi + 200
    case.wait(cut)
    case.read(R.ID, label="ID cut by reset", cut=True)
    case.reset(cut + 1, 10)
    case.wait(cut + 60)

    # clean frame
    configure(0x17000000, 2)
    t = case.t_hi + 200
    case.wait(t - 100)
    end = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                     for k in range(2)], period=2)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    return case


def top_input_wait(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_input_wait", seed, "small")

    # A beat in the third cycle after a reset meets tready still low, once
    # after the first reset and once after a later one.
    def held_beat(released):
        i, q = tone_samples(rng, 1, 5)
        case.input_wait(0, released + 2)
        case.beats(0, [released + 3], i, q, [False])

    def read_wait(label):
        case.read(R.CNT_BASE + 4 * R.COUNTERS.index("CNT_INPUT_WAIT"),
                  label=f"CNT_INPUT_WAIT {label}")
        case.read(R.ERR_STATUS, label=f"ERR_STATUS {label}")
        case.read(R.ERR_HEAD, label=f"ERR_HEAD {label}")
        case.read(R.ERR_DETAIL, label=f"ERR_DETAIL {label}")
        case.read(R.IRQ_STATUS, label=f"IRQ_STATUS {label}")
        case.read(R.CNT_BASE + 4 * R.COUNTERS.index("CNT_STRAY"), label=f"CNT_STRAY {label}")

    held_beat(0)
    case.wait(100)
    read_wait("after the first reset")
    released = 2000
    case.reset(released - 10, 10)
    held_beat(released)
    case.wait(released + 100)
    read_wait("after the second reset")

    # a clean frame after it
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, hann_window(n))
    cstride, hstride = layout(4, n)
    push_desc(case, 0x00A00000, cstride, hstride, 2)
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)
    end = chirp_train(case, rng, t, [dict(samples=n, log2n=log2n, frame=(k == 0))
                                     for k in range(2)], period=3)
    case.wait(end)
    finish_case(case, [FIRST_FRAME])
    return case


def top_addr_wrap(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_addr_wrap", seed, "small")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, hann_window(n))

    # Chirp 1 runs across 2^32, so its last channel's bins wrap to address 0.
    # The low bits that the descriptor ignores are set in all three fields.
    cstride, hstride = layout(4, n)
    base = (1 << 32) - cstride - 0x1F80
    push_desc(case, base | 0x2B, cstride | 0x15, hstride | 0x0B, 3, irq=True)
    case.write(R.IRQ_ENABLE, R.IRQ["FRAME_DONE"])
    case.mem["stall"] = (10, 10, 10)
    enable(case)
    t0 = case.t_hi + 200
    case.wait(t0 - 100)
    plan = [dict(samples=n, log2n=log2n, frame=(k == 0)) for k in range(3)]
    end = chirp_train(case, rng, t0, plan, period=4)
    case.wait(end)
    case.wait_irq(1, POLL_MAX, 0)
    finish_case(case, [FIRST_FRAME])
    return case


def top_frame_full(seed):
    rng = np.random.default_rng(seed)
    case = Case("top_frame_full", seed, "large")
    n, log2n = 256, 8
    write_profile(case, 0, n, log2n)
    load_window(case, 0, rect_window(n))
    cstride, hstride = layout(16, n)
    bases = [0x4A000000 + 0x40000 * k for k in range(10)]

    def push(k):
        push_desc(case, bases[k], cstride, hstride, 1, irq=(k == 8))

    def chirp(cycle):
        case.pulse(cycle, 1, 1, 0)
        add_chirp(case, rng, cycle, n, period=2)

    for k in range(4):
        push(k)
    case.write(R.IRQ_ENABLE, R.IRQ["FRAME_DONE"])
    enable(case)
    t = case.t_hi + 200
    case.wait(t - 100)

    # The memory takes no write from just after frame 0's chirp opens, so
    # frame 0 cannot complete and the seven frames after it wait behind it.
    # Frames 1 to 3 carry a chirp each, which the four chirp-buffer entries
    # can hold, and frames 4 to 7 carry none.
    hold_start = t + 100
    period = 800
    for k in range(4):
        chirp(t + k * period)
        case.wait(t + k * period + 50)
        push(k + 4)
    t = t + 4 * period
    for k in range(4):
        case.pulse(t + 100 * k, 1, 0)

    # frame 8 finds the queue empty with the table full
    t += 500
    chirp(t)
    case.wait(t + 700)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after an empty queue")
    case.write(R.IRQ_STATUS, 0x7F, label="IRQ_STATUS clear")
    case.read(R.CNT_FRAME_FULL, label="CNT_FRAME_FULL after an empty queue")
    push(8)
    push(9)
    case.read(R.STATUS, label="STATUS before the refused take")

    # frame 9 finds D8 queued and eight frames awaiting completion
    t = case.t_hi + 200
    case.wait(t - 100)
    chirp(t)
    case.wait(t + 700)
    case.read(R.IRQ_STATUS, label="IRQ_STATUS after the refused take")
    case.read(R.CNT_FRAME_FULL, label="CNT_FRAME_FULL after the refused take")
    case.read(R.STATUS, label="STATUS after the refused take")
    case.read(R.FRAME_NUMBER, label="FRAME_NUMBER after the refused take")
    hold_end = case.t_hi + 100
    case.mem["holds"].append((hold_start, hold_end - hold_start))

    # Frames 0 to 7 complete in order with no pop, so 4 to 7 are lost.
    done_by = hold_end + 6 * backend_cycles(case, log2n) + 2000
    case.poll(R.COUNTER_OFFSET["CNT_CPL_LOST"], 0xFFFFFFFF, 4, POLL_MAX, done_by,
              label="completions 4 to 7 lost")
    case.read(R.STATUS, label="STATUS after the completions")
    drain_completions(case, [0, 1, 2, 3])

    # frame 10 takes the kept descriptor D8
    t = case.t_hi + 200
    case.wait(t - 100)
    chirp(t)
    case.wait(t + 700)
    case.wait_irq(1, POLL_MAX, 0)
    drain_completions(case, [10])
    case.read(R.STATUS, label="STATUS at the end")
    read_counters(case)
    case.drain_marker(final=True)
    case.end()
    case.info["hold"] = (hold_start, hold_end - hold_start)
    return case


CASES = {f.__name__: f for f in (top_basic_small, top_basic_large, top_sizes, top_small_sizes,
                                  top_flags, top_regs, top_mem_errors, top_long_stall,
                                  top_reset, top_throughput, top_sqnr, top_linearization,
                                  top_linearization_wide, top_deskew_sign, top_interference,
                                  top_linearization_padded, top_robustness,
                                  top_size_alternate, top_size_mix, top_small_length_change,
                                  top_overrun, top_flag_storm, top_irq_clear,
                                  top_single_sample, top_slow_response, top_data_first, top_reset_waits,
                                  top_input_wait, top_addr_wrap, top_slot_tail,
                                  top_slot_tail_small)}
CASES[top_size_mix512.__name__] = top_size_mix512
CASES.update(ctrl_cases.CASES)
CASES.update(fit_cases.CASES)
CASES["top_frame_full"] = top_frame_full
CASES.update(seq_cases.CASES)
CASES.update(slot_cases.CASES)


# ============================================================================
# Main
# ============================================================================

def generate(name, seed, out, extension=True):
    if name == "top_regs":
        case = top_regs(seed, extension)
    else:
        case = CASES[name](seed)
    case.finish()
    case.retime()

    # size the log drains on a first pass
    while any(cmd["op"] == "DRAIN" for cmd in case.apb):
        first = TopModel(case, strict=False).run(with_data=False)
        marker = next(i for i, cmd in enumerate(case.apb) if cmd["op"] == "DRAIN")
        case.expand_drains({marker: first["drains"][marker]}, only=marker)
    model = TopModel(case)
    result = model.run()
    if getattr(case, "self_check", None):
        case.self_check(result)
    end = result["apb_times"][len(case.apb) - 1]
    case.max_cycles = int(end * 1.3) + 50000
    case.write_files(out)
    X.write_expected(case, model, result, out)
    for step in getattr(case, "after_expected", ()):
        step(case, model, result, out)
    return case, result


def main():
    parser = argparse.ArgumentParser(description="Write one top-level test case folder.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    parser.add_argument("--no-ext", action="store_true",
                        help="leave out the WEP lines (partial pstrb writes)")
    args = parser.parse_args()
    case, result = generate(args.case, args.seed, args.out, not args.no_ext)
    chirps = [c for c in result["chirps"] if "image" in c]
    print(f"{args.case}: seed {args.seed}, {len(case.apb)} APB commands, "
          f"{len(case.pulses)} pulses, {len(chirps)} chirps written, "
          f"max_cycles {case.max_cycles}")


if __name__ == "__main__":
    main()
