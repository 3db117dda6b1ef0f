#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# test_frame_model.py : self-tests of the frame processor model
# ----------------------------------------------------------------------------

import os
import subprocess
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

from hrsmodel import frame as F                                  # noqa: E402
from hrsmodel.frame_top import FrameTop, OFFSETS                 # noqa: E402

RNG = np.random.default_rng(2027)


# ============================================================================
# Alignment
# ============================================================================

def test_align_rounds_half_up():
    words = np.array([5, 6, 7, -5, -6, -7, 2 ** 24 - 1, -2 ** 24])
    assert F.align(words, 2).tolist() == [1, 2, 2, -1, -1, -2, 2 ** 22, -2 ** 22]
    assert F.align(words[:6], 0).tolist() == words[:6].tolist()
    assert F.align(np.array([3, -3]), -4).tolist() == [48, -48]
    assert F.align(words, 33).tolist() == [0] * len(words)
    assert F.align(np.array([-2 ** 31, 2 ** 31 - 1]), 32).tolist() == [0, 0]
    assert F.align(np.array([-2 ** 31, 2 ** 31 - 1]), 31).tolist() == [-1, 1]


def test_aligned_words_stay_within_bounds():
    for _ in range(200):
        bits = int(RNG.integers(0, 32))
        e_k = int(RNG.integers(-20, 10))
        top = int(RNG.integers(bits, 40)) + e_k
        frame_exp = top - F.TILE_ALIGN
        words = np.array([-(1 << bits), (1 << bits) - 1, 0, -1])
        aligned = F.align(words, frame_exp - e_k)
        assert np.abs(aligned).max() <= 1 << F.TILE_ALIGN


def test_align_saturates_on_a_wrong_peak_bits():
    words = np.array([1 << 30, -(1 << 30), 1, 0])
    assert F.align(words, -10).tolist() == [2 ** 23 - 1, -(2 ** 23 - 1), 1024, 0]
    assert F.align(words, -100).tolist() == [2 ** 23 - 1, -(2 ** 23 - 1), 2 ** 23 - 1, 0]


def test_frame_exponent():
    headers = [dict(peak_bits=20, e_out=-3), dict(peak_bits=25, e_out=-6),
               dict(peak_bits=31, e_out=5)]
    assert F.frame_exponent([True, True, False], headers) == -3
    assert F.frame_exponent([False, False, True], headers) == 14
    assert F.frame_exponent([False] * 3, headers) == 0


# ============================================================================
# Normalization
# ============================================================================

def test_bin_norm():
    peaks = np.array([0, 1, 2, 3, 1 << 21, (1 << 22) - 1, 1 << 22, 1 << 23])
    assert F.bin_norm(peaks).tolist() == [0, 21, 20, 20, 0, 0, 0, 0]
    peaks = RNG.integers(1, 1 << 22, 1000)
    norm = F.bin_norm(peaks)
    assert np.all(peaks << norm < 1 << 22) and np.all(peaks << norm >= 1 << 21)


def test_window_input_width():
    # the largest aligned component times the largest window entry fits 20 bits
    for a in ((1 << 22), -(1 << 22), (1 << 23) - 1, -(1 << 23) + 1):
        x = int(F.rnd(np.int64(a) * ((1 << 18) - 1), F.DWIN_FRAC))
        assert -(1 << (F.W_DIN - 1)) <= x < 1 << (F.W_DIN - 1)


# ============================================================================
# Doppler FFT and power
# ============================================================================

def test_doppler_fft_against_numpy():
    for log2nd in range(4, 10):
        n = 1 << log2nd
        re = RNG.integers(-2 ** 23, 2 ** 23, (3, n))
        im = RNG.integers(-2 ** 23, 2 ** 23, (3, n))
        out_re, out_im = F.doppler_fft(re, im, log2nd)
        ref = np.fft.fft(re + 1j * im, axis=-1) / 2 ** F.R_D
        error = np.abs(out_re + 1j * out_im - ref).max()
        assert error < 2 ** -15 * np.abs(ref).max() + 4 * log2nd


def test_doppler_fft_full_scale_does_not_saturate():
    n, log2nd = 512, 9
    x = np.full(n, (1 << 24) - 1)
    out_re, out_im = F.doppler_fft(x, -x, log2nd)
    assert out_re[0] == (n * ((1 << 24) - 1) + 2) >> 2
    assert np.abs(out_re).max() < (1 << (F.W_DOUT - 1)) - 1


def test_power_word_format():
    assert F.power_word(np.int64(0)) == 0
    assert F.power_word(np.int64((1 << 22) - 1)) == ((1 << 22) - 1) << 4
    assert F.power_word(np.int64(1 << 22)) == (1 << 26) | ((1 << 21) << 4)
    value = (1 << 40) + 12345
    word = int(F.power_word(np.int64(value)))
    assert word >> 26 == 41 - 22
    assert (word >> 4) & ((1 << 22) - 1) == value >> (41 - 22)


def test_power_at_full_scale():
    # 16 channels of full-scale cells, I and Q: the exact sum passes 2^64
    cell = np.full((1, 16, 1), (1 << 31) - 1, dtype=np.int64)
    total = F.power_sum(cell, -cell)[0, 0]
    assert total == 32 * ((1 << 31) - 1) ** 2 and total >= 1 << 66 and total < 1 << 70
    word = int(F.power_word(total))
    assert word >> 26 == total.bit_length() - 22 == 45
    assert (word >> 4) & ((1 << 22) - 1) == total >> 45
    # within a row, words compare as unsigned integers after a shift by 4
    values = sorted(int(v) << int(s) for v, s in zip(RNG.integers(0, 1 << 62, 400),
                                                     RNG.integers(0, 8, 400)))
    words = F.power_word(np.array(values, dtype=object)) >> 4
    assert np.all(np.diff(words) >= 0)


# ============================================================================
# Start rule
# ============================================================================

def test_serial_compare():
    assert F.serial_at_or_past(5, 5)
    assert F.serial_at_or_past(6, 5)
    assert not F.serial_at_or_past(4, 5)
    assert F.serial_at_or_past(2, 0xFFFFFFFE)
    assert not F.serial_at_or_past(0xFFFFFFFE, 3)
    assert F.serial_at_or_past(0x7FFFFFFF, 0)
    assert not F.serial_at_or_past(0x80000000, 0)


def test_wait_job_rule():
    top = FrameTop("small", F.Memory())
    for _ in range(16):
        top.write(OFFSETS["WIN_DATA"], 1 << 17)
    for name, value in (("JOB_SIZE", 16 | (4 << 16)), ("JOB_BINS", 4 << 16),
                        ("JOB_FRAME", 3), ("JOB_MODE", 1 << 13)):
        top.write(OFFSETS[name], value)
    top.range_done(0xFFFFFFFE)
    top.write(OFFSETS["JOB_PUSH"], 1)
    assert len(top.job_queue) == 1
    top.set_range_active(0)
    top.range_done(3)
    top.set_range_active(1)
    assert len(top.job_queue) == 1 and not top.last_valid
    top.range_done(3)
    assert not top.job_queue and top.in_flight


# ============================================================================
# Tiles and reads
# ============================================================================

def test_tile_bins():
    assert F.tile_bins(32, "large") == 64
    assert F.tile_bins(64, "large") == 32
    assert F.tile_bins(512, "large") == 4
    assert F.tile_bins(100, "large") == 20
    assert F.tile_bins(512, "small") == 4
    assert F.tile_bins(1, "small") == 64


def test_split_burst():
    assert F.split_burst(0x1000, 16) == [(0x1000, 16)]
    assert F.split_burst(0x1FC0, 4) == [(0x1FC0, 2), (0x2000, 2)]
    assert F.split_burst(0xFFFFFFE0, 2) == [(0xFFFFFFE0, 1), (0, 1)]


# ============================================================================
# One job against a scalar reading of the datasheet
# ============================================================================

def scalar_rnd(x, k):
    return (x + (1 << (k - 1))) >> k if k > 0 else x << -k


def scalar_sat(x, width):
    limit = (1 << (width - 1)) - 1
    return max(-limit, min(limit, x))


def test_job_against_scalar_reference():
    import struct
    from hrsmodel.fft import fft_core
    from hrsmodel.frame_case import FrameCase
    case = FrameCase("scalar", 3, "small")
    rng = np.random.default_rng(3)
    chirps, rows, offset, count, nd = 5, 6, 4, 12, 16
    bits = [3, 30, 12, 0, 21]
    e_out = [6, -15, -40, 2, -3]
    data_i = np.zeros((chirps, 4, count), dtype=np.int64)
    data_q = np.zeros((chirps, 4, count), dtype=np.int64)
    for k in range(chirps):
        data_i[k] = rng.integers(-(1 << bits[k]), 1 << bits[k], (4, count))
        data_q[k] = rng.integers(-(1 << bits[k]), 1 << bits[k], (4, count))
    layout = case.add_cube(rng, 0x2000, 77, chirps, data_i, data_q, e_out, profile=2, log2n=9,
                           samples=300, bin_first=9, headers={3: dict(samples=301)})
    job = F.Job(id=5, cube_base=0x2000, chirp_stride=layout["chirp_stride"],
                channel_stride=layout["channel_stride"], frame=77, profile=2, log2n=9,
                samples=300, bin_first=9, chirps=chirps, log2nd=4, offset=offset, rows=rows,
                mode=0, slots=0, log2b=0, win_bank=1, wait=0, irq=0, row_base=0x9000,
                row_stride=0x300, power_base=0xA000, power_stride=0x40)
    win = rng.integers(0, 1 << 18, 512)
    error_at = 0x2000 + 2 * layout["chirp_stride"] + 64 + 3 * layout["channel_stride"] + 32
    res = F.run_job(job, "small", case.mem, [None, win], [(error_at, error_at + 32)])

    # scalar reading
    used = [k != 3 for k in range(chirps)]
    peaks = [max(bits[k] if bits[k] else 0, 0) for k in range(chirps)]
    frame_exp = max(peaks[k] + e_out[k] for k in range(chirps) if used[k]) - 22
    a = {}
    for k in range(chirps):
        base = 0x2000 + k * layout["chirp_stride"] + 64
        for c in range(4):
            for r in range(rows):
                addr = base + c * layout["channel_stride"] + 8 * (offset + r)
                wi, wq = struct.unpack("<ii", bytes(case.mem.read(addr, 8)))
                if (k, c) == (2, 3):
                    wi = wq = 0          # the whole burst has the error response
                s = frame_exp - e_out[k]
                a[k, c, r] = tuple(0 if not used[k] else scalar_sat(scalar_rnd(w, s), 24)
                                   for w in (wi, wq))
    for r in range(rows):
        pk = max(abs(v) for k in range(chirps) for c in range(4) for v in a[k, c, r])
        norm = 22 - pk.bit_length() if 0 < pk < 1 << 22 else 0
        out = []
        for c in range(4):
            x = [(scalar_rnd((a[n, c, r][0] << norm) * int(win[n]), 17),
                  scalar_rnd((a[n, c, r][1] << norm) * int(win[n]), 17))
                 if n < chirps and used[n] else (0, 0) for n in range(nd)]
            v_re, v_im = fft_core(np.array([p[0] for p in x]), np.array([p[1] for p in x]), 4,
                                  False, 9)
            out.append([(scalar_sat(scalar_rnd(int(i), 2), 32),
                         scalar_sat(scalar_rnd(int(q), 2), 32)) for i, q in zip(v_re, v_im)])
        peak = max(abs(v) for c in range(4) for cell in out[c] for v in cell)
        row_exp = frame_exp - norm + 2 if peak else 0
        words = [77, 5 | (r << 16), 9 + offset + r, (row_exp & 0xFF) | (4 << 8), peak, 1,
                 1, 0]
        cells = [out[c][d][j] for d in range(nd) for c in range(4) for j in (0, 1)]
        want = struct.pack("<8I", *words) + struct.pack(f"<{len(cells)}i", *cells)
        assert bytes(res.rows[0x9000 + r * 0x300]) == want, f"row {r}"
        power = []
        for d in range(nd):
            total = sum(out[c][d][0] ** 2 + out[c][d][1] ** 2 for c in range(4))
            pe = max(total.bit_length() - 22, 0)
            power.append((pe << 26) | ((total >> pe) << 4))
        assert bytes(res.power[0xA000 + r * 0x40]) == struct.pack(f"<{nd}I", *power), f"power {r}"
    assert res.missing == 1 and res.read_errors == 1 and res.frame_exp == frame_exp


# ============================================================================
# TDM and DDMA
# ============================================================================

def coded_job(mode, slots, log2b, chirps, log2nd, data, slot_tx=None, rows=None,
              headers=None, window=None):
    """Runs one job of the small build on a cube of data (M, 4, bins), rectangular window."""
    from hrsmodel.frame_case import FrameCase
    case = FrameCase("coded", 5, "small")
    rng = np.random.default_rng(5)
    data_i, data_q = np.real(data).astype(np.int64), np.imag(data).astype(np.int64)
    layout = case.add_cube(rng, 0x4000, 9, chirps, data_i, data_q, np.zeros(chirps, np.int64),
                           profile=1, log2n=9, samples=400, bin_first=0, headers=headers)
    rows = rows or data.shape[2]
    job = F.Job(id=7, cube_base=0x4000, chirp_stride=layout["chirp_stride"],
                channel_stride=layout["channel_stride"], frame=9, profile=1, log2n=9,
                samples=400, bin_first=0, chirps=chirps, log2nd=log2nd, offset=0, rows=rows,
                mode=mode, slots=slots, log2b=log2b, win_bank=0, wait=0, irq=0,
                row_base=0x100000, row_stride=0x10000, power_base=0x200000,
                power_stride=0x1000, slot_tx=tuple(slot_tx or F.SLOT_TX_RESET))
    assert F.reject_causes(job, "small") == 0
    win = np.full(512, 1 << F.DWIN_FRAC) if window is None else window
    return job, F.run_job(job, "small", case.mem, [win, win]), case.mem


def test_recip_table():
    from hrsmodel.numerics import rnd_away
    assert [F.RECIP[t] == int(rnd_away(2.0 ** 24 / t)) for t in range(1, 13)] == [True] * 12


def test_tdm_phase():
    for slots in range(1, 13):
        for log2nd in range(4, 10):
            nd = 1 << log2nd
            d = np.arange(nd)
            d = np.where(d < nd // 2, d, d - nd)
            exact = d[None, :] * np.arange(slots)[:, None] * 2.0 ** 20 / (nd * slots)
            error = (F.tdm_phase(slots, log2nd) - exact + 2 ** 19) % 2 ** 20 - 2 ** 19
            assert np.abs(error).max() < 1
    # worked by hand
    assert F.tdm_phase(3, 7)[1, 1] == 2731
    assert F.tdm_phase(3, 7)[2, 64] == 699051
    assert F.tdm_phase(12, 5)[11, 31] == 1018539
    assert F.tdm_phase(2, 4)[1, 8] == 786432


def test_tdm_sample_order():
    # one chirp k = n T + t carries data: only slot t sees it, as sample n
    slots, log2nd, chirps = 3, 4, 45
    data = np.zeros((chirps, 4, 2), dtype=np.complex128)
    data[17, :, :] = 1000 + 500j
    job, res, _ = coded_job(F.MODE_TDM, slots, 0, chirps, log2nd, data, slot_tx=(1, 2, 0))
    out_i, out_q = res.fft_out
    x = out_i + 1j * out_q                                         # (R, T, C, N_D)
    assert np.abs(x[:, [0, 1]]).max() == 0
    slope = np.angle(x[0, 2, 0, 1:] / x[0, 2, 0, :-1])
    assert np.allclose(slope, -2 * np.pi * 5 / 16, atol=1e-4)
    # slot 2 is transmitter 0, so virtual channels 0 to 3 alone carry it
    cell_i, cell_q = res.cells
    assert res.shape.virtual == 12 and cell_i.shape == (2, 16, 12)
    assert np.abs(cell_i[:, :, 4:]).max() == 0 and np.abs(cell_i[:, :, :4]).max() > 0
    # M_s = 15 < N_D, and a missing chirp is zero
    job, res, _ = coded_job(F.MODE_TDM, slots, 0, chirps, log2nd, data,
                            headers={17: dict(frame=8)})
    assert res.missing == 1 and res.row_peak.max() == 0 and res.row_exp.max() == 0


def test_tdm_rotation_aligns_slot_phases():
    slots, log2nd, nd = 4, 4, 16
    chirps = slots * nd
    k = np.arange(chirps)[:, None, None]
    for d in (3, -5, 7, -8):
        data = np.round(2 ** 20 * np.exp(2j * np.pi * d / (nd * slots) * k)
                        * np.ones((1, 4, 1)))
        job, res, _ = coded_job(F.MODE_TDM, slots, 0, chirps, log2nd, data)
        out_i, out_q = res.fft_out
        raw = (out_i + 1j * out_q)[0, :, 0, d % nd]
        steps = np.angle(raw[1:] / raw[:-1])
        assert np.allclose(steps, 2 * np.pi * d / (nd * slots), atol=1e-4)
        cell_i, cell_q = res.cells
        words = (cell_i + 1j * cell_q)[0, d % nd]
        assert np.abs(np.angle(words / words[0])).max() < 1e-4


def test_rotation_of_slot_zero_and_plain_words():
    # slot 0 goes through sincos(0), which is not exactly one; plain words do not
    c, s = F.sincos_direct(np.array([0]))
    y_i, y_q = F.tdm_rotate(np.array([[[[1 << 30]]]]), np.array([[[[0]]]]), 1, 4)
    assert y_i[0, 0, 0, 0] == F.rnd(np.int64(1 << 30) * int(c[0]), 16)
    assert y_q[0, 0, 0, 0] == F.rnd(-np.int64(1 << 30) * int(s[0]), 16)


def test_band_choice_hand_rows():
    assert F.band_choice([0, 5, 9, 1], 2, 2).tolist() == [1]
    assert F.band_choice([4, 1, 1, 1], 2, 2).tolist() == [3]          # tie at s = 1 and 2
    assert F.band_choice([0] * 16, 4, 3).tolist() == [4, 4]           # zero row: s* = 0
    assert F.band_choice([7, 0, 7, 3, 0, 3, 7, 3], 3, 2).tolist() == [3, 1]
    big = 1 << 68
    assert F.band_choice([big + 1, big, big + 1, big + 1], 3, 2).tolist() == [2]
    # W = 1, T = 12, B = 16: codes from bin 5, empty bands 1 to 4
    power = [1 if 1 <= m <= 4 else 100 for m in range(16)]
    assert F.band_choice(power, 12, 4).tolist() == [5]
    assert F.band_choice([9] * 16, 12, 4).tolist() == [4]


def test_ddma_cells_power_and_rows():
    rng = np.random.default_rng(11)
    for slots, log2b, log2nd in ((4, 3, 6), (12, 4, 4), (3, 2, 5), (1, 1, 4)):
        nd = 1 << log2nd
        bands, width = 1 << log2b, nd >> log2b
        data = (rng.integers(-2 ** 20, 2 ** 20, (nd, 4, 3))
                + 1j * rng.integers(-2 ** 20, 2 ** 20, (nd, 4, 3)))
        data[:, :, 1] = 0
        table = tuple(int(x) for x in rng.permutation(slots))
        job, res, mem = coded_job(F.MODE_DDMA, slots, log2b, nd, log2nd, data, slot_tx=table)
        out_i, out_q = res.fft_out
        cell_i, cell_q = res.cells
        for row in range(3):
            x_i, x_q = out_i[row, 0].astype(object), out_q[row, 0].astype(object)
            power = (x_i * x_i + x_q * x_q).sum(axis=0)
            for d in range(width):
                column = [power[d + b * width] for b in range(bands)]
                runs = [sum(column[(s + e) % bands] for e in range(bands - slots))
                        for s in range(bands)]
                band = (runs.index(min(runs)) + bands - slots) % bands
                assert res.bands[row, d] == band
                assert res.power_sums[row, d] == sum(column) - min(runs)
                word = int(res.power_words[row, d])
                assert word & 0xF == band
                for t in range(slots):
                    m = d + ((band + t) % bands) * width
                    v = np.arange(4) + table[t] * 4
                    assert np.array_equal(cell_i[row, d, v], out_i[row, 0, :, m])
                    assert np.array_equal(cell_q[row, d, v], out_q[row, 0, :, m])
            assert res.row_peak[row] == max(np.abs(out_i[row]).max(), np.abs(out_q[row]).max())
            if row == 1:
                assert res.bands[row].tolist() == [bands - slots] * width
            row_data = res.rows[0x100000 + row * 0x10000]
            assert len(row_data) == 32 + 8 * 4 * slots * width
            power_data = res.power[0x200000 + row * 0x1000].view("<u4")
            assert len(power_data) == 8 * -(-width // 8)
            assert not power_data[width:].any()


def test_ddma_target_band_and_array_phase():
    slots, log2b, log2nd = 4, 3, 6
    nd = 1 << log2nd
    k = np.arange(nd)[:, None, None]
    c = np.arange(4)[None, :, None]
    table = (2, 0, 3, 1)
    step = 0.9
    for m0 in (3, 29, 63):
        wave = sum(np.exp(2j * np.pi * (m0 / nd + t / 8) * k + 1j * step * (table[t] * 4 + c))
                   for t in range(slots))
        data = np.round(2 ** 18 * wave * np.ones((1, 1, 2)))
        job, res, _ = coded_job(F.MODE_DDMA, slots, log2b, nd, log2nd, data, slot_tx=table)
        assert res.bands[0, m0 % 8] == m0 // 8
        cell_i, cell_q = res.cells
        words = (cell_i + 1j * cell_q)[0, m0 % 8]
        assert np.allclose(np.angle(words[1:] / words[:-1]), step, atol=1e-4)


def test_float_model_follows_tdm_and_ddma():
    rng = np.random.default_rng(4)
    for mode, slots, log2b, log2nd, chirps in ((F.MODE_TDM, 3, 0, 5, 90),
                                               (F.MODE_DDMA, 4, 3, 6, 64)):
        data = (rng.integers(-2 ** 24, 2 ** 24, (chirps, 4, 4))
                + 1j * rng.integers(-2 ** 24, 2 ** 24, (chirps, 4, 4)))
        window = rng.integers(1 << 16, 1 << 18, 512)
        job, res, mem = coded_job(mode, slots, log2b, chirps, log2nd, data, window=window,
                                  slot_tx=(2, 0, 1, 3)[:slots] if mode == F.MODE_DDMA else
                                  (1, 2, 0), headers={7: dict(frame=1)})
        ref = F.float_rows(job, "small", mem, window / 2.0 ** F.DWIN_FRAC, res.used, res.bands)
        cell_i, cell_q = res.cells
        got = (cell_i + 1j * cell_q) * 2.0 ** res.row_exp[:, None, None]
        snr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(got - ref) ** 2))
        assert snr > 80, snr


def job_fields(**fields):
    base = dict(id=1, cube_base=0, chirp_stride=0, channel_stride=0, frame=0, profile=0,
                log2n=0, samples=0, bin_first=0, chirps=64, log2nd=4, offset=0, rows=4,
                mode=F.MODE_TDM, slots=4, log2b=0, win_bank=0, wait=0, irq=0, row_base=0,
                row_stride=0, power_base=0, power_stride=0)
    base.update(fields)
    return F.Job(**base)


def test_mode_checks():
    chirps, words, slots, mode = 1 << F.CHIRPS, 1 << F.WORDS, 1 << F.SLOTS, 1 << F.MODE
    table = [
        (dict(), 0, 0),
        (dict(chirps=62), chirps, chirps),
        (dict(chirps=68), chirps, chirps),
        (dict(chirps=32), 0, 0),                                   # M_s < N_D
        (dict(slots=0), slots, slots),
        (dict(slots=0, chirps=0), slots | chirps, slots | chirps),
        (dict(slots=13, chirps=16), slots, slots),
        (dict(slots=15, chirps=16, log2nd=6), slots | words, slots | words),
        (dict(slots=14, chirps=16, log2nd=5), slots, slots),
        (dict(slot_tx=(0, 1, 1, 3) + F.SLOT_TX_RESET[4:]), slots, slots),
        (dict(slot_tx=(0, 1, 2, 4) + F.SLOT_TX_RESET[4:]), slots, slots),
        (dict(slot_tx=(3, 2, 1, 0, 3, 3, 15, 15, 0, 0, 0, 0)), 0, 0),
        (dict(slots=3, chirps=384, log2nd=7), 0, 0),
        (dict(slots=3, chirps=48, log2nd=8), words, words),
        (dict(slots=12, chirps=384, log2nd=5), 0, 0),
        (dict(slots=12, chirps=192, log2nd=6), words, words),
        (dict(slots=12, chirps=768, log2nd=6), words, words),
        (dict(mode=2, log2b=3, chirps=16), 0, 0),
        (dict(mode=2, log2b=3, chirps=15), chirps, chirps),
        (dict(mode=2, log2b=3, chirps=512, log2nd=9), 0, 0),
        (dict(mode=2, slots=12, log2b=4, chirps=512, log2nd=9), 0, 0),
        (dict(mode=2, slots=8, log2b=3, chirps=16), slots, slots),
        (dict(mode=2, slots=1, log2b=0, chirps=16), slots, slots),
        (dict(mode=2, slots=1, log2b=5, chirps=16), slots, slots),
        (dict(mode=2, slots=0, log2b=3, chirps=16), slots, slots),
        (dict(mode=3, chirps=16, log2b=3), mode, mode),
        (dict(mode=0, slots=15, log2b=7, chirps=16, slot_tx=(5,) * 12), 0, 0),
    ]
    for fields, large, small in table:
        job = job_fields(**fields)
        assert F.reject_causes(job, "large") == large, (fields, F.reject_causes(job, "large"))
        assert F.reject_causes(job, "small") == small, (fields, F.reject_causes(job, "small"))


def test_slot_registers():
    top = FrameTop("large", F.Memory())
    assert top.read(OFFSETS["JOB_SLOTS0"]) == (0x76543210, 0)
    assert top.read(OFFSETS["JOB_SLOTS1"]) == (0x0000BA98, 0)
    job = F.Job.from_regs(top.regs, 3)
    assert job.slot_tx == tuple(range(12))
    top.write(OFFSETS["JOB_SLOTS0"], 0x01234567)
    top.write(OFFSETS["JOB_SLOTS1"], 0xFFFF89AB)
    assert top.read(OFFSETS["JOB_SLOTS1"]) == (0x89AB, 0)
    assert F.Job.from_regs(top.regs, 3).slot_tx == (7, 6, 5, 4, 3, 2, 1, 0, 0xB, 0xA, 9, 8)


# ============================================================================
# Cases through the checker
# ============================================================================

def loopback_run(case_dir, run_dir):
    """A run as a design equal to the model would log it, one write burst a beat."""
    import json
    from hrsmodel.frame_top import Replay, parse_program
    with open(os.path.join(case_dir, "expected", "case.json")) as f:
        build = json.load(f)["build"]
    program = parse_program(os.path.join(case_dir, "program.txt"))
    write_errors = [(int(w[1], 0), int(w[2], 0)) for _, w in program if w[0] == "write_error"]
    first = Replay(build, F.memory_from_beats(F.read_hex(os.path.join(case_dir, "mem_init.hex"))))
    first.run(program)
    first.top.settle()
    error_beats = [a for res in first.top.results for a in sorted(res.write_beats())
                   if F.in_ranges(a, write_errors)]
    replay = Replay(build, F.memory_from_beats(F.read_hex(os.path.join(case_dir, "mem_init.hex"))),
                    error_beats)
    replay.run(program)
    replay.top.settle()
    os.makedirs(run_dir, exist_ok=True)
    with open(os.path.join(run_dir, "apb.log"), "w") as f:
        for e in replay.expect:
            if e["kind"] == "irq":
                f.write(f"irq {e['data']}\n")
            else:
                f.write(f"{e['kind']} {e['addr']:03x} {e['data']:08x} {e['slverr']}\n")
    cycle, marks = 0, {}
    reads, writes = [], []
    done = iter(replay.top.results)
    for kind, mark, plan in replay.top.segments:
        res = next(done) if kind == "full" else replay.top.aborted[0]
        cut = len(plan) if kind == "full" else len(plan) // 2
        for addr, beats in plan[:cut]:
            cycle += 1
            reads.append(f"{cycle} {addr:08x} {beats - 1}")
        beats = sorted(res.write_beats())
        for addr in beats[:len(beats) if kind == "full" else 1]:
            cycle += 1
            resp = 2 if kind == "full" and addr in error_beats else 0
            writes.append(f"{cycle} {addr:08x} 0\n{cycle + 1} B {resp}")
        if mark:
            cycle += 10
            marks[mark] = cycle
    with open(os.path.join(run_dir, "axi_reads.log"), "w") as f:
        f.write("".join(line + "\n" for line in reads))
    with open(os.path.join(run_dir, "axi_writes.log"), "w") as f:
        f.write("".join(line + "\n" for line in writes))
    with open(os.path.join(run_dir, "events.log"), "w") as f:
        for name in replay.marks:
            f.write(f"mark {name} {marks.get(name, cycle)}\n")
        f.write(f"end {cycle + 10}\n")
    image = {a: d for a, d in replay.top.output.items() if a not in error_beats}
    F.write_hex(os.path.join(run_dir, "mem_final.hex"), sorted(image.items()))


def run_case(name, build, tmp):
    case_dir = os.path.join(tmp, name, "case")
    run_dir = os.path.join(tmp, name, "run")
    subprocess.run([sys.executable, os.path.join(HERE, "gen_frame_case.py"), "--case", name,
                    "--seed", "1", "--build", build, "--out", case_dir], check=True,
                   capture_output=True)
    loopback_run(case_dir, run_dir)
    return case_dir, run_dir


def check(case_dir, run_dir):
    result = subprocess.run([sys.executable, os.path.join(HERE, "check_frame_case.py"),
                             "--case", case_dir, "--run", run_dir], capture_output=True, text=True)
    return result.returncode, result.stdout


def test_loopback_passes_and_a_changed_byte_fails():
    with tempfile.TemporaryDirectory() as tmp:
        for name in ("frame_top_m16", "frame_top_missing", "frame_top_illegal",
                     "frame_top_wait", "frame_top_write_error", "frame_top_reset_read",
                     "frame_top_tdm12", "frame_top_ddma16", "frame_top_ddma_tie",
                     "frame_top_mode_reject"):
            case_dir, run_dir = run_case(name, "small", tmp)
            code, out = check(case_dir, run_dir)
            assert code == 0, out
        path = os.path.join(run_dir, "mem_final.hex")
        lines = open(path).read().splitlines()
        addr, data = lines[3].split()
        lines[3] = f"{addr} {data[:-1]}{'0' if data[-1] != '0' else '1'}"
        open(path, "w").write("\n".join(lines) + "\n")
        code, out = check(case_dir, run_dir)
        assert code != 0 and "FAIL memory" in out, out


def test_band_figures_catch_a_changed_band():
    with tempfile.TemporaryDirectory() as tmp:
        case_dir, run_dir = run_case("frame_top_ddma_tie", "small", tmp)
        path = os.path.join(run_dir, "mem_final.hex")
        lines = open(path).read().splitlines()
        for index, line in enumerate(lines):
            addr, data = line.split()
            # power row 1 of the first job, a zero row, cell 0
            if int(addr, 16) == 0x60000020:
                lines[index] = f"{addr} {data[:-1]}{'5' if data[-1] != '5' else '6'}"
        open(path, "w").write("\n".join(lines) + "\n")
        code, out = check(case_dir, run_dir)
        assert code != 0 and "FAIL figure: job0_band_tie" in out, out
        assert "FAIL figure: job0_band_model" in out, out


def main():
    tests = [(name, fn) for name, fn in sorted(globals().items())
             if name.startswith("test_") and callable(fn)]
    failed = 0
    for name, fn in tests:
        try:
            fn()
            print(f"PASS {name}")
        except Exception as error:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {type(error).__name__}: {error}")
    print(f"{len(tests) - failed} passed, {failed} failed")
    return failed == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
