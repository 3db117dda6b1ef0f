#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gen_frame_case.py : writes one frame processor case folder
# ----------------------------------------------------------------------------

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from hrsmodel import frame as F                                  # noqa: E402
from hrsmodel.frame_case import FrameCase, job_cycles            # noqa: E402
from hrsmodel.numerics import rnd_away                           # noqa: E402

# ============================================================================
# Memory plan
# ============================================================================

CUBE_A = 0x10000000
CUBE_B = 0x18000000
CUBE_C = 0x1C000000
ROWS_A = 0x40000000
ROWS_B = 0x48000000
POWER_A = 0x60000000
POWER_B = 0x68000000

FRAME = 0x00001234
BUDGET = 439910


def rect_window(n, value=1 << F.DWIN_FRAC):
    return np.full(n, value, dtype=np.int64), np.full(n, value / 2.0 ** F.DWIN_FRAC)


def hann_window(n):
    ideal = 0.5 - 0.5 * np.cos(2 * np.pi * (np.arange(n) + 0.5) / n)
    return rnd_away(ideal * 2 ** F.DWIN_FRAC), ideal


def random_words(rng, shape, bits):
    """Components uniform in -2^L to 2^L - 1, with L reached in every chirp."""
    bits = np.asarray(bits)[:, None, None]
    low, high = -(1 << bits), (1 << bits)
    span = (high - low).astype(np.float64)
    out_i = (low + np.floor(rng.random(shape) * span)).astype(np.int64)
    out_q = (low + np.floor(rng.random(shape) * span)).astype(np.int64)
    out_i[:, 0, 0] = (1 << bits[:, 0, 0]) - 1
    return out_i, out_q


def random_cube(rng, chirps, channels, count, bits_range=(8, 24), exp_range=(-12, 5),
                bits=None, e_out=None):
    if bits is None:
        bits = rng.integers(bits_range[0], bits_range[1] + 1, chirps)
    if e_out is None:
        e_out = rng.integers(exp_range[0], exp_range[1] + 1, chirps)
    data_i, data_q = random_words(rng, (chirps, channels, count), bits)
    return data_i, data_q, e_out


def tone_cube(rng, chirps, channels, count, doppler_bin, doppler_size, range_cycles=0.013,
              amplitude=2.0 ** 20, noise=2.0 ** 4, exp_range=(-6, 2)):
    """A target at one Doppler bin, as words on per-chirp exponents."""
    k = np.arange(chirps)[:, None, None]
    c = np.arange(channels)[None, :, None]
    i = np.arange(count)[None, None, :]
    phase = 2 * np.pi * (doppler_bin * k / doppler_size + range_cycles * i + 0.37 * c)
    signal = amplitude * (0.6 + 0.4 * np.cos(2 * np.pi * i / 17.0)) * np.exp(1j * phase)
    signal = signal + noise * (rng.standard_normal(signal.shape)
                               + 1j * rng.standard_normal(signal.shape))
    e_out = rng.integers(exp_range[0], exp_range[1] + 1, chirps)
    scale = 2.0 ** -e_out[:, None, None]
    limit = 2.0 ** 31 - 1
    data_i = np.clip(np.round(signal.real * scale), -limit, limit).astype(np.int64)
    data_q = np.clip(np.round(signal.imag * scale), -limit, limit).astype(np.int64)
    return data_i, data_q, e_out


def row_bytes(build, log2nd):
    return F.ROW_HEADER_BYTES + 8 * F.FRAME_BUILDS[build]["channels"] * (1 << log2nd)


# ============================================================================
# Job of one range cube
# ============================================================================

def plain_job(case, rng, *, chirps, log2nd, rows, bin_first=0, offset=0, job_id=1,
              frame=FRAME, win=None, win_bank=0, cube=CUBE_A, row_base=ROWS_A,
              power_base=POWER_A, data=None, extra_bins=3, row_gap=0, power_gap=0,
              cube_args=None, push=True, low_bits=True, **job):
    """Cube, window and staging of one plain job; pushes it unless push is False."""
    channels = case.channels
    count = offset + rows + extra_bins
    if data is None:
        data = random_cube(rng, chirps, channels, count)
    data_i, data_q, e_out = data
    if win is not False:
        values, ideal = win if win is not None else hann_window(chirps)
        case.load_window(win_bank, values, ideal)
    args = dict(profile=1, log2n=10, samples=777, bin_first=bin_first)
    args.update(cube_args or {})
    layout = case.add_cube(rng, cube, frame, chirps, data_i, data_q, e_out, **args)
    nd = 1 << log2nd
    fields = dict(
        cube_base=cube | (0x15 if low_bits else 0),
        chirp_stride=layout["chirp_stride"] | (0x2A if low_bits else 0),
        channel_stride=layout["channel_stride"] | (0x11 if low_bits else 0),
        frame=frame, profile=args["profile"], log2n=args["log2n"], samples=args["samples"],
        bin_first=bin_first, chirps=chirps, log2nd=log2nd, offset=offset, rows=rows,
        mode=0, slots=0, log2b=0, win_bank=win_bank, wait=0, irq=1,
        row_base=row_base | (0x7 if low_bits else 0),
        row_stride=row_bytes(case.build, log2nd) + row_gap,
        power_base=power_base, power_stride=4 * nd + power_gap)
    fields.update(job)
    case.stage(**fields)
    if push:
        case.push(job_id)
    return layout


def basic_setup(case):
    case.write("IRQ_ENABLE", 0x3F)


# ============================================================================
# Plain jobs
# ============================================================================

# Chirp exponents that give left shifts (chirp 0), shifts of 32 and 33 (chirps 3
# and 2) and a dominant chirp of 31 peak bits (chirp 1): E_f = 31 - 20 - 22 = -11
WIDE_BITS = [2, 31, 31, 31, 9, 20, 14, 5, 30, 25, 0, 18, 11, 27, 16, 3]
WIDE_EXPS = [8, -20, -44, -43, 0, -12, -4, 6, -22, -15, 3, -9, -1, -17, -6, 7]


def plain_sizes(chirps, log2nd, rows, bin_first, offset, wide=False, stall=False,
                b_stall=None):
    def make(name, seed, build):
        rng = np.random.default_rng(seed)
        case = FrameCase(name, seed, build)
        basic_setup(case)
        if stall:
            stalls(case, percent=25, latency=(2, 120))
        if b_stall is not None:
            # Slow write responses, so that eight bursts wait for theirs
            case.mem_stalls("b", b_stall)
        count = offset + rows + 3
        extra = dict(bits=np.array(WIDE_BITS), e_out=np.array(WIDE_EXPS)) if wide else {}
        data = random_cube(rng, chirps, case.channels, count, **extra)
        plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, bin_first=bin_first,
                  offset=offset, row_gap=64 if rows < 64 else 0, power_gap=32, data=data)
        case.sync(4 * case.job_time(120 if stall else 2))
        case.finish()
        return case
    return make


def frame_rows_max(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    data = random_cube(rng, 16, case.channels, 2048, bits_range=(4, 30))
    plain_job(case, rng, chirps=16, log2nd=4, rows=2048, bin_first=0, offset=0,
              data=data, extra_bins=0, cube_args=dict(log2n=11, samples=2048))
    case.sync(4 * case.job_time())
    case.finish()
    return case


def frame_two_jobs(name, seed, build):
    """Two jobs on one cube with different windows, rows and bins, back to back."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    data = random_cube(rng, 24, case.channels, 120)
    plain_job(case, rng, chirps=24, log2nd=5, rows=40, bin_first=33, offset=60, data=data,
              extra_bins=120 - 100, job_id=0x11, win=hann_window(24))
    values, ideal = rect_window(24, (1 << 18) - 1)
    case.load_window(1, values, ideal)
    case.stage(offset=16, rows=9, win_bank=1, row_base=ROWS_B, power_base=POWER_B, irq=0)
    case.push(0x12)
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Figures: SQNR, Doppler tone, full-scale power
# ============================================================================

def frame_sqnr(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    chirps, log2nd, rows, tone = 64, 6, 32, 11
    data = tone_cube(rng, chirps, case.channels, rows + 8, tone, 1 << log2nd)
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, bin_first=3, offset=4,
              data=data, extra_bins=4)
    case.sync(4 * case.job_time())
    case.figure(kind="sqnr", job=0, target=70.0, name="sqnr_db")
    case.figure(kind="tone_bin", job=0, bin=tone, name="doppler_tone_bin")
    case.finish()
    return case


def frame_power_full(name, seed, build):
    """Full-scale cells in every channel: the power sum needs far more than 32 bits."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    chirps, log2nd, rows = 512, 9, 4
    count = rows + 4
    top = (1 << 20) - 1
    signs = np.where(rng.random((1, case.channels, count)) < 0.5, -1, 1)
    data_i = np.broadcast_to(np.where(signs > 0, top, -top - 1), (chirps, case.channels, count))
    data_q = np.broadcast_to(np.where(signs > 0, -top - 1, top), (chirps, case.channels, count))
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=0,
              data=(data_i, data_q, np.full(chirps, -3)), extra_bins=4,
              win=rect_window(chirps, (1 << 18) - 1))
    case.sync(4 * case.job_time())
    case.finish()
    return case


SCENE_EXP = -3


def scene_words(signal, e_out):
    """Words of a complex scene (M, C, count) on per-chirp exponents."""
    scale = 2.0 ** -np.asarray(e_out)[:, None, None]
    limit = 2.0 ** 31 - 1
    data_i = np.clip(np.round(signal.real * scale), -limit - 1, limit).astype(np.int64)
    data_q = np.clip(np.round(signal.imag * scale), -limit - 1, limit).astype(np.int64)
    return data_i, data_q, np.asarray(e_out)


def reflector_scene(rng, chirps, channels, count, doppler_size, job_bins, reflector, above_db):
    """Doppler tone over every kept bin, a reflector above_db over the job's strongest bin."""
    k = np.arange(chirps)[:, None, None]
    c = np.arange(channels)[None, :, None]
    i = np.arange(count)[None, None, :]
    profile = (0.6 + 0.4 * np.cos(2 * np.pi * i / 17.0)) * np.ones((chirps, channels, 1))
    signal = profile * np.exp(2j * np.pi * (11 * k / doppler_size + 0.013 * i + 0.37 * c))
    strongest = np.abs(signal[:, :, job_bins[0]:job_bins[1]]).max()
    amplitude = strongest * 10.0 ** (above_db / 20.0)
    echo = amplitude * np.exp(2j * np.pi * (3 * k / doppler_size + 0.61 * c))
    for b, weight in ((reflector - 1, 0.5), (reflector, 1.0), (reflector + 1, 0.5)):
        signal[:, :, b] += weight * echo[:, :, 0]

    # Burst-hit chirps leave the range processor up to 8 exponents above the rest
    e_out = np.full(chirps, SCENE_EXP)
    hit = rng.choice(chirps, 8, replace=False)
    e_out[hit] += rng.permutation(np.arange(1, 9))
    return scene_words(signal * 2.0 ** (29.5 + SCENE_EXP) / amplitude, e_out)


def frame_near_reflector(name, seed, build):
    """Reflectors 40 dB and 60 dB over the job's bins, in kept bins outside them."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    chirps, log2nd, rows = 64, 6, 24
    plan = [(8, 2, 40.0, CUBE_A, ROWS_A, POWER_A), (4, 30, 60.0, CUBE_B, ROWS_B, POWER_B)]
    for index, (offset, reflector, above_db, cube, row_base, power_base) in enumerate(plan):
        count = max(offset + rows, reflector + 2) + 2
        data = reflector_scene(rng, chirps, case.channels, count, 1 << log2nd,
                               (offset, offset + rows), reflector, above_db)
        plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, bin_first=6,
                  offset=offset, data=data, extra_bins=count - offset - rows, cube=cube,
                  row_base=row_base, power_base=power_base, win=None if index == 0 else False,
                  job_id=0x81 + index)
        case.sync(4 * case.job_time())
        case.figure(kind="sqnr", job=index, target=70.0,
                    name=f"reflector_{int(above_db)}db_sqnr_db")
    case.finish()
    return case


def frame_thermal(name, seed, build):
    """Complex Gaussian noise in every cell of every channel, with a full-scale tone."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    chirps, log2nd, rows, offset, target = 64, 6, 32, 4, 13
    count = offset + rows + 4
    k = np.arange(chirps)[:, None, None]
    c = np.arange(case.channels)[None, :, None]
    tone = np.exp(2j * np.pi * (11 * k / (1 << log2nd) + 0.37 * c))
    signal = np.zeros((chirps, case.channels, count), dtype=np.complex128)
    for b, weight in ((target - 1, 0.5), (target, 1.0), (target + 1, 0.5)):
        signal[:, :, offset + b] = weight * tone[:, :, 0]

    # Noise 100 dB below the tone per cell: an ADC at 70 dB SNR and 30 dB of range gain
    sigma = 10.0 ** (-100 / 20.0) / np.sqrt(2.0)
    signal += sigma * (rng.standard_normal(signal.shape)
                       + 1j * rng.standard_normal(signal.shape))
    e_out = SCENE_EXP + rng.integers(0, 2, chirps)
    data = scene_words(signal * 0.9 * 2.0 ** (31 + SCENE_EXP), e_out)
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, bin_first=2, offset=offset,
              data=data, extra_bins=count - offset - rows)
    case.sync(4 * case.job_time())
    case.figure(kind="sqnr", job=0, target=70.0, name="sqnr_db")
    quiet = [r for r in range(rows) if abs(r - target) > 1]
    case.figure(kind="sqnr", job=0, target=None, rows=quiet, name="noise_rows_sqnr_db")
    case.finish()
    return case


# ============================================================================
# Missing chirps
# ============================================================================

def frame_missing(name, seed, build):
    """Wrong frame, dropped and stale chirps, wrong chirp number, short bins, length changes."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=25, latency=(2, 120))
    chirps, rows = 16, 24
    headers = {
        2: dict(frame=FRAME - 1),           # stale header of the previous frame
        5: dict(chirp=6),                   # chirp number wrong
        7: dict(count=4 + rows - 1),        # effective bins one short
        9: dict(samples=776),               # S alone changed
        10: dict(profile=2),
        12: dict(log2n=9, samples=777),     # chirp length change, N changed
        13: dict(log2n=9, samples=777),
        14: dict(bin_first=2),
    }
    data = random_cube(rng, chirps, case.channels, rows + 8)
    plain_job(case, rng, chirps=chirps, log2nd=5, rows=rows, bin_first=1, offset=4, data=data,
              extra_bins=4, cube_args=dict(headers=headers, skip=(3,)), job_id=0x21)

    # next job on another cube, its header pass overlaps the first job's tiles
    data = random_cube(rng, 20, case.channels, 30)
    headers = {k: dict(frame=FRAME + 7) for k in (0, 19)}
    plain_job(case, rng, chirps=20, log2nd=5, rows=26, offset=0, data=data, extra_bins=4,
              cube=CUBE_B, row_base=ROWS_B, power_base=POWER_B, frame=FRAME + 1, win_bank=1,
              cube_args=dict(headers=headers), job_id=0x22)
    case.sync(4 * case.job_time())
    case.finish()
    return case


def frame_all_missing(name, seed, build):
    """Every chirp missing: zero rows at exponent 0, no tile read."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    data = random_cube(rng, 12, case.channels, 40)
    stale = {k: dict(frame=FRAME + 2) for k in range(12)}
    plain_job(case, rng, chirps=12, log2nd=4, rows=13, offset=8, data=data, extra_bins=19,
              frame=FRAME + 3, job_id=0x31, cube_args=dict(headers=stale))
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Rejected jobs
# ============================================================================

ILLEGAL = [
    dict(log2nd=3, chirps=8),                     # DOPPLER_SIZE
    dict(log2nd=10, chirps=16),                   # DOPPLER_SIZE, WORDS
    dict(mode=3, slots=4, log2b=3),               # MODE
    dict(mode=3),
    dict(mode=2, slots=12, log2b=3),              # SLOTS
    dict(mode=2, slots=0, log2b=2),
    dict(mode=2, slots=2, log2b=5),
    dict(mode=2, slots=13, log2b=1),
    dict(chirps=0),                               # CHIRPS
    dict(chirps=17),
    dict(chirps=1024, log2nd=9),                  # CHIRPS, WORDS
    dict(rows=0),                                 # ROWS
    dict(rows=2049),
    dict(offset=6),                               # OFFSET
    dict(offset=1, rows=0, chirps=0, log2nd=2),   # several at once
]


def frame_illegal(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    base = dict(chirps=16, log2nd=4, rows=8, offset=4, mode=0, slots=0, log2b=0)
    plain_job(case, rng, push=False, **base)
    for index, bad in enumerate(ILLEGAL):
        fields = dict(base)
        fields.update(bad)
        case.stage(**fields)
        case.push(0x100 + index)
        case.idle(40)
        case.sync()
        case.drain_completions(1)
        case.drain_log()
        case.read("IRQ_STATUS")
        case.write("IRQ_STATUS", 0x3F)
    case.finish()
    return case


def frame_offset_reject(name, seed, build):
    """A bin offset not a multiple of 4 is rejected; the legal job behind it runs."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    plain_job(case, rng, chirps=16, log2nd=4, rows=10, offset=10, job_id=0x41, bin_first=7)
    case.idle(40)
    case.sync()
    case.stage(offset=12)
    case.push(0x42)
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Memory errors
# ============================================================================

def frame_read_error(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=25, latency=(2, 120))
    chirps, rows = 16, 40
    layout = plain_job(case, rng, chirps=chirps, log2nd=4, rows=rows, offset=0, push=False)
    header3 = CUBE_A + 3 * layout["chirp_stride"]
    case.read_error(header3, header3 + 64)
    # one tile burst: chirp 6, channel 1, the second tile
    g = F.tile_bins(chirps, build)
    tile = CUBE_A + 6 * layout["chirp_stride"] + 64 + layout["channel_stride"] + 8 * g
    case.read_error(tile, tile + 32)
    case.push(0x51)
    case.sync(4 * case.job_time())
    case.finish()
    return case


def frame_write_error(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=25, latency=(2, 120))
    log2nd = 4
    plain_job(case, rng, chirps=16, log2nd=log2nd, rows=12, offset=0, push=False)
    stride = row_bytes(build, log2nd)
    case.write_error(ROWS_A + 5 * stride, ROWS_A + 6 * stride)
    case.write_error(POWER_A + 8 * 64, POWER_A + 9 * 64)
    case.notes.append("write bursts are the design's choice; the checker takes the error "
                      "bursts from the run's write log")
    case.push(0x61)
    case.sync(4 * case.job_time())
    case.finish(log_reads=17)
    return case


# ============================================================================
# Queues
# ============================================================================

def small_job(case, rng, job_id, **fields):
    plain_job(case, rng, chirps=16, log2nd=4, rows=8, offset=0, job_id=job_id, **fields)


def frame_job_queue_full(name, seed, build):
    """Five WAIT jobs on a frame not yet done: the fifth push is refused."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    small_job(case, rng, 0x71, wait=1, push=False)
    for index in range(5):
        case.stage(row_base=ROWS_A + index * 0x10000, power_base=POWER_A + index * 0x1000)
        case.push(0x71 + index)
    case.idle(30)
    case.read("STATUS")
    case.read("CNT_JOB_REFUSED")
    case.range_done(FRAME)
    case.sync(4 * 4 * case.job_time())
    case.finish()
    return case


def frame_cpl_full(name, seed, build):
    """Five jobs complete with no CPL_POP: the fifth record is lost."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=25, latency=(2, 120))
    small_job(case, rng, 0x81, push=False)
    for index in range(5):
        case.stage(row_base=ROWS_A + index * 0x10000, power_base=POWER_A + index * 0x1000,
                   irq=index % 2)
        case.push(0x81 + index)
        case.idle(50)
    case.sync(4 * 5 * case.job_time())
    case.read("CNT_CPL_LOST")
    # The lost record's job has freed its window bank, which takes a write
    case.read("STATUS")
    case.write("WIN_ADDR", 0)
    case.write("WIN_DATA", 0x20000)
    case.finish()
    return case


def frame_order(name, seed, build):
    """Rejected and flushed jobs finish ahead of a job in flight."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    plain_job(case, rng, chirps=32, log2nd=5, rows=200, offset=0, job_id=0x191)
    limit = 4 * case.job_time()
    case.idle(400)
    case.stage(offset=2, row_base=ROWS_B)
    case.push(0x192)
    case.stage(offset=0, wait=1, frame=FRAME + 1)
    case.push(0x193)
    case.stage(offset=6)
    case.push(0x194)
    case.idle(20)
    case.read("STATUS")
    case.write("CTRL", 1)
    case.idle(20)
    case.read("STATUS")
    case.read("CPL_JOB")
    case.sync(limit)
    case.finish()
    return case


def frame_flush(name, seed, build):
    """Queued WAIT jobs flushed; a push after the flush runs."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    small_job(case, rng, 0x91, wait=1, frame=FRAME, push=False)
    for index in range(3):
        case.stage(row_base=ROWS_A + index * 0x10000, power_base=POWER_A + index * 0x1000)
        case.push(0x91 + index)
    case.idle(30)
    case.read("STATUS")
    case.write("CTRL", 1)
    case.stage(wait=0, row_base=ROWS_B)
    case.push(0x95)
    case.sync(4 * case.job_time())
    case.range_done(FRAME)
    case.idle(100)
    case.sync()
    case.finish()
    return case


# ============================================================================
# Start rule
# ============================================================================

def frame_wait(name, seed, build):
    """WAIT jobs started by a completion before and after they are queued, and across the wrap."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)

    def wait_job(index, frame, job_id):
        small_job(case, rng, job_id, wait=1, frame=frame, win=None if index == 0 else False,
                  cube=CUBE_A + index * 0x100000, row_base=ROWS_A + index * 0x10000,
                  power_base=POWER_A + index * 0x1000)
        return 4 * case.job_time()

    # completion before the job is queued
    case.range_done(FRAME)
    case.sync(wait_job(0, FRAME, 0xA1))

    # queued first, then the completion: earlier numbers do not start it
    limit = wait_job(1, FRAME + 2, 0xA2)
    case.range_done(FRAME + 1)
    case.idle(50)
    case.read("STATUS")
    case.read("LAST_FRAME")
    case.range_done(FRAME + 2)
    case.sync(limit)

    # a number past the job's frame starts it at once
    case.range_done(FRAME + 10)
    case.sync(wait_job(2, FRAME + 4, 0xA3))

    # across the wrap: 0xFFFFFFFE and 0x00000002 are before 0x00000003
    case.range_done(0xFFFFFFFE)
    limit = wait_job(3, 0x00000003, 0xA4)
    case.idle(50)
    case.read("STATUS")
    case.range_done(0x00000002)
    case.idle(50)
    case.read("STATUS")
    case.range_done(0x00000003)
    case.sync(limit)

    # and 0xFFFFFFF0 is before 0x00000003
    case.sync(wait_job(4, 0xFFFFFFF0, 0xA5))
    case.finish()
    return case


def frame_range_active(name, seed, build):
    """range_active low clears LAST_FRAME valid and drops strobes; no start on an old number."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    # the strobe is taken only while range_active stays high in the next cycle
    case.range_done(FRAME + 1)
    case.idle(4)
    case.range_active(0)
    case.idle(5)
    case.read("STATUS")
    small_job(case, rng, 0xB1, wait=1, frame=FRAME)
    case.idle(50)
    case.read("STATUS")
    case.range_done(FRAME + 1)                      # lost while range_active is low
    case.idle(20)
    case.range_active(1)
    case.idle(50)
    case.read("STATUS")
    case.read("LAST_FRAME")
    case.range_done(FRAME)
    case.sync(4 * case.job_time())

    # a strobe in the first cycle of a range reset is lost
    case.range_active(0)
    case.range_done(FRAME + 5)
    case.idle(3)
    case.range_active(1)
    case.idle(10)
    case.read("STATUS")
    plain_job(case, rng, chirps=16, log2nd=4, rows=8, offset=0, job_id=0xB2, wait=1,
              frame=FRAME + 5, win=False, cube=CUBE_B, row_base=ROWS_B, power_base=POWER_B)
    case.idle(50)
    case.read("STATUS")
    case.range_done(FRAME + 5)
    case.sync(4 * case.job_time())
    case.finish()
    return case


def frame_window_busy(name, seed, build):
    """Window writes to a bank in use are refused; the other bank takes them."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    plain_job(case, rng, chirps=32, log2nd=5, rows=150, offset=0, job_id=0xC1)
    case.idle(400)
    case.read("STATUS")
    case.write("WIN_ADDR", 5)
    case.write("WIN_DATA", 0x1234)
    case.read("WIN_ADDR")
    case.write("WIN_ADDR", (1 << 12) | 511)
    case.write("WIN_DATA", 0x2345)
    case.read("WIN_ADDR")
    case.sync(4 * case.job_time())
    case.read("STATUS")
    # the same window again, now accepted, then a second job on it
    values, ideal = hann_window(32)
    case.load_window(0, values, ideal)
    case.stage(rows=20, row_base=ROWS_B, power_base=POWER_B)
    case.push(0xC2)
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Registers
# ============================================================================

def frame_regs(name, seed, build):
    case = FrameCase(name, seed, build)
    for reg in ("ID", "BUILD", "CTRL", "STATUS", "LAST_FRAME", "IRQ_STATUS", "IRQ_ENABLE",
                "CPL_JOB", "CPL_FRAME", "CPL_ROWS", "CPL_ERRORS", "ERR_HEAD", "ERR_DETAIL",
                "ERR_STATUS", "WIN_ADDR", "WIN_DATA", "JOB_PUSH", "CPL_POP", "ERR_POP"):
        case.read(reg)
    case.read_counters()
    for reg in ("JOB_CUBE_BASE", "JOB_CHIRP_STRIDE", "JOB_CHAN_STRIDE", "JOB_FRAME",
                "JOB_EXPECT", "JOB_SIZE", "JOB_BINS", "JOB_MODE", "JOB_ROW_BASE",
                "JOB_ROW_STRIDE", "JOB_POWER_BASE", "JOB_POWER_STRIDE", "JOB_SLOTS0",
                "JOB_SLOTS1"):
        case.read(reg)
        case.write(reg, 0xFFFFFFC0)
        case.read(reg)
        case.write(reg, 0x5A5A5A40)
        case.read(reg)
    case.write("IRQ_ENABLE", 0xFFFFFFFF)
    case.read("IRQ_ENABLE")
    case.write("IRQ_ENABLE", 0)
    # read-only and unmapped
    for addr in (0x000, 0x004, 0x00C, 0x010, 0x080, 0x0AC, 0x0C0, 0x0E0, 0x01C, 0x07C,
                 0x0B0, 0x108, 0xFFC):
        case.write(addr, 0x12345678)
    for addr in (0x01C, 0x07C, 0x0B0, 0x108, 0xFFC):
        case.read(addr)
    case.read("ID")
    case.read("CNT_JOB_REFUSED")
    # pops on empty queues are refused
    case.write("CPL_POP", 0)
    case.write("ERR_POP", 0)
    case.write("IRQ_STATUS", 0x3F)
    # window address advances and wraps
    case.write("WIN_ADDR", 0x1FFE | 0xFFFFE000)
    case.read("WIN_ADDR")
    for v in range(3):
        case.write("WIN_DATA", 0x3FFFF - v)
        case.read("WIN_ADDR")
    case.write("WIN_ADDR", 0x10)
    case.write("WIN_DATA", 0xFFFFFFFF)
    case.read("WIN_ADDR")
    case.write("CTRL", 1)
    case.read("CNT_FLUSHED")
    case.read("STATUS")
    case.expect_irq()
    case.emit("end")
    return case


# ============================================================================
# Resets
# ============================================================================

def frame_reset(event, count):
    def make(name, seed, build):
        rng = np.random.default_rng(seed)
        case = FrameCase(name, seed, build)
        basic_setup(case)
        plain_job(case, rng, chirps=16, log2nd=4, rows=100, offset=0, push=False)
        staged = dict(case.staged)
        case.reset_at(event, count)
        case.push(0xD1)
        case.idle(case.job_time())
        case.reset_done(event, "after_reset")
        case.read("ID")
        case.read("STATUS")
        case.read("JOB_SIZE")
        case.read_counters()
        # the window banks keep their contents through reset
        basic_setup(case)
        case.stage(**staged)
        case.push(0xD2)
        case.sync(4 * case.job_time())
        case.finish()
        return case
    return make


def frame_reset_between(name, seed, build):
    """Reset between jobs, with a register access in the first cycle after it."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    case.range_done(FRAME)
    small_job(case, rng, 0xE1)
    case.sync(4 * case.job_time())
    staged = dict(case.staged)
    case.reset(7)
    case.read("ID")
    case.read("STATUS")
    case.read("LAST_FRAME")
    case.read("CNT_JOBS")
    case.read("CPL_JOB")
    case.read("IRQ_STATUS")
    case.read("JOB_ROW_BASE")
    case.reset(3)
    case.write("IRQ_ENABLE", 0x3F)
    case.read("IRQ_ENABLE")
    # LAST_FRAME's valid bit went with the reset: a WAIT job waits for a new strobe
    case.stage(**dict(staged, wait=1, row_base=ROWS_B, power_base=POWER_B))
    case.push(0xE2)
    case.idle(50)
    case.read("STATUS")
    case.range_done(FRAME)
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Throughput
# ============================================================================

def throughput_job(case, rng, job_id, row_base, power_base, push=True):
    chirps, log2nd, rows = 32, 5, 1024
    data = random_cube(rng, chirps, case.channels, rows + 4, bits_range=(10, 26))
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=4, bin_first=0,
              data=data, extra_bins=0, job_id=job_id, row_base=row_base, power_base=power_base,
              push=push)


def stalls(case, percent=20, latency=(32, 128)):
    for channel in ("ar", "r", "aw", "w", "b"):
        case.mem_stalls(channel, percent)
    case.read_latency(*latency)


def frame_throughput(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case)
    throughput_job(case, rng, 0xF1, ROWS_A, POWER_A, push=False)
    case.mark("job_start")
    case.push(0xF1)
    case.sync(2 * BUDGET)
    case.mark("job_done")
    case.figure(kind="cycles", start="job_start", stop="job_done", target=BUDGET,
                name="throughput_job_cycles")
    case.finish()
    return case


def frame_throughput_queue(name, seed, build):
    """Four throughput jobs pushed one every 439,910 cycles: none waits in the queue."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case)
    throughput_job(case, rng, 0xF1, ROWS_A, POWER_A, push=False)
    for index in range(4):
        case.stage(row_base=ROWS_A + index * 0x01000000, power_base=POWER_A + index * 0x100000,
                   irq=0)
        case.mark(f"push{index}")
        case.push(0xF1 + index)
        case.idle(BUDGET - 40)
        case.settle()
        case.mark(f"budget{index}")
        case.read("STATUS")
        case.figure(kind="cycles", start=f"push{index}", stop=f"budget{index}", target=BUDGET,
                    name=f"throughput_job{index}_cycles")
    case.read("CNT_JOB_REFUSED")
    case.finish()
    return case


def frame_short_bursts(name, seed, build):
    """M = 512, R = 64: one-beat bursts at a read latency of 100 cycles."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    case.read_latency(100, 100)
    chirps, log2nd, rows = 512, 9, 64
    data = random_cube(rng, chirps, case.channels, rows, bits_range=(6, 20))
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=0, data=data,
              extra_bins=0, push=False)
    case.mark("job_start")
    case.push(0xF8)
    case.sync(4 * job_cycles(build, chirps, rows, log2nd, 100))
    case.mark("job_done")
    case.figure(kind="cycles", start="job_start", stop="job_done", target=None,
                name="short_burst_job_cycles")
    case.finish()
    return case


# ============================================================================
# Stress
# ============================================================================

def frame_size_mix(name, seed, build):
    """Jobs back to back on falling and rising N_D, under random stalls."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=30, latency=(2, 150))
    values, ideal = hann_window(128)
    case.load_window(0, values, ideal)
    values, ideal = hann_window(20)
    case.load_window(1, values, ideal)
    plan = [(100, 9, 8, 0), (16, 4, 70, 1), (128, 7, 12, 0), (20, 5, 33, 1)]
    for index, (chirps, log2nd, rows, bank) in enumerate(plan):
        headers = {3: dict(frame=FRAME - 1)} if index == 2 else None
        plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=4 * index,
                  bin_first=index, win=False, win_bank=bank, cube=CUBE_A + index * 0x01000000,
                  row_base=ROWS_A + index * 0x01000000, power_base=POWER_A + index * 0x100000,
                  job_id=0x301 + index, cube_args=dict(headers=headers))
    case.sync(4 * 4 * case.job_time(150) + 4 * job_cycles(build, 100, 8, 9, 150))
    case.finish()
    return case


def frame_wrap(name, seed, build):
    """A cube, then rows, then power rows that wrap at 2^32, one job each."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    chirps, log2nd, rows = 16, 4, 20
    size = row_bytes(build, log2nd)
    channel_stride = 8 * 32
    chirp_stride = 64 + case.channels * channel_stride
    strides = dict(channel_stride=channel_stride, chirp_stride=chirp_stride)
    top = 1 << 32
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=8,
              cube=top - 5 * chirp_stride - 0x40, cube_args=strides, extra_bins=4,
              low_bits=False, job_id=0x501, **strides)
    case.sync(4 * case.job_time())
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=8, win=False,
              cube=CUBE_B, row_base=top - 3 * size - 0x40, power_base=POWER_B, job_id=0x502)
    case.sync(4 * case.job_time())
    case.stage(row_base=ROWS_B, power_base=top - 2 * 4 * (1 << log2nd) - 0x20)
    case.push(0x503)
    case.sync(4 * case.job_time())
    case.finish()
    return case


def frame_log_full(name, seed, build):
    """Header read errors on 20 chirps: the error log fills and loses records."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    layout = plain_job(case, rng, chirps=20, log2nd=5, rows=6, offset=0, push=False)
    case.read_error(CUBE_A, CUBE_A + 20 * layout["chirp_stride"])
    case.push(0x401)
    case.sync(4 * case.job_time())
    case.read("ERR_STATUS")
    case.read("IRQ_STATUS")
    case.read("CNT_LOG_LOST")
    case.drain_log(16)
    case.read("ERR_STATUS")
    case.write("IRQ_STATUS", 1 << 2)
    case.read("ERR_STATUS")
    case.read("IRQ_STATUS")
    case.finish()
    return case


def frame_random(name, seed, build):
    """Jobs of random shape, one at a time: missing chirps, errors, WAIT and illegal jobs."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=int(rng.integers(0, 40)), latency=(2, int(rng.integers(2, 160))))
    for bank in (0, 1):
        values = rng.integers(0, 1 << 18, 512)
        case.load_window(bank, values, values / 2.0 ** F.DWIN_FRAC)
    frame = int(rng.integers(0, 1 << 32))
    case.range_done(frame)
    for index in range(6):
        chirps = int(rng.integers(1, 65))
        log2nd = int(rng.integers(max(4, (chirps - 1).bit_length()), 8))
        rows = int(rng.integers(1, 90))
        offset = 4 * int(rng.integers(0, 8))
        count = offset + rows + int(rng.integers(0, 9))
        frame = (frame + 1) & F.MASK32
        headers = {}
        for k in range(chirps):
            roll = rng.random()
            if roll < 0.04:
                headers[k] = dict(frame=frame - 1)
            elif roll < 0.06:
                headers[k] = dict(count=offset + rows - 1)
            elif roll < 0.08:
                headers[k] = dict(samples=555)
        data = random_cube(rng, chirps, case.channels, count,
                           bits_range=(0, int(rng.integers(4, 32))), exp_range=(-16, 6))
        cube = CUBE_A + index * 0x00800000
        layout = case.add_cube(rng, cube, frame, chirps, data[0], data[1], data[2], profile=3,
                               log2n=11, samples=2000, bin_first=index * 7,
                               channel_stride=32 * (-(-count // 4) + int(rng.integers(0, 3))),
                               headers=headers)
        fields = dict(cube_base=cube, chirp_stride=layout["chirp_stride"],
                      channel_stride=layout["channel_stride"], frame=frame, profile=3, log2n=11,
                      samples=2000, bin_first=index * 7, chirps=chirps, log2nd=log2nd,
                      offset=offset, rows=rows, mode=0, slots=0, log2b=0,
                      win_bank=int(rng.integers(0, 2)), wait=int(rng.random() < 0.3), irq=1,
                      row_base=ROWS_A + index * 0x00800000,
                      row_stride=row_bytes(build, log2nd) + 32 * int(rng.integers(0, 3)),
                      power_base=POWER_A + index * 0x00100000,
                      power_stride=4 * (1 << log2nd) + 32 * int(rng.integers(0, 3)))
        if rng.random() < 0.15:
            fields.update(rng.choice([dict(offset=offset + 2), dict(rows=0), dict(mode=2),
                                      dict(log2nd=10)]))
        if rng.random() < 0.3:
            chirp = int(rng.integers(0, chirps))
            at = cube + chirp * layout["chirp_stride"] + 64 * int(rng.random() < 0.5)
            case.read_error(at, at + 32)
        case.stage(**fields)
        case.push(0x600 + index)
        if fields["wait"]:
            case.idle(30)
            case.range_done(frame)
        case.idle(30)
        case.sync(4 * job_cycles(build, chirps, rows, log2nd, 160))
    case.finish()
    return case


# ============================================================================
# TDM and DDMA jobs
# ============================================================================

# The virtual array assumed by the angle checks: receivers at one spacing apart,
# half a wavelength, and transmitter x at x C spacings, so virtual channel
# v = x C + c sits at v spacings and a target at angle theta advances its phase
# by pi sin(theta) from one virtual channel to the next.
SQNR_TARGET = 70.0
STEP_TOLERANCE = 10.0 ** (-SQNR_TARGET / 20)


def array_step(degrees):
    return float(np.pi * np.sin(np.radians(degrees)))


def coded_row_bytes(build, mode, slots, log2b, log2nd):
    channels = F.FRAME_BUILDS[build]["channels"]
    cells = (1 << log2nd) >> log2b if mode == F.MODE_DDMA else 1 << log2nd
    return F.ROW_HEADER_BYTES + 8 * slots * channels * cells, 32 * -(-cells // 8)


def scene_cube(rng, *, mode, slots, log2b, slot_tx, chirps, channels, count, targets,
               noise=2.0 ** 4, zero_bins=(), exp_range=(-6, 2), spurs=(), impulses=()):
    """Targets on their range bins, on per-chirp exponents.

    A target is (bin, doppler, degrees, amplitude): doppler in bins of the job's own
    Doppler FFT (the slot FFT in TDM mode, code 0's bin in DDMA mode), may be fractional.
    A spur is (bin, channel, doppler, amplitude), a tone of one channel with no code.
    An impulse is (bin, amplitudes): the bin holds chirp 0 alone, one complex amplitude a
    channel, so that every Doppler bin of every channel carries the same power.
    """
    fft_size = {F.MODE_TDM: chirps // slots, F.MODE_DDMA: chirps}[mode]
    k = np.arange(chirps)[:, None]
    c = np.arange(channels)[None, :]
    signal = np.zeros((chirps, channels, count), dtype=np.complex128)
    table = np.array(slot_tx[:slots])
    for index, (where, doppler, degrees, amplitude) in enumerate(targets):
        step = array_step(degrees)
        start = 2 * np.pi * rng.random()
        if mode == F.MODE_TDM:
            per_chirp = doppler / (fft_size * slots)
            space = step * (table[k % slots] * channels + c)
            wave = np.exp(1j * (2 * np.pi * per_chirp * k + space + start))
        else:
            per_chirp = doppler / fft_size
            wave = np.zeros((chirps, channels), dtype=np.complex128)
            for t in range(slots):
                code = 2 * np.pi * t * k / (1 << log2b)
                wave += np.exp(1j * (2 * np.pi * per_chirp * k + code
                                     + step * (table[t] * channels + c) + start))
        signal[:, :, where] += amplitude * wave
    for where, channel, doppler, amplitude in spurs:
        signal[:, channel, where] += amplitude * np.exp(2j * np.pi * doppler / chirps
                                                        * np.arange(chirps))
    signal += noise * (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape))
    signal[:, :, list(zero_bins)] = 0
    for where, amplitudes in impulses:
        signal[:, :, where] = 0
        signal[0, :, where] = amplitudes
    e_out = rng.integers(exp_range[0], exp_range[1] + 1, chirps)
    scale = 2.0 ** -e_out[:, None, None]
    limit = 2.0 ** 31 - 1
    data_i = np.clip(np.round(signal.real * scale), -limit, limit).astype(np.int64)
    data_q = np.clip(np.round(signal.imag * scale), -limit, limit).astype(np.int64)
    return data_i, data_q, e_out


def coded_job(case, rng, *, mode, slots, log2b=0, slot_tx=None, log2nd, rows, targets,
              offset=4, bin_first=2, extra_bins=3, zero_rows=(), headers=None, noise=2.0 ** 4,
              spurs=(), impulses=(), **job):
    """Scene, window and staging of one TDM or DDMA job, pushed."""
    nd = 1 << log2nd
    chirps = nd * slots if mode == F.MODE_TDM else nd
    chirps = job.pop("chirps", chirps)
    table = tuple(slot_tx) if slot_tx is not None else case.staged.get("slot_tx", F.SLOT_TX_RESET)
    count = offset + rows + extra_bins
    bins = [(offset + row, doppler, degrees, amplitude)
            for row, doppler, degrees, amplitude in targets]
    data = scene_cube(rng, mode=mode, slots=slots, log2b=log2b, slot_tx=table, chirps=chirps,
                      channels=case.channels, count=count, targets=bins, noise=noise,
                      zero_bins=[offset + row for row in zero_rows],
                      spurs=[(offset + row, *rest) for row, *rest in spurs],
                      impulses=[(offset + row, amplitudes) for row, amplitudes in impulses])
    row_stride, power_stride = coded_row_bytes(case.build, mode, slots, log2b, log2nd)
    fields = dict(mode=mode, slots=slots, log2b=log2b, row_stride=row_stride,
                  power_stride=power_stride, win=hann_window(chirps // slots if mode == F.MODE_TDM
                                                             else chirps))
    if slot_tx is not None:
        fields["slot_tx"] = table
    fields.update(job)
    plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=offset,
              bin_first=bin_first, data=data, extra_bins=extra_bins,
              cube_args=dict(headers=headers), **fields)
    return chirps


def on_bin(targets):
    """Rows and cells of the single on-bin targets, with the phase step they give."""
    rows = {}
    for row, doppler, degrees, _ in targets:
        rows.setdefault(row, []).append((doppler, degrees))
    return [(row, int(doppler), degrees) for row, items in sorted(rows.items())
            if len(items) == 1 for doppler, degrees in items if doppler == int(doppler)]


def tdm_figures(case, job, targets, nd, prefix, whole=True):
    cells = [(row, int(round(doppler)) % nd) for row, doppler, _, _ in targets]
    case.figure(kind="cell_sqnr", job=job, cells=cells, target=SQNR_TARGET,
                name=f"{prefix}_slot_words_sqnr_db")
    steps = [(row, doppler % nd, array_step(degrees)) for row, doppler, degrees in on_bin(targets)]
    case.figure(kind="array_step", job=job, cells=steps, target=STEP_TOLERANCE,
                name=f"{prefix}_array_step_error")
    if whole:
        case.figure(kind="sqnr", job=job, target=None, name=f"{prefix}_sqnr_db")


def ddma_figures(case, job, targets, nd, log2b, prefix, whole=True, step_target=STEP_TOLERANCE):
    width = nd >> log2b
    rows = {}
    for row, doppler, _, _ in targets:
        rows.setdefault(row, []).append(doppler)
    truth = []
    for row, doppler, _, _ in targets:
        near = int(round(doppler)) % nd
        cells = [int(round(d)) % nd % width for d in rows[row]]
        if cells.count(near % width) == 1:
            truth.append((row, near % width, near // width))
    case.figure(kind="band_model", job=job, name=f"{prefix}_band_model")
    case.figure(kind="band_match", job=job, cells=truth, name=f"{prefix}_band_true")
    case.figure(kind="cell_sqnr", job=job, cells=[(row, cell) for row, cell, _ in truth],
                target=SQNR_TARGET, name=f"{prefix}_code_words_sqnr_db")
    steps = [(row, doppler % width, array_step(degrees))
             for row, doppler, degrees in on_bin(targets)]
    case.figure(kind="array_step", job=job, cells=steps, target=step_target,
                name=f"{prefix}_array_step_error")
    if whole:
        case.figure(kind="sqnr", job=job, target=None, name=f"{prefix}_sqnr_db")


def missing_headers(chirps):
    """Stale and misnumbered headers on chosen chirps, so that they are missing."""
    return {k: (dict(frame=FRAME - 1) if index % 2 == 0 else dict(chirp=k ^ 1))
            for index, k in enumerate(chirps)}


# Rows: (row, Doppler bin of the slot FFT, angle in degrees, amplitude)
TDM3_TARGETS = [
    (0, 5, 20.0, 2.0 ** 20), (1, -20, -35.0, 2.0 ** 19), (2, 33.4, 10.0, 2.0 ** 19),
    (2, -47, -25.0, 2.0 ** 18), (3, -64, 50.0, 2.0 ** 19), (5, 12.5, 0.0, 2.0 ** 18),
    (6, 0, 65.0, 2.0 ** 19), (7, 50, -70.0, 2.0 ** 17),
]
TDM12_TARGETS = [
    (0, 3, 15.0, 2.0 ** 19), (1, -7, -40.0, 2.0 ** 18), (2, 15, 5.0, 2.0 ** 19),
    (3, -16, 60.0, 2.0 ** 18), (3, 6.5, -10.0, 2.0 ** 16), (5, 9.5, 30.0, 2.0 ** 18),
    (4, 0, -55.0, 2.0 ** 19),
]


def frame_tdm(slots, log2nd, targets, missing, table_seed=None, rows=8):
    def make(name, seed, build):
        rng = np.random.default_rng(seed)
        case = FrameCase(name, seed, build)
        basic_setup(case)
        stalls(case, percent=15, latency=(2, 80))
        slot_tx = None
        if table_seed is not None:
            slot_tx = tuple(int(x) for x in np.random.default_rng(table_seed).permutation(slots))
        coded_job(case, rng, mode=F.MODE_TDM, slots=slots, slot_tx=slot_tx, log2nd=log2nd,
                  rows=rows, targets=targets, headers=missing_headers(missing), job_id=0x701)
        case.sync(4 * case.job_time(80))
        tdm_figures(case, 0, targets, 1 << log2nd, "tdm")
        case.finish()
        return case
    return make


TDM1_TARGETS = [
    (0, 4, 0.0, 2.0 ** 19), (2, -9, 0.0, 2.0 ** 18), (5, 13.5, 0.0, 2.0 ** 18),
    (6, 0, 0.0, 2.0 ** 17),
]


def frame_tdm1(name, seed, build):
    """TDM with one slot, M_s = 40 on N_D = 64, so that the last 24 samples of every block
    are padding."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=15, latency=(2, 80))
    coded_job(case, rng, mode=F.MODE_TDM, slots=1, slot_tx=(0,), log2nd=6, rows=8, chirps=40,
              targets=TDM1_TARGETS, job_id=0x711)
    case.sync(4 * case.job_time(80))
    case.finish()
    return case


DDMA8_TARGETS = [
    (0, 3, 25.0, 2.0 ** 19), (1, 13, -30.0, 2.0 ** 19), (2, 22.3, 5.0, 2.0 ** 18),
    (3, 29, 40.0, 2.0 ** 19), (3, 44, -15.0, 2.0 ** 18), (5, 38, -60.0, 2.0 ** 19),
    (6, 50, 10.0, 2.0 ** 17), (7, 63, 70.0, 2.0 ** 19), (9, 10, 0.0, 2.0 ** 18),
    (9, 26, 30.0, 2.0 ** 18),
]
DDMA16_TARGETS = [
    (0, 0, -20.0, 2.0 ** 18), (1, 17, 35.0, 2.0 ** 18), (2, 30.4, -5.0, 2.0 ** 17),
    (3, 41, 55.0, 2.0 ** 18), (3, 22, -45.0, 2.0 ** 17), (5, 57, 15.0, 2.0 ** 18),
    (6, 63, -65.0, 2.0 ** 18),
]
DDMA_W1_TARGETS = [(0, 5, 20.0, 2.0 ** 18), (2, 14, -30.0, 2.0 ** 18)]


def frame_ddma8(name, seed, build):
    """T = 4, B = 8, N_D = 64: targets over all 64 bins, a pair in one cell, a zero row.

    Row 6 also holds a spur of one channel in an empty band of its target's cell. Its
    largest component passes every chosen word's, and its power is below one band's of
    the target, so the row peak comes from a band that the cell does not take.
    """
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=15, latency=(2, 80))
    coded_job(case, rng, mode=F.MODE_DDMA, slots=4, log2b=3, slot_tx=(2, 0, 3, 1), log2nd=6,
              rows=10, targets=DDMA8_TARGETS, zero_rows=(8,), headers=missing_headers([9]),
              spurs=[(6, 1, 26, 1.5 * 2.0 ** 17)],
              job_id=0x801)
    case.sync(4 * case.job_time(80))
    # The missing chirp breaks the codes' orthogonality, so the phase step is reported only
    ddma_figures(case, 0, DDMA8_TARGETS, 64, 3, "ddma", step_target=None)
    case.finish()
    return case


def frame_ddma16(name, seed, build):
    """T = 12, B = 16: N_D = 64 (W = 4), then N_D = 16 (W = 1) back to back, zero and
    noise rows."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=15, latency=(2, 80))
    slot_tx = tuple(int(x) for x in np.random.default_rng(16).permutation(12))
    coded_job(case, rng, mode=F.MODE_DDMA, slots=12, log2b=4, slot_tx=slot_tx, log2nd=6, rows=8,
              targets=DDMA16_TARGETS, zero_rows=(7,), job_id=0x811)
    limit = 4 * case.job_time(80)
    coded_job(case, rng, mode=F.MODE_DDMA, slots=12, log2b=4, log2nd=4, rows=4,
              targets=DDMA_W1_TARGETS, zero_rows=(1,), win_bank=1, cube=CUBE_B,
              win=rect_window(16),
              row_base=ROWS_B, power_base=POWER_B, job_id=0x812)
    case.sync(limit + 4 * case.job_time(80))
    ddma_figures(case, 0, DDMA16_TARGETS, 64, 4, "ddma_w4")
    ddma_figures(case, 1, DDMA_W1_TARGETS, 16, 4, "ddma_w1")
    case.finish()
    return case


# Jobs of the tie case: (T, LOG2B, LOG2ND, targets, zero rows, impulse rows, rows). The
# job of W = 1 takes a rectangular window, because the Hann window spreads every code
# into the bins of its neighbours.
TIE_JOBS = [
    (4, 3, 6, [(0, 19, 30.0, 2.0 ** 19), (5, 44, -20.0, 2.0 ** 18)], (1, 3),
     [(2, 2.0 ** 17 * (1 + 0.5j)), (4, [2.0 ** 16] + [0] * 15), (6, "ramp")], 8),
    (12, 4, 4, [(0, 3, 10.0, 2.0 ** 18)], (1, 3), [(2, 2.0 ** 18 * (0.3 - 1j))], 4),
    (3, 2, 6, [(1, 41, 45.0, 2.0 ** 19)], (2,), [(0, "ramp"), (3, -2.0 ** 17 * 1j)], 4),
]


def impulse_amplitudes(spec, channels):
    """Amplitudes of an impulse row on the build's channels."""
    if isinstance(spec, str):
        return 2.0 ** 15 * (np.arange(channels) + 1) * np.exp(0.7j * np.arange(channels))
    if np.ndim(spec):
        return np.asarray(spec[:channels], dtype=np.complex128)
    return np.full(channels, spec, dtype=np.complex128)


def frame_ddma_tie(name, seed, build):
    """Rows whose bands all hold equal power: zero rows, rows that hold chirp 0 alone
    (a flat spectrum in every channel) and a job whose chirps are all missing.

    The checker keeps one float window a bank, so the jobs of a bank share N_D.
    """
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=15, latency=(2, 80))
    places = [(CUBE_A, ROWS_A, POWER_A), (CUBE_B, ROWS_B, POWER_B),
              (CUBE_C, ROWS_A + 0x04000000, POWER_A + 0x04000000),
              (CUBE_C + 0x02000000, ROWS_B + 0x04000000, POWER_B + 0x04000000)]
    for index, (slots, log2b, log2nd, targets, zero_rows, impulses, rows) in enumerate(TIE_JOBS):
        cube, row_base, power_base = places[index]
        table = tuple(int(x) for x in rng.permutation(slots))
        coded_job(case, rng, mode=F.MODE_DDMA, slots=slots, log2b=log2b, slot_tx=table,
                  log2nd=log2nd, rows=rows, targets=targets, zero_rows=zero_rows,
                  impulses=[(row, impulse_amplitudes(spec, case.channels))
                            for row, spec in impulses],
                  win_bank=index & 1, win=rect_window(16) if log2nd - log2b == 0 else None,
                  cube=cube, row_base=row_base, power_base=power_base, job_id=0x830 + index)
        case.sync(4 * case.job_time(80))
        ties = sorted(list(zero_rows) + [row for row, _ in impulses])
        case.figure(kind="band_tie", job=index, rows=ties, name=f"job{index}_band_tie")
        ddma_figures(case, index, targets, 1 << log2nd, log2b, f"job{index}", whole=False)

    # every chirp missing: zero rows with exponent 0
    cube, row_base, power_base = places[3]
    coded_job(case, rng, mode=F.MODE_DDMA, slots=2, log2b=2, slot_tx=(1, 0), log2nd=4, rows=3,
              targets=[], headers=missing_headers(range(16)), win_bank=1, win=rect_window(16),
              cube=cube, row_base=row_base, power_base=power_base, job_id=0x83F)
    case.sync(4 * case.job_time(80))
    case.figure(kind="band_tie", job=3, rows=[0, 1, 2], name="job3_band_tie")
    case.figure(kind="band_model", job=3, name="job3_band_model")
    case.finish()
    return case


TDM_SQNR_TARGETS = [(row, doppler, degrees, 2.0 ** 20) for row, (doppler, degrees) in
                    enumerate([(11, 30.0), (-3, -20.0), (27.5, 45.0), (-31, -10.0),
                               (0, 60.0), (19, -50.0), (-12.3, 5.0), (6, 0.0)])]
DDMA_SQNR_TARGETS = [(row, doppler, degrees, 2.0 ** 19) for row, (doppler, degrees) in
                     enumerate([(11, 30.0), (61, -20.0), (27.5, 45.0), (33, -10.0),
                                (0, 60.0), (19, -50.0), (52.3, 5.0), (6, 0.0)])]


def frame_tdm_sqnr(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    coded_job(case, rng, mode=F.MODE_TDM, slots=4, log2nd=6, rows=8, targets=TDM_SQNR_TARGETS,
              slot_tx=(1, 3, 0, 2), job_id=0x721)
    case.sync(4 * case.job_time())
    case.figure(kind="sqnr", job=0, target=SQNR_TARGET, name="tdm_sqnr_db")
    tdm_figures(case, 0, TDM_SQNR_TARGETS, 64, "tdm_cells", whole=False)
    case.finish()
    return case


def frame_ddma_sqnr(name, seed, build):
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    coded_job(case, rng, mode=F.MODE_DDMA, slots=4, log2b=3, log2nd=6, rows=8,
              targets=DDMA_SQNR_TARGETS, slot_tx=(3, 1, 0, 2), job_id=0x821)
    case.sync(4 * case.job_time())
    case.figure(kind="sqnr", job=0, target=SQNR_TARGET, name="ddma_sqnr_db")
    ddma_figures(case, 0, DDMA_SQNR_TARGETS, 64, 3, "ddma_cells", whole=False)
    case.finish()
    return case


# Each alone makes the job fail one check. The base job is TDM, T = 4, M = 64, N_D = 16.
MODE_ILLEGAL = [
    dict(chirps=62),                                         # CHIRPS, M not a multiple of T
    dict(chirps=68),                                         # CHIRPS, M / T > N_D
    dict(chirps=0),                                          # CHIRPS
    dict(mode=2, log2b=3, chirps=15),                        # CHIRPS, DDMA M != N_D
    dict(mode=2, log2b=3, chirps=32),
    dict(mode=2, slots=0, log2b=3, chirps=16),               # SLOTS, T = 0
    dict(mode=2, slots=13, log2b=4, chirps=16),              # SLOTS, T = 13
    dict(mode=2, slots=15, log2b=4, chirps=16),
    dict(slots=0, chirps=16),                                # SLOTS, TDM T = 0
    dict(slots=13, chirps=16),                               # SLOTS, TDM T = 13
    dict(slots=0, chirps=0),                                 # SLOTS, CHIRPS for M = 0
    dict(slots=15, chirps=0),
    dict(slots=15, chirps=16, log2nd=6),                     # SLOTS, WORDS on T as written
    dict(mode=2, slots=1, log2b=0, chirps=16),               # SLOTS, LOG2B = 0
    dict(mode=2, slots=2, log2b=5, chirps=16),               # SLOTS, LOG2B = 5
    dict(mode=2, slots=3, log2b=7, chirps=16),
    dict(mode=2, slots=8, log2b=3, chirps=16),               # SLOTS, T = B
    dict(mode=2, slots=2, log2b=1, chirps=16),
    dict(mode=2, slots=12, log2b=3, chirps=16),              # SLOTS, T > B
    dict(slot_tx=(0, 1, 1, 3)),                              # SLOTS, a repeat
    dict(slot_tx=(3, 2, 1, 3)),
    dict(mode=2, log2b=3, chirps=16, slot_tx=(2, 0, 2, 1)),
    dict(slot_tx=(0, 1, 2, 4)),                              # SLOTS, an entry >= T
    dict(mode=2, log2b=3, chirps=16, slot_tx=(0, 1, 2, 15)),
    dict(slots=12, chirps=192, slot_tx=tuple(range(11)) + (12,)),
    dict(mode=3, chirps=16, log2b=3),                        # MODE
    dict(slots=12, chirps=192, log2nd=6),                    # WORDS, N_D x T x C
    dict(slots=3, chirps=48, log2nd=8),
    dict(mode=3, chirps=16, log2b=3, offset=2, rows=0),      # MODE, ROWS, OFFSET
    dict(chirps=62, slot_tx=(0, 0, 1, 2), rows=2049),        # CHIRPS, ROWS, SLOTS
]


def frame_mode_reject(name, seed, build):
    """Every TDM and DDMA rejection cause with no memory access, then two legal jobs."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    base = dict(mode=1, slots=4, log2b=0, chirps=64, log2nd=4, rows=4, offset=4,
                slot_tx=F.SLOT_TX_RESET)
    plain_job(case, rng, push=False, win=hann_window(16), **base)
    for index, bad in enumerate(MODE_ILLEGAL):
        case.stage(**dict(base, **bad))
        case.push(0x900 + index)
        case.idle(40)
        case.sync()
        case.drain_completions(1)
        case.drain_log()
        case.read("IRQ_STATUS")
        case.write("IRQ_STATUS", 0x3F)

    # slot entries past T - 1 are not checked, and a plain job ignores T, LOG2B and the table
    table = (3, 0, 2, 1, 3, 3, 15, 15, 0, 0, 14, 13)
    row_stride, power_stride = coded_row_bytes(build, F.MODE_TDM, 4, 0, 4)
    case.stage(**dict(base, slot_tx=table, row_stride=row_stride, power_stride=power_stride))
    case.push(0x9F0)
    case.sync(4 * case.job_time())
    case.stage(mode=0, slots=15, log2b=7, chirps=16, slot_tx=(5,) * 12, row_base=ROWS_B,
               power_base=POWER_B, row_stride=row_bytes(build, 4), power_stride=64)
    case.push(0x9F1)
    case.sync(4 * case.job_time())
    case.finish()
    return case


# ============================================================================
# Mode changes
# ============================================================================

MODE_CHANGE_TDM_TARGETS = [
    (0, 7, 25.0, 2.0 ** 19), (3, -11, -40.0, 2.0 ** 20), (9, 4.5, 10.0, 2.0 ** 18),
    (17, 0, 55.0, 2.0 ** 19), (25, -16, -5.0, 2.0 ** 19),
]
MODE_CHANGE_DDMA_TARGETS = [
    (1, 3, 30.0, 2.0 ** 19), (6, 21, -20.0, 2.0 ** 19), (6, 50, 45.0, 2.0 ** 18),
    (14, 37.4, 0.0, 2.0 ** 18), (30, 62, -60.0, 2.0 ** 19),
]


def frame_mode_change(name, seed, build):
    """Plain, TDM, DDMA and plain jobs queued at once, each starting while the one before
    it drains, on other N_D, T, B, slot tables and window banks."""
    rng = np.random.default_rng(seed)
    case = FrameCase(name, seed, build)
    basic_setup(case)
    stalls(case, percent=20, latency=(2, 100))

    # Both banks are loaded first, because a bank takes no write while a job uses it
    values, ideal = hann_window(100)
    case.load_window(0, values, ideal)
    values, ideal = hann_window(24)
    case.load_window(1, values, ideal)
    limit = 0

    # plain, N_D = 128
    plain_job(case, rng, chirps=100, log2nd=7, rows=24, bin_first=6, offset=8, win=False,
              cube=CUBE_A, row_base=ROWS_A, power_base=POWER_A, job_id=0xA01)
    limit += case.job_time(100)

    # TDM, T = 3, M_s = 24 on N_D = 32, one chirp missing
    coded_job(case, rng, mode=F.MODE_TDM, slots=3, slot_tx=(2, 0, 1), log2nd=5, rows=30,
              chirps=72, targets=MODE_CHANGE_TDM_TARGETS, headers=missing_headers([40]),
              offset=12, bin_first=3, win=False, win_bank=1, cube=CUBE_B, row_base=ROWS_B,
              power_base=POWER_B, job_id=0xA02)
    limit += case.job_time(100)

    # DDMA, T = 6, B = 8, W = 8
    coded_job(case, rng, mode=F.MODE_DDMA, slots=6, log2b=3, slot_tx=(4, 1, 5, 0, 3, 2),
              log2nd=6, rows=40, targets=MODE_CHANGE_DDMA_TARGETS, offset=0, bin_first=9,
              win=False, win_bank=0, cube=CUBE_C, row_base=ROWS_A + 0x04000000,
              power_base=POWER_A + 0x04000000, job_id=0xA03)
    limit += case.job_time(100)

    # plain, N_D = 16, with the DDMA job's T, LOG2B and slot table left staged
    plain_job(case, rng, chirps=16, log2nd=4, rows=60, bin_first=1, offset=4, win=False,
              win_bank=1, slots=6, log2b=3, cube=CUBE_A + 0x02000000,
              row_base=ROWS_B + 0x04000000, power_base=POWER_B + 0x04000000, job_id=0xA04)
    limit += case.job_time(100)

    case.sync(4 * limit)
    case.figure(kind="overlap", jobs=4, name="jobs_started_in_drain")
    case.finish()
    return case


# ============================================================================
# TDM and DDMA throughput
# ============================================================================

TDM_BUDGET = 879821


def coded_throughput(mode, budget):
    """The budget job of a mode, under stalls and long read latency. The small build runs
    it on its own four channels against the same frame budget."""
    def make(name, seed, build):
        rng = np.random.default_rng(seed)
        case = FrameCase(name, seed, build)
        basic_setup(case)
        stalls(case)
        if mode == F.MODE_TDM:
            slots, log2b, chirps, log2nd, slot_tx = 4, 0, 64, 4, (1, 3, 0, 2)
        else:
            slots, log2b, chirps, log2nd, slot_tx = 4, 3, 32, 5, (2, 0, 3, 1)
        rows = 1024
        row_stride, power_stride = coded_row_bytes(build, mode, slots, log2b, log2nd)
        data = random_cube(rng, chirps, case.channels, rows + 4, bits_range=(10, 26))
        plain_job(case, rng, chirps=chirps, log2nd=log2nd, rows=rows, offset=4, bin_first=0,
                  data=data, extra_bins=0, win=hann_window(chirps // slots if mode == F.MODE_TDM
                                                           else chirps),
                  mode=mode, slots=slots, log2b=log2b, slot_tx=slot_tx, row_stride=row_stride,
                  power_stride=power_stride, push=False)
        case.mark("job_start")
        case.push(0xF9 if mode == F.MODE_TDM else 0xFA)
        case.sync(2 * budget)
        case.mark("job_done")
        case.figure(kind="cycles", start="job_start", stop="job_done", target=budget,
                    name=f"{'tdm' if mode == F.MODE_TDM else 'ddma'}_throughput_job_cycles")
        case.finish()
        return case
    return make


# ============================================================================
# Case table
# ============================================================================

CASES = {
    "frame_top_regs": frame_regs,
    "frame_top_m16": plain_sizes(16, 4, 37, bin_first=5, offset=8, wide=True),
    "frame_top_m32": plain_sizes(32, 6, 100, bin_first=100, offset=12),
    "frame_top_m64": plain_sizes(64, 6, 70, bin_first=1, offset=64),
    "frame_top_m128": plain_sizes(128, 7, 20, bin_first=700, offset=4, stall=True),
    "frame_top_m512": plain_sizes(512, 9, 8, bin_first=2, offset=0, stall=True, b_stall=95),
    "frame_top_r1": plain_sizes(3, 4, 1, bin_first=9, offset=20),
    "frame_top_rows_max": frame_rows_max,
    "frame_top_two_jobs": frame_two_jobs,
    "frame_top_sqnr": frame_sqnr,
    "frame_top_power_full": frame_power_full,
    "frame_top_near_reflector": frame_near_reflector,
    "frame_top_thermal": frame_thermal,
    "frame_top_missing": frame_missing,
    "frame_top_all_missing": frame_all_missing,
    "frame_top_illegal": frame_illegal,
    "frame_top_offset_reject": frame_offset_reject,
    "frame_top_read_error": frame_read_error,
    "frame_top_write_error": frame_write_error,
    "frame_top_job_queue_full": frame_job_queue_full,
    "frame_top_cpl_full": frame_cpl_full,
    "frame_top_flush": frame_flush,
    "frame_top_order": frame_order,
    "frame_top_wait": frame_wait,
    "frame_top_range_active": frame_range_active,
    "frame_top_window_busy": frame_window_busy,
    "frame_top_reset_read": frame_reset("r", 45),
    "frame_top_reset_write": frame_reset("w", 20),
    "frame_top_reset_between": frame_reset_between,
    "frame_top_size_mix": frame_size_mix,
    "frame_top_wrap": frame_wrap,
    "frame_top_log_full": frame_log_full,
    "frame_top_random": frame_random,
    "frame_top_throughput": frame_throughput,
    "frame_top_throughput_queue": frame_throughput_queue,
    "frame_top_short_bursts": frame_short_bursts,
    "frame_top_tdm1": frame_tdm1,
    "frame_top_tdm3": frame_tdm(3, 7, TDM3_TARGETS, missing=(4, 7, 100)),
    "frame_top_tdm12": frame_tdm(12, 5, TDM12_TARGETS, missing=(13, 25, 373), table_seed=12,
                                 rows=6),
    "frame_top_ddma8": frame_ddma8,
    "frame_top_ddma16": frame_ddma16,
    "frame_top_ddma_tie": frame_ddma_tie,
    "frame_top_tdm_sqnr": frame_tdm_sqnr,
    "frame_top_ddma_sqnr": frame_ddma_sqnr,
    "frame_top_mode_reject": frame_mode_reject,
    "frame_top_mode_change": frame_mode_change,
    "frame_top_tdm_throughput": coded_throughput(F.MODE_TDM, TDM_BUDGET),
    "frame_top_ddma_throughput": coded_throughput(F.MODE_DDMA, BUDGET),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", choices=sorted(F.FRAME_BUILDS), default="large")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    case = CASES[args.case](args.case, args.seed, args.build)
    case.write_folder(args.out)
    print(f"{args.case}: {len(case.lines)} program lines, {len(case.top.results)} jobs done, "
          f"{sum(len(r.reads) for r in case.top.results)} read bursts")


if __name__ == "__main__":
    main()
